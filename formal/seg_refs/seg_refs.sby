[tasks]
bmc
prove8

[options]
bmc: mode bmc
bmc: depth 7
prove8: mode prove
prove8: depth 2

[engines]
bmc: abc bmc3
prove8: smtbmc yices

[script]
# The unbounded proof runs with 8 segments. The package is copied with the
# segment count, ID width and count width reduced, and the copy is checked.
prove8: !sed -E -e 's/(NUM_SEG +=) 256;/\1 8;/' -e 's/(SEG_W +=) 8;/\1 3;/' -e 's/(SEG_CNT_W +=) 9;/\1 4;/' saw_pkg.sv > saw_pkg_seg8.sv
prove8: !grep -Eq 'NUM_SEG += 8;' saw_pkg_seg8.sv
prove8: !grep -Eq 'SEG_W += 3;' saw_pkg_seg8.sv
prove8: !grep -Eq 'SEG_CNT_W += 4;' saw_pkg_seg8.sv
prove8: read_slang --no-implicit-memories --blackboxed-module saw_ram_sp -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G INDUCT=1 saw_pkg_seg8.sv saw_ram_sp.sv saw_rr_arb.sv saw_seg.sv saw_fv_seg_refs.sv --top saw_fv_seg_refs
bmc: read_slang --no-implicit-memories --blackboxed-module saw_ram_sp -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 saw_pkg.sv saw_ram_sp.sv saw_rr_arb.sv saw_seg.sv saw_fv_seg_refs.sv --top saw_fv_seg_refs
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
