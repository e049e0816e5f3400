dv/checkers/smb_dptr_chk.sv
dv/unit/dptr/tb_smb_dptr.sv
