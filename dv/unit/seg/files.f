+define+SAW_NUM_PORTS=4
+define+SAW_NUM_CTX=16
+define+SAW_WIN_LEN=64
+define+SAW_NUM_PHASES=16
rtl/saw_pkg.sv
rtl/common/saw_ram_sp.sv
rtl/common/saw_rr_arb.sv
rtl/units/saw_seg.sv
dv/unit/seg/saw_seg_refs_sva.sv
dv/unit/seg/tb_seg.sv
