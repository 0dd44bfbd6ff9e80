+define+SAW_NUM_PORTS=4
+define+SAW_NUM_CTX=16
+define+SAW_WIN_LEN=64
+define+SAW_NUM_PHASES=16
+incdir+dv/unit/ctx
rtl/saw_pkg.sv
rtl/common/saw_rr_arb.sv
rtl/units/saw_ctx_pkg.sv
rtl/units/saw_ctx_context.sv
rtl/units/saw_fault.sv
rtl/units/saw_ctx_recq.sv
rtl/units/saw_ctx_record.sv
rtl/units/saw_ctx_intake.sv
rtl/units/saw_ctx_maint.sv
rtl/units/saw_ctx.sv
dv/unit/ctx/tb_ctx.sv
