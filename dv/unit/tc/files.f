--output-split 4000
--output-split-cfuncs 4000
+define+SAW_NUM_PORTS=4
+define+SAW_NUM_CTX=16
+define+SAW_WIN_LEN=64
+define+SAW_NUM_PHASES=16
+incdir+dv/unit/tc
rtl/saw_pkg.sv
rtl/common/saw_ram_sp.sv
rtl/common/saw_fifo.sv
rtl/common/saw_skid.sv
rtl/common/saw_rr_arb.sv
rtl/units/saw_tc_pkg.sv
rtl/units/saw_tc_repl.sv
rtl/units/saw_tc_mshr.sv
rtl/units/saw_tc_order.sv
rtl/units/saw_tc_maint.sv
rtl/units/saw_tc_issue.sv
rtl/units/saw_tc_lookup.sv
rtl/units/saw_tc.sv
+incdir+dv/unit/tc
dv/unit/tc/tb_tc_pkg.sv
dv/unit/tc/tb_tc_mem.sv
dv/unit/tc/tb_tc_props.sv
dv/unit/tc/tb_tc_preempt.sv
dv/unit/tc/tb_tc.sv
