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


  // Handshakes of the indexed ready vectors
  wire h2d_walk_take = h2d_walk_ready[h2d_walk_stream];
  wire h2d_pg_take = h2d_pg_ready[h2d_pg_stream];
  wire d2h_walk_take = d2h_walk_ready[d2h_walk_ctx];
  wire d2h_pg_take = d2h_pg_ready[d2h_pg_ctx];

  // A walker taken in one cycle is not offered in the next
  a_h2d_walk_ready_drop :
  assert property (@(posedge clk) disable iff (!rst_n || qsc_clear)
      (h2d_walk_valid && h2d_walk_take) |=> !h2d_walk_ready[$past(
      h2d_walk_stream
  )]);
  a_d2h_walk_ready_drop :
  assert property (@(posedge clk) disable iff (!rst_n || qsc_clear)
      (d2h_walk_valid && d2h_walk_take) |=> !d2h_walk_ready[$past(
      d2h_walk_ctx
  )]);

  // A walker is offered only while its own state is idle
  a_h2d_walk_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n || qsc_clear)
      (h2d_walk_ready & u_h2d.busy) == '0);
  a_d2h_walk_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n || qsc_clear)
      (d2h_walk_ready & u_d2h.busy) == '0);

  // Page requests held until taken
  a_h2d_pg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (h2d_pg_valid && !h2d_pg_take && !qsc_clear) |=> (h2d_pg_valid && $stable(
      h2d_pg_stream
  ) && $stable(
      h2d_pg_data
  )));
  a_d2h_pg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (d2h_pg_valid && !d2h_pg_take && !qsc_clear) |=> (d2h_pg_valid && $stable(
      d2h_pg_ctx
  ) && $stable(
      d2h_pg_data
  )));

  // Data pages never cross a host page, and only a last page may be empty
  a_h2d_pg_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      (h2d_pg_valid && !h2d_pg_data[`SMB_PG_ERR] && !h2d_pg_data[`SMB_PG_META]) |->
      (((h2d_pg_data[`SMB_PG_LEN] != 13'd0) || h2d_pg_data[`SMB_PG_LAST]) &&
      ({1'b0, h2d_pg_data[11:0]} + h2d_pg_data[`SMB_PG_LEN] <= 13'd4096)));
  a_d2h_pg_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      (d2h_pg_valid && !d2h_pg_data[`SMB_PG_ERR] && !d2h_pg_data[`SMB_PG_META] && !d2h_pg_data[`SMB_PG_BUCKET]) |->
      (((d2h_pg_data[`SMB_PG_LEN] != 13'd0) || d2h_pg_data[`SMB_PG_LAST]) &&
      ({1'b0, d2h_pg_data[11:0]} + d2h_pg_data[`SMB_PG_LEN] <= 13'd4096)));

  // Bit Bucket pieces are for Reads only and never longer than 4 KiB
  a_h2d_no_bucket :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_pg_valid |-> !h2d_pg_data[`SMB_PG_BUCKET]);
  a_d2h_bucket_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      (d2h_pg_valid && d2h_pg_data[`SMB_PG_BUCKET]) |->
      ((d2h_pg_data[`SMB_PG_LEN] != 13'd0) && (d2h_pg_data[`SMB_PG_LEN] <= 13'd4096) &&
      !d2h_pg_data[`SMB_PG_META] && !d2h_pg_data[`SMB_PG_ERR]));

  // The metadata page is neither the last nor an error, and covers at most 256 sectors
  a_h2d_meta_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      (h2d_pg_valid && h2d_pg_data[`SMB_PG_META]) |->
      (!h2d_pg_data[`SMB_PG_LAST] && !h2d_pg_data[`SMB_PG_ERR] && (h2d_pg_data[`SMB_PG_OFFSET] == '0) &&
      (h2d_pg_data[`SMB_PG_LEN] != 13'd0) && (h2d_pg_data[`SMB_PG_LEN] <= 13'd2048)));
  a_d2h_meta_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      (d2h_pg_valid && d2h_pg_data[`SMB_PG_META]) |->
      (!d2h_pg_data[`SMB_PG_LAST] && !d2h_pg_data[`SMB_PG_ERR] && (d2h_pg_data[`SMB_PG_OFFSET] == '0) &&
      (d2h_pg_data[`SMB_PG_LEN] != 13'd0) && (d2h_pg_data[`SMB_PG_LEN] <= 13'd2048)));

  // Pages belong to a walk, and a metadata page comes only first
  logic [`SMB_NSTREAM-1:0] h2d_open;
  logic [`SMB_NSTREAM-1:0] h2d_first;
  logic [`SMB_NCTX-1:0] d2h_open;
  logic [`SMB_NCTX-1:0] d2h_first;

  always_ff @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      h2d_open  <= '0;
      h2d_first <= '0;
      d2h_open  <= '0;
      d2h_first <= '0;
    end else begin
      if (h2d_pg_valid && h2d_pg_take) begin
        h2d_first[h2d_pg_stream] <= 1'b0;
        if (h2d_pg_data[`SMB_PG_LAST]) h2d_open[h2d_pg_stream] <= 1'b0;
      end
      if (h2d_walk_valid && h2d_walk_take) begin
        h2d_open[h2d_walk_stream]  <= 1'b1;
        h2d_first[h2d_walk_stream] <= 1'b1;
      end
      if (d2h_pg_valid && d2h_pg_take) begin
        d2h_first[d2h_pg_ctx] <= 1'b0;
        if (d2h_pg_data[`SMB_PG_LAST]) d2h_open[d2h_pg_ctx] <= 1'b0;
      end
      if (d2h_walk_valid && d2h_walk_take) begin
        d2h_open[d2h_walk_ctx]  <= 1'b1;
        d2h_first[d2h_walk_ctx] <= 1'b1;
      end
    end
  end

  a_h2d_pg_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n || qsc_clear)
      h2d_pg_valid |-> (h2d_open[h2d_pg_stream] && (!h2d_pg_data[`SMB_PG_META] || h2d_first[h2d_pg_stream])));
  a_d2h_pg_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n || qsc_clear)
      d2h_pg_valid |-> (d2h_open[d2h_pg_ctx] && (!d2h_pg_data[`SMB_PG_META] || d2h_first[d2h_pg_ctx])));

  // A walk is taken only when the walker's previous walk has ended
  a_h2d_walk_closed :
  assert property (@(posedge clk) disable iff (!rst_n || qsc_clear)
      (h2d_walk_valid && h2d_walk_take) |-> !h2d_open[h2d_walk_stream]);
  a_d2h_walk_closed :
  assert property (@(posedge clk) disable iff (!rst_n || qsc_clear)
      (d2h_walk_valid && d2h_walk_take) |-> !d2h_open[d2h_walk_ctx]);

  // SGL decode and segment reads inside each walker group
  a_h2d_sgl_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_h2d.u_sgl.d2_valid_reg && u_h2d.u_sgl.d2_push) |->
      !u_h2d.u_sgl.q1_valid_reg[u_h2d.u_sgl.d2_idx_reg]);
  a_d2h_sgl_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_d2h.u_sgl.d2_valid_reg && u_d2h.u_sgl.d2_push) |->
      !u_d2h.u_sgl.q1_valid_reg[u_d2h.u_sgl.d2_idx_reg]);
  a_h2d_sgl_one_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_h2d.u_sgl.dec_any |-> !u_h2d.u_sgl.dec_busy[u_h2d.u_sgl.dec_idx]);
  a_d2h_sgl_one_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_d2h.u_sgl.dec_any |-> !u_d2h.u_sgl.dec_busy[u_d2h.u_sgl.dec_idx]);
  a_h2d_sgl_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_h2d.u_line.seg_fire && !u_h2d.u_line.seg_retry) |->
      (u_h2d.u_line.line_state_reg[u_h2d.u_line.seg_line] == 2'd0));
  a_d2h_sgl_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_d2h.u_line.seg_fire && !u_d2h.u_line.seg_retry) |->
      (u_d2h.u_line.line_state_reg[u_d2h.u_line.seg_line] == 2'd0));
  a_h2d_sgl_piece_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_h2d.u_sgl.pick_fire |-> u_h2d.u_sgl.q0_valid_reg[u_h2d.u_sgl.pick_idx]);
  a_d2h_sgl_piece_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_d2h.u_sgl.pick_fire |-> u_d2h.u_sgl.q0_valid_reg[u_d2h.u_sgl.pick_idx]);

  // Segment reads start only for a walker that is running and never in a stop
  a_h2d_sgl_fetch_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_h2d.u_line.seg_any |-> (u_h2d.u_line.live[u_h2d.u_line.seg_idx] && !qsc_stop));
  a_d2h_sgl_fetch_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_d2h.u_line.seg_any |-> (u_d2h.u_line.live[u_d2h.u_line.seg_idx] && !qsc_stop));

  // List reads likewise fill an empty slot of a running walker
  a_h2d_list_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_h2d.u_line.list_fire && !u_h2d.u_line.list_retry) |->
      (u_h2d.u_line.line_state_reg[u_h2d.u_line.list_line] == 2'd0));
  a_d2h_list_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_d2h.u_line.list_fire && !u_d2h.u_line.list_retry) |->
      (u_d2h.u_line.line_state_reg[u_d2h.u_line.list_line] == 2'd0));
  a_h2d_list_fetch_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_h2d.u_line.list_any |-> (u_h2d.u_line.live[u_h2d.u_line.list_idx] && !qsc_stop));
  a_d2h_list_fetch_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_d2h.u_line.list_any |-> (u_d2h.u_line.live[u_d2h.u_line.list_idx] && !qsc_stop));

  // Error pages end the walk
  a_h2d_err_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (h2d_pg_valid && h2d_pg_data[`SMB_PG_ERR]) |-> h2d_pg_data[`SMB_PG_LAST]);
  a_d2h_err_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (d2h_pg_valid && d2h_pg_data[`SMB_PG_ERR]) |-> d2h_pg_data[`SMB_PG_LAST]);

  // Walk requests are held until taken
  a_h2d_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (h2d_walk_valid && !h2d_walk_take) |=> (h2d_walk_valid && $stable(
      h2d_walk_stream
  )));
  a_d2h_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (d2h_walk_valid && !d2h_walk_take) |=> (d2h_walk_valid && $stable(
      d2h_walk_ctx
  )));

  // List reads are single aligned beats on the list ID
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_valid && !ar_ready && !qsc_clear) |=> (ar_valid && $stable(
      ar_addr
  )));
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid |-> ((ar_id == `SMB_ID_LIST) && (ar_len == {`SMB_LEN_W{1'b0}}) && (ar_addr[5:0] == 6'd0)));
  a_ar_not_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) (qsc_stop && !ar_valid) |=> !ar_valid);

  // Every returned beat is expected
  a_r_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> track_out_valid);

  // Quiet while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(|h2d_walk_ready || |d2h_walk_ready));
  a_reset_no_pages :
  assert property (@(posedge clk) !rst_n |=> !(h2d_pg_valid || d2h_pg_valid || ar_valid || ev_valid));

  // Clear only when idle
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) qsc_clear |-> (qsc_stop && idle));

endmodule

bind smb_dptr smb_dptr_chk u_chk (.*);
