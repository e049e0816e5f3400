// Arbiter checker

`include "smb_defs.vh"

module smb_arb_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   qsc_stop,
    input logic                   qsc_clear,
    input logic [            2:0] cc_ams,
    input logic [            2:0] arb_burst,
    input logic [    `SMB_NQ-1:0] sq_eligible,
    input logic                   pick_valid,
    input logic [ `SMB_QID_W-1:0] pick_qid,
    input logic                   pick_urgent,
    input logic [`SMB_FCNT_W-1:0] pick_max,
    input logic                   pick_cancel_valid,
    input logic                   pick_cancel_urgent,
    input logic                   slot_release_valid,
    input logic                   slot_release_urgent,

    // Internal signals, connected by name through the bind
    input logic        last_admin_reg,
    input logic [ 7:0] last_group_hot_reg,
    input logic [ 3:0] last_member_reg,
    input logic [15:0] last_member_hot_reg
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  localparam int SLOTS = `SMB_NFSLOT;

  // Free fetch slots as seen at the ports
  int tokens;
  int tokens_next;

  always_comb begin
    tokens_next = tokens;
    if (pick_valid) tokens_next--;
    if (slot_release_valid) tokens_next++;
    if (pick_cancel_valid) tokens_next++;
  end

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      tokens <= SLOTS;
    end else begin
      tokens <= tokens_next;
    end
  end

  // Eligibility as the tree sampled it
  logic [`SMB_NQ-1:0] eligible_d1, eligible_d2, eligible_d3;
  always @(posedge clk) begin
    eligible_d1 <= sq_eligible;
    eligible_d2 <= eligible_d1;
    eligible_d3 <= eligible_d2;
  end

  // Tokens. A pick leaves at least one slot to the urgent class.
  a_pick_has_token :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) pick_valid |-> (tokens >= 1));

  a_normal_leaves_urgent_slot :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    pick_valid && !pick_urgent |-> (tokens >= 2));

  a_token_pool :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) (tokens >= 0) && (tokens <= SLOTS));

  // Picks
  a_pick_in_range :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) pick_valid |-> (pick_qid < `SMB_NQ));

  a_pick_max_range :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    pick_valid |-> (pick_max >= 1) && (pick_max <= 8));

  a_pick_max_admin :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    pick_valid && (pick_qid == 0) |-> (pick_max == 8));

  a_pick_max_burst :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) pick_valid && (pick_qid != 0) && $stable(
      arb_burst
  ) |-> (pick_max == ((arb_burst >= 3) ? 4'd8 : (4'd1 << arb_burst))));

  a_no_pick_stopped :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) pick_valid |-> !$past(qsc_stop));

  a_urgent_only_wrr :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) pick_valid && pick_urgent |-> ($past(
      cc_ams
  ) == `SMB_AMS_WRR));

  a_admin_not_urgent :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    pick_valid && (pick_qid == 0) |-> !pick_urgent);

  // A picked queue was eligible when the tree sampled it
  a_pick_was_eligible :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) pick_valid |-> eligible_d3[pick_qid]);

  // A queue is not picked again before its eligibility drop is seen
  a_no_repick_1 :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    pick_valid ##1 pick_valid |-> (pick_qid != $past(
      pick_qid
  )));

  a_no_repick_2 :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    pick_valid ##2 pick_valid |-> (pick_qid != $past(
      pick_qid, 2
  )));

  a_no_repick_3 :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    pick_valid ##3 pick_valid |-> (pick_qid != $past(
      pick_qid, 3
  )));

  // The decoded last pick matches the registered pick
  a_last_decoded :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    pick_valid && (pick_qid != 0) |-> !last_admin_reg &&
        (last_group_hot_reg == (8'd1 << ((pick_qid - 1) >> 4))) &&
        (last_member_reg == 4'(pick_qid - 1)) &&
        (last_member_hot_reg == (16'd1 << ((pick_qid - 1) & 15))));

  a_last_admin_decoded :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    pick_valid && (pick_qid == 0) |-> last_admin_reg && (last_group_hot_reg == '0) &&
        (last_member_hot_reg == '0));

  a_last_idle :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    !pick_valid |-> !last_admin_reg && (last_group_hot_reg == '0) &&
        (last_member_hot_reg == '0));

  // Coverage
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) pick_valid ##1 pick_valid ##1 pick_valid);

  c_urgent_pick :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) pick_valid && pick_urgent);

  c_urgent_last_slot :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) pick_valid && pick_urgent && (tokens == 1));

  c_tokens_empty :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) tokens == 0);

  // Slot releases and cancels return to one pool here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_pool = slot_release_urgent ^ pick_cancel_urgent;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind smb_arb smb_arb_chk u_chk (.*);
