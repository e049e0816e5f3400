// Staging stream invariants

// The proof reads each invariant as an immediate assertion and the simulator as a
// concurrent one, so both check the same expression.
`ifdef FORMAL
`define STAGE_INV(name, expr) \
  always_comb begin \
    if (check) begin \
      name : assert (expr); \
    end \
  end
`else
`define STAGE_INV(name, expr) \
  name : assert property (@(posedge clk) disable iff (!check) (expr));
`endif

module stage_inv (
    input logic clk,
    input logic rst_n
);

  localparam ST_IDLE = 2'd0;
  localparam ST_ACTIVE = 2'd1;
  localparam ST_FAIL = 2'd2;

  logic check;

`ifdef FORMAL
  assign check = stage_harness.init_done && rst_n;
`else
  assign check = rst_n;
`endif

  // Stream state
  wire  [ 1:0] state = stage_harness.u_stream.state_reg;
  wire  [ 6:0] wr_ptr = stage_harness.u_stream.wr_ptr_reg;
  wire  [ 5:0] fill = stage_harness.u_stream.fill_reg;
  wire  [ 6:0] bnd_ptr = stage_harness.u_stream.boundary_ptr_reg;
  wire  [ 5:0] bnd_fill = stage_harness.u_stream.boundary_fill_reg;
  wire  [12:0] issue_pos = stage_harness.u_stream.issue_pos_reg;
  wire  [ 3:0] queue_head = stage_harness.u_stream.queue_head_reg;
  wire  [ 3:0] queue_tail = stage_harness.u_stream.queue_tail_reg;
  wire  [ 2:0] beat_idx = stage_harness.u_stream.beat_idx_reg;
  wire  [ 3:0] out_reads = stage_harness.u_stream.out_reads_reg;
  wire  [ 6:0] out_beats = stage_harness.u_stream.out_beats_reg;
  wire  [ 6:0] drop = stage_harness.u_stream.drop_reg;
  wire         issue_loaded = stage_harness.u_stream.issue_loaded_reg;
  wire  [12:0] issue_left = stage_harness.u_stream.issue_left_reg;
  wire  [ 2:0] page_head = stage_harness.u_stream.page_head_reg;
  wire  [ 2:0] page_issue = stage_harness.u_stream.page_issue_reg;
  wire  [ 2:0] page_tail = stage_harness.u_stream.page_tail_reg;
  wire  [ 3:0] page_last = stage_harness.u_stream.page_last_reg;
  wire         seen_last = stage_harness.u_stream.seen_last_reg;
  wire         check1_valid = stage_harness.u_stream.check1_valid_reg;
  wire  [12:0] check1_pos = {stage_harness.u_stream.check1_ptr_reg, stage_harness.u_stream.check1_fill_reg};
  wire         check2_valid = stage_harness.u_stream.check2_valid_reg;
  wire         check1_end = check1_valid && stage_harness.u_stream.check1_end_reg;
  wire         check2_end = check2_valid && stage_harness.u_stream.check2_end_reg;
  wire  [ 2:0] pending_ends = {2'd0, check1_end} + {2'd0, check2_end};
  logic        ahead_1;
  logic        ahead_2;
  wire  [12:0] check2_pos = {stage_harness.u_stream.check2_ptr_reg, stage_harness.u_stream.check2_fill_reg};

  // Read model of the harness
  wire  [ 3:0] rq_count = stage_harness.rq_count;
  wire  [ 2:0] rq_head = stage_harness.rq_head;
  wire  [ 2:0] rq_tail = stage_harness.rq_tail;
  wire  [23:0] rq_len = stage_harness.rq_len;
  wire  [ 7:0] rq_stale = stage_harness.rq_stale;
  wire  [ 2:0] rq_beat = stage_harness.rq_beat;
  wire  [ 6:0] rd_ptr = stage_harness.rd_ptr;
  wire  [12:0] mark = stage_harness.mark_reg;
  wire  [12:0] pos_past = stage_harness.pos_past;
  wire         taken_1 = stage_harness.taken_1;
  wire         taken_2 = stage_harness.taken_2;
  wire         walk_done = stage_harness.walk_done;

  // Count the live reads, the stale reads ahead of them and their bytes and beats
  wire  [ 3:0] queue_count = queue_tail - queue_head;
  logic [ 3:0] stale_count;
  logic        stale_prefix;
  logic        fresh_match;
  logic        lanes_ok;
  logic [12:0] live_bytes;
  logic [ 6:0] stale_beats;
  logic [ 6:0] all_beats;
  logic [ 2:0] page_step;
  logic        page_order;
  logic        last_only_end;
  logic        page_lengths;

  always_comb begin
    stale_count = 4'd0;
    stale_prefix = 1'b1;
    stale_beats = 7'd0;
    all_beats = 7'd0;
    for (int j = 0; j < 8; j++) begin
      logic [2:0] read;
      read = rq_head + 3'(j);
      if (j < rq_count) begin
        all_beats = all_beats + {4'd0, rq_len[3*read+:3]} + 7'd1;
        if (rq_stale[read]) begin
          stale_prefix = stale_prefix && (stale_count == 4'(j));
          stale_count = stale_count + 4'd1;
          stale_beats = stale_beats + {4'd0, rq_len[3*read+:3]} + 7'd1;
        end
      end
    end
    if (rq_count != 4'd0) begin
      all_beats = all_beats - {4'd0, rq_beat};
      if (stale_count != 4'd0) begin
        stale_beats = stale_beats - {4'd0, rq_beat};
      end
    end

    page_step = pending_ends;
    page_order = 1'b1;
    last_only_end = 1'b1;
    page_lengths = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if ((3'(k) + 3'd1 < page_tail - page_head) && page_last[2'(page_head+3'(k))]) begin
        last_only_end = 1'b0;
      end
      if ((3'(k) < page_tail - page_head) &&
          (stage_harness.u_stream.page_len_reg[2'(page_head+3'(k))] == 13'd0)) begin
        page_lengths = 1'b0;
      end
    end

    fresh_match = 1'b1;
    lanes_ok = 1'b1;
    live_bytes = 13'd0;
    for (int j = 0; j < 8; j++) begin
      logic [2:0] entry;
      logic [2:0] slot;
      logic [8:0] span;
      entry = queue_head[2:0] + 3'(j);
      slot = rq_head + stale_count[2:0] + 3'(j);
      span = {stage_harness.u_stream.queue_beats_reg[entry],
              stage_harness.u_stream.queue_last_reg[entry]};
      if (j < queue_count) begin
        page_order = page_order &&
            ({1'b0, stage_harness.u_stream.queue_page_reg[entry] - page_head[1:0]} == page_step);
        page_step = page_step + {2'd0, stage_harness.u_stream.queue_page_end_reg[entry]};
        fresh_match = fresh_match &&
            (rq_len[3*slot+:3] == stage_harness.u_stream.queue_beats_reg[entry]);
        lanes_ok = lanes_ok && (span >= {3'd0, stage_harness.u_stream.queue_first_reg[entry]});
        if (!stage_harness.u_stream.queue_meta_reg[entry]) begin
          live_bytes = live_bytes + {4'd0, span} -
              {7'd0, stage_harness.u_stream.queue_first_reg[entry]} + 13'd1;
        end
      end
    end
    if ((queue_count != 4'd0) && (beat_idx != 3'd0) &&
        !stage_harness.u_stream.queue_meta_reg[queue_head[2:0]]) begin
      live_bytes = live_bytes - {4'd0, beat_idx, 6'd0} +
          {7'd0, stage_harness.u_stream.queue_first_reg[queue_head[2:0]]};
    end
  end

  // Positions measured from the read pointer
  wire [12:0] wr_pos = {wr_ptr, fill};
  wire [12:0] bnd_pos = {bnd_ptr, bnd_fill};
  wire [12:0] rd_pos = {rd_ptr, 6'd0};
  wire [12:0] bnd_dist = bnd_pos - rd_pos;
  wire [12:0] wr_dist = wr_pos - rd_pos;
  wire [12:0] issue_dist = issue_pos - rd_pos;

  // The closing beat of a command that ends inside an entry writes that entry and steps
  // the write pointer past it, one entry ahead of the byte position.
  always_ff @(posedge clk) begin
    if (!rst_n || stage_harness.clear) begin
      ahead_1 <= 1'b0;
      ahead_2 <= 1'b0;
    end else begin
      ahead_1 <= stage_harness.beat_accept && stage_harness.u_stream.tail_write &&
          !stage_harness.u_stream.sum[6];
      ahead_2 <= ahead_1;
    end
  end

  wire        tail_ahead = (check1_valid && ahead_1) || (check2_valid && ahead_2);
  wire [12:0] wr_byte_pos = wr_pos - (tail_ahead ? 13'd64 : 13'd0);
  wire [12:0] wr_byte_dist = wr_byte_pos - rd_pos;
  wire active = (state == ST_ACTIVE);

  // State encoding and read counts
  `STAGE_INV(i_state, state != 2'd3)
  `STAGE_INV(i_rq_count, (rq_count <= 4'd8) && (rq_tail == rq_head + rq_count[2:0]))
  `STAGE_INV(i_out_reads, out_reads == rq_count)
  `STAGE_INV(i_queue_count, queue_count + stale_count == rq_count)

  // Stale reads come first, and every read is stale outside a live command
  `STAGE_INV(i_stale_prefix, stale_prefix)
  `STAGE_INV(i_stale_all, active || (stale_count == rq_count))
  `STAGE_INV(i_idle_empty, (state != ST_IDLE) || (rq_count == 4'd0))

  // Beats in flight and beats still to drop
  `STAGE_INV(i_out_beats, out_beats == all_beats)
  `STAGE_INV(i_drop, drop == stale_beats)
  `STAGE_INV(i_beat_index, (stale_count != 4'd0) || (queue_count == 4'd0) || (beat_idx == rq_beat))
  `STAGE_INV(i_beat_start, ((stale_count == 4'd0) && (queue_count != 4'd0)) || (beat_idx == 3'd0))
  `STAGE_INV(i_beat_range, (rq_count == 4'd0) ? (rq_beat == 3'd0) : (rq_beat <= rq_len[3*rq_head+:3]))

  // Live reads match the harness and carry at least one byte
  `STAGE_INV(i_fresh_match, fresh_match)
  `STAGE_INV(i_lanes, lanes_ok)
  `STAGE_INV(i_issue_left, !active || !issue_loaded || (issue_left != 13'd0))
  `STAGE_INV(i_page_lengths, !active || page_lengths)

  // Live reads walk the recorded pages in order, and only the newest page may be last
  wire [2:0] page_count = page_tail - page_head;
  wire [2:0] page_issued = page_issue - page_head;
  `STAGE_INV(i_page_count, !active || ((page_count <= 3'd4) && (page_issued <= page_count)))
  `STAGE_INV(i_page_loaded, !active || !issue_loaded || (page_issue != page_tail))
  `STAGE_INV(i_page_order, !active || page_order)
  `STAGE_INV(i_page_issue, !active || (page_step == page_issued))
  `STAGE_INV(i_page_open, !active || (queue_count == 4'd0) || issue_loaded ||
             stage_harness.u_stream.queue_meta_end_reg[queue_tail[2:0]-3'd1])
  `STAGE_INV(i_page_last, !active || last_only_end)
  `STAGE_INV(i_page_stale, !active || (stale_count == 4'd0) || (page_count != 3'd0))
  `STAGE_INV(i_page_walk, (state == ST_IDLE) || (seen_last == walk_done))
  `STAGE_INV(i_page_final, !active || (page_count == 3'd0) || !page_last[2'(page_tail-3'd1)] || walk_done)

  // Issue position is the write position plus the bytes still to land
  `STAGE_INV(i_issue_pos, !active || (issue_pos == wr_byte_pos + live_bytes))

  // Read, boundary, write and issue positions stay in order within one segment
  `STAGE_INV(i_bnd_order, bnd_dist <= wr_dist)
  `STAGE_INV(i_wr_order, !active || (wr_byte_dist <= issue_dist))
  `STAGE_INV(i_issue_room, !active || (issue_dist <= 13'd4159))
  `STAGE_INV(i_wr_room, wr_dist <= 13'd4159)
  `STAGE_INV(i_rest_clean, active || (wr_pos == bnd_pos))
  `STAGE_INV(i_pages_done, !active || (page_count != 3'd0) || (wr_pos == bnd_pos))

  // Beats waiting for their check hold the position they left
  `STAGE_INV(i_check1, (check1_valid == taken_1) && (!check1_valid || (check1_pos == wr_pos)))
  `STAGE_INV(i_check2, (check2_valid == taken_2) && (!check2_valid || (check2_pos == pos_past)))

  // Last commit or start mark is the boundary
  `STAGE_INV(i_mark, mark == bnd_pos)

endmodule

bind stage_harness stage_inv u_inv (
    .clk  (clk),
    .rst_n(rst_n)
);

`undef STAGE_INV
