+incdir+dv/top
dv/top/saw_tb_sys_if.sv
dv/top/saw_tb_axis_if.sv
dv/top/saw_tb_axil_if.sv
dv/top/saw_tb_axi_if.sv
dv/top/saw_tb_pkg.sv
dv/top/tb_top.sv
