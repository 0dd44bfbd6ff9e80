rtl/saw_pkg.sv
rtl/common/saw_ram_sp.sv
rtl/common/saw_fifo.sv
rtl/common/saw_skid.sv
rtl/common/saw_rr_arb.sv
