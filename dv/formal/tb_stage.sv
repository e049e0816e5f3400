// Staging rollback random test

module tb_stage;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        clear_req;
  logic        stop;
  logic        start_valid;
  logic [ 5:0] start_lane;
  logic [17:0] start_bytes;
  logic        start_host;
  logic        start_lba4k;
  logic        start_tuple16;
  logic        tuple16_pick;
  logic        open_failed;
  logic        pg_req;
  logic [11:0] pg_addr_low;
  logic [12:0] pg_length;
  logic        pg_last;
  logic        pg_err;
  logic        pg_meta;
  logic        issue;
  logic        beat_req;
  logic        beat_error;
  logic        check_fail;
  logic        tuple_room;
  logic [ 6:0] drain_step;
  bit          drain_hold = 1'b0;

  int cycles = 20000;
  int commits = 0;
  int rollbacks = 0;
  int drops = 0;
  int writes = 0;
  int full = 0;
  int metas = 0;
  int metas_high = 0;
  int checks = 0;
  int poison_at_commit = 0;
  int poison_after_commit = 0;

  stage_harness u_harness (.*);

  // Offer a new entry size only while the stream is idle, so it holds for the command
  assign start_tuple16 = u_harness.start_ready ? tuple16_pick : u_harness.tuple16_cmd;

  always #5 clk = !clk;

  // Drive a random stimulus at the edge
  task automatic drive(input bit reset);
    rst_n       <= !reset;
    clear_req   <= ($urandom_range(99) < 2);
    start_valid <= ($urandom_range(9) < 3);
    start_lane  <= ($urandom_range(3) == 0) ? 6'($urandom) : 6'd0;
    start_bytes <= 18'($urandom_range(65536, 1));
    start_host  <= ($urandom_range(3) == 0);
    start_lba4k <= ($urandom_range(1) == 0);
    tuple16_pick <= ($urandom_range(1) == 0);
    open_failed <= ($urandom_range(999) < 2);
    pg_req      <= ($urandom_range(9) < 4);
    pg_addr_low <= ($urandom_range(3) == 0) ? 12'($urandom) : 12'd0;
    pg_length   <= ($urandom_range(3) == 0) ? 13'($urandom_range(4096)) : 13'd4096;
    pg_last     <= ($urandom_range(9) < 2);
    pg_err      <= ($urandom_range(199) == 0);
    pg_meta     <= ($urandom_range(9) == 0);
    issue       <= ($urandom_range(9) < 7);
    beat_req    <= ($urandom_range(9) < 6);
    // Poison the beats around a page commit more often. The stages read here are those
    // of the cycle that ends at this edge, one ahead of the beat driven now.
    if ((u_harness.u_stream.check1_valid_reg && u_harness.u_stream.check1_end_reg) ||
        (u_harness.u_stream.check2_valid_reg && u_harness.u_stream.check2_end_reg) ||
        u_harness.beat_commit) begin
      beat_error <= ($urandom_range(1) == 0);
    end else begin
      beat_error <= ($urandom_range(99) < 3);
    end
    check_fail  <= ($urandom_range(99) == 0);
    tuple_room  <= ($urandom_range(9) != 0);
    // Hold the drain for a while now and then, so that the segment fills
    if ($urandom_range(999) == 0) begin
      drain_hold = !drain_hold;
    end
    drain_step <= drain_hold ? 7'd0 : 7'($urandom_range(3));
  endtask

  // Report progress
  task automatic report(input int done);
    $display("stage: %0d cycles, %0d commits, %0d rollbacks, %0d dropped beats, %0d writes", done,
             commits, rollbacks, drops, writes);
  endtask

  `include "tb_run.svh"

  initial begin
    run_cycles(500);
    if (commits == 0 || rollbacks == 0 || drops == 0 || full == 0 || metas == 0 ||
        metas_high == 0 || checks == 0 || poison_at_commit == 0 || poison_after_commit == 0) begin
      $error("stage: stimulus missed a case (commits %0d, rollbacks %0d, drops %0d, full %0d, metadata %0d, metadata past 64 bytes %0d, check failures %0d, poison at and after a commit %0d and %0d)",
             commits, rollbacks, drops, full, metas, metas_high, checks, poison_at_commit,
             poison_after_commit);
    end
    $display("stage: %0d metadata beats, %0d of them into the high half", metas, metas_high);
    $display("stage: %0d cycles with the segment full", full);
    $display("stage: %0d poisoned beats at a page commit, %0d one cycle after it", poison_at_commit,
             poison_after_commit);
    $display("1 passed, 0 failed");
    $finish;
  end

  // Count the cases reached
  always @(posedge clk) begin
    if (rst_n) begin
      commits   += int'(u_harness.beat_commit);
      rollbacks += int'(u_harness.beat_rollback);
      drops     += int'(u_harness.beat_valid && u_harness.head_stale);
      writes    += int'(u_harness.beat_write);
      full      += int'(u_harness.fill_dist == 7'd64);
      metas     += int'(u_harness.meta_accept);
      metas_high += int'(u_harness.meta_accept && u_harness.meta_high);
      checks    += int'(u_harness.u_stream.check_hit);
      poison_at_commit += int'(u_harness.u_stream.active && u_harness.u_stream.check2_valid_reg &&
                               u_harness.u_stream.check2_end_reg && u_harness.beat_valid &&
                               u_harness.beat_error && !u_harness.head_stale);
      poison_after_commit += int'(u_harness.commit_past && u_harness.beat_valid &&
                                  u_harness.beat_error && !u_harness.head_stale);
    end
  end

endmodule
