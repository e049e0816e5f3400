// smb_cq assertions

`include "smb_defs.vh"

// The checker mirrors every port of its unit and reads only some of them
/* verilator lint_off UNUSEDSIGNAL */

module smb_cq_chk (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire                 cfg_msix_enable,
    input wire                 cfg_msix_func_mask,
    input wire [          7:0] coal_threshold,
    input wire [          7:0] coal_time,
    input wire [`SMB_NVEC-1:0] coal_disable,

    // Completions from smb_ctag
    input wire                     cpl_valid,
    input wire                     cpl_ready,
    input wire [   `SMB_TAG_W-1:0] cpl_tag,
    input wire [   `SMB_QID_W-1:0] cpl_sqid,
    input wire [   `SMB_QID_W-1:0] cpl_cqid,
    input wire [   `SMB_CID_W-1:0] cpl_cid,
    input wire [`SMB_STATUS_W-1:0] cpl_status,
    input wire [             31:0] cpl_dw0,
    input wire                     cpl_lba,
    input wire                     tag_free_valid,
    input wire [   `SMB_TAG_W-1:0] tag_free_tag,

    // LBAs assigned by the back end
    input wire                  bec_valid,
    input wire [`SMB_TAG_W-1:0] bec_tag,
    input wire [          63:0] bec_lba,

    // Queue context
    input wire                    cqctx_rd_en,
    input wire [  `SMB_QID_W-1:0] cqctx_rd_qid,
    input wire [`SMB_HADDR_W-1:0] cqctx_base,
    input wire [`SMB_QSIZE_W-1:0] cqctx_size,
    input wire [ `SMB_QPTR_W-1:0] cqctx_head,
    input wire [  `SMB_VEC_W-1:0] cqctx_vector,
    input wire                    cqctx_ien,
    input wire                    cq_create_valid,
    input wire [  `SMB_QID_W-1:0] cq_create_qid,
    input wire                    cq_post_valid,
    input wire [  `SMB_QID_W-1:0] cq_post_qid,
    input wire                    sqhd_rd_en,
    input wire [  `SMB_QID_W-1:0] sqhd_rd_qid,
    input wire [ `SMB_QPTR_W-1:0] sqhd_rd_value,

    // MSI-X table
    input wire                  msix_rd_en,
    input wire [`SMB_VEC_W-1:0] msix_rd_vec,
    input wire [          63:0] msix_rd_addr,
    input wire [          31:0] msix_rd_data,
    input wire [ `SMB_NVEC-1:0] msix_mask,
    input wire [ `SMB_NVEC-1:0] msix_pba,
    input wire                  pba_set_valid,
    input wire [`SMB_VEC_W-1:0] pba_set_vec,
    input wire                  pba_clr_valid,
    input wire [`SMB_VEC_W-1:0] pba_clr_vec,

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
    input wire [             1:0] b_resp,

    // Status
    input wire                 ev_valid,
    input wire [`SMB_EV_W-1:0] ev_data,
    input wire                 idle,

    // Address choice and confirmation inside the unit
    input wire                  sel_msg,
    input wire [`SMB_VEC_W-1:0] msg_vec,
    input wire                  aw_check_reg,
    input wire                  aw_fire,

    // Entry being built
    input wire                  s1_valid_reg,
    input wire                  s1_lba_reg,
    input wire [`SMB_TAG_W-1:0] s1_tag_reg,
    input wire [`SMB_CQE_W-1:0] cqe
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  logic        [ `SMB_NTAG-1:0] tag_open;
  logic        [           5:0] writes_out;
  logic        [   `SMB_NQ-1:0] ien_of;
  logic        [`SMB_VEC_W-1:0] vec_of        [  `SMB_NQ];
  int unsigned                  owed          [`SMB_NVEC];
  logic                         post_irq;
  logic        [`SMB_VEC_W-1:0] post_vec;
  logic                         ctx_rd_past;
  logic        [`SMB_QID_W-1:0] ctx_qid_past;
  logic                         aw_held;
  logic        [ `SMB_NVEC-1:0] mask_past;
  logic                         sendable_last;
  logic                         sendable_past;
  logic                         sendable_old;
  logic                         w_held;
  logic                         msg_closed;
  logic                         port_open;

  // Write beats in issue order, for the error-log entry of a failed write
  typedef struct packed {
    logic                  msg;
    logic [`SMB_QID_W-1:0] sqid;
    logic [`SMB_CID_W-1:0] cid;
  } wr_rec_t;
  wr_rec_t wr_q[$];
  wr_rec_t err_rec;
  logic    err_due;
  logic [1:0] err_resp;

  // Track open completions and outstanding writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_open    <= '0;
      writes_out  <= '0;
      owed        <= '{default: 0};
      ctx_rd_past <= 1'b0;
      aw_held     <= 1'b0;
      w_held      <= 1'b0;
    end else begin
      if (tag_free_valid) tag_open[tag_free_tag] <= 1'b0;
      if (cpl_valid && cpl_ready) tag_open[cpl_tag] <= 1'b1;
      writes_out   <= writes_out + 6'(aw_fire) - 6'(b_valid);
      ctx_rd_past  <= cqctx_rd_en;
      ctx_qid_past <= cqctx_rd_qid;
      if (ctx_rd_past) begin
        ien_of[ctx_qid_past] <= cqctx_ien;
        vec_of[ctx_qid_past] <= cqctx_vector;
      end
      // Count a message when its address is confirmed, because a withdrawn message is read again
      for (int v = 0; v < `SMB_NVEC; v++) begin
        owed[v] <= owed[v] + ((post_irq && (32'(post_vec) == v)) ? 1 : 0)
            - ((aw_fire && sel_msg && (32'(msg_vec) == v) && (owed[v] != 0)) ? 1 : 0);
      end
      if (qsc_clear) owed <= '{default: 0};
      aw_held <= aw_valid && !aw_ready && !aw_check_reg;
      mask_past <= msix_mask;
      // The unit registers the MSI-X bits on entry, so its send decision is two cycles behind
      sendable_last <= cfg_msix_enable && !cfg_msix_func_mask;
      sendable_past <= sendable_last;
      sendable_old <= sendable_past;
      w_held <= w_valid && !w_ready;
    end
  end

  // Take the SQ ID and CID from each CQE beat, and tell a message by its 4 strobed bytes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q.delete();
      err_due <= 1'b0;
    end else begin
      if (w_valid && w_ready) begin
        wr_q.push_back('{msg: $countones(w_strb) == 4, sqid: `SMB_QID_W'(w_data[`SMB_CQE_SQID]),
                       cid: w_data[`SMB_CQE_CID]});
      end
      err_due <= 1'b0;
      if (b_valid && wr_q.size() != 0) begin
        err_due  <= b_resp[1];
        err_rec  <= wr_q[0];
        err_resp <= b_resp;
        void'(wr_q.pop_front());
      end
    end
  end

  // An entry posted in this cycle already counts for a message read in this cycle
  assign post_irq = cq_post_valid && ien_of[cq_post_qid];
  assign post_vec = vec_of[cq_post_qid];

  // Exactly one retirement per completion
  a_tag_not_open_twice :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      cpl_valid && cpl_ready |-> !tag_open[cpl_tag]);

  a_free_only_open :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) tag_free_valid |-> tag_open[tag_free_tag]);

  a_post_frees :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) cq_post_valid |-> tag_free_valid);

  // A message may be withdrawn once its vector is closed as the unit sees it, with the
  // mask one cycle and the port bits two cycles behind
  assign msg_closed = !sendable_past || mask_past[msg_vec];
  assign port_open  = cfg_msix_enable && !cfg_msix_func_mask;

  // AXI write rules
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      rst_n && aw_held && !qsc_stop && !(sel_msg && msg_closed) |-> aw_valid && $stable(
      aw_addr
  ) && $stable(
      aw_id
  ) && $stable(
      aw_len
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) w_held |-> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ));

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      aw_valid |-> (aw_id == `SMB_ID_CQ) && (aw_len == '0) && (aw_addr[5:0] == 6'd0));

  a_w_single :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) w_valid |-> w_last && (w_strb != '0));

  a_no_aw_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) aw_valid |-> !qsc_stop);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) b_valid |-> writes_out != '0);

  // Interrupt order and masking
  a_msix_after_cqe :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      msix_rd_en |-> (owed[msix_rd_vec] != 0) || (post_irq && (post_vec == msix_rd_vec))
      || msix_pba[msix_rd_vec]);

  a_msix_only_enabled :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      msix_rd_en |-> sendable_past && !mask_past[msix_rd_vec]);

  a_msix_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) msix_rd_en |-> !$past(qsc_stop));

  // The host port shows a confirmed address in the cycle of its confirmation. A message
  // confirmed with its mask bit set in the cycle before, or with the port bits closed
  // through the last four cycles, would reach m_axi later than the masking rule allows.
  a_msix_aw_open :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      aw_fire && sel_msg |-> !mask_past[msg_vec]
      && (port_open || sendable_last || sendable_past || sendable_old));

  // A taken address is confirmed or withdrawn in the next cycle, never taken twice
  a_aw_check :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) aw_check_reg |-> !aw_ready);

  a_pba_set_masked :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      pba_set_valid |-> mask_past[pba_set_vec] || !sendable_past);

  // A failed CQE write is logged by SQ ID and CID, since its tag may be in use again
  a_write_err_entry :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      err_due |-> ev_valid && (err_rec.msg ?
      (ev_data[`SMB_EV_CODE] == `SMB_EVC_MSIX_WRITE_ERR) && (ev_data[`SMB_EV_INFO] == {30'd0, err_resp}) :
      (ev_data[`SMB_EV_CODE] == `SMB_EVC_CQE_WRITE_ERR) && (ev_data[`SMB_EV_QID] == err_rec.sqid)
      && (ev_data[`SMB_EV_TAG] == '0)
      && (ev_data[`SMB_EV_INFO] == {14'd0, err_resp, err_rec.cid})));

  a_write_err_only :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) ev_valid |-> err_due);

  // Idle means nothing outstanding
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      idle |-> !aw_valid && !w_valid && (writes_out == '0));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !cpl_ready);

  // Dwords 0 and 1 carry the tag's last assigned LBA when the join asks for it, and dword 1
  // is 0 otherwise
  logic [63:0] lba_mem[`SMB_NTAG];

  always_ff @(posedge clk) if (bec_valid) lba_mem[bec_tag] <= bec_lba;

  a_cqe_lba :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      s1_valid_reg && s1_lba_reg |-> cqe[63:0] == lba_mem[s1_tag_reg]);
  a_cqe_dw1_zero :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      s1_valid_reg && !s1_lba_reg |-> cqe[`SMB_CQE_DW1] == '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind smb_cq smb_cq_chk u_cq_chk (.*);
