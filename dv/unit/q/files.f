+define+SAW_NUM_PORTS=4
+define+SAW_NUM_CTX=16
+define+SAW_WIN_LEN=64
+define+SAW_NUM_PHASES=16
rtl/saw_pkg.sv
rtl/units/saw_ctx_pkg.sv
rtl/common/saw_fifo.sv
rtl/common/saw_rr_arb.sv
rtl/units/saw_q_fetch.sv
rtl/units/saw_q_cpl.sv
rtl/units/saw_q.sv
rtl/units/saw_ctx_intake.sv
dv/unit/q/tb_q.sv
