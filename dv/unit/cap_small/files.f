+define+SAW_NUM_PORTS=1
+define+SAW_NUM_CTX=4
+define+SAW_WIN_LEN=32
+define+SAW_NUM_PHASES=4
rtl/saw_pkg.sv
rtl/common/saw_fifo.sv
rtl/units/saw_cap_detect.sv
rtl/units/saw_cap.sv
dv/unit/cap/tb_cap.sv
dv/unit/cap_small/tb_cap_small.sv
