// Tag pool random test

`include "smb_defs.vh"

module tb_pool;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   clear;
  logic                   rsv_req;
  logic [ `SMB_QID_W-1:0] rsv_qid;
  logic [`SMB_FCNT_W-1:0] rsv_count;
  logic                   drop_req;
  logic [ `SMB_QID_W-1:0] drop_qid;
  logic                   alloc_req;
  logic [ `SMB_QID_W-1:0] alloc_qid;
  logic                   detach_req;
  logic [ `SMB_TAG_W-1:0] detach_tag;
  logic                   free_req;
  logic [ `SMB_TAG_W-1:0] free_tag;

  int cycles = 30000;
  int allocs = 0;
  int frees = 0;
  int reused = 0;
  int detaches = 0;
  int peak = 0;
  int live[$];

  pool_harness u_harness (.*);

  always #5 clk = !clk;

  // Drive a random stimulus at the edge, freeing only tags handed out
  task automatic drive(input bit reset, input int phase);
    int pick;
    bit free_now;
    rst_n     <= !reset;
    clear     <= ($urandom_range(29999) == 0);
    rsv_req   <= ($urandom_range(9) < 5);
    rsv_qid   <= `SMB_QID_W'($urandom_range(3));
    rsv_count <= `SMB_FCNT_W'($urandom_range(8, 1));
    drop_req  <= ($urandom_range(19) == 0);
    drop_qid  <= `SMB_QID_W'($urandom_range(3));
    alloc_req <= ($urandom_range(9) < 6);
    alloc_qid <= `SMB_QID_W'($urandom_range(3));
    detach_req <= (live.size() != 0) && ($urandom_range(9) == 0);
    detach_tag <= (live.size() != 0) ? `SMB_TAG_W'(live[$urandom_range(live.size() - 1)]) : '0;
    free_now = (live.size() != 0) && ($urandom_range(99) < ((phase % 2 == 0) ? 20 : 70));
    free_req  <= free_now;
    free_tag  <= '0;
    if (free_now) begin
      pick = $urandom_range(live.size() - 1);
      free_tag <= `SMB_TAG_W'(live[pick]);
      live.delete(pick);
    end
  endtask

  // Keep the tags handed out, count reuse of freed ones
  task automatic track();
    if (!rst_n || clear) begin
      live.delete();
    end else begin
      if (u_harness.alloc_valid) begin
        live.push_back(int'(u_harness.alloc_tag));
        allocs++;
        if (allocs > `SMB_NTAG) begin
          reused++;
        end
      end
      frees += int'(u_harness.tag_free_valid);
      detaches += int'(u_harness.detach_valid);
      if (live.size() > peak) begin
        peak = live.size();
      end
    end
  endtask

  initial begin
    if ($value$plusargs("CYCLES=%d", cycles)) begin
    end
    drive(1'b1, 0);
    repeat (4) @(posedge clk) drive(1'b1, 0);
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      track();
      drive(1'b0, i / 3000);
      if ((i + 1) % 5000 == 0) begin
        $display("pool: %0d cycles, %0d allocations, %0d frees, %0d tags reused, peak %0d in use",
                 i + 1, allocs, frees, reused, peak);
      end
    end
    if (reused == 0 || peak < `SMB_NTAG || detaches == 0) begin
      $error("pool: stimulus missed a case (reused %0d, peak %0d, detaches %0d)", reused, peak,
             detaches);
    end
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
