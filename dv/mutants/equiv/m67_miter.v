// Data pointer miter for the force-chain flag

`include "smb_defs.vh"

module m67_miter (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     qsc_stop,
    input wire                     qsc_clear,
    input wire                     h2d_walk_valid,
    input wire [`SMB_STREAM_W-1:0] h2d_walk_stream,
    input wire [    `SMB_XF_W-1:0] h2d_walk_xfer,
    input wire [ `SMB_NSTREAM-1:0] h2d_pg_room,
    input wire [ `SMB_NSTREAM-1:0] h2d_pg_ready,
    input wire [ `SMB_NSTREAM-1:0] h2d_rewalk_valid,
    input wire [`SMB_REWALK_W-1:0] h2d_rewalk_offset,
    input wire                     d2h_walk_valid,
    input wire [   `SMB_CTX_W-1:0] d2h_walk_ctx,
    input wire [    `SMB_XF_W-1:0] d2h_walk_xfer,
    input wire [    `SMB_NCTX-1:0] d2h_pg_room,
    input wire [    `SMB_NCTX-1:0] d2h_pg_ready,
    input wire                     ar_ready,
    input wire                     r_valid,
    input wire [  `SMB_DATA_W-1:0] r_data,
    input wire                     r_last,
    input wire [              1:0] r_resp,
    input wire                     r_poison
);

  wire [`SMB_NSTREAM-1:0] h2d_force_gold;
  wire [`SMB_NSTREAM-1:0] h2d_force_gate;
  wire [`SMB_NSTREAM-1:0] h2d_init;
  wire [   `SMB_NCTX-1:0] d2h_force_gold;
  wire [   `SMB_NCTX-1:0] d2h_force_gate;
  wire [   `SMB_NCTX-1:0] d2h_init;

  // Take both copies, their matched signals compared
  m67 u_pair (
      .clk              (clk),
      .rst_n            (rst_n),
      .qsc_stop         (qsc_stop),
      .qsc_clear        (qsc_clear),
      .h2d_walk_valid   (h2d_walk_valid),
      .h2d_walk_stream  (h2d_walk_stream),
      .h2d_walk_xfer    (h2d_walk_xfer),
      .h2d_pg_room      (h2d_pg_room),
      .h2d_pg_ready     (h2d_pg_ready),
      .h2d_rewalk_valid (h2d_rewalk_valid),
      .h2d_rewalk_offset(h2d_rewalk_offset),
      .d2h_walk_valid   (d2h_walk_valid),
      .d2h_walk_ctx     (d2h_walk_ctx),
      .d2h_walk_xfer    (d2h_walk_xfer),
      .d2h_pg_room      (d2h_pg_room),
      .d2h_pg_ready     (d2h_pg_ready),
      .ar_ready         (ar_ready),
      .r_valid          (r_valid),
      .r_data           (r_data),
      .r_last           (r_last),
      .r_resp           (r_resp),
      .r_poison         (r_poison),
      .h2d_force_gold   (h2d_force_gold),
      .h2d_force_gate   (h2d_force_gate),
      .h2d_init         (h2d_init),
      .d2h_force_gold   (d2h_force_gold),
      .d2h_force_gate   (d2h_force_gate),
      .d2h_init         (d2h_init)
  );

  // Relate the flags
  // A walker between its restart and its setup asks for no list line, so its flag can
  // differ there. The setup loads it in both copies.
  always @(*) begin
    h2d_force : assert (((h2d_force_gold ^ h2d_force_gate) & ~h2d_init) == {`SMB_NSTREAM{1'b0}});
    d2h_force : assert (((d2h_force_gold ^ d2h_force_gate) & ~d2h_init) == {`SMB_NCTX{1'b0}});
  end

endmodule
