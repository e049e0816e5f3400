// Resets of random length in mid-traffic

// One register access and its expected result
class tb_reg_access;
  bit apb;
  bit write;
  bit [15:0] addr;
  bit [31:0] data;
  bit [31:0] mask = '1;
  bit [31:0] expected;
  bit [15:0] doorbell_qid;
  bit doorbell;
  string what;

  // Result
  bit finished;
  bit [31:0] got;
  bit [1:0] resp;
  bit [3:0] id;
  bit [3:0] got_id;
  bit last;
  bit error;
  longint t_start;
  longint t_end;

  function string text();
    if (write) return $sformatf("%s write %h of %h", apb ? "APB" : "BAR0", addr, data);
    return $sformatf("%s read %h (%s)", apb ? "APB" : "BAR0", addr, what);
  endfunction
endclass

class test_reset_random extends tb_data_test;
  localparam int ROUNDS = 24;
  localparam int ACCESS_LIMIT = 200;
  localparam int BATCH_MAX = 60;

  bit stop_traffic;
  bit traffic_done;
  bit have_bus;
  longint release_cycle;
  int resets_by_length[string];
  int held_before[string];
  int mid_traffic;
  int accesses_checked;

  function new(tb_env env);
    super.new(env);
    watchdog = 8_000_000;
    nsids = '{1, 2, 3, 4};
    max_nlb_512 = 127;
    max_nlb_4k = 15;
  endfunction

  // Pick the latencies and backpressure of one round
  function void round_knobs();
    env.host.arready_pct = tb_urand_range(50, 100);
    env.host.awready_pct = tb_urand_range(50, 100);
    env.host.wready_pct = tb_urand_range(50, 100);
    env.host.rvalid_pct = tb_urand_range(60, 100);
    env.host.bvalid_pct = tb_urand_range(60, 100);
    env.dram.awready_pct = tb_urand_range(40, 100);
    env.dram.wready_pct = tb_urand_range(40, 100);
    env.dram.arready_pct = tb_urand_range(40, 100);
    env.dram.rvalid_pct = tb_urand_range(60, 100);
    env.be.desc_ready_pct = tb_urand_range(20, 100);
    env.be.cpl_valid_pct = tb_urand_range(40, 100);
    env.be.lat_min = 5;
    env.be.lat_max = tb_urand_range(20, 400);
    env.be.credit_window = tb_chance(30) ? 2 * 2080 : 64'd1 << 30;
    env.be.credit_lost_pct = tb_chance(30) ? 40 : 0;
    env.be.hold = 0;
  endfunction

  task submit_identify();
    tb_cmd c = env.drv.new_admin(8'h06, 32'd1, 0);
    c.sqid = 0;
    c.to_host = 1;
    c.bytes = 4096;
    c.pages.push_back(env.drv.dalloc.page());
    c.prp1 = c.pages[0];
    env.drv.submit(c);
  endtask

  // Submit one command of the mix, unless a reset has been called meanwhile
  task submit_one();
    int sqid = 1 + $urandom % 3;
    int roll = $urandom % 100;
    int target = (roll < 90) ? sqid : 0;
    while (!stop_traffic && env.drv.sq_room(target) == 0) env.drv.wait_cycles(4);
    if (stop_traffic) return;
    if (roll < 40) begin
      env.drv.submit(random_cmd(sqid));
    end else if (roll < 90) begin
      int nsid = tb_chance(50) ? 1 : 2;
      bit [7:0] opc = tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE;
      model.submit(random_sgl_cmd(opc, sqid, nsid, random_nlb(nsid, 127, 15)));
    end else begin
      submit_identify();
    end
  endtask

  // Run traffic after a reset and require every command of it to complete
  task settled_traffic(int round);
    int count = tb_urand_range(12, 30);
    longint cqes = env.sb.cqes;
    longint submitted = env.sb.all_cmds.size();
    stop_traffic = 0;
    for (int i = 0; i < count; i++) begin
      while (env.outstanding() >= 24) env.drv.wait_cycles(8);
      submit_one();
      if (tb_chance(25)) env.drv.wait_cycles(tb_urand_range(1, 100));
    end
    submitted = env.sb.all_cmds.size() - submitted;
    env.drain(400000);
    tb_log::info($sformatf("round %0d: %0d commands submitted after the reset, %0d CQEs checked", round, submitted,
                           env.sb.cqes - cqes));
    if (submitted != count || env.sb.cqes - cqes != submitted)
      tb_log::error($sformatf("round %0d: %0d of %0d commands submitted after the reset and %0d CQEs checked", round,
                              submitted, count, env.sb.cqes - cqes));
  endtask

  // Submit commands in the background until the reset stops them
  task start_cut_traffic();
    stop_traffic = 0;
    traffic_done = 0;
    fork
      begin
        for (int i = 0; i < BATCH_MAX && !stop_traffic; i++) begin
          while (!stop_traffic && env.outstanding() >= 40) env.drv.wait_cycles(4);
          submit_one();
          if (!stop_traffic && tb_chance(30)) env.drv.wait_cycles(tb_urand_range(1, 40));
        end
        traffic_done = 1;
      end
    join_none
  endtask

  // Name the valids that wait for a ready, and the responses the host holds
  function string held_outputs();
    string names[$];
    string text = "";
    if (env.host.vif.awvalid === 1'b1 && env.host.vif.awready !== 1'b1) names.push_back("m_axi_awvalid");
    if (env.host.vif.wvalid === 1'b1 && env.host.vif.wready !== 1'b1) names.push_back("m_axi_wvalid");
    if (env.host.vif.arvalid === 1'b1 && env.host.vif.arready !== 1'b1) names.push_back("m_axi_arvalid");
    if (env.dram.vif.awvalid === 1'b1 && env.dram.vif.awready !== 1'b1) names.push_back("m_dram_awvalid");
    if (env.dram.vif.wvalid === 1'b1 && env.dram.vif.wready !== 1'b1) names.push_back("m_dram_wvalid");
    if (env.dram.vif.arvalid === 1'b1 && env.dram.vif.arready !== 1'b1) names.push_back("m_dram_arvalid");
    if (env.be.vif.desc_valid === 1'b1 && env.be.vif.desc_ready !== 1'b1) names.push_back("m_desc_valid");
    if (env.drv.bar.bvalid === 1'b1 && env.drv.bar.bready !== 1'b1) names.push_back("s_axi_bvalid");
    if (env.drv.bar.rvalid === 1'b1 && env.drv.bar.rready !== 1'b1) names.push_back("s_axi_rvalid");
    if (env.fw.apb.psel === 1'b1) names.push_back("APB access");
    foreach (names[i]) begin
      held_before[names[i]]++;
      text = {text, (i == 0) ? "" : ", ", names[i]};
    end
    return (text == "") ? "none" : text;
  endfunction

  // Take every register port, waiting for any access in flight to end
  task take_bus();
    env.drv.wlock.get();
    env.drv.rlock.get();
    env.fw.lock.get();
    have_bus = 1;
  endtask

  task give_bus();
    env.drv.idle_bus();
    env.fw.idle_bus();
    have_bus = 0;
    env.drv.wlock.put();
    env.drv.rlock.put();
    env.fw.lock.put();
  endtask

  // Hold rst_n low for at least the given edges and until the register ports are free.
  // The caller starts its accesses in the same time step as rst_n rises, so the edge
  // that first samples rst_n high also samples their first cycle.
  task reset_pulse(int round, int length, string moment, output longint edges);
    longint start = env.ctl.cycle;
    int outstanding = env.outstanding();
    string held = held_outputs();
    string bucket;
    stop_traffic = 1;
    env.ctl.rst_n <= 1'b0;
    @(posedge env.ctl.clk);
    env.sb.hw_reset();
    env.drv.reset_queues();
    env.be.hold = 0;
    if (!have_bus) begin
      fork
        take_bus();
      join_none
    end
    repeat (length - 1) @(posedge env.ctl.clk);
    while (!have_bus) @(posedge env.ctl.clk);
    edges = env.ctl.cycle - start;

    // Release rst_n at this edge. The cycle count steps after this read, so the first edge
    // that samples rst_n high reads one more.
    env.ctl.rst_n <= 1'b1;
    release_cycle = env.ctl.cycle + 1;

    bucket = (edges == 1) ? "1" : (edges <= 4) ? "2-4" : (edges <= 40) ? "5-40" : "over 40";
    resets_by_length[bucket]++;
    if (outstanding > 0) mid_traffic++;
    tb_log::info($sformatf("round %0d: %0d-cycle reset %s, %0d commands outstanding, waiting at the edge before: %s",
                           round, edges, moment, outstanding, held));
  endtask

  // The access must be presented at the first edge that samples rst_n high
  function void check_first_edge(tb_reg_access a, logic presented);
    if (env.ctl.cycle != release_cycle || env.ctl.rst_n !== 1'b1 || presented !== 1'b1)
      tb_log::error($sformatf("%s was not presented in the first cycle after reset", a.text()));
  endfunction

  // Start a BAR0 access in this time step and follow it to its response
  task bar_access(tb_reg_access a);
    virtual tb_axil_if bar = env.drv.bar;
    bit addr_done = 0;
    bit data_done = 0;
    int waited = 0;
    a.id = 4'($urandom);
    a.t_start = env.ctl.cycle;
    if (a.write) begin
      bar.awid <= a.id;
      bar.awaddr <= a.addr;
      bar.awlen <= 8'd0;
      bar.awsize <= 3'd2;
      bar.awburst <= 2'b01;
      bar.awvalid <= 1'b1;
      bar.wdata <= a.data;
      bar.wstrb <= 4'hF;
      bar.wlast <= 1'b1;
      bar.wvalid <= 1'b1;
      bar.bready <= 1'b1;
    end else begin
      bar.arid <= a.id;
      bar.araddr <= a.addr;
      bar.arlen <= 8'd0;
      bar.arsize <= 3'd2;
      bar.arburst <= 2'b01;
      bar.arvalid <= 1'b1;
      bar.rready <= 1'b1;
    end
    while (!a.finished && waited++ < ACCESS_LIMIT) begin
      @(posedge bar.clk);
      if (waited == 1) check_first_edge(a, a.write ? bar.awvalid & bar.wvalid : bar.arvalid);
      if (a.write) begin
        if (bar.bvalid === 1'b1 && bar.bready === 1'b1) begin
          if (!addr_done || !data_done) tb_log::error($sformatf("%s: write response before the address and data were taken",
                                                                  a.text()));
          a.resp = bar.bresp;
          a.got_id = bar.bid;
          a.finished = 1;
        end
        if (bar.awvalid === 1'b1 && bar.awready === 1'b1) begin
          addr_done = 1;
          bar.awvalid <= 1'b0;
        end
        if (bar.wvalid === 1'b1 && bar.wready === 1'b1) begin
          data_done = 1;
          bar.wvalid <= 1'b0;
        end
      end else begin
        if (bar.rvalid === 1'b1 && bar.rready === 1'b1) begin
          if (!addr_done) tb_log::error($sformatf("%s: read data before the address was taken", a.text()));
          a.got = bar.rdata;
          a.resp = bar.rresp;
          a.got_id = bar.rid;
          a.last = bar.rlast;
          a.finished = 1;
        end
        if (bar.arvalid === 1'b1 && bar.arready === 1'b1) begin
          addr_done = 1;
          bar.arvalid <= 1'b0;
        end
      end
    end
    a.t_end = env.ctl.cycle;
  endtask

  // Start an APB access in this time step and follow it to pready
  task apb_access(tb_reg_access a);
    virtual tb_apb_if apb = env.fw.apb;
    int waited = 0;
    a.t_start = env.ctl.cycle;
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= a.write;
    apb.paddr <= a.addr;
    apb.pwdata <= a.data;
    @(posedge apb.clk);
    check_first_edge(a, apb.psel & !apb.penable);
    apb.penable <= 1'b1;
    while (!a.finished && waited++ < ACCESS_LIMIT) begin
      @(posedge apb.clk);
      if (apb.pready === 1'b1) begin
        a.got = apb.prdata;
        a.error = apb.pslverr !== 1'b0;
        a.finished = 1;
      end
    end
    apb.psel <= 1'b0;
    apb.penable <= 1'b0;
    a.t_end = env.ctl.cycle;
  endtask

  // BAR0 access with its value from the interface specification
  function tb_reg_access pick_bar_access();
    tb_reg_access a = new();
    int roll = $urandom % 100;
    int v = $urandom % 128;
    if (roll < 35) begin
      a.write = 1;
      a.doorbell = 1;
      a.doorbell_qid = 16'($urandom % 129);
      a.addr = 16'(SMB_BAR_DB_BASE + 8 * a.doorbell_qid + (tb_chance(50) ? 4 : 0));
      a.data = 32'(16'($urandom));
      a.what = "doorbell of a queue that no longer exists";
      return a;
    end
    if (roll < 50) begin
      int unsigned regs[5] = '{SMB_BAR_AQA, SMB_BAR_ASQ_LO, SMB_BAR_ASQ_HI, SMB_BAR_ACQ_LO, SMB_BAR_ACQ_HI};
      bit [31:0] masks[5] = '{32'h0FFF_0FFF, 32'hFFFF_F000, 32'hFFFF_FFFF, 32'hFFFF_F000, 32'hFFFF_FFFF};
      int k = $urandom % 5;
      a.write = 1;
      a.addr = 16'(regs[k]);
      a.mask = masks[k];
      a.data = $urandom;
      a.what = "admin queue register";
      return a;
    end
    case ($urandom % 12)
      0: begin
        a.addr = 16'(SMB_BAR_VS);
        a.expected = SMB_VS_RESET;
        a.what = "VS";
      end
      1: begin
        a.addr = 16'(SMB_BAR_CAP_LO);
        a.expected = SMB_CAP_LO_RESET;
        a.what = "CAP low";
      end
      2: begin
        a.addr = 16'(SMB_BAR_CAP_HI);
        a.expected = SMB_CAP_HI_RESET;
        a.what = "CAP high";
      end
      3: begin
        a.addr = 16'(SMB_BAR_CC);
        a.what = "CC";
      end
      4: begin
        a.addr = 16'(SMB_BAR_CSTS);
        a.what = "CSTS";
      end
      5: begin
        a.addr = 16'(SMB_BAR_ASQ_LO);
        a.what = "ASQ low";
      end
      6: begin
        a.addr = 16'(SMB_BAR_AQA);
        a.what = "AQA";
      end
      7: begin
        a.addr = 16'(SMB_BAR_MSIX_TABLE + 16 * v + 12);
        a.expected = 1;
        a.what = $sformatf("MSI-X vector %0d control", v);
      end
      8: begin
        a.addr = 16'(SMB_BAR_MSIX_TABLE + 16 * (v % 4) + 4 * ($urandom % 3));
        a.what = $sformatf("MSI-X vector %0d address or data, written before the reset", v % 4);
      end
      9: begin
        a.addr = 16'(SMB_BAR_MSIX_PBA + 4 * ($urandom % 4));
        a.what = "PBA";
      end
      10: begin
        a.addr = 16'(SMB_BAR_DB_BASE + 4 * ($urandom % 258));
        a.what = "doorbell";
      end
      default: begin
        a.addr = 16'('h4000 + 4 * ($urandom % 'h3000));
        a.what = "unmapped";
      end
    endcase
    return a;
  endfunction

  // APB access with its value from the interface specification
  function tb_reg_access pick_apb_access();
    tb_reg_access a = new();
    a.apb = 1;
    if (tb_chance(30)) begin
      int k = $urandom % 3;
      a.write = 1;
      a.what = "plain register";
      if (k == 0) begin
        a.addr = 16'(SMB_APB_COAL_DISABLE + 4 * ($urandom % 4));
        a.data = $urandom;
      end else begin
        a.addr = 16'(k == 1 ? SMB_APB_PACE_DEPTH : tb_recovery_reg::SWEEP_INTERVAL);
        a.data = 32'(16'($urandom));
        a.mask = 32'h0000_FFFF;
      end
      return a;
    end
    case ($urandom % 14)
      0: begin
        a.addr = 16'(SMB_APB_ID);
        a.expected = SMB_ID_RESET;
        a.what = "ID";
      end
      1: begin
        a.addr = 16'(SMB_APB_PACE_DEPTH);
        a.expected = 32;
        a.what = "PACE_DEPTH";
      end
      2: begin
        a.addr = 16'(tb_recovery_reg::SWEEP_INTERVAL);
        a.expected = 1024;
        a.what = "SWEEP_INTERVAL";
      end
      3: begin
        a.addr = 16'(SMB_APB_CTRL_STATUS);
        a.what = "CTRL_STATUS";
      end
      4: begin
        a.addr = 16'(tb_recovery_reg::QSC_DROP);
        a.what = "QSC_DROP";
      end
      5: begin
        a.addr = 16'(SMB_APB_MBX_STATUS);
        a.what = "MBX_STATUS";
      end
      6: begin
        a.addr = 16'(SMB_APB_QOP_STATUS);
        a.what = "QOP_STATUS";
      end
      7: begin
        a.addr = 16'(tb_recovery_reg::CMD_TIMEOUT);
        a.what = "CMD_TIMEOUT";
      end
      8: begin
        a.addr = 16'(SMB_APB_MOVE_DONE);
        a.what = "MOVE_DONE";
      end
      9: begin
        a.addr = 16'(tb_recovery_reg::ABORT_ANS);
        a.what = "ABORT_ANS";
      end
      10: begin
        a.addr = 16'(SMB_APB_IRQ_ENABLE);
        a.what = "IRQ_ENABLE";
      end
      11: begin
        a.addr = 16'(SMB_APB_DATA_BASE_LO);
        a.what = "DATA_BASE low";
      end
      12: begin
        a.addr = 16'(SMB_APB_NS_BASE + 16 * ($urandom % 8) + 8);
        a.what = "namespace format";
      end
      default: begin
        a.addr = 16'(SMB_APB_COAL_DISABLE + 4 * ($urandom % 4));
        a.what = "COAL_DISABLE";
      end
    endcase
    return a;
  endfunction

  // Compare one access with its expected response and data
  function void check_access(int round, tb_reg_access a);
    string where = $sformatf("round %0d: %s started in the first cycle after reset", round, a.text());
    accesses_checked++;
    if (!a.finished) begin
      tb_log::error($sformatf("%s: no response within %0d cycles", where, ACCESS_LIMIT));
      return;
    end
    if (a.apb) begin
      if (a.error) tb_log::error($sformatf("%s: PSLVERR", where));
    end else begin
      if (a.resp != 2'b00) tb_log::error($sformatf("%s: response %0d, expected OKAY", where, a.resp));
      if (a.got_id != a.id) tb_log::error($sformatf("%s: ID %h, expected %h", where, a.got_id, a.id));
      if (!a.write && !a.last) tb_log::error($sformatf("%s: RLAST low on the only beat", where));
    end
    if (!a.write && a.got != a.expected)
      tb_log::error($sformatf("%s: reads %h, expected %h", where, a.got, a.expected));
  endfunction

  // Check the lasting effect of a first-cycle write, then undo it
  task check_effect(int round, tb_reg_access a);
    bit [31:0] value;
    string where = $sformatf("round %0d: %s in the first cycle after reset", round, a.text());
    if (!a.write) return;
    if (a.doorbell) begin
      bit [31:0] low;
      bit [31:0] high;
      int waited = 0;
      do begin
        env.fw.read(16'(SMB_APB_ELOG_STATUS), value);
        waited++;
      end while (!value[0] && waited < 50);
      if (!value[0]) begin
        tb_log::error($sformatf("%s: no error-log entry", where));
        return;
      end
      env.fw.read(16'(SMB_APB_ELOG_DATA0), low);
      env.fw.read(16'(SMB_APB_ELOG_DATA1), high);
      env.fw.write(16'(SMB_APB_ELOG_POP), 0);
      if (low[7:0] != 8'h01 || low[15:8] != a.doorbell_qid[7:0] || high != a.data)
        tb_log::error($sformatf("%s: error log holds code %02h queue %0d information %h, expected 01h, %0d, %h", where,
                                low[7:0], low[15:8], high, a.doorbell_qid, a.data));
      env.fw.read(16'(SMB_APB_ELOG_STATUS), value);
      if (value[0]) tb_log::error($sformatf("%s: more than one error-log entry", where));
      return;
    end
    if (a.apb) env.fw.read(a.addr, value);
    else env.drv.bar_read(a.addr, value);
    if (value != (a.data & a.mask))
      tb_log::error($sformatf("%s: reads back %h, expected %h", where, value, a.data & a.mask));
    if (a.apb) begin
      bit [31:0] reset_value = (a.addr == SMB_APB_PACE_DEPTH) ? 32 :
          (a.addr == tb_recovery_reg::SWEEP_INTERVAL) ? 1024 : 0;
      env.fw.write(a.addr, reset_value);
    end
  endtask

  // Start a BAR0 and an APB access as rst_n rises and check both
  task first_cycle_accesses(int round);
    tb_reg_access bar_op = pick_bar_access();
    tb_reg_access apb_op = pick_apb_access();
    fork
      bar_access(bar_op);
      apb_access(apb_op);
    join
    give_bus();
    check_access(round, bar_op);
    check_access(round, apb_op);
    tb_log::info($sformatf("round %0d: %s gave %h in %0d cycles, %s gave %h in %0d cycles", round, bar_op.text(),
                           bar_op.write ? 32'(bar_op.resp) : bar_op.got, bar_op.t_end - bar_op.t_start, apb_op.text(),
                           apb_op.got, apb_op.t_end - apb_op.t_start));
    check_effect(round, bar_op);
    check_effect(round, apb_op);
  endtask

  // Hold a BAR0 read or write response, or an APB access phase, into the reset
  task hold_access(int kind);
    int waited = 0;
    take_bus();
    if (kind == 1) begin
      env.drv.bar.arid <= 4'h5;
      env.drv.bar.araddr <= 16'(SMB_BAR_CSTS);
      env.drv.bar.arlen <= 8'd0;
      env.drv.bar.arsize <= 3'd2;
      env.drv.bar.arburst <= 2'b01;
      env.drv.bar.arvalid <= 1'b1;
      env.drv.bar.rready <= 1'b0;
      do begin
        @(posedge env.ctl.clk);
        if (env.drv.bar.arready === 1'b1) env.drv.bar.arvalid <= 1'b0;
      end while (env.drv.bar.rvalid !== 1'b1 && waited++ < ACCESS_LIMIT);
    end else if (kind == 2) begin
      env.drv.bar.awid <= 4'h6;
      env.drv.bar.awaddr <= 16'(SMB_BAR_ASQ_HI);
      env.drv.bar.awlen <= 8'd0;
      env.drv.bar.awsize <= 3'd2;
      env.drv.bar.awburst <= 2'b01;
      env.drv.bar.awvalid <= 1'b1;
      env.drv.bar.wdata <= 32'd1;
      env.drv.bar.wstrb <= 4'hF;
      env.drv.bar.wlast <= 1'b1;
      env.drv.bar.wvalid <= 1'b1;
      env.drv.bar.bready <= 1'b0;
      do begin
        @(posedge env.ctl.clk);
        if (env.drv.bar.awready === 1'b1) env.drv.bar.awvalid <= 1'b0;
        if (env.drv.bar.wready === 1'b1) env.drv.bar.wvalid <= 1'b0;
      end while (env.drv.bar.bvalid !== 1'b1 && waited++ < ACCESS_LIMIT);
    end else begin
      env.fw.apb.psel <= 1'b1;
      env.fw.apb.penable <= 1'b0;
      env.fw.apb.pwrite <= 1'b0;
      env.fw.apb.paddr <= 16'(SMB_APB_ID);
      @(posedge env.ctl.clk);
      env.fw.apb.penable <= 1'b1;
    end
    if (waited > ACCESS_LIMIT) tb_log::error($sformatf("no response to hold within %0d cycles", ACCESS_LIMIT));
    repeat (kind == 3 ? 0 : tb_urand_range(0, 3)) @(posedge env.ctl.clk);
  endtask

  function int pick_length(int round);
    int roll = $urandom % 100;
    if (round % 4 == 0 || roll < 20) return 1;
    if (roll < 45) return tb_urand_range(2, 4);
    if (roll < 85) return tb_urand_range(5, 40);
    return tb_urand_range(41, 400);
  endfunction

  // Cut running traffic with a reset at a moment of the given kind
  task cut_traffic(int round);
    int kind = round % 5;
    int length = pick_length(round);
    longint edges;
    string moment;
    if (kind == 4) env.be.hold = 1;
    start_cut_traffic();
    env.drv.wait_cycles(tb_urand_range(0, 2500));
    case (kind)
      1: moment = "with a BAR0 read response held by the host";
      2: moment = "with a BAR0 write response held by the host";
      3: moment = "in an APB access phase";
      4: moment = "with the back end holding its completions";
      default: moment = "at a random moment";
    endcase
    if (kind >= 1 && kind <= 3) hold_access(kind);
    reset_pulse(round, length, moment, edges);
    first_cycle_accesses(round);
    wait (traffic_done);
  endtask

  virtual task body();
    start();
    for (int round = 0; round < ROUNDS; round++) begin
      round_knobs();
      bring_up(3);
      settled_traffic(round);
      cut_traffic(round);
    end
    round_knobs();
    bring_up(3);
    settled_traffic(ROUNDS);
    finish();

    tb_log::info($sformatf("%0d resets, %0d of them with commands outstanding, %0d first-cycle accesses checked",
                           ROUNDS, mid_traffic, accesses_checked));
    foreach (resets_by_length[bucket]) tb_log::info($sformatf("  %s cycles: %0d resets", bucket, resets_by_length[bucket]));
    foreach (held_before[name])
      tb_log::info($sformatf("  %s waiting at the edge before a reset: %0d resets", name, held_before[name]));
    if (mid_traffic < ROUNDS * 3 / 4)
      tb_log::error($sformatf("only %0d of %0d resets found commands outstanding", mid_traffic, ROUNDS));
    if (!resets_by_length.exists("1")) tb_log::error("no reset was one cycle long");
  endtask
endclass

function automatic tb_test tb_create_reset_test(string name, tb_env env);
  test_reset_random t_reset_random;
  case (name)
    "reset_random": begin
      t_reset_random = new(env);
      return t_reset_random;
    end
    default: return null;
  endcase
endfunction
