// Host port mux and read pacing

`include "smb_defs.vh"

module smb_hif (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,

    // Settings
    input wire        cfg_bus_master_en,
    input wire [15:0] pace_depth,

    // Read client: SQE fetch
    input  wire                    f_ar_valid,
    output wire                    f_ar_ready,
    input  wire [  `SMB_MID_W-1:0] f_ar_id,
    input  wire [`SMB_HADDR_W-1:0] f_ar_addr,
    input  wire [  `SMB_LEN_W-1:0] f_ar_len,
    input  wire                    f_ar_urgent,
    output wire                    f_r_valid,

    // Read client: list reads
    input  wire                    l_ar_valid,
    output wire                    l_ar_ready,
    input  wire [  `SMB_MID_W-1:0] l_ar_id,
    input  wire [`SMB_HADDR_W-1:0] l_ar_addr,
    input  wire [  `SMB_LEN_W-1:0] l_ar_len,
    output wire                    l_r_valid,

    // Read client: host-to-device streams
    input  wire                    h_ar_valid,
    output wire                    h_ar_ready,
    input  wire [  `SMB_MID_W-1:0] h_ar_id,
    input  wire [`SMB_HADDR_W-1:0] h_ar_addr,
    input  wire [  `SMB_LEN_W-1:0] h_ar_len,
    output wire                    h_r_valid,

    // Read data shared by the read clients
    output wire [ `SMB_MID_W-1:0] r_id,
    output wire [`SMB_DATA_W-1:0] r_data,
    output wire                   r_last,
    output wire [            1:0] r_resp,
    output wire                   r_poison,

    // Write client: device-to-host data
    input  wire                    d_aw_valid,
    output wire                    d_aw_ready,
    input  wire [  `SMB_MID_W-1:0] d_aw_id,
    input  wire [`SMB_HADDR_W-1:0] d_aw_addr,
    input  wire [  `SMB_LEN_W-1:0] d_aw_len,
    input  wire                    d_w_valid,
    output wire                    d_w_ready,
    input  wire [ `SMB_DATA_W-1:0] d_w_data,
    input  wire [ `SMB_STRB_W-1:0] d_w_strb,
    input  wire                    d_w_last,
    output wire                    d_b_valid,

    // Write client: CQEs and MSI-X messages
    input  wire                    c_aw_valid,
    output wire                    c_aw_ready,
    input  wire [  `SMB_MID_W-1:0] c_aw_id,
    input  wire [`SMB_HADDR_W-1:0] c_aw_addr,
    input  wire [  `SMB_LEN_W-1:0] c_aw_len,
    input  wire                    c_w_valid,
    output wire                    c_w_ready,
    input  wire [ `SMB_DATA_W-1:0] c_w_data,
    input  wire [ `SMB_STRB_W-1:0] c_w_strb,
    input  wire                    c_w_last,
    output wire                    c_b_valid,

    // Write responses shared by the write clients
    output wire [`SMB_MID_W-1:0] b_id,
    output wire [           1:0] b_resp,

    // Host port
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

    // Status
    output wire idle
);

endmodule
