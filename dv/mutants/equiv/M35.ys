# Submodules are cut out on both sides
read_verilog -sv -lib -Igold/rtl gold/rtl/smb_ram_1r1w.v gold/rtl/smb_rr_pick.v gold/rtl/smb_pi.v gold/rtl/smb_pi_field.v
read_verilog -sv -Igold/rtl gold/rtl/smb_h2d_meta.v
prep -top smb_h2d_meta
memory_map
opt -full
select -set inputs t:smb_pi t:smb_pi_field t:smb_ram_1r1w t:smb_rr_pick %ci1 w:* %i
select -set outputs t:smb_pi t:smb_pi_field t:smb_ram_1r1w t:smb_rr_pick %co1 w:* %i
expose @inputs
expose -cut @outputs
delete t:smb_pi t:smb_pi_field t:smb_ram_1r1w t:smb_rr_pick
setundef -undriven -zero
opt -full
rename smb_h2d_meta gold
design -stash gold
read_verilog -sv -lib -Igate/rtl gate/rtl/smb_ram_1r1w.v gate/rtl/smb_rr_pick.v gate/rtl/smb_pi.v gate/rtl/smb_pi_field.v
read_verilog -sv -Igate/rtl gate/rtl/smb_h2d_meta.v
prep -top smb_h2d_meta
memory_map
opt -full
select -set inputs t:smb_pi t:smb_pi_field t:smb_ram_1r1w t:smb_rr_pick %ci1 w:* %i
select -set outputs t:smb_pi t:smb_pi_field t:smb_ram_1r1w t:smb_rr_pick %co1 w:* %i
expose @inputs
expose -cut @outputs
delete t:smb_pi t:smb_pi_field t:smb_ram_1r1w t:smb_rr_pick
setundef -undriven -zero
opt -full
rename smb_h2d_meta gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
