// Samburu-NVMe host interface controller

`include "smb_defs.vh"

module smb_top (
    input wire clk,
    input wire rst_n,

    // BAR0
    input  wire [  `SMB_SID_W-1:0] s_axi_awid,
    input  wire [`SMB_SADDR_W-1:0] s_axi_awaddr,
    input  wire [  `SMB_LEN_W-1:0] s_axi_awlen,
    input  wire [             2:0] s_axi_awsize,
    input  wire [             1:0] s_axi_awburst,
    input  wire                    s_axi_awvalid,
    output wire                    s_axi_awready,
    input  wire [`SMB_SDATA_W-1:0] s_axi_wdata,
    input  wire [             3:0] s_axi_wstrb,
    input  wire                    s_axi_wlast,
    input  wire                    s_axi_wvalid,
    output wire                    s_axi_wready,
    output wire [  `SMB_SID_W-1:0] s_axi_bid,
    output wire [             1:0] s_axi_bresp,
    output wire                    s_axi_bvalid,
    input  wire                    s_axi_bready,
    input  wire [  `SMB_SID_W-1:0] s_axi_arid,
    input  wire [`SMB_SADDR_W-1:0] s_axi_araddr,
    input  wire [  `SMB_LEN_W-1:0] s_axi_arlen,
    input  wire [             2:0] s_axi_arsize,
    input  wire [             1:0] s_axi_arburst,
    input  wire                    s_axi_arvalid,
    output wire                    s_axi_arready,
    output wire [  `SMB_SID_W-1:0] s_axi_rid,
    output wire [`SMB_SDATA_W-1:0] s_axi_rdata,
    output wire [             1:0] s_axi_rresp,
    output wire                    s_axi_rlast,
    output wire                    s_axi_rvalid,
    input  wire                    s_axi_rready,

    // Host memory
    output wire [  `SMB_MID_W-1:0] m_axi_awid,
    output wire [`SMB_HADDR_W-1:0] m_axi_awaddr,
    output wire [  `SMB_LEN_W-1:0] m_axi_awlen,
    output wire [             2:0] m_axi_awsize,
    output wire [             1:0] m_axi_awburst,
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [ `SMB_DATA_W-1:0] m_axi_wdata,
    output wire [ `SMB_STRB_W-1:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    input  wire [  `SMB_MID_W-1:0] m_axi_bid,
    input  wire [             1:0] m_axi_bresp,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,
    output wire [  `SMB_MID_W-1:0] m_axi_arid,
    output wire [`SMB_HADDR_W-1:0] m_axi_araddr,
    output wire [  `SMB_LEN_W-1:0] m_axi_arlen,
    output wire [             2:0] m_axi_arsize,
    output wire [             1:0] m_axi_arburst,
    output wire                    m_axi_arvalid,
    input  wire                    m_axi_arready,
    input  wire [  `SMB_MID_W-1:0] m_axi_rid,
    input  wire [ `SMB_DATA_W-1:0] m_axi_rdata,
    input  wire [             1:0] m_axi_rresp,
    input  wire                    m_axi_rlast,
    input  wire                    m_axi_ruser,
    input  wire                    m_axi_rvalid,
    output wire                    m_axi_rready,

    // Firmware
    input  wire                    s_apb_psel,
    input  wire                    s_apb_penable,
    input  wire                    s_apb_pwrite,
    input  wire [`SMB_PADDR_W-1:0] s_apb_paddr,
    input  wire [`SMB_PDATA_W-1:0] s_apb_pwdata,
    output wire [`SMB_PDATA_W-1:0] s_apb_prdata,
    output wire                    s_apb_pready,
    output wire                    s_apb_pslverr,
    output wire                    fw_irq,

    // PCIe function configuration
    input wire cfg_bus_master_en,
    input wire cfg_msix_enable,
    input wire cfg_msix_func_mask,

    // Back end
    output wire                     m_desc_valid,
    input  wire                     m_desc_ready,
    output wire [  `SMB_DESC_W-1:0] m_desc_data,
    input  wire                     s_cpl_valid,
    output wire                     s_cpl_ready,
    input  wire [   `SMB_CPL_W-1:0] s_cpl_data,
    input  wire [`SMB_CREDIT_W-1:0] be_credit_limit,

    // Buffer DRAM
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
    output wire                    m_dram_rready
);

  // Controller state
  wire                           cc_en;
  wire [                    1:0] cc_shn;
  wire [                    2:0] cc_ams;
  wire                           zoned_set;
  wire                           csts_rdy;
  wire                           csts_cfs;
  wire [                    1:0] csts_shst;
  wire [                   11:0] aqa_asqs;
  wire [                   11:0] aqa_acqs;
  wire [                   63:0] asq_base;
  wire [                   63:0] acq_base;
  wire                           admin_load;
  wire                           qsc_stop;
  wire                           qsc_clear;
  wire                           qsc_desc_valid;
  wire                           qsc_desc_ready;
  wire                           qsc_cpl_valid;

  // Settings
  wire [ `SMB_NNS*`SMB_NS_W-1:0] ns_table;
  wire [       `SMB_DADDR_W-1:0] data_base;
  wire [       `SMB_DADDR_W-1:0] meta_base;
  wire [                   15:0] pace_depth;
  wire [                   31:0] cmd_timeout;
  wire [                   15:0] sweep_interval;
  wire [        `SMB_ZASL_W-1:0] zasl;
  wire [                    7:0] coal_threshold;
  wire [                    7:0] coal_time;
  wire [          `SMB_NVEC-1:0] coal_disable;
  wire [                    2:0] arb_burst;
  wire [                    7:0] arb_lpw;
  wire [                    7:0] arb_mpw;
  wire [                    7:0] arb_hpw;

  // Doorbells and queue operations
  wire                           db_valid;
  wire                           db_cq;
  wire [         `SMB_QID_W-1:0] db_qid;
  wire [                   15:0] db_value;
  wire                           qop_valid;
  wire                           qop_ready;
  wire [         `SMB_QOP_W-1:0] qop_code;
  wire [         `SMB_QID_W-1:0] qop_qid;
  wire [                   63:0] qop_base;
  wire [       `SMB_QSIZE_W-1:0] qop_size;
  wire [         `SMB_QID_W-1:0] qop_cqid;
  wire [        `SMB_PRIO_W-1:0] qop_prio;
  wire [         `SMB_VEC_W-1:0] qop_vector;
  wire                           qop_ien;
  wire                           qop_done_valid;
  wire [         `SMB_QOP_W-1:0] qop_done_status;
  wire [            `SMB_NQ-1:0] sq_inflight_nz;
  wire                           sqdel_valid;
  wire                           sqdel_ready;
  wire [         `SMB_QID_W-1:0] sqdel_qid;
  wire [            `SMB_NQ-1:0] sq_deleting;
  wire                           urgent_active;

  // Arbitration
  wire [            `SMB_NQ-1:0] sq_eligible;
  wire [            `SMB_NQ-1:0] sq_urgent;
  wire [            `SMB_NQ-1:0] sq_high;
  wire [            `SMB_NQ-1:0] sq_medium;
  wire                           tags_ok_normal;
  wire                           tags_ok_urgent;
  wire                           pick_valid;
  wire [         `SMB_QID_W-1:0] pick_qid;
  wire                           pick_urgent;
  wire [        `SMB_FCNT_W-1:0] pick_max;
  wire                           pick_cancel_valid;
  wire                           pick_cancel_urgent;
  wire                           slot_release_valid;
  wire                           slot_release_urgent;

  // Tag reservation
  wire [      `SMB_TAGCNT_W-1:0] tag_avail;
  wire [      `SMB_TAGCNT_W-1:0] admin_inflight;
  wire                           tag_rsv_valid;
  wire [         `SMB_QID_W-1:0] tag_rsv_qid;
  wire [        `SMB_FCNT_W-1:0] tag_rsv_count;

  // Fetch
  wire                           fr_valid;
  wire [         `SMB_QID_W-1:0] fr_qid;
  wire [       `SMB_HADDR_W-1:0] fr_addr;
  wire [        `SMB_FCNT_W-1:0] fr_count;
  wire [        `SMB_QPTR_W-1:0] fr_index;
  wire [         `SMB_QID_W-1:0] fr_cqid;
  wire                           fr_urgent;
  wire                           sqhd_valid;
  wire [         `SMB_QID_W-1:0] sqhd_qid;
  wire [        `SMB_QPTR_W-1:0] sqhd_index;
  wire                           fetch_drop_valid;
  wire [         `SMB_QID_W-1:0] fetch_drop_qid;
  wire [         `SMB_QID_W-1:0] fetch_drop_cqid;
  wire                           sqe_valid;
  wire                           sqe_ready;
  wire [         `SMB_SQE_W-1:0] sqe_data;
  wire [         `SMB_QID_W-1:0] sqe_qid;
  wire [        `SMB_QPTR_W-1:0] sqe_index;
  wire [         `SMB_QID_W-1:0] sqe_cqid;
  wire                           sqe_urgent;

  // Completion queue context
  wire                           cqctx_rd_en;
  wire [         `SMB_QID_W-1:0] cqctx_rd_qid;
  wire [       `SMB_HADDR_W-1:0] cqctx_base;
  wire [       `SMB_QSIZE_W-1:0] cqctx_size;
  wire [        `SMB_QPTR_W-1:0] cqctx_head;
  wire [         `SMB_VEC_W-1:0] cqctx_vector;
  wire                           cqctx_ien;
  wire                           cq_create_valid;
  wire [         `SMB_QID_W-1:0] cq_create_qid;
  wire                           cq_post_valid;
  wire [         `SMB_QID_W-1:0] cq_post_qid;
  wire                           sqhd_rd_en;
  wire [         `SMB_QID_W-1:0] sqhd_rd_qid;
  wire [        `SMB_QPTR_W-1:0] sqhd_rd_value;

  // Mailbox, moves, firmware completions and Abort
  wire                           mbx_valid;
  wire [         `SMB_TAG_W-1:0] mbx_tag;
  wire [         `SMB_SQE_W-1:0] mbx_sqe;
  wire                           fwm_valid;
  wire [                    1:0] fwm_ready;
  wire [         `SMB_TAG_W-1:0] fwm_tag;
  wire                           fwm_dir;
  wire [       `SMB_BYTES_W-1:0] fwm_offset;
  wire [       `SMB_BYTES_W-1:0] fwm_len;
  wire [       `SMB_BYTES_W-1:0] fwm_buflen;
  wire                           mbx_pop_valid;
  wire [         `SMB_TAG_W-1:0] mbx_pop_tag;
  wire                           aer_return_valid;
  wire                           aer_rsv_valid;
  wire                           aer_rsv_grant;
  wire                           tmo_valid;
  wire [         `SMB_TAG_W-1:0] tmo_tag;
  wire [                    2:0] qctx_ev_lost;
  wire                           mvd_valid;
  wire [         `SMB_TAG_W-1:0] mvd_tag;
  wire [      `SMB_STATUS_W-1:0] mvd_status;
  wire                           fwc_valid;
  wire                           fwc_ready;
  wire [         `SMB_TAG_W-1:0] fwc_tag;
  wire [      `SMB_STATUS_W-1:0] fwc_status;
  wire [                   31:0] fwc_dw0;
  wire                           abr_valid;
  wire                           abr_ready;
  wire [         `SMB_QID_W-1:0] abr_sqid;
  wire [         `SMB_CID_W-1:0] abr_cid;
  wire                           abs_valid;
  wire                           abs_found;
  wire                           stop_valid;
  wire [         `SMB_TAG_W-1:0] stop_tag;
  wire [      `SMB_STATUS_W-1:0] stop_status;

  // Back end
  wire                           cmd_valid;
  wire                           cmd_ready;
  wire [        `SMB_DESC_W-1:0] cmd_desc;
  wire                           dd_valid;
  wire                           dd_ready;
  wire [         `SMB_TAG_W-1:0] dd_tag;
  wire [         `SMB_BLK_W-1:0] dd_blocks;
  wire [      `SMB_STATUS_W-1:0] dd_status;
  wire                           abt_valid;
  wire                           abt_ready;
  wire [         `SMB_TAG_W-1:0] abt_tag;
  wire                           crd_rsv_valid;
  wire                           crd_rsv_ready;
  wire [         `SMB_BLK_W-1:0] crd_rsv_blocks;
  wire                           crd_use_valid;
  wire                           crd_free_valid;
  wire [         `SMB_BLK_W-1:0] crd_free_blocks;
  wire                           bec_valid;
  wire [         `SMB_TAG_W-1:0] bec_tag;
  wire [      `SMB_STATUS_W-1:0] bec_status;
  wire [                   63:0] bec_lba;

  // Transfers
  wire                           h2dq_valid;
  wire                           h2dq_ready;
  wire [          `SMB_XF_W-1:0] h2dq_xfer;
  wire                           d2hq_valid;
  wire                           d2hq_ready;
  wire [          `SMB_XF_W-1:0] d2hq_xfer;
  wire                           h2d_walk_valid;
  wire [       `SMB_NSTREAM-1:0] h2d_walk_ready;
  wire [      `SMB_STREAM_W-1:0] h2d_walk_stream;
  wire [          `SMB_XF_W-1:0] h2d_walk_xfer;
  wire [       `SMB_NSTREAM-1:0] h2d_pg_room;
  wire                           h2d_pg_valid;
  wire [       `SMB_NSTREAM-1:0] h2d_pg_ready;
  wire [      `SMB_STREAM_W-1:0] h2d_pg_stream;
  wire [          `SMB_PG_W-1:0] h2d_pg_data;

  // Write walker restarts
  wire [       `SMB_NSTREAM-1:0] h2d_rewalk_valid;
  wire [      `SMB_REWALK_W-1:0] h2d_rewalk_offset;
  wire [       `SMB_NSTREAM-1:0] h2d_rewalk_done;

  wire                           d2h_walk_valid;
  wire [          `SMB_NCTX-1:0] d2h_walk_ready;
  wire [         `SMB_CTX_W-1:0] d2h_walk_ctx;
  wire [          `SMB_XF_W-1:0] d2h_walk_xfer;
  wire [          `SMB_NCTX-1:0] d2h_pg_room;
  wire                           d2h_pg_valid;
  wire [          `SMB_NCTX-1:0] d2h_pg_ready;
  wire [         `SMB_CTX_W-1:0] d2h_pg_ctx;
  wire [          `SMB_PG_W-1:0] d2h_pg_data;
  wire                           h2d_done_valid;
  wire [         `SMB_TAG_W-1:0] h2d_done_tag;
  wire [      `SMB_STATUS_W-1:0] h2d_done_status;
  wire                           h2d_done_move;
  wire                           h2d_dram_awvalid;
  wire                           h2d_dram_awready;
  wire [         `SMB_DID_W-1:0] h2d_dram_awid;
  wire [       `SMB_DADDR_W-1:0] h2d_dram_awaddr;
  wire [         `SMB_LEN_W-1:0] h2d_dram_awlen;
  wire [                    2:0] h2d_dram_awsize;
  wire [                    1:0] h2d_dram_awburst;
  wire                           h2d_dram_wvalid;
  wire                           h2d_dram_wready;
  wire [        `SMB_DATA_W-1:0] h2d_dram_wdata;
  wire [        `SMB_STRB_W-1:0] h2d_dram_wstrb;
  wire                           h2d_dram_wlast;
  wire                           h2d_dram_bvalid;
  wire                           d2h_done_valid;
  wire [         `SMB_TAG_W-1:0] d2h_done_tag;
  wire [      `SMB_STATUS_W-1:0] d2h_done_status;
  wire                           d2h_done_move;
  wire                           d2h_dram_arvalid;
  wire                           d2h_dram_arready;
  wire [         `SMB_DID_W-1:0] d2h_dram_arid;
  wire [       `SMB_DADDR_W-1:0] d2h_dram_araddr;
  wire [         `SMB_LEN_W-1:0] d2h_dram_arlen;
  wire [                    2:0] d2h_dram_arsize;
  wire [                    1:0] d2h_dram_arburst;
  wire                           d2h_dram_rvalid;

  // Copy
  wire [                    2:0] copy_ctrl;
  wire [`SMB_NNS*`SMB_CPT_W-1:0] copy_table;
  wire                           cpq_valid;
  wire                           cpq_ready;
  wire [          `SMB_XF_W-1:0] cpq_xfer;
  wire [          `SMB_CP_W-1:0] cpq_copy;
  wire                           cpe_valid;
  wire [         `SMB_TAG_W-1:0] cpe_tag;
  wire [      `SMB_STATUS_W-1:0] cpe_status;
  wire                           cp_walk_valid;
  wire                           cp_walk_ready;
  wire [          `SMB_XF_W-1:0] cp_walk_xfer;
  wire                           cp_pg_room;
  wire                           cp_pg_valid;
  wire                           cp_pg_ready;
  wire [          `SMB_PG_W-1:0] cp_pg_data;
  wire                           cp_desc_valid;
  wire                           cp_desc_ready;
  wire [        `SMB_DESC_W-1:0] cp_desc_data;
  // The command flag of smb_copy is kept for its checker, because smb_be reports every
  // command descriptor itself
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           cp_desc_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           k_ar_valid;
  wire                           k_ar_ready;
  wire [         `SMB_MID_W-1:0] k_ar_id;
  wire [       `SMB_HADDR_W-1:0] k_ar_addr;
  wire [         `SMB_LEN_W-1:0] k_ar_len;
  wire                           k_r_valid;
  wire                           cp_dram_arvalid;
  wire                           cp_dram_arready;
  wire [         `SMB_DID_W-1:0] cp_dram_arid;
  wire [       `SMB_DADDR_W-1:0] cp_dram_araddr;
  wire [         `SMB_LEN_W-1:0] cp_dram_arlen;
  wire                           cp_dram_rvalid;
  wire                           cp_dram_awvalid;
  wire                           cp_dram_awready;
  wire [         `SMB_DID_W-1:0] cp_dram_awid;
  wire [       `SMB_DADDR_W-1:0] cp_dram_awaddr;
  wire [         `SMB_LEN_W-1:0] cp_dram_awlen;
  wire                           cp_dram_wvalid;
  wire                           cp_dram_wready;
  wire [        `SMB_DATA_W-1:0] cp_dram_wdata;
  wire [        `SMB_STRB_W-1:0] cp_dram_wstrb;
  wire                           cp_dram_wlast;
  wire                           cp_dram_bvalid;
  wire                           cmd_write;
  wire                           sent_valid;
  wire [         `SMB_TAG_W-1:0] sent_tag;
  wire                           sent_write;
  wire                           sent_urgent;
  wire                           dd_shown_valid;
  wire [         `SMB_TAG_W-1:0] dd_shown_tag;
  wire [      `SMB_STATUS_W-1:0] dd_shown_status;

  // Completions
  wire                           cpl_valid;
  wire                           cpl_ready;
  wire [         `SMB_TAG_W-1:0] cpl_tag;
  wire [         `SMB_QID_W-1:0] cpl_sqid;
  wire [         `SMB_QID_W-1:0] cpl_cqid;
  wire [         `SMB_CID_W-1:0] cpl_cid;
  wire [      `SMB_STATUS_W-1:0] cpl_status;
  wire [                   31:0] cpl_dw0;
  wire                           cpl_lba;
  wire                           tag_free_valid;
  wire [         `SMB_TAG_W-1:0] tag_free_tag;
  wire                           msix_rd_en;
  wire [         `SMB_VEC_W-1:0] msix_rd_vec;
  wire [                   63:0] msix_rd_addr;
  wire [                   31:0] msix_rd_data;
  wire [          `SMB_NVEC-1:0] msix_mask;
  wire [          `SMB_NVEC-1:0] msix_pba;
  wire                           pba_set_valid;
  wire [         `SMB_VEC_W-1:0] pba_set_vec;
  wire                           pba_clr_valid;
  wire [         `SMB_VEC_W-1:0] pba_clr_vec;

  // Host port clients
  wire                           f_ar_valid;
  wire                           f_ar_ready;
  wire [         `SMB_MID_W-1:0] f_ar_id;
  wire [       `SMB_HADDR_W-1:0] f_ar_addr;
  wire [         `SMB_LEN_W-1:0] f_ar_len;
  wire                           f_ar_urgent;
  wire                           f_r_valid;
  wire                           l_ar_valid;
  wire                           l_ar_ready;
  wire [         `SMB_MID_W-1:0] l_ar_id;
  wire [       `SMB_HADDR_W-1:0] l_ar_addr;
  wire [         `SMB_LEN_W-1:0] l_ar_len;
  wire                           l_r_valid;
  wire                           h_ar_valid;
  wire                           h_ar_ready;
  wire [         `SMB_MID_W-1:0] h_ar_id;
  wire [       `SMB_HADDR_W-1:0] h_ar_addr;
  wire [         `SMB_LEN_W-1:0] h_ar_len;
  wire                           h_r_valid;
  wire [         `SMB_MID_W-1:0] r_id;
  wire [        `SMB_DATA_W-1:0] r_data;
  wire                           r_last;
  wire [                    1:0] r_resp;
  wire                           r_poison;
  wire                           d_aw_valid;
  wire                           d_aw_ready;
  wire [         `SMB_MID_W-1:0] d_aw_id;
  wire [       `SMB_HADDR_W-1:0] d_aw_addr;
  wire [         `SMB_LEN_W-1:0] d_aw_len;
  wire                           d_w_valid;
  wire                           d_w_ready;
  wire [        `SMB_DATA_W-1:0] d_w_data;
  wire [        `SMB_STRB_W-1:0] d_w_strb;
  wire                           d_w_last;
  wire                           d_b_valid;
  wire                           c_aw_valid;
  wire                           c_aw_ready;
  wire [         `SMB_MID_W-1:0] c_aw_id;
  wire [       `SMB_HADDR_W-1:0] c_aw_addr;
  wire [         `SMB_LEN_W-1:0] c_aw_len;
  wire                           c_w_valid;
  wire                           c_w_ready;
  wire [        `SMB_DATA_W-1:0] c_w_data;
  wire [        `SMB_STRB_W-1:0] c_w_strb;
  wire                           c_w_last;
  wire                           c_b_valid;
  wire [         `SMB_MID_W-1:0] b_id;
  wire [                    1:0] b_resp;

  // Events and idle
  wire [          `SMB_NSRC-1:0] ev_valid;
  wire [`SMB_NSRC*`SMB_EV_W-1:0] ev_data;
  wire [          `SMB_NSRC-1:0] unit_idle;
  wire                           elog_valid;
  wire                           elog_ready;
  wire [          `SMB_EV_W-1:0] elog_data;

  assign ev_valid[`SMB_SRC_HIF] = 1'b0;
  assign ev_data[`SMB_SRC_HIF*`SMB_EV_W+:`SMB_EV_W] = {`SMB_EV_W{1'b0}};
  assign unit_idle[`SMB_SRC_QCTX] = 1'b1;

  // Registers
  smb_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .fw_irq         (fw_irq),
      .cc_en          (cc_en),
      .cc_shn         (cc_shn),
      .cc_ams         (cc_ams),
      .zoned_set      (zoned_set),
      .csts_rdy       (csts_rdy),
      .csts_cfs       (csts_cfs),
      .csts_shst      (csts_shst),
      .qsc_stop       (qsc_stop),
      .qsc_clear      (qsc_clear),
      .aqa_asqs       (aqa_asqs),
      .aqa_acqs       (aqa_acqs),
      .asq_base       (asq_base),
      .acq_base       (acq_base),
      .db_valid       (db_valid),
      .db_cq          (db_cq),
      .db_qid         (db_qid),
      .db_value       (db_value),
      .qop_valid      (qop_valid),
      .qop_ready      (qop_ready),
      .qop_code       (qop_code),
      .qop_qid        (qop_qid),
      .qop_base       (qop_base),
      .qop_size       (qop_size),
      .qop_cqid       (qop_cqid),
      .qop_prio       (qop_prio),
      .qop_vector     (qop_vector),
      .qop_ien        (qop_ien),
      .qop_done_valid (qop_done_valid),
      .qop_done_status(qop_done_status),
      .ns_table       (ns_table),
      .copy_ctrl      (copy_ctrl),
      .copy_table     (copy_table),
      .data_base      (data_base),
      .meta_base      (meta_base),
      .pace_depth     (pace_depth),
      .cmd_timeout    (cmd_timeout),
      .sweep_interval (sweep_interval),
      .zasl           (zasl),
      .coal_threshold (coal_threshold),
      .coal_time      (coal_time),
      .coal_disable   (coal_disable),
      .arb_burst      (arb_burst),
      .arb_lpw        (arb_lpw),
      .arb_mpw        (arb_mpw),
      .arb_hpw        (arb_hpw),
      .mbx_valid      (mbx_valid),
      .mbx_tag        (mbx_tag),
      .mbx_sqe        (mbx_sqe),
      .mbx_pop_valid  (mbx_pop_valid),
      .mbx_pop_tag    (mbx_pop_tag),
      .fwm_valid      (fwm_valid),
      .fwm_ready      (fwm_ready),
      .fwm_tag        (fwm_tag),
      .fwm_dir        (fwm_dir),
      .fwm_offset     (fwm_offset),
      .fwm_len        (fwm_len),
      .fwm_buflen     (fwm_buflen),
      .mvd_valid      (mvd_valid),
      .mvd_tag        (mvd_tag),
      .mvd_status     (mvd_status),
      .fwc_valid      (fwc_valid),
      .fwc_ready      (fwc_ready),
      .fwc_tag        (fwc_tag),
      .fwc_status     (fwc_status),
      .fwc_dw0        (fwc_dw0),
      .abr_valid      (abr_valid),
      .abr_ready      (abr_ready),
      .abr_sqid       (abr_sqid),
      .abr_cid        (abr_cid),
      .abs_valid      (abs_valid),
      .abs_found      (abs_found),
      .elog_valid     (elog_valid),
      .elog_ready     (elog_ready),
      .elog_data      (elog_data),
      .msix_rd_en     (msix_rd_en),
      .msix_rd_vec    (msix_rd_vec),
      .msix_rd_addr   (msix_rd_addr),
      .msix_rd_data   (msix_rd_data),
      .msix_mask      (msix_mask),
      .msix_pba       (msix_pba),
      .pba_set_valid  (pba_set_valid),
      .pba_set_vec    (pba_set_vec),
      .pba_clr_valid  (pba_clr_valid),
      .pba_clr_vec    (pba_clr_vec)
  );

  // Queue context
  smb_qctx u_qctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .qsc_stop          (qsc_stop),
      .qsc_clear         (qsc_clear),
      .admin_load        (admin_load),
      .aqa_asqs          (aqa_asqs),
      .aqa_acqs          (aqa_acqs),
      .asq_base          (asq_base),
      .acq_base          (acq_base),
      .cc_ams            (cc_ams),
      .db_valid          (db_valid),
      .db_cq             (db_cq),
      .db_qid            (db_qid),
      .db_value          (db_value),
      .qop_valid         (qop_valid),
      .qop_ready         (qop_ready),
      .qop_code          (qop_code),
      .qop_qid           (qop_qid),
      .qop_base          (qop_base),
      .qop_size          (qop_size),
      .qop_cqid          (qop_cqid),
      .qop_prio          (qop_prio),
      .qop_vector        (qop_vector),
      .qop_ien           (qop_ien),
      .qop_done_valid    (qop_done_valid),
      .qop_done_status   (qop_done_status),
      .sq_inflight_nz    (sq_inflight_nz),
      .sqdel_valid       (sqdel_valid),
      .sqdel_ready       (sqdel_ready),
      .sqdel_qid         (sqdel_qid),
      .sq_deleting       (sq_deleting),
      .urgent_active     (urgent_active),
      .sq_eligible       (sq_eligible),
      .sq_urgent         (sq_urgent),
      .sq_high           (sq_high),
      .sq_medium         (sq_medium),
      .tags_ok_normal    (tags_ok_normal),
      .tags_ok_urgent    (tags_ok_urgent),
      .pick_valid        (pick_valid),
      .pick_qid          (pick_qid),
      .pick_urgent       (pick_urgent),
      .pick_max          (pick_max),
      .pick_cancel_valid (pick_cancel_valid),
      .pick_cancel_urgent(pick_cancel_urgent),
      .tag_avail         (tag_avail),
      .admin_inflight    (admin_inflight),
      .tag_rsv_valid     (tag_rsv_valid),
      .tag_rsv_qid       (tag_rsv_qid),
      .tag_rsv_count     (tag_rsv_count),
      .fr_valid          (fr_valid),
      .fr_qid            (fr_qid),
      .fr_addr           (fr_addr),
      .fr_count          (fr_count),
      .fr_index          (fr_index),
      .fr_cqid           (fr_cqid),
      .fr_urgent         (fr_urgent),
      .sqhd_valid        (sqhd_valid),
      .sqhd_qid          (sqhd_qid),
      .sqhd_index        (sqhd_index),
      .fetch_drop_valid  (fetch_drop_valid),
      .fetch_drop_qid    (fetch_drop_qid),
      .fetch_drop_cqid   (fetch_drop_cqid),
      .cqctx_rd_en       (cqctx_rd_en),
      .cqctx_rd_qid      (cqctx_rd_qid),
      .cqctx_base        (cqctx_base),
      .cqctx_size        (cqctx_size),
      .cqctx_head        (cqctx_head),
      .cqctx_vector      (cqctx_vector),
      .cqctx_ien         (cqctx_ien),
      .cq_create_valid   (cq_create_valid),
      .cq_create_qid     (cq_create_qid),
      .cq_post_valid     (cq_post_valid),
      .cq_post_qid       (cq_post_qid),
      .sqhd_rd_en        (sqhd_rd_en),
      .sqhd_rd_qid       (sqhd_rd_qid),
      .sqhd_rd_value     (sqhd_rd_value),
      .aer_return_valid  (aer_return_valid),
      .aer_rsv_valid     (aer_rsv_valid),
      .aer_rsv_grant     (aer_rsv_grant),
      .ev_valid          (ev_valid[`SMB_SRC_QCTX]),
      .ev_data           (ev_data[`SMB_SRC_QCTX*`SMB_EV_W+:`SMB_EV_W]),
      .ev_lost           (qctx_ev_lost)
  );

  // Arbiter
  smb_arb u_arb (
      .clk                (clk),
      .rst_n              (rst_n),
      .qsc_stop           (qsc_stop),
      .qsc_clear          (qsc_clear),
      .cc_ams             (cc_ams),
      .arb_burst          (arb_burst),
      .arb_lpw            (arb_lpw),
      .arb_mpw            (arb_mpw),
      .arb_hpw            (arb_hpw),
      .sq_eligible        (sq_eligible),
      .sq_urgent          (sq_urgent),
      .sq_high            (sq_high),
      .sq_medium          (sq_medium),
      .tags_ok_normal     (tags_ok_normal),
      .tags_ok_urgent     (tags_ok_urgent),
      .pick_valid         (pick_valid),
      .pick_qid           (pick_qid),
      .pick_urgent        (pick_urgent),
      .pick_max           (pick_max),
      .pick_cancel_valid  (pick_cancel_valid),
      .pick_cancel_urgent (pick_cancel_urgent),
      .slot_release_valid (slot_release_valid),
      .slot_release_urgent(slot_release_urgent)
  );

  // SQE fetch
  smb_fetch u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .qsc_stop           (qsc_stop),
      .qsc_clear          (qsc_clear),
      .fr_valid           (fr_valid),
      .fr_qid             (fr_qid),
      .fr_addr            (fr_addr),
      .fr_count           (fr_count),
      .fr_index           (fr_index),
      .fr_cqid            (fr_cqid),
      .fr_urgent          (fr_urgent),
      .slot_release_valid (slot_release_valid),
      .slot_release_urgent(slot_release_urgent),
      .ar_valid           (f_ar_valid),
      .ar_ready           (f_ar_ready),
      .ar_id              (f_ar_id),
      .ar_addr            (f_ar_addr),
      .ar_len             (f_ar_len),
      .ar_urgent          (f_ar_urgent),
      .r_valid            (f_r_valid),
      .r_id               (r_id),
      .r_data             (r_data),
      .r_last             (r_last),
      .r_resp             (r_resp),
      .r_poison           (r_poison),
      .sqe_valid          (sqe_valid),
      .sqe_ready          (sqe_ready),
      .sqe_data           (sqe_data),
      .sqe_qid            (sqe_qid),
      .sqe_index          (sqe_index),
      .sqe_cqid           (sqe_cqid),
      .sqe_urgent         (sqe_urgent),
      .sqhd_valid         (sqhd_valid),
      .sqhd_qid           (sqhd_qid),
      .sqhd_index         (sqhd_index),
      .fetch_drop_valid   (fetch_drop_valid),
      .fetch_drop_qid     (fetch_drop_qid),
      .fetch_drop_cqid    (fetch_drop_cqid),
      .sq_deleting        (sq_deleting),
      .ev_valid           (ev_valid[`SMB_SRC_FETCH]),
      .ev_data            (ev_data[`SMB_SRC_FETCH*`SMB_EV_W+:`SMB_EV_W]),
      .idle               (unit_idle[`SMB_SRC_FETCH])
  );

  // Tags, admission and join
  smb_ctag u_ctag (
      .clk             (clk),
      .rst_n           (rst_n),
      .qsc_stop        (qsc_stop),
      .qsc_clear       (qsc_clear),
      .ns_table        (ns_table),
      .copy_ctrl       (copy_ctrl),
      .copy_table      (copy_table),
      .zoned_set       (zoned_set),
      .zasl            (zasl),
      .sq_deleting     (sq_deleting),
      .tag_avail       (tag_avail),
      .tag_rsv_valid   (tag_rsv_valid),
      .tag_rsv_qid     (tag_rsv_qid),
      .tag_rsv_count   (tag_rsv_count),
      .fetch_drop_valid(fetch_drop_valid),
      .fetch_drop_qid  (fetch_drop_qid),
      .sq_inflight_nz  (sq_inflight_nz),
      .admin_inflight  (admin_inflight),
      .sqe_valid       (sqe_valid),
      .sqe_ready       (sqe_ready),
      .sqe_data        (sqe_data),
      .sqe_qid         (sqe_qid),
      .sqe_index       (sqe_index),
      .sqe_cqid        (sqe_cqid),
      .sqe_urgent      (sqe_urgent),
      .mbx_valid       (mbx_valid),
      .mbx_tag         (mbx_tag),
      .mbx_sqe         (mbx_sqe),
      .mbx_pop_valid   (mbx_pop_valid),
      .mbx_pop_tag     (mbx_pop_tag),
      .aer_return_valid(aer_return_valid),
      .aer_rsv_valid   (aer_rsv_valid),
      .aer_rsv_grant   (aer_rsv_grant),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd_desc        (cmd_desc),
      .cmd_write       (cmd_write),
      .sent_valid      (sent_valid),
      .sent_tag        (sent_tag),
      .sent_write      (sent_write),
      .sent_urgent     (sent_urgent),
      .dd_shown_valid  (dd_shown_valid),
      .dd_shown_tag    (dd_shown_tag),
      .dd_shown_status (dd_shown_status),
      .h2dq_valid      (h2dq_valid),
      .h2dq_ready      (h2dq_ready),
      .h2dq_xfer       (h2dq_xfer),
      .d2hq_valid      (d2hq_valid),
      .d2hq_ready      (d2hq_ready),
      .d2hq_xfer       (d2hq_xfer),
      .cpq_valid       (cpq_valid),
      .cpq_ready       (cpq_ready),
      .cpq_xfer        (cpq_xfer),
      .cpq_copy        (cpq_copy),
      .cpe_valid       (cpe_valid),
      .cpe_tag         (cpe_tag),
      .cpe_status      (cpe_status),
      .fwm_valid       (fwm_valid),
      .fwm_ready       (fwm_ready),
      .fwm_tag         (fwm_tag),
      .fwm_dir         (fwm_dir),
      .fwm_offset      (fwm_offset),
      .fwm_len         (fwm_len),
      .fwm_buflen      (fwm_buflen),
      .mvd_valid       (mvd_valid),
      .mvd_tag         (mvd_tag),
      .mvd_status      (mvd_status),
      .fwc_valid       (fwc_valid),
      .fwc_ready       (fwc_ready),
      .fwc_tag         (fwc_tag),
      .fwc_status      (fwc_status),
      .fwc_dw0         (fwc_dw0),
      .abr_valid       (abr_valid),
      .abr_ready       (abr_ready),
      .abr_sqid        (abr_sqid),
      .abr_cid         (abr_cid),
      .abs_valid       (abs_valid),
      .abs_found       (abs_found),
      .tmo_valid       (tmo_valid),
      .tmo_tag         (tmo_tag),
      .stop_valid      (stop_valid),
      .stop_tag        (stop_tag),
      .stop_status     (stop_status),
      .bec_valid       (bec_valid),
      .bec_tag         (bec_tag),
      .bec_status      (bec_status),
      .bec_lba         (bec_lba),
      .h2d_done_valid  (h2d_done_valid),
      .h2d_done_tag    (h2d_done_tag),
      .h2d_done_status (h2d_done_status),
      .h2d_done_move   (h2d_done_move),
      .d2h_done_valid  (d2h_done_valid),
      .d2h_done_tag    (d2h_done_tag),
      .d2h_done_status (d2h_done_status),
      .d2h_done_move   (d2h_done_move),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (cpl_ready),
      .cpl_tag         (cpl_tag),
      .cpl_sqid        (cpl_sqid),
      .cpl_cqid        (cpl_cqid),
      .cpl_cid         (cpl_cid),
      .cpl_status      (cpl_status),
      .cpl_dw0         (cpl_dw0),
      .cpl_lba         (cpl_lba),
      .tag_free_valid  (tag_free_valid),
      .tag_free_tag    (tag_free_tag),
      .ev_valid        (ev_valid[`SMB_SRC_CTAG]),
      .ev_data         (ev_data[`SMB_SRC_CTAG*`SMB_EV_W+:`SMB_EV_W]),
      .idle            (unit_idle[`SMB_SRC_CTAG])
  );

  // Data pointer walkers
  smb_dptr u_dptr (
      .clk              (clk),
      .rst_n            (rst_n),
      .qsc_stop         (qsc_stop),
      .qsc_clear        (qsc_clear),
      .h2d_walk_valid   (h2d_walk_valid),
      .h2d_walk_ready   (h2d_walk_ready),
      .h2d_walk_stream  (h2d_walk_stream),
      .h2d_walk_xfer    (h2d_walk_xfer),
      .h2d_pg_room      (h2d_pg_room),
      .h2d_pg_valid     (h2d_pg_valid),
      .h2d_pg_ready     (h2d_pg_ready),
      .h2d_pg_stream    (h2d_pg_stream),
      .h2d_pg_data      (h2d_pg_data),
      .h2d_rewalk_valid (h2d_rewalk_valid),
      .h2d_rewalk_offset(h2d_rewalk_offset),
      .h2d_rewalk_done  (h2d_rewalk_done),
      .d2h_walk_valid   (d2h_walk_valid),
      .d2h_walk_ready   (d2h_walk_ready),
      .d2h_walk_ctx     (d2h_walk_ctx),
      .d2h_walk_xfer    (d2h_walk_xfer),
      .d2h_pg_room      (d2h_pg_room),
      .d2h_pg_valid     (d2h_pg_valid),
      .d2h_pg_ready     (d2h_pg_ready),
      .d2h_pg_ctx       (d2h_pg_ctx),
      .d2h_pg_data      (d2h_pg_data),
      .cp_walk_valid    (cp_walk_valid),
      .cp_walk_ready    (cp_walk_ready),
      .cp_walk_xfer     (cp_walk_xfer),
      .cp_pg_room       (cp_pg_room),
      .cp_pg_valid      (cp_pg_valid),
      .cp_pg_ready      (cp_pg_ready),
      .cp_pg_data       (cp_pg_data),
      .ar_valid         (l_ar_valid),
      .ar_ready         (l_ar_ready),
      .ar_id            (l_ar_id),
      .ar_addr          (l_ar_addr),
      .ar_len           (l_ar_len),
      .r_valid          (l_r_valid),
      .r_data           (r_data),
      .r_last           (r_last),
      .r_resp           (r_resp),
      .r_poison         (r_poison),
      .ev_valid         (ev_valid[`SMB_SRC_DPTR]),
      .ev_data          (ev_data[`SMB_SRC_DPTR*`SMB_EV_W+:`SMB_EV_W]),
      .idle             (unit_idle[`SMB_SRC_DPTR])
  );

  // Host-to-device data
  smb_h2d u_h2d (
      .clk            (clk),
      .rst_n          (rst_n),
      .qsc_stop       (qsc_stop),
      .qsc_clear      (qsc_clear),
      .data_base      (data_base),
      .meta_base      (meta_base),
      .urgent_active  (urgent_active),
      .sq_deleting    (sq_deleting),
      .stop_valid     (stop_valid),
      .stop_tag       (stop_tag),
      .stop_status    (stop_status),
      .h2dq_valid     (h2dq_valid),
      .h2dq_ready     (h2dq_ready),
      .h2dq_xfer      (h2dq_xfer),
      .walk_valid     (h2d_walk_valid),
      .walk_ready     (h2d_walk_ready),
      .walk_stream    (h2d_walk_stream),
      .walk_xfer      (h2d_walk_xfer),
      .pg_room        (h2d_pg_room),
      .pg_valid       (h2d_pg_valid),
      .pg_ready       (h2d_pg_ready),
      .pg_stream      (h2d_pg_stream),
      .pg_data        (h2d_pg_data),
      .rewalk_valid   (h2d_rewalk_valid),
      .rewalk_offset  (h2d_rewalk_offset),
      .rewalk_done    (h2d_rewalk_done),
      .ar_valid       (h_ar_valid),
      .ar_ready       (h_ar_ready),
      .ar_id          (h_ar_id),
      .ar_addr        (h_ar_addr),
      .ar_len         (h_ar_len),
      .r_valid        (h_r_valid),
      .r_id           (r_id),
      .r_data         (r_data),
      .r_last         (r_last),
      .r_resp         (r_resp),
      .r_poison       (r_poison),
      .m_dram_awid    (h2d_dram_awid),
      .m_dram_awaddr  (h2d_dram_awaddr),
      .m_dram_awlen   (h2d_dram_awlen),
      .m_dram_awsize  (h2d_dram_awsize),
      .m_dram_awburst (h2d_dram_awburst),
      .m_dram_awvalid (h2d_dram_awvalid),
      .m_dram_awready (h2d_dram_awready),
      .m_dram_wdata   (h2d_dram_wdata),
      .m_dram_wstrb   (h2d_dram_wstrb),
      .m_dram_wlast   (h2d_dram_wlast),
      .m_dram_wvalid  (h2d_dram_wvalid),
      .m_dram_wready  (h2d_dram_wready),
      .m_dram_bid     (m_dram_bid),
      .m_dram_bresp   (m_dram_bresp),
      .m_dram_bvalid  (h2d_dram_bvalid),
      .crd_rsv_valid  (crd_rsv_valid),
      .crd_rsv_ready  (crd_rsv_ready),
      .crd_rsv_blocks (crd_rsv_blocks),
      .crd_use_valid  (crd_use_valid),
      .crd_free_valid (crd_free_valid),
      .crd_free_blocks(crd_free_blocks),
      .dd_valid       (dd_valid),
      .dd_ready       (dd_ready),
      .dd_tag         (dd_tag),
      .dd_blocks      (dd_blocks),
      .dd_status      (dd_status),
      .done_valid     (h2d_done_valid),
      .done_tag       (h2d_done_tag),
      .done_status    (h2d_done_status),
      .done_move      (h2d_done_move),
      .ev_valid       (ev_valid[`SMB_SRC_H2D]),
      .ev_data        (ev_data[`SMB_SRC_H2D*`SMB_EV_W+:`SMB_EV_W]),
      .idle           (unit_idle[`SMB_SRC_H2D])
  );

  // Device-to-host data
  smb_d2h u_d2h (
      .clk           (clk),
      .rst_n         (rst_n),
      .qsc_stop      (qsc_stop),
      .qsc_clear     (qsc_clear),
      .data_base     (data_base),
      .meta_base     (meta_base),
      .urgent_active (urgent_active),
      .sq_deleting   (sq_deleting),
      .stop_valid    (stop_valid),
      .stop_tag      (stop_tag),
      .stop_status   (stop_status),
      .d2hq_valid    (d2hq_valid),
      .d2hq_ready    (d2hq_ready),
      .d2hq_xfer     (d2hq_xfer),
      .walk_valid    (d2h_walk_valid),
      .walk_ready    (d2h_walk_ready),
      .walk_ctx      (d2h_walk_ctx),
      .walk_xfer     (d2h_walk_xfer),
      .pg_room       (d2h_pg_room),
      .pg_valid      (d2h_pg_valid),
      .pg_ready      (d2h_pg_ready),
      .pg_ctx        (d2h_pg_ctx),
      .pg_data       (d2h_pg_data),
      .m_dram_arid   (d2h_dram_arid),
      .m_dram_araddr (d2h_dram_araddr),
      .m_dram_arlen  (d2h_dram_arlen),
      .m_dram_arsize (d2h_dram_arsize),
      .m_dram_arburst(d2h_dram_arburst),
      .m_dram_arvalid(d2h_dram_arvalid),
      .m_dram_arready(d2h_dram_arready),
      .m_dram_rid    (m_dram_rid),
      .m_dram_rdata  (m_dram_rdata),
      .m_dram_rresp  (m_dram_rresp),
      .m_dram_rlast  (m_dram_rlast),
      .m_dram_rvalid (d2h_dram_rvalid),
      .aw_valid      (d_aw_valid),
      .aw_ready      (d_aw_ready),
      .aw_id         (d_aw_id),
      .aw_addr       (d_aw_addr),
      .aw_len        (d_aw_len),
      .w_valid       (d_w_valid),
      .w_ready       (d_w_ready),
      .w_data        (d_w_data),
      .w_strb        (d_w_strb),
      .w_last        (d_w_last),
      .b_valid       (d_b_valid),
      .b_id          (b_id),
      .b_resp        (b_resp),
      .done_valid    (d2h_done_valid),
      .done_tag      (d2h_done_tag),
      .done_status   (d2h_done_status),
      .done_move     (d2h_done_move),
      .ev_valid      (ev_valid[`SMB_SRC_D2H]),
      .ev_data       (ev_data[`SMB_SRC_D2H*`SMB_EV_W+:`SMB_EV_W]),
      .idle          (unit_idle[`SMB_SRC_D2H])
  );

  // Completions and interrupts
  smb_cq u_cq (
      .clk               (clk),
      .rst_n             (rst_n),
      .qsc_stop          (qsc_stop),
      .qsc_clear         (qsc_clear),
      .cfg_msix_enable   (cfg_msix_enable),
      .cfg_msix_func_mask(cfg_msix_func_mask),
      .coal_threshold    (coal_threshold),
      .coal_time         (coal_time),
      .coal_disable      (coal_disable),
      .cpl_valid         (cpl_valid),
      .cpl_ready         (cpl_ready),
      .cpl_tag           (cpl_tag),
      .cpl_sqid          (cpl_sqid),
      .cpl_cqid          (cpl_cqid),
      .cpl_cid           (cpl_cid),
      .cpl_status        (cpl_status),
      .cpl_dw0           (cpl_dw0),
      .cpl_lba           (cpl_lba),
      .tag_free_valid    (tag_free_valid),
      .tag_free_tag      (tag_free_tag),
      .bec_valid         (bec_valid),
      .bec_tag           (bec_tag),
      .bec_lba           (bec_lba),
      .cqctx_rd_en       (cqctx_rd_en),
      .cqctx_rd_qid      (cqctx_rd_qid),
      .cqctx_base        (cqctx_base),
      .cqctx_size        (cqctx_size),
      .cqctx_head        (cqctx_head),
      .cqctx_vector      (cqctx_vector),
      .cqctx_ien         (cqctx_ien),
      .cq_create_valid   (cq_create_valid),
      .cq_create_qid     (cq_create_qid),
      .cq_post_valid     (cq_post_valid),
      .cq_post_qid       (cq_post_qid),
      .sqhd_rd_en        (sqhd_rd_en),
      .sqhd_rd_qid       (sqhd_rd_qid),
      .sqhd_rd_value     (sqhd_rd_value),
      .msix_rd_en        (msix_rd_en),
      .msix_rd_vec       (msix_rd_vec),
      .msix_rd_addr      (msix_rd_addr),
      .msix_rd_data      (msix_rd_data),
      .msix_mask         (msix_mask),
      .msix_pba          (msix_pba),
      .pba_set_valid     (pba_set_valid),
      .pba_set_vec       (pba_set_vec),
      .pba_clr_valid     (pba_clr_valid),
      .pba_clr_vec       (pba_clr_vec),
      .aw_valid          (c_aw_valid),
      .aw_ready          (c_aw_ready),
      .aw_id             (c_aw_id),
      .aw_addr           (c_aw_addr),
      .aw_len            (c_aw_len),
      .w_valid           (c_w_valid),
      .w_ready           (c_w_ready),
      .w_data            (c_w_data),
      .w_strb            (c_w_strb),
      .w_last            (c_w_last),
      .b_valid           (c_b_valid),
      .b_resp            (b_resp),
      .ev_valid          (ev_valid[`SMB_SRC_CQ]),
      .ev_data           (ev_data[`SMB_SRC_CQ*`SMB_EV_W+:`SMB_EV_W]),
      .idle              (unit_idle[`SMB_SRC_CQ])
  );

  // Back end
  smb_be u_be (
      .clk            (clk),
      .rst_n          (rst_n),
      .qsc_stop       (qsc_stop),
      .qsc_clear      (qsc_clear),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd_desc       (cmd_desc),
      .cmd_write      (cmd_write),
      .cp_desc_valid  (cp_desc_valid),
      .cp_desc_ready  (cp_desc_ready),
      .cp_desc_data   (cp_desc_data),
      .dd_valid       (dd_valid),
      .dd_ready       (dd_ready),
      .dd_tag         (dd_tag),
      .dd_blocks      (dd_blocks),
      .dd_status      (dd_status),
      .sqdel_valid    (sqdel_valid),
      .sqdel_ready    (sqdel_ready),
      .sqdel_qid      (sqdel_qid),
      .abt_valid      (abt_valid),
      .abt_ready      (abt_ready),
      .abt_tag        (abt_tag),
      .qsc_desc_valid (qsc_desc_valid),
      .qsc_desc_ready (qsc_desc_ready),
      .qsc_cpl_valid  (qsc_cpl_valid),
      .m_desc_valid   (m_desc_valid),
      .m_desc_ready   (m_desc_ready),
      .m_desc_data    (m_desc_data),
      .s_cpl_valid    (s_cpl_valid),
      .s_cpl_ready    (s_cpl_ready),
      .s_cpl_data     (s_cpl_data),
      .be_credit_limit(be_credit_limit),
      .crd_rsv_valid  (crd_rsv_valid),
      .crd_rsv_ready  (crd_rsv_ready),
      .crd_rsv_blocks (crd_rsv_blocks),
      .crd_use_valid  (crd_use_valid),
      .crd_free_valid (crd_free_valid),
      .crd_free_blocks(crd_free_blocks),
      .bec_valid      (bec_valid),
      .bec_tag        (bec_tag),
      .bec_status     (bec_status),
      .sent_valid     (sent_valid),
      .sent_tag       (sent_tag),
      .sent_write     (sent_write),
      .sent_urgent    (sent_urgent),
      .dd_shown_valid (dd_shown_valid),
      .dd_shown_tag   (dd_shown_tag),
      .dd_shown_status(dd_shown_status),
      .bec_lba        (bec_lba),
      .ev_valid       (ev_valid[`SMB_SRC_BE]),
      .ev_data        (ev_data[`SMB_SRC_BE*`SMB_EV_W+:`SMB_EV_W]),
      .idle           (unit_idle[`SMB_SRC_BE])
  );

  // Copy
  smb_copy u_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .qsc_stop    (qsc_stop),
      .qsc_clear   (qsc_clear),
      .data_base   (data_base),
      .meta_base   (meta_base),
      .ns_table    (ns_table),
      .copy_table  (copy_table),
      .sq_deleting (sq_deleting),
      .stop_valid  (stop_valid),
      .stop_tag    (stop_tag),
      .stop_status (stop_status),
      .cpq_valid   (cpq_valid),
      .cpq_ready   (cpq_ready),
      .cpq_xfer    (cpq_xfer),
      .cpq_copy    (cpq_copy),
      .walk_valid  (cp_walk_valid),
      .walk_ready  (cp_walk_ready),
      .walk_xfer   (cp_walk_xfer),
      .pg_room     (cp_pg_room),
      .pg_valid    (cp_pg_valid),
      .pg_ready    (cp_pg_ready),
      .pg_data     (cp_pg_data),
      .ar_valid    (k_ar_valid),
      .ar_ready    (k_ar_ready),
      .ar_id       (k_ar_id),
      .ar_addr     (k_ar_addr),
      .ar_len      (k_ar_len),
      .r_valid     (k_r_valid),
      .r_data      (r_data),
      .r_last      (r_last),
      .r_resp      (r_resp),
      .r_poison    (r_poison),
      .desc_valid  (cp_desc_valid),
      .desc_ready  (cp_desc_ready),
      .desc_data   (cp_desc_data),
      .desc_cmd    (cp_desc_cmd),
      .bec_valid   (bec_valid),
      .bec_tag     (bec_tag),
      .bec_status  (bec_status),
      .dram_arvalid(cp_dram_arvalid),
      .dram_arready(cp_dram_arready),
      .dram_arid   (cp_dram_arid),
      .dram_araddr (cp_dram_araddr),
      .dram_arlen  (cp_dram_arlen),
      .dram_rvalid (cp_dram_rvalid),
      .dram_rdata  (m_dram_rdata),
      .dram_rresp  (m_dram_rresp),
      .dram_rlast  (m_dram_rlast),
      .dram_awvalid(cp_dram_awvalid),
      .dram_awready(cp_dram_awready),
      .dram_awid   (cp_dram_awid),
      .dram_awaddr (cp_dram_awaddr),
      .dram_awlen  (cp_dram_awlen),
      .dram_wvalid (cp_dram_wvalid),
      .dram_wready (cp_dram_wready),
      .dram_wdata  (cp_dram_wdata),
      .dram_wstrb  (cp_dram_wstrb),
      .dram_wlast  (cp_dram_wlast),
      .dram_bvalid (cp_dram_bvalid),
      .dram_bresp  (m_dram_bresp),
      .done_valid  (cpe_valid),
      .done_tag    (cpe_tag),
      .done_status (cpe_status),
      .ev_valid    (ev_valid[`SMB_SRC_COPY]),
      .ev_data     (ev_data[`SMB_SRC_COPY*`SMB_EV_W+:`SMB_EV_W]),
      .idle        (unit_idle[`SMB_SRC_COPY])
  );

  // Recovery manager
  smb_err u_err (
      .clk            (clk),
      .rst_n          (rst_n),
      .cc_en          (cc_en),
      .cc_shn         (cc_shn),
      .csts_rdy       (csts_rdy),
      .csts_cfs       (csts_cfs),
      .csts_shst      (csts_shst),
      .admin_load     (admin_load),
      .qsc_stop       (qsc_stop),
      .qsc_clear      (qsc_clear),
      .qsc_desc_valid (qsc_desc_valid),
      .qsc_desc_ready (qsc_desc_ready),
      .qsc_cpl_valid  (qsc_cpl_valid),
      .unit_idle      (unit_idle),
      .ev_valid       (ev_valid),
      .ev_data        (ev_data),
      .ev_lost        (qctx_ev_lost),
      .elog_valid     (elog_valid),
      .elog_ready     (elog_ready),
      .elog_data      (elog_data),
      .cmd_issue_valid(sent_valid),
      .cmd_issue_tag  (sent_tag),
      .tag_free_valid (tag_free_valid),
      .tag_free_tag   (tag_free_tag),
      .bec_valid      (bec_valid),
      .bec_tag        (bec_tag),
      .cmd_timeout    (cmd_timeout),
      .sweep_interval (sweep_interval),
      .tmo_valid      (tmo_valid),
      .tmo_tag        (tmo_tag),
      .stop_valid     (stop_valid),
      .stop_tag       (stop_tag),
      .abt_valid      (abt_valid),
      .abt_ready      (abt_ready),
      .abt_tag        (abt_tag)
  );

  // Host port
  smb_hif u_hif (
      .clk              (clk),
      .rst_n            (rst_n),
      .qsc_stop         (qsc_stop),
      .cfg_bus_master_en(cfg_bus_master_en),
      .pace_depth       (pace_depth),
      .f_ar_valid       (f_ar_valid),
      .f_ar_ready       (f_ar_ready),
      .f_ar_id          (f_ar_id),
      .f_ar_addr        (f_ar_addr),
      .f_ar_len         (f_ar_len),
      .f_ar_urgent      (f_ar_urgent),
      .f_r_valid        (f_r_valid),
      .l_ar_valid       (l_ar_valid),
      .l_ar_ready       (l_ar_ready),
      .l_ar_id          (l_ar_id),
      .l_ar_addr        (l_ar_addr),
      .l_ar_len         (l_ar_len),
      .l_r_valid        (l_r_valid),
      .h_ar_valid       (h_ar_valid),
      .h_ar_ready       (h_ar_ready),
      .h_ar_id          (h_ar_id),
      .h_ar_addr        (h_ar_addr),
      .h_ar_len         (h_ar_len),
      .h_r_valid        (h_r_valid),
      .k_ar_valid       (k_ar_valid),
      .k_ar_ready       (k_ar_ready),
      .k_ar_id          (k_ar_id),
      .k_ar_addr        (k_ar_addr),
      .k_ar_len         (k_ar_len),
      .k_r_valid        (k_r_valid),
      .r_id             (r_id),
      .r_data           (r_data),
      .r_last           (r_last),
      .r_resp           (r_resp),
      .r_poison         (r_poison),
      .d_aw_valid       (d_aw_valid),
      .d_aw_ready       (d_aw_ready),
      .d_aw_id          (d_aw_id),
      .d_aw_addr        (d_aw_addr),
      .d_aw_len         (d_aw_len),
      .d_w_valid        (d_w_valid),
      .d_w_ready        (d_w_ready),
      .d_w_data         (d_w_data),
      .d_w_strb         (d_w_strb),
      .d_w_last         (d_w_last),
      .d_b_valid        (d_b_valid),
      .c_aw_valid       (c_aw_valid),
      .c_aw_ready       (c_aw_ready),
      .c_aw_id          (c_aw_id),
      .c_aw_addr        (c_aw_addr),
      .c_aw_len         (c_aw_len),
      .c_w_valid        (c_w_valid),
      .c_w_ready        (c_w_ready),
      .c_w_data         (c_w_data),
      .c_w_strb         (c_w_strb),
      .c_w_last         (c_w_last),
      .c_b_valid        (c_b_valid),
      .b_id             (b_id),
      .b_resp           (b_resp),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_ruser      (m_axi_ruser),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .h2d_dram_awvalid (h2d_dram_awvalid),
      .h2d_dram_awready (h2d_dram_awready),
      .h2d_dram_awid    (h2d_dram_awid),
      .h2d_dram_awaddr  (h2d_dram_awaddr),
      .h2d_dram_awlen   (h2d_dram_awlen),
      .h2d_dram_awsize  (h2d_dram_awsize),
      .h2d_dram_awburst (h2d_dram_awburst),
      .h2d_dram_wvalid  (h2d_dram_wvalid),
      .h2d_dram_wready  (h2d_dram_wready),
      .h2d_dram_wdata   (h2d_dram_wdata),
      .h2d_dram_wstrb   (h2d_dram_wstrb),
      .h2d_dram_wlast   (h2d_dram_wlast),
      .h2d_dram_bvalid  (h2d_dram_bvalid),
      .d2h_dram_arvalid (d2h_dram_arvalid),
      .d2h_dram_arready (d2h_dram_arready),
      .d2h_dram_arid    (d2h_dram_arid),
      .d2h_dram_araddr  (d2h_dram_araddr),
      .d2h_dram_arlen   (d2h_dram_arlen),
      .d2h_dram_arsize  (d2h_dram_arsize),
      .d2h_dram_arburst (d2h_dram_arburst),
      .d2h_dram_rvalid  (d2h_dram_rvalid),
      .cp_dram_arvalid  (cp_dram_arvalid),
      .cp_dram_arready  (cp_dram_arready),
      .cp_dram_arid     (cp_dram_arid),
      .cp_dram_araddr   (cp_dram_araddr),
      .cp_dram_arlen    (cp_dram_arlen),
      .cp_dram_rvalid   (cp_dram_rvalid),
      .cp_dram_awvalid  (cp_dram_awvalid),
      .cp_dram_awready  (cp_dram_awready),
      .cp_dram_awid     (cp_dram_awid),
      .cp_dram_awaddr   (cp_dram_awaddr),
      .cp_dram_awlen    (cp_dram_awlen),
      .cp_dram_wvalid   (cp_dram_wvalid),
      .cp_dram_wready   (cp_dram_wready),
      .cp_dram_wdata    (cp_dram_wdata),
      .cp_dram_wstrb    (cp_dram_wstrb),
      .cp_dram_wlast    (cp_dram_wlast),
      .cp_dram_bvalid   (cp_dram_bvalid),
      .m_dram_awid      (m_dram_awid),
      .m_dram_awaddr    (m_dram_awaddr),
      .m_dram_awlen     (m_dram_awlen),
      .m_dram_awsize    (m_dram_awsize),
      .m_dram_awburst   (m_dram_awburst),
      .m_dram_awvalid   (m_dram_awvalid),
      .m_dram_awready   (m_dram_awready),
      .m_dram_wdata     (m_dram_wdata),
      .m_dram_wstrb     (m_dram_wstrb),
      .m_dram_wlast     (m_dram_wlast),
      .m_dram_wvalid    (m_dram_wvalid),
      .m_dram_wready    (m_dram_wready),
      .m_dram_bid       (m_dram_bid),
      .m_dram_bvalid    (m_dram_bvalid),
      .m_dram_bready    (m_dram_bready),
      .m_dram_arid      (m_dram_arid),
      .m_dram_araddr    (m_dram_araddr),
      .m_dram_arlen     (m_dram_arlen),
      .m_dram_arsize    (m_dram_arsize),
      .m_dram_arburst   (m_dram_arburst),
      .m_dram_arvalid   (m_dram_arvalid),
      .m_dram_arready   (m_dram_arready),
      .m_dram_rid       (m_dram_rid),
      .m_dram_rvalid    (m_dram_rvalid),
      .m_dram_rready    (m_dram_rready),
      .idle             (unit_idle[`SMB_SRC_HIF])
  );

endmodule
