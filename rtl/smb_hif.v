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

    // Read client: Copy range entries
    input  wire                    k_ar_valid,
    output wire                    k_ar_ready,
    input  wire [  `SMB_MID_W-1:0] k_ar_id,
    input  wire [`SMB_HADDR_W-1:0] k_ar_addr,
    input  wire [  `SMB_LEN_W-1:0] k_ar_len,
    output wire                    k_r_valid,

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

    // Buffer-DRAM client: host-to-device writes
    input  wire                    h2d_dram_awvalid,
    output wire                    h2d_dram_awready,
    input  wire [  `SMB_DID_W-1:0] h2d_dram_awid,
    input  wire [`SMB_DADDR_W-1:0] h2d_dram_awaddr,
    input  wire [  `SMB_LEN_W-1:0] h2d_dram_awlen,
    input  wire [             2:0] h2d_dram_awsize,
    input  wire [             1:0] h2d_dram_awburst,
    input  wire                    h2d_dram_wvalid,
    output wire                    h2d_dram_wready,
    input  wire [ `SMB_DATA_W-1:0] h2d_dram_wdata,
    input  wire [ `SMB_STRB_W-1:0] h2d_dram_wstrb,
    input  wire                    h2d_dram_wlast,
    output wire                    h2d_dram_bvalid,

    // Buffer-DRAM client: device-to-host reads
    input  wire                    d2h_dram_arvalid,
    output wire                    d2h_dram_arready,
    input  wire [  `SMB_DID_W-1:0] d2h_dram_arid,
    input  wire [`SMB_DADDR_W-1:0] d2h_dram_araddr,
    input  wire [  `SMB_LEN_W-1:0] d2h_dram_arlen,
    input  wire [             2:0] d2h_dram_arsize,
    input  wire [             1:0] d2h_dram_arburst,
    output wire                    d2h_dram_rvalid,

    // Buffer-DRAM client: Copy verify
    input  wire                    cp_dram_arvalid,
    output wire                    cp_dram_arready,
    input  wire [  `SMB_DID_W-1:0] cp_dram_arid,
    input  wire [`SMB_DADDR_W-1:0] cp_dram_araddr,
    input  wire [  `SMB_LEN_W-1:0] cp_dram_arlen,
    output wire                    cp_dram_rvalid,
    input  wire                    cp_dram_awvalid,
    output wire                    cp_dram_awready,
    input  wire [  `SMB_DID_W-1:0] cp_dram_awid,
    input  wire [`SMB_DADDR_W-1:0] cp_dram_awaddr,
    input  wire [  `SMB_LEN_W-1:0] cp_dram_awlen,
    input  wire                    cp_dram_wvalid,
    output wire                    cp_dram_wready,
    input  wire [ `SMB_DATA_W-1:0] cp_dram_wdata,
    input  wire [ `SMB_STRB_W-1:0] cp_dram_wstrb,
    input  wire                    cp_dram_wlast,
    output wire                    cp_dram_bvalid,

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
    input  wire                    m_dram_rvalid,
    output wire                    m_dram_rready,

    // Status
    output wire idle
);

  localparam AR_W = `SMB_MID_W + `SMB_HADDR_W + `SMB_LEN_W;
  localparam AW_W = `SMB_MID_W + `SMB_HADDR_W + `SMB_LEN_W;
  localparam W_W = `SMB_DATA_W + `SMB_STRB_W + 1;
  localparam BAL_W = 18;
  localparam OUT_W = 8;
  localparam CLIENT_FETCH = 0;
  localparam CLIENT_LIST = 1;
  localparam CLIENT_H2D = 2;
  localparam CLIENT_COPY = 3;
  localparam NREAD = 4;
  localparam WCLIENT_D2H = 1'b0;
  localparam WCLIENT_CQ = 1'b1;
  localparam AXI_SIZE_64 = 3'd6;
  localparam AXI_BURST_INCR = 2'b01;
  localparam OWNER_DEPTH = 8;
  localparam OWNER_PTR_W = 3;

  wire [ 1:0] ar_fifo_count;
  wire [ 1:0] aw_fifo_count;
  wire [ 3:0] order_count;
  wire [ 1:0] w_fifo_count;
  wire [ 3:0] owner_count;

  // ---------------------------------------------------------------------
  // Read pacing
  // ---------------------------------------------------------------------

  // Sample the pacing depth, so a new setting takes effect a cycle after it is written
  reg  [15:0] pace_depth_reg;
  reg         pace_off_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pace_depth_reg <= `SMB_PACE_DEPTH_RESET;
      pace_off_reg   <= (`SMB_PACE_DEPTH_RESET == 0);
    end else begin
      pace_depth_reg <= pace_depth;
      pace_off_reg   <= (pace_depth == 16'd0);
    end
  end

  reg signed  [BAL_W-1:0] balance_reg;
  wire signed [BAL_W-1:0] depth = $signed({2'b00, pace_depth_reg});
  wire                    pace_off = pace_off_reg;
  wire signed [BAL_W-1:0] f_beats = $signed({{(BAL_W - `SMB_LEN_W) {1'b0}}, f_ar_len}) + 18'sd1;
  wire signed [BAL_W-1:0] l_beats = $signed({{(BAL_W - `SMB_LEN_W) {1'b0}}, l_ar_len}) + 18'sd1;
  wire signed [BAL_W-1:0] h_beats = $signed({{(BAL_W - `SMB_LEN_W) {1'b0}}, h_ar_len}) + 18'sd1;
  wire signed [BAL_W-1:0] k_beats = $signed({{(BAL_W - `SMB_LEN_W) {1'b0}}, k_ar_len}) + 18'sd1;

  // A read longer than the whole bucket goes once the bucket is full, to avoid a stall
  wire                    bucket_full = (balance_reg >= depth);
  wire                    f_paced = pace_off || bucket_full || (balance_reg >= f_beats);
  wire                    l_paced = pace_off || bucket_full || (balance_reg >= l_beats);
  wire                    h_paced = pace_off || bucket_full || (balance_reg >= h_beats);
  wire                    k_paced = pace_off || bucket_full || (balance_reg >= k_beats);

  // Refuse even an urgent read once the overdraft nears the end of the counter range
  wire                    urgent_floor_ok = (balance_reg[BAL_W-1:BAL_W-2] != 2'b10);

  // ---------------------------------------------------------------------
  // AR arbitration
  // ---------------------------------------------------------------------

  wire                    ar_fifo_in_ready;
  wire                    ar_fifo_out_valid;
  wire        [ AR_W-1:0] ar_fifo_out_data;
  wire                    ar_out_ready;

  // Grant from a register, one cycle after the pick. A granted client holds its request,
  // so the grant is taken in the next cycle unless the client withdrew it. The address
  // FIFO must have room for the granted read in the cycle it is taken.
  reg         [NREAD-1:0] ar_grant_reg;
  wire        [NREAD-1:0] ar_take = ar_grant_reg & {k_ar_valid, h_ar_valid, l_ar_valid, f_ar_valid};
  wire        [      1:0] ar_fill_next = ar_fifo_count + {1'b0, |ar_take} - {1'b0, ar_out_ready};
  wire                    ar_open = cfg_bus_master_en && (ar_fill_next < 2'd2);

  // Pick among requests that hold no grant yet
  wire                    f_wait = f_ar_valid && !ar_grant_reg[CLIENT_FETCH];
  wire                    l_wait = l_ar_valid && !ar_grant_reg[CLIENT_LIST];
  wire                    h_wait = h_ar_valid && !ar_grant_reg[CLIENT_H2D];
  wire                    k_wait = k_ar_valid && !ar_grant_reg[CLIENT_COPY];
  wire                    urgent_grant = ar_open && f_wait && f_ar_urgent && urgent_floor_ok;
  wire        [NREAD-1:0] ar_req = {k_wait, h_wait, l_wait, f_wait && !f_ar_urgent};
  wire        [NREAD-1:0] ar_paced = {k_paced, h_paced, l_paced, f_paced};
  wire                    rr_valid;
  wire        [NREAD-1:0] rr_grant;
  wire        [      1:0] rr_idx;

  // The round-robin winner waits for its own tokens, so short reads cannot starve long ones
  wire                    rr_take = ar_open && !urgent_grant && rr_valid && |(rr_grant & ar_paced);

  smb_rr_pick #(
      .N    (NREAD),
      .IDX_W(2)
  ) u_ar_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ar_req),
      .advance    (rr_take),
      .grant_valid(rr_valid),
      .grant      (rr_grant),
      .grant_idx  (rr_idx)
  );

  wire [NREAD-1:0] ar_grant_next = urgent_grant ? 4'b0001 : (rr_take ? rr_grant : 4'b0000);

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_grant_reg <= {NREAD{1'b0}};
    end else begin
      ar_grant_reg <= ar_grant_next;
    end
  end

  assign f_ar_ready = rst_n && ar_grant_reg[CLIENT_FETCH];
  assign l_ar_ready = rst_n && ar_grant_reg[CLIENT_LIST];
  assign h_ar_ready = rst_n && ar_grant_reg[CLIENT_H2D];
  assign k_ar_ready = rst_n && ar_grant_reg[CLIENT_COPY];

  // Charge the bucket when the grant is picked, so the next pick sees it
  reg signed [BAL_W-1:0] ar_charge;
  always @(*) begin
    case (1'b1)
      ar_grant_next[CLIENT_LIST]: ar_charge = l_beats;
      ar_grant_next[CLIENT_H2D]: ar_charge = h_beats;
      ar_grant_next[CLIENT_COPY]: ar_charge = k_beats;
      ar_grant_next[CLIENT_FETCH]: ar_charge = f_beats;
      default: ar_charge = {BAL_W{1'b0}};
    endcase
  end

  reg [AR_W-1:0] ar_pick_data;
  always @(*) begin
    case (1'b1)
      ar_take[CLIENT_LIST]: ar_pick_data = {l_ar_id, l_ar_addr, l_ar_len};
      ar_take[CLIENT_H2D]: ar_pick_data = {h_ar_id, h_ar_addr, h_ar_len};
      ar_take[CLIENT_COPY]: ar_pick_data = {k_ar_id, k_ar_addr, k_ar_len};
      default: ar_pick_data = {f_ar_id, f_ar_addr, f_ar_len};
    endcase
  end

  // Refill by one a cycle, then charge the granted read
  wire signed [BAL_W-1:0] balance_fill = bucket_full ? depth : balance_reg + 18'sd1;
  always @(posedge clk) begin
    if (!rst_n) begin
      balance_reg <= {2'b00, `SMB_PACE_DEPTH_RESET};
    end else if (pace_off) begin
      balance_reg <= {BAL_W{1'b0}};
    end else begin
      balance_reg <= balance_fill - ar_charge;
    end
  end

  smb_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (|ar_take),
      .in_ready (ar_fifo_in_ready),
      .in_data  (ar_pick_data),
      .out_valid(ar_fifo_out_valid),
      .out_ready(ar_out_ready),
      .out_data (ar_fifo_out_data),
      .count    (ar_fifo_count)
  );

  // Sample bus mastering before it gates the host valids
  // The valids leave the block from registers only, so an address can still start in the
  // cycle that bus mastering falls, and none starts after it.
  reg bme_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      bme_reg <= 1'b0;
    end else begin
      bme_reg <= cfg_bus_master_en;
    end
  end

  // Keep the host valids low through reset, and hold an address once shown even if bus mastering drops
  reg ar_shown_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_shown_reg <= 1'b0;
    end else begin
      ar_shown_reg <= m_axi_arvalid && !m_axi_arready;
    end
  end

  assign m_axi_arvalid = rst_n && ar_fifo_out_valid && (bme_reg || ar_shown_reg);
  assign ar_out_ready = m_axi_arvalid && m_axi_arready;
  assign {m_axi_arid, m_axi_araddr, m_axi_arlen} = ar_fifo_out_data;
  assign m_axi_arsize = AXI_SIZE_64;
  assign m_axi_arburst = AXI_BURST_INCR;

  // ---------------------------------------------------------------------
  // R routing
  // ---------------------------------------------------------------------

  reg                   r_valid_reg;
  reg [ `SMB_MID_W-1:0] r_id_reg;
  reg [`SMB_DATA_W-1:0] r_data_reg;
  reg                   r_last_reg;
  reg [            1:0] r_resp_reg;
  reg                   r_poison_reg;

  assign m_axi_rready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= m_axi_rvalid;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r_id_reg     <= m_axi_rid;
      r_data_reg   <= m_axi_rdata;
      r_last_reg   <= m_axi_rlast;
      r_resp_reg   <= m_axi_rresp;
      r_poison_reg <= m_axi_ruser;
    end
  end

  assign r_id = r_id_reg;
  assign r_data = r_data_reg;
  assign r_last = r_last_reg;
  assign r_resp = r_resp_reg;
  assign r_poison = r_poison_reg;
  assign f_r_valid = rst_n && r_valid_reg && (r_id_reg[4:3] == 2'b00);
  assign h_r_valid = rst_n && r_valid_reg && (r_id_reg[4:3] == 2'b01);
  assign l_r_valid = rst_n && r_valid_reg && (r_id_reg == `SMB_ID_LIST);
  assign k_r_valid = rst_n && r_valid_reg && (r_id_reg == `SMB_ID_COPY);

  // ---------------------------------------------------------------------
  // AW arbitration
  // ---------------------------------------------------------------------

  wire aw_fifo_in_ready;
  wire aw_fifo_out_valid;
  wire [AW_W-1:0] aw_fifo_out_data;
  wire order_in_ready;

  // Refuse new bursts while quiescing. A client withdraws an unsent address then, since
  // its burst has not started.
  reg cq_check_reg;
  wire aw_open = rst_n && cfg_bus_master_en && !qsc_stop && aw_fifo_in_ready && order_in_ready
      && !cq_check_reg;
  wire aw_rr_valid;
  wire [1:0] aw_rr_grant;
  wire aw_rr_idx;

  wire aw_take;

  smb_rr_pick #(
      .N    (2),
      .IDX_W(1)
  ) u_aw_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        ({c_aw_valid, d_aw_valid}),
      .advance    (aw_take),
      .grant_valid(aw_rr_valid),
      .grant      (aw_rr_grant),
      .grant_idx  (aw_rr_idx)
  );

  // Take a CQ address only into an empty address FIFO
  // It is then at the head in the next cycle, so a message is never queued behind a data
  // write where its vector could close unseen. The CQ client keeps its turn while it waits.
  wire aw_cq_wait = aw_rr_grant[1] && aw_fifo_out_valid;
  assign aw_take = aw_open && aw_rr_valid && !aw_cq_wait;

  // Check a CQ address in the cycle after it is taken
  // smb_cq confirms it by holding c_aw_valid, or withdraws it by dropping c_aw_valid, and a
  // withdrawn address is removed from the head without being shown. No other address is
  // taken in that cycle, so the confirmation is the only entry of the order FIFO.
  always @(posedge clk) begin
    if (!rst_n) begin
      cq_check_reg <= 1'b0;
    end else begin
      cq_check_reg <= aw_take && aw_rr_grant[1];
    end
  end

  wire cq_confirm = cq_check_reg && c_aw_valid;
  wire cq_cancel = cq_check_reg && !c_aw_valid;
  wire order_push = (aw_take && !aw_rr_grant[1]) || cq_confirm;
  assign d_aw_ready = aw_take && aw_rr_grant[0];
  assign c_aw_ready = aw_take && aw_rr_grant[1];

  wire [AW_W-1:0] aw_pick_data = aw_rr_grant[1] ? {c_aw_id, c_aw_addr, c_aw_len} :
                                                  {d_aw_id, d_aw_addr, d_aw_len};

  wire aw_out_ready;
  smb_fifo #(
      .WIDTH(AW_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aw_take),
      .in_ready (aw_fifo_in_ready),
      .in_data  (aw_pick_data),
      .out_valid(aw_fifo_out_valid),
      .out_ready(aw_out_ready),
      .out_data (aw_fifo_out_data),
      .count    (aw_fifo_count)
  );

  reg aw_shown_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_shown_reg <= 1'b0;
    end else begin
      aw_shown_reg <= m_axi_awvalid && !m_axi_awready;
    end
  end

  assign m_axi_awvalid = rst_n && aw_fifo_out_valid && (bme_reg || aw_shown_reg) && !cq_cancel;
  assign aw_out_ready = (m_axi_awvalid && m_axi_awready) || cq_cancel;
  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen} = aw_fifo_out_data;
  assign m_axi_awsize = AXI_SIZE_64;
  assign m_axi_awburst = AXI_BURST_INCR;

  // ---------------------------------------------------------------------
  // W in AW order
  // ---------------------------------------------------------------------

  wire order_out_valid;
  wire order_client;
  wire w_fifo_in_ready;
  wire w_take;
  wire w_pick_last;
  wire w_fifo_out_valid;
  wire [W_W-1:0] w_fifo_out_data;

  smb_fifo #(
      .WIDTH(1),
      .DEPTH(8),
      .PTR_W(3)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (order_push),
      .in_ready (order_in_ready),
      .in_data  (cq_confirm),
      .out_valid(order_out_valid),
      .out_ready(w_take && w_pick_last),
      .out_data (order_client),
      .count    (order_count)
  );

  wire w_slot = rst_n && order_out_valid && w_fifo_in_ready;
  assign d_w_ready = w_slot && (order_client == WCLIENT_D2H);
  assign c_w_ready = w_slot && (order_client == WCLIENT_CQ);

  assign w_take = (d_w_valid && d_w_ready) || (c_w_valid && c_w_ready);
  assign w_pick_last = (order_client == WCLIENT_CQ) ? c_w_last : d_w_last;
  wire [W_W-1:0] w_pick_data = (order_client == WCLIENT_CQ) ? {c_w_data, c_w_strb, c_w_last} :
                                                              {d_w_data, d_w_strb, d_w_last};

  smb_fifo #(
      .WIDTH(W_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (w_take),
      .in_ready (w_fifo_in_ready),
      .in_data  (w_pick_data),
      .out_valid(w_fifo_out_valid),
      .out_ready(m_axi_wready),
      .out_data (w_fifo_out_data),
      .count    (w_fifo_count)
  );

  assign m_axi_wvalid = rst_n && w_fifo_out_valid;
  assign {m_axi_wdata, m_axi_wstrb, m_axi_wlast} = w_fifo_out_data;

  // ---------------------------------------------------------------------
  // B routing
  // ---------------------------------------------------------------------

  reg                  b_valid_reg;
  reg [`SMB_MID_W-1:0] b_id_reg;
  reg [           1:0] b_resp_reg;

  assign m_axi_bready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= m_axi_bvalid;
    end
  end

  always @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id_reg   <= m_axi_bid;
      b_resp_reg <= m_axi_bresp;
    end
  end

  assign b_id = b_id_reg;
  assign b_resp = b_resp_reg;
  assign d_b_valid = rst_n && b_valid_reg && (b_id_reg[4:2] == 3'b100);
  assign c_b_valid = rst_n && b_valid_reg && (b_id_reg == `SMB_ID_CQ);

  // ---------------------------------------------------------------------
  // Outstanding reads and write bursts
  // ---------------------------------------------------------------------

  reg [OUT_W-1:0] reads_out_reg;
  reg [OUT_W-1:0] writes_out_reg;
  wire read_start = |ar_take;
  wire read_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire write_start = order_push;
  wire write_end = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_out_reg  <= {OUT_W{1'b0}};
      writes_out_reg <= {OUT_W{1'b0}};
    end else begin
      case ({
        read_start, read_end
      })
        2'b10:   reads_out_reg <= reads_out_reg + 1'b1;
        2'b01:   reads_out_reg <= reads_out_reg - 1'b1;
        default: reads_out_reg <= reads_out_reg;
      endcase
      case ({
        write_start, write_end
      })
        2'b10:   writes_out_reg <= writes_out_reg + 1'b1;
        2'b01:   writes_out_reg <= writes_out_reg - 1'b1;
        default: writes_out_reg <= writes_out_reg;
      endcase
    end
  end

  // ---------------------------------------------------------------------
  // Buffer-DRAM write addresses
  // ---------------------------------------------------------------------

  wire owner_in_ready;
  wire owner_out_valid;
  wire owner_copy;

  // Select the shown client from a register, so that no input reaches a select line
  // The choice rests on h2d while Copy does not ask, so a lone h2d address passes in the
  // cycle it is offered. Copy waits one cycle for its turn, and the two alternate while
  // both ask. Every valid is gated with rst_n here, as those of m_axi are.
  reg  dram_aw_copy_reg;
  wire dram_aw_open = rst_n && owner_in_ready;

  assign m_dram_awvalid = dram_aw_open && (dram_aw_copy_reg ? cp_dram_awvalid : h2d_dram_awvalid);
  assign m_dram_awid = dram_aw_copy_reg ? cp_dram_awid : h2d_dram_awid;
  assign m_dram_awaddr = dram_aw_copy_reg ? cp_dram_awaddr : h2d_dram_awaddr;
  assign m_dram_awlen = dram_aw_copy_reg ? cp_dram_awlen : h2d_dram_awlen;
  assign m_dram_awsize = dram_aw_copy_reg ? AXI_SIZE_64 : h2d_dram_awsize;
  assign m_dram_awburst = dram_aw_copy_reg ? AXI_BURST_INCR : h2d_dram_awburst;
  assign h2d_dram_awready = dram_aw_open && m_dram_awready && !dram_aw_copy_reg;
  assign cp_dram_awready = dram_aw_open && m_dram_awready && dram_aw_copy_reg;

  // Keep a waiting choice, and pass the turn on after a take
  wire dram_aw_take = m_dram_awvalid && m_dram_awready;
  wire dram_aw_copy_next = dram_aw_copy_reg ? (cp_dram_awvalid && !dram_aw_take) :
      (cp_dram_awvalid && (!h2d_dram_awvalid || dram_aw_take));

  always @(posedge clk) begin
    if (!rst_n) begin
      dram_aw_copy_reg <= 1'b0;
    end else begin
      dram_aw_copy_reg <= dram_aw_copy_next;
    end
  end

  // ---------------------------------------------------------------------
  // Buffer-DRAM write data in address order
  // ---------------------------------------------------------------------

  // Note the owner of each burst whose address is taken
  // A client may offer its data before its address. The data then waits until the burst
  // is at the head, which never stalls the address picks above.
  wire dram_w_take;

  smb_fifo #(
      .WIDTH(1),
      .DEPTH(OWNER_DEPTH),
      .PTR_W(OWNER_PTR_W)
  ) u_owner_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (dram_aw_take),
      .in_ready (owner_in_ready),
      .in_data  (dram_aw_copy_reg),
      .out_valid(owner_out_valid),
      .out_ready(dram_w_take && m_dram_wlast),
      .out_data (owner_copy),
      .count    (owner_count)
  );

  // Pass the beats of the head burst only
  wire dram_w_open = rst_n && owner_out_valid;

  assign m_dram_wvalid = dram_w_open && (owner_copy ? cp_dram_wvalid : h2d_dram_wvalid);
  assign m_dram_wdata = owner_copy ? cp_dram_wdata : h2d_dram_wdata;
  assign m_dram_wstrb = owner_copy ? cp_dram_wstrb : h2d_dram_wstrb;
  assign m_dram_wlast = owner_copy ? cp_dram_wlast : h2d_dram_wlast;
  assign h2d_dram_wready = dram_w_open && m_dram_wready && !owner_copy;
  assign cp_dram_wready = dram_w_open && m_dram_wready && owner_copy;
  assign dram_w_take = m_dram_wvalid && m_dram_wready;

  // Route write responses by ID
  assign m_dram_bready = rst_n;
  assign h2d_dram_bvalid = rst_n && m_dram_bvalid &&
      ((m_dram_bid == `SMB_DID_WRITE) || (m_dram_bid == `SMB_DID_META_WRITE));
  assign cp_dram_bvalid = rst_n && m_dram_bvalid && (m_dram_bid == `SMB_DID_COPY_WRITE);

  // ---------------------------------------------------------------------
  // Buffer-DRAM reads
  // ---------------------------------------------------------------------

  // Select the shown client from a register, resting on d2h as for writes
  reg dram_ar_copy_reg;

  assign m_dram_arvalid = rst_n && (dram_ar_copy_reg ? cp_dram_arvalid : d2h_dram_arvalid);
  assign m_dram_arid = dram_ar_copy_reg ? cp_dram_arid : d2h_dram_arid;
  assign m_dram_araddr = dram_ar_copy_reg ? cp_dram_araddr : d2h_dram_araddr;
  assign m_dram_arlen = dram_ar_copy_reg ? cp_dram_arlen : d2h_dram_arlen;
  assign m_dram_arsize = dram_ar_copy_reg ? AXI_SIZE_64 : d2h_dram_arsize;
  assign m_dram_arburst = dram_ar_copy_reg ? AXI_BURST_INCR : d2h_dram_arburst;
  assign d2h_dram_arready = rst_n && m_dram_arready && !dram_ar_copy_reg;
  assign cp_dram_arready = rst_n && m_dram_arready && dram_ar_copy_reg;

  // Keep a waiting choice, and pass the turn on after a take
  wire dram_ar_take = m_dram_arvalid && m_dram_arready;
  wire dram_ar_copy_next = dram_ar_copy_reg ? (cp_dram_arvalid && !dram_ar_take) :
      (cp_dram_arvalid && (!d2h_dram_arvalid || dram_ar_take));

  always @(posedge clk) begin
    if (!rst_n) begin
      dram_ar_copy_reg <= 1'b0;
    end else begin
      dram_ar_copy_reg <= dram_ar_copy_next;
    end
  end

  // Route read beats by ID, the contexts on IDs 0 to 7
  assign m_dram_rready = rst_n;
  assign d2h_dram_rvalid = rst_n && m_dram_rvalid && !m_dram_rid[3];
  assign cp_dram_rvalid = rst_n && m_dram_rvalid && (m_dram_rid == `SMB_DID_COPY_READ);

  assign idle = (reads_out_reg == {OUT_W{1'b0}}) && (writes_out_reg == {OUT_W{1'b0}}) &&
      !r_valid_reg && !b_valid_reg && !w_fifo_out_valid && !owner_out_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // The one-hot grants and the FIFO flags are used, so indexes and counts stay unread.
  // Room in the address FIFO is reserved when a read is granted.
  wire unused_index = &{
    1'b0,
    rr_idx,
    aw_rr_idx,
    ar_fifo_in_ready,
    aw_fifo_count,
    order_count,
    w_fifo_count,
    owner_count
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
