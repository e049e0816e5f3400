+incdir+dv/tb
dv/tb/tb_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
