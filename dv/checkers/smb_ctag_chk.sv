// smb_ctag assertions

`include "smb_defs.vh"

module smb_ctag_chk (
    input logic clk,
    input logic rst_n,
    input logic qsc_stop,
    input logic qsc_clear,
    input logic [`SMB_NNS*`SMB_NS_W-1:0] ns_table,
    input logic zoned_set,
    input logic [`SMB_ZASL_W-1:0] zasl,
    input logic [`SMB_NQ-1:0] sq_deleting,
    input logic [`SMB_TAGCNT_W-1:0] tag_avail,
    input logic tag_rsv_valid,
    input logic [`SMB_QID_W-1:0] tag_rsv_qid,
    input logic [`SMB_FCNT_W-1:0] tag_rsv_count,
    input logic fetch_drop_valid,
    input logic [`SMB_QID_W-1:0] fetch_drop_qid,
    input logic [`SMB_NQ-1:0] sq_inflight_nz,
    input logic [`SMB_TAGCNT_W-1:0] admin_inflight,
    input logic sqe_valid,
    input logic sqe_ready,
    input logic [`SMB_SQE_W-1:0] sqe_data,
    input logic [`SMB_QID_W-1:0] sqe_qid,
    input logic [`SMB_QPTR_W-1:0] sqe_index,
    input logic [`SMB_QID_W-1:0] sqe_cqid,
    input logic sqe_urgent,
    input logic mbx_valid,
    input logic [`SMB_TAG_W-1:0] mbx_tag,
    input logic [`SMB_SQE_W-1:0] mbx_sqe,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [`SMB_DESC_W-1:0] cmd_desc,
    input logic cmd_write,
    input logic sent_valid,
    input logic [`SMB_TAG_W-1:0] sent_tag,
    input logic sent_write,
    input logic dd_shown_valid,
    input logic [`SMB_TAG_W-1:0] dd_shown_tag,
    input logic [`SMB_STATUS_W-1:0] dd_shown_status,
    input logic h2dq_valid,
    input logic h2dq_ready,
    input logic [`SMB_XF_W-1:0] h2dq_xfer,
    input logic d2hq_valid,
    input logic d2hq_ready,
    input logic [`SMB_XF_W-1:0] d2hq_xfer,
    input logic fwm_valid,
    input logic [1:0] fwm_ready,
    input logic [`SMB_TAG_W-1:0] fwm_tag,
    input logic fwm_dir,
    input logic [`SMB_BYTES_W-1:0] fwm_offset,
    input logic [`SMB_BYTES_W-1:0] fwm_len,
    input logic mvd_valid,
    input logic [`SMB_TAG_W-1:0] mvd_tag,
    input logic [`SMB_STATUS_W-1:0] mvd_status,
    input logic fwc_valid,
    input logic fwc_ready,
    input logic [`SMB_TAG_W-1:0] fwc_tag,
    input logic [`SMB_STATUS_W-1:0] fwc_status,
    input logic [31:0] fwc_dw0,
    input logic abr_valid,
    input logic abr_ready,
    input logic [`SMB_QID_W-1:0] abr_sqid,
    input logic [`SMB_CID_W-1:0] abr_cid,
    input logic abs_valid,
    input logic abs_found,
    input logic stop_valid,
    input logic [`SMB_TAG_W-1:0] stop_tag,
    input logic [`SMB_STATUS_W-1:0] stop_status,
    input logic bec_valid,
    input logic [`SMB_TAG_W-1:0] bec_tag,
    input logic [`SMB_STATUS_W-1:0] bec_status,
    input logic [63:0] bec_lba,
    input logic h2d_done_valid,
    input logic [`SMB_TAG_W-1:0] h2d_done_tag,
    input logic [`SMB_STATUS_W-1:0] h2d_done_status,
    input logic h2d_done_move,
    input logic d2h_done_valid,
    input logic [`SMB_TAG_W-1:0] d2h_done_tag,
    input logic [`SMB_STATUS_W-1:0] d2h_done_status,
    input logic d2h_done_move,
    input logic cpl_valid,
    input logic cpl_ready,
    input logic [`SMB_TAG_W-1:0] cpl_tag,
    input logic [`SMB_QID_W-1:0] cpl_sqid,
    input logic [`SMB_QID_W-1:0] cpl_cqid,
    input logic [`SMB_CID_W-1:0] cpl_cid,
    input logic [`SMB_STATUS_W-1:0] cpl_status,
    input logic [31:0] cpl_dw0,
    input logic cpl_lba,
    input logic tag_free_valid,
    input logic [`SMB_TAG_W-1:0] tag_free_tag,
    input logic ev_valid,
    input logic [`SMB_EV_W-1:0] ev_data,
    input logic idle,
    input logic mbx_pop_valid,
    input logic [`SMB_TAG_W-1:0] mbx_pop_tag,
    input logic aer_return_valid,
    input logic aer_rsv_valid,
    input logic aer_rsv_grant,
    input logic tmo_valid,
    input logic [`SMB_TAG_W-1:0] tmo_tag,

    // Internal signals, connected by name through the bind
    input logic h2d_mvd_ready,
    input logic d2h_mvd_ready,
    input logic h2d_move_in_ready,
    input logic d2h_move_in_ready,
    input logic send_cmd,
    input logic cmd_room,
    input logic admit,
    input logic tag_ready,
    input logic [`SMB_NTAG-1:0] halted,
    input logic tmo_take,
    input logic tmo_out,
    input logic tmo_pend_reg,
    input logic skip_valid,
    input logic [`SMB_TAG_W-1:0] skip_tag,
    input logic restop_take,
    input logic restop_pend_reg,
    input logic h2d_restop_take,
    input logic h2d_restop_pend_reg,
    input logic detach_valid,
    input logic [`SMB_TAG_W-1:0] new_tag,
    input logic [`SMB_SQE_W-1:0] adm_sqe,
    input logic adm_error,
    input logic [1:0] adm_kind,
    input logic [`SMB_NSIDX_W-1:0] adm_nsidx,
    input logic adm_match,
    input logic mark_valid,
    input logic [`SMB_TAG_W-1:0] mark_tag,
    input logic mark_ok,
    input logic [`SMB_TAG_W-1:0] push_tag,
    input logic h2d_push_urgent,
    input logic h2d_push_normal,
    input logic rlen_write
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  // No transfer is accepted in the cycle after a reset edge, because the readies come from
  // registers. The form with |=> leaves out the first edge, where $past has no sample and a
  // random start state may hold any ready high.
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !sqe_ready && (fwm_ready == 2'b00) && !fwc_ready && !abr_ready);

  // Valids come from registers that a reset clears
  a_valid_after_reset :
  assert property (@(posedge clk) !rst_n |=> !cmd_valid && !h2dq_valid && !d2hq_valid &&
      !cpl_valid && !mbx_valid && !aer_return_valid && !aer_rsv_valid && !mvd_valid &&
      !abs_valid && !stop_valid && !ev_valid);

  // Outputs hold until taken, a quiesce withdraws them
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      cmd_valid && !cmd_ready |=> qsc_stop || (cmd_valid && $stable(
      cmd_desc
  )));
  a_h2dq_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      h2dq_valid && !h2dq_ready |=> qsc_stop || (h2dq_valid && $stable(
      h2dq_xfer
  )));
  a_d2hq_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      d2hq_valid && !d2hq_ready |=> qsc_stop || (d2hq_valid && $stable(
      d2hq_xfer
  )));
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      cpl_valid && !cpl_ready |=> qsc_stop ||
      (cpl_valid && $stable(
      {cpl_tag, cpl_sqid, cpl_cqid, cpl_cid, cpl_status, cpl_dw0, cpl_lba}
  )));

  // Nothing leaves during a quiesce after its first cycle, in which the outputs are
  // still offered from registers
  a_quiet_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_stop && $past(
      qsc_stop
  ) |-> !cmd_valid && !h2dq_valid && !d2hq_valid && !cpl_valid && !mbx_valid && !abr_ready);

  // Internal FIFOs never overflow
  a_h2d_mvd_room :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      h2d_done_valid && h2d_done_move |-> h2d_mvd_ready);
  a_d2h_mvd_room :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      d2h_done_valid && d2h_done_move |-> d2h_mvd_ready);
  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) send_cmd |-> cmd_room);

  // A move is taken only when its own FIFO has room
  a_move_room :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      fwm_valid && fwm_ready[fwm_dir] |-> (fwm_dir ? h2d_move_in_ready : d2h_move_in_ready));
  a_admit_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) admit |-> tag_ready);

  // Counts stay in range
  a_avail_range :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) tag_avail <= `SMB_NTAG);
  a_admin_range :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) admin_inflight <= `SMB_NTAG);
  a_admin_nz :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      sq_inflight_nz[0] == (admin_inflight != 0));

  // A reservation never exceeds what is free
  a_rsv_covered :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      tag_rsv_valid |-> {7'd0, tag_rsv_count} <= tag_avail);

  // Tag life: issued once, completed once, freed once
  logic [`SMB_NTAG-1:0] issued_reg;
  logic [`SMB_NTAG-1:0] completed_reg;
  logic [`SMB_NTAG-1:0] admin_reg;

  wire cmd_take = cmd_valid && cmd_ready;
  wire cpl_take = cpl_valid && cpl_ready;
  wire [`SMB_TAG_W-1:0] cmd_tag = cmd_desc[`SMB_DESC_TAG];

  always_ff @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      issued_reg    <= '0;
      completed_reg <= '0;
      admin_reg     <= '0;
    end else begin
      if (cmd_take) issued_reg[cmd_tag] <= 1'b1;
      if (mbx_valid) begin
        issued_reg[mbx_tag] <= 1'b1;
        admin_reg[mbx_tag]  <= 1'b1;
      end
      if (cpl_take) begin
        issued_reg[cpl_tag]    <= 1'b1;
        completed_reg[cpl_tag] <= 1'b1;
      end
      if (tag_free_valid) begin
        issued_reg[tag_free_tag]    <= 1'b0;
        completed_reg[tag_free_tag] <= 1'b0;
        admin_reg[tag_free_tag]     <= 1'b0;
      end
    end
  end

  a_cmd_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) cmd_take |-> !issued_reg[cmd_tag]);
  a_mbx_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) mbx_valid |-> !issued_reg[mbx_tag]);
  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) cpl_take |-> !completed_reg[cpl_tag]);
  a_free_after_cpl :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      tag_free_valid |-> completed_reg[tag_free_tag]);
  a_h2dq_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      h2dq_valid && h2dq_ready |-> issued_reg[h2dq_xfer[`SMB_XF_TAG]]);
  a_d2hq_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      d2hq_valid && d2hq_ready |-> issued_reg[d2hq_xfer[`SMB_XF_TAG]]);
  a_fwc_admin :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      fwc_valid && fwc_ready |-> admin_reg[fwc_tag]);

  logic mark_taken_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || qsc_clear) mark_taken_reg <= 1'b0;
    else mark_taken_reg <= mark_valid && mark_ok;
  end

  // An Abort stop comes in the cycle after its mark, a timeout stop one or two cycles after
  // the timeout, and either before the completion has left
  a_stop_status :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      stop_valid |-> (stop_status == `SMB_ST_ABORT_REQUESTED) ||
      (stop_status == `SMB_ST_INTERNAL_ERROR));
  a_stop_with_answer :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      stop_valid && (stop_status == `SMB_ST_ABORT_REQUESTED) |->
      mark_taken_reg || restop_pend_reg || h2d_restop_pend_reg);
  a_timeout_stop_due :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      stop_valid && (stop_status == `SMB_ST_INTERNAL_ERROR) |->
      tmo_pend_reg || restop_pend_reg || h2d_restop_pend_reg);
  a_timeout_stopped :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_stop)
      tmo_take |=> ##[0:1] stop_valid && (stop_status == `SMB_ST_INTERNAL_ERROR));
  a_restop_sent :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_stop)
      restop_take |=> ##[0:2] stop_valid && !abs_valid && !tmo_pend_reg);
  a_restop_held_once :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) restop_take |-> !restop_pend_reg);
  a_h2d_restop_sent :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_stop)
      h2d_restop_take |=> ##[0:3] stop_valid && !abs_valid && !tmo_pend_reg &&
      !restop_pend_reg);
  a_h2d_restop_holds_queue :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) h2d_restop_pend_reg |-> !h2dq_valid);
  a_timeout_held_once :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) tmo_take |-> !tmo_pend_reg || tmo_out);

  // A stopped Read is never newly offered to a device-to-host context
  logic d2hq_offered;

  always_ff @(posedge clk) begin
    if (!rst_n || qsc_clear) d2hq_offered <= 1'b0;
    else d2hq_offered <= d2hq_valid && !d2hq_ready;
  end

  a_halted_read_kept :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      d2hq_valid && !d2hq_offered |-> d2hq_xfer[`SMB_XF_MOVE] ||
      !halted[d2hq_xfer[`SMB_XF_TAG]]);
  a_skip_live :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      skip_valid |-> issued_reg[skip_tag] && !completed_reg[skip_tag]);

  // Records carry the whole length and the metadata flag of their command
  a_h2dq_total :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      h2dq_valid && !h2dq_xfer[`SMB_XF_MOVE] |-> h2dq_xfer[`SMB_XF_TOTAL] == h2dq_xfer[`SMB_XF_BYTES]);
  a_d2hq_total :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      d2hq_valid && !d2hq_xfer[`SMB_XF_MOVE] |-> d2hq_xfer[`SMB_XF_TOTAL] == d2hq_xfer[`SMB_XF_BYTES]);
  a_move_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      d2hq_valid && d2hq_xfer[`SMB_XF_MOVE] |-> d2hq_xfer[`SMB_XF_META] == 1'b0);

  // Protection fields are zero without PI, and a storage tag check always has a tag
  a_h2dq_plain :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      h2dq_valid && h2dq_xfer[`SMB_XF_PITYPE] == 2'd0 |-> h2dq_xfer[`SMB_XF_PIF] == '0 &&
      h2dq_xfer[`SMB_XF_STS] == '0 && !h2dq_xfer[`SMB_XF_STC] && h2dq_xfer[`SMB_XF_SRT] == '0);
  a_d2hq_plain :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      d2hq_valid && d2hq_xfer[`SMB_XF_PITYPE] == 2'd0 |-> d2hq_xfer[`SMB_XF_PIF] == '0 &&
      d2hq_xfer[`SMB_XF_STS] == '0 && !d2hq_xfer[`SMB_XF_STC] && d2hq_xfer[`SMB_XF_SRT] == '0);
  a_h2dq_stc_sts :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      h2dq_valid && h2dq_xfer[`SMB_XF_STC] |-> h2dq_xfer[`SMB_XF_STS] != '0);
  a_d2hq_stc_sts :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      d2hq_valid && d2hq_xfer[`SMB_XF_STC] |-> d2hq_xfer[`SMB_XF_STS] != '0);
  // Zone Management carries CDW13 over the format fields, so those checks leave it out
  wire desc_zone = (cmd_desc[`SMB_DESC_OPC] == `SMB_OPC_ZONE_SEND) ||
      (cmd_desc[`SMB_DESC_OPC] == `SMB_OPC_ZONE_RECV);

  a_desc_plain :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      cmd_valid && cmd_desc[`SMB_DESC_TYPE] == `SMB_DT_CMD && cmd_desc[`SMB_DESC_PITYPE] == 2'd0 &&
      !desc_zone |-> cmd_desc[`SMB_DESC_PIF] == '0 && cmd_desc[`SMB_DESC_STS] == '0);
  a_desc_pi_meta :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      cmd_valid && cmd_desc[`SMB_DESC_TYPE] == `SMB_DT_CMD && cmd_desc[`SMB_DESC_PITYPE] != 2'd0 &&
      !desc_zone |-> cmd_desc[`SMB_DESC_META] &&
      cmd_desc[`SMB_DESC_TUPLE16] == (cmd_desc[`SMB_DESC_PIF] != `SMB_PIF_16));

  // Asynchronous Event Requests give back their entry on entry to the mailbox, and are
  // taken off the admin count once, by a pop
  a_aer_release_mbx :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      aer_return_valid |-> mbx_valid && (mbx_sqe[`SMB_SQE_OPC] == `SMB_OPC_ADMIN_AER));
  a_aer_detach_admin :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      detach_valid |-> admin_reg[mbx_pop_tag] && !completed_reg[mbx_pop_tag]);
  a_aer_grant_asked :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) aer_rsv_grant |-> aer_rsv_valid);
  a_aer_quiet_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_stop && $past(
      qsc_stop
  ) |-> !aer_rsv_valid);
  a_stop_not_completed :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) stop_valid |-> !completed_reg[stop_tag]);

  // A command descriptor is flagged as moving host data exactly when it is a Write, a Zone
  // Append or a Set Zone Descriptor Extension
  wire [7:0] cmd_opc = cmd_desc[`SMB_DESC_OPC];
  wire [16:0] cmd_cdw13 = cmd_desc[`SMB_DESC_ZCDW13];
  wire cmd_set_ext = (cmd_opc == `SMB_OPC_ZONE_SEND) && (cmd_cdw13[7:0] == `SMB_ZSA_SET_ZDE);
  wire cmd_is_write = (cmd_opc == `SMB_OPC_WRITE) || (cmd_opc == `SMB_OPC_ZONE_APPEND) ||
      cmd_set_ext;

  a_write_flag :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      cmd_valid && cmd_desc[`SMB_DESC_TYPE] == `SMB_DT_CMD |-> cmd_write == cmd_is_write);

  // Note the Writes whose descriptor has left for smb_be but not yet been handed over on m_desc
  logic [`SMB_NTAG-1:0] write_out_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      write_out_reg <= '0;
    end else begin
      if (sent_valid) write_out_reg[sent_tag] <= 1'b0;
      if (cmd_take && cmd_write) write_out_reg[cmd_tag] <= 1'b1;
    end
  end

  // The handshake of a Write's descriptor pushes its tag on exactly one host-to-device lane in
  // the cycle it is reported, and nothing else pushes there, so no Write reaches a stream
  // before the back end has taken its descriptor
  a_sent_write_out :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      sent_valid && sent_write |-> write_out_reg[sent_tag]);
  a_write_pushes_once :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      sent_valid && sent_write |-> (h2d_push_urgent ^ h2d_push_normal) && (push_tag == sent_tag));
  a_push_from_write :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      h2d_push_urgent || h2d_push_normal |-> sent_valid && sent_write);

  // PI remap is set only on a Zone Append with PI type 1 or 2
  a_desc_piremap :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      cmd_valid && cmd_desc[`SMB_DESC_TYPE] == `SMB_DT_CMD && cmd_desc[`SMB_DESC_PIREMAP] &&
      !desc_zone |->
      cmd_opc == `SMB_OPC_ZONE_APPEND &&
      (cmd_desc[`SMB_DESC_PITYPE] == 2'd1 || cmd_desc[`SMB_DESC_PITYPE] == 2'd2));

  // Zone Append and Zone Management Send: placed once the back-end completion with success
  // arrives, whatever Abort marked it before. The checker keeps the commands that follow
  // the rule, which of them are Zone Appends, their placement and data errors, and the tag
  // that the open Abort request marked.
  logic [`SMB_NTAG-1:0] place_reg;
  logic [`SMB_NTAG-1:0] lba_reg;
  logic [`SMB_NTAG-1:0] placed_reg;
  logic [`SMB_NTAG-1:0] data_err_reg;
  logic [`SMB_NTAG-1:0] bec_in_reg;
  logic mark_open_reg;
  logic [`SMB_TAG_W-1:0] mark_last_tag_reg;

  wire bec_placing = bec_valid && (bec_status == `SMB_ST_SUCCESS) && place_reg[bec_tag];
  wire mark_placed = placed_reg[mark_tag] || (bec_placing && bec_tag == mark_tag);
  wire tmo_placed = placed_reg[tmo_tag] || (bec_placing && bec_tag == tmo_tag);

  always_ff @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      place_reg <= '0;
      lba_reg <= '0;
      placed_reg <= '0;
      data_err_reg <= '0;
      bec_in_reg <= '0;
      mark_open_reg <= 1'b0;
    end else begin
      if (admit) begin
        place_reg[new_tag]    <= 1'b0;
        lba_reg[new_tag]      <= 1'b0;
        placed_reg[new_tag]   <= 1'b0;
        data_err_reg[new_tag] <= 1'b0;
        bec_in_reg[new_tag]   <= 1'b0;
      end
      if (bec_valid) bec_in_reg[bec_tag] <= 1'b1;
      if (cmd_take && (cmd_opc == `SMB_OPC_ZONE_APPEND || cmd_opc == `SMB_OPC_ZONE_SEND))
        place_reg[cmd_tag] <= 1'b1;
      if (cmd_take && cmd_opc == `SMB_OPC_ZONE_APPEND) lba_reg[cmd_tag] <= 1'b1;
      if (bec_placing) placed_reg[bec_tag] <= 1'b1;
      if (qsc_stop || abs_valid) mark_open_reg <= 1'b0;
      else if (mark_valid && mark_ok) mark_open_reg <= 1'b1;
      if (dd_shown_valid && dd_shown_status != `SMB_ST_SUCCESS) data_err_reg[dd_shown_tag] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (mark_valid && mark_ok) mark_last_tag_reg <= mark_tag;
  end

  // A placed command is never marked stopped or timed out afterwards
  a_placed_no_mark :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      mark_valid && mark_ok |-> !mark_placed);
  a_placed_no_timeout :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) tmo_take |-> !tmo_placed);

  // Dword 0 of an I/O command is 0, and only a placed Zone Append asks for its LBA
  a_dw_placed_only :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      cpl_valid && !admin_reg[cpl_tag] |-> cpl_dw0 == '0 &&
      ((placed_reg[cpl_tag] && lba_reg[cpl_tag]) || !cpl_lba));
  a_lba_admin :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      cpl_valid && admin_reg[cpl_tag] |-> !cpl_lba);

  // A placed command that met no data error completes with success, whatever Abort,
  // timeout or deletion came, and a Zone Append with its LBA. The LBA goes out only with
  // success.
  a_placed_success :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      cpl_valid && placed_reg[cpl_tag] && !data_err_reg[cpl_tag] |->
      cpl_status == `SMB_ST_SUCCESS && (cpl_lba == lba_reg[cpl_tag]));

  // An Abort that marked a Zone Append or a Send is answered after the back-end completion,
  // found exactly when that completion did not place it
  a_append_answer_waits :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      abs_valid && mark_open_reg && place_reg[mark_last_tag_reg] |->
      bec_in_reg[mark_last_tag_reg]);
  a_append_answer_placed :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      abs_valid && mark_open_reg && place_reg[mark_last_tag_reg] |->
      abs_found == !placed_reg[mark_last_tag_reg]);
  a_lba_with_success :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      cpl_valid && placed_reg[cpl_tag] && cpl_status != `SMB_ST_SUCCESS |-> !cpl_lba);

  c_placed_cpl :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
      cpl_valid && cpl_ready && placed_reg[cpl_tag] && cpl_status == `SMB_ST_SUCCESS);

  // Zone Management: the descriptor carries the dword count and CDW13 bits 16:0 in place of
  // NLB and the format fields and has no FUA. The checker keeps what admission took per tag.
  logic [14:0] zone_dw_mem[`SMB_NTAG];
  logic [16:0] zone_cdw13_mem[`SMB_NTAG];
  logic [63:0] report_mem[`SMB_NTAG];
  logic [`SMB_NTAG-1:0] receive_reg;

  wire [7:0] adm_opc = adm_sqe[`SMB_SQE_OPC];
  wire [`SMB_NS_W-1:0] adm_ns = ns_table[adm_nsidx*`SMB_NS_W+:`SMB_NS_W];
  wire [7:0] adm_zdes = adm_ns[`SMB_NS_ZDES];
  wire [14:0] adm_zone_dw = (adm_opc == `SMB_OPC_ZONE_RECV) ? adm_sqe[398:384] :
      (adm_sqe[423:416] == `SMB_ZSA_SET_ZDE) ? 15'(16 * int'(adm_zdes) - 1) : 15'd0;

  always_ff @(posedge clk) begin
    if (admit && !adm_error) begin
      zone_dw_mem[new_tag] <= adm_zone_dw;
      zone_cdw13_mem[new_tag] <= adm_sqe[432:416];
    end
    if (bec_valid) report_mem[bec_tag] <= bec_lba;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || qsc_clear) receive_reg <= '0;
    else if (admit)
      receive_reg[new_tag] <= !adm_error && (adm_kind == `SMB_KIND_READ) &&
          (adm_opc == `SMB_OPC_ZONE_RECV);
  end

  a_zone_desc :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      cmd_valid && desc_zone |-> cmd_desc[`SMB_DESC_ZDW] == zone_dw_mem[cmd_tag] &&
      cmd_desc[`SMB_DESC_ZCDW13] == zone_cdw13_mem[cmd_tag] && !cmd_desc[`SMB_DESC_FUA]);

  // Only a Receive's record has the zero fill, its report length never passes the transfer
  // and is the back end's length clamped to it. A Zone Management record has no metadata
  // and no protection.
  wire [`SMB_TAG_W-1:0] d2hq_tag = d2hq_xfer[`SMB_XF_TAG];
  wire [63:0] d2hq_report = report_mem[d2hq_tag];
  wire [63:0] d2hq_bytes = 64'(d2hq_xfer[`SMB_XF_BYTES]);

  a_zfill_receive :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      d2hq_valid |-> d2hq_xfer[`SMB_XF_ZFILL] == (!d2hq_xfer[`SMB_XF_MOVE] && receive_reg[d2hq_tag]));
  a_zfill_not_h2d :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      h2dq_valid |-> !h2dq_xfer[`SMB_XF_ZFILL] && h2dq_xfer[`SMB_XF_RLEN] == '0);
  a_rlen_within :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      d2hq_valid |-> d2hq_xfer[`SMB_XF_RLEN] <= d2hq_xfer[`SMB_XF_BYTES] &&
      (d2hq_xfer[`SMB_XF_ZFILL] || d2hq_xfer[`SMB_XF_RLEN] == '0));
  a_rlen_report :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      d2hq_valid && d2hq_xfer[`SMB_XF_ZFILL] |->
      64'(d2hq_xfer[`SMB_XF_RLEN]) == ((d2hq_report < d2hq_bytes) ? d2hq_report : d2hq_bytes));
  a_zfill_plain :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      d2hq_valid && d2hq_xfer[`SMB_XF_ZFILL] |-> !d2hq_xfer[`SMB_XF_META] &&
      !d2hq_xfer[`SMB_XF_TUPLE16] && d2hq_xfer[`SMB_XF_PITYPE] == 2'd0 &&
      !d2hq_xfer[`SMB_XF_PRACT] && d2hq_xfer[`SMB_XF_PRCHK] == '0 && !d2hq_xfer[`SMB_XF_STC]);

  // Write the report-length memory only in the cycle after a back-end completion
  a_rlen_write :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rlen_write |-> $past(bec_valid));

  c_zfill_short :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
      d2hq_valid && d2hq_ready && d2hq_xfer[`SMB_XF_ZFILL] &&
      d2hq_xfer[`SMB_XF_RLEN] < d2hq_xfer[`SMB_XF_BYTES]);
  c_send_placed :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
      cpl_valid && cpl_ready && placed_reg[cpl_tag] && !lba_reg[cpl_tag]);

  // Abort answers follow requests one to one
  int aborts_open;

  always_ff @(posedge clk) begin
    if (!rst_n || qsc_clear) aborts_open <= 0;
    else aborts_open <= aborts_open + int'(abr_valid && abr_ready) - int'(abs_valid);
  end

  a_abs_requested :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) abs_valid |-> aborts_open > 0);

  // Handshake coverage
  c_cmd_stall :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) cmd_valid && !cmd_ready);
  c_cpl_stall :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) cpl_valid && !cpl_ready);
  c_sqe_stall :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) sqe_valid && !sqe_ready);
  c_pool_empty :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) tag_avail == 0);
  c_events_together :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
      bec_valid && dd_shown_valid && d2h_done_valid);
  c_bec_with_data_done :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
      bec_valid && dd_shown_valid && bec_tag == dd_shown_tag);

endmodule

// The stop merge and the move queues are submodules, so their internal signals are
// reached by hierarchical name
bind smb_ctag smb_ctag_chk u_chk (
    .*,
    .h2d_mvd_ready      (u_move.h2d_mvd_ready),
    .d2h_mvd_ready      (u_move.d2h_mvd_ready),
    .h2d_move_in_ready  (u_move.h2d_move_in_ready),
    .d2h_move_in_ready  (u_move.d2h_move_in_ready),
    .tmo_take           (u_stop.tmo_take),
    .tmo_out            (u_stop.tmo_out),
    .tmo_pend_reg       (u_stop.tmo_pend_reg),
    .restop_take        (u_stop.restop_take),
    .restop_pend_reg    (u_stop.restop_pend_reg),
    .h2d_restop_take    (u_stop.h2d_restop_take),
    .h2d_restop_pend_reg(u_stop.h2d_restop_pend_reg),
    .h2d_push_urgent    (u_h2d_urgent.push_valid),
    .h2d_push_normal    (u_h2d_normal.push_valid),
    .rlen_write         (u_xfer.rlen_wr_reg)
);
