[gold]
read_verilog -sv -Igold/rtl gold/rtl/smb_fifo.v gold/rtl/smb_d2h_resp.v 
prep -top smb_d2h_resp

[gate]
read_verilog -sv -Igate/rtl gate/rtl/smb_fifo.v gate/rtl/smb_d2h_resp.v 
prep -top smb_d2h_resp

[strategy sat]
use sat
depth 5
