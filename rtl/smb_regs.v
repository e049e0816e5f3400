// Controller registers, MSI-X table and firmware port

`include "smb_defs.vh"

module smb_regs (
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

    // Controller configuration and status
    output wire        cc_en,
    output wire [ 1:0] cc_shn,
    output wire [ 2:0] cc_ams,
    input  wire        csts_rdy,
    input  wire        csts_cfs,
    input  wire [ 1:0] csts_shst,
    output wire [11:0] aqa_asqs,
    output wire [11:0] aqa_acqs,
    output wire [63:0] asq_base,
    output wire [63:0] acq_base,

    // Doorbells
    output wire                  db_valid,
    output wire                  db_cq,
    output wire [`SMB_QID_W-1:0] db_qid,
    output wire [          15:0] db_value,

    // Queue operations
    output wire                    qop_valid,
    input  wire                    qop_ready,
    output wire [  `SMB_QOP_W-1:0] qop_code,
    output wire [  `SMB_QID_W-1:0] qop_qid,
    output wire [            63:0] qop_base,
    output wire [`SMB_QSIZE_W-1:0] qop_size,
    output wire [  `SMB_QID_W-1:0] qop_cqid,
    output wire [ `SMB_PRIO_W-1:0] qop_prio,
    output wire [  `SMB_VEC_W-1:0] qop_vector,
    output wire                    qop_ien,
    input  wire                    qop_done_valid,
    input  wire [  `SMB_QOP_W-1:0] qop_done_status,

    // Settings
    output wire [`SMB_NNS*`SMB_NS_W-1:0] ns_table,
    output wire [      `SMB_DADDR_W-1:0] data_base,
    output wire [      `SMB_DADDR_W-1:0] meta_base,
    output wire [                  15:0] pace_depth,
    output wire [                  31:0] cmd_timeout,
    output wire [                  15:0] sweep_interval,
    output wire [                   7:0] coal_threshold,
    output wire [                   7:0] coal_time,
    output wire [         `SMB_NVEC-1:0] coal_disable,
    output wire [                   2:0] arb_burst,
    output wire [                   7:0] arb_lpw,
    output wire [                   7:0] arb_mpw,
    output wire [                   7:0] arb_hpw,

    // Admin mailbox
    input wire                  mbx_valid,
    input wire [`SMB_TAG_W-1:0] mbx_tag,
    input wire [`SMB_SQE_W-1:0] mbx_sqe,

    // Firmware data moves
    output wire                     fwm_valid,
    input  wire                     fwm_ready,
    output wire [   `SMB_TAG_W-1:0] fwm_tag,
    output wire                     fwm_dir,
    output wire [ `SMB_BYTES_W-1:0] fwm_offset,
    output wire [ `SMB_BYTES_W-1:0] fwm_len,
    input  wire                     mvd_valid,
    input  wire [   `SMB_TAG_W-1:0] mvd_tag,
    input  wire [`SMB_STATUS_W-1:0] mvd_status,

    // Firmware completions
    output wire                     fwc_valid,
    input  wire                     fwc_ready,
    output wire [   `SMB_TAG_W-1:0] fwc_tag,
    output wire [`SMB_STATUS_W-1:0] fwc_status,
    output wire [             31:0] fwc_dw0,

    // Abort requests and answers
    output wire                  abr_valid,
    input  wire                  abr_ready,
    output wire [`SMB_QID_W-1:0] abr_sqid,
    output wire [`SMB_CID_W-1:0] abr_cid,
    input  wire                  abs_valid,
    input  wire                  abs_found,

    // Error log
    input  wire                 elog_valid,
    output wire                 elog_ready,
    input  wire [`SMB_EV_W-1:0] elog_data,

    // MSI-X table read port (one cycle) and pending bits
    input  wire                  msix_rd_en,
    input  wire [`SMB_VEC_W-1:0] msix_rd_vec,
    output wire [          63:0] msix_rd_addr,
    output wire [          31:0] msix_rd_data,
    output wire [ `SMB_NVEC-1:0] msix_mask,
    output wire [ `SMB_NVEC-1:0] msix_pba,
    input  wire                  pba_set_valid,
    input  wire [`SMB_VEC_W-1:0] pba_set_vec,
    input  wire                  pba_clr_valid,
    input  wire [`SMB_VEC_W-1:0] pba_clr_vec
);

endmodule
