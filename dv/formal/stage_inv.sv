// Staging stream invariants

`include "formal_inv.svh"

module stage_inv #(
    parameter SEG_W = 6
) (
    input logic clk,
    input logic rst_n
);

  localparam POS_W = SEG_W + 7;
  localparam SEG = 1 << SEG_W;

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
  wire  [SEG_W:0] wr_ptr = stage_harness.u_stream.wr_ptr_reg;
  wire  [ 5:0] fill = stage_harness.u_stream.fill_reg;
  wire  [SEG_W:0] bnd_ptr = stage_harness.u_stream.boundary_ptr_reg;
  wire  [ 5:0] bnd_fill = stage_harness.u_stream.boundary_fill_reg;
  wire  [POS_W-1:0] issue_pos = stage_harness.u_stream.issue_pos_reg;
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
  wire  [POS_W-1:0] check1_pos = {stage_harness.u_stream.check1_ptr_reg, stage_harness.u_stream.check1_fill_reg};
  wire         check2_valid = stage_harness.u_stream.check2_valid_reg;
  wire         check1_end = check1_valid && stage_harness.u_stream.check1_end_reg;
  wire         check2_end = check2_valid && stage_harness.u_stream.check2_end_reg;
  wire  [ 2:0] pending_ends = {2'd0, check1_end} + {2'd0, check2_end};
  logic        ahead_1;
  logic        ahead_2;
  wire  [POS_W-1:0] check2_pos = {stage_harness.u_stream.check2_ptr_reg, stage_harness.u_stream.check2_fill_reg};

  // Read model of the harness
  wire  [ 3:0] rq_count = stage_harness.rq_count;
  wire  [ 2:0] rq_head = stage_harness.rq_head;
  wire  [ 2:0] rq_tail = stage_harness.rq_tail;
  wire  [23:0] rq_len = stage_harness.rq_len;
  wire  [ 7:0] rq_stale = stage_harness.rq_stale;
  wire  [ 2:0] rq_beat = stage_harness.rq_beat;
  wire  [SEG_W:0] rd_ptr = stage_harness.rd_ptr;
  wire  [POS_W-1:0] mark = stage_harness.mark_reg;
  wire  [POS_W-1:0] pos_past = stage_harness.pos_past;
  wire         taken_1 = stage_harness.taken_1;
  wire         taken_2 = stage_harness.taken_2;
  wire         walk_done = stage_harness.walk_done;

  // Count the live reads, the stale reads ahead of them and their bytes and beats
  wire  [ 3:0] queue_count = queue_tail - queue_head;
  logic [ 3:0] stale_count;
  logic        stale_prefix;
  logic        fresh_match;
  logic        lanes_ok;
  logic [     13:0] live_bytes;
  logic [ 6:0] stale_beats;
  logic [ 6:0] all_beats;
  logic [ 2:0] page_step;
  logic        page_order;
  logic        last_only_end;
  logic        page_lengths;
  logic        recorded_ok;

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
    recorded_ok = 1'b1;
    lanes_ok = 1'b1;
    live_bytes = '0;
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
        recorded_ok = recorded_ok && (page_step < page_tail - page_head);
        page_step = page_step + {2'd0, stage_harness.u_stream.queue_page_end_reg[entry]};
        fresh_match = fresh_match &&
            (rq_len[3*slot+:3] == stage_harness.u_stream.queue_beats_reg[entry]);
        lanes_ok = lanes_ok && (span >= {3'd0, stage_harness.u_stream.queue_first_reg[entry]});
        recorded_ok = recorded_ok && !(stage_harness.u_stream.queue_meta_reg[entry] &&
                                   stage_harness.u_stream.queue_page_end_reg[entry]);
        if (!stage_harness.u_stream.queue_meta_reg[entry]) begin
          live_bytes = live_bytes + 14'(span) -
              14'(stage_harness.u_stream.queue_first_reg[entry]) + 14'd1;
        end
      end
    end
    if ((queue_count != 4'd0) && (beat_idx != 3'd0) &&
        !stage_harness.u_stream.queue_meta_reg[queue_head[2:0]]) begin
      live_bytes = live_bytes - 14'({beat_idx, 6'd0}) +
          14'(stage_harness.u_stream.queue_first_reg[queue_head[2:0]]);
    end
  end

  // Positions measured from the read pointer
  wire [POS_W-1:0] wr_pos = {wr_ptr, fill};
  wire [POS_W-1:0] bnd_pos = {bnd_ptr, bnd_fill};
  wire [POS_W-1:0] rd_pos = {rd_ptr, 6'd0};
  wire [POS_W-1:0] bnd_dist = bnd_pos - rd_pos;
  wire [POS_W-1:0] wr_dist = wr_pos - rd_pos;
  wire [POS_W-1:0] issue_dist = issue_pos - rd_pos;

  // Room of a whole segment, and the partial beat held past it
  localparam [POS_W-1:0] ROOM_END = POS_W'(((1 << SEG_W) + 1) * 64 - 1);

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
  wire [POS_W-1:0] wr_byte_pos = wr_pos - (tail_ahead ? POS_W'(64) : POS_W'(0));
  wire [POS_W-1:0] wr_byte_dist = wr_byte_pos - rd_pos;
  wire active = (state == ST_ACTIVE);

  // Every page end ahead, in the check stages or still to arrive, lies at the boundary
  // plus the lengths of the pages up to it
  logic [POS_W-1:0] page_end_at[0:3];
  logic             ends_ok;

  always_comb begin
    logic [POS_W-1:0] at;
    logic [      2:0] step;
    logic [      2:0] entry;
    logic [      8:0] span;
    at = '0;
    for (int k = 0; k < 4; k++) begin
      at = at + POS_W'(stage_harness.u_stream.page_len_reg[2'(page_head+3'(k))]);
      page_end_at[k] = bnd_pos + at;
    end
    ends_ok = 1'b1;
    step = 3'd0;
    if (check2_end) begin
      ends_ok = ends_ok && ((check2_pos - (ahead_2 ? POS_W'(64) : POS_W'(0))) == page_end_at[0]);
      step = 3'd1;
    end
    if (check1_end) begin
      ends_ok = ends_ok &&
          ((check1_pos - (ahead_1 ? POS_W'(64) : POS_W'(0))) == page_end_at[step[1:0]]);
      step = step + 3'd1;
    end
    at = wr_byte_pos;
    for (int j = 0; j < 8; j++) begin
      entry = queue_head[2:0] + 3'(j);
      span = {stage_harness.u_stream.queue_beats_reg[entry],
              stage_harness.u_stream.queue_last_reg[entry]};
      if ((j < queue_count) && !stage_harness.u_stream.queue_meta_reg[entry]) begin
        if ((j == 0) && (beat_idx != 3'd0)) begin
          at = at + POS_W'(span) + POS_W'(1) - POS_W'({beat_idx, 6'd0});
        end else begin
          at = at + POS_W'(span) + POS_W'(1) -
              POS_W'(stage_harness.u_stream.queue_first_reg[entry]);
        end
        if (stage_harness.u_stream.queue_page_end_reg[entry]) begin
          ends_ok = ends_ok && (at == page_end_at[step[1:0]]);
          step = step + 3'd1;
        end
      end
    end
  end

  `FORMAL_INV(i_page_ends, !active || ends_ok)

  // State encoding and read counts
  `FORMAL_INV(i_state, state != 2'd3)
  `FORMAL_INV(i_rq_count, (rq_count <= 4'd8) && (rq_tail == rq_head + rq_count[2:0]))
  `FORMAL_INV(i_out_reads, out_reads == rq_count)
  `FORMAL_INV(i_queue_count, queue_count + stale_count == rq_count)

  // Stale reads come first, and every read is stale outside a live command
  `FORMAL_INV(i_stale_prefix, stale_prefix)
  `FORMAL_INV(i_stale_all, active || (stale_count == rq_count))
  `FORMAL_INV(i_idle_empty, (state != ST_IDLE) || (rq_count == 4'd0))

  // Beats in flight and beats still to drop
  `FORMAL_INV(i_out_beats, out_beats == all_beats)
  `FORMAL_INV(i_drop, drop == stale_beats)
  `FORMAL_INV(i_beat_index, (stale_count != 4'd0) || (queue_count == 4'd0) || (beat_idx == rq_beat))
  `FORMAL_INV(i_beat_start, ((stale_count == 4'd0) && (queue_count != 4'd0)) || (beat_idx == 3'd0))
  `FORMAL_INV(i_beat_range, (rq_count == 4'd0) ? (rq_beat == 3'd0) : (rq_beat <= rq_len[3*rq_head+:3]))

  // Live reads match the harness and carry at least one byte
  `FORMAL_INV(i_fresh_match, fresh_match)
  `FORMAL_INV(i_lanes, lanes_ok)
  `FORMAL_INV(i_issue_left, !active || !issue_loaded || (issue_left != 13'd0))
  `FORMAL_INV(i_page_lengths, !active || page_lengths)

  // Live reads walk the recorded pages in order, and only the newest page may be last
  wire [2:0] page_count = page_tail - page_head;
  wire [2:0] page_issued = page_issue - page_head;
  `FORMAL_INV(i_page_count, !active || ((page_count <= 3'd4) && (page_issued <= page_count)))
  `FORMAL_INV(i_page_loaded, !active || !issue_loaded || (page_issue != page_tail))
  `FORMAL_INV(i_page_order, !active || page_order)
  `FORMAL_INV(i_page_issue, !active || (page_step == page_issued))
  `FORMAL_INV(i_page_open, !active || (queue_count == 4'd0) || issue_loaded ||
             stage_harness.u_stream.queue_meta_end_reg[queue_tail[2:0]-3'd1])
  `FORMAL_INV(i_page_last, !active || last_only_end)
  `FORMAL_INV(i_page_recorded, recorded_ok)
  `FORMAL_INV(i_page_live, !active || (queue_count == 4'd0) || (page_count != 3'd0))
  `FORMAL_INV(i_page_stale, !active || (stale_count == 4'd0) || (page_count != 3'd0))
  `FORMAL_INV(i_page_walk, (state == ST_IDLE) || (seen_last == walk_done))
  `FORMAL_INV(i_page_final, !active || (page_count == 3'd0) || !page_last[2'(page_tail-3'd1)] || walk_done)

  // The command ends where its recorded pages and the bytes still to be walked end,
  // counted from the boundary and from the issue position
  wire [POS_W-1:0] end_pos = stage_harness.u_stream.end_pos_reg;
  wire [POS_W-1:0] walk_left = stage_harness.bytes_left[POS_W-1:0];
  logic [POS_W-1:0] recorded;
  logic [POS_W-1:0] unissued;

  always_comb begin
    recorded = '0;
    unissued = '0;
    for (int k = 0; k < 4; k++) begin
      if (3'(k) < page_count) begin
        recorded = recorded + POS_W'(stage_harness.u_stream.page_len_reg[2'(page_head+3'(k))]);
      end
      if (3'(k) < page_tail - page_issue) begin
        unissued = unissued + POS_W'(stage_harness.u_stream.page_len_reg[2'(page_issue+3'(k))]);
      end
    end
    if (issue_loaded && !stage_harness.u_stream.issue_meta_reg) begin
      unissued = unissued - POS_W'(stage_harness.u_stream.page_len_reg[page_issue[1:0]]) +
          POS_W'(issue_left);
    end
  end

  `FORMAL_INV(i_walk_left, !active || (walk_done == (stage_harness.bytes_left == 18'd0)))

  // A command that ends inside an entry has its whole last entry inside the room once
  // its last read is issued
  wire issued_all = walk_done && (page_issue == page_tail) && !issue_loaded;
  `FORMAL_INV(i_close_room, !active || !issued_all || (end_pos[5:0] == 6'd0) ||
              (issue_dist <= POS_W'(SEG * 64)))

  `FORMAL_INV(i_end_bnd, !active || (end_pos == bnd_pos + recorded + walk_left))
  `FORMAL_INV(i_end_issue, !active || (end_pos == issue_pos + unissued + walk_left))

  // Issue position is the write position plus the bytes still to land
  `FORMAL_INV(i_issue_pos, !active || (issue_pos == wr_byte_pos + POS_W'(live_bytes)))
  `FORMAL_INV(i_live_room, !active || (live_bytes <= 14'(ROOM_END)))

  // Read, boundary, write and issue positions stay in order within one segment
  `FORMAL_INV(i_bnd_order, bnd_dist <= wr_dist)
  `FORMAL_INV(i_wr_order, !active || (wr_byte_dist <= issue_dist))
  `FORMAL_INV(i_issue_room, !active || (issue_dist <= ROOM_END))
  `FORMAL_INV(i_wr_room, wr_dist <= ROOM_END)
  `FORMAL_INV(i_rest_clean, active || (wr_pos == bnd_pos))
  `FORMAL_INV(i_pages_done, !active || (page_count != 3'd0) || (wr_pos == bnd_pos))

  // Beats waiting for their check hold the position they left
  `FORMAL_INV(i_check1, (check1_valid == taken_1) && (!check1_valid || (check1_pos == wr_pos)))
  `FORMAL_INV(i_check2, (check2_valid == taken_2) && (!check2_valid || (check2_pos == pos_past)))

  // Entries past the boundary were written since the last failure by live beats, and
  // the position of a beat waiting for its check lies between the boundary and the
  // write position
  wire [SEG_W:0] wr_span = wr_ptr - bnd_ptr;
  wire [SEG_W:0] past_span = pos_past[POS_W-1:6] - bnd_ptr;
  logic          uncommitted_fresh;

  always_comb begin
    uncommitted_fresh = 1'b1;
    for (int e = 0; e < SEG; e++) begin
      if (({1'b0, SEG_W'(e) - bnd_ptr[SEG_W-1:0]} < wr_span) && !stage_harness.fresh_reg[e]) begin
        uncommitted_fresh = 1'b0;
      end
    end
  end

  `FORMAL_INV(i_fresh, uncommitted_fresh)
  `FORMAL_INV(i_past_order, !taken_2 || (past_span <= wr_span))

  // No beat is checked outside a live command, and none follows the closing beat
  wire check1_close = check1_valid && stage_harness.u_stream.check1_close_reg;
  wire check2_close = check2_valid && stage_harness.u_stream.check2_close_reg;
  `FORMAL_INV(i_check_idle, active || !(check1_valid || check2_valid))
  `FORMAL_INV(i_close_last, !(check1_close || check2_close) ||
             ((rq_count == 4'd0) && (page_count == pending_ends) && !issue_loaded &&
              (page_issue == page_tail) && walk_done))
  `FORMAL_INV(i_close_only, !check2_close || !check1_valid)
  wire check1_open = check1_valid && !stage_harness.u_stream.check1_end_reg;
  wire check2_open = check2_valid && !stage_harness.u_stream.check2_end_reg;
  `FORMAL_INV(i_check_page, !active || ((!check2_open || (page_count != 3'd0)) &&
                                        (!check1_open || (page_count > {2'd0, check2_end}))))
  `FORMAL_INV(i_check_drop, (drop == 7'd0) || !(check1_valid || check2_valid))
  `FORMAL_INV(i_ahead, !(check1_valid && ahead_1 && !check1_close) && !(check2_valid && ahead_2 && !check2_close))

  // Last commit or start mark is the boundary
  `FORMAL_INV(i_mark, mark == bnd_pos)

endmodule

bind stage_harness stage_inv #(
    .SEG_W(SEG_W)
) u_inv (
    .clk  (clk),
    .rst_n(rst_n)
);

