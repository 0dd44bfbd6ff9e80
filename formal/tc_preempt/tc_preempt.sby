[tasks]
prove
pdr
bmc

[options]
prove: mode prove
prove: depth 2
pdr: mode prove
bmc: mode bmc
bmc: depth 10

[engines]
prove: smtbmc yices
pdr: abc pdr
bmc: abc bmc3

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
prep -flatten -top saw_fv_tc_preempt
opt -full
opt_clean -purge

[files]
rtl/saw_pkg.sv
rtl/units/saw_tc_pkg.sv
rtl/units/saw_tc_repl.sv
formal/tc_preempt/saw_fv_tc_preempt.sv
