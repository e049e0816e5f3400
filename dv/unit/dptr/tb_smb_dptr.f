dv/unit/dptr/tb_smb_dptr.sv
