// Metadata unit against its mutated copy

`include "smb_defs.vh"

module m59_miter (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  clear,
    input logic [              `SMB_DADDR_W-1:0] meta_base,
    input logic                                  start_valid,
    input logic [             `SMB_STREAM_W-1:0] start_stream,
    input logic                                  start_pi,
    input logic                                  start_host,
    input logic                                  start_lba4k,
    input logic [                           1:0] start_pitype,
    input logic [                           2:0] start_prchk,
    input logic                                  start_tuple16,
    input logic [                `SMB_PIF_W-1:0] start_pif,
    input logic [                `SMB_STS_W-1:0] start_sts,
    input logic                                  start_stc,
    input logic [                `SMB_SRT_W-1:0] start_srt,
    input logic [                          15:0] start_apptag,
    input logic [                          15:0] start_appmask,
    input logic                                  write_valid,
    input logic [             `SMB_STREAM_W-1:0] write_stream,
    input logic [               `SMB_DATA_W-1:0] write_data,
    input logic [              `SMB_NSTREAM-1:0] commit,
    input logic [              `SMB_NSTREAM-1:0] commit_sector,
    input logic [              `SMB_NSTREAM-1:0] discard,
    input logic                                  load_valid,
    input logic [             `SMB_STREAM_W-1:0] load_stream,
    input logic [`SMB_NSTREAM*2*`SMB_DATA_W-1:0] host_block,
    input logic [              `SMB_NSTREAM-1:0] head_valid,
    input logic [              `SMB_NSTREAM-1:0] head_failed,
    input logic [              `SMB_NSTREAM-1:0] head_closed,
    input logic [   `SMB_NSTREAM*`SMB_TAG_W-1:0] head_tag,
    input logic [            `SMB_NSTREAM*9-1:0] head_rem,
    input logic [            `SMB_NSTREAM*6-1:0] head_block,
    input logic [              `SMB_NSTREAM-1:0] head_tuple16,
    input logic [            `SMB_NSTREAM*2-1:0] head_slot,
    input logic [            `SMB_NSTREAM*6-1:0] head_end,
    input logic                                  block_take,
    input logic                                  block_pull,
    input logic [                          31:0] slot_failed,

    // Results of the shared engine and tuple store
    input logic [               `SMB_DATA_W-1:0] engine_data,
    input logic [              `SMB_GUARD_W-1:0] engine_guard,
    input logic [              `SMB_TUPLE_W-1:0] engine_tuple,
    input logic [                           3:0] engine_errors,
    input logic [              `SMB_TUPLE_W-1:0] tuple_read
);

  localparam N = `SMB_NSTREAM;

  // Drive both copies from the same inputs
`define M59_OUTPUTS(copy)                             \
  logic [     `SMB_NSTREAM-1:0] copy``_check_fail;     \
  logic [    `SMB_STATUS_W-1:0] copy``_check_status;   \
  logic [     `SMB_NSTREAM-1:0] copy``_tuple_room;     \
  logic [   `SMB_NSTREAM*6-1:0] copy``_tuple_boundary; \
  logic                         copy``_take_valid;     \
  logic [    `SMB_STREAM_W-1:0] copy``_take_stream;    \
  logic                         copy``_take_skip;      \
  logic [                  3:0] copy``_take_count;     \
  logic                         copy``_block_valid;    \
  logic [                  4:0] copy``_block_slot;     \
  logic [     `SMB_DADDR_W-1:0] copy``_block_addr;     \
  logic [      `SMB_STRB_W-1:0] copy``_block_strb;     \
  logic [      `SMB_DATA_W-1:0] copy``_block_data;     \
  logic                         copy``_drop_valid;     \
  logic [                  4:0] copy``_drop_slot;      \
  logic [`SMB_NSTREAM*8+`SMB_STATUS_W+`SMB_STREAM_W+`SMB_DADDR_W+`SMB_STRB_W+`SMB_DATA_W+18:0] \
      copy``_out;                                      \
  assign copy``_out = {copy``_check_fail, copy``_check_status, copy``_tuple_room,   \
      copy``_tuple_boundary, copy``_take_valid, copy``_take_stream, copy``_take_skip, \
      copy``_take_count, copy``_block_valid, copy``_block_slot, copy``_block_addr,    \
      copy``_block_strb, copy``_block_data, copy``_drop_valid, copy``_drop_slot};

