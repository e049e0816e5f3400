// Stop merge and repeated stops

`include "smb_defs.vh"

module smb_ctag_stop (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire stop,
    input wire stop_seen,

    // Stop state of each tag
    input wire [`SMB_NTAG-1:0] halted,
    input wire [`SMB_NTAG-1:0] stopped,

    // Transfer records from the context store
    input  wire                 xfer_h2dq_valid,
    output wire                 xfer_h2dq_ready,
    input  wire [`SMB_XF_W-1:0] xfer_h2dq_xfer,
    input  wire                 xfer_d2hq_valid,
    output wire                 xfer_d2hq_ready,
    input  wire [`SMB_XF_W-1:0] xfer_d2hq_xfer,

    // Transfer records out, from registers
    output wire                 h2dq_valid,
    input  wire                 h2dq_ready,
    output wire [`SMB_XF_W-1:0] h2dq_xfer,
    output wire                 d2hq_valid,
    input  wire                 d2hq_ready,
    output wire [`SMB_XF_W-1:0] d2hq_xfer,

    // Stop marks that can halt a tag at the coming edge
    input wire                  mark_valid,
    input wire [`SMB_TAG_W-1:0] mark_tag,

    // Stopped Read taken off the queue
    output wire                  skip_valid,
    output wire [`SMB_TAG_W-1:0] skip_tag,

    // Stop sources
    input wire                  abort_stop_valid,
    input wire [`SMB_TAG_W-1:0] abort_stop_tag,
    input wire                  tmo_valid,
    input wire [`SMB_TAG_W-1:0] tmo_tag,
    input wire                  tmo_ok,

    // Merged stop
    output wire                     stop_valid,
    output wire [   `SMB_TAG_W-1:0] stop_tag,
    output wire [`SMB_STATUS_W-1:0] stop_status
);

  localparam TAG_W = `SMB_TAG_W;
  localparam ST_W = `SMB_STATUS_W;

  // Register the host-to-device records at the port
  wire h2d_stage_valid;
  wire h2d_stage_ready;

  smb_ctag_stage #(
      .WIDTH(`SMB_XF_W)
  ) u_h2d_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (xfer_h2dq_valid),
      .in_ready (xfer_h2dq_ready),
      .in_data  (xfer_h2dq_xfer),
      .out_valid(h2d_stage_valid),
      .out_ready(h2d_stage_ready),
      .out_data (h2dq_xfer)
  );

  // Repeat the stop of a halted Write when its stream takes it
  // A Write still needs its data-done, so it is not skipped like a Read. The next Write
  // is held back until the repeated stop has gone out, so one held entry is enough.
  wire [TAG_W-1:0] h2dq_head_tag = h2dq_xfer[`SMB_XF_TAG];
  wire h2dq_head_halted = !h2dq_xfer[`SMB_XF_MOVE] && halted[h2dq_head_tag];
  reg h2d_restop_pend_reg;
  wire h2d_restop_take = h2dq_valid && h2dq_ready && h2dq_head_halted;

  assign h2dq_valid      = h2d_stage_valid && !stop_seen && !h2d_restop_pend_reg;
  assign h2d_stage_ready = h2dq_ready && !stop_seen && !h2d_restop_pend_reg;

  // Register the device-to-host records at the port
  // A record is checked against the stop state one cycle before it is offered. One that
  // a stop mark or timeout may halt at that edge is loaded but not offered, and is
  // checked again from the register, so a halted Read is never newly offered.
  reg                  d2h_valid_reg;
  reg                  d2h_offer_reg;
  reg  [`SMB_XF_W-1:0] d2h_record_reg;
  wire                 d2h_take = d2hq_valid && d2hq_ready;
  wire                 d2h_recheck = d2h_valid_reg && !d2h_offer_reg;

  assign d2hq_valid = d2h_valid_reg && d2h_offer_reg && !stop_seen;
  assign d2hq_xfer  = d2h_record_reg;

  // Look up the record that is about to enter, or the one held back in the register
  wire check_valid = (d2h_recheck || xfer_d2hq_valid) && !stop_seen;
  wire [TAG_W-1:0] check_tag = d2h_recheck ? d2h_record_reg[`SMB_XF_TAG] :
      xfer_d2hq_xfer[`SMB_XF_TAG];
  wire check_read = d2h_recheck ? !d2h_record_reg[`SMB_XF_MOVE] : !xfer_d2hq_xfer[`SMB_XF_MOVE];
  wire check_halted = check_read && halted[check_tag];
  wire check_marked = check_read && ((mark_valid && (mark_tag == check_tag)) ||
      (tmo_valid && (tmo_tag == check_tag)));

  // Take a stopped Read off the queue, because it must never enter a context
  // A record already offered stays offered. When it is taken after a stop, the stop is
  // sent again so that the context that took it drops it.
  wire d2h_room = !d2h_valid_reg || d2h_take;
  wire d2h_load = !d2h_recheck && xfer_d2hq_valid && !stop_seen && !check_halted && d2h_room;
  wire [TAG_W-1:0] d2hq_head_tag = d2hq_xfer[`SMB_XF_TAG];
  wire restop_take = d2h_take && !d2hq_xfer[`SMB_XF_MOVE] && halted[d2hq_head_tag];

  assign skip_valid = check_valid && check_halted;
  assign skip_tag = check_tag;
  assign xfer_d2hq_ready = !d2h_recheck && (check_halted || d2h_room);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      d2h_valid_reg <= 1'b0;
      d2h_offer_reg <= 1'b0;
    end else if (d2h_recheck) begin
      if (skip_valid) begin
        d2h_valid_reg <= 1'b0;
      end else if (!stop_seen && !check_marked) begin
        d2h_offer_reg <= 1'b1;
      end
    end else if (d2h_load) begin
      d2h_valid_reg <= 1'b1;
      d2h_offer_reg <= !check_marked;
    end else if (d2h_take) begin
      d2h_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (d2h_load) begin
      d2h_record_reg <= xfer_d2hq_xfer;
    end
  end

  // Merge stops: an Abort stop first, then a held timeout, then a repeated stop
  // Abort stops come at least five cycles apart, timeouts and repeats at least three, so one
  // held entry of each kind is enough.
  reg tmo_pend_reg;
  reg [TAG_W-1:0] tmo_pend_tag_reg;
  reg restop_pend_reg;
  reg [TAG_W-1:0] restop_tag_reg;
  reg [ST_W-1:0] restop_status_reg;
  reg [TAG_W-1:0] h2d_restop_tag_reg;
  reg [ST_W-1:0] h2d_restop_status_reg;

  wire tmo_take = tmo_valid && tmo_ok && !stop;
  wire tmo_out = tmo_pend_reg && !abort_stop_valid;
  wire restop_out = restop_pend_reg && !abort_stop_valid && !tmo_pend_reg;
  wire h2d_restop_out = h2d_restop_pend_reg && !abort_stop_valid && !tmo_pend_reg &&
      !restop_pend_reg;

  always @(posedge clk) begin
    if (!rst_n || clear || stop) begin
      tmo_pend_reg        <= 1'b0;
      restop_pend_reg     <= 1'b0;
      h2d_restop_pend_reg <= 1'b0;
    end else begin
      tmo_pend_reg        <= (tmo_pend_reg && !tmo_out) || tmo_take;
      restop_pend_reg     <= (restop_pend_reg && !restop_out) || restop_take;
      h2d_restop_pend_reg <= (h2d_restop_pend_reg && !h2d_restop_out) || h2d_restop_take;
    end
  end

  always @(posedge clk) begin
    if (tmo_take) begin
      tmo_pend_tag_reg <= tmo_tag;
    end
    if (restop_take) begin
      restop_tag_reg <= d2hq_head_tag;
      restop_status_reg <= stopped[d2hq_head_tag] ? `SMB_ST_ABORT_REQUESTED :
          `SMB_ST_INTERNAL_ERROR;
    end
    if (h2d_restop_take) begin
      h2d_restop_tag_reg <= h2dq_head_tag;
      h2d_restop_status_reg <= stopped[h2dq_head_tag] ? `SMB_ST_ABORT_REQUESTED :
          `SMB_ST_INTERNAL_ERROR;
    end
  end

  reg [TAG_W-1:0] stop_tag_mux;
  reg [ ST_W-1:0] stop_status_mux;

  always @(*) begin
    if (abort_stop_valid) begin
      stop_tag_mux    = abort_stop_tag;
      stop_status_mux = `SMB_ST_ABORT_REQUESTED;
    end else if (tmo_pend_reg) begin
      stop_tag_mux    = tmo_pend_tag_reg;
      stop_status_mux = `SMB_ST_INTERNAL_ERROR;
    end else if (restop_pend_reg) begin
      stop_tag_mux    = restop_tag_reg;
      stop_status_mux = restop_status_reg;
    end else begin
      stop_tag_mux    = h2d_restop_tag_reg;
      stop_status_mux = h2d_restop_status_reg;
    end
  end

  assign stop_valid  = abort_stop_valid || tmo_out || restop_out || h2d_restop_out;
  assign stop_tag    = stop_tag_mux;
  assign stop_status = stop_status_mux;

endmodule
