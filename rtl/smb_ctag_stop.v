// Stop merge and repeated stops

`include "smb_defs.vh"

module smb_ctag_stop (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire stop,

    // Stop state of each tag
    input wire [`SMB_NTAG-1:0] halted,
    input wire [`SMB_NTAG-1:0] stopped,

    // Transfer records from the context store
    input  wire                 xfer_h2dq_valid,
    output wire                 xfer_h2dq_ready,
    input  wire                 xfer_d2hq_valid,
    output wire                 xfer_d2hq_ready,
    output wire                 h2dq_valid,
    input  wire                 h2dq_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SMB_XF_W-1:0] h2dq_xfer,        // tag and move flag only
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                 d2hq_valid,
    input  wire                 d2hq_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SMB_XF_W-1:0] d2hq_xfer,        // tag and move flag only
    /* verilator lint_on UNUSEDSIGNAL */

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

  // Repeat the stop of a halted Write when its stream takes it
  // A Write still needs its data-done, so it is not skipped like a Read. The next Write
  // is held back until the repeated stop has gone out, so one held entry is enough.
  wire [TAG_W-1:0] h2dq_head_tag = h2dq_xfer[`SMB_XF_TAG];
  wire h2dq_head_halted = !h2dq_xfer[`SMB_XF_MOVE] && halted[h2dq_head_tag];
  reg h2d_restop_pend_reg;
  wire h2d_restop_take = h2dq_valid && h2dq_ready && h2dq_head_halted;

  assign h2dq_valid      = xfer_h2dq_valid && !h2d_restop_pend_reg;
  assign xfer_h2dq_ready = h2dq_ready && !h2d_restop_pend_reg;

  // Take a stopped Read off the device-to-host queue, because it must never enter a context
  // A record already offered stays offered. When it is taken after a stop, the stop is sent
  // again so that the context that took it drops it.
  wire [TAG_W-1:0] d2hq_head_tag = d2hq_xfer[`SMB_XF_TAG];
  wire d2hq_head_halted = !d2hq_xfer[`SMB_XF_MOVE] && halted[d2hq_head_tag];
  reg d2hq_offered_reg;
  assign skip_valid = xfer_d2hq_valid && d2hq_head_halted && !d2hq_offered_reg;
  wire restop_take = d2hq_valid && d2hq_ready && d2hq_head_halted;

  assign d2hq_valid      = xfer_d2hq_valid && !skip_valid;
  assign xfer_d2hq_ready = d2hq_ready || skip_valid;
  assign skip_tag        = d2hq_head_tag;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      d2hq_offered_reg <= 1'b0;
    end else begin
      d2hq_offered_reg <= d2hq_valid && !d2hq_ready;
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
