// Firmware move queues and move-done forwarding

`include "smb_defs.vh"

module smb_ctag_move (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire run,

    // Firmware moves
    input  wire                    fwm_valid,
    output wire [             1:0] fwm_ready,
    input  wire [  `SMB_TAG_W-1:0] fwm_tag,
    input  wire                    fwm_dir,
    input  wire [`SMB_BYTES_W-1:0] fwm_offset,
    input  wire [`SMB_BYTES_W-1:0] fwm_len,
    input  wire [`SMB_BYTES_W-1:0] fwm_buflen,

    // Queued moves, tag, offset, length and buffer length packed
    output wire                                 h2d_move_valid,
    input  wire                                 h2d_move_ready,
    output wire [`SMB_TAG_W+3*`SMB_BYTES_W-1:0] h2d_move,
    output wire                                 d2h_move_valid,
    input  wire                                 d2h_move_ready,
    output wire [`SMB_TAG_W+3*`SMB_BYTES_W-1:0] d2h_move,

    // Move-done events of the streams
    input wire                     h2d_done_valid,
    input wire [   `SMB_TAG_W-1:0] h2d_done_tag,
    input wire [`SMB_STATUS_W-1:0] h2d_done_status,
    input wire                     h2d_done_move,
    input wire                     d2h_done_valid,
    input wire [   `SMB_TAG_W-1:0] d2h_done_tag,
    input wire [`SMB_STATUS_W-1:0] d2h_done_status,
    input wire                     d2h_done_move,

    // Move-done to firmware
    output wire                     mvd_valid,
    output wire [   `SMB_TAG_W-1:0] mvd_tag,
    output wire [`SMB_STATUS_W-1:0] mvd_status
);

  localparam TAG_W = `SMB_TAG_W;
  localparam ST_W = `SMB_STATUS_W;
  localparam MOVE_W = `SMB_TAG_W + 3 * `SMB_BYTES_W;
  localparam DONE_W = `SMB_TAG_W + `SMB_STATUS_W;

  // Levels and readies not needed here
  wire [3:0] h2d_mvd_count;
  wire [3:0] d2h_mvd_count;
  wire       h2d_mvd_ready;
  wire       d2h_mvd_ready;

  // Queue firmware moves
  // Each direction has its own ready, from its FIFO level, and the requester picks the
  // bit of its move by the direction bit (1 for host to slot). A ready chosen here by the move's direction would be a path from
  // an input to an output.
  wire [2:0] h2d_move_count;
  wire [2:0] d2h_move_count;
  wire       h2d_move_in_ready;
  wire       d2h_move_in_ready;
  wire       fwm_take = fwm_valid && fwm_ready[fwm_dir];

  assign fwm_ready = {run && (h2d_move_count != 3'd4), run && (d2h_move_count != 3'd4)};

  // The whole buffer ends at the move's end unless firmware gives its length
  wire [`SMB_BYTES_W-1:0] fwm_total = (fwm_buflen == {`SMB_BYTES_W{1'b0}}) ?
      (fwm_offset + fwm_len) : fwm_buflen;

  smb_fifo #(
      .WIDTH(MOVE_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_h2d_move (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (fwm_take && fwm_dir),
      .in_ready (h2d_move_in_ready),
      .in_data  ({fwm_tag, fwm_offset, fwm_len, fwm_total}),
      .out_valid(h2d_move_valid),
      .out_ready(h2d_move_ready),
      .out_data (h2d_move),
      .count    (h2d_move_count)
  );

  smb_fifo #(
      .WIDTH(MOVE_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_d2h_move (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (fwm_take && !fwm_dir),
      .in_ready (d2h_move_in_ready),
      .in_data  ({fwm_tag, fwm_offset, fwm_len, fwm_total}),
      .out_valid(d2h_move_valid),
      .out_ready(d2h_move_ready),
      .out_data (d2h_move),
      .count    (d2h_move_count)
  );

  // Forward move-done, both directions can finish together
  wire              h2d_mvd_valid;
  wire [DONE_W-1:0] h2d_mvd;
  wire              d2h_mvd_valid;
  wire [DONE_W-1:0] d2h_mvd;
  wire              take_h2d_mvd = h2d_mvd_valid;
  wire              take_d2h_mvd = d2h_mvd_valid && !h2d_mvd_valid;

  smb_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(8),
      .PTR_W(3)
  ) u_h2d_mvd (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (h2d_done_valid && h2d_done_move),
      .in_ready (h2d_mvd_ready),
      .in_data  ({h2d_done_tag, h2d_done_status}),
      .out_valid(h2d_mvd_valid),
      .out_ready(take_h2d_mvd),
      .out_data (h2d_mvd),
      .count    (h2d_mvd_count)
  );

  smb_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(8),
      .PTR_W(3)
  ) u_d2h_mvd (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (d2h_done_valid && d2h_done_move),
      .in_ready (d2h_mvd_ready),
      .in_data  ({d2h_done_tag, d2h_done_status}),
      .out_valid(d2h_mvd_valid),
      .out_ready(take_d2h_mvd),
      .out_data (d2h_mvd),
      .count    (d2h_mvd_count)
  );

  wire [DONE_W-1:0] mvd_word = h2d_mvd_valid ? h2d_mvd : d2h_mvd;

  assign mvd_valid  = h2d_mvd_valid || d2h_mvd_valid;
  assign mvd_tag    = mvd_word[DONE_W-1-:TAG_W];
  assign mvd_status = mvd_word[0+:ST_W];

  // Levels not needed here, the checker reads the FIFO readies
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{
    h2d_move_in_ready,
    d2h_move_in_ready,
    h2d_mvd_count,
    d2h_mvd_count,
    h2d_mvd_ready,
    d2h_mvd_ready
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
