// Test environment

typedef class tb_test;
typedef class tb_cov;

class tb_env;
  virtual tb_ctl_if ctl;
  tb_mem hmem;
  tb_mem dmem;
  tb_axi_slave host;
  tb_axi_slave dram;
  tb_be_agent be;
  tb_ref_model ref_model;
  tb_scoreboard sb;
  tb_host_driver drv;
  tb_fw_model fw;
  tb_cov cov;
  bit [63:0] next_lba = 64'h1000;
  bit msix_exact = 1;
  int stop_slack = 4;
  longint t_disabled = -1;
  string test_name;

  function new(virtual tb_ctl_if ctl, virtual tb_axi_if host_if, virtual tb_axi_if dram_if,
               virtual tb_axil_if bar_if, virtual tb_apb_if apb_if, virtual tb_be_if be_if);
    tb_host_watch hw;
    tb_dram_watch dw;
    tb_be_watch bw;
    this.ctl = ctl;
    tb_log::ctl = ctl;
    hmem = new(64'h0123_4567_89AB_CDEF);
    dmem = new(64'hFEDC_BA98_7654_3210);
    host = new("host", host_if, ctl, hmem, '1, 5'h1F);
    dram = new("dram", dram_if, ctl, dmem, 64'hFF_FFFF_FFFF, 5'h0F);
    be = new(be_if, ctl, dmem);
    be.dram_port = dram;
    ref_model = new(hmem);
    sb = new(ref_model, hmem, dmem, ctl, be);
    drv = new(bar_if, ctl, hmem, sb, ref_model);
    fw = new(apb_if, ctl, be, dmem);
    fw.hmem = hmem;
    fw.ref_model = ref_model;
    hw = new(sb);
    dw = new(sb);
    bw = new(sb);
    host.observers.push_back(hw);
    dram.observers.push_back(dw);
    be.observers.push_back(bw);
    cov = new(this);
    sb.cov = cov;
    default_namespaces();
  endfunction

  function void default_namespaces();
    // NSID 1 and 2 are plain, 3 and 4 PI type 1, 5 type 2 and 6 type 3; 512 B sectors on odd NSIDs
    for (int n = 0; n < 16; n++) begin
      tb_ns_cfg c = be.ns[n];
      c.valid = n < 6;
      c.size = 64'h1_0000_0000;
      c.lba4k = n % 2 == 1;
      c.ms = (n >= 2 && n < 6) ? 1 : 0;
      c.pitype = (n >= 2 && n < 4) ? 1 : (n == 4) ? 2 : (n == 5) ? 3 : 0;
      c.pif = 0;
      c.sts = 0;
      c.stag = 0;
      ref_model.ns[n] = c;
    end
  endfunction

  function void quiet_bus();
    ctl.rst_n <= 1'b0;
    ctl.cfg_bus_master_en <= 1'b1;
    ctl.cfg_msix_enable <= 1'b1;
    ctl.cfg_msix_func_mask <= 1'b0;
    drv.idle_bus();
    fw.idle_bus();
    host.vif.arready <= 1'b0;
  endfunction

  // No port may accept or offer a transfer while reset is held
  task reset_watch(virtual tb_axi_if host_if, virtual tb_axi_if dram_if, virtual tb_axil_if bar_if,
                   virtual tb_apb_if apb_if, virtual tb_be_if be_if);
    int held = 0;
    int reported = 0;
    forever begin
      @(posedge ctl.clk);
      if (ctl.rst_n !== 1'b0) begin
        held = 0;
        continue;
      end
      if (held++ == 0) continue;
      if (reported < 3 && ({bar_if.awready, bar_if.wready, bar_if.arready, bar_if.bvalid, bar_if.rvalid,
                            host_if.arvalid, host_if.awvalid, host_if.wvalid, host_if.rready, host_if.bready,
                            dram_if.arvalid, dram_if.awvalid, dram_if.wvalid, dram_if.rready, dram_if.bready,
                            apb_if.pready, be_if.desc_valid, be_if.cpl_ready} !== '0)) begin
        reported++;
        tb_log::error("a valid or ready output is not low during reset");
      end
    end
  endtask

  task start();
    fork
      reset_watch(host.vif, dram.vif, drv.bar, fw.apb, be.vif);
      host.run();
      dram.run();
      be.run();
      fw.run();
      drv.cq_service();
      sb.watch_msix_port();
      cov.run();
    join_none
  endtask

  // Hold reset for the given cycles with every agent dropped
  task hw_reset(int cycles = 16);
    ctl.rst_n <= 1'b0;
    @(posedge ctl.clk);
    sb.hw_reset();
    drv.reset_queues();
    repeat (cycles) @(posedge ctl.clk);
    ctl.rst_n <= 1'b1;
  endtask

  // Firmware set-up, MSI-X vectors and controller enable
  task bringup(bit wrr = 0, int vectors = 8, int admin_size = 32);
    bit ok;
    fw.init();
    for (int v = 0; v < vectors; v++) drv.msix_setup(v);
    drv.enable(admin_size, admin_size, wrr, ok);
    tb_log::info($sformatf("controller ready (%s)", wrr ? "WRR" : "round robin"));
  endtask

  task create_io_queues(int count, int sq_size, int cq_size, int vectors = 8, int prio = 3,
                        int first = 1);
    for (int q = first; q < first + count; q++) begin
      drv.create_cq(q, cq_size, q % vectors);
      drv.create_sq(q, sq_size, q, prio);
    end
    tb_log::info($sformatf("%0d I/O queue pairs created", count));
  endtask

  // Build an I/O command with a fresh buffer and LBA range
  function tb_cmd make_io(bit [7:0] opc, int sqid, int nsid, int nlb, int offset = 0,
                          bit near_end = 0);
    tb_cmd c = new();
    tb_ns_cfg n = be.ns[nsid-1];
    c.opc = opc;
    c.sqid = sqid;
    c.nsid = nsid;
    if (opc != `SMB_OPC_FLUSH) begin
      c.nlb = nlb;
      c.slba = next_lba;
      next_lba += 64'(nlb + 1 + tb_urand_range(0, 7));
      c.bytes = (nlb + 1) * n.sector_bytes();
      c.fua = tb_chance(10);
      if (n.pitype != 0) begin
        ref_model.default_pi_fields(c);
        // The back end stores incrementing reference tags, which type 3 would not check against
        if (n.pitype == 3) c.prinfo[0] = 1'b0;
      end
      c.build_prps(drv.dalloc, hmem, offset, near_end);
      tb_log::debug($sformatf("%s: %0d bytes, PRP1 %h, PRP2 %h, %0d pages, %0d list pages", c.name(),
                              c.bytes, c.prp1, c.prp2, c.pages.size(), c.list_pages.size()));
    end
    return c;
  endfunction

  // Make a namespace zoned, with zones of 2^zsze LBAs and extensions of zdes x 64 bytes
  function void zoned_namespace(int nsid, int zsze, bit [63:0] zone_cap = 0, int zdes = 0);
    tb_ns_cfg c = be.ns[nsid-1];
    c.zoned = 1;
    c.zsze = zsze;
    c.zone_cap = zone_cap;
    c.zdes = zdes;
    ref_model.ns[nsid-1] = c;
  endfunction

  // Build a Zone Management Send; an extension gets a fresh PRP buffer of ZDES x 64 bytes
  function tb_cmd make_zone_send(int sqid, int nsid, bit [63:0] slba, bit [7:0] action, bit select_all = 0,
                                 int offset = 0);
    tb_cmd c = new();
    c.opc = `SMB_OPC_ZONE_SEND;
    c.sqid = sqid;
    c.nsid = nsid;
    c.slba = slba;
    c.cdw13 = {23'd0, select_all, action};
    c.bytes = int'(ref_model.zm_bytes(c));
    if (c.bytes > 0) c.build_prps(drv.dalloc, hmem, offset, 0);
    return c;
  endfunction

  // Build a Zone Management Receive of numd + 1 dwords into a fresh PRP buffer
  function tb_cmd make_zone_recv(int sqid, int nsid, bit [63:0] slba, bit [7:0] action, bit [7:0] filter,
                                 bit partial, bit [31:0] numd, int offset = 0);
    tb_cmd c = new();
    c.opc = `SMB_OPC_ZONE_RECV;
    c.sqid = sqid;
    c.nsid = nsid;
    c.slba = slba;
    c.cdw12 = numd;
    c.cdw13 = {15'd0, partial, filter, action};
    c.bytes = int'(ref_model.zm_bytes(c));
    if (c.bytes > 0 && c.bytes <= `SMB_MDTS_BYTES) c.build_prps(drv.dalloc, hmem, offset, 0);
    return c;
  endfunction

  // Build a Zone Append to the zone at zslba, with the fields that pass admission
  function tb_cmd make_append(int sqid, int nsid, bit [63:0] zslba, int nlb, int offset = 0);
    tb_cmd c = new();
    tb_ns_cfg n = be.ns[nsid-1];
    c.opc = `SMB_OPC_ZONE_APPEND;
    c.sqid = sqid;
    c.nsid = nsid;
    c.nlb = nlb;
    c.slba = zslba;
    c.bytes = (nlb + 1) * n.sector_bytes();
    c.fua = tb_chance(10);
    if (n.pitype != 0) begin
      ref_model.default_pi_fields(c);
      c.piremap = n.pitype == 1 || (n.pitype == 2 && tb_chance(50));
      if (n.pitype == 3) c.prinfo[0] = 1'b0;
    end
    c.build_prps(drv.dalloc, hmem, offset, 0);
    return c;
  endfunction

  function bit [7:0] random_opc(int read_pct, int write_pct);
    int r = $urandom % 100;
    if (r < read_pct) return `SMB_OPC_READ;
    if (r < read_pct + write_pct) return `SMB_OPC_WRITE;
    return `SMB_OPC_FLUSH;
  endfunction

  // Wait until every live command has its CQE
  task drain(int timeout = 400000);
    int waited = 0;
    while (sb.live.num() != 0 && waited < timeout) begin
      repeat (50) @(posedge ctl.clk);
      waited += 50;
    end
    if (sb.live.num() != 0) begin
      tb_log::error($sformatf("%0d commands still outstanding after %0d cycles", sb.live.num(), timeout));
      sb.dump_live(12);
    end
    repeat (200) @(posedge ctl.clk);
  endtask

  // Clear CC.EN and wait for CSTS.RDY to fall; no host write may start after it
  task disable_controller(int timeout, output longint cycles);
    bit [31:0] value;
    longint t0;
    drv.bar_write(16'(SMB_BAR_CC), (32'd4 << SMB_CC_IOCQES_SHIFT) | (32'd6 << SMB_CC_IOSQES_SHIFT) |
                                   (32'(drv.cc_css) << SMB_CC_CSS_SHIFT));
    t0 = ctl.cycle;
    t_disabled = t0;
    sb.forbid_from = t0 + stop_slack;
    sb.writes_forbidden = 1;
    cycles = -1;
    while (ctl.cycle - t0 < timeout) begin
      drv.bar_read(16'(SMB_BAR_CSTS), value);
      if (!(value & SMB_CSTS_RDY_MASK)) begin
        cycles = ctl.cycle - t0;
        break;
      end
    end
    if (cycles < 0) tb_log::error($sformatf("CSTS.RDY still set %0d cycles after CC.EN was cleared", timeout));
    // Commands not completed by now are gone with the queues
    repeat (2) @(posedge ctl.clk);
    sb.forbid_from = ctl.cycle;
    sb.reads_forbid_from = ctl.cycle;
    sb.reads_forbidden = 1;
    sb.cancel_all();
    drv.reset_queues();
  endtask

  function int outstanding();
    return sb.live.num();
  endfunction

  task run_test(tb_test t, string name, longint watchdog);
    test_name = name;
    if (t == null) begin
      tb_log::error($sformatf("no test named %s", name));
      return;
    end
    if (watchdog == 0) watchdog = t.watchdog;
    quiet_bus();
    start();
    tb_log::info($sformatf("test %s starts, watchdog %0d cycles", name, watchdog));
    fork
      t.body();
      begin
        longint start_cycle = ctl.cycle;
        while (ctl.cycle - start_cycle < watchdog) @(posedge ctl.clk);
        tb_log::error($sformatf("watchdog: test %s still running after %0d cycles", name, watchdog));
        $display("[cycle %0d] watchdog expired, %0d commands outstanding", ctl.cycle, sb.live.num());
        sb.dump_live(12);
      end
    join_any
    disable fork;
    if (t.final_checks) sb.final_check(msix_exact);
    report();
  endtask

  function void report();
    tb_log::info($sformatf("host: %0d read bursts, %0d read beats, %0d write bursts, %0d write beats",
                           host.rd_bursts, host.rd_beats, host.wr_bursts, host.wr_beats));
    tb_log::info($sformatf("back end: %0d descriptors, %0d completions, %0d DRAM write blocks",
                           be.desc_count, be.cpl_count, sb.dram_beats));
    tb_log::info($sformatf("scoreboard: %0d commands, %0d CQEs, %0d data-done, %0d MSI-X, %0d errors",
                           sb.all_cmds.size(), sb.cqes, sb.dds, sb.msix_total, tb_log::errors));
  endfunction
endclass
