dv/unit/pi/tb_smb_pi.sv
