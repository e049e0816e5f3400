dv/unit/ctag/tb_smb_ctag.sv