`define M59_META(copy)                              \
  smb_h2d_meta copy (                               \
      .clk           (clk),                         \
      .rst_n         (rst_n),                       \
      .clear         (clear),                       \
      .meta_base     (meta_base),                   \
      .start_valid   (start_valid),                 \
      .start_stream  (start_stream),                \
      .start_pi      (start_pi),                    \
      .start_host    (start_host),                  \
      .start_lba4k   (start_lba4k),                 \
      .start_pitype  (start_pitype),                \
      .start_prchk   (start_prchk),                 \
      .start_tuple16 (start_tuple16),               \
      .start_pif     (start_pif),                   \
      .start_sts     (start_sts),                   \
      .start_stc     (start_stc),                   \
      .start_srt     (start_srt),                   \
      .start_apptag  (start_apptag),                \
      .start_appmask (start_appmask),               \
      .write_valid   (write_valid),                 \
      .write_stream  (write_stream),                \
      .write_data    (write_data),                  \
      .commit        (commit),                      \
      .commit_sector (commit_sector),               \
      .discard       (discard),                     \
      .load_valid    (load_valid),                  \
      .load_stream   (load_stream),                 \
      .host_block    (host_block),                  \
      .check_fail    (copy``_check_fail),           \
      .check_status  (copy``_check_status),         \
      .tuple_room    (copy``_tuple_room),           \
      .tuple_boundary(copy``_tuple_boundary),       \
      .head_valid    (head_valid),                  \
      .head_failed   (head_failed),                 \
      .head_closed   (head_closed),                 \
      .head_tag      (head_tag),                    \
      .head_rem      (head_rem),                    \
      .head_block    (head_block),                  \
      .head_tuple16  (head_tuple16),                \
      .head_slot     (head_slot),                   \
      .head_end      (head_end),                    \
      .slot_failed   (slot_failed),                 \
      .take_valid    (copy``_take_valid),           \
      .take_stream   (copy``_take_stream),          \
      .take_skip     (copy``_take_skip),            \
      .take_count    (copy``_take_count),           \
      .block_valid   (copy``_block_valid),          \
      .block_slot    (copy``_block_slot),           \
      .block_addr    (copy``_block_addr),           \
      .block_strb    (copy``_block_strb),           \
      .block_data    (copy``_block_data),           \
      .block_take    (block_take),                  \
      .block_pull    (block_pull),                  \
      .drop_valid    (copy``_drop_valid),           \
      .drop_slot     (copy``_drop_slot)             \
  );

  `M59_OUTPUTS(gold)
  `M59_OUTPUTS(gate)
  `M59_META(gold)
  `M59_META(gate)

  // Hold the inputs to the write unit's contract
  m59_contract #(
      .ASSUME(1)
  ) u_contract (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .start_valid (start_valid),
      .start_stream(start_stream),
      .write_valid (write_valid),
      .write_stream(write_stream),
      .commit      (commit),
      .discard     (discard),
      .head_valid  (head_valid)
  );

  // Follow the streams whose start has reached the stream state, now and one and two
  // cycles back
  logic         run;
  logic         run_d3_reg;
  logic [N-1:0] started_d3_reg;
  logic [N-1:0] applied;
  logic [N-1:0] applied_d1;
  logic [N-1:0] applied_d2;

  always_ff @(posedge clk) begin
    run_d3_reg     <= u_contract.run_d2_reg;
    started_d3_reg <= u_contract.started_d2_reg;
  end

  assign run = rst_n && !clear;
  assign applied = u_contract.run_d1_reg ? u_contract.started_d1_reg : {N{1'b0}};
  assign applied_d1 = u_contract.run_d2_reg ? u_contract.started_d2_reg : {N{1'b0}};
  assign applied_d2 = run_d3_reg ? started_d3_reg : {N{1'b0}};

  // Keep the start history consistent
  always_comb begin
    if (u_contract.run_d1_reg) begin
      history_1 : assert ((u_contract.started_d1_reg & ~u_contract.started_reg) == {N{1'b0}});
    end else begin
      history_1_reset : assert (u_contract.started_reg == {N{1'b0}});
    end
    if (u_contract.run_d2_reg) begin
      history_2 : assert ((u_contract.started_d2_reg & ~u_contract.started_d1_reg) == {N{1'b0}});
    end else begin
      history_2_reset : assert (u_contract.started_d1_reg == {N{1'b0}});
    end
    if (run_d3_reg) begin
      history_3 : assert ((started_d3_reg & ~u_contract.started_d2_reg) == {N{1'b0}});
    end else begin
      history_3_reset : assert (u_contract.started_d2_reg == {N{1'b0}});
    end
  end

  // Compare the ports
  always_comb begin
    ports : assert (gold_out == gate_out);
  end

  // Feed the shared engine and tuple store alike from both copies
  always_comb begin
    engine_valid : assert (gold.u_pi.in_valid == gate.u_pi.in_valid);
    if (gold.u_pi.in_valid) begin
      engine_inputs : assert ({gold.u_pi.in_data, gold.u_pi.in_first, gold.u_pi.in_last,
          gold.u_pi.in_guard, gold.u_pi.in_check, gold.u_pi.in_tuple, gold.u_pi.in_srt,
          gold.u_pi.in_apptag, gold.u_pi.in_appmask, gold.u_pi.in_pitype, gold.u_pi.in_pif,
          gold.u_pi.in_sts, gold.u_pi.in_prchk, gold.u_pi.in_stc, gold.u_pi.in_user} ==
          {gate.u_pi.in_data, gate.u_pi.in_first, gate.u_pi.in_last, gate.u_pi.in_guard,
          gate.u_pi.in_check, gate.u_pi.in_tuple, gate.u_pi.in_srt, gate.u_pi.in_apptag,
          gate.u_pi.in_appmask, gate.u_pi.in_pitype, gate.u_pi.in_pif, gate.u_pi.in_sts,
          gate.u_pi.in_prchk, gate.u_pi.in_stc, gate.u_pi.in_user});
    end
    store_write : assert (gold.u_tuples.wr_en == gate.u_tuples.wr_en);
    if (gold.u_tuples.wr_en) begin
      store_write_data : assert ({gold.u_tuples.wr_addr, gold.u_tuples.wr_data} ==
          {gate.u_tuples.wr_addr, gate.u_tuples.wr_data});
    end
    store_read : assert (gold.u_tuples.rd_en == gate.u_tuples.rd_en);
    if (gold.u_tuples.rd_en) begin
      store_read_addr : assert (gold.u_tuples.rd_addr == gate.u_tuples.rd_addr);
    end
  end

  // Relate the two copies
  // A stream not yet applied keeps the faked settings in the mutated copy, and its write
  // count may be one lower there when the engine finished a tuple of the stream in the
  // cycle after a one-cycle clear. Every other register is the same in both.
  genvar k;

  generate
    for (k = 0; k < N; k = k + 1) begin : g_stream
      always_comb begin
        if (applied[k]) begin
          applied_settings : assert ({gold.pi_en_reg[k], gold.host_reg[k], gold.lba4k_reg[k],
              gold.tuple16_reg[k], gold.stc_reg[k], gold.pitype_reg[k], gold.prchk_reg[k],
              gold.pif_reg[k], gold.sts_reg[k], gold.apptag_reg[k], gold.appmask_reg[k]} ==
              {gate.pi_en_reg[k], gate.host_reg[k], gate.lba4k_reg[k], gate.tuple16_reg[k],
              gate.stc_reg[k], gate.pitype_reg[k], gate.prchk_reg[k], gate.pif_reg[k],
              gate.sts_reg[k], gate.apptag_reg[k], gate.appmask_reg[k]});
          applied_srt : assert ({gold.srt_reg[k], gold.srt_checkpoint_reg[k]} ==
              {gate.srt_reg[k], gate.srt_checkpoint_reg[k]});
        end
        if (applied[k] || !u_contract.run_d1_reg) begin
          applied_tuple_wr : assert (gold.tuple_wr_reg[k] == gate.tuple_wr_reg[k]);
        end else if (gold.tuple_wr_reg[k] != gate.tuple_wr_reg[k]) begin
          early_tuple_wr : assert ((gold.tuple_wr_reg[k] == 6'd1) && (gate.tuple_wr_reg[k] == 6'd0));
          early_tuple_rd : assert (gold.tuple_rd_reg[k] == 6'd0);
          early_block : assert ((gold.block_state_reg == 2'd0) || (gold.block_stream_reg != k));
        end
        same_state : assert ({gold.entry_reg[k], gold.entry_checkpoint_reg[k], gold.guard_reg[k],
            gold.guard_checkpoint_reg[k], gold.host_index_reg[k], gold.tuple_boundary_reg[k],
            gold.tuple_rd_reg[k], gold.mark_new_reg[k], gold.mark_entry_reg[k],
            gold.mark_srt_reg[k], gold.mark_tuple_reg[k]} == {gate.entry_reg[k],
            gate.entry_checkpoint_reg[k], gate.guard_reg[k], gate.guard_checkpoint_reg[k],
            gate.host_index_reg[k], gate.tuple_boundary_reg[k], gate.tuple_rd_reg[k],
            gate.mark_new_reg[k], gate.mark_entry_reg[k], gate.mark_srt_reg[k],
            gate.mark_tuple_reg[k]});

        // Tie the delayed start, commit and discard to the contract
        if (u_contract.started_reg[k] && !applied[k]) begin
          start_pending : assert (gold.start_valid_reg && (gold.start_stream_reg == k));
        end
        if (gold.commit_reg[k]) begin
          commit_started : assert (applied[k] && applied_d2[k] && (gold.snap2_stream_reg == k));
        end
        if (gold.discard_reg[k]) begin
          discard_started : assert (applied[k]);
        end
      end
    end
  endgenerate

  always_comb begin
    // Match the delayed inputs, except the start flag right after a reset or clear
    if (u_contract.run_d1_reg) begin
      same_start_flag : assert (gold.start_valid_reg == gate.start_valid_reg);
    end else begin
      reset_start_flag : assert (!gold.start_valid_reg);
    end
    same_inputs : assert ({gold.start_stream_reg, gold.start_pi_reg, gold.start_host_reg,
        gold.start_lba4k_reg, gold.start_pitype_reg, gold.start_prchk_reg,
        gold.start_tuple16_reg, gold.start_pif_reg, gold.start_sts_reg, gold.start_stc_reg,
        gold.start_srt_reg, gold.start_apptag_reg, gold.start_appmask_reg, gold.write_valid_reg,
        gold.write_stream_reg, gold.write_data_reg, gold.commit_reg, gold.commit_sector_reg,
        gold.discard_reg, gold.load_valid_reg, gold.load_stream_reg} == {gate.start_stream_reg,
        gate.start_pi_reg, gate.start_host_reg, gate.start_lba4k_reg, gate.start_pitype_reg,
        gate.start_prchk_reg, gate.start_tuple16_reg, gate.start_pif_reg, gate.start_sts_reg,
        gate.start_stc_reg, gate.start_srt_reg, gate.start_apptag_reg, gate.start_appmask_reg,
        gate.write_valid_reg, gate.write_stream_reg, gate.write_data_reg, gate.commit_reg,
        gate.commit_sector_reg, gate.discard_reg, gate.load_valid_reg, gate.load_stream_reg});
    if (gold.write_valid_reg) begin
      write_started : assert (applied[gold.write_stream_reg]);
    end

    // Match the snapshots wherever their stream was applied when they were taken
    same_snapshots : assert ({gold.snap1_stream_reg, gold.snap1_close_reg,
        gold.snap1_entry_reg, gold.snap2_stream_reg, gold.snap2_close_reg, gold.snap2_entry_reg,
        gold.snap2_guard_reg} == {gate.snap1_stream_reg, gate.snap1_close_reg,
        gate.snap1_entry_reg, gate.snap2_stream_reg, gate.snap2_close_reg, gate.snap2_entry_reg,
        gate.snap2_guard_reg});
    if (gold.snap1_close_reg) begin
      snap1_started : assert (applied_d1[gold.snap1_stream_reg]);
    end
    if (gold.snap2_close_reg) begin
      snap2_started : assert (applied_d2[gold.snap2_stream_reg]);
    end
    if (u_contract.run_d1_reg) begin
      snap1_stream : assert (gold.snap1_stream_reg == u_contract.write_stream_d2_reg);
    end
    if (!u_contract.run_d1_reg || applied_d1[gold.snap1_stream_reg]) begin
      same_snap1_srt : assert (gold.snap1_srt_reg == gate.snap1_srt_reg);
    end
    if (!u_contract.run_d1_reg || applied_d1[gold.snap2_stream_reg]) begin
      same_snap2_tuple : assert (gold.snap2_tuple_reg == gate.snap2_tuple_reg);
    end
    if (!u_contract.run_d1_reg || !u_contract.run_d2_reg || applied_d2[gold.snap2_stream_reg]) begin
      same_snap2_srt : assert (gold.snap2_srt_reg == gate.snap2_srt_reg);
    end

    // Match the engine and the assembly
    same_engine : assert ({gold.u_pi.out_valid, gold.u_pi.out_last} ==
        {gate.u_pi.out_valid, gate.u_pi.out_last});
    if (gold.u_pi.out_valid) begin
      same_engine_user : assert (gold.u_pi.out_user == gate.u_pi.out_user);
      engine_started : assert (!u_contract.run_d1_reg || applied[gold.u_pi.out_user[2:0]]);
    end
    same_block : assert ({gold.block_state_reg, gold.block_stream_reg, gold.block_slot_reg,
        gold.block_tuple16_reg, gold.block_count_reg, gold.block_read_reg, gold.block_fill_reg,
        gold.block_pending_reg, gold.block_addr_reg, gold.block_data_reg,
        gold.u_pick.last_reg} == {gate.block_state_reg, gate.block_stream_reg,
        gate.block_slot_reg, gate.block_tuple16_reg, gate.block_count_reg, gate.block_read_reg,
        gate.block_fill_reg, gate.block_pending_reg, gate.block_addr_reg, gate.block_data_reg,
        gate.u_pick.last_reg});
  end

endmodule

// Take the stand-ins first, then the unit of each copy
config m59_config;
  design work.m59_miter;
  instance m59_miter.gold liblist proof gold;
  instance m59_miter.gate liblist proof work;
endconfig
