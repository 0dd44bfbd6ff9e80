[tasks]
small
default
large

[options]
mode prove

[engines]
abc pdr

[script]
small: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 saw_pkg.sv saw_xcor_seq.sv saw_fv_xcor_slot.sv --top saw_fv_xcor_slot
default: read_slang --no-implicit-memories -D SYNTHESIS saw_pkg.sv saw_xcor_seq.sv saw_fv_xcor_slot.sv --top saw_fv_xcor_slot
large: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=8 -D SAW_NUM_CTX=32 -D SAW_WIN_LEN=128 -D SAW_NUM_PHASES=16 saw_pkg.sv saw_xcor_seq.sv saw_fv_xcor_slot.sv --top saw_fv_xcor_slot
prep -flatten -top saw_fv_xcor_slot
opt -full
opt_clean -purge

[files]
rtl/saw_pkg.sv
rtl/units/saw_xcor_seq.sv
formal/xcor_slot/saw_fv_xcor_slot.sv
