dv/unit/be/tb_smb_be.sv
