// Back-end descriptors, completions and credit

`include "smb_defs.vh"

module smb_be (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Descriptor sources
    input  wire                     cmd_valid,
    output wire                     cmd_ready,
    input  wire [  `SMB_DESC_W-1:0] cmd_desc,
    input  wire                     dd_valid,
    output wire                     dd_ready,
    input  wire [   `SMB_TAG_W-1:0] dd_tag,
    input  wire [   `SMB_BLK_W-1:0] dd_blocks,
    input  wire [`SMB_STATUS_W-1:0] dd_status,
    input  wire                     sqdel_valid,
    output wire                     sqdel_ready,
    input  wire [   `SMB_QID_W-1:0] sqdel_qid,
    input  wire                     abt_valid,
    output wire                     abt_ready,
    input  wire [   `SMB_TAG_W-1:0] abt_tag,
    input  wire                     qsc_desc_valid,
    output wire                     qsc_desc_ready,
    output wire                     qsc_cpl_valid,

    // Back-end streams
    output wire                   m_desc_valid,
    input  wire                   m_desc_ready,
    output wire [`SMB_DESC_W-1:0] m_desc_data,
    input  wire                   s_cpl_valid,
    output wire                   s_cpl_ready,
    input  wire [ `SMB_CPL_W-1:0] s_cpl_data,

    // Credit
    input  wire [`SMB_CREDIT_W-1:0] be_credit_limit,
    input  wire                     crd_rsv_valid,
    output wire                     crd_rsv_ready,
    input  wire [   `SMB_BLK_W-1:0] crd_rsv_blocks,
    input  wire                     crd_use_valid,
    input  wire                     crd_free_valid,
    input  wire [   `SMB_BLK_W-1:0] crd_free_blocks,

    // Completions to the join
    output wire                     bec_valid,
    output wire [   `SMB_TAG_W-1:0] bec_tag,
    output wire [`SMB_STATUS_W-1:0] bec_status,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

endmodule
