dv/unit/ram/tb_smb_ram.sv
