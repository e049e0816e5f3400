# Verify step range walk, the mutated copy beside a shadow count
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I gate gate/smb_fifo.v gate/smb_pi_field.v gate/smb_pi.v gate/smb_copy_verify.v m78_shadow.sv --top smb_copy_verify
prep -top smb_copy_verify

# Free the step's halt, busy flag and queue room, which the proof needs for no value
cutpoint w:halt w:busy_reg w:info_in_ready
flatten
delete -output o:*
opt_clean
opt -fast
setundef -anyseq

[files]
gate/smb_defs.vh gate/rtl/smb_defs.vh
gate/smb_fifo.v gate/rtl/smb_fifo.v
gate/smb_pi_field.v gate/rtl/smb_pi_field.v
gate/smb_pi.v gate/rtl/smb_pi.v
gate/smb_copy_verify.v gate/rtl/smb_copy_verify.v
m78_shadow.sv
