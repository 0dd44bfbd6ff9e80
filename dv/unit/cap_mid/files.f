+define+SAW_NUM_PORTS=2
+define+SAW_NUM_CTX=8
+define+SAW_WIN_LEN=96
+define+SAW_NUM_PHASES=8
rtl/saw_pkg.sv
rtl/common/saw_fifo.sv
rtl/units/saw_cap_detect.sv
rtl/units/saw_cap.sv
dv/unit/cap/tb_cap.sv
dv/unit/cap_mid/tb_cap_mid.sv
