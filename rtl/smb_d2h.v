// Device-to-host transfers

`include "smb_defs.vh"

module smb_d2h (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire [`SMB_DADDR_W-1:0] data_base,
    input wire [`SMB_DADDR_W-1:0] meta_base,
    input wire                    urgent_active,
    input wire [     `SMB_NQ-1:0] sq_deleting,

    // Read commands and firmware moves
    input  wire                 d2hq_valid,
    output wire                 d2hq_ready,
    input  wire [`SMB_XF_W-1:0] d2hq_xfer,

    // Walkers
    output wire                  walk_valid,
    input  wire                  walk_ready,
    output wire [`SMB_CTX_W-1:0] walk_ctx,
    output wire [ `SMB_XF_W-1:0] walk_xfer,
    output wire [ `SMB_NCTX-1:0] pg_room,
    input  wire                  pg_valid,
    output wire                  pg_ready,
    input  wire [`SMB_CTX_W-1:0] pg_ctx,
    input  wire [ `SMB_PG_W-1:0] pg_data,

    // Buffer DRAM reads
    output wire [  `SMB_DID_W-1:0] m_dram_arid,
    output wire [`SMB_DADDR_W-1:0] m_dram_araddr,
    output wire [  `SMB_LEN_W-1:0] m_dram_arlen,
    output wire [             2:0] m_dram_arsize,
    output wire [             1:0] m_dram_arburst,
    output wire                    m_dram_arvalid,
    input  wire                    m_dram_arready,
    input  wire [  `SMB_DID_W-1:0] m_dram_rid,
    input  wire [ `SMB_DATA_W-1:0] m_dram_rdata,
    input  wire [             1:0] m_dram_rresp,
    input  wire                    m_dram_rlast,
    input  wire                    m_dram_rvalid,
    output wire                    m_dram_rready,

    // Host writes
    output wire                    aw_valid,
    input  wire                    aw_ready,
    output wire [  `SMB_MID_W-1:0] aw_id,
    output wire [`SMB_HADDR_W-1:0] aw_addr,
    output wire [  `SMB_LEN_W-1:0] aw_len,
    output wire                    w_valid,
    input  wire                    w_ready,
    output wire [ `SMB_DATA_W-1:0] w_data,
    output wire [ `SMB_STRB_W-1:0] w_strb,
    output wire                    w_last,
    input  wire                    b_valid,
    input  wire [  `SMB_MID_W-1:0] b_id,
    input  wire [             1:0] b_resp,

    // Join event
    output wire                     done_valid,
    output wire [   `SMB_TAG_W-1:0] done_tag,
    output wire [`SMB_STATUS_W-1:0] done_status,
    output wire                     done_move,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

endmodule
