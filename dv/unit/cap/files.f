+define+SAW_NUM_PORTS=4
+define+SAW_NUM_CTX=16
+define+SAW_WIN_LEN=64
+define+SAW_NUM_PHASES=16
rtl/saw_pkg.sv
rtl/common/saw_fifo.sv
rtl/units/saw_cap_detect.sv
rtl/units/saw_cap.sv
dv/unit/cap/tb_cap.sv
