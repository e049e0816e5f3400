// Staging rollback harness

`include "smb_defs.vh"

module stage_harness #(
    parameter SEG_W = 6,
    // Offer 16-byte metadata entries, or 8-byte entries only when 0
    parameter TUPLE16 = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        clear_req,
    input logic        stop,
    input logic        start_valid,
    input logic [ 5:0] start_lane,
    input logic [17:0] start_bytes,
    input logic        start_host,
    input logic        start_lba4k,
    input logic        start_tuple16,
    input logic        open_failed,
    input logic        pg_req,
    input logic [11:0] pg_addr_low,
    input logic [12:0] pg_length,
    input logic        pg_last,
    input logic        pg_err,
    input logic        pg_meta,
    input logic        issue,
    input logic        beat_req,
    input logic        beat_error,
    input logic        check_fail,
    input logic        tuple_room,
    input logic [ 6:0] drain_step
);

  logic                  start_ready;
  logic                  fail_valid;
  logic                  close_valid;
  logic [       SEG_W:0] close_end;
  logic                  pg_room;
  logic                  cand_valid;
  logic [`SMB_LEN_W-1:0] cand_len;
  logic                  beat_accept;
  logic                  meta_accept;
  logic                  meta_high;
  logic                  beat_write;
  logic [     SEG_W-1:0] beat_entry;
  logic [           5:0] beat_fill;
  logic                  beat_commit;
  logic                  beat_rollback;
  logic                  discard;
  logic [       SEG_W:0] wr_ptr;
  logic [       SEG_W:0] bnd_ptr;
  logic                  busy;

  // Read model state
  logic [           3:0] rq_count;
  logic [           2:0] rq_head;
  logic [           2:0] rq_tail;
  logic [          23:0] rq_len;
  logic [           7:0] rq_stale;
  logic [           2:0] rq_beat;
  logic [       SEG_W:0] rd_ptr;

  // Legal page requests never cross a host page, and the data pages of a command add
  // up to its byte count, the last page ending it
  logic                  walk_done;
  logic [          17:0] bytes_left;
  logic                  host_cmd;
  wire  [          12:0] page_rest = 13'd4096 - {1'b0, pg_addr_low};
  wire  [          12:0] pg_span = (pg_length > page_rest) ? page_rest : pg_length;
  wire                   pg_data_page = !(pg_meta && host_cmd);
  wire                   pg_end_ok = pg_data_page && (bytes_left <= {5'd0, page_rest});
  wire                   pg_last_now = pg_last && pg_end_ok;
  wire  [          17:0] pg_room_left = bytes_left - 18'd1;
  wire  [          12:0] pg_len = !pg_data_page ? pg_span : pg_last_now ? bytes_left[12:0] :
      ({5'd0, pg_span} > pg_room_left) ? pg_room_left[12:0] : pg_span;
  wire                   pg_valid = pg_req && pg_room && !walk_done;
  wire  [ `SMB_PG_W-1:0] pg_data = {
    pg_meta, 1'b0, `SMB_ST_DATA_XFER_ERROR, pg_err, pg_last_now, 18'd0, pg_len, 52'd0, pg_addr_low
  };
  wire  [          17:0] start_count = (start_bytes == 18'd0) ? 18'd1 : start_bytes;

  // Metadata entries of 8 or 16 bytes, chosen at each start and held for the command
  wire                   tuple16_in = (TUPLE16 != 0) && start_tuple16;
  logic                  tuple16_cmd;
  logic                  lba4k_cmd;

  // Host returns the beats of each read in order on the stream ID
  wire                   rq_empty = (rq_count == 4'd0);
  wire                   beat_valid = beat_req && !rq_empty;
  wire  [           2:0] head_len = rq_len[rq_head*3+:3];
  wire                   head_stale = rq_stale[rq_head];
  wire                   beat_last = (rq_beat == head_len);
  wire                   issuing = issue && cand_valid;
  wire                   clear = clear_req && stop && rq_empty && !busy;

  smb_h2d_stream #(
      .SEG_W(SEG_W)
  ) u_stream (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .stop         (stop),
      .start_valid  (start_valid),
      .start_ready  (start_ready),
      .start_lane   (start_lane),
      .start_bytes  (start_count),
      .start_host   (start_host),
      .start_lba4k  (start_lba4k),
      .start_tuple16(tuple16_in),
      // The sector commit of protected streams is not modelled
      .start_sector (1'b0),
      .open_failed  (open_failed),
      .fail_valid   (fail_valid),
      .fail_status  (),
      .close_valid  (close_valid),
      .close_end    (close_end),
      .pg_valid     (pg_valid),
      .pg_data      (pg_data),
      .pg_room      (pg_room),
      // No walk restarts, which only a sector commit asks for
      .rewalk_valid (),
      .rewalk_offset(),
      .rewalk_done  (1'b0),
      .cand_valid   (cand_valid),
      .cand_addr    (),
      .cand_len     (cand_len),
      .issue        (issue),
      .beat_valid   (beat_valid),
      .beat_error   (beat_error),
      .beat_last    (beat_last),
      .beat_accept  (beat_accept),
      .beat_write   (beat_write),
      .beat_entry   (beat_entry),
      .beat_lo      (),
      .beat_fill    (beat_fill),
      .beat_complete(),
      .beat_meta    (),
      .beat_meta_high(meta_high),
      .meta_accept  (meta_accept),
      .meta_load    (),
      .beat_commit  (beat_commit),
      .beat_rollback(beat_rollback),
      .discard      (discard),
      .tuple_room   (tuple_room),
      .check_fail   (check_fail),
      .check_status (`SMB_ST_DATA_XFER_ERROR),
      .ev_valid     (),
      .ev_code      (),
      .ev_info      (),
      .rd_ptr       (rd_ptr),
      .wr_ptr       (wr_ptr),
      .bnd_ptr      (bnd_ptr),
      .busy         (busy)
  );

  // Track reads in flight and mark them stale at a discard
  logic [7:0] stale_next;

  always_comb begin
    stale_next = discard ? 8'hff : rq_stale;
    if (issuing) begin
      stale_next[rq_tail] = discard;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rq_count <= 4'd0;
      rq_head  <= 3'd0;
      rq_tail  <= 3'd0;
      rq_beat  <= 3'd0;
      rq_stale <= 8'd0;
    end else begin
      rq_count <= rq_count + {3'd0, issuing} - {3'd0, beat_valid && beat_last};
      rq_stale <= stale_next;
      if (issuing) begin
        rq_len[rq_tail*3+:3] <= cand_len[2:0];
        rq_tail <= rq_tail + 3'd1;
      end
      if (beat_valid) begin
        rq_beat <= beat_last ? 3'd0 : rq_beat + 3'd1;
        if (beat_last) begin
          rq_head <= rq_head + 3'd1;
        end
      end
    end
  end

  // One walk per command, ending at its last or failed page
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      walk_done   <= 1'b1;
      bytes_left  <= 18'd0;
      host_cmd    <= 1'b0;
      tuple16_cmd <= 1'b0;
      lba4k_cmd   <= 1'b0;
    end else if (start_valid && start_ready) begin
      walk_done   <= 1'b0;
      bytes_left  <= start_count;
      host_cmd    <= start_host;
      tuple16_cmd <= tuple16_in;
      lba4k_cmd   <= start_lba4k;
    end else if (pg_valid) begin
      if (pg_last_now || pg_err) begin
        walk_done <= 1'b1;
      end
      if (pg_data_page && !pg_err) begin
        bytes_left <= bytes_left - {5'd0, pg_len};
      end
    end
  end

  // Drain any amount up to the committed boundary
  localparam [SEG_W:0] SEG_SIZE = 1 << SEG_W;
  wire [SEG_W:0] fill_dist = wr_ptr - rd_ptr;
  wire [SEG_W:0] ready_dist = bnd_ptr - rd_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_ptr <= '0;
    end else if (drain_step <= 7'(ready_dist)) begin
      rd_ptr <= rd_ptr + (SEG_W + 1)'(drain_step);
    end
  end

  // Remember the write position of the last commit or start
  // A page commits two cycles after its last beat, so its position is the one the
  // stream held in the cycle before the commit.
  wire         start_take = start_valid && start_ready;
  wire  [SEG_W+6:0] pos_now = {wr_ptr, u_stream.fill_reg};
  logic [SEG_W+6:0] pos_past;
  logic [SEG_W+6:0] mark_reg;
  logic [  SEG_W:0] bnd_past;
  logic        rollback_past;
  logic        commit_past;
  logic        hold_past;
  logic        taken_1;
  logic        taken_2;
  // A move whose closing read waits for room also commits the entries below that read,
  // with nothing in flight, so it is modelled as a commit at the write position.
  wire              any_commit = beat_commit || u_stream.close_commit;
  wire  [SEG_W+6:0] mark_now = any_commit ? pos_past : start_take ? {wr_ptr, start_lane} : mark_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pos_past      <= '0;
      mark_reg      <= '0;
      bnd_past      <= '0;
      rollback_past <= 1'b0;
      commit_past   <= 1'b0;
      hold_past     <= 1'b0;
      taken_1       <= 1'b0;
      taken_2       <= 1'b0;
    end else begin
      pos_past      <= pos_now;
      mark_reg      <= mark_now;
      bnd_past      <= bnd_ptr;
      rollback_past <= beat_rollback || discard;
      commit_past   <= any_commit;
      hold_past     <= 1'b1;
      taken_1       <= beat_accept && !discard;
      taken_2       <= taken_1 && !discard;
    end
  end

  // Mark the entries written since the last failure, and only by beats of live reads.
  // A failed tuple check clears them too, so a commit that ignored it would be seen.
  localparam SEG = 1 << SEG_W;
  logic [   SEG-1:0] fresh_reg;
  wire               failure = beat_rollback || discard || (check_fail && taken_2);
  wire  [   SEG_W:0] commit_ptr = pos_past[SEG_W+6:6];
  wire  [   SEG_W:0] commit_span = commit_ptr - bnd_ptr;
  logic              commit_fresh;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || failure) begin
      fresh_reg <= '0;
    end else if (beat_write) begin
      fresh_reg[beat_entry] <= !head_stale;
    end
  end

  // Bound the host metadata of one page
  // A page of at most 4 KiB holds the last bytes of at most eight 512-byte sectors or
  // one 4 KiB sector, and brings one entry for each of them.
  wire [3:0] page_entries_max = lba4k_cmd ? 4'd1 : 4'd8;
  wire [7:0] meta_room = tuple16_cmd ? {page_entries_max, 4'd0} : {1'b0, page_entries_max, 3'd0};
  wire [7:0] meta_end = u_stream.meta_sum;

  // Check every entry that a commit now would add
  always_comb begin
    commit_fresh = 1'b1;
    for (int e = 0; e < SEG; e++) begin
      if (({1'b0, SEG_W'(e) - bnd_ptr[SEG_W-1:0]} < commit_span) && !fresh_reg[e]) begin
        commit_fresh = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic init_done;

  formal_start u_start (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done)
  );

  // Hold the entry size while a command runs
  always_comb begin
    if (init_done && rst_n && !start_ready) begin
      assume (tuple16_in == tuple16_cmd);
    end
  end

  always_ff @(posedge clk) begin
    if (init_done && rst_n) begin
      // Boundary lies between the read and write pointers
      p_order : assert (ready_dist <= fill_dist);

      // Occupancy never exceeds the segment
      p_occupancy : assert (fill_dist <= SEG_SIZE);

      // A staging write never lands on an undrained entry
      p_write_room : assert (!beat_write || (fill_dist < SEG_SIZE));

      // Written entry is the write pointer
      p_write_entry : assert (!beat_write || (beat_entry == wr_ptr[SEG_W-1:0]));

      // Rollback and stop reload the write position from the last commit
      p_reload_bnd : assert (!(hold_past && rollback_past) || (wr_ptr == bnd_ptr));
      p_reload_fill : assert (!(hold_past && rollback_past) || (pos_now == mark_reg));

      // Boundary moves only at a commit, and then to the write pointer
      p_bnd_commit : assert (!hold_past || commit_past || (bnd_ptr == bnd_past));
      p_commit_end : assert (!(hold_past && commit_past) || (bnd_ptr == mark_reg[SEG_W+6:6]));

      // A command starts with nothing uncommitted
      p_start_clean : assert (!start_take || (wr_ptr == bnd_ptr));

      // Beats of discarded reads are dropped, every other beat is taken
      p_drop_stale : assert (!(beat_valid && head_stale) || !(beat_accept || meta_accept || beat_rollback));
      p_take_fresh : assert (!(beat_valid && !head_stale) || beat_accept || meta_accept || beat_rollback || discard);

      // At most eight reads in flight
      p_reads_max : assert (!issuing || (rq_count < 4'd8));

      // A commit needs a clean beat two cycles earlier, with no discard since
      p_commit_clean : assert (!beat_commit || taken_2);

      // A failure in the cycle of a page commit cancels that commit
      p_fail_cancels : assert (!(beat_commit && beat_rollback));

      // A commit adds only entries written since the last failure by live beats
      p_commit_fresh : assert (!beat_commit || commit_fresh);

      // Metadata block holds no more than the entries of one page
      p_meta_room : assert (!meta_accept || (meta_end <= meta_room));
    end
  end

  // Reachability of the interesting cases
  logic rolled_reg = 1'b0;
  logic wrapped_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (beat_rollback) begin
      rolled_reg <= 1'b1;
    end
    if (!rst_n) begin
      wrapped_reg <= 1'b0;
    end else if (init_done && beat_write && (beat_entry == '0) && wr_ptr[SEG_W]) begin
      wrapped_reg <= 1'b1;
    end
    if (init_done && rst_n) begin
      c_rollback : cover (beat_rollback);
      c_drop : cover (beat_valid && head_stale);
      c_full : cover (fill_dist == SEG_SIZE);
      c_refetch_commit : cover (rolled_reg && beat_commit);
      c_meta_high : cover (meta_accept && meta_high);
      c_meta_full : cover (meta_accept && (meta_end == 8'd128));
      c_wrap_rollback : cover (wrapped_reg && beat_rollback && (u_stream.out_beats_next != 7'd0));
      c_poison_at_commit : cover (u_stream.check2_valid_reg && u_stream.check2_end_reg &&
                                  u_stream.active && beat_valid && beat_error && !head_stale);
      c_poison_after_commit : cover (commit_past && beat_valid && beat_error && !head_stale);
      c_poison_before_commit : cover (u_stream.check1_valid_reg && u_stream.check1_end_reg &&
                                      beat_valid && beat_error && !head_stale);
    end
  end
`endif

endmodule
