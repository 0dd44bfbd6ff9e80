rtl/saw_pkg.sv
rtl/units/saw_ctx_pkg.sv
rtl/units/saw_norm_pkg.sv
rtl/units/saw_tc_pkg.sv
rtl/common/saw_fifo.sv
rtl/common/saw_ram_sp.sv
rtl/common/saw_rr_arb.sv
rtl/common/saw_skid.sv
rtl/units/saw_cap.sv
rtl/units/saw_cap_detect.sv
rtl/units/saw_ctx.sv
rtl/units/saw_ctx_context.sv
rtl/units/saw_ctx_intake.sv
rtl/units/saw_ctx_maint.sv
rtl/units/saw_ctx_recq.sv
rtl/units/saw_ctx_record.sv
rtl/units/saw_fault.sv
rtl/units/saw_frac.sv
rtl/units/saw_frac_route.sv
rtl/units/saw_norm.sv
rtl/units/saw_norm_div.sv
rtl/units/saw_norm_energy.sv
rtl/units/saw_norm_finish.sv
rtl/units/saw_norm_peak.sv
rtl/units/saw_norm_search.sv
rtl/units/saw_norm_side.sv
rtl/units/saw_norm_xcmp.sv
rtl/units/saw_q.sv
rtl/units/saw_q_cpl.sv
rtl/units/saw_q_fetch.sv
rtl/units/saw_regs.sv
rtl/units/saw_regs_site.sv
rtl/units/saw_sched.sv
rtl/units/saw_seg.sv
rtl/units/saw_stat.sv
rtl/units/saw_tc.sv
rtl/units/saw_tc_issue.sv
rtl/units/saw_tc_lookup.sv
rtl/units/saw_tc_maint.sv
rtl/units/saw_tc_mshr.sv
rtl/units/saw_tc_order.sv
rtl/units/saw_tc_repl.sv
rtl/units/saw_xcor.sv
rtl/units/saw_xcor_array.sv
rtl/units/saw_xcor_seq.sv
rtl/units/saw_xcor_win.sv
rtl/saw_top.sv
