// Queue context

`include "smb_defs.vh"

module smb_qctx (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Admin queue load on enable
    input wire        admin_load,
    input wire [11:0] aqa_asqs,
    input wire [11:0] aqa_acqs,
    input wire [63:0] asq_base,
    input wire [63:0] acq_base,
    input wire [ 2:0] cc_ams,

    // Doorbells
    input wire                  db_valid,
    input wire                  db_cq,
    input wire [`SMB_QID_W-1:0] db_qid,
    input wire [          15:0] db_value,

    // Queue operations
    input  wire                    qop_valid,
    output wire                    qop_ready,
    input  wire [  `SMB_QOP_W-1:0] qop_code,
    input  wire [  `SMB_QID_W-1:0] qop_qid,
    input  wire [            63:0] qop_base,
    input  wire [`SMB_QSIZE_W-1:0] qop_size,
    input  wire [  `SMB_QID_W-1:0] qop_cqid,
    input  wire [ `SMB_PRIO_W-1:0] qop_prio,
    input  wire [  `SMB_VEC_W-1:0] qop_vector,
    input  wire                    qop_ien,
    output wire                    qop_done_valid,
    output wire [  `SMB_QOP_W-1:0] qop_done_status,
    input  wire [     `SMB_NQ-1:0] sq_inflight_nz,
    output wire                    sqdel_valid,
    input  wire                    sqdel_ready,
    output wire [  `SMB_QID_W-1:0] sqdel_qid,
    output wire [     `SMB_NQ-1:0] sq_deleting,
    output wire                    urgent_active,

    // Arbiter
    output wire [    `SMB_NQ-1:0] sq_eligible,
    output wire [    `SMB_NQ-1:0] sq_urgent,
    output wire [    `SMB_NQ-1:0] sq_high,
    output wire [    `SMB_NQ-1:0] sq_medium,
    output wire                   tags_ok_normal,
    output wire                   tags_ok_urgent,
    input  wire                   pick_valid,
    input  wire [ `SMB_QID_W-1:0] pick_qid,
    input  wire                   pick_urgent,
    input  wire [`SMB_FCNT_W-1:0] pick_max,
    output wire                   pick_cancel_valid,
    output wire                   pick_cancel_urgent,

    // Tag reservation
    input  wire [`SMB_TAGCNT_W-1:0] tag_avail,
    input  wire [`SMB_TAGCNT_W-1:0] admin_inflight,
    output wire                     tag_rsv_valid,
    output wire [   `SMB_QID_W-1:0] tag_rsv_qid,
    output wire [  `SMB_FCNT_W-1:0] tag_rsv_count,

    // Fetch requests
    output wire                    fr_valid,
    output wire [  `SMB_QID_W-1:0] fr_qid,
    output wire [`SMB_HADDR_W-1:0] fr_addr,
    output wire [ `SMB_FCNT_W-1:0] fr_count,
    output wire [ `SMB_QPTR_W-1:0] fr_index,
    output wire [  `SMB_QID_W-1:0] fr_cqid,
    output wire                    fr_urgent,

    // Fetch results
    input wire                   sqhd_valid,
    input wire [ `SMB_QID_W-1:0] sqhd_qid,
    input wire [`SMB_QPTR_W-1:0] sqhd_index,
    input wire                   fetch_drop_valid,
    input wire [ `SMB_QID_W-1:0] fetch_drop_qid,
    input wire [ `SMB_QID_W-1:0] fetch_drop_cqid,

    // Completion queue context read port (one cycle)
    input  wire                    cqctx_rd_en,
    input  wire [  `SMB_QID_W-1:0] cqctx_rd_qid,
    output wire [`SMB_HADDR_W-1:0] cqctx_base,
    output wire [`SMB_QSIZE_W-1:0] cqctx_size,
    output wire [ `SMB_QPTR_W-1:0] cqctx_head,
    output wire [  `SMB_VEC_W-1:0] cqctx_vector,
    output wire                    cqctx_ien,
    output wire                    cq_create_valid,
    output wire [  `SMB_QID_W-1:0] cq_create_qid,
    input  wire                    cq_post_valid,
    input  wire [  `SMB_QID_W-1:0] cq_post_qid,

    // SQ head for CQEs (one cycle)
    input  wire                   sqhd_rd_en,
    input  wire [ `SMB_QID_W-1:0] sqhd_rd_qid,
    output wire [`SMB_QPTR_W-1:0] sqhd_rd_value,

    // Error log
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data
);

endmodule
