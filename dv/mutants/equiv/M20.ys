# The intake has no submodules, so the whole module is compared
read_verilog -sv -Igold/rtl gold/rtl/smb_h2d_intake.v
prep -top smb_h2d_intake
memory_map
opt -full
rename smb_h2d_intake gold
design -stash gold
read_verilog -sv -Igate/rtl gate/rtl/smb_h2d_intake.v
prep -top smb_h2d_intake
memory_map
opt -full
rename smb_h2d_intake gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
