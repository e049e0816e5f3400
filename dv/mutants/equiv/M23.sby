[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -Igold gold/smb_ram_1r1w.v gold/smb_ctag_cid.v
prep -top smb_ctag_cid
flatten
rename smb_ctag_cid gold
design -stash gold
read_verilog -sv -Igate gate/smb_ram_1r1w.v gate/smb_ctag_cid.v
prep -top smb_ctag_cid
flatten
rename smb_ctag_cid gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
memory_map
opt -full
techmap
opt -fast
setundef -zero -init

[files]
gold/smb_defs.vh gold/small/smb_defs.vh
gold/smb_ram_1r1w.v gold/rtl/smb_ram_1r1w.v
gold/smb_ctag_cid.v gold/rtl/smb_ctag_cid.v
gate/smb_defs.vh gate/small/smb_defs.vh
gate/smb_ram_1r1w.v gate/rtl/smb_ram_1r1w.v
gate/smb_ctag_cid.v gate/rtl/smb_ctag_cid.v
