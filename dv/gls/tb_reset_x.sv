// Reset from unknown state

`timescale 1ns / 100ps
`include "smb_defs.vh"

module tb_reset_x;

  localparam int ResetCycles = 16;
  localparam int SettleCycles = 64;
  localparam int WatchdogCycles = 2_000;
  localparam logic [15:0] CstsAddr = 16'h001C;
  localparam logic [15:0] CtrlStatusAddr = 16'h000C;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  // Run the 400 MHz clock
  always #1.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Host BAR0 port
  logic [`SMB_SID_W-1:0] s_axi_awid = '0;
  logic [`SMB_SADDR_W-1:0] s_axi_awaddr = '0;
  logic [`SMB_LEN_W-1:0] s_axi_awlen = '0;
  logic [2:0] s_axi_awsize = 3'd2;
  logic [1:0] s_axi_awburst = 2'd1;
  logic s_axi_awvalid = 1'b0;
  wire s_axi_awready;
  logic [`SMB_SDATA_W-1:0] s_axi_wdata = '0;
  logic [3:0] s_axi_wstrb = '0;
  logic s_axi_wlast = 1'b0;
  logic s_axi_wvalid = 1'b0;
  wire s_axi_wready;
  wire [`SMB_SID_W-1:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire s_axi_bvalid;
  logic s_axi_bready = 1'b1;
  logic [`SMB_SID_W-1:0] s_axi_arid = '0;
  logic [`SMB_SADDR_W-1:0] s_axi_araddr = '0;
  logic [`SMB_LEN_W-1:0] s_axi_arlen = '0;
  logic [2:0] s_axi_arsize = 3'd2;
  logic [1:0] s_axi_arburst = 2'd1;
  logic s_axi_arvalid = 1'b0;
  wire s_axi_arready;
  wire [`SMB_SID_W-1:0] s_axi_rid;
  wire [`SMB_SDATA_W-1:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_rvalid;
  logic s_axi_rready = 1'b1;

  // Host memory port, idle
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
  wire m_axi_rready;

  // Firmware port
  logic s_apb_psel = 1'b0;
  logic s_apb_penable = 1'b0;
  logic s_apb_pwrite = 1'b0;
  logic [`SMB_PADDR_W-1:0] s_apb_paddr = '0;
  logic [`SMB_PDATA_W-1:0] s_apb_pwdata = '0;
  wire [`SMB_PDATA_W-1:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire fw_irq;

  // Back end and buffer DRAM, idle
  wire m_desc_valid;
  wire [`SMB_DESC_W-1:0] m_desc_data;
  wire s_cpl_ready;
  wire [`SMB_DID_W-1:0] m_dram_awid;
  wire [`SMB_DADDR_W-1:0] m_dram_awaddr;
  wire [`SMB_LEN_W-1:0] m_dram_awlen;
  wire [2:0] m_dram_awsize;
  wire [1:0] m_dram_awburst;
  wire m_dram_awvalid;
  wire [`SMB_DATA_W-1:0] m_dram_wdata;
  wire [`SMB_STRB_W-1:0] m_dram_wstrb;
  wire m_dram_wlast;
  wire m_dram_wvalid;
  wire m_dram_bready;
  wire [`SMB_DID_W-1:0] m_dram_arid;
  wire [`SMB_DADDR_W-1:0] m_dram_araddr;
  wire [`SMB_LEN_W-1:0] m_dram_arlen;
  wire [2:0] m_dram_arsize;
  wire [1:0] m_dram_arburst;
  wire m_dram_arvalid;
  wire m_dram_rready;

  smb_top dut (
      .clk  (clk),
      .rst_n(rst_n),

      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),

      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b0),
      .m_axi_bid    ('0),
      .m_axi_bresp  (2'd0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_rid    ('0),
      .m_axi_rdata  ('0),
      .m_axi_rresp  (2'd0),
      .m_axi_rlast  (1'b0),
      .m_axi_ruser  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),

      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .fw_irq       (fw_irq),

      .cfg_bus_master_en (1'b1),
      .cfg_msix_enable   (1'b1),
      .cfg_msix_func_mask(1'b0),

      .m_desc_valid   (m_desc_valid),
      .m_desc_ready   (1'b1),
      .m_desc_data    (m_desc_data),
      .s_cpl_valid    (1'b0),
      .s_cpl_ready    (s_cpl_ready),
      .s_cpl_data     ('0),
      .be_credit_limit(32'd4096),

      .m_dram_awid   (m_dram_awid),
      .m_dram_awaddr (m_dram_awaddr),
      .m_dram_awlen  (m_dram_awlen),
      .m_dram_awsize (m_dram_awsize),
      .m_dram_awburst(m_dram_awburst),
      .m_dram_awvalid(m_dram_awvalid),
      .m_dram_awready(1'b0),
      .m_dram_wdata  (m_dram_wdata),
      .m_dram_wstrb  (m_dram_wstrb),
      .m_dram_wlast  (m_dram_wlast),
      .m_dram_wvalid (m_dram_wvalid),
      .m_dram_wready (1'b0),
      .m_dram_bid    ('0),
      .m_dram_bresp  (2'd0),
      .m_dram_bvalid (1'b0),
      .m_dram_bready (m_dram_bready),
      .m_dram_arid   (m_dram_arid),
      .m_dram_araddr (m_dram_araddr),
      .m_dram_arlen  (m_dram_arlen),
      .m_dram_arsize (m_dram_arsize),
      .m_dram_arburst(m_dram_arburst),
      .m_dram_arvalid(m_dram_arvalid),
      .m_dram_arready(1'b0),
      .m_dram_rid    ('0),
      .m_dram_rdata  ('0),
      .m_dram_rresp  (2'd0),
      .m_dram_rlast  (1'b0),
      .m_dram_rvalid (1'b0),
      .m_dram_rready (m_dram_rready)
  );

  // Gather the control outputs
  wire [18:0] controls = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_apb_pready,
    fw_irq,
    m_desc_valid,
    s_cpl_ready,
    m_dram_awvalid,
    m_dram_wvalid,
    m_dram_bready,
    m_dram_arvalid,
    m_dram_rready
  };
  localparam string ControlNames[19] = '{
      "s_axi_awready",
      "s_axi_wready",
      "s_axi_bvalid",
      "s_axi_arready",
      "s_axi_rvalid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "s_apb_pready",
      "fw_irq",
      "m_desc_valid",
      "s_cpl_ready",
      "m_dram_awvalid",
      "m_dram_wvalid",
      "m_dram_bready",
      "m_dram_arvalid",
      "m_dram_rready"
  };

  // Report every unknown control output
  task automatic check_controls(input string when);
    for (int index = 0; index < 19; index++) begin
      if ($isunknown(controls[18-index])) begin
        $error("%s: %s is unknown at cycle %0d", when, ControlNames[index], cycle);
        errors++;
      end
    end
  endtask

  // Read a register over BAR0
  task automatic read_bar(input logic [15:0] address, output logic [31:0] data);
    @(negedge clk);
    s_axi_rready  = 1'b0;
    s_axi_araddr  = address;
    s_axi_arvalid = 1'b1;
    do @(posedge clk); while (s_axi_arready !== 1'b1);
    @(negedge clk);
    s_axi_arvalid = 1'b0;
    s_axi_rready  = 1'b1;
    while (s_axi_rvalid !== 1'b1) @(negedge clk);
    data = s_axi_rdata;
    @(negedge clk);
  endtask

  // Read a register over the firmware port
  task automatic read_apb(input logic [15:0] address, output logic [31:0] data);
    @(negedge clk);
    s_apb_paddr = address;
    s_apb_psel  = 1'b1;
    @(negedge clk);
    s_apb_penable = 1'b1;
    do @(posedge clk); while (s_apb_pready !== 1'b1);
    data = s_apb_prdata;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  // Stop a hung handshake
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // Leave reset and check the controls and the status registers
  initial begin
    logic [31:0] csts;
    logic [31:0] ctrl_status;

    $display("reset_x: holding reset for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    check_controls("in reset");
    rst_n = 1'b1;

    $display("reset_x: checking the controls for %0d cycles after reset", SettleCycles);
    repeat (SettleCycles) begin
      @(negedge clk);
      check_controls("after reset");
    end

    // A CSTS of 0 is its reset value: not ready, no fatal status, no shutdown
    read_bar(CstsAddr, csts);
    $display("reset_x: CSTS reads %h", csts);
    if (csts !== 32'd0) begin
      $error("CSTS reads %h after reset, expected 0", csts);
      errors++;
    end
    read_apb(CtrlStatusAddr, ctrl_status);
    $display("reset_x: CTRL_STATUS reads %h", ctrl_status);
    if (ctrl_status !== 32'd0) begin
      $error("CTRL_STATUS reads %h after reset, expected 0", ctrl_status);
      errors++;
    end
    check_controls("after the reads");

    if (errors == 0) begin
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("0 passed, 1 failed");
      $fatal(1, "reset_x: %0d errors", errors);
    end
  end

endmodule
