dv/checkers/smb_pi_chk.sv
dv/unit/pi/tb_smb_pi.sv
