[tasks]
bmc
cover
prove
pdr

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16
prove: mode prove
prove: depth 6
pdr: mode prove

[engines]
bmc: abc bmc3
cover: smtbmc yices
prove: smtbmc yices
pdr: abc pdr

[script]
read_slang --no-implicit-memories --blackboxed-module saw_ram_sp -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 saw_pkg.sv saw_tc_pkg.sv saw_ram_sp.sv saw_fifo.sv saw_skid.sv saw_rr_arb.sv saw_tc_order.sv saw_tc_repl.sv saw_tc_issue.sv saw_tc_lookup.sv saw_tc_mshr.sv saw_tc_maint.sv saw_tc.sv saw_fv_tc_exclusive.sv --top saw_fv_tc_exclusive
hierarchy -top saw_fv_tc_exclusive
cutpoint -blackbox
prep -flatten -top saw_fv_tc_exclusive
opt -full
opt_clean -purge

[files]
rtl/saw_pkg.sv
rtl/units/saw_tc_pkg.sv
rtl/common/saw_ram_sp.sv
rtl/common/saw_fifo.sv
rtl/common/saw_skid.sv
rtl/common/saw_rr_arb.sv
rtl/units/saw_tc_order.sv
rtl/units/saw_tc_repl.sv
rtl/units/saw_tc_issue.sv
rtl/units/saw_tc_lookup.sv
rtl/units/saw_tc_mshr.sv
rtl/units/saw_tc_maint.sv
rtl/units/saw_tc.sv
formal/tc_exclusive/saw_fv_tc_exclusive_common.svh
formal/tc_exclusive/saw_fv_tc_exclusive.sv
