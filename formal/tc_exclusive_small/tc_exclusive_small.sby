[tasks]
prove
prove8
cover

[options]
~cover: mode prove
~cover: depth 2
cover: mode cover
cover: depth 24

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
~prove8: !sed -E -e 's/(TC_WAYS +=) 8;/\1 4;/' -e 's/(TC_WAY_W +=) 3;/\1 2;/' -e 's/(TC_SETS +=) 128;/\1 4;/' -e 's/(TC_SET_W +=) 7;/\1 2;/' -e 's/(AXI_ADDR_W +=) 40;/\1 10;/' saw_pkg.sv > saw_pkg_small.sv
prove8: !sed -E -e 's/(TC_SETS +=) 128;/\1 8;/' -e 's/(TC_SET_W +=) 7;/\1 3;/' -e 's/(AXI_ADDR_W +=) 40;/\1 11;/' saw_pkg.sv > saw_pkg_small.sv
~prove8: !test $(grep -Ec '(TC_WAYS += 4|TC_WAY_W += 2|TC_SETS += 4|TC_SET_W += 2|AXI_ADDR_W += 10);' saw_pkg_small.sv) -eq 5
prove8: !test $(grep -Ec '(TC_WAYS += 8|TC_WAY_W += 3|TC_SETS += 8|TC_SET_W += 3|AXI_ADDR_W += 11);' saw_pkg_small.sv) -eq 5
cover: read_slang --no-implicit-memories --blackboxed-module saw_ram_sp -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 saw_pkg_small.sv saw_tc_pkg.sv saw_ram_sp.sv saw_fifo.sv saw_skid.sv saw_rr_arb.sv saw_tc_order.sv saw_tc_repl.sv saw_tc_issue.sv saw_tc_lookup.sv saw_tc_mshr.sv saw_tc_maint.sv saw_tc.sv saw_fv_tc_exclusive_small.sv --top saw_fv_tc_exclusive_small
~cover: read_slang --no-implicit-memories --blackboxed-module saw_ram_sp -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G INVARIANTS=1 saw_pkg_small.sv saw_tc_pkg.sv saw_ram_sp.sv saw_fifo.sv saw_skid.sv saw_rr_arb.sv saw_tc_order.sv saw_tc_repl.sv saw_tc_issue.sv saw_tc_lookup.sv saw_tc_mshr.sv saw_tc_maint.sv saw_tc.sv saw_fv_tc_exclusive_small.sv --top saw_fv_tc_exclusive_small
hierarchy -top saw_fv_tc_exclusive_small
cutpoint -blackbox
prep -flatten -top saw_fv_tc_exclusive_small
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
formal/tc_exclusive_small/saw_fv_tc_exclusive_small.sv
