dv/unit/ctag/tb_smb_qctx_aer.sv
