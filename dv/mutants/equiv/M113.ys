# The picker is cut out on both sides, and so is the coalescing state, whose next values
# are compared as outputs while both copies read the same current values
read_verilog -sv -lib -Igold/rtl gold/rtl/smb_rr_pick.v
read_verilog -sv -Igold/rtl gold/rtl/smb_cq_irq.v
prep -top smb_cq_irq
memory_map
opt -full
select -set inputs t:smb_rr_pick %ci1 w:* %i
select -set outputs t:smb_rr_pick %co1 w:* %i
expose @inputs
expose -cut @outputs
delete t:smb_rr_pick
expose -cut w:coal_count_reg* w:coal_age_reg* w:coal_armed_reg w:tick_count_reg
setundef -undriven -zero
opt -full
rename smb_cq_irq gold
design -stash gold
read_verilog -sv -lib -Igate/rtl gate/rtl/smb_rr_pick.v
read_verilog -sv -Igate/rtl gate/rtl/smb_cq_irq.v
prep -top smb_cq_irq
memory_map
opt -full
select -set inputs t:smb_rr_pick %ci1 w:* %i
select -set outputs t:smb_rr_pick %co1 w:* %i
expose @inputs
expose -cut @outputs
delete t:smb_rr_pick
expose -cut w:coal_count_reg* w:coal_age_reg* w:coal_armed_reg w:tick_count_reg
setundef -undriven -zero
opt -full
rename smb_cq_irq gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
