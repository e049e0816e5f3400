// Completion queues and MSI-X messages

`include "smb_defs.vh"

module smb_cq (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire                 cfg_msix_enable,
    input wire                 cfg_msix_func_mask,
    input wire [          7:0] coal_threshold,
    input wire [          7:0] coal_time,
    input wire [`SMB_NVEC-1:0] coal_disable,

    // Completions from smb_ctag
    input  wire                     cpl_valid,
    output wire                     cpl_ready,
    input  wire [   `SMB_TAG_W-1:0] cpl_tag,
    input  wire [   `SMB_QID_W-1:0] cpl_sqid,
    input  wire [   `SMB_QID_W-1:0] cpl_cqid,
    input  wire [   `SMB_CID_W-1:0] cpl_cid,
    input  wire [`SMB_STATUS_W-1:0] cpl_status,
    input  wire [             31:0] cpl_dw0,
    output wire                     tag_free_valid,
    output wire [   `SMB_TAG_W-1:0] tag_free_tag,

    // Queue context
    output wire                    cqctx_rd_en,
    output wire [  `SMB_QID_W-1:0] cqctx_rd_qid,
    input  wire [`SMB_HADDR_W-1:0] cqctx_base,
    input  wire [`SMB_QSIZE_W-1:0] cqctx_size,
    input  wire [ `SMB_QPTR_W-1:0] cqctx_head,
    input  wire [  `SMB_VEC_W-1:0] cqctx_vector,
    input  wire                    cqctx_ien,
    input  wire                    cq_create_valid,
    input  wire [  `SMB_QID_W-1:0] cq_create_qid,
    output wire                    cq_post_valid,
    output wire [  `SMB_QID_W-1:0] cq_post_qid,
    output wire                    sqhd_rd_en,
    output wire [  `SMB_QID_W-1:0] sqhd_rd_qid,
    input  wire [ `SMB_QPTR_W-1:0] sqhd_rd_value,

    // MSI-X table
    output wire                  msix_rd_en,
    output wire [`SMB_VEC_W-1:0] msix_rd_vec,
    input  wire [          63:0] msix_rd_addr,
    input  wire [          31:0] msix_rd_data,
    input  wire [ `SMB_NVEC-1:0] msix_mask,
    input  wire [ `SMB_NVEC-1:0] msix_pba,
    output wire                  pba_set_valid,
    output wire [`SMB_VEC_W-1:0] pba_set_vec,
    output wire                  pba_clr_valid,
    output wire [`SMB_VEC_W-1:0] pba_clr_vec,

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
    input  wire [             1:0] b_resp,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

endmodule
