-f rtl/saw_large.f
dv/unit/xcor/xcor_bench.sv
dv/unit/xcor_large/tb_xcor_large.sv
