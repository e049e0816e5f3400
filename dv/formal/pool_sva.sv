// Tag pool assertions

`include "smb_defs.vh"

module pool_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     alloc_valid,
    input logic [   `SMB_TAG_W-1:0] alloc_tag,
    input logic [    `SMB_NTAG-1:0] owned,
    input logic [`SMB_TAGCNT_W-1:0] tag_avail,
    input logic [`SMB_TAGCNT_W-1:0] avail_model,
    input logic [              2:0] wait_count,
    input logic [`SMB_TAGCNT_W-1:0] admin_inflight,
    input logic [`SMB_TAGCNT_W-1:0] inflight_q    [0:`SMB_NQ-1],
    input logic [      `SMB_NQ-1:0] sq_inflight_nz,
    input logic [      `SMB_NQ-1:0] nz_model
);

  default clocking cb @(posedge clk);
  endclocking

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  default disable iff (!rst_n_sampled);

  // Ownership and counts
  p_exclusive :
  assert property (alloc_valid |-> !owned[alloc_tag]);
  p_avail :
  assert property (tag_avail == avail_model);
  p_ready_bound :
  assert property (wait_count < 3'd4);
  p_admin_count :
  assert property (admin_inflight == inflight_q[0]);
  p_inflight_nz :
  assert property (sq_inflight_nz == nz_model);

endmodule

bind pool_harness pool_sva u_sva (.*);
