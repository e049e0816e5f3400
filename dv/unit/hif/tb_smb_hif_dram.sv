// Host port buffer-DRAM arbitration testbench

`timescale 1ns / 1ps
`include "smb_defs.vh"

module tb_smb_hif_dram;

  localparam int WatchdogCycles = 400_000;
  localparam int StallCycles = 5_000;

  // Clients as the bench numbers them
  localparam int H2D = 0;
  localparam int COPY_WRITE = 1;
  localparam int D2H = 2;
  localparam int COPY_READ = 3;
  localparam int NCLIENT = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // Host read clients
  logic f_ar_valid = 1'b0;
  wire f_ar_ready;
  wire f_r_valid;
  logic l_ar_valid = 1'b0;
  wire l_ar_ready;
  wire l_r_valid;
  logic h_ar_valid = 1'b0;
  wire h_ar_ready;
  logic [`SMB_MID_W-1:0] h_ar_id = '0;
  logic [`SMB_HADDR_W-1:0] h_ar_addr = '0;
  logic [`SMB_LEN_W-1:0] h_ar_len = '0;
  wire h_r_valid;
  logic k_ar_valid = 1'b0;
  wire k_ar_ready;
  logic [`SMB_HADDR_W-1:0] k_ar_addr = '0;
  logic [`SMB_LEN_W-1:0] k_ar_len = '0;
  wire k_r_valid;
  wire [`SMB_MID_W-1:0] r_id;
  wire [`SMB_DATA_W-1:0] r_data;
  wire r_last;
  wire [1:0] r_resp;
  wire r_poison;
  wire d_aw_ready;
  wire d_w_ready;
  wire d_b_valid;
  wire c_aw_ready;
  wire c_w_ready;
  wire c_b_valid;
  wire [`SMB_MID_W-1:0] b_id;
  wire [1:0] b_resp;

  // Host port
  wire [`SMB_MID_W-1:0] m_axi_awid;
  wire [`SMB_HADDR_W-1:0] m_axi_awaddr;
  wire [`SMB_LEN_W-1:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awvalid;
  wire [`SMB_DATA_W-1:0] m_axi_wdata;
  wire [`SMB_STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [`SMB_MID_W-1:0] m_axi_arid;
  wire [`SMB_HADDR_W-1:0] m_axi_araddr;
  wire [`SMB_LEN_W-1:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [`SMB_MID_W-1:0] m_axi_rid = '0;
  logic [`SMB_DATA_W-1:0] m_axi_rdata = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  wire m_axi_rready;

  // Buffer-DRAM clients
  logic h2d_dram_awvalid = 1'b0;
  wire h2d_dram_awready;
  logic [`SMB_DID_W-1:0] h2d_dram_awid = '0;
  logic [`SMB_DADDR_W-1:0] h2d_dram_awaddr = '0;
  logic [`SMB_LEN_W-1:0] h2d_dram_awlen = '0;
  logic h2d_dram_wvalid = 1'b0;
  wire h2d_dram_wready;
  logic [`SMB_DATA_W-1:0] h2d_dram_wdata = '0;
  logic [`SMB_STRB_W-1:0] h2d_dram_wstrb = '0;
  logic h2d_dram_wlast = 1'b0;
  wire h2d_dram_bvalid;
  logic d2h_dram_arvalid = 1'b0;
  wire d2h_dram_arready;
  logic [`SMB_DID_W-1:0] d2h_dram_arid = '0;
  logic [`SMB_DADDR_W-1:0] d2h_dram_araddr = '0;
  logic [`SMB_LEN_W-1:0] d2h_dram_arlen = '0;
  wire d2h_dram_rvalid;
  logic cp_dram_arvalid = 1'b0;
  wire cp_dram_arready;
  logic [`SMB_DADDR_W-1:0] cp_dram_araddr = '0;
  logic [`SMB_LEN_W-1:0] cp_dram_arlen = '0;
  wire cp_dram_rvalid;
  logic cp_dram_awvalid = 1'b0;
  wire cp_dram_awready;
  logic [`SMB_DADDR_W-1:0] cp_dram_awaddr = '0;
  logic [`SMB_LEN_W-1:0] cp_dram_awlen = '0;
  logic cp_dram_wvalid = 1'b0;
  wire cp_dram_wready;
  logic [`SMB_DATA_W-1:0] cp_dram_wdata = '0;
  logic [`SMB_STRB_W-1:0] cp_dram_wstrb = '0;
  logic cp_dram_wlast = 1'b0;
  wire cp_dram_bvalid;

  // Buffer DRAM
  wire [`SMB_DID_W-1:0] m_dram_awid;
  wire [`SMB_DADDR_W-1:0] m_dram_awaddr;
  wire [`SMB_LEN_W-1:0] m_dram_awlen;
  wire [2:0] m_dram_awsize;
  wire [1:0] m_dram_awburst;
  wire m_dram_awvalid;
  logic m_dram_awready = 1'b0;
  wire [`SMB_DATA_W-1:0] m_dram_wdata;
  wire [`SMB_STRB_W-1:0] m_dram_wstrb;
  wire m_dram_wlast;
  wire m_dram_wvalid;
  logic m_dram_wready = 1'b0;
  logic [`SMB_DID_W-1:0] m_dram_bid = '0;
  logic m_dram_bvalid = 1'b0;
  wire m_dram_bready;
  wire [`SMB_DID_W-1:0] m_dram_arid;
  wire [`SMB_DADDR_W-1:0] m_dram_araddr;
  wire [`SMB_LEN_W-1:0] m_dram_arlen;
  wire [2:0] m_dram_arsize;
  wire [1:0] m_dram_arburst;
  wire m_dram_arvalid;
  logic m_dram_arready = 1'b0;
  logic [`SMB_DID_W-1:0] m_dram_rid = '0;
  logic [`SMB_DATA_W-1:0] m_dram_rdata = '0;
  logic m_dram_rlast = 1'b0;
  logic m_dram_rvalid = 1'b0;
  wire m_dram_rready;
  wire idle;

  smb_hif dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .qsc_stop         (1'b0),
      .cfg_bus_master_en(1'b1),
      .pace_depth       (16'd32),
      .f_ar_valid       (f_ar_valid),
      .f_ar_ready       (f_ar_ready),
      .f_ar_id          (`SMB_ID_FETCH0),
      .f_ar_addr        ('0),
      .f_ar_len         ('0),
      .f_ar_urgent      (1'b0),
      .f_r_valid        (f_r_valid),
      .l_ar_valid       (l_ar_valid),
      .l_ar_ready       (l_ar_ready),
      .l_ar_id          (`SMB_ID_LIST),
      .l_ar_addr        ('0),
      .l_ar_len         ('0),
      .l_r_valid        (l_r_valid),
      .h_ar_valid       (h_ar_valid),
      .h_ar_ready       (h_ar_ready),
      .h_ar_id          (h_ar_id),
      .h_ar_addr        (h_ar_addr),
      .h_ar_len         (h_ar_len),
      .h_r_valid        (h_r_valid),
      .k_ar_valid       (k_ar_valid),
      .k_ar_ready       (k_ar_ready),
      .k_ar_id          (`SMB_ID_COPY),
      .k_ar_addr        (k_ar_addr),
      .k_ar_len         (k_ar_len),
      .k_r_valid        (k_r_valid),
      .r_id             (r_id),
      .r_data           (r_data),
      .r_last           (r_last),
      .r_resp           (r_resp),
      .r_poison         (r_poison),
      .d_aw_valid       (1'b0),
      .d_aw_ready       (d_aw_ready),
      .d_aw_id          ('0),
      .d_aw_addr        ('0),
      .d_aw_len         ('0),
      .d_w_valid        (1'b0),
      .d_w_ready        (d_w_ready),
      .d_w_data         ('0),
      .d_w_strb         ('0),
      .d_w_last         (1'b0),
      .d_b_valid        (d_b_valid),
      .c_aw_valid       (1'b0),
      .c_aw_ready       (c_aw_ready),
      .c_aw_id          ('0),
      .c_aw_addr        ('0),
      .c_aw_len         ('0),
      .c_w_valid        (1'b0),
      .c_w_ready        (c_w_ready),
      .c_w_data         ('0),
      .c_w_strb         ('0),
      .c_w_last         (1'b0),
      .c_b_valid        (c_b_valid),
      .b_id             (b_id),
      .b_resp           (b_resp),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (1'b1),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (1'b1),
      .m_axi_bid        ('0),
      .m_axi_bresp      (2'b00),
      .m_axi_bvalid     (1'b0),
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
      .m_axi_rresp      (2'b00),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_ruser      (1'b0),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .h2d_dram_awvalid (h2d_dram_awvalid),
      .h2d_dram_awready (h2d_dram_awready),
      .h2d_dram_awid    (h2d_dram_awid),
      .h2d_dram_awaddr  (h2d_dram_awaddr),
      .h2d_dram_awlen   (h2d_dram_awlen),
      .h2d_dram_awsize  (3'd6),
      .h2d_dram_awburst (2'b01),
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
      .d2h_dram_arsize  (3'd6),
      .d2h_dram_arburst (2'b01),
      .d2h_dram_rvalid  (d2h_dram_rvalid),
      .cp_dram_arvalid  (cp_dram_arvalid),
      .cp_dram_arready  (cp_dram_arready),
      .cp_dram_arid     (`SMB_DID_COPY_READ),
      .cp_dram_araddr   (cp_dram_araddr),
      .cp_dram_arlen    (cp_dram_arlen),
      .cp_dram_rvalid   (cp_dram_rvalid),
      .cp_dram_awvalid  (cp_dram_awvalid),
      .cp_dram_awready  (cp_dram_awready),
      .cp_dram_awid     (`SMB_DID_COPY_WRITE),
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
      .idle             (idle)
  );

  // One burst as its client issues it
  typedef struct {
    int client;
    int serial;
    logic [`SMB_DID_W-1:0] id;
    logic [`SMB_DADDR_W-1:0] addr;
    int len;
  } burst_t;

  int passed = 0;
  int failed = 0;
  longint now = 0;
  longint last_progress = 0;

  // Stamp each beat with its client, burst and beat number
  function automatic logic [`SMB_DATA_W-1:0] beat_data(int client, int serial, int beat);
    logic [`SMB_DATA_W-1:0] value;
    for (int k = 0; k < `SMB_DATA_W / 32; k++) value[32*k+:32] = $urandom;
    value[31:0] = {8'(client), 16'(serial), 8'(beat)};
    return value;
  endfunction

  function automatic logic [`SMB_STRB_W-1:0] beat_strb(int client, int serial, int beat);
    return {32'(serial * 131 + beat), 24'(client * 977 + serial), 8'hFF};
  endfunction

  // Leave the bytes outside the strobes unknown, as a tuple beat of the real clients does
  bit unknown_fill = 1'b0;

  function automatic logic [`SMB_DATA_W-1:0] fill_data(logic [`SMB_DATA_W-1:0] data,
                                                       logic [`SMB_STRB_W-1:0] strb);
    for (int k = 0; k < `SMB_STRB_W; k++) begin
      if (unknown_fill && !strb[k]) data[8*k+:8] = 8'hxx;
    end
    return data;
  endfunction

  function automatic logic [`SMB_DADDR_W-1:0] draw_addr(int len);
    logic [`SMB_DADDR_W-1:0] addr = {8'h20, $urandom};
    addr[5:0]  = 6'd0;
    addr[11:6] = 6'($urandom_range(0, 63 - len));
    return addr;
  endfunction

  function automatic void fail(string what);
    $error("%s", what);
    failed++;
  endfunction

  // Bursts planned and expected per client
  burst_t plan[NCLIENT][$];
  burst_t shown[NCLIENT][$];
  burst_t answer[NCLIENT][$];
  int done_bursts[NCLIENT] = '{0, 0, 0, 0};
  int issued[NCLIENT] = '{0, 0, 0, 0};

  function automatic void add_burst(int client, int max_len);
    burst_t b;
    b.client = client;
    b.serial = issued[client];
    b.len = $urandom_range(0, max_len);
    b.addr = draw_addr(b.len);
    case (client)
      H2D: b.id = 4'($urandom_range(0, 1));
      COPY_WRITE: b.id = `SMB_DID_COPY_WRITE;
      D2H: b.id = 4'($urandom_range(0, 7));
      default: b.id = `SMB_DID_COPY_READ;
    endcase
    issued[client]++;
    plan[client].push_back(b);
  endfunction

  // Client pacing, in percent per cycle
  int h2d_gap_pct = 30;
  int cp_gap_pct = 30;
  int read_gap_pct = 30;
  int cp_aw_late_pct = 0;

  // Host-to-device writer: data only after its address, as the real unit sends it
  burst_t h2d_w_q[$];
  burst_t h2d_aw;
  int h2d_beat = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (h2d_dram_awvalid && h2d_dram_awready) begin
        h2d_w_q.push_back(h2d_aw);
        h2d_dram_awvalid <= 1'b0;
      end
      if (h2d_dram_wvalid && h2d_dram_wready) begin
        h2d_dram_wvalid <= 1'b0;
        if (h2d_beat == h2d_w_q[0].len) begin
          void'(h2d_w_q.pop_front());
          h2d_beat = 0;
        end else begin
          h2d_beat++;
        end
      end
      if ((!h2d_dram_awvalid || h2d_dram_awready) && plan[H2D].size() != 0 &&
          h2d_w_q.size() < 6 && $urandom_range(
              0, 99
          ) >= h2d_gap_pct) begin
        automatic burst_t b = plan[H2D].pop_front();
        shown[H2D].push_back(b);
        h2d_aw = b;
        h2d_dram_awvalid <= 1'b1;
        h2d_dram_awid    <= b.id;
        h2d_dram_awaddr  <= b.addr;
        h2d_dram_awlen   <= 8'(b.len);
      end
      if ((!h2d_dram_wvalid || h2d_dram_wready) && h2d_w_q.size() != 0 && $urandom_range(
              0, 99
          ) >= h2d_gap_pct) begin
        automatic logic [`SMB_STRB_W-1:0] strb = beat_strb(H2D, h2d_w_q[0].serial, h2d_beat);
        h2d_dram_wvalid <= 1'b1;
        h2d_dram_wdata  <= fill_data(beat_data(H2D, h2d_w_q[0].serial, h2d_beat), strb);
        h2d_dram_wstrb  <= strb;
        h2d_dram_wlast  <= (h2d_beat == h2d_w_q[0].len);
      end
    end
  end

  // Copy writer: data may lead its address by a whole burst or more
  burst_t cp_aw_q[$];
  burst_t cp_w_q[$];
  int cp_beat = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cp_dram_awvalid && cp_dram_awready) cp_dram_awvalid <= 1'b0;
      if (cp_dram_wvalid && cp_dram_wready) begin
        cp_dram_wvalid <= 1'b0;
        if (cp_beat == cp_w_q[0].len) begin
          void'(cp_w_q.pop_front());
          cp_beat = 0;
        end else begin
          cp_beat++;
        end
      end
      if (plan[COPY_WRITE].size() != 0 && cp_aw_q.size() + cp_w_q.size() < 8) begin
        automatic burst_t b = plan[COPY_WRITE].pop_front();
        cp_aw_q.push_back(b);
        cp_w_q.push_back(b);
      end
      if ((!cp_dram_awvalid || cp_dram_awready) && cp_aw_q.size() != 0 && $urandom_range(
              0, 99
          ) >= cp_gap_pct &&
              !(cp_w_q.size() != 0 && cp_w_q[0].serial == cp_aw_q[0].serial && $urandom_range(
              0, 99
          ) < cp_aw_late_pct)) begin
        automatic burst_t b = cp_aw_q.pop_front();
        shown[COPY_WRITE].push_back(b);
        cp_dram_awvalid <= 1'b1;
        cp_dram_awaddr  <= b.addr;
        cp_dram_awlen   <= 8'(b.len);
      end
      if ((!cp_dram_wvalid || cp_dram_wready) && cp_w_q.size() != 0 && $urandom_range(
              0, 99
          ) >= cp_gap_pct) begin
        automatic logic [`SMB_STRB_W-1:0] strb = beat_strb(COPY_WRITE, cp_w_q[0].serial, cp_beat);
        cp_dram_wvalid <= 1'b1;
        cp_dram_wdata  <= fill_data(beat_data(COPY_WRITE, cp_w_q[0].serial, cp_beat), strb);
        cp_dram_wstrb  <= strb;
        cp_dram_wlast  <= (cp_beat == cp_w_q[0].len);
      end
    end
  end

  // Readers: an address is held until taken
  always @(posedge clk) begin
    if (rst_n) begin
      if (d2h_dram_arvalid && d2h_dram_arready) d2h_dram_arvalid <= 1'b0;
      if (cp_dram_arvalid && cp_dram_arready) cp_dram_arvalid <= 1'b0;
      if ((!d2h_dram_arvalid || d2h_dram_arready) && plan[D2H].size() != 0 && $urandom_range(
              0, 99
          ) >= read_gap_pct) begin
        automatic burst_t b = plan[D2H].pop_front();
        shown[D2H].push_back(b);
        d2h_dram_arvalid <= 1'b1;
        d2h_dram_arid    <= b.id;
        d2h_dram_araddr  <= b.addr;
        d2h_dram_arlen   <= 8'(b.len);
      end
      if ((!cp_dram_arvalid || cp_dram_arready) && plan[COPY_READ].size() != 0 && $urandom_range(
              0, 99
          ) >= read_gap_pct) begin
        automatic burst_t b = plan[COPY_READ].pop_front();
        shown[COPY_READ].push_back(b);
        cp_dram_arvalid <= 1'b1;
        cp_dram_araddr  <= b.addr;
        cp_dram_arlen   <= 8'(b.len);
      end
    end
  end

  // DRAM model: addresses in order, data of the head burst, in-order responses
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int ar_ready_pct = 70;
  burst_t dram_w_q[$];
  burst_t dram_r_q[$];
  longint b_due[$];
  logic [`SMB_DID_W-1:0] b_ids[$];
  int dram_beat = 0;
  int read_beat = 0;
  longint read_due = 0;
  longint w_beats = 0;

  function automatic int client_of_write(logic [`SMB_DID_W-1:0] id);
    return (id == `SMB_DID_COPY_WRITE) ? COPY_WRITE : H2D;
  endfunction

  function automatic int client_of_read(logic [`SMB_DID_W-1:0] id);
    return (id == `SMB_DID_COPY_READ) ? COPY_READ : D2H;
  endfunction

  // Match an address taken on m_dram with the oldest one its client showed
  function automatic burst_t match_address(int client, logic [`SMB_DID_W-1:0] id,
                                           logic [`SMB_DADDR_W-1:0] addr, int len);
    burst_t b;
    if (shown[client].size() == 0) begin
      fail($sformatf("client %0d: address %h taken that it never showed", client, addr));
      b.client = -1;
      return b;
    end
    b = shown[client].pop_front();
    if (b.id !== id || b.addr !== addr || b.len != len)
      fail($sformatf(
           "client %0d burst %0d: taken as ID %0d at %h, %0d beats, shown as %0d %h %0d",
           client,
           b.serial,
           id,
           addr,
           len + 1,
           b.id,
           b.addr,
           b.len + 1
           ));
    answer[client].push_back(b);
    return b;
  endfunction

  always @(posedge clk) begin
    now <= now + 1;
    m_dram_bvalid <= 1'b0;
    m_dram_rvalid <= 1'b0;
    if (!rst_n) begin
      m_dram_awready <= 1'b0;
      m_dram_wready  <= 1'b0;
      m_dram_arready <= 1'b0;
    end else begin
      if (m_dram_awvalid && m_dram_awready) begin
        automatic
        burst_t
        b = match_address(
            client_of_write(m_dram_awid), m_dram_awid, m_dram_awaddr, int'(m_dram_awlen)
        );
        if (m_dram_awsize !== 3'd6 || m_dram_awburst !== 2'b01)
          fail($sformatf("write burst of size %0d and type %0d", m_dram_awsize, m_dram_awburst));
        if (b.client >= 0) dram_w_q.push_back(b);
        last_progress = now;
      end
      if (m_dram_wvalid && m_dram_wready) begin
        w_beats++;
        if (dram_w_q.size() == 0) begin
          fail("write beat before any address");
        end else begin
          automatic burst_t b = dram_w_q[0];
          automatic logic [`SMB_DATA_W-1:0] want = beat_data(b.client, b.serial, dram_beat);
          if (m_dram_wdata[31:0] !== want[31:0] || m_dram_wstrb !== beat_strb(
                  b.client, b.serial, dram_beat
              ) || m_dram_wlast !== (dram_beat == b.len))
            fail($sformatf(
                 "write beat %0d of client %0d burst %0d: stamp %h last %b, expected %h %b",
                 dram_beat,
                 b.client,
                 b.serial,
                 m_dram_wdata[31:0],
                 m_dram_wlast,
                 want[31:0],
                 dram_beat == b.len
                 ));
          if (dram_beat == b.len) begin
            void'(dram_w_q.pop_front());
            dram_beat = 0;
            b_due.push_back(now + $urandom_range(1, 20));
            b_ids.push_back(b.id);
          end else begin
            dram_beat++;
          end
        end
        last_progress = now;
      end
      if (m_dram_arvalid && m_dram_arready) begin
        automatic
        burst_t
        b = match_address(
            client_of_read(m_dram_arid), m_dram_arid, m_dram_araddr, int'(m_dram_arlen)
        );
        if (m_dram_arsize !== 3'd6 || m_dram_arburst !== 2'b01)
          fail($sformatf("read burst of size %0d and type %0d", m_dram_arsize, m_dram_arburst));
        if (b.client >= 0) dram_r_q.push_back(b);
        if (dram_r_q.size() == 1) read_due = now + $urandom_range(2, 12);
        last_progress = now;
      end

      // Answer writes and reads
      if (b_due.size() != 0 && b_due[0] <= now) begin
        void'(b_due.pop_front());
        m_dram_bvalid <= 1'b1;
        m_dram_bid    <= b_ids.pop_front();
      end
      if (dram_r_q.size() != 0 && read_due <= now && $urandom_range(0, 3) != 0) begin
        automatic burst_t b = dram_r_q[0];
        m_dram_rvalid <= 1'b1;
        m_dram_rid    <= b.id;
        m_dram_rdata  <= beat_data(b.client, b.serial, read_beat);
        m_dram_rlast  <= (read_beat == b.len);
        if (read_beat == b.len) begin
          void'(dram_r_q.pop_front());
          read_beat = 0;
          read_due  = now + $urandom_range(1, 12);
        end else begin
          read_beat++;
        end
      end

      m_dram_awready <= ($urandom_range(0, 99) < aw_ready_pct);
      m_dram_wready  <= ($urandom_range(0, 99) < w_ready_pct);
      m_dram_arready <= ($urandom_range(0, 99) < ar_ready_pct);
    end
  end

  // Responses as each client sees them
  int read_seen[NCLIENT] = '{0, 0, 0, 0};

  task automatic client_response(int client);
    if (answer[client].size() == 0) begin
      fail($sformatf("client %0d: response with nothing outstanding", client));
      return;
    end
    done_bursts[client]++;
    void'(answer[client].pop_front());
    last_progress = now;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (h2d_dram_bvalid) begin
        if (answer[H2D].size() != 0 && answer[H2D][0].id !== m_dram_bid)
          fail($sformatf("write response ID %0d, expected %0d", m_dram_bid, answer[H2D][0].id));
        client_response(H2D);
      end
      if (cp_dram_bvalid) client_response(COPY_WRITE);
      if (m_dram_bvalid && !h2d_dram_bvalid && !cp_dram_bvalid)
        fail($sformatf("write response ID %0d reached no client", m_dram_bid));
      if (h2d_dram_bvalid && cp_dram_bvalid) fail("write response reached both clients");

      foreach (read_seen[client]) begin
        automatic
        bit
        hit = (client == D2H) ? d2h_dram_rvalid : (client == COPY_READ) ? cp_dram_rvalid : 1'b0;
        if (hit) begin
          if (answer[client].size() == 0) begin
            fail($sformatf("client %0d: read beat with nothing outstanding", client));
          end else begin
            automatic burst_t b = answer[client][0];
            automatic logic [`SMB_DATA_W-1:0] want = beat_data(client, b.serial, read_seen[client]);
            if (m_dram_rid !== b.id || m_dram_rdata[31:0] !== want[31:0])
              fail($sformatf(
                   "client %0d read beat: ID %0d stamp %h, expected %0d %h",
                   client,
                   m_dram_rid,
                   m_dram_rdata[31:0],
                   b.id,
                   want[31:0]
                   ));
            if (read_seen[client] == b.len) begin
              read_seen[client] = 0;
              client_response(client);
            end else begin
              read_seen[client]++;
            end
          end
        end
      end
      if (m_dram_rvalid && !d2h_dram_rvalid && !cp_dram_rvalid)
        fail($sformatf("read beat ID %0d reached no client", m_dram_rid));
      if (d2h_dram_rvalid && cp_dram_rvalid) fail("read beat reached both clients");
    end
  end

  // Host reads of the Copy and of a stream, answered in order
  int host_reads[2] = '{0, 0};
  int host_beats_due[2] = '{0, 0};
  int host_beats_seen[2] = '{0, 0};
  typedef struct {
    logic [`SMB_MID_W-1:0] id;
    int len;
  } host_read_t;
  host_read_t host_q[$];
  int host_beat = 0;

  always @(posedge clk) begin
    m_axi_rvalid <= 1'b0;
    if (rst_n) begin
      if (k_ar_valid && k_ar_ready) k_ar_valid <= 1'b0;
      if (h_ar_valid && h_ar_ready) h_ar_valid <= 1'b0;
      if ((!k_ar_valid || k_ar_ready) && host_reads[0] != 0 && $urandom_range(0, 3) == 0) begin
        host_reads[0]--;
        k_ar_valid <= 1'b1;
        k_ar_addr  <= {$urandom, $urandom} & ~64'h3F;
        k_ar_len   <= 8'($urandom_range(0, 7));
      end
      if ((!h_ar_valid || h_ar_ready) && host_reads[1] != 0 && $urandom_range(0, 3) == 0) begin
        host_reads[1]--;
        h_ar_valid <= 1'b1;
        h_ar_id    <= 5'($urandom_range(8, 15));
        h_ar_addr  <= {$urandom, $urandom} & ~64'h3F;
        h_ar_len   <= 8'($urandom_range(0, 7));
      end
      if (m_axi_arvalid && m_axi_arready) begin
        automatic host_read_t item;
        item.id  = m_axi_arid;
        item.len = int'(m_axi_arlen);
        host_q.push_back(item);
        host_beats_due[(m_axi_arid==`SMB_ID_COPY)?0 : 1] += item.len + 1;
      end
      if (host_q.size() != 0 && $urandom_range(0, 1) == 0) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid    <= host_q[0].id;
        m_axi_rdata  <= {16{$urandom}};
        m_axi_rlast  <= (host_beat == host_q[0].len);
        if (host_beat == host_q[0].len) begin
          void'(host_q.pop_front());
          host_beat = 0;
        end else begin
          host_beat++;
        end
      end
      if (k_r_valid) begin
        host_beats_seen[0]++;
        if (r_id !== `SMB_ID_COPY) fail($sformatf("Copy read beat with ID %0d", r_id));
      end
      if (h_r_valid) host_beats_seen[1]++;
      if (k_r_valid && h_r_valid) fail("host read beat reached two clients");
      m_axi_arready <= ($urandom_range(0, 99) < 80);
    end
  end

  // Stop a hung run
  always @(posedge clk) begin
    if (now > WatchdogCycles) $fatal(1, "watchdog: run longer than %0d cycles", WatchdogCycles);
    if (rst_n && now - last_progress > StallCycles)
      $fatal(1, "watchdog: no DRAM progress for %0d cycles", StallCycles);
  end

  function automatic bit all_done();
    for (int c = 0; c < NCLIENT; c++) begin
      if (done_bursts[c] != issued[c]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_done();
    last_progress = now;
    while (!all_done()) @(posedge clk);
    repeat (30) @(posedge clk);
  endtask

  // Run one mix of bursts and check that every client got all of its answers
  task automatic run_mix(string name, int h2d_count, int cp_write_count, int d2h_count,
                         int cp_read_count, int max_len);
    int start_done[NCLIENT];
    foreach (start_done[c]) start_done[c] = done_bursts[c];
    for (int n = 0; n < h2d_count; n++) add_burst(H2D, max_len);
    for (int n = 0; n < cp_write_count; n++) add_burst(COPY_WRITE, (max_len > 0) ? 1 : 0);
    for (int n = 0; n < d2h_count; n++) add_burst(D2H, 63);
    for (int n = 0; n < cp_read_count; n++) add_burst(COPY_READ, 63);
    wait_done();
    foreach (start_done[c]) begin
      if (shown[c].size() != 0 || answer[c].size() != 0)
        fail($sformatf("%s: client %0d has bursts left over", name, c));
    end
    if (failed == 0) passed++;
    $display("  %s: %0d, %0d, %0d and %0d bursts done by cycle %0d", name,
             done_bursts[H2D] - start_done[H2D], done_bursts[COPY_WRITE] - start_done[COPY_WRITE],
             done_bursts[D2H] - start_done[D2H], done_bursts[COPY_READ] - start_done[COPY_READ],
             now);
  endtask

  // Count write beats over back-to-back host-to-device bursts into a DRAM that is always ready
  task automatic h2d_rate();
    longint start_beats;
    longint first;
    longint beats;
    h2d_gap_pct  = 0;
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    repeat (4) @(posedge clk);
    for (int n = 0; n < 200; n++) begin
      burst_t b;
      b.client = H2D;
      b.serial = issued[H2D];
      b.len = 15;
      b.addr = draw_addr(15);
      b.id = `SMB_DID_WRITE;
      issued[H2D]++;
      plan[H2D].push_back(b);
    end
    while (!m_dram_wvalid) @(posedge clk);
    first = now;
    start_beats = w_beats;
    while (plan[H2D].size() != 0 || h2d_w_q.size() != 0) @(posedge clk);
    beats = w_beats - start_beats;
    $display("  %0d write beats in %0d cycles", beats, now - first);
    if (now - first > beats + 2) fail("host-to-device writes lost cycles with Copy idle");
    else passed++;
    wait_done();
    h2d_gap_pct  = 30;
    aw_ready_pct = 70;
    w_ready_pct  = 70;
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("mixed traffic");
    run_mix("short bursts", 300, 300, 200, 200, 3);
    run_mix("long bursts", 200, 100, 150, 150, 15);
    $display("  %0d passed, %0d failed", passed, failed);

    $display("Copy data ahead of its addresses");
    cp_aw_late_pct = 90;
    run_mix("late addresses", 200, 300, 50, 50, 7);
    cp_aw_late_pct = 0;
    $display("  %0d passed, %0d failed", passed, failed);

    $display("slow DRAM");
    aw_ready_pct = 20;
    w_ready_pct  = 25;
    ar_ready_pct = 20;
    run_mix("slow ready", 150, 150, 100, 100, 15);
    aw_ready_pct = 70;
    w_ready_pct  = 70;
    ar_ready_pct = 70;
    $display("  %0d passed, %0d failed", passed, failed);

    $display("busy clients into a ready DRAM");
    h2d_gap_pct  = 0;
    cp_gap_pct   = 0;
    read_gap_pct = 0;
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    ar_ready_pct = 100;
    run_mix("no gaps", 200, 200, 200, 200, 15);
    h2d_gap_pct  = 30;
    cp_gap_pct   = 30;
    read_gap_pct = 30;
    aw_ready_pct = 70;
    w_ready_pct  = 70;
    ar_ready_pct = 70;
    $display("  %0d passed, %0d failed", passed, failed);

    $display("unknown bytes outside the strobes");
    unknown_fill = 1'b1;
    run_mix("unknown fill", 100, 100, 20, 20, 7);
    unknown_fill = 1'b0;
    $display("  %0d passed, %0d failed", passed, failed);

    $display("host-to-device rate with Copy idle");
    h2d_rate();
    $display("  %0d passed, %0d failed", passed, failed);

    $display("host reads of a Copy and a stream");
    host_reads = '{100, 100};
    while (host_reads[0] != 0 || host_reads[1] != 0 || k_ar_valid || h_ar_valid ||
           host_q.size() != 0 || m_axi_rvalid)
    @(posedge clk);
    repeat (4) @(posedge clk);
    $display("  %0d and %0d beats seen, %0d and %0d returned", host_beats_seen[0],
             host_beats_seen[1], host_beats_due[0], host_beats_due[1]);
    if (host_beats_seen[0] != host_beats_due[0] || host_beats_seen[1] != host_beats_due[1] ||
        host_beats_due[0] == 0)
      fail("host read beats did not reach their clients");
    else passed++;
    $display("  %0d passed, %0d failed", passed, failed);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "smb_hif DRAM test failed");
    $finish;
  end

endmodule
