// Queue context checker

`include "smb_defs.vh"

module smb_qctx_chk (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            qsc_stop,
    input logic                            qsc_clear,
    input logic                            admin_load,
    input logic                            aer_return_valid,
    input logic                            aer_rsv_valid,
    input logic                            aer_rsv_grant,
    input logic [                    11:0] aqa_asqs,
    input logic [                    11:0] aqa_acqs,
    input logic [                    63:0] asq_base,
    input logic [                    63:0] qop_base,
    input logic                            db_valid,
    input logic                            db_cq,
    input logic [          `SMB_QID_W-1:0] db_qid,
    input logic                            qop_valid,
    input logic                            qop_ready,
    input logic [          `SMB_QOP_W-1:0] qop_code,
    input logic [          `SMB_QID_W-1:0] qop_qid,
    input logic [        `SMB_QSIZE_W-1:0] qop_size,
    input logic                            qop_done_valid,
    input logic [          `SMB_QOP_W-1:0] qop_done_status,
    input logic                            sqdel_valid,
    input logic                            sqdel_ready,
    input logic [          `SMB_QID_W-1:0] sqdel_qid,
    input logic [             `SMB_NQ-1:0] sq_deleting,
    input logic [             `SMB_NQ-1:0] sq_eligible,
    input logic                            pick_valid,
    input logic [          `SMB_QID_W-1:0] pick_qid,
    input logic                            pick_cancel_valid,
    input logic                            tag_rsv_valid,
    input logic [          `SMB_QID_W-1:0] tag_rsv_qid,
    input logic [         `SMB_FCNT_W-1:0] tag_rsv_count,
    input logic                            fr_valid,
    input logic [          `SMB_QID_W-1:0] fr_qid,
    input logic [        `SMB_HADDR_W-1:0] fr_addr,
    input logic [         `SMB_FCNT_W-1:0] fr_count,
    input logic [         `SMB_QPTR_W-1:0] fr_index,
    input logic [          `SMB_QID_W-1:0] fr_cqid,
    input logic                            fetch_drop_valid,
    input logic [          `SMB_QID_W-1:0] fetch_drop_cqid,
    input logic                            cq_post_valid,
    input logic [          `SMB_QID_W-1:0] cq_post_qid,
    input logic                            ev_valid,
    input logic [           `SMB_EV_W-1:0] ev_data,
    input logic [             `SMB_NQ-1:0] sq_masked,
    input logic                            db_cq_apply,
    input logic [          `SMB_QID_W-1:0] db2_qid,
    input logic [        `SMB_QSIZE_W-1:0] db2_step,
    input logic [`SMB_NQ*`SMB_QSIZE_W-1:0] cq_free,
    input logic                            wb_valid,
    input logic [          `SMB_QID_W-1:0] check_cqid,
    input logic [        `SMB_QSIZE_W-1:0] check_cq_free
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  localparam NQ = `SMB_NQ;
  localparam SW = `SMB_QSIZE_W;

  // Shadow of queue sizes, fetch positions and CQ use
  int                        sq_entries    [NQ];
  int                        cq_entries    [NQ];
  int                        next_fetch    [NQ];
  int                        cq_used       [NQ];
  longint                    sq_base       [NQ];
  int                        qop_open;
  logic   [            63:0] qop_base_seen;
  logic   [  `SMB_QOP_W-1:0] qop_code_seen;
  logic   [  `SMB_QID_W-1:0] qop_qid_seen;
  logic   [`SMB_QSIZE_W-1:0] qop_size_seen;

  // Update the shadow from copies, so that the assertions sample the state
  // as it stood before the edge
  always @(posedge clk) begin
    int sq_entries_next[NQ];
    int cq_entries_next[NQ];
    int next_fetch_next[NQ];
    int cq_used_next[NQ];
    longint sq_base_next[NQ];
    sq_base_next    = sq_base;
    sq_entries_next = sq_entries;
    cq_entries_next = cq_entries;
    next_fetch_next = next_fetch;
    cq_used_next    = cq_used;
    if (!rst_n || qsc_clear) begin
      for (int q = 0; q < NQ; q++) begin
        sq_entries_next[q] = 0;
        cq_entries_next[q] = 0;
        next_fetch_next[q] = 0;
        cq_used_next[q]    = 0;
      end
    end else begin
      // Record queue creation
      if (qop_done_valid && qop_done_status == `SMB_QOPST_OK) begin
        if (qop_code_seen == `SMB_QOP_CREATE_SQ) begin
          sq_entries_next[qop_qid_seen] = int'(qop_size_seen) + 1;
          sq_base_next[qop_qid_seen]    = qop_base_seen;
          next_fetch_next[qop_qid_seen] = 0;
        end
        if (qop_code_seen == `SMB_QOP_CREATE_CQ) begin
          cq_entries_next[qop_qid_seen] = int'(qop_size_seen) + 1;
          cq_used_next[qop_qid_seen]    = 0;
        end
      end
      if (admin_load) begin
        sq_entries_next[0] = int'(aqa_asqs) + 1;
        sq_base_next[0]    = asq_base;
        cq_entries_next[0] = int'(aqa_acqs) + 1;
        next_fetch_next[0] = 0;
        cq_used_next[0]    = 0;
      end

      // Follow fetches and CQ entries
      if (fr_valid && sq_entries[fr_qid] != 0) begin
        next_fetch_next[fr_qid] = (int'(fr_index) + int'(fr_count)) % sq_entries[fr_qid];
      end
      if (fr_valid) cq_used_next[fr_cqid] += int'(fr_count);
      if (fetch_drop_valid) cq_used_next[fetch_drop_cqid] -= 1;
      if (db_cq_apply) cq_used_next[db2_qid] -= int'(db2_step);
      // Asynchronous Event Requests give back their entry and later take one again
      if (aer_return_valid) cq_used_next[0] -= 1;
      if (aer_rsv_grant) cq_used_next[0] += 1;
    end
    sq_base    <= sq_base_next;
    sq_entries <= sq_entries_next;
    cq_entries <= cq_entries_next;
    next_fetch <= next_fetch_next;
    cq_used    <= cq_used_next;
  end

  // Track the open queue operation
  always @(posedge clk) begin
    if (!rst_n) begin
      qop_open <= 0;
    end else begin
      qop_open <= qop_open + int'(qop_valid && qop_ready) - int'(qop_done_valid);
    end
    if (qop_valid && qop_ready) begin
      qop_code_seen <= qop_code;
      qop_qid_seen  <= qop_qid;
      qop_size_seen <= qop_size;
      qop_base_seen <= qop_base;
    end
  end

  logic [NQ-1:0] deleting_d1;
  always @(posedge clk) deleting_d1 <= sq_deleting;

  // Fetch requests
  a_fr_count :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    fr_valid |-> (fr_count >= 1) && (fr_count <= 8));

  a_fr_queue_end :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    fr_valid |-> (int'(fr_index) + int'(fr_count) <= sq_entries[fr_qid]));

  a_fr_page :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    fr_valid |-> (int'(fr_addr[11:6]) + int'(fr_count) <= 64));

  a_fr_address :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    fr_valid |-> (fr_addr == 64'(sq_base[fr_qid] + 64 * longint'(fr_index))));

  a_fr_aligned :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) fr_valid |-> (fr_addr[5:0] == 6'd0));

  // No SQ entry is fetched twice or skipped
  a_fr_in_order :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    fr_valid |-> (int'(fr_index) == next_fetch[fr_qid]));

  a_fr_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) fr_valid |-> !$past(qsc_stop));

  a_fr_not_deleting :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) fr_valid |-> !deleting_d1[fr_qid]);

  a_rsv_with_fetch :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) tag_rsv_valid == fr_valid);

  a_rsv_matches :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    fr_valid |-> (tag_rsv_qid == fr_qid) && (tag_rsv_count == fr_count));

  a_cancel_or_fetch :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) !(fr_valid && pick_cancel_valid));

  // Picks
  a_pick_not_masked :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) pick_valid |-> !sq_masked[pick_qid]);

  a_pick_in_range :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) pick_valid |-> (pick_qid < NQ));

  a_masked_not_eligible :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) (sq_masked & sq_eligible) == '0);

  // CQ reservations
  a_cq_reserve_limit :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    fr_valid |-> (cq_used[fr_cqid] + int'(fr_count) <= cq_entries[fr_cqid] - 1));

  a_cq_drop_positive :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    fetch_drop_valid |-> (cq_used[fetch_drop_cqid] >= 1));

  a_cq_doorbell_positive :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    db_cq_apply |-> (cq_used[db2_qid] >= int'(db2_step)));

  // The entry leaves the free count a cycle ahead of the grant, so a fetch
  // request for the admin CQ in the grant's cycle was sized without it
  a_aer_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    aer_rsv_grant |-> (cq_used[0] + 1 <= cq_entries[0] - 1) && !(fr_valid && (fr_cqid == '0)));

  // The grant is registered, so smb_ctag must still hold the request in its
  // cycle. It drops the request only after a grant or a stop.
  a_aer_grant_asked :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) aer_rsv_grant |-> $past(
      aer_rsv_valid
  ) && !$past(
      qsc_stop
  ));

  a_aer_grant_once :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && aer_rsv_grant |=> !aer_rsv_grant);

  // Hold the admin SQ back from the cycle after an event request, because the
  // hold is registered and the settle must cover the pick of the first cycle
  a_aer_hold_admin :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $past(
      aer_rsv_valid
  ) |-> !sq_eligible[0]);

  a_aer_grant_in_reset :
  assert property (@(posedge clk) !rst_n |=> !aer_rsv_grant);

  // Queue operations
  a_qop_one_open :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) (qop_open >= 0) && (qop_open <= 1));

  a_qop_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !qop_ready);

  a_sqdel_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    sqdel_valid && !sqdel_ready |=> sqdel_valid && $stable(
      sqdel_qid
  ));

  a_sqdel_marked :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) sqdel_valid |-> sq_deleting[sqdel_qid]);

  a_admin_never_deleting :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) !sq_deleting[0]);

  // Only the code and queue fields of an event are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_event_info = ^ev_data[63:16];
  /* verilator lint_on UNUSEDSIGNAL */

  // Events
  a_event_qid :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    ev_valid && (ev_data[7:0] != `SMB_EVC_DB_INVALID_REG) |-> (ev_data[15:8] < NQ));

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    ev_valid |-> (ev_data[7:0] == `SMB_EVC_DB_INVALID_REG) ||
        (ev_data[7:0] == `SMB_EVC_DB_INVALID_VALUE) || (ev_data[7:0] == `SMB_EVC_PARITY));

  // Coverage of the interlock cases
  c_doorbell_on_picked :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) db_valid && !db_cq && sq_masked[db_qid]);

  c_back_to_back_pick :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) fr_valid ##1 fr_valid);

  c_cancel :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) pick_cancel_valid);

  c_cq_post :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) cq_post_valid && (cq_post_qid != 0));

  // The free count read ahead of its stage matches the counter of that stage
  a_cq_free_row :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    wb_valid |-> (check_cq_free == cq_free[check_cqid*SW+:SW]));

endmodule

bind smb_qctx smb_qctx_chk u_chk (.*);
