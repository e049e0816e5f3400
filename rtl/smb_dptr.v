// PRP and SGL walkers

`include "smb_defs.vh"

module smb_dptr (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Write walkers, one per stream
    input  wire                     h2d_walk_valid,
    output wire                     h2d_walk_ready,
    input  wire [`SMB_STREAM_W-1:0] h2d_walk_stream,
    input  wire [    `SMB_XF_W-1:0] h2d_walk_xfer,
    input  wire [ `SMB_NSTREAM-1:0] h2d_pg_room,
    output wire                     h2d_pg_valid,
    input  wire                     h2d_pg_ready,
    output wire [`SMB_STREAM_W-1:0] h2d_pg_stream,
    output wire [    `SMB_PG_W-1:0] h2d_pg_data,

    // Read walkers, one per context
    input  wire                  d2h_walk_valid,
    output wire                  d2h_walk_ready,
    input  wire [`SMB_CTX_W-1:0] d2h_walk_ctx,
    input  wire [ `SMB_XF_W-1:0] d2h_walk_xfer,
    input  wire [ `SMB_NCTX-1:0] d2h_pg_room,
    output wire                  d2h_pg_valid,
    input  wire                  d2h_pg_ready,
    output wire [`SMB_CTX_W-1:0] d2h_pg_ctx,
    output wire [ `SMB_PG_W-1:0] d2h_pg_data,

    // List reads
    output wire                    ar_valid,
    input  wire                    ar_ready,
    output wire [  `SMB_MID_W-1:0] ar_id,
    output wire [`SMB_HADDR_W-1:0] ar_addr,
    output wire [  `SMB_LEN_W-1:0] ar_len,
    input  wire                    r_valid,
    input  wire [ `SMB_DATA_W-1:0] r_data,
    input  wire                    r_last,
    input  wire [             1:0] r_resp,
    input  wire                    r_poison,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

endmodule
