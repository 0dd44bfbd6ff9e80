[tasks]
bmc
prove
pdr

[options]
bmc: mode bmc
bmc: depth 5
prove: mode prove
prove: depth 1
pdr: mode prove

[engines]
bmc: smtbmc yices
prove: smtbmc yices
pdr: abc orpos; pdr

[script]
bmc: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G INVARIANTS=0 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
~bmc: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
prep -flatten -top saw_fv_tc_preempt
opt -full
opt_clean -purge

[files]
rtl/saw_pkg.sv
rtl/units/saw_tc_pkg.sv
rtl/units/saw_tc_repl.sv
formal/tc_preempt/saw_fv_tc_preempt.sv
