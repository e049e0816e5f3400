// smb_d2h assertions

`include "smb_defs.vh"

module smb_d2h_chk (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire [`SMB_DADDR_W-1:0] data_base,
    input wire [`SMB_DADDR_W-1:0] meta_base,
    input wire                    urgent_active,
    input wire [     `SMB_NQ-1:0] sq_deleting,

    // Read commands and firmware moves
    input wire                 d2hq_valid,
    input wire                 d2hq_ready,
    input wire [`SMB_XF_W-1:0] d2hq_xfer,

    // Walkers
    input wire                  walk_valid,
    input wire                  walk_ready,
    input wire [`SMB_CTX_W-1:0] walk_ctx,
    input wire [ `SMB_XF_W-1:0] walk_xfer,
    input wire [ `SMB_NCTX-1:0] pg_room,
    input wire                  pg_valid,
    input wire                  pg_ready,
    input wire [`SMB_CTX_W-1:0] pg_ctx,
    input wire [ `SMB_PG_W-1:0] pg_data,

    // Buffer DRAM reads
    input wire [  `SMB_DID_W-1:0] m_dram_arid,
    input wire [`SMB_DADDR_W-1:0] m_dram_araddr,
    input wire [  `SMB_LEN_W-1:0] m_dram_arlen,
    input wire [             2:0] m_dram_arsize,
    input wire [             1:0] m_dram_arburst,
    input wire                    m_dram_arvalid,
    input wire                    m_dram_arready,
    input wire [  `SMB_DID_W-1:0] m_dram_rid,
    input wire [ `SMB_DATA_W-1:0] m_dram_rdata,
    input wire [             1:0] m_dram_rresp,
    input wire                    m_dram_rlast,
    input wire                    m_dram_rvalid,
    input wire                    m_dram_rready,

    // Host writes
    input wire                    aw_valid,
    input wire                    aw_ready,
    input wire [  `SMB_MID_W-1:0] aw_id,
    input wire [`SMB_HADDR_W-1:0] aw_addr,
    input wire [  `SMB_LEN_W-1:0] aw_len,
    input wire                    w_valid,
    input wire                    w_ready,
    input wire [ `SMB_DATA_W-1:0] w_data,
    input wire [ `SMB_STRB_W-1:0] w_strb,
    input wire                    w_last,
    input wire                    b_valid,
    input wire [  `SMB_MID_W-1:0] b_id,
    input wire [             1:0] b_resp,

    // Join event
    input wire                     done_valid,
    input wire [   `SMB_TAG_W-1:0] done_tag,
    input wire [`SMB_STATUS_W-1:0] done_status,
    input wire                     done_move,

    // Status
    input wire                 ev_valid,
    input wire [`SMB_EV_W-1:0] ev_data,
    input wire                 idle
);

  localparam NCTX = `SMB_NCTX;

  // Valid held until ready, payload stable
  a_dram_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_dram_arvalid && !m_dram_arready |=> m_dram_arvalid &&
      $stable(
      {m_dram_arid, m_dram_araddr, m_dram_arlen}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      {w_data, w_strb, w_last}
  ));

  // Internal address and walk requests may be withdrawn only for quiescing
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_valid && !aw_ready |=> (aw_valid || qsc_stop) && $stable(
      {aw_id, aw_addr, aw_len}
  ));

  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid && !walk_ready |=> (walk_valid || qsc_stop) && $stable(
      {walk_ctx, walk_xfer}
  ));

  // Burst shape
  a_dram_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_dram_arvalid |-> (m_dram_arsize == 3'd6) && (m_dram_arburst == 2'b01) &&
      (m_dram_araddr[5:0] == 6'd0) && (({2'b00, m_dram_araddr[11:6]} + m_dram_arlen) <= 8'd63));

  a_dram_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_dram_arvalid |-> (m_dram_arid[`SMB_DID_W-1:3] == 0));

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_valid |-> (aw_addr[5:0] == 6'd0) && (({2'b00, aw_addr[11:6]} + aw_len) <= 8'd63) &&
      (aw_id[4:2] == 3'b100));

  // Nothing new starts while quiescing
  a_stop_no_aw :
  assert property (@(posedge clk) disable iff (!rst_n) qsc_stop |-> !aw_valid);

  a_stop_no_intake :
  assert property (@(posedge clk) disable iff (!rst_n) qsc_stop |-> !d2hq_ready && !walk_valid);

  a_stop_no_new_dram_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_dram_arvalid && !$past(
      m_dram_arvalid
  ) |-> !$past(
      qsc_stop
  ));

  // The urgent context stays free for urgent records
  a_urgent_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid && walk_ready && urgent_active && (walk_ctx == `SMB_CTX_URGENT) |->
      walk_xfer[`SMB_XF_URGENT]);

  // Readies are low in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_ready : assert (!d2hq_ready && !pg_ready && !m_dram_rready);
    end
  end

  // W beats per burst follow AWLEN
  int aw_len_q[$];
  int w_count;
  int burst_tag_q[NCTX][$];
  int open_bursts[int];
  bit tag_live[int];
  reg [`SMB_TAG_W-1:0] ctx_tag[NCTX];

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      aw_len_q.delete();
      w_count = 0;
      open_bursts.delete();
      tag_live.delete();
      for (int c = 0; c < NCTX; c++) burst_tag_q[c].delete();
    end else begin
      if (w_valid && w_ready) begin
        a_w_has_aw : assert (aw_len_q.size() > 0);
        if (aw_len_q.size() > 0) begin
          a_w_last_position : assert (w_last == (w_count == aw_len_q[0]));
          if (w_count == aw_len_q[0]) begin
            void'(aw_len_q.pop_front());
            w_count = 0;
          end else begin
            w_count++;
          end
        end
      end

      // Each burst belongs to the command last walked on its context
      if (aw_valid && aw_ready) begin
        aw_len_q.push_back(int'(aw_len));
        burst_tag_q[aw_id[1:0]].push_back(int'(ctx_tag[aw_id[1:0]]));
        open_bursts[ctx_tag[aw_id[1:0]]] = open_bursts.exists(ctx_tag[aw_id[1:0]]) ?
            open_bursts[ctx_tag[aw_id[1:0]]] + 1 : 1;
        a_bfifo_overflow : assert (burst_tag_q[aw_id[1:0]].size() <= 8 * 64);
      end

      // Responses match issued bursts of their context, in order
      if (b_valid) begin
        a_bfifo_underflow : assert (burst_tag_q[b_id[1:0]].size() > 0);
        if (burst_tag_q[b_id[1:0]].size() > 0) begin
          open_bursts[burst_tag_q[b_id[1:0]][0]]--;
          void'(burst_tag_q[b_id[1:0]].pop_front());
        end
      end

      // Done only once every response of the command is back
      if (done_valid) begin
        a_done_known : assert (tag_live.exists(done_tag));
        a_done_after_b : assert (!open_bursts.exists(done_tag) || open_bursts[done_tag] == 0);
        tag_live.delete(done_tag);
        open_bursts.delete(done_tag);
      end
      if (walk_valid && walk_ready) begin
        a_walk_tag_free : assert (!tag_live.exists(walk_xfer[`SMB_XF_TAG]));
        tag_live[walk_xfer[`SMB_XF_TAG]] = 1;
        ctx_tag[walk_ctx] = walk_xfer[`SMB_XF_TAG];
      end
    end
  end

endmodule

bind smb_d2h smb_d2h_chk u_d2h_chk (.*);
