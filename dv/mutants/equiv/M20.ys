# Submodules are cut out on both sides, so their inputs are compared and their outputs are shared
read_verilog -sv -lib -Igold/rtl gold/rtl/smb_ram_1r1w.v gold/rtl/smb_rr_pick.v gold/rtl/smb_h2d_rotate.v gold/rtl/smb_h2d_stream.v gold/rtl/smb_h2d_drain.v gold/rtl/smb_h2d_meta.v
read_verilog -sv -Igold/rtl gold/rtl/smb_h2d.v
prep -top smb_h2d
memory_map
opt -full
select -set inputs t:smb_h2d_stream t:smb_h2d_drain t:smb_h2d_meta t:smb_h2d_rotate t:smb_ram_1r1w t:smb_rr_pick %ci1 w:* %i
select -set outputs t:smb_h2d_stream t:smb_h2d_drain t:smb_h2d_meta t:smb_h2d_rotate t:smb_ram_1r1w t:smb_rr_pick %co1 w:* %i
expose @inputs
expose -cut @outputs
delete t:smb_h2d_stream t:smb_h2d_drain t:smb_h2d_meta t:smb_h2d_rotate t:smb_ram_1r1w t:smb_rr_pick
setundef -undriven -zero
opt -full
rename smb_h2d gold
design -stash gold
read_verilog -sv -lib -Igate/rtl gate/rtl/smb_ram_1r1w.v gate/rtl/smb_rr_pick.v gate/rtl/smb_h2d_rotate.v gate/rtl/smb_h2d_stream.v gate/rtl/smb_h2d_drain.v gate/rtl/smb_h2d_meta.v
read_verilog -sv -Igate/rtl gate/rtl/smb_h2d.v
prep -top smb_h2d
memory_map
opt -full
select -set inputs t:smb_h2d_stream t:smb_h2d_drain t:smb_h2d_meta t:smb_h2d_rotate t:smb_ram_1r1w t:smb_rr_pick %ci1 w:* %i
select -set outputs t:smb_h2d_stream t:smb_h2d_drain t:smb_h2d_meta t:smb_h2d_rotate t:smb_ram_1r1w t:smb_rr_pick %co1 w:* %i
expose @inputs
expose -cut @outputs
delete t:smb_h2d_stream t:smb_h2d_drain t:smb_h2d_meta t:smb_h2d_rotate t:smb_ram_1r1w t:smb_rr_pick
setundef -undriven -zero
opt -full
rename smb_h2d gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
