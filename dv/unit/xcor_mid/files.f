-f rtl/saw_mid.f
dv/unit/xcor/xcor_bench.sv
dv/unit/xcor_mid/tb_xcor_mid.sv
