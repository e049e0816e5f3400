// smb_be assertions

`include "smb_defs.vh"

// The checker mirrors every port of its unit and reads only some of them
/* verilator lint_off UNUSEDSIGNAL */

module smb_be_chk (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    input wire                     cmd_valid,
    input wire                     cmd_ready,
    input wire [  `SMB_DESC_W-1:0] cmd_desc,
    input wire                     dd_valid,
    input wire                     dd_ready,
    input wire [   `SMB_TAG_W-1:0] dd_tag,
    input wire [   `SMB_BLK_W-1:0] dd_blocks,
    input wire [`SMB_STATUS_W-1:0] dd_status,
    input wire                     sqdel_valid,
    input wire                     sqdel_ready,
    input wire [   `SMB_QID_W-1:0] sqdel_qid,
    input wire                     abt_valid,
    input wire                     abt_ready,
    input wire [   `SMB_TAG_W-1:0] abt_tag,
    input wire                     qsc_desc_valid,
    input wire                     qsc_desc_ready,
    input wire                     qsc_cpl_valid,
    input wire                     cp_desc_valid,
    input wire                     cp_desc_ready,
    input wire [  `SMB_DESC_W-1:0] cp_desc_data,

    input wire                   m_desc_valid,
    input wire                   m_desc_ready,
    input wire [`SMB_DESC_W-1:0] m_desc_data,
    input wire                   s_cpl_valid,
    input wire                   s_cpl_ready,
    input wire [ `SMB_CPL_W-1:0] s_cpl_data,

    input wire [`SMB_CREDIT_W-1:0] be_credit_limit,
    input wire                     crd_rsv_valid,
    input wire                     crd_rsv_ready,
    input wire [   `SMB_BLK_W-1:0] crd_rsv_blocks,
    input wire                     crd_use_valid,
    input wire                     crd_free_valid,
    input wire [   `SMB_BLK_W-1:0] crd_free_blocks,

    input wire                     bec_valid,
    input wire [   `SMB_TAG_W-1:0] bec_tag,
    input wire [`SMB_STATUS_W-1:0] bec_status,
    input wire [             63:0] bec_lba,

    input wire                     ev_valid,
    input wire [    `SMB_EV_W-1:0] ev_data,
    input wire                     idle,
    input wire                     sent_valid,
    input wire [   `SMB_TAG_W-1:0] sent_tag,
    input wire                     sent_urgent,
    input wire                     dd_shown_valid,
    input wire [   `SMB_TAG_W-1:0] dd_shown_tag,
    input wire [`SMB_STATUS_W-1:0] dd_shown_status,

    // Internal signals, connected by name through the bind
    input wire [            5:0] offer_reg,
    input wire                   push,
    input wire                   out_free,
    input wire                   skid_keep,
    input wire [`SMB_DESC_W-1:0] desc_data_reg,
    input wire [`SMB_DESC_W-1:0] skid_data_reg
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  logic [31:0] consumed_model;
  logic [31:0] reserved_model;
  logic [31:0] reserved_next;
  logic [31:0] headroom_model;
  logic        desc_new;

  // Independent credit model
  always_comb begin
    reserved_next = reserved_model;
    if (crd_rsv_valid && crd_rsv_ready) reserved_next = reserved_next + 32'(crd_rsv_blocks);
    if (crd_use_valid) reserved_next = reserved_next - 32'd1;
    if (crd_free_valid) reserved_next = reserved_next - 32'(crd_free_blocks);
    if (qsc_clear) reserved_next = 32'd0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      consumed_model <= 32'd0;
      reserved_model <= 32'd0;
    end else begin
      consumed_model <= consumed_model + 32'(crd_use_valid);
      reserved_model <= reserved_next;
    end
  end

  assign headroom_model = be_credit_limit - consumed_model - reserved_model;

  // Credit rules
  a_reserved_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) !reserved_model[31]);

  a_rsv_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      crd_rsv_valid && crd_rsv_ready |-> !headroom_model[31]
      && (headroom_model >= 32'(crd_rsv_blocks)));

  a_quiesce_carries_consumed :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      m_desc_valid && (m_desc_data[`SMB_DESC_TYPE] == `SMB_DT_QUIESCE)
      |-> m_desc_data[`SMB_DESC_CONSUMED] == consumed_model);

  // Descriptor handshake
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      m_desc_valid && !m_desc_ready |=> m_desc_valid && $stable(
      m_desc_data
  ));

  a_desc_type :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      m_desc_valid |-> (m_desc_data[`SMB_DESC_TYPE] >= `SMB_DT_CMD)
      && (m_desc_data[`SMB_DESC_TYPE] <= `SMB_DT_RANGE));

  logic desc_held;

  always_ff @(posedge clk) begin
    if (!rst_n) desc_held <= 1'b0;
    else desc_held <= m_desc_valid && !m_desc_ready;
  end

  assign desc_new = m_desc_valid && !desc_held;

  // A command descriptor is reported in the cycle after its handshake, and a data-done in the
  // cycle after its first cycle on the port, taken or not
  wire [3:0] port_type = m_desc_data[`SMB_DESC_TYPE];
  wire port_cmd = port_type == `SMB_DT_CMD;
  wire port_dd = port_type == `SMB_DT_DATA_DONE;

  a_sent_at_handshake :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) sent_valid == $past(
      m_desc_valid && m_desc_ready && port_cmd
  ));
  a_sent_fields :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) sent_valid |-> sent_tag == $past(
      m_desc_data[`SMB_DESC_TAG]
  ) && sent_urgent == $past(
      m_desc_data[`SMB_DESC_URGENT]
  ));
  a_dd_shown_first :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) dd_shown_valid == $past(
      desc_new && port_dd
  ));
  a_dd_shown_fields :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      dd_shown_valid |-> dd_shown_tag == $past(
      m_desc_data[`SMB_DESC_TAG]
  ) && dd_shown_status == $past(
      m_desc_data[`SMB_DESC_STATUS]
  ));

  c_dd_shown_held :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) desc_new && port_dd && !m_desc_ready);

  a_only_quiesce_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) desc_new && $past(
      qsc_stop
  ) |-> m_desc_data[`SMB_DESC_TYPE] == `SMB_DT_QUIESCE);

  a_one_source_taken :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) !qsc_stop |-> $onehot0(
      {
        qsc_desc_valid && qsc_desc_ready,
        sqdel_valid && sqdel_ready,
        abt_valid && abt_ready,
        dd_valid && dd_ready,
        cmd_valid && cmd_ready,
        cp_desc_valid && cp_desc_ready
      }
  ));

  // The command level takes one descriptor a cycle
  a_one_command_taken :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      !(cmd_valid && cmd_ready && cp_desc_valid && cp_desc_ready));

  // smb_ctag and smb_copy take turns while both wait
  // The waiting side is noted at each take and checked at the next one, rather than in a
  // property with a goto repetition, because Verilator fails such a property on a trace
  // that meets it.
  logic command_take;
  logic copy_take;
  logic copy_due;
  logic command_due;

  assign command_take = cmd_valid && cmd_ready;
  assign copy_take    = cp_desc_valid && cp_desc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n_sampled) begin
      copy_due    <= 1'b0;
      command_due <= 1'b0;
    end else if (command_take || copy_take) begin
      copy_due    <= command_take && cp_desc_valid;
      command_due <= copy_take && cmd_valid;
    end
  end

  a_command_turns :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      copy_due && (command_take || copy_take) |-> copy_take);
  a_copy_turns :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      command_due && (command_take || copy_take) |-> command_take);

  // A Copy descriptor is queued as it was given
  logic [`SMB_DESC_W-1:0] copy_taken;

  always_ff @(posedge clk) begin
    if (cp_desc_valid && cp_desc_ready) copy_taken <= cp_desc_data;
  end

  a_copy_desc_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (cp_desc_valid && cp_desc_ready && !qsc_stop) |=>
      (desc_data_reg == copy_taken) || (skid_data_reg == copy_taken));

  // One source is offered the ready at a time, and a descriptor taken always
  // finds room
  a_offer_onehot :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $onehot0(offer_reg));

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) push && !out_free |-> !skid_keep);

  // The grant is worked out a cycle ahead, so a reservation request holds
  a_rsv_request_holds :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      crd_rsv_valid && !crd_rsv_ready && !qsc_clear |=> crd_rsv_valid && $stable(
      crd_rsv_blocks
  ));

  // Completion routing
  a_no_bec_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) bec_valid |-> !$past(qsc_stop));

  a_qsc_cpl_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_cpl_valid |-> $past(qsc_stop));

  a_bec_fields :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) bec_valid |-> bec_tag == $past(
      s_cpl_data[`SMB_CPL_TAG]
  ) && bec_status == $past(
      s_cpl_data[`SMB_CPL_STATUS]
  ) && bec_lba == $past(
      s_cpl_data[`SMB_CPL_LBA]
  ));

  a_cpl_always_ready :
  assert property (@(posedge clk) s_cpl_ready == rst_n);

  // Nothing accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !cmd_ready && !dd_ready && !sqdel_ready && !abt_ready && !qsc_desc_ready
      && !s_cpl_ready && !crd_rsv_ready && !cp_desc_ready);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind smb_be smb_be_chk u_be_chk (.*);
