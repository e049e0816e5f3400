+incdir+dv/tb
dv/unit/copy_verify/tb_smb_copy_verify.sv
