[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: timeout 600
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL smb_fifo.v smb_rr_pick.v smb_h2d_drain.v drain_harness.sv --top drain_harness
prep -top drain_harness
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq
prove: chformal -remove c:*q_order c:*q_read_claimed c:*q_skip_target c:q_write_order

[files]
../../build/formal/small/smb_defs.vh
../../rtl/smb_fifo.v
../../rtl/smb_rr_pick.v
../../rtl/smb_h2d_drain.v
drain_harness.sv
