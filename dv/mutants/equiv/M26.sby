[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -Igold gold/smb_ram_1r1w.v gold/smb_qctx_qop.v gold/smb_qctx_pick.v gold/smb_qctx_event.v gold/smb_qctx_doorbell.v gold/smb_qctx_sq.v gold/smb_qctx_cq.v gold/smb_qctx.v gold/qctx_view.v
prep -top qctx_view
flatten
rename qctx_view gold
design -stash gold
read_verilog -sv -Igate gate/smb_ram_1r1w.v gate/smb_qctx_qop.v gate/smb_qctx_pick.v gate/smb_qctx_event.v gate/smb_qctx_doorbell.v gate/smb_qctx_sq.v gate/smb_qctx_cq.v gate/smb_qctx.v gate/qctx_view.v
prep -top qctx_view
flatten
rename qctx_view gate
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
gold/smb_qctx_qop.v gold/rtl/smb_qctx_qop.v
gold/smb_qctx_pick.v gold/rtl/smb_qctx_pick.v
gold/smb_qctx_event.v gold/rtl/smb_qctx_event.v
gold/smb_qctx_doorbell.v gold/rtl/smb_qctx_doorbell.v
gold/smb_qctx_sq.v gold/rtl/smb_qctx_sq.v
gold/smb_qctx_cq.v gold/rtl/smb_qctx_cq.v
gold/smb_qctx.v gold/rtl/smb_qctx.v
gold/qctx_view.v qctx_view.v
gate/smb_defs.vh gate/small/smb_defs.vh
gate/smb_ram_1r1w.v gate/rtl/smb_ram_1r1w.v
gate/smb_qctx_qop.v gate/rtl/smb_qctx_qop.v
gate/smb_qctx_pick.v gate/rtl/smb_qctx_pick.v
gate/smb_qctx_event.v gate/rtl/smb_qctx_event.v
gate/smb_qctx_doorbell.v gate/rtl/smb_qctx_doorbell.v
gate/smb_qctx_sq.v gate/rtl/smb_qctx_sq.v
gate/smb_qctx_cq.v gate/rtl/smb_qctx_cq.v
gate/smb_qctx.v gate/rtl/smb_qctx.v
gate/qctx_view.v qctx_view.v
