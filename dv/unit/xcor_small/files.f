-f rtl/saw_small.f
dv/unit/xcor/xcor_bench.sv
dv/unit/xcor_small/tb_xcor_small.sv
