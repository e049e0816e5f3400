+incdir+dv/tb
dv/unit/h2d/tb_smb_h2d.sv
