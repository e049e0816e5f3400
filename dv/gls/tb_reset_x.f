dv/gls/tb_reset_x.sv
