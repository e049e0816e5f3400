// Host-to-device streams and staging

`include "smb_defs.vh"

module smb_h2d (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire [`SMB_DADDR_W-1:0] data_base,
    input wire [`SMB_DADDR_W-1:0] meta_base,
    input wire                    urgent_active,
    input wire [     `SMB_NQ-1:0] sq_deleting,

    // Write commands and firmware moves
    input  wire                 h2dq_valid,
    output wire                 h2dq_ready,
    input  wire [`SMB_XF_W-1:0] h2dq_xfer,

    // Walkers
    output wire                     walk_valid,
    input  wire                     walk_ready,
    output wire [`SMB_STREAM_W-1:0] walk_stream,
    output wire [    `SMB_XF_W-1:0] walk_xfer,
    output wire [ `SMB_NSTREAM-1:0] pg_room,
    input  wire                     pg_valid,
    output wire                     pg_ready,
    input  wire [`SMB_STREAM_W-1:0] pg_stream,
    input  wire [    `SMB_PG_W-1:0] pg_data,

    // Host reads
    output wire                    ar_valid,
    input  wire                    ar_ready,
    output wire [  `SMB_MID_W-1:0] ar_id,
    output wire [`SMB_HADDR_W-1:0] ar_addr,
    output wire [  `SMB_LEN_W-1:0] ar_len,
    input  wire                    r_valid,
    input  wire [  `SMB_MID_W-1:0] r_id,
    input  wire [ `SMB_DATA_W-1:0] r_data,
    input  wire                    r_last,
    input  wire [             1:0] r_resp,
    input  wire                    r_poison,

    // Buffer DRAM writes
    output wire [  `SMB_DID_W-1:0] m_dram_awid,
    output wire [`SMB_DADDR_W-1:0] m_dram_awaddr,
    output wire [  `SMB_LEN_W-1:0] m_dram_awlen,
    output wire [             2:0] m_dram_awsize,
    output wire [             1:0] m_dram_awburst,
    output wire                    m_dram_awvalid,
    input  wire                    m_dram_awready,
    output wire [ `SMB_DATA_W-1:0] m_dram_wdata,
    output wire [ `SMB_STRB_W-1:0] m_dram_wstrb,
    output wire                    m_dram_wlast,
    output wire                    m_dram_wvalid,
    input  wire                    m_dram_wready,
    input  wire [  `SMB_DID_W-1:0] m_dram_bid,
    input  wire [             1:0] m_dram_bresp,
    input  wire                    m_dram_bvalid,
    output wire                    m_dram_bready,

    // Credit
    output wire                  crd_rsv_valid,
    input  wire                  crd_rsv_ready,
    output wire [`SMB_BLK_W-1:0] crd_rsv_blocks,
    output wire                  crd_use_valid,
    output wire                  crd_free_valid,
    output wire [`SMB_BLK_W-1:0] crd_free_blocks,

    // Data-done descriptors
    output wire                     dd_valid,
    input  wire                     dd_ready,
    output wire [   `SMB_TAG_W-1:0] dd_tag,
    output wire [   `SMB_BLK_W-1:0] dd_blocks,
    output wire [`SMB_STATUS_W-1:0] dd_status,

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
