// smb_err assertions

`include "smb_defs.vh"

// The checker mirrors every port of its unit and reads only some of them
/* verilator lint_off UNUSEDSIGNAL */

module smb_err_chk (
    input wire clk,
    input wire rst_n,

    // Controller state
    input wire       cc_en,
    input wire [1:0] cc_shn,
    input wire       csts_rdy,
    input wire       csts_cfs,
    input wire [1:0] csts_shst,

    // Quiesce control
    input wire                 admin_load,
    input wire                 qsc_stop,
    input wire                 qsc_clear,
    input wire                 qsc_desc_valid,
    input wire                 qsc_desc_ready,
    input wire                 qsc_cpl_valid,
    input wire [`SMB_NSRC-1:0] unit_idle,

    // Events
    input wire [          `SMB_NSRC-1:0] ev_valid,
    input wire [`SMB_NSRC*`SMB_EV_W-1:0] ev_data,

    // Error log to firmware
    input wire                 elog_valid,
    input wire                 elog_ready,
    input wire [`SMB_EV_W-1:0] elog_data,

    // Command timeouts
    input wire                  cmd_issue_valid,
    input wire [`SMB_TAG_W-1:0] cmd_issue_tag,
    input wire                  tag_free_valid,
    input wire [`SMB_TAG_W-1:0] tag_free_tag,
    input wire [          31:0] cmd_timeout,
    input wire [          15:0] sweep_interval,
    input wire                  abt_valid,
    input wire                  abt_ready,
    input wire                  tev_valid_reg,
    input wire [`SMB_TAG_W-1:0] abt_tag,
    input wire                  bec_valid,
    input wire [`SMB_TAG_W-1:0] bec_tag,
    input wire                  tmo_valid,
    input wire [`SMB_TAG_W-1:0] tmo_tag
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  logic                 loaded;
  logic                 cleared;
  logic [`SMB_NTAG-1:0] live;
  logic [`SMB_NTAG-1:0] aborted;
  logic [`SMB_NTAG-1:0] answered;
  logic                 abt_held;
  logic                 elog_held;
  logic                 qsc_desc_held;
  logic [`SMB_NSRC-1:0] fatal;

  always_comb begin
    for (int s = 0; s < `SMB_NSRC; s++) begin
      fatal[s] = ev_valid[s] && (ev_data[s*`SMB_EV_W+:8] inside
          {`SMB_EVC_SQE_FATAL, `SMB_EVC_CQE_WRITE_ERR, `SMB_EVC_PARITY});
    end
  end

  // Track the enable sequence and the tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded        <= 1'b0;
      cleared       <= 1'b0;
      live          <= '0;
      aborted       <= '0;
      answered      <= '0;
      abt_held      <= 1'b0;
      elog_held     <= 1'b0;
      qsc_desc_held <= 1'b0;
    end else begin
      if (admin_load) loaded <= 1'b1;
      else if ($fell(csts_rdy)) loaded <= 1'b0;
      if (qsc_clear) cleared <= 1'b1;
      else if ($rose(csts_rdy)) cleared <= 1'b0;
      if (tag_free_valid) live[tag_free_tag] <= 1'b0;
      if (bec_valid) answered[bec_tag] <= 1'b1;
      if (cmd_issue_valid) begin
        live[cmd_issue_tag]     <= 1'b1;
        aborted[cmd_issue_tag]  <= 1'b0;
        answered[cmd_issue_tag] <= 1'b0;
      end
      if (abt_valid && !abt_held) aborted[abt_tag] <= 1'b1;
      if (qsc_clear) begin
        live     <= '0;
        aborted  <= '0;
        answered <= '0;
      end
      abt_held      <= abt_valid && !abt_ready;
      elog_held     <= elog_valid && !elog_ready;
      qsc_desc_held <= qsc_desc_valid && !qsc_desc_ready;
    end
  end

  // Ready and quiesce order
  a_rdy_after_load :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $rose(
      csts_rdy
  ) && $past(
      rst_n
  ) |-> loaded);

  a_rdy_falls_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $fell(
      csts_rdy
  ) && $past(
      rst_n
  ) |-> cleared);

  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_clear |-> qsc_stop && (&unit_idle));

  a_clear_registered :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_clear |-> $past(
      &unit_idle
  ) && !$past(
      qsc_clear
  ));

  a_desc_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_desc_valid |-> qsc_stop);

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_desc_held |-> qsc_desc_valid);

  a_load_running :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) admin_load |-> !qsc_stop && !csts_rdy);

  // Fatal status is sticky
  a_cfs_sticky :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && csts_cfs |=> csts_cfs);

  a_cfs_on_fatal :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && (|fatal) |=> csts_cfs);

  // Aborts
  a_abt_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) abt_held |-> abt_valid && $stable(
      abt_tag
  ));

  a_abt_live_once :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      abt_valid && !abt_held |-> live[abt_tag] && !aborted[abt_tag]);

  // A timeout names a live command whose back-end completion has not arrived, outside a quiesce
  a_tmo_live :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      tmo_valid |-> live[tmo_tag] && !answered[tmo_tag] && $past(
      !qsc_stop
  ));
  a_tmo_logged :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) tmo_valid |-> tev_valid_reg);

  // Error log stream
  a_elog_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) elog_held |-> elog_valid && $stable(
      elog_data
  ));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind smb_err smb_err_chk u_err_chk (.*);
