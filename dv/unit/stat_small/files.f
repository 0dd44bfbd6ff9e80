+define+SAW_NUM_PORTS=1
+define+SAW_NUM_CTX=4
+define+SAW_WIN_LEN=32
+define+SAW_NUM_PHASES=4
rtl/saw_pkg.sv
rtl/units/saw_stat.sv
dv/unit/stat/tb_stat.sv
dv/unit/stat_small/tb_stat_small.sv
