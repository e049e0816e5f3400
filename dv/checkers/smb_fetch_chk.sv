// smb_fetch assertions

`include "smb_defs.vh"

module smb_fetch_chk (
    input logic clk,
    input logic rst_n,
    input logic qsc_stop,
    input logic qsc_clear,
    input logic fr_valid,
    input logic [`SMB_QID_W-1:0] fr_qid,
    input logic [`SMB_HADDR_W-1:0] fr_addr,
    input logic [`SMB_FCNT_W-1:0] fr_count,
    input logic [`SMB_QPTR_W-1:0] fr_index,
    input logic [`SMB_QID_W-1:0] fr_cqid,
    input logic fr_urgent,
    input logic slot_release_valid,
    input logic slot_release_urgent,
    input logic ar_valid,
    input logic ar_ready,
    input logic [`SMB_MID_W-1:0] ar_id,
    input logic [`SMB_HADDR_W-1:0] ar_addr,
    input logic [`SMB_LEN_W-1:0] ar_len,
    input logic ar_urgent,
    input logic r_valid,
    input logic [`SMB_MID_W-1:0] r_id,
    input logic [`SMB_DATA_W-1:0] r_data,
    input logic r_last,
    input logic [1:0] r_resp,
    input logic r_poison,
    input logic sqe_valid,
    input logic sqe_ready,
    input logic [`SMB_SQE_W-1:0] sqe_data,
    input logic [`SMB_QID_W-1:0] sqe_qid,
    input logic [`SMB_QPTR_W-1:0] sqe_index,
    input logic [`SMB_QID_W-1:0] sqe_cqid,
    input logic sqe_urgent,
    input logic sqhd_valid,
    input logic [`SMB_QID_W-1:0] sqhd_qid,
    input logic [`SMB_QPTR_W-1:0] sqhd_index,
    input logic fetch_drop_valid,
    input logic [`SMB_QID_W-1:0] fetch_drop_qid,
    input logic [`SMB_QID_W-1:0] fetch_drop_cqid,
    input logic [`SMB_NQ-1:0] sq_deleting,
    input logic ev_valid,
    input logic [`SMB_EV_W-1:0] ev_data,
    input logic idle,

    // Internal signals, connected by name through the bind
    input logic alloc_found,
    input logic [`SMB_NFSLOT-1:0] is_free,
    input logic [`SMB_NFSLOT-1:0] deleting_reg,
    input logic [`SMB_QID_W-1:0] qid_reg[`SMB_NFSLOT]
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  // Slots in use, counted from requests and token returns
  int slots_used;
  int entries_open;

  always_ff @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      slots_used   <= 0;
      entries_open <= 0;
    end else begin
      slots_used <= slots_used + int'(fr_valid) - int'(slot_release_valid);
      entries_open <= entries_open + (fr_valid ? int'(fr_count) : 0) -
          int'(sqe_valid && sqe_ready) - int'(fetch_drop_valid);
    end
  end

  // A request always finds a free slot
  a_fr_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) fr_valid |-> slots_used < `SMB_NFSLOT);
  a_fr_alloc :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) fr_valid |-> alloc_found);
  a_fr_count :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      fr_valid |-> fr_count >= 1 && fr_count <= 8);
  a_slots_range :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      slots_used >= 0 && slots_used <= `SMB_NFSLOT);

  // Every entry is released or dropped exactly once
  a_entries_range :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) entries_open >= 0);
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      idle |-> entries_open == 0 && slots_used == 0);

  // Address requests hold until taken, a quiesce withdraws them
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      ar_valid && !ar_ready |=>
      qsc_stop || (ar_valid && $stable(
      {ar_id, ar_addr, ar_len}
  )));
  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      ar_valid |-> ar_id < `SMB_NFSLOT && ar_len < 8);
  a_ar_quiet_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_stop |-> !ar_valid);

  // One read per slot on the bus, beats only for reads in flight
  logic [`SMB_NFSLOT-1:0] reading_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_reg <= '0;
    end else begin
      if (r_valid && r_last) reading_reg[r_id[2:0]] <= 1'b0;
      if (ar_valid && ar_ready) reading_reg[ar_id[2:0]] <= 1'b1;
    end
  end

  a_ar_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      ar_valid && ar_ready |-> !reading_reg[ar_id[2:0]]);
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      r_valid |-> r_id < `SMB_NFSLOT && reading_reg[r_id[2:0]]);

  // Released entries hold until taken
  a_sqe_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      sqe_valid && !sqe_ready |=> sqe_valid &&
      $stable(
      {sqe_data, sqe_qid, sqe_index, sqe_cqid, sqe_urgent}
  ));
  a_sqhd_follows :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      sqhd_valid == (sqe_valid && sqe_ready));
  a_sqhd_fields :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      sqhd_valid |-> sqhd_qid == sqe_qid && sqhd_index == sqe_index);

  // Only retry and fatal events
  a_ev_code :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      ev_valid |-> ev_data[`SMB_EV_CODE] == `SMB_EVC_SQE_RETRY ||
                   ev_data[`SMB_EV_CODE] == `SMB_EVC_SQE_FATAL);

  // Coverage
  c_sqe_stall :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) sqe_valid && !sqe_ready);
  c_all_slots :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) slots_used == `SMB_NFSLOT);
  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
      ev_valid && ev_data[`SMB_EV_CODE] == `SMB_EVC_SQE_RETRY);
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) fetch_drop_valid);

  // The deletion bit of a slot in use is the deletion of its SQ a cycle ago
  logic [`SMB_NQ-1:0] deleting_d1;
  always @(posedge clk) deleting_d1 <= sq_deleting;

  for (genvar slot = 0; slot < `SMB_NFSLOT; slot++) begin : g_slot
    a_deleting_follows :
    assert property (@(posedge clk) disable iff (!rst_n_sampled) !is_free[slot] && $past(
        rst_n
    ) |-> (deleting_reg[slot] == deleting_d1[qid_reg[slot]]));
  end

endmodule

bind smb_fetch smb_fetch_chk u_chk (.*);
