// Tag pool, command context, admission and completion join

`include "smb_defs.vh"

module smb_ctag (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire [`SMB_NNS*`SMB_NS_W-1:0] ns_table,
    input wire [           `SMB_NQ-1:0] sq_deleting,

    // Tag reservation
    output wire [`SMB_TAGCNT_W-1:0] tag_avail,
    input  wire                     tag_rsv_valid,
    input  wire [   `SMB_QID_W-1:0] tag_rsv_qid,
    input  wire [  `SMB_FCNT_W-1:0] tag_rsv_count,
    input  wire                     fetch_drop_valid,
    input  wire [   `SMB_QID_W-1:0] fetch_drop_qid,
    output wire [      `SMB_NQ-1:0] sq_inflight_nz,
    output wire [`SMB_TAGCNT_W-1:0] admin_inflight,

    // Entries from fetch
    input  wire                   sqe_valid,
    output wire                   sqe_ready,
    input  wire [ `SMB_SQE_W-1:0] sqe_data,
    input  wire [ `SMB_QID_W-1:0] sqe_qid,
    input  wire [`SMB_QPTR_W-1:0] sqe_index,
    input  wire [ `SMB_QID_W-1:0] sqe_cqid,
    input  wire                   sqe_urgent,

    // Admin mailbox
    output wire                  mbx_valid,
    output wire [`SMB_TAG_W-1:0] mbx_tag,
    output wire [`SMB_SQE_W-1:0] mbx_sqe,

    // Command descriptors
    output wire                   cmd_valid,
    input  wire                   cmd_ready,
    output wire [`SMB_DESC_W-1:0] cmd_desc,

    // Transfer queues
    output wire                 h2dq_valid,
    input  wire                 h2dq_ready,
    output wire [`SMB_XF_W-1:0] h2dq_xfer,
    output wire                 d2hq_valid,
    input  wire                 d2hq_ready,
    output wire [`SMB_XF_W-1:0] d2hq_xfer,

    // Firmware moves and completions
    input  wire                     fwm_valid,
    output wire                     fwm_ready,
    input  wire [   `SMB_TAG_W-1:0] fwm_tag,
    input  wire                     fwm_dir,
    input  wire [ `SMB_BYTES_W-1:0] fwm_offset,
    input  wire [ `SMB_BYTES_W-1:0] fwm_len,
    output wire                     mvd_valid,
    output wire [   `SMB_TAG_W-1:0] mvd_tag,
    output wire [`SMB_STATUS_W-1:0] mvd_status,
    input  wire                     fwc_valid,
    output wire                     fwc_ready,
    input  wire [   `SMB_TAG_W-1:0] fwc_tag,
    input  wire [`SMB_STATUS_W-1:0] fwc_status,
    input  wire [             31:0] fwc_dw0,

    // Abort
    input  wire                  abr_valid,
    output wire                  abr_ready,
    input  wire [`SMB_QID_W-1:0] abr_sqid,
    input  wire [`SMB_CID_W-1:0] abr_cid,
    output wire                  abs_valid,
    output wire                  abs_found,

    // Join events
    input wire                     bec_valid,
    input wire [   `SMB_TAG_W-1:0] bec_tag,
    input wire [`SMB_STATUS_W-1:0] bec_status,
    input wire                     h2d_done_valid,
    input wire [   `SMB_TAG_W-1:0] h2d_done_tag,
    input wire [`SMB_STATUS_W-1:0] h2d_done_status,
    input wire                     h2d_done_move,
    input wire                     d2h_done_valid,
    input wire [   `SMB_TAG_W-1:0] d2h_done_tag,
    input wire [`SMB_STATUS_W-1:0] d2h_done_status,
    input wire                     d2h_done_move,

    // Completions to smb_cq
    output wire                     cpl_valid,
    input  wire                     cpl_ready,
    output wire [   `SMB_TAG_W-1:0] cpl_tag,
    output wire [   `SMB_QID_W-1:0] cpl_sqid,
    output wire [   `SMB_QID_W-1:0] cpl_cqid,
    output wire [   `SMB_CID_W-1:0] cpl_cid,
    output wire [`SMB_STATUS_W-1:0] cpl_status,
    output wire [             31:0] cpl_dw0,
    input  wire                     tag_free_valid,
    input  wire [   `SMB_TAG_W-1:0] tag_free_tag,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

endmodule
