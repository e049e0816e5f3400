# Stop unit against its mutated copy, every input free from a common zero start
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -Igold gold/smb_ctag_stage.v gold/smb_ctag_stop.v
prep -top smb_ctag_stop
flatten
rename smb_ctag_stop gold
design -stash gold
read_verilog -sv -Igate gate/smb_ctag_stage.v gate/smb_ctag_stop.v
prep -top smb_ctag_stop
flatten
rename smb_ctag_stop gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt -full
techmap
opt -fast
setundef -zero -init

[files]
gold/smb_defs.vh gold/small/smb_defs.vh
gold/smb_ctag_stage.v gold/rtl/smb_ctag_stage.v
gold/smb_ctag_stop.v gold/rtl/smb_ctag_stop.v
gate/smb_defs.vh gate/small/smb_defs.vh
gate/smb_ctag_stage.v gate/rtl/smb_ctag_stage.v
gate/smb_ctag_stop.v gate/rtl/smb_ctag_stop.v
