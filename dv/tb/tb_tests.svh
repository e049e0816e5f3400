// Tests

class tb_test;
  tb_env env;
  longint watchdog = 2_000_000;
  bit final_checks = 1;

  function new(tb_env env);
    this.env = env;
  endfunction

  virtual task body();
  endtask

  // Check a register reads its specified value
  task expect_bar(bit [15:0] addr, bit [31:0] value, string what);
    bit [31:0] got;
    env.drv.bar_read(addr, got);
    if (got != value) tb_log::error($sformatf("%s reads %h, expected %h", what, got, value));
  endtask
endclass

// Admin bring-up
class test_admin_bringup extends tb_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 400_000;
  endfunction

  virtual task body();
    env.hw_reset();
    expect_bar(16'(SMB_BAR_CAP_LO), SMB_CAP_LO_RESET, "CAP low");
    expect_bar(16'(SMB_BAR_CAP_HI), SMB_CAP_HI_RESET, "CAP high");
    expect_bar(16'(SMB_BAR_VS), SMB_VS_RESET, "VS");
    expect_bar(16'(SMB_BAR_CSTS), 0, "CSTS");
    expect_bar(16'(SMB_BAR_MSIX_TABLE + 12), 1, "MSI-X vector 0 control");
    bar_bursts();
    env.bringup(0, 4, 16);

    tb_log::info("Identify controller and namespace");
    env.drv.identify(1);
    env.drv.identify(0);

    tb_log::info("create, misuse and delete I/O queues");
    env.drv.create_cq(1, 64, 1);
    env.drv.create_sq(1, 64, 1);
    env.drv.create_sq(2, 64, 5, 3, 11'h100);
    env.drv.delete_cq(1, 11'h10C);
    env.drv.delete_sq(1);
    env.drv.delete_cq(1);
    env.drv.create_cq(2, 256, 2);
    env.drv.create_sq(3, 128, 2);
    env.drv.identify(1);
    env.drain(50000);

    tb_log::info("fw_irq against IRQ_STATUS and IRQ_ENABLE");
    env.fw.check_irq();
    env.fw.write(16'(SMB_APB_IRQ_ENABLE), 0);
    env.fw.check_irq();
    env.fw.write(16'(SMB_APB_IRQ_ENABLE), SMB_IRQ_ALL_MASK);
    env.fw.check_irq();
  endtask

  // Write and read the admin queue bases with INCR and FIXED bursts
  task bar_bursts();
    bit [15:0] addr[4] = '{16'(SMB_BAR_ASQ_LO), 16'(SMB_BAR_ASQ_HI), 16'(SMB_BAR_ACQ_LO),
                           16'(SMB_BAR_ACQ_HI)};
    bit [31:0] mask[4] = '{32'hFFFF_F000, 32'hFFFF_FFFF, 32'hFFFF_F000, 32'hFFFF_FFFF};
    bit [31:0] expected[4];
    bit [31:0] data[$];
    bit [31:0] got[$];

    tb_log::info("BAR0 INCR and FIXED bursts");
    for (int i = 0; i < 4; i++) begin
      data.push_back($urandom());
      expected[i] = data[i] & mask[i];
    end
    env.drv.bar_burst_write(addr[0], 2'b01, data);
    env.drv.bar_burst_read(addr[0], 2'b01, 4, got);
    for (int i = 0; i < 4; i++)
      if (got[i] !== expected[i])
        tb_log::error($sformatf("INCR burst: %h reads %h, expected %h", addr[i], got[i], expected[i]));

    // Expect the last beat of a FIXED burst to stay in its one register
    data = {$urandom(), $urandom(), $urandom()};
    expected[1] = data[2];
    env.drv.bar_burst_write(addr[1], 2'b00, data);
    env.drv.bar_burst_read(addr[0], 2'b01, 4, got);
    for (int i = 0; i < 4; i++)
      if (got[i] !== expected[i])
        tb_log::error($sformatf("FIXED burst: %h reads %h, expected %h", addr[i], got[i], expected[i]));
    env.drv.bar_burst_read(addr[3], 2'b00, 2, got);
    for (int i = 0; i < 2; i++)
      if (got[i] !== expected[3])
        tb_log::error($sformatf("FIXED read beat %0d: %h reads %h, expected %h", i, addr[3], got[i],
                                expected[3]));
  endtask
endclass

// PRP1-only Reads, Writes and Flushes of 4 KiB on one queue
class test_prp1_rw extends tb_test;
  int count = 96;

  function new(tb_env env);
    super.new(env);
    watchdog = 1_500_000;
  endfunction

  virtual task body();
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(1, 64, 64, 4);
    tb_log::info($sformatf("submitting %0d commands", count));
    for (int i = 0; i < count; i++) begin
      bit [7:0] opc = env.random_opc(45, 45);
      int nsid = tb_chance(50) ? 1 : 2;
      tb_cmd c = env.make_io(opc, 1, nsid, nsid == 1 ? 7 : 0);
      env.drv.submit(c);
      if (i % 16 == 15) tb_log::info($sformatf("%0d submitted, %0d outstanding", i + 1, env.outstanding()));
      if (tb_chance(20)) env.drv.wait_cycles(tb_urand_range(1, 300));
    end
    env.drain();
  endtask
endclass

// Random I/O command fields
class tb_io_item;
  rand int opc_roll;
  rand int nsid_index;
  rand int nlb_512;
  rand int nlb_4k;
  rand int offset_dw;
  rand int offset_roll;
  rand int near_end_roll;
  int read_weight = 45;
  int write_weight = 45;
  int nsids[$];
  int nsid_count = 1;
  int max_nlb_512 = 255;
  int max_nlb_4k = 31;
  int offset_pct = 50;
  int near_end_pct = 20;
  bit lba4k[16];

  bit [7:0] opc;
  int nsid;
  int nlb;
  int offset;
  bit near_end;

  constraint c_ranges {
    opc_roll >= 0;
    opc_roll < 100;
    nsid_index >= 0;
    nsid_index < nsid_count;
    nlb_512 >= 0;
    nlb_512 <= max_nlb_512;
    nlb_4k >= 0;
    nlb_4k <= max_nlb_4k;
    offset_dw >= 1;
    offset_dw <= 1023;
    offset_roll >= 0;
    offset_roll < 100;
    near_end_roll >= 0;
    near_end_roll < 100;
  }

  // Map the rolls onto the command fields
  function void post_randomize();
    opc = (opc_roll < read_weight) ? `SMB_OPC_READ :
        (opc_roll < read_weight + write_weight) ? `SMB_OPC_WRITE : `SMB_OPC_FLUSH;
    nsid = nsids[nsid_index];
    nlb = lba4k[nsid-1] ? nlb_4k : nlb_512;
    offset = (offset_roll < offset_pct) ? 4 * offset_dw : 0;
    near_end = near_end_roll < near_end_pct;
  endfunction
endclass

// Common traffic loop over a set of queues
class tb_traffic_test extends tb_test;
  int queues[$];
  int read_pct = 45;
  int write_pct = 45;
  int max_nlb_512 = 255;
  int max_nlb_4k = 31;
  int offset_pct = 50;
  int near_end_pct = 20;
  int nsids[$];
  int max_outstanding = 0;
  tb_io_item item;

  function new(tb_env env);
    super.new(env);
    nsids = '{1, 2};
    item = new();
  endfunction

  function tb_cmd random_cmd(int sqid);
    item.read_weight = read_pct;
    item.write_weight = write_pct;
    item.nsids = nsids;
    item.nsid_count = nsids.size();
    item.max_nlb_512 = max_nlb_512;
    item.max_nlb_4k = max_nlb_4k;
    item.offset_pct = offset_pct;
    item.near_end_pct = near_end_pct;
    foreach (item.lba4k[n]) item.lba4k[n] = env.be.ns[n].lba4k;
    if (!item.randomize()) begin
      tb_log::error("command randomization failed");
      return env.make_io(`SMB_OPC_FLUSH, sqid, nsids[0], 0);
    end
    return env.make_io(item.opc, sqid, item.nsid, item.nlb, item.offset, item.near_end);
  endfunction

  task run_traffic(int count, int gap_max = 100);
    for (int i = 0; i < count; i++) begin
      tb_cmd c = random_cmd(queues[$urandom%queues.size()]);
      while (max_outstanding > 0 && env.outstanding() >= max_outstanding) env.drv.wait_cycles(8);
      env.drv.submit(c);
      if ((i + 1) % 50 == 0)
        tb_log::info($sformatf("%0d of %0d submitted, %0d outstanding", i + 1, count, env.outstanding()));
      if (gap_max > 0 && tb_chance(30)) env.drv.wait_cycles(tb_urand_range(1, gap_max));
    end
  endtask
endclass

// PRP2 and PRP lists with page-crossing offsets
class test_prp_lists extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
  endfunction

  virtual task body();
    tb_cmd c;
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);
    queues = '{1, 2};

    tb_log::info("128 KiB Read and Write with a list that chains on its last entry");
    c = env.make_io(`SMB_OPC_WRITE, 1, 1, 255, 'h204, 1);
    env.drv.submit(c);
    c = env.make_io(`SMB_OPC_READ, 2, 1, 255, 'h1FC, 1);
    env.drv.submit(c);
    c = env.make_io(`SMB_OPC_READ, 1, 2, 1, 'hFF8, 0);
    env.drv.submit(c);
    env.drain();

    tb_log::info("random lengths and offsets");
    max_outstanding = 24;
    run_traffic(120);
    env.drain();
  endtask
endclass

// Many queues with backpressure on every port
class test_many_queues extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 6_000_000;
    max_nlb_512 = 63;
    max_nlb_4k = 7;
  endfunction

  virtual task body();
    env.hw_reset();
    env.host.arready_pct = 60;
    env.host.rvalid_pct = 70;
    env.host.awready_pct = 60;
    env.host.wready_pct = 60;
    env.host.bvalid_pct = 70;
    env.dram.awready_pct = 50;
    env.dram.wready_pct = 60;
    env.dram.arready_pct = 60;
    env.dram.rvalid_pct = 70;
    env.be.desc_ready_pct = 50;
    env.be.credit_window = 3 * 2080;
    env.be.credit_lost_pct = 30;
    env.bringup(0, 16);
    for (int q = 1; q <= 12; q++) env.drv.create_cq(q, 128, q % 16);
    for (int q = 1; q <= 24; q++) begin
      env.drv.create_sq(q, 64, (q - 1) % 12 + 1);
      queues.push_back(q);
    end
    max_outstanding = 200;
    fork
      begin
        env.drv.wait_cycles(30000);
        tb_log::info("bus master enable low for 3000 cycles");
        env.ctl.cfg_bus_master_en <= 1'b0;
        env.sb.bme_fall = env.ctl.cycle + 1;
        env.drv.wait_cycles(3000);
        env.ctl.cfg_bus_master_en <= 1'b1;
      end
    join_none
    run_traffic(400, 20);
    env.drain(2_000_000);
  endtask
endclass

// Protection information type 1 with PRACT set, 512 B and 4 KiB sectors
class test_pi_type1 extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
    nsids = '{3, 4};
    max_nlb_512 = 63;
    max_nlb_4k = 7;
  endfunction

  virtual task body();
    env.hw_reset();
    env.be.corrupt_guard_pct = 10;
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);
    queues = '{1, 2};
    max_outstanding = 32;
    run_traffic(120);
    env.drain();
  endtask
endclass

// CC.EN cleared in mid-traffic, then enabled again
class test_cc_en_toggle extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
    max_nlb_512 = 63;
    max_nlb_4k = 7;
  endfunction

  virtual task body();
    env.hw_reset();
    env.bringup(0, 4);
    for (int round = 0; round < 3; round++) begin
      bit ok;
      longint cycles;
      if (round > 0) begin
        env.sb.writes_forbidden = 0;
        env.drv.enable(32, 32, 0, ok);
      end
      env.create_io_queues(4, 64, 64, 4);
      queues = '{1, 2, 3, 4};
      run_traffic(60 + 40 * round, 5);
      env.drv.wait_cycles(tb_urand_range(0, 400));
      tb_log::info($sformatf("round %0d: clearing CC.EN with %0d commands outstanding", round,
                             env.outstanding()));
      env.disable_controller(20000, cycles);
      tb_log::info($sformatf("CSTS.RDY fell %0d cycles after CC.EN was cleared", cycles));
    end
    env.sb.writes_forbidden = 0;
    begin
      bit ok;
      env.drv.enable(32, 32, 0, ok);
    end
    env.create_io_queues(2, 64, 64, 4);
    queues = '{1, 2};
    max_nlb_512 = 255;
    run_traffic(40);
    env.drain();
    if (env.sb.quiesce_count != 3)
      tb_log::error($sformatf("%0d quiesce descriptors for 3 disables", env.sb.quiesce_count));
  endtask
endclass

// Hardware reset in mid-traffic
class test_hw_reset extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
    max_nlb_512 = 63;
    max_nlb_4k = 7;
  endfunction

  virtual task body();
    env.hw_reset();
    for (int round = 0; round < 3; round++) begin
      bit [31:0] vs;
      bit [31:0] id;
      bit [31:0] mask;
      env.bringup(0, 4);
      env.create_io_queues(3, 64, 64, 4);
      queues = '{1, 2, 3};
      run_traffic(50, 5);
      env.drv.wait_cycles(tb_urand_range(0, 300));
      tb_log::info($sformatf("round %0d: reset with %0d commands outstanding", round, env.outstanding()));
      env.ctl.rst_n <= 1'b0;
      @(posedge env.ctl.clk);
      env.sb.hw_reset();
      env.drv.reset_queues();
      repeat (tb_urand_range(1, 20)) @(posedge env.ctl.clk);
      env.ctl.rst_n <= 1'b1;
      fork
        env.drv.bar_read(16'(SMB_BAR_VS), vs);
        env.fw.read(16'(SMB_APB_ID), id);
      join
      if (vs != SMB_VS_RESET) tb_log::error($sformatf("VS read in the first cycle after reset: %h", vs));
      if (id != SMB_ID_RESET) tb_log::error($sformatf("ID read in the first cycle after reset: %h", id));
      env.drv.bar_read(16'(SMB_BAR_MSIX_TABLE + 12), mask);
      if (mask != 1) tb_log::error($sformatf("MSI-X vector 0 control after reset: %h", mask));
    end
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);
    queues = '{1, 2};
    run_traffic(40);
    env.drain();
  endtask
endclass

// Refetch and failure on Write data read errors
class test_h2d_poison extends tb_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
  endfunction

  virtual task body();
    tb_err_rule rules[$];
    int counts[$];
    env.hw_reset();
    env.be.credit_from_beats = 1;
    env.be.credit_window = 2200;
    env.be.credit_lost_pct = 50;
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);
    for (int i = 0; i < 40; i++) begin
      int nsid = (i % 4 == 3) ? 4 : (i % 4 == 1) ? 3 : tb_chance(50) ? 1 : 2;
      bit lba4k = env.be.ns[nsid-1].lba4k;
      int nlb = lba4k ? tb_urand_range(0, 7) : tb_urand_range(7, 63);
      tb_cmd c = env.make_io(`SMB_OPC_WRITE, 1 + i % 2, nsid, nlb, tb_chance(50) ? 4 * tb_urand_range(0, 1023) : 0);
      int page = $urandom % c.pages.size();
      int count = (i % 3 == 2) ? 2 : 1;
      int kind = i % 3;
      bit [63:0] lo = c.pages[page] + (page == 0 ? 64'(c.prp1_off) : 0);
      bit [63:0] hi = c.host_addr(c.bytes - 1);
      bit [63:0] line;
      if (hi >> 12 != lo >> 12) hi = {lo[63:12], 12'hFFF};
      line = (nsid == 4 && page == c.pages.size() - 1) ? {hi[63:6], 6'd0} :
          {lo[63:6], 6'd0} + 64'(64 * ($urandom % ((hi - {lo[63:6], 6'd0}) / 64 + 1)));
      if (i % 5 == 4) begin
        env.drv.submit(c);
        continue;
      end
      rules.push_back(env.host.add_rd_rule(line, line + 63, kind, count));
      counts.push_back(count);
      env.ref_model.predict(c);
      if (count == 2) begin
        c.fail_page = page;
        c.exp_status.delete();
        c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
      end
      env.drv.submit(c);
      env.drv.wait_cycles(tb_urand_range(0, 200));
    end
    env.drain();
    begin
      int first = 0;
      int second = 0;
      foreach (rules[i]) begin
        if (rules[i].hits != counts[i])
          tb_log::error($sformatf("injection at %h hit %0d times, expected %0d", rules[i].lo, rules[i].hits,
                                  counts[i]));
        first += rules[i].hits > 0;
        second += rules[i].hits > 1;
      end
      tb_log::info($sformatf("%0d pages refetched, %0d commands failed on a second failure", first, second));
      if (env.fw.count_events(`SMB_EVC_H2D_ROLLBACK) != first || env.fw.count_events(`SMB_EVC_H2D_FAIL) != second)
        tb_log::error($sformatf("error log holds %0d rollback and %0d failure entries, expected %0d and %0d",
                                env.fw.count_events(`SMB_EVC_H2D_ROLLBACK), env.fw.count_events(`SMB_EVC_H2D_FAIL),
                                first, second));
    end
  endtask
endclass

// One CQ held full by the host while other queues run
class test_cq_full extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
    max_nlb_512 = 15;
    max_nlb_4k = 1;
  endfunction

  virtual task body();
    tb_cmd held[$];
    env.hw_reset();
    env.bringup(0, 4);
    env.drv.create_cq(1, 8, 1);
    env.drv.create_sq(1, 64, 1);
    env.create_io_queues(3, 64, 64, 4, 3, 2);
    env.drv.cqs[1].hold = 1;
    for (int i = 0; i < 30; i++) begin
      tb_cmd c = random_cmd(1);
      held.push_back(c);
      env.drv.submit(c);
    end
    queues = '{2, 3, 4};
    run_traffic(120, 10);
    env.drv.wait_cycles(20000);
    begin
      int waited = 0;
      while (waited < 200000) begin
        int others = 0;
        foreach (env.sb.live[k]) if (env.sb.live[k].sqid != 1) others++;
        if (others == 0) break;
        env.drv.wait_cycles(100);
        waited += 100;
      end
      foreach (env.sb.live[k])
        if (env.sb.live[k].sqid != 1)
          tb_log::error($sformatf("%s did not complete while CQ 1 was full", env.sb.live[k].name()));
    end
    begin
      int posted = 0;
      foreach (held[i]) if (held[i].cqe_seen) posted++;
      tb_log::info($sformatf("CQ 1 held full with %0d of %0d CQEs posted", posted, held.size()));
      if (posted != 7) tb_log::error($sformatf("full CQ of 8 entries holds %0d CQEs, expected 7", posted));
    end
    env.drv.release_cq(1);
    env.drain();
  endtask
endclass

// 1,024 commands in flight in round-robin mode
class test_inflight_1024 extends tb_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
  endfunction

  virtual task body();
    env.hw_reset();
    env.bringup(0, 8);
    env.create_io_queues(8, 160, 160, 8);
    env.be.hold = 1;
    for (int i = 0; i < 8 * 150; i++) begin
      int q = 1 + i % 8;
      tb_cmd c = env.make_io(tb_chance(70) ? `SMB_OPC_READ : `SMB_OPC_FLUSH, q, 1, 0);
      env.drv.submit(c, 0);
      if (i % 8 == 7) for (int s = 1; s <= 8; s++) env.drv.ring_sq(s);
    end
    for (int s = 1; s <= 8; s++) env.drv.ring_sq(s);
    begin
      int waited = 0;
      while (env.be.open_cmds < 1024 && waited < 200000) begin
        env.drv.wait_cycles(100);
        waited += 100;
      end
    end
    env.drv.wait_cycles(2000);
    tb_log::info($sformatf("commands open at the back end: %0d (peak %0d)", env.be.open_cmds,
                           env.be.open_cmds_max));
    if (env.be.open_cmds_max != 1024)
      tb_log::error($sformatf("peak of %0d commands in flight, expected 1024", env.be.open_cmds_max));
    env.be.hold = 0;
    env.drain();
  endtask
endclass

// Weighted round robin with urgent queues
class test_wrr_urgent extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
    max_nlb_512 = 31;
    max_nlb_4k = 3;
  endfunction

  virtual task body();
    env.hw_reset();
    env.bringup(1, 8);
    env.drv.set_features(8'h01, {8'd7, 8'd3, 8'd1, 8'd3});
    for (int q = 1; q <= 8; q++) begin
      env.drv.create_cq(q, 64, q % 8);
      env.drv.create_sq(q, 64, q, (q - 1) / 2);
      queues.push_back(q);
    end
    max_outstanding = 120;
    run_traffic(300, 5);
    env.drain();
    class_latency();
  endtask

  // Urgent commands must reach the back end sooner than low-priority ones
  function void class_latency();
    real sum[4];
    int count[4];
    foreach (env.sb.all_cmds[i]) begin
      tb_cmd c = env.sb.all_cmds[i];
      int prio;
      if (c.admin || !c.desc_seen || c.cancelled || c.opc == `SMB_OPC_FLUSH) continue;
      prio = (c.sqid - 1) / 2;
      sum[prio] += real'(c.t_desc - c.t_submit);
      count[prio]++;
    end
    for (int p = 0; p < 4; p++)
      if (count[p] > 0)
        tb_log::info($sformatf("class %0d: %0d commands, mean submit to descriptor %0.1f cycles", p, count[p],
                               sum[p] / count[p]));
    if (count[0] > 0 && count[3] > 0 && sum[0] / count[0] > sum[3] / count[3])
      tb_log::error("urgent commands waited longer than low-priority ones");
  endfunction
endclass

// Target measurements under the fixed-latency host
class tb_perf_test extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
  endfunction

  function void target_mode();
    env.host.set_fixed(320);
    env.dram.set_fast();
    env.be.set_at_once();
    env.drv.cq_db_delay_max = 0;
  endfunction

  function void report_target(string what, real value, string relation, real target);
    bit met = (relation == ">=") ? value >= target : value <= target;
    tb_log::info($sformatf("TARGET %s: %0.2f (target %s %0.0f) %s", what, value, relation, target,
                           met ? "met" : "MISSED"));
    if (!met) tb_log::error($sformatf("target missed: %s %0.2f, target %s %0.0f", what, value, relation, target));
  endfunction

  // Keep a number of equal commands outstanding and measure bytes per cycle
  task stream(bit [7:0] opc, int total, int depth, output real rate);
    tb_cmd cmds[$];
    longint t_start;
    longint t_end;
    longint bytes = 0;
    int warm = 8;
    for (int i = 0; i < total; i++) begin
      tb_cmd c = env.make_io(opc, 1 + i % 4, 1, 255);
      while (env.outstanding() >= depth) @(posedge env.ctl.clk);
      env.drv.submit(c);
      cmds.push_back(c);
    end
    env.drain();
    t_start = cmds[warm-1].t_cqe;
    t_end = cmds[0].t_cqe;
    foreach (cmds[i]) begin
      if (cmds[i].t_cqe > t_end) t_end = cmds[i].t_cqe;
      if (i >= warm) bytes += cmds[i].bytes;
    end
    rate = (t_end > t_start) ? real'(bytes) / real'(t_end - t_start) : 0.0;
  endtask
endclass

class test_perf_seq extends tb_perf_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  // Same stream with host tuples on a protected namespace, PRACT clear and every check on
  task stream_pi(tb_data_model model, bit [7:0] opc, int nsid, int total, int depth, output real rate);
    tb_data_cmd cmds[$];
    longint t_start;
    longint t_end;
    longint bytes = 0;
    int warm = 8;
    for (int i = 0; i < total; i++) begin
      tb_data_cmd c = model.new_cmd(opc, 1 + i % 4, nsid, 255);
      c.prinfo = 4'b0111;
      model.use_prp(c, 0, 0);
      model.use_meta(c, 0, 1);
      if (opc == `SMB_OPC_WRITE) model.host_tuples(c);
      while (env.outstanding() >= depth) @(posedge env.ctl.clk);
      model.submit(c);
      cmds.push_back(c);
    end
    env.drain();
    t_start = cmds[warm-1].t_cqe;
    t_end = cmds[0].t_cqe;
    foreach (cmds[i]) begin
      if (cmds[i].t_cqe > t_end) t_end = cmds[i].t_cqe;
      if (i >= warm && cmds[i].cqe_seen && cmds[i].cqe[123:113] == 0) bytes += cmds[i].bytes;
    end
    rate = (t_end > t_start) ? real'(bytes) / real'(t_end - t_start) : 0.0;
  endtask

  virtual task body();
    real rate;
    tb_data_model model = new(env);
    env.hw_reset();
    target_mode();
    model.set_namespace(9, 0, 2, 1, 2, 16, 64'hFFFF_FFFF_FFFF_0000);
    env.bringup(0, 4);
    env.create_io_queues(4, 64, 64, 4);
    stream(`SMB_OPC_READ, 72, 32, rate);
    report_target("128 KiB sequential reads, bytes per cycle", rate, ">=", 40);
    stream(`SMB_OPC_WRITE, 72, 32, rate);
    report_target("128 KiB sequential writes, bytes per cycle", rate, ">=", 40);
    stream_pi(model, `SMB_OPC_READ, 9, 72, 32, rate);
    report_target("128 KiB sequential reads, 64b Guard, PRACT clear, bytes per cycle", rate, ">=", 40);
    stream_pi(model, `SMB_OPC_WRITE, 9, 72, 32, rate);
    report_target("128 KiB sequential writes, 64b Guard, PRACT clear, bytes per cycle", rate, ">=", 40);
    model.final_check();
  endtask
endclass

class test_perf_small extends tb_perf_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    tb_cmd cmds[$];
    int per_queue = 24;
    longint t_first;
    longint t_last;
    int counted = 0;
    env.hw_reset();
    target_mode();
    env.bringup(0, 16);
    env.drv.set_features(8'h01, 32'd3);
    env.create_io_queues(64, 32, 32, 16);
    for (int round = 0; round < per_queue; round++) begin
      for (int q = 1; q <= 64; q++) begin
        tb_cmd c = env.make_io(`SMB_OPC_READ, q, 1, 0);
        env.drv.submit(c, 0);
        cmds.push_back(c);
      end
      if (round % 8 == 7 || round == per_queue - 1) for (int q = 1; q <= 64; q++) env.drv.ring_sq(q);
    end
    env.drain();
    t_first = -1;
    t_last = 0;
    foreach (cmds[i]) begin
      if (i < 64 * 4) continue;
      if (t_first < 0 || cmds[i].t_cqe < t_first) t_first = cmds[i].t_cqe;
      if (cmds[i].t_cqe > t_last) t_last = cmds[i].t_cqe;
      counted++;
    end
    report_target("512-byte reads over 64 queues, cycles per command",
                  real'(t_last - t_first) / real'(counted - 1), "<=", 24);
  endtask
endclass

class test_perf_urgent extends tb_perf_test;
  localparam int URGENT_SQ = 1;
  localparam int FIRST_OTHER = 2;
  localparam int LAST_OTHER = 128;
  localparam int OTHER_DEPTH = 16;

  bit stop;
  bit quiet;
  bit ringing;

  function new(tb_env env);
    super.new(env);
  endfunction

  // Keep every other SQ full of reads and writes
  task feed();
    while (!stop) begin
      for (int q = FIRST_OTHER; q <= LAST_OTHER && !stop; q++) begin
        int room = env.drv.sq_room(q);
        for (int k = 0; k < room; k++) begin
          tb_cmd c = env.make_io(tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE, q, 1,
                                 tb_chance(75) ? 7 : 31);
          env.drv.submit(c, 0);
        end
        wait (!quiet);
        ringing = 1;
        env.drv.ring_sq(q);
        ringing = 0;
      end
      env.drv.wait_cycles(20);
    end
  endtask

  // Count the other SQs that hold entries in the host's view
  function int queued_sqs();
    int count = 0;
    for (int q = FIRST_OTHER; q <= LAST_OTHER; q++)
      if (env.drv.sqs[q].tail != env.drv.sqs[q].head) count++;
    return count;
  endfunction

  // Ring the urgent SQ and return the cycle its doorbell write is accepted
  task ring_urgent(output longint t0);
    bit [15:0] address = 16'(SMB_BAR_DB_BASE + 8 * URGENT_SQ);
    t0 = -1;
    fork
      env.drv.ring_sq(URGENT_SQ);
      begin
        do @(posedge env.ctl.clk);
        while (!(env.drv.bar.awvalid === 1'b1 && env.drv.bar.awready === 1'b1 &&
                 env.drv.bar.awaddr === address));
        t0 = env.ctl.cycle;
      end
    join
  endtask

  // Time one urgent command on an idle controller, the fixed part of the path
  task measure_idle();
    tb_cmd c = env.make_io(`SMB_OPC_READ, URGENT_SQ, 1, 7);
    longint t0;
    int waited = 0;
    env.drv.submit(c, 0);
    ring_urgent(t0);
    while (!c.desc_seen && waited < 20000) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    if (!c.desc_seen) tb_log::error($sformatf("urgent %s reached no descriptor", c.name()));
    else tb_log::info($sformatf("idle controller: urgent doorbell to descriptor %0d cycles", c.t_desc - t0));
    env.drain();
  endtask

  virtual task body();
    longint worst = 0;
    longint sum = 0;
    int series = 16;
    env.hw_reset();
    target_mode();
    env.bringup(1, 8);
    env.drv.set_features(8'h01, {8'd3, 8'd3, 8'd3, 8'd3});
    env.drv.create_cq(URGENT_SQ, 64, 1);
    env.drv.create_sq(URGENT_SQ, 64, URGENT_SQ, 0);
    for (int q = FIRST_OTHER; q <= LAST_OTHER; q++) begin
      env.drv.create_cq(q, 2 * OTHER_DEPTH, q % 8);
      env.drv.create_sq(q, OTHER_DEPTH, q, 1 + q % 3);
    end
    tb_log::info($sformatf("urgent SQ %0d and %0d other SQs created", URGENT_SQ,
                           LAST_OTHER - FIRST_OTHER + 1));
    measure_idle();
    fork
      feed();
      begin
        env.drv.wait_cycles(20000);
        tb_log::info($sformatf("%0d commands outstanding before the series", env.outstanding()));
        for (int i = 0; i < series; i++) begin
          tb_cmd c = env.make_io(`SMB_OPC_READ, URGENT_SQ, 1, 7);
          longint t0;
          int waited = 0;
          int queued;
          env.drv.submit(c, 0);

          // Hold the other doorbells so that the urgent one is not queued behind them
          quiet = 1;
          wait (!ringing);
          queued = queued_sqs();
          if (queued != LAST_OTHER - FIRST_OTHER + 1)
            tb_log::error($sformatf("only %0d other SQs hold commands at urgent doorbell %0d", queued, i));
          ring_urgent(t0);
          while (!c.desc_seen && waited < 20000) begin
            @(posedge env.ctl.clk);
            waited++;
          end
          quiet = 0;
          if (!c.desc_seen) tb_log::error($sformatf("urgent %s reached no descriptor", c.name()));
          else begin
            longint latency = c.t_desc - t0;
            tb_log::info($sformatf("urgent %0d: doorbell to descriptor %0d cycles, %0d outstanding", i,
                                   latency, env.outstanding()));
            sum += latency;
            if (latency > worst) worst = latency;
          end
          env.drv.wait_cycles(tb_urand_range(500, 1500));
        end
        stop = 1;
      end
    join
    tb_log::info($sformatf("urgent doorbell to descriptor, mean %0.1f cycles over %0d", real'(sum) / series,
                           series));
    report_target("urgent doorbell to descriptor, worst cycles", real'(worst), "<=", 450);
    env.drain(2_000_000);
  endtask
endclass

class test_perf_disable extends tb_perf_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  // Commands admitted and not yet completed
  function int in_flight(tb_cmd cmds[$]);
    int n = 0;
    foreach (cmds[i]) n += cmds[i].desc_seen && !cmds[i].done;
    return n;
  endfunction

  virtual task body();
    int clear_points[3] = '{920, 960, 1000};
    longint worst = 0;
    env.hw_reset();
    target_mode();
    env.bringup(0, 8);
    foreach (clear_points[round]) begin
      tb_cmd cmds[$];
      longint cycles;
      longint read_beats[$];
      longint write_beats[$];
      longint sampled[$];
      int waited = 0;
      bit ok;
      if (round > 0) begin
        env.sb.writes_forbidden = 0;
        env.drv.enable(32, 32, 0, ok);
      end
      env.create_io_queues(8, 400, 400, 8);

      // Fill every queue, then ring them together
      for (int i = 0; i < 8 * 390; i++) begin
        tb_cmd c = env.make_io(tb_chance(70) ? `SMB_OPC_READ : `SMB_OPC_WRITE, 1 + i % 8, 1, tb_urand_range(15, 63));
        env.drv.submit(c, 0);
        cmds.push_back(c);
      end
      for (int s = 1; s <= 8; s++) env.drv.ring_sq(s);

      // Keep the host beat counts of the last 80 cycles
      while (in_flight(cmds) < clear_points[round] && waited < 200000) begin
        env.drv.wait_cycles(10);
        waited += 10;
        read_beats.push_back(env.host.rd_beats);
        write_beats.push_back(env.host.wr_beats);
        sampled.push_back(env.ctl.cycle);
        if (sampled.size() > 8) begin
          void'(read_beats.pop_front());
          void'(write_beats.pop_front());
          void'(sampled.pop_front());
        end
        if (waited % 10000 == 0)
          tb_log::info($sformatf("%0d commands in flight, %0d completed", in_flight(cmds), env.sb.cqes));
      end
      env.drv.wait_cycles(tb_urand_range(0, 20));

      // Data must be moving both ways when CC.EN is cleared
      tb_log::info($sformatf("round %0d: clearing CC.EN with %0d commands in flight, %0d host read and %0d host write beats in the last %0d cycles",
                             round, in_flight(cmds), env.host.rd_beats - read_beats[0],
                             env.host.wr_beats - write_beats[0], env.ctl.cycle - sampled[0]));
      if (in_flight(cmds) < 900) tb_log::error("fewer than 900 commands in flight");
      if (env.host.rd_beats == read_beats[0] || env.host.wr_beats == write_beats[0])
        tb_log::error("data is not moving in both directions");
      env.stop_slack = 4;
      env.disable_controller(40000, cycles);
      tb_log::info($sformatf("round %0d: CSTS.RDY fell %0d cycles after CC.EN was cleared", round, cycles));
      if (cycles < 0 || cycles > worst) worst = (cycles < 0) ? 40000 : cycles;
      env.drv.wait_cycles(2000);
    end
    report_target("CC.EN clear to CSTS.RDY low, worst cycles", real'(worst), "<=", 8000);
  endtask
endclass

// Back-end aborts, DRAM errors, host write errors and list or data read errors
class test_error_mix extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
    max_nlb_512 = 63;
    max_nlb_4k = 7;
  endfunction

  virtual task body();
    bit [63:0] lo = 64'h0000_0040_0000_0000;
    bit [63:0] hi = 64'h0000_007F_FFFF_FFFF;
    env.hw_reset();
    env.sb.infer_read_errors = 1;
    env.be.abort_pct = 8;
    void'(env.dram.add_rd_rule(0, 64'hFF_FFFF_FFFF, tb_err_rule::SLVERR, -1, 2));
    void'(env.dram.add_wr_rule(0, 64'hFF_FFFF_FFFF, tb_err_rule::SLVERR, -1, 20));
    void'(env.host.add_wr_rule(lo, hi, tb_err_rule::SLVERR, -1, 20));
    void'(env.host.add_rd_rule(lo, hi, tb_err_rule::POISON, -1, 2));
    void'(env.host.add_rd_rule(lo, hi, tb_err_rule::DECERR, -1, 1));
    env.bringup(0, 4);
    env.create_io_queues(4, 64, 64, 4);
    queues = '{1, 2, 3, 4};
    max_outstanding = 64;
    run_traffic(300, 20);
    env.drain();
    tb_log::info($sformatf("injected: host read %0d, host write %0d, DRAM read %0d, DRAM write %0d",
                           env.host.rd_rules[0].hits + env.host.rd_rules[1].hits, env.host.wr_rules[0].hits,
                           env.dram.rd_rules[0].hits, env.dram.wr_rules[0].hits));
    begin
      int failed = 0;
      foreach (env.sb.all_cmds[i]) if (env.sb.all_cmds[i].cqe_seen && env.sb.all_cmds[i].cqe[123:113] != 0) failed++;
      tb_log::info($sformatf("%0d commands completed with an error status", failed));
    end
  endtask
endclass

// Delete an I/O SQ with commands in the middle of their data transfers
class test_sq_delete extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
  endfunction

  virtual task body();
    env.hw_reset();
    env.host.rd_lat_min = 100;
    env.host.rd_lat_max = 1500;
    env.bringup(0, 4);
    env.create_io_queues(3, 64, 64, 4);
    for (int round = 0; round < 3; round++) begin
      tb_cmd victims[$];
      for (int i = 0; i < 40; i++) begin
        tb_cmd c = env.make_io(tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE, 3, 1, tb_urand_range(63, 255),
                               4 * tb_urand_range(0, 1023));
        env.drv.submit(c);
        victims.push_back(c);
      end
      queues = '{1, 2};
      max_outstanding = 100;
      run_traffic(30, 0);
      env.drv.wait_cycles(tb_urand_range(200, 4000));

      // Every command of SQ 3 still open may end aborted
      foreach (victims[i]) if (!victims[i].done) victims[i].exp_status.push_back(`SMB_ST_ABORT_SQ_DELETE);
      tb_log::info($sformatf("round %0d: deleting SQ 3 with %0d of its commands open", round,
                             count_open(victims)));
      env.drv.delete_sq(3);

      // Entries never fetched get no CQE, but those returned in queue order well before the deletion must
      begin
        bit in_order = 1;
        foreach (victims[i]) begin
          longint t = env.sb.fetched_at(victims[i]);
          in_order &= t >= 0 && t + 50 < env.fw.last_qop_t;
          if (!victims[i].done && in_order)
            tb_log::error($sformatf("%s: fetched at cycle %0d with every earlier entry, before the deletion at %0d, and never completed",
                                    victims[i].name(), t, env.fw.last_qop_t));
        end
      end
      foreach (victims[i]) begin
        if (!victims[i].done) begin
          victims[i].cancelled = 1;
          env.sb.live.delete(victims[i].sqid * 65536 + victims[i].cid);
        end
      end
      tb_log::info($sformatf("SQ 3 deleted, %0d of its commands never completed", count_open(victims)));
      if (round == 1) begin
        env.drv.delete_cq(3);
        env.drv.create_cq(3, 64, 3);
      end

      // Re-create at once, so stale fetch data would show up as foreign CIDs
      env.drv.create_sq(3, 64, 3);
      env.drain();
    end
    if (env.sb.abort_sq_descs != 3)
      tb_log::error($sformatf("%0d abort-SQ descriptors for 3 deletions", env.sb.abort_sq_descs));
  endtask

  function int count_open(tb_cmd list[$]);
    int n = 0;
    foreach (list[i]) n += !list[i].done;
    return n;
  endfunction
endclass

// Plant one fault at a time in the agents' reports and require the scoreboard to flag it
class test_checker_selftest extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 2_000_000;
    max_nlb_512 = 15;
    max_nlb_4k = 1;
    read_pct = 50;
    write_pct = 50;
  endfunction

  virtual task body();
    int missed = 0;
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);
    queues = '{1, 2};
    for (int k = 1; k <= tb_fault::LAST; k++) begin
      int errors_before = tb_log::errors;
      int quiet = tb_log::max_print;
      tb_fault::kind = k;
      tb_fault::fired = 0;
      tb_log::max_print = 0;
      run_traffic(16, 0);
      env.drain(30000);
      env.sb.forget_leftovers();
      tb_log::max_print = quiet;
      tb_log::info($sformatf("planted fault %0d: fired %0d, %0d errors flagged", k, tb_fault::fired,
                             tb_log::errors - errors_before));
      if (!tb_fault::fired || tb_log::errors == errors_before) missed++;
      tb_log::errors = errors_before;
    end
    tb_fault::kind = tb_fault::NONE;
    if (missed != 0) tb_log::error($sformatf("%0d planted faults went unnoticed", missed));
    run_traffic(16, 0);
    env.drain();
  endtask
endclass

// Vector and function masking with the pending bit
class test_msix_mask extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 1_000_000;
    max_nlb_512 = 15;
    max_nlb_4k = 1;
  endfunction

  task expect_pba(int v, bit value);
    bit [31:0] word;
    env.drv.bar_read(16'(SMB_BAR_MSIX_PBA + 4 * (v / 32)), word);
    if (word[v%32] != value) tb_log::error($sformatf("PBA bit of vector %0d is %0d, expected %0d", v, word[v%32], value));
  endtask

  task expect_messages(int v, int count, string when);
    env.drv.wait_cycles(200);
    if (env.sb.msix_count[v] != count)
      tb_log::error($sformatf("vector %0d: %0d messages %s, expected %0d", v, env.sb.msix_count[v], when, count));
  endtask

  virtual task body();
    int base;
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(1, 64, 64, 4);
    queues = '{1};
    env.msix_exact = 0;

    tb_log::info("vector 1 masked");
    env.drv.msix_mask(1, 1);
    base = env.sb.msix_count[1];
    run_traffic(10, 0);
    env.drain();
    expect_messages(1, base, "while masked");
    expect_pba(1, 1);
    env.drv.msix_mask(1, 0);
    expect_messages(1, base + 1, "after unmasking");
    expect_pba(1, 0);

    tb_log::info("function masked");
    env.ctl.cfg_msix_func_mask <= 1'b1;
    @(posedge env.ctl.clk);
    base = env.sb.msix_count[1];
    run_traffic(10, 0);
    env.drain();
    expect_messages(1, base, "while the function is masked");
    expect_pba(1, 1);
    env.ctl.cfg_msix_func_mask <= 1'b0;
    expect_messages(1, base + 1, "after the function mask cleared");
    expect_pba(1, 0);

    tb_log::info("vector unmasked again");
    base = env.sb.msix_count[1];
    run_traffic(10, 0);
    env.drain();
    if (env.sb.msix_count[1] - base != 10)
      tb_log::error($sformatf("%0d messages for 10 CQEs on an unmasked vector", env.sb.msix_count[1] - base));
  endtask
endclass

// Doorbells to missing queues and out-of-range values are ignored and logged
class test_doorbell_errors extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 1_000_000;
    max_nlb_512 = 15;
    max_nlb_4k = 1;
  endfunction

  virtual task body();
    int reg_events;
    int value_events;
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(1, 16, 16, 4);
    queues = '{1};
    run_traffic(8, 0);
    env.drain();
    env.drv.bar_write(16'(SMB_BAR_DB_BASE + 8 * 5), 1);
    env.drv.bar_write(16'(SMB_BAR_DB_BASE + 8 * 7 + 4), 1);
    env.drv.bar_write(16'(SMB_BAR_DB_BASE + 8 * 1), 20);
    env.drv.bar_write(16'(SMB_BAR_DB_BASE + 8 * 1 + 4), 17);
    env.drv.bar_write(16'(SMB_BAR_DB_BASE + 8 * 1 + 4), (env.drv.cqs[1].head + 5) % 16);
    env.drv.wait_cycles(2000);
    reg_events = env.fw.count_events(`SMB_EVC_DB_INVALID_REG);
    value_events = env.fw.count_events(`SMB_EVC_DB_INVALID_VALUE);
    tb_log::info($sformatf("error log: %0d invalid doorbell register, %0d invalid value", reg_events, value_events));
    if (reg_events != 2 || value_events != 3)
      tb_log::error($sformatf("expected 2 invalid-register and 3 invalid-value entries, got %0d and %0d",
                              reg_events, value_events));
    run_traffic(40, 0);
    env.drain();
  endtask
endclass

// Normal shutdown in mid-traffic, then disable and enable
class test_shutdown extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 2_000_000;
    max_nlb_512 = 63;
    max_nlb_4k = 7;
  endfunction

  virtual task body();
    bit [31:0] csts;
    bit ok;
    longint t0;
    longint cycles;
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(3, 64, 64, 4);
    queues = '{1, 2, 3};
    run_traffic(80, 5);
    tb_log::info($sformatf("shutdown with %0d commands outstanding", env.outstanding()));
    env.drv.bar_write(16'(SMB_BAR_CC), (32'd4 << SMB_CC_IOCQES_SHIFT) | (32'd6 << SMB_CC_IOSQES_SHIFT) |
                                           (32'd1 << SMB_CC_SHN_SHIFT) | SMB_CC_EN_MASK);
    t0 = env.ctl.cycle;
    env.sb.forbid_from = t0 + env.stop_slack;
    env.sb.writes_forbidden = 1;
    do begin
      env.drv.bar_read(16'(SMB_BAR_CSTS), csts);
    end while (((csts >> SMB_CSTS_SHST_SHIFT) & 3) != 2 && env.ctl.cycle - t0 < 20000);
    tb_log::info($sformatf("CSTS %h %0d cycles after CC.SHN was written", csts, env.ctl.cycle - t0));
    if (((csts >> SMB_CSTS_SHST_SHIFT) & 3) != 2) tb_log::error("shutdown did not complete");
    if (!(csts & SMB_CSTS_RDY_MASK)) tb_log::error("CSTS.RDY fell on shutdown");
    env.drv.wait_cycles(500);
    env.disable_controller(20000, cycles);
    env.sb.writes_forbidden = 0;
    env.drv.enable(32, 32, 0, ok);
    env.create_io_queues(3, 64, 64, 4);
    run_traffic(60, 5);
    env.drain();
  endtask
endclass

// Interrupt coalescing by count and time, also with the CQ full
class test_coalesce extends tb_traffic_test;
  localparam int UNIT = 40000;

  function new(tb_env env);
    super.new(env);
    watchdog = 1_000_000;
    max_nlb_512 = 7;
    max_nlb_4k = 1;
  endfunction

  virtual task body();
    tb_cmd held[$];
    int posted;
    env.hw_reset();
    env.bringup(0, 4);
    env.drv.set_features(8'h08, {16'd0, 8'd1, 8'd3});
    env.drv.set_features(8'h09, {15'd0, 1'b1, 16'd2});
    env.sb.coal_thr = 3;
    env.sb.coal_vec[1] = 1;
    env.sb.coal_vec[3] = 1;
    env.drv.create_cq(1, 64, 1);
    env.drv.create_sq(1, 64, 1);
    env.drv.create_cq(2, 64, 2);
    env.drv.create_sq(2, 64, 2);
    env.drv.create_cq(3, 4, 3);
    env.drv.create_sq(3, 16, 3);

    tb_log::info("coalescing vector 1 and plain vector 2");
    for (int i = 0; i < 13; i++) env.drv.submit(random_cmd(1));
    for (int i = 0; i < 5; i++) env.drv.submit(random_cmd(2));
    env.drain();
    env.drv.wait_cycles(UNIT + 2000);
    tb_log::info($sformatf("vector 1: %0d messages for %0d CQEs", env.sb.msix_count[1], env.sb.cqe_count[1]));
    if (env.sb.msix_count[1] < 13 / 4 || env.sb.pending[1] != 0)
      tb_log::error($sformatf("vector 1: %0d messages, %0d CQEs still unannounced", env.sb.msix_count[1],
                              env.sb.pending[1]));

    tb_log::info("coalescing timer on a full CQ");
    env.drv.cqs[3].hold = 1;
    for (int i = 0; i < 3; i++) begin
      tb_cmd c = random_cmd(3);
      env.drv.submit(c);
      held.push_back(c);
    end
    for (int waited = 0; waited < 100000; waited += 100) begin
      posted = 0;
      foreach (held[i]) posted += held[i].cqe_seen;
      if (posted == 3) break;
      env.drv.wait_cycles(100);
    end
    if (posted != 3) tb_log::error($sformatf("%0d of 3 CQEs posted on CQ 3", posted));
    env.drv.wait_cycles(UNIT + 2000);
    if (env.sb.msix_count[3] != 1)
      tb_log::error($sformatf("vector 3 with a full CQ: %0d messages after the aggregation time, expected 1",
                              env.sb.msix_count[3]));
    env.drv.release_cq(3);
    env.drain();
    env.drv.wait_cycles(UNIT + 2000);
  endtask
endclass

// Commands that fail admission or a data-pointer check, between valid ones
class test_admission extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 1_500_000;
    max_nlb_512 = 31;
    max_nlb_4k = 3;
  endfunction

  function tb_cmd bad_cmd(int kind);
    tb_cmd c;
    case (kind)
      0: begin
        c = env.make_io(`SMB_OPC_READ, 1, 1, 7);
        c.opc = 8'h05;
      end
      1: begin
        c = env.make_io(`SMB_OPC_WRITE, 1, 1, 7);
        c.fuse = 2'b01;
      end
      2: begin
        c = env.make_io(`SMB_OPC_READ, 1, 1, 7);
        c.nsid = (tb_chance(50)) ? 0 : 7 + $urandom % 10;
      end
      3: begin
        c = env.make_io(`SMB_OPC_FLUSH, 1, 1, 0);
        c.nsid = 32'hFFFF_FFFF;
      end
      4: begin
        c = env.make_io(`SMB_OPC_WRITE, 1, 2, 3);
        c.slba = env.be.ns[1].size - 2;
      end
      5: c = env.make_io(`SMB_OPC_READ, 1, 1, 256);
      6: c = env.make_io(`SMB_OPC_WRITE, 1, 2, 32);
      7: begin
        c = env.make_io(`SMB_OPC_READ, 1, 1, 7);
        c.psdt = 2'b11;
      end
      8: begin
        c = env.make_io(`SMB_OPC_WRITE, 1, 1, 7);
        c.prp1[1:0] = 2'b10;
      end
      9: begin
        c = env.make_io(`SMB_OPC_READ, 1, 1, 7, 'h800);
        c.prp2[11:0] = 12'h040;
      end
      10: begin
        c = env.make_io(`SMB_OPC_WRITE, 1, 1, 63, 'h100);
        c.prp2[1:0] = 2'b01;
      end
      11: begin
        c = env.make_io(`SMB_OPC_WRITE, 1, 3, 7);
        c.prinfo[3] = 1'b0;
        c.mptr[1:0] = 2'b10;
      end
      default: begin
        c = env.make_io(`SMB_OPC_READ, 1, 1, 7);
      end
    endcase
    return c;
  endfunction

  virtual task body();
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);
    queues = '{2};
    for (int round = 0; round < 3; round++) begin
      for (int kind = 0; kind < 12; kind++) begin
        tb_cmd c = bad_cmd(kind);
        env.ref_model.predict(c);
        if (c.exp_status[0] == `SMB_ST_SUCCESS) tb_log::error($sformatf("kind %0d predicted to pass", kind));
        env.drv.submit(c);
        run_traffic(2, 0);
      end

      // A list entry with an offset passes admission and fails in the walk
      begin
        tb_cmd c = env.make_io(tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE, 1, 1, 63, 'h200);
        bit [63:0] entry = c.list_pages[0] + (c.prp2 & 64'hFFF) + 8;
        env.hmem.write64(entry, env.hmem.read64(entry) | 64'h10);
        env.ref_model.predict(c);
        c.exp_status.delete();
        c.exp_status.push_back(`SMB_ST_PRP_OFFSET);
        env.drv.submit(c);
      end
      env.drain();
    end
  endtask
endclass

// Smallest and largest queues, frequent wraps and back-to-back doorbells
class test_queue_sizes extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
    max_nlb_512 = 15;
    max_nlb_4k = 1;
  endfunction

  virtual task body();
    env.hw_reset();
    env.bringup(0, 8, 2);
    env.drv.create_cq(1, 2, 1);
    env.drv.create_sq(1, 2, 1);
    env.drv.create_cq(2, 3, 2);
    env.drv.create_sq(2, 4, 2);
    env.drv.create_sq(3, 3, 2);
    env.drv.create_cq(4, 16384, 4);
    env.drv.create_sq(4, 16384, 4);
    queues = '{1, 2, 3, 4};
    run_traffic(200, 0);
    env.drain();

    tb_log::info("back-to-back doorbells of single Flushes");
    for (int i = 0; i < 300; i++) env.drv.submit(env.make_io(`SMB_OPC_FLUSH, 4, 1 + i % 2, 0));
    for (int i = 0; i < 60; i++) begin
      env.drv.submit(env.make_io(`SMB_OPC_FLUSH, 2, 1, 0));
      env.drv.submit(env.make_io(`SMB_OPC_FLUSH, 3, 2, 0));
    end
    env.drain();
  endtask
endclass

// Everything at once: backpressure, errors, aborts, PI, tight credit and disables
class test_soak extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 8_000_000;
    max_nlb_512 = 127;
    max_nlb_4k = 15;
    nsids = '{1, 2, 3, 4};
  endfunction

  virtual task body();
    bit [63:0] lo = 64'h0000_0040_0000_0000;
    bit [63:0] hi = 64'h0000_007F_FFFF_FFFF;
    env.hw_reset();
    env.sb.infer_read_errors = 1;
    env.host.arready_pct = 70;
    env.host.rvalid_pct = 75;
    env.host.awready_pct = 70;
    env.host.wready_pct = 70;
    env.host.bvalid_pct = 75;
    env.dram.awready_pct = 60;
    env.dram.wready_pct = 70;
    env.dram.arready_pct = 70;
    env.dram.rvalid_pct = 75;
    env.be.desc_ready_pct = 60;
    env.be.abort_pct = 3;
    env.be.corrupt_guard_pct = 5;
    env.be.credit_window = 2 * 2080;
    env.be.credit_lost_pct = 40;
    void'(env.dram.add_rd_rule(0, 64'hFF_FFFF_FFFF, tb_err_rule::SLVERR, -1, 1));
    void'(env.dram.add_wr_rule(0, 64'hFF_FFFF_FFFF, tb_err_rule::SLVERR, -1, 5));
    void'(env.host.add_wr_rule(lo, hi, tb_err_rule::SLVERR, -1, 5));
    void'(env.host.add_rd_rule(lo, hi, tb_err_rule::POISON, -1, 1));
    env.bringup(0, 8);
    for (int round = 0; round < 3; round++) begin
      bit ok;
      longint cycles;
      if (round > 0) env.drv.enable(32, 32, 0, ok);
      for (int q = 1; q <= 6; q++) env.drv.create_cq(q, 32 + 16 * q, q % 8);
      queues.delete();
      for (int q = 1; q <= 12; q++) begin
        env.drv.create_sq(q, 16 + 8 * q, (q - 1) % 6 + 1);
        queues.push_back(q);
      end
      max_outstanding = 150;
      run_traffic(250, 10);
      if (round < 2) begin
        env.drv.wait_cycles(tb_urand_range(0, 2000));
        tb_log::info($sformatf("round %0d: clearing CC.EN with %0d commands outstanding", round, env.outstanding()));
        env.disable_controller(30000, cycles);
      end
    end
    env.drain(2_000_000);
  endtask
endclass

// Credit for exactly one full protected Write, lost updates and disables in mid-write
class test_credit_tight extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
    read_pct = 10;
    write_pct = 90;
    nsids = '{1, 3};
  endfunction

  virtual task body();
    env.hw_reset();
    env.be.credit_window = 2080;
    env.be.credit_lost_pct = 50;
    env.bringup(0, 4);
    for (int round = 0; round < 4; round++) begin
      bit ok;
      longint cycles;
      if (round > 0) env.drv.enable(32, 32, 0, ok);
      env.create_io_queues(3, 32, 32, 4);
      queues = '{1, 2, 3};
      for (int i = 0; i < 12; i++) env.drv.submit(env.make_io(`SMB_OPC_WRITE, 1 + i % 3, i % 2 ? 3 : 1, 255));
      run_traffic(20, 0);
      if (round < 3) begin
        env.drv.wait_cycles(tb_urand_range(500, 6000));
        tb_log::info($sformatf("round %0d: clearing CC.EN with %0d commands outstanding", round, env.outstanding()));
        env.disable_controller(30000, cycles);
      end
    end
    env.drain(1_000_000);
  endtask
endclass

// Admin data moves both ways with slow host responses and a credit window of one Write
class test_admin_moves extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
    read_pct = 20;
    write_pct = 80;
  endfunction

  virtual task body();
    env.hw_reset();
    env.be.credit_window = 2100;
    env.be.credit_lost_pct = 30;
    env.bringup(0, 4);
    env.create_io_queues(2, 32, 32, 4);
    queues = '{1, 2};

    tb_log::info("Identify with slow write responses");
    env.host.b_lat_min = 300;
    env.host.b_lat_max = 1200;
    repeat (4) env.drv.identify(1);
    env.host.b_lat_min = 2;
    env.host.b_lat_max = 60;

    tb_log::info("firmware downloads into the slot, then full-length Writes");
    for (int i = 0; i < 20; i++) env.drv.fw_download(i % 2 ? 8192 : 4096);
    for (int i = 0; i < 8; i++) env.drv.submit(env.make_io(`SMB_OPC_WRITE, 1 + i % 2, 1, 255));
    env.drain();
    for (int i = 0; i < 6; i++) fork env.drv.fw_download(8192); join_none
    run_traffic(30, 0);
    wait fork;
    env.drain();
  endtask
endclass

// Protection information types 1 to 3 on both sector sizes, with errors on the host side
class test_pi_types extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
    nsids = '{3, 4, 5, 6};
    max_nlb_512 = 255;
    max_nlb_4k = 31;
  endfunction

  virtual task body();
    env.hw_reset();
    env.sb.infer_read_errors = 1;
    env.be.corrupt_guard_pct = 10;
    void'(env.host.add_rd_rule(64'h0000_0040_0000_0000, 64'h0000_007F_FFFF_FFFF, tb_err_rule::POISON, -1, 2));
    env.bringup(0, 4);
    env.create_io_queues(3, 64, 64, 4);
    queues = '{1, 2, 3};
    max_outstanding = 40;
    run_traffic(150, 20);
    env.drain();
  endtask
endclass

// Test selection by name
function automatic tb_test tb_create_test(string name, tb_env env);
  test_admin_bringup t_admin_bringup;
  test_prp1_rw t_prp1_rw;
  test_prp_lists t_prp_lists;
  test_many_queues t_many_queues;
  test_pi_type1 t_pi_type1;
  test_cc_en_toggle t_cc_en_toggle;
  test_hw_reset t_hw_reset;
  test_h2d_poison t_h2d_poison;
  test_cq_full t_cq_full;
  test_inflight_1024 t_inflight_1024;
  test_wrr_urgent t_wrr_urgent;
  test_perf_seq t_perf_seq;
  test_perf_small t_perf_small;
  test_perf_urgent t_perf_urgent;
  test_perf_disable t_perf_disable;
  test_error_mix t_error_mix;
  test_sq_delete t_sq_delete;
  test_checker_selftest t_checker_selftest;
  test_pi_types t_pi_types;
  test_admin_moves t_admin_moves;
  test_credit_tight t_credit_tight;
  test_soak t_soak;
  test_queue_sizes t_queue_sizes;
  test_admission t_admission;
  test_coalesce t_coalesce;
  test_shutdown t_shutdown;
  test_doorbell_errors t_doorbell_errors;
  test_msix_mask t_msix_mask;
  case (name)
    "admin_bringup": begin
      t_admin_bringup = new(env);
      return t_admin_bringup;
    end
    "prp1_rw": begin
      t_prp1_rw = new(env);
      return t_prp1_rw;
    end
    "prp_lists": begin
      t_prp_lists = new(env);
      return t_prp_lists;
    end
    "many_queues": begin
      t_many_queues = new(env);
      return t_many_queues;
    end
    "pi_type1": begin
      t_pi_type1 = new(env);
      return t_pi_type1;
    end
    "cc_en_toggle": begin
      t_cc_en_toggle = new(env);
      return t_cc_en_toggle;
    end
    "hw_reset": begin
      t_hw_reset = new(env);
      return t_hw_reset;
    end
    "h2d_poison": begin
      t_h2d_poison = new(env);
      return t_h2d_poison;
    end
    "cq_full": begin
      t_cq_full = new(env);
      return t_cq_full;
    end
    "inflight_1024": begin
      t_inflight_1024 = new(env);
      return t_inflight_1024;
    end
    "wrr_urgent": begin
      t_wrr_urgent = new(env);
      return t_wrr_urgent;
    end
    "perf_seq": begin
      t_perf_seq = new(env);
      return t_perf_seq;
    end
    "perf_small": begin
      t_perf_small = new(env);
      return t_perf_small;
    end
    "perf_urgent": begin
      t_perf_urgent = new(env);
      return t_perf_urgent;
    end
    "perf_disable": begin
      t_perf_disable = new(env);
      return t_perf_disable;
    end
    "error_mix": begin
      t_error_mix = new(env);
      return t_error_mix;
    end
    "sq_delete": begin
      t_sq_delete = new(env);
      return t_sq_delete;
    end
    "checker_selftest": begin
      t_checker_selftest = new(env);
      return t_checker_selftest;
    end
    "msix_mask": begin
      t_msix_mask = new(env);
      return t_msix_mask;
    end
    "doorbell_errors": begin
      t_doorbell_errors = new(env);
      return t_doorbell_errors;
    end
    "shutdown": begin
      t_shutdown = new(env);
      return t_shutdown;
    end
    "coalesce": begin
      t_coalesce = new(env);
      return t_coalesce;
    end
    "admission": begin
      t_admission = new(env);
      return t_admission;
    end
    "queue_sizes": begin
      t_queue_sizes = new(env);
      return t_queue_sizes;
    end
    "soak": begin
      t_soak = new(env);
      return t_soak;
    end
    "credit_tight": begin
      t_credit_tight = new(env);
      return t_credit_tight;
    end
    "admin_moves": begin
      t_admin_moves = new(env);
      return t_admin_moves;
    end
    "pi_types": begin
      t_pi_types = new(env);
      return t_pi_types;
    end
    default: begin
      tb_test t;
      t = tb_create_recovery_test(name, env);
      if (t == null) t = tb_create_data_test(name, env);
      if (t == null) t = tb_create_review_test(name, env);
      if (t == null) t = tb_create_cov_test(name, env);
      if (t == null) t = tb_create_reset_test(name, env);
      if (t == null) t = tb_create_msix_test(name, env);
      if (t == null) t = tb_create_pif_test(name, env);
      if (t == null) t = tb_create_pif_review_test(name, env);
      if (t == null) t = tb_create_pif_split_test(name, env);
      if (t == null) t = tb_create_zone_test(name, env);
      if (t == null) t = tb_create_zone_review_test(name, env);
      if (t == null) t = tb_create_zone_race_test(name, env);
      if (t == null) t = tb_create_zm_test(name, env);
      if (t == null) t = tb_create_zm_race_test(name, env);
      if (t == null) t = tb_create_zm_stop_test(name, env);
      if (t == null) t = tb_create_copy_test(name, env);
      if (t == null) t = tb_create_copy_pi_test(name, env);
      if (t == null) t = tb_create_copy_stop_test(name, env);
      if (t == null) t = tb_create_copy_cov_test(name, env);
      if (t == null) t = tb_create_order_test(name, env);
      return t;
    end
  endcase
endfunction
