-f rtl/saw_mid.f
rtl/units/saw_frac_route.sv
rtl/units/saw_frac.sv
rtl/units/saw_xcor_array.sv
rtl/units/saw_xcor_win.sv
rtl/units/saw_xcor_seq.sv
rtl/units/saw_xcor.sv
rtl/units/saw_norm_pkg.sv
rtl/units/saw_norm_energy.sv
rtl/units/saw_norm_search.sv
rtl/units/saw_norm_side.sv
rtl/units/saw_norm_peak.sv
rtl/units/saw_norm_xcmp.sv
rtl/units/saw_norm_div.sv
rtl/units/saw_norm_finish.sv
rtl/units/saw_norm.sv
dv/unit/xnorm/tb_xnorm.sv
dv/unit/xnorm_mid/tb_xnorm_mid.sv
