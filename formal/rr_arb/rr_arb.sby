[tasks]
n4
n16
n32

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -D SYNTHESIS saw_rr_arb.sv saw_fv_rr_arb.sv --top saw_fv_rr_arb -G N=4
n16: read_slang -D SYNTHESIS saw_rr_arb.sv saw_fv_rr_arb.sv --top saw_fv_rr_arb -G N=16
n32: read_slang -D SYNTHESIS saw_rr_arb.sv saw_fv_rr_arb.sv --top saw_fv_rr_arb -G N=32
prep -flatten -top saw_fv_rr_arb

[files]
rtl/common/saw_rr_arb.sv
formal/rr_arb/saw_fv_rr_arb.sv
