# Data pointer unit against its mutated copy, every input free from a common zero start
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -Igold gold/smb_ram_1r1w.v gold/smb_rr_pick.v gold/smb_fifo.v gold/smb_dptr_page.v gold/smb_dptr_line.v gold/smb_dptr_sgl.v gold/smb_dptr_walk.v gold/smb_dptr.v
prep -top smb_dptr
flatten
memory_map
opt_clean
rename smb_dptr gold
design -stash gold
read_verilog -sv -Igate gate/smb_ram_1r1w.v gate/smb_rr_pick.v gate/smb_fifo.v gate/smb_dptr_page.v gate/smb_dptr_line.v gate/smb_dptr_sgl.v gate/smb_dptr_walk.v gate/smb_dptr.v
prep -top smb_dptr
flatten
memory_map
opt_clean
rename smb_dptr gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Compare every register and port of the copies except the force-chain flags and the
# fetch signals decoded from them, which m67_miter.v relates instead
equiv_make -make_assert -blacklist unmatched.list gold gate m67

# Bring out the flags
cd m67
rename u_h2d.force_chain_reg_gold h2d_force_gold
rename u_h2d.force_chain_reg_gate h2d_force_gate
rename u_h2d.init_reg_gold h2d_init
rename u_d2h.force_chain_reg_gold d2h_force_gold
rename u_d2h.force_chain_reg_gate d2h_force_gate
rename u_d2h.init_reg_gold d2h_init
expose h2d_force_gold h2d_force_gate h2d_init d2h_force_gold d2h_force_gate d2h_init
cd ..

# Relate the flags and prove
read_verilog -sv -Igold m67_miter.v
prep -top m67_miter
flatten
opt -fast
setundef -zero -init

[files]
m67_miter.v
gold/smb_defs.vh gold/rtl/smb_defs.vh
gold/smb_ram_1r1w.v gold/rtl/smb_ram_1r1w.v
gold/smb_rr_pick.v gold/rtl/smb_rr_pick.v
gold/smb_fifo.v gold/rtl/smb_fifo.v
gold/smb_dptr_page.v gold/rtl/smb_dptr_page.v
gold/smb_dptr_line.v gold/rtl/smb_dptr_line.v
gold/smb_dptr_sgl.v gold/rtl/smb_dptr_sgl.v
gold/smb_dptr_walk.v gold/rtl/smb_dptr_walk.v
gold/smb_dptr.v gold/rtl/smb_dptr.v
gate/smb_defs.vh gate/rtl/smb_defs.vh
gate/smb_ram_1r1w.v gate/rtl/smb_ram_1r1w.v
gate/smb_rr_pick.v gate/rtl/smb_rr_pick.v
gate/smb_fifo.v gate/rtl/smb_fifo.v
gate/smb_dptr_page.v gate/rtl/smb_dptr_page.v
gate/smb_dptr_line.v gate/rtl/smb_dptr_line.v
gate/smb_dptr_sgl.v gate/rtl/smb_dptr_sgl.v
gate/smb_dptr_walk.v gate/rtl/smb_dptr_walk.v
gate/smb_dptr.v gate/rtl/smb_dptr.v

[file unmatched.list]
u_h2d.force_chain_reg
u_h2d.fetch_force
u_h2d.fetch_chain
u_h2d.fetch_count
u_h2d.fetch_last
u_d2h.force_chain_reg
u_d2h.fetch_force
u_d2h.fetch_chain
u_d2h.fetch_count
u_d2h.fetch_last
