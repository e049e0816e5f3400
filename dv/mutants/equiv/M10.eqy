[gold]
read_verilog -sv -Igold/rtl gold/rtl/smb_fifo.v gold/rtl/smb_rr_pick.v gold/rtl/smb_h2d_drain.v 
prep -top smb_h2d_drain

[gate]
read_verilog -sv -Igate/rtl gate/rtl/smb_fifo.v gate/rtl/smb_rr_pick.v gate/rtl/smb_h2d_drain.v 
prep -top smb_h2d_drain

[strategy sat]
use sat
depth 5
