# The field helper is combinational with no submodules, so the whole module is compared
read_verilog -sv -Igold/rtl gold/rtl/smb_pi_field.v
prep -top smb_pi_field
memory_map
opt -full
rename smb_pi_field gold
design -stash gold
read_verilog -sv -Igate/rtl gate/rtl/smb_pi_field.v
prep -top smb_pi_field
memory_map
opt -full
rename smb_pi_field gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
