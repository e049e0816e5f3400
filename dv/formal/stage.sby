[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: timeout 600
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL smb_h2d_stream.v stage_harness.sv --top stage_harness
prep -top stage_harness
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq
prove: chformal -remove c:p_order c:p_occupancy c:p_write_room c:p_reload_bnd c:p_reload_fill c:p_start_clean c:p_drop_stale c:p_take_fresh

[files]
../../rtl/smb_defs.vh
../../rtl/smb_h2d_stream.v
stage_harness.sv
