[tasks]
bmc

[options]
mode bmc
depth 7

[engines]
abc bmc3

[script]
read_slang --no-implicit-memories --blackboxed-module saw_ram_sp -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 saw_pkg.sv saw_ram_sp.sv saw_rr_arb.sv saw_seg.sv saw_fv_seg_refs.sv --top saw_fv_seg_refs
hierarchy -top saw_fv_seg_refs
cutpoint -blackbox
prep -flatten -top saw_fv_seg_refs
opt -full
opt_clean -purge

[files]
rtl/saw_pkg.sv
rtl/common/saw_ram_sp.sv
rtl/common/saw_rr_arb.sv
rtl/units/saw_seg.sv
formal/seg_refs/saw_fv_seg_refs.sv
