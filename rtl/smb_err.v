// Recovery manager and error log

`include "smb_defs.vh"

module smb_err (
    input wire clk,
    input wire rst_n,

    // Controller state
    input  wire       cc_en,
    input  wire [1:0] cc_shn,
    output wire       csts_rdy,
    output wire       csts_cfs,
    output wire [1:0] csts_shst,

    // Quiesce control
    output wire                 admin_load,
    output wire                 qsc_stop,
    output wire                 qsc_clear,
    output wire                 qsc_desc_valid,
    input  wire                 qsc_desc_ready,
    input  wire                 qsc_cpl_valid,
    input  wire [`SMB_NSRC-1:0] unit_idle,

    // Events
    input wire [          `SMB_NSRC-1:0] ev_valid,
    input wire [`SMB_NSRC*`SMB_EV_W-1:0] ev_data,
    input wire [                    2:0] ev_lost,

    // Error log to firmware
    output wire                 elog_valid,
    input  wire                 elog_ready,
    output wire [`SMB_EV_W-1:0] elog_data,

    // Command timeouts
    input  wire                  cmd_issue_valid,
    input  wire [`SMB_TAG_W-1:0] cmd_issue_tag,
    input  wire                  tag_free_valid,
    input  wire [`SMB_TAG_W-1:0] tag_free_tag,
    input  wire                  bec_valid,
    input  wire [`SMB_TAG_W-1:0] bec_tag,
    input  wire [          31:0] cmd_timeout,
    input  wire [          15:0] sweep_interval,
    output wire                  tmo_valid,
    output wire [`SMB_TAG_W-1:0] tmo_tag,

    // Stops of commands found by Abort or timed out
    input wire                  stop_valid,
    input wire [`SMB_TAG_W-1:0] stop_tag,

    // Abort-tag requests to the back end
    output wire                  abt_valid,
    input  wire                  abt_ready,
    output wire [`SMB_TAG_W-1:0] abt_tag
);

  localparam [3:0] ST_OFF = 4'd0;
  localparam [3:0] ST_LOAD = 4'd1;
  localparam [3:0] ST_RDY_SET = 4'd2;
  localparam [3:0] ST_READY = 4'd3;
  localparam [3:0] ST_DRAIN = 4'd4;
  localparam [3:0] ST_DESC = 4'd5;
  localparam [3:0] ST_WAIT_CPL = 4'd6;
  localparam [3:0] ST_CLEAR = 4'd7;
  localparam [3:0] ST_FINISH = 4'd8;
  localparam [3:0] ST_STOPPED = 4'd9;

  // Log requesters: the unit sources, the timeout sweep and the lost-entry record
  localparam NREQ = `SMB_NSRC + 2;
  localparam REQ_W = 4;
  localparam REQ_TIMEOUT = `SMB_NSRC;
  localparam REQ_LOST = `SMB_NSRC + 1;
  localparam LOG_DEPTH = 32;
  localparam LOG_PTR_W = 5;

  // Pending aborts are picked in groups of 32 tags
  localparam NGROUP = 32;
  localparam GROUP_W = 5;
  localparam GROUP_SIZE = `SMB_NTAG / NGROUP;

  reg     [           3:0] state_reg;
  reg                      rdy_reg;
  reg                      cfs_reg;
  reg     [           1:0] shst_reg;
  reg                      shutdown_reg;
  reg                      admin_load_reg;
  reg                      qsc_stop_reg;
  reg                      qsc_desc_valid_reg;
  reg                      qsc_clear_reg;
  wire                     all_idle;

  reg     [ `SMB_NSRC-1:0] hold_valid_reg;
  reg     [ `SMB_EV_W-1:0] hold_data_reg           [0:`SMB_NSRC-1];
  reg                      tev_valid_reg;
  reg     [ `SMB_EV_W-1:0] tev_data_reg;
  reg     [          31:0] lost_reg;
  reg     [          31:0] lost_next;
  reg     [          32:0] lost_sum;
  reg     [           4:0] lost_count;
  wire    [      NREQ-1:0] log_req;
  wire                     log_grant_valid;
  wire    [      NREQ-1:0] log_grant;
  wire    [     REQ_W-1:0] log_grant_idx;
  wire                     log_in_ready;
  wire                     log_push;
  reg     [ `SMB_EV_W-1:0] log_in_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [   LOG_PTR_W:0] log_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [ `SMB_NSRC-1:0] fatal;
  integer                  fs;
  integer                  ds;
  integer                  ls;
  integer                  hs;
  integer                  ws;

  reg     [          31:0] now_reg;
  reg     [ `SMB_NTAG-1:0] tag_valid_reg;
  reg     [ `SMB_NTAG-1:0] tag_aborted_reg;
  reg     [ `SMB_NTAG-1:0] tag_answered_reg;
  reg                      tmo_valid_reg;
  reg     [`SMB_TAG_W-1:0] tmo_tag_reg;
  reg     [          15:0] interval_reg;
  reg     [`SMB_TAG_W-1:0] sweep_tag_reg;
  wire                     sweep_go;
  wire    [          31:0] issue_time;
  reg                      read_valid_reg;
  reg     [`SMB_TAG_W-1:0] read_tag_reg;
  reg                      read_stale_reg;
  reg                      read_live_reg;
  reg                      check_valid_reg;
  reg     [`SMB_TAG_W-1:0] check_tag_reg;
  reg     [          31:0] elapsed_reg;
  wire                     check_touched;
  wire                     timed_out;
  reg                      abt_valid_reg;
  reg     [`SMB_TAG_W-1:0] abt_tag_reg;
  reg     [ `SMB_NTAG-1:0] abt_pend_reg;
  reg     [ `SMB_NTAG-1:0] abt_wait_reg;
  wire                     stop_issued;
  wire                     stop_now;
  wire                     wait_issued;
  wire                     abt_pick;
  wire    [`SMB_TAG_W-1:0] abt_pick_tag;

  // Sequence enable, quiesce and shutdown
  wire                     units_idle = &unit_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= ST_OFF;
      rdy_reg            <= 1'b0;
      shst_reg           <= `SMB_SHST_NORMAL;
      shutdown_reg       <= 1'b0;
      admin_load_reg     <= 1'b0;
      qsc_stop_reg       <= 1'b0;
      qsc_desc_valid_reg <= 1'b0;
      qsc_clear_reg      <= 1'b0;
    end else begin
      admin_load_reg <= 1'b0;
      qsc_clear_reg  <= 1'b0;
      case (state_reg)
        ST_OFF, ST_STOPPED: begin
          if (!cc_en) begin
            rdy_reg <= 1'b0;
          end else if (!rdy_reg) begin
            qsc_stop_reg <= 1'b0;
            shst_reg     <= `SMB_SHST_NORMAL;
            state_reg    <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          admin_load_reg <= 1'b1;
          state_reg      <= ST_RDY_SET;
        end
        ST_RDY_SET: begin
          rdy_reg   <= 1'b1;
          state_reg <= ST_READY;
        end
        ST_READY: begin
          if (!cc_en) begin
            qsc_stop_reg <= 1'b1;
            shutdown_reg <= 1'b0;
            state_reg    <= ST_DRAIN;
          end else if (cc_shn != 2'b00) begin
            qsc_stop_reg <= 1'b1;
            shutdown_reg <= 1'b1;
            shst_reg     <= `SMB_SHST_BUSY;
            state_reg    <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (all_idle) begin
            qsc_desc_valid_reg <= 1'b1;
            state_reg          <= ST_DESC;
          end
        end
        ST_DESC: begin
          if (qsc_desc_ready) begin
            qsc_desc_valid_reg <= 1'b0;
            state_reg          <= ST_WAIT_CPL;
          end
        end
        ST_WAIT_CPL: begin
          if (qsc_cpl_valid) begin
            state_reg <= ST_CLEAR;
          end
        end
        ST_CLEAR: begin
          if (all_idle) begin
            qsc_clear_reg <= 1'b1;
            state_reg     <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          if (shutdown_reg) begin
            shst_reg <= `SMB_SHST_DONE;
          end
          if (!shutdown_reg || !cc_en) begin
            rdy_reg <= 1'b0;
          end
          state_reg <= ST_STOPPED;
        end
        default: begin
          state_reg <= ST_OFF;
        end
      endcase
    end
  end

  assign csts_rdy = rdy_reg;
  assign csts_shst = shst_reg;
  assign admin_load = admin_load_reg;
  assign qsc_stop = qsc_stop_reg;
  assign qsc_desc_valid = qsc_desc_valid_reg;
  assign qsc_clear = qsc_clear_reg;

  // Count idle cycles in a row from the stop
  // A unit hands its last event to another one cycle or more before the receiver's idle
  // falls, so a single cycle with every unit idle proves nothing. The drain and the clear
  // wait for IDLE_HOLD more idle cycles, and idle flags from before the stop never count.
  localparam [1:0] IDLE_HOLD = 2'd3;

  reg [1:0] idle_run_reg;

  always @(posedge clk) begin
    if (!rst_n || !qsc_stop_reg || !units_idle) begin
      idle_run_reg <= 2'd0;
    end else if (idle_run_reg != IDLE_HOLD) begin
      idle_run_reg <= idle_run_reg + 2'd1;
    end
  end

  assign all_idle = units_idle && (idle_run_reg == IDLE_HOLD);

  // Set CFS on a fatal event
  always @(*) begin
    for (fs = 0; fs < `SMB_NSRC; fs = fs + 1) begin
      fatal[fs] = ev_valid[fs] && (
          (ev_data[fs*`SMB_EV_W+:8] == `SMB_EVC_SQE_FATAL)
          || (ev_data[fs*`SMB_EV_W+:8] == `SMB_EVC_CQE_WRITE_ERR)
          || (ev_data[fs*`SMB_EV_W+:8] == `SMB_EVC_PARITY));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cfs_reg <= 1'b0;
    end else if (|fatal) begin
      cfs_reg <= 1'b1;
    end
  end

  assign csts_cfs = cfs_reg;

  // Stage one event per source
  // A source whose staged entry has not reached the log loses its new event, and the loss is
  // counted into a record of its own that enters the log once there is room.
  assign log_req  = {lost_reg != 32'd0, tev_valid_reg, hold_valid_reg};
  assign log_push = log_grant_valid && log_in_ready;

  smb_rr_pick #(
      .N    (NREQ),
      .IDX_W(REQ_W)
  ) u_log_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (log_req),
      .advance    (log_in_ready),
      .grant_valid(log_grant_valid),
      .grant      (log_grant),
      .grant_idx  (log_grant_idx)
  );

  // Select the granted record
  always @(*) begin
    if (log_grant_idx == REQ_LOST[REQ_W-1:0]) begin
      log_in_data = {`SMB_EV_W{1'b0}};
      log_in_data[`SMB_EV_CODE] = `SMB_EVC_ELOG_LOST;
      log_in_data[`SMB_EV_INFO] = lost_reg;
    end else if (log_grant_idx == REQ_TIMEOUT[REQ_W-1:0]) begin
      log_in_data = tev_data_reg;
    end else begin
      log_in_data = {`SMB_EV_W{1'b0}};
      for (ds = 0; ds < `SMB_NSRC; ds = ds + 1) begin
        log_in_data = log_in_data | (hold_data_reg[ds] & {`SMB_EV_W{log_grant[ds]}});
      end
    end
  end

  // Count lost events, those of the queue context included
  // The count saturates, because a wrap to zero would also drop its own record.
  always @(*) begin
    lost_count = {2'b00, ev_lost};
    for (ls = 0; ls < `SMB_NSRC; ls = ls + 1) begin
      if (ev_valid[ls] && hold_valid_reg[ls] && !(log_push && log_grant[ls])) begin
        lost_count = lost_count + 5'd1;
      end
    end
    lost_sum = {1'b0, ((log_push && log_grant[REQ_LOST]) ? 32'd0 : lost_reg)} + {28'd0, lost_count};
    lost_next = lost_sum[32] ? 32'hFFFF_FFFF : lost_sum[31:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= {`SMB_NSRC{1'b0}};
      lost_reg       <= 32'd0;
    end else begin
      lost_reg <= lost_next;
      for (hs = 0; hs < `SMB_NSRC; hs = hs + 1) begin
        if (ev_valid[hs] && (!hold_valid_reg[hs] || (log_push && log_grant[hs]))) begin
          hold_valid_reg[hs] <= 1'b1;
        end else if (log_push && log_grant[hs]) begin
          hold_valid_reg[hs] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (ws = 0; ws < `SMB_NSRC; ws = ws + 1) begin
      if (ev_valid[ws] && (!hold_valid_reg[ws] || (log_push && log_grant[ws]))) begin
        hold_data_reg[ws] <= ev_data[ws*`SMB_EV_W+:`SMB_EV_W];
      end
    end
  end

  // Queue the log for firmware
  smb_fifo #(
      .WIDTH(`SMB_EV_W),
      .DEPTH(LOG_DEPTH),
      .PTR_W(LOG_PTR_W)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (log_grant_valid),
      .in_ready (log_in_ready),
      .in_data  (log_in_data),
      .out_valid(elog_valid),
      .out_ready(elog_ready),
      .out_data (elog_data),
      .count    (log_count)
  );

  // Count time
  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= 32'd0;
    end else begin
      now_reg <= now_reg + 32'd1;
    end
  end

  // Store issue times per tag
  smb_ram_1r1w #(
      .DEPTH (`SMB_NTAG),
      .WIDTH (32),
      .ADDR_W(`SMB_TAG_W)
  ) u_issue_time (
      .clk    (clk),
      .wr_en  (cmd_issue_valid),
      .wr_addr(cmd_issue_tag),
      .wr_data(now_reg),
      .rd_en  (sweep_go),
      .rd_addr(sweep_tag_reg),
      .rd_data(issue_time)
  );

  // Track live, answered and aborted tags
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      tag_valid_reg    <= {`SMB_NTAG{1'b0}};
      tag_aborted_reg  <= {`SMB_NTAG{1'b0}};
      tag_answered_reg <= {`SMB_NTAG{1'b0}};
    end else begin
      if (bec_valid) begin
        tag_answered_reg[bec_tag] <= 1'b1;
      end
      if (cmd_issue_valid) begin
        tag_answered_reg[cmd_issue_tag] <= 1'b0;
      end
      if (tag_free_valid) begin
        tag_valid_reg[tag_free_tag] <= 1'b0;
      end
      if (cmd_issue_valid) begin
        tag_valid_reg[cmd_issue_tag]   <= 1'b1;
        tag_aborted_reg[cmd_issue_tag] <= 1'b0;
      end
      if (timed_out) begin
        tag_aborted_reg[check_tag_reg] <= 1'b1;
      end
      if (stop_now) begin
        tag_aborted_reg[stop_tag] <= 1'b1;
      end
      if (wait_issued) begin
        tag_aborted_reg[cmd_issue_tag] <= 1'b1;
      end
    end
  end

  // Merge stops with timeouts, at most one abort per command
  // A stop that comes before the command descriptor has left waits for it, because the back
  // end must never see an abort ahead of its command. Admin commands never get one.
  assign stop_issued = tag_valid_reg[stop_tag] || (cmd_issue_valid && (cmd_issue_tag == stop_tag));
  assign stop_now = stop_valid && stop_issued && !qsc_stop_reg &&
      !(tag_aborted_reg[stop_tag] && !(cmd_issue_valid && (cmd_issue_tag == stop_tag)));
  assign wait_issued = cmd_issue_valid && abt_wait_reg[cmd_issue_tag] && !qsc_stop_reg;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      abt_pend_reg <= {`SMB_NTAG{1'b0}};
      abt_wait_reg <= {`SMB_NTAG{1'b0}};
    end else begin
      if (stop_valid && !stop_issued) begin
        abt_wait_reg[stop_tag] <= 1'b1;
      end
      if (cmd_issue_valid) begin
        abt_wait_reg[cmd_issue_tag] <= 1'b0;
      end
      if (abt_pick) begin
        abt_pend_reg[abt_pick_tag] <= 1'b0;
      end
      if (timed_out) begin
        abt_pend_reg[check_tag_reg] <= 1'b1;
      end
      if (stop_now) begin
        abt_pend_reg[stop_tag] <= 1'b1;
      end
      if (wait_issued) begin
        abt_pend_reg[cmd_issue_tag] <= 1'b1;
      end

      // Drop what is still pending for a finished command
      if (tag_free_valid) begin
        abt_pend_reg[tag_free_tag] <= 1'b0;
        abt_wait_reg[tag_free_tag] <= 1'b0;
      end
    end
  end

  // Pick one pending abort per request
  reg     [    NGROUP-1:0] abt_group_nz_reg;
  wire                     abt_group_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [    NGROUP-1:0] abt_group_grant;  // the index is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [   GROUP_W-1:0] abt_group_idx;
  wire    [GROUP_SIZE-1:0] abt_word = abt_pend_reg[abt_group_idx*GROUP_SIZE+:GROUP_SIZE];
  wire                     abt_load = !abt_valid_reg || abt_ready;
  reg                      abt_word_found;
  reg     [   GROUP_W-1:0] abt_word_idx;
  integer                  gs;
  integer                  bs;

  smb_rr_pick #(
      .N    (NGROUP),
      .IDX_W(GROUP_W)
  ) u_abt_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (abt_group_nz_reg & {NGROUP{abt_load}}),
      .advance    (1'b1),
      .grant_valid(abt_group_valid),
      .grant      (abt_group_grant),
      .grant_idx  (abt_group_idx)
  );

  always @(*) begin
    abt_word_found = 1'b0;
    abt_word_idx   = {GROUP_W{1'b0}};
    for (bs = GROUP_SIZE - 1; bs >= 0; bs = bs - 1) begin
      if (abt_word[bs]) begin
        abt_word_found = 1'b1;
        abt_word_idx   = bs[GROUP_W-1:0];
      end
    end
  end

  // The group summary is a cycle old, so a group emptied since then picks nothing
  assign abt_pick_tag = {abt_group_idx, abt_word_idx};
  assign abt_pick = abt_group_valid && abt_word_found &&
      !(tag_free_valid && (tag_free_tag == abt_pick_tag));

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      abt_group_nz_reg <= {NGROUP{1'b0}};
    end else begin
      for (gs = 0; gs < NGROUP; gs = gs + 1) begin
        abt_group_nz_reg[gs] <= |abt_pend_reg[gs*GROUP_SIZE+:GROUP_SIZE];
      end
    end
  end

  // Pace the sweep
  // One tag is read per interval, and the next read waits until the log entry of the previous
  // timeout has left, so no timeout is ever dropped.
  assign sweep_go = (interval_reg == 16'd0) && !qsc_stop_reg && !read_valid_reg
      && !check_valid_reg && !tev_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      interval_reg  <= 16'd0;
      sweep_tag_reg <= {`SMB_TAG_W{1'b0}};
    end else if (sweep_go) begin
      interval_reg  <= (sweep_interval == 16'd0) ? 16'd0 : sweep_interval - 16'd1;
      sweep_tag_reg <= sweep_tag_reg + 1'b1;
    end else if (interval_reg != 16'd0) begin
      interval_reg <= interval_reg - 16'd1;
    end
  end

  // Read an issue time
  // The tag's live bits are sampled with the read, which keeps the 1,024-way selects off
  // the read address that also steers the memory's output into the age subtraction. An
  // issue to the tag being read returns the old time, and an issue or free in that cycle
  // or the following one is not in the sample, so either one skips the tag this round.
  // An abort or answer in that window is caught again by the timeout check. The sample
  // holds through the check, because no read starts while one is in flight.
  assign check_touched = (cmd_issue_valid && (cmd_issue_tag == read_tag_reg))
      || (tag_free_valid && (tag_free_tag == read_tag_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg  <= 1'b0;
      check_valid_reg <= 1'b0;
    end else begin
      read_valid_reg  <= sweep_go;
      check_valid_reg <= read_valid_reg && !read_stale_reg && !check_touched;
    end
  end

  always @(posedge clk) begin
    if (sweep_go) begin
      read_tag_reg <= sweep_tag_reg;
      read_stale_reg <= (cmd_issue_valid && (cmd_issue_tag == sweep_tag_reg))
          || (tag_free_valid && (tag_free_tag == sweep_tag_reg));
      read_live_reg <= tag_valid_reg[sweep_tag_reg] && !tag_aborted_reg[sweep_tag_reg] &&
          !tag_answered_reg[sweep_tag_reg];
    end
    check_tag_reg <= read_tag_reg;
    elapsed_reg   <= now_reg - issue_time;
  end

  // Compare with the timeout
  // Look at the aborted bit again here, because a stop can set it after the read stage and its
  // request can already have left.
  assign timed_out = check_valid_reg && read_live_reg && (cmd_timeout != 32'd0)
      && (elapsed_reg >= cmd_timeout) && !qsc_stop_reg
      && !(tag_free_valid && (tag_free_tag == check_tag_reg)) && !tag_aborted_reg[check_tag_reg]
      && !tag_answered_reg[check_tag_reg] && !(bec_valid && (bec_tag == check_tag_reg));

  // Request the abort, the stop of the command's data and the log entry
  always @(posedge clk) begin
    if (!rst_n) begin
      abt_valid_reg <= 1'b0;
      tev_valid_reg <= 1'b0;
      tmo_valid_reg <= 1'b0;
    end else begin
      tmo_valid_reg <= timed_out;
      if (abt_load) begin
        abt_valid_reg <= abt_pick;
      end
      if (timed_out) begin
        tev_valid_reg <= 1'b1;
      end else if (log_push && log_grant[REQ_TIMEOUT]) begin
        tev_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (abt_load && abt_pick) begin
      abt_tag_reg <= abt_pick_tag;
    end
    if (timed_out) begin
      tmo_tag_reg                <= check_tag_reg;
      tev_data_reg               <= {`SMB_EV_W{1'b0}};
      tev_data_reg[`SMB_EV_CODE] <= `SMB_EVC_BE_TIMEOUT;
      tev_data_reg[`SMB_EV_TAG]  <= check_tag_reg;
      tev_data_reg[`SMB_EV_INFO] <= elapsed_reg;
    end
  end

  assign abt_valid = abt_valid_reg;
  assign abt_tag   = abt_tag_reg;
  assign tmo_valid = tmo_valid_reg;
  assign tmo_tag   = tmo_tag_reg;

endmodule
