[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I gate gate/smb_ram_1r1w.v gate/smb_ctag_cid.v m23_shadow.sv --top smb_ctag_cid
prep -top smb_ctag_cid
flatten
opt -fast
setundef -anyseq

[files]
gate/smb_defs.vh gate/rtl/smb_defs.vh
gate/smb_ram_1r1w.v gate/rtl/smb_ram_1r1w.v
gate/smb_ctag_cid.v gate/rtl/smb_ctag_cid.v
m23_shadow.sv
