+incdir+dv/tb
dv/unit/pi/tb_smb_pi.sv
