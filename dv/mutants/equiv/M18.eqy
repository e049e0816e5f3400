[gold]
read_verilog -sv -lib -Igold/rtl gold/rtl/smb_pi_field.v gold/rtl/smb_pi.v
read_verilog -sv -Igold/rtl gold/rtl/smb_d2h_check.v 
prep -top smb_d2h_check

[gate]
read_verilog -sv -lib -Igate/rtl gate/rtl/smb_pi_field.v gate/rtl/smb_pi.v
read_verilog -sv -Igate/rtl gate/rtl/smb_d2h_check.v 
prep -top smb_d2h_check

[strategy sat]
use sat
depth 5
