[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
~prove: read_slang -D FORMAL smb_fifo.v smb_rr_pick.v smb_h2d_drain.v formal_start.sv drain_harness.sv --top drain_harness
prove: read_slang -D FORMAL smb_fifo.v smb_rr_pick.v smb_h2d_drain.v formal_start.sv drain_harness.sv drain_inv.sv --top drain_harness
prep -top drain_harness
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../build/formal/small/smb_defs.vh
../../rtl/smb_fifo.v
../../rtl/smb_rr_pick.v
../../rtl/smb_h2d_drain.v
formal_start.sv
drain_harness.sv
formal_inv.svh
prove: drain_inv.sv
