+define+SAW_NUM_PORTS=4
+define+SAW_NUM_CTX=16
+define+SAW_WIN_LEN=64
+define+SAW_NUM_PHASES=16
rtl/saw_pkg.sv
rtl/units/saw_regs_site.sv
rtl/units/saw_regs.sv
rtl/units/saw_fault.sv
dv/unit/regs/tb_regs.sv
