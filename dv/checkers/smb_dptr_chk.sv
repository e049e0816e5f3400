// Data pointer walker checks

`include "smb_defs.vh"

module smb_dptr_chk (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    input wire                     h2d_walk_valid,
    input wire [ `SMB_NSTREAM-1:0] h2d_walk_ready,
    input wire [`SMB_STREAM_W-1:0] h2d_walk_stream,
    input wire [    `SMB_XF_W-1:0] h2d_walk_xfer,
    input wire [ `SMB_NSTREAM-1:0] h2d_pg_room,
    input wire                     h2d_pg_valid,
    input wire [ `SMB_NSTREAM-1:0] h2d_pg_ready,
    input wire [`SMB_STREAM_W-1:0] h2d_pg_stream,
    input wire [    `SMB_PG_W-1:0] h2d_pg_data,

    input wire                  d2h_walk_valid,
    input wire [ `SMB_NCTX-1:0] d2h_walk_ready,
    input wire [`SMB_CTX_W-1:0] d2h_walk_ctx,
    input wire [ `SMB_XF_W-1:0] d2h_walk_xfer,
    input wire [ `SMB_NCTX-1:0] d2h_pg_room,
    input wire                  d2h_pg_valid,
    input wire [ `SMB_NCTX-1:0] d2h_pg_ready,
    input wire [`SMB_CTX_W-1:0] d2h_pg_ctx,
    input wire [ `SMB_PG_W-1:0] d2h_pg_data,

    input wire                 cp_walk_valid,
    input wire                 cp_walk_ready,
    input wire [`SMB_XF_W-1:0] cp_walk_xfer,
    input wire                 cp_pg_room,
    input wire                 cp_pg_valid,
    input wire                 cp_pg_ready,
    input wire [`SMB_PG_W-1:0] cp_pg_data,

    input wire                    ar_valid,
    input wire                    ar_ready,
    input wire [  `SMB_MID_W-1:0] ar_id,
    input wire [`SMB_HADDR_W-1:0] ar_addr,
    input wire [  `SMB_LEN_W-1:0] ar_len,
    input wire                    r_valid,
    input wire [ `SMB_DATA_W-1:0] r_data,
    input wire                    r_last,
    input wire [             1:0] r_resp,
    input wire                    r_poison,

    input wire                 ev_valid,
    input wire [`SMB_EV_W-1:0] ev_data,
    input wire                 idle,

    input wire track_out_valid
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end


  // Bit Bucket pieces are for Reads only and never longer than 4 KiB
  a_h2d_no_bucket :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) h2d_pg_valid |-> !h2d_pg_data[`SMB_PG_BUCKET]);
  a_d2h_bucket_len :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (d2h_pg_valid && d2h_pg_data[`SMB_PG_BUCKET]) |->
      ((d2h_pg_data[`SMB_PG_LEN] != 13'd0) && (d2h_pg_data[`SMB_PG_LEN] <= 13'd4096) &&
      !d2h_pg_data[`SMB_PG_META] && !d2h_pg_data[`SMB_PG_ERR]));

  // A Copy walk reads no metadata, and its pages are as a Read's
  a_cp_no_meta :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) cp_pg_valid |-> !cp_pg_data[`SMB_PG_META]);
  a_cp_bucket_len :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (cp_pg_valid && cp_pg_data[`SMB_PG_BUCKET]) |->
      ((cp_pg_data[`SMB_PG_LEN] != 13'd0) && (cp_pg_data[`SMB_PG_LEN] <= 13'd4096) &&
      !cp_pg_data[`SMB_PG_ERR]));

  // List reads are single aligned beats on the list ID
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (ar_valid && !ar_ready && !qsc_clear) |=> (ar_valid && $stable(
      ar_addr
  )));
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      ar_valid |-> ((ar_id == `SMB_ID_LIST) && (ar_len == {`SMB_LEN_W{1'b0}}) && (ar_addr[5:0] == 6'd0)));
  a_ar_not_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (qsc_stop && !ar_valid) |=> !ar_valid);

  // Every returned beat is expected
  a_r_tracked :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) r_valid |-> track_out_valid);

  // Quiet after a reset edge
  // Check from the reset edge on, because the first edge of a run from random state
  // follows no reset.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !(|h2d_walk_ready || |d2h_walk_ready || cp_walk_ready));
  a_reset_no_pages :
  assert property (@(posedge clk)
      !rst_n |=> !(h2d_pg_valid || d2h_pg_valid || cp_pg_valid || ar_valid || ev_valid));

  // Clear only when idle
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_clear |-> (qsc_stop && idle));

endmodule

bind smb_dptr smb_dptr_chk u_chk (.*);
