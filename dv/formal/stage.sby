[tasks]
prove
prove_seg
bmc
bmc16
cover
bmc_seg
cover_seg

[options]
prove: mode prove
prove: depth 3
prove_seg: mode prove
prove_seg: depth 4
bmc: mode bmc
bmc: depth 16
bmc16: mode bmc
bmc16: depth 14
cover: mode cover
cover: depth 40
bmc_seg: mode bmc
bmc_seg: depth 20
cover_seg: mode cover
cover_seg: depth 40

[engines]
prove: smtbmc yices
prove_seg: smtbmc bitwuzla
bmc: smtbmc bitwuzla
bmc16: smtbmc bitwuzla
cover: smtbmc bitwuzla
bmc_seg: smtbmc bitwuzla
cover_seg: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL smb_h2d_stream.v formal_start.sv stage_harness.sv stage_inv.sv --top stage_harness
prove_seg: read_slang -D FORMAL -G SEG_W=3 smb_h2d_stream.v formal_start.sv stage_harness.sv stage_inv.sv --top stage_harness
bmc: read_slang -D FORMAL -G TUPLE16=0 smb_h2d_stream.v formal_start.sv stage_harness.sv --top stage_harness
bmc16: read_slang -D FORMAL smb_h2d_stream.v formal_start.sv stage_harness.sv --top stage_harness
cover: read_slang -D FORMAL smb_h2d_stream.v formal_start.sv stage_harness.sv --top stage_harness
bmc_seg: read_slang -D FORMAL -G SEG_W=3 -G TUPLE16=0 smb_h2d_stream.v formal_start.sv stage_harness.sv --top stage_harness
cover_seg: read_slang -D FORMAL -G SEG_W=3 smb_h2d_stream.v formal_start.sv stage_harness.sv --top stage_harness
cover_seg: chformal -remove c:c_rollback c:c_drop c:c_full c:c_refetch_commit
prep -top stage_harness
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq
bmc: chformal -remove c:p_meta_room
bmc_seg: chformal -remove c:p_meta_room
prove: chformal -remove c:p_order c:p_occupancy c:p_write_room c:p_reload_bnd c:p_reload_fill c:p_start_clean c:p_drop_stale c:p_take_fresh
prove: chformal -remove c:*i_queue_count c:*i_stale_* c:*i_idle_empty c:*i_out_beats c:*i_drop c:*i_beat_* c:*i_fresh_match c:*i_lanes c:*i_issue_* c:*i_page_* c:*i_bnd_order c:*i_wr_* c:*i_rest_clean c:*i_pages_done c:*i_mark
prove: chformal -remove c:p_commit_fresh c:p_meta_room c:*i_fresh c:*i_past_order c:*i_check_idle c:*i_check_page c:*i_check_drop c:*i_ahead c:*i_close_* c:*i_walk_left c:*i_end_* c:*i_live_room

[files]
../../rtl/smb_defs.vh
../../rtl/smb_h2d_stream.v
formal_start.sv
stage_harness.sv
formal_inv.svh
prove: stage_inv.sv
prove_seg: stage_inv.sv
