[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_owner.sv --top saw_fv_tc_owner
prep -flatten -top saw_fv_tc_owner
opt -full
opt_clean -purge

[files]
rtl/saw_pkg.sv
rtl/units/saw_tc_pkg.sv
rtl/units/saw_tc_repl.sv
formal/tc_owner/saw_fv_tc_owner.sv
