--output-split 4000
--output-split-cfuncs 4000
+define+SAW_NUM_PORTS=2
+define+SAW_NUM_CTX=8
+define+SAW_WIN_LEN=96
+define+SAW_NUM_PHASES=8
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
dv/unit/norm_mid/tb_norm_mid.sv
