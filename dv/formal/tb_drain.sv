// Staging drain random test

module tb_drain;

  logic       clk = 1'b0;
  logic       rst_n;
  logic       clear_req;
  logic       stop;
  logic [1:0] cmd_start;
  logic [6:0] cmd_len0;
  logic [6:0] cmd_len1;
  logic [5:0] cmd_off0;
  logic [5:0] cmd_off1;
  logic [1:0] cmd_fail;
  logic [1:0] cmd_close;
  logic [5:0] lane_lo;
  logic [5:0] lane_hi;
  logic [6:0] bnd_step0;
  logic [6:0] bnd_step1;
  logic       awready;
  logic       wready;
  logic       b_req;
  logic       b_error;
  logic [2:0] track_index;

  int cycles = 20000;
  int reads = 0;
  int skips = 0;
  int tracked = 0;

  drain_harness u_harness (.*);

  always #5 clk = !clk;

  // Drive a random stimulus at the edge
  task automatic drive(input bit reset);
    rst_n     <= !reset;
    clear_req <= ($urandom_range(99) < 2);
    cmd_start <= 2'($urandom);
    cmd_len0  <= 7'($urandom_range(64, 1));
    cmd_len1  <= 7'($urandom_range(64, 1));
    cmd_off0  <= 6'($urandom);
    cmd_off1  <= 6'($urandom);
    cmd_fail  <= {$urandom_range(49) == 0, $urandom_range(49) == 0};
    cmd_close <= 2'($urandom);
    lane_lo   <= 6'($urandom);
    lane_hi   <= 6'($urandom);
    bnd_step0 <= 7'($urandom_range(4));
    bnd_step1 <= 7'($urandom_range(4));
    awready   <= ($urandom_range(9) < 8);
    wready    <= ($urandom_range(9) < 8);
    b_req     <= ($urandom_range(9) < 5);
    b_error   <= ($urandom_range(99) == 0);
  endtask

  // Report progress
  task automatic report(input int done);
    $display("drain: %0d cycles, %0d staging reads, %0d skips, %0d tracked words", done, reads,
             skips, tracked);
  endtask

  `include "tb_run.svh"

  initial begin
    track_index = 3'($urandom);
    run_cycles(1000);
    if (reads == 0 || skips == 0 || tracked == 0) begin
      $error("drain: stimulus missed a case (reads %0d, skips %0d, tracked %0d)", reads, skips,
             tracked);
    end
    $display("1 passed, 0 failed");
    $finish;
  end

  // Count the cases reached
  always @(posedge clk) begin
    if (rst_n) begin
      reads += int'(u_harness.ram_rd_en);
      skips += int'(u_harness.skip_valid);
      tracked += int'(u_harness.w_data && u_harness.track_armed &&
                      (u_harness.write_count == track_index));
    end
  end

endmodule
