--output-split 4000
--output-split-cfuncs 4000
+define+SAW_NUM_PORTS=1
+define+SAW_NUM_CTX=4
+define+SAW_WIN_LEN=32
+define+SAW_NUM_PHASES=4
rtl/saw_pkg.sv
rtl/common/saw_fifo.sv
rtl/units/saw_norm_pkg.sv
rtl/units/saw_norm_energy.sv
rtl/units/saw_norm_side.sv
rtl/units/saw_norm_search.sv
rtl/units/saw_norm_xcmp.sv
rtl/units/saw_norm_peak.sv
rtl/units/saw_norm_div.sv
rtl/units/saw_norm_finish.sv
rtl/units/saw_norm.sv
dv/unit/norm/tb_norm.sv
dv/unit/norm_small/tb_norm_small.sv
