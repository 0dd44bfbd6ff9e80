-f rtl/saw_default.f
dv/unit/xcor/xcor_bench.sv
dv/unit/xcor/tb_xcor.sv
