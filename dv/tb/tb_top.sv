// Top-level testbench

`timescale 1ns / 100ps

module tb_top;
  import tb_pkg::*;

  logic clk = 1'b0;

  // Run the 400 MHz clock
  always #1.25 clk = ~clk;

  tb_ctl_if ctl (.clk(clk));
  tb_axi_if host (.clk(clk));
  tb_axi_if dram (.clk(clk));
  tb_axil_if bar (.clk(clk));
  tb_apb_if apb (.clk(clk));
  tb_be_if be (.clk(clk));

  // Count cycles for every timestamp, and the edges that sample reset
  always @(posedge clk) begin
    ctl.cycle <= ctl.cycle + 1;
    if (ctl.rst_n !== 1'b1) ctl.reset_edges <= ctl.reset_edges + 1;
  end

  smb_top dut (
      .clk  (clk),
      .rst_n(ctl.rst_n),

      .s_axi_awid   (bar.awid),
      .s_axi_awaddr (bar.awaddr),
      .s_axi_awlen  (bar.awlen),
      .s_axi_awsize (bar.awsize),
      .s_axi_awburst(bar.awburst),
      .s_axi_awvalid(bar.awvalid),
      .s_axi_awready(bar.awready),
      .s_axi_wdata  (bar.wdata),
      .s_axi_wstrb  (bar.wstrb),
      .s_axi_wlast  (bar.wlast),
      .s_axi_wvalid (bar.wvalid),
      .s_axi_wready (bar.wready),
      .s_axi_bid    (bar.bid),
      .s_axi_bresp  (bar.bresp),
      .s_axi_bvalid (bar.bvalid),
      .s_axi_bready (bar.bready),
      .s_axi_arid   (bar.arid),
      .s_axi_araddr (bar.araddr),
      .s_axi_arlen  (bar.arlen),
      .s_axi_arsize (bar.arsize),
      .s_axi_arburst(bar.arburst),
      .s_axi_arvalid(bar.arvalid),
      .s_axi_arready(bar.arready),
      .s_axi_rid    (bar.rid),
      .s_axi_rdata  (bar.rdata),
      .s_axi_rresp  (bar.rresp),
      .s_axi_rlast  (bar.rlast),
      .s_axi_rvalid (bar.rvalid),
      .s_axi_rready (bar.rready),

      .m_axi_awid   (host.awid),
      .m_axi_awaddr (host.awaddr),
      .m_axi_awlen  (host.awlen),
      .m_axi_awsize (host.awsize),
      .m_axi_awburst(host.awburst),
      .m_axi_awvalid(host.awvalid),
      .m_axi_awready(host.awready),
      .m_axi_wdata  (host.wdata),
      .m_axi_wstrb  (host.wstrb),
      .m_axi_wlast  (host.wlast),
      .m_axi_wvalid (host.wvalid),
      .m_axi_wready (host.wready),
      .m_axi_bid    (host.bid),
      .m_axi_bresp  (host.bresp),
      .m_axi_bvalid (host.bvalid),
      .m_axi_bready (host.bready),
      .m_axi_arid   (host.arid),
      .m_axi_araddr (host.araddr),
      .m_axi_arlen  (host.arlen),
      .m_axi_arsize (host.arsize),
      .m_axi_arburst(host.arburst),
      .m_axi_arvalid(host.arvalid),
      .m_axi_arready(host.arready),
      .m_axi_rid    (host.rid),
      .m_axi_rdata  (host.rdata),
      .m_axi_rresp  (host.rresp),
      .m_axi_rlast  (host.rlast),
      .m_axi_ruser  (host.ruser),
      .m_axi_rvalid (host.rvalid),
      .m_axi_rready (host.rready),

      .s_apb_psel   (apb.psel),
      .s_apb_penable(apb.penable),
      .s_apb_pwrite (apb.pwrite),
      .s_apb_paddr  (apb.paddr),
      .s_apb_pwdata (apb.pwdata),
      .s_apb_prdata (apb.prdata),
      .s_apb_pready (apb.pready),
      .s_apb_pslverr(apb.pslverr),
      .fw_irq       (ctl.fw_irq),

      .cfg_bus_master_en (ctl.cfg_bus_master_en),
      .cfg_msix_enable   (ctl.cfg_msix_enable),
      .cfg_msix_func_mask(ctl.cfg_msix_func_mask),

      .m_desc_valid   (be.desc_valid),
      .m_desc_ready   (be.desc_ready),
      .m_desc_data    (be.desc_data),
      .s_cpl_valid    (be.cpl_valid),
      .s_cpl_ready    (be.cpl_ready),
      .s_cpl_data     (be.cpl_data),
      .be_credit_limit(ctl.be_credit_limit),

      .m_dram_awid   (dram.awid[3:0]),
      .m_dram_awaddr (dram.awaddr[39:0]),
      .m_dram_awlen  (dram.awlen),
      .m_dram_awsize (dram.awsize),
      .m_dram_awburst(dram.awburst),
      .m_dram_awvalid(dram.awvalid),
      .m_dram_awready(dram.awready),
      .m_dram_wdata  (dram.wdata),
      .m_dram_wstrb  (dram.wstrb),
      .m_dram_wlast  (dram.wlast),
      .m_dram_wvalid (dram.wvalid),
      .m_dram_wready (dram.wready),
      .m_dram_bid    (dram.bid[3:0]),
      .m_dram_bresp  (dram.bresp),
      .m_dram_bvalid (dram.bvalid),
      .m_dram_bready (dram.bready),
      .m_dram_arid   (dram.arid[3:0]),
      .m_dram_araddr (dram.araddr[39:0]),
      .m_dram_arlen  (dram.arlen),
      .m_dram_arsize (dram.arsize),
      .m_dram_arburst(dram.arburst),
      .m_dram_arvalid(dram.arvalid),
      .m_dram_arready(dram.arready),
      .m_dram_rid    (dram.rid[3:0]),
      .m_dram_rdata  (dram.rdata),
      .m_dram_rresp  (dram.rresp),
      .m_dram_rlast  (dram.rlast),
      .m_dram_rvalid (dram.rvalid),
      .m_dram_rready (dram.rready)
  );

  // Probe inside the design, which a flattened netlist does not have
`ifndef SMB_NETLIST
  // Copy the hit count of the device-to-host checker's stop-withdraw cover
  always @(posedge clk) tb_withdraw_hits <= dut.u_d2h.u_d2h_chk.stop_withdraw_hits;

  // Note in which quiesce cycle each mailbox push arrives at the register unit
  int quiesce_cycle;
  always @(posedge clk) begin
    if (dut.u_regs.qsc_stop !== 1'b1) quiesce_cycle <= 0;
    else begin
      quiesce_cycle <= quiesce_cycle + 1;
      if (dut.u_regs.mbx_valid === 1'b1) tb_mbx_push_cycles.push_back(quiesce_cycle);
    end
  end
`endif

  // Build the environment and run the test named by +TEST
  initial begin
    tb_env env;
    string test_name;
    longint watchdog;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "admin_bringup";
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 0;
    if ($test$plusargs("VERBOSE")) tb_log::verbose = 1;
    void'($value$plusargs("MAXERR=%d", tb_log::max_print));
    env = new(ctl, host, dram, bar, apb, be);
    env.run_test(tb_create_test(test_name, env), test_name, watchdog);
    if (tb_log::errors == 0) begin
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("0 passed, 1 failed");
      $fatal(1, "test %s failed with %0d errors", test_name, tb_log::errors);
    end
  end

endmodule
