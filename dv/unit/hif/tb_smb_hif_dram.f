dv/unit/hif/tb_smb_hif_dram.sv
