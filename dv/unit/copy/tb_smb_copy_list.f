+incdir+rtl
rtl/smb_ram_1r1w.v
rtl/smb_fifo.v
rtl/smb_copy_list.v
rtl/smb_copy_parse.v
dv/unit/copy/tb_smb_copy_list.sv
