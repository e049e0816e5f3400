[tasks]
prove_small small
induct_small small
bmc_small small
cover_small small

[options]
prove_small: mode prove
prove_small: timeout 600
induct_small: mode prove
induct_small: depth 5
bmc_small: mode bmc
bmc_small: depth 16
cover_small: mode cover
cover_small: depth 30

[engines]
prove_small: abc pdr
induct_small: smtbmc bitwuzla
bmc_small: smtbmc bitwuzla
cover_small: smtbmc bitwuzla

[script]
~induct_small: read_slang -D FORMAL smb_ram_1r1w.v smb_fifo.v smb_ctag_tagq.v smb_ctag_pool.v formal_start.sv pool_harness.sv --top pool_harness
induct_small: read_slang -D FORMAL smb_ram_1r1w.v smb_fifo.v smb_ctag_tagq.v smb_ctag_pool.v formal_start.sv pool_harness.sv pool_inv.sv --top pool_harness
prep -top pool_harness
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq
prove_small: chformal -remove c:p_exclusive c:p_ready_bound
bmc_small: chformal -remove c:p_avail c:p_admin_count c:p_inflight_nz
induct_small: chformal -remove c:p_admin_count c:p_inflight_nz

[files]
small: ../../build/formal/small/smb_defs.vh
../../rtl/smb_ram_1r1w.v
../../rtl/smb_fifo.v
../../rtl/smb_ctag_tagq.v
../../rtl/smb_ctag_pool.v
formal_start.sv
pool_harness.sv
formal_inv.svh
induct_small: pool_inv.sv
