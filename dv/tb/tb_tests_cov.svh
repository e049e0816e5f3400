// Tests that close functional coverage

// Protection types 2 and 3 on the other sector size, PRACT set and clear
class test_pi_formats extends test_pract_clear;
  function new(tb_env env);
    super.new(env);
    watchdog = 8_000_000;
  endfunction

  virtual task body();
    // Swap the sector sizes of namespaces 5 and 6 before firmware loads the table
    env.be.ns[4].lba4k = 1;
    env.be.ns[5].lba4k = 0;
    super.body();

    tb_log::info("PRACT set on type 2 with 4 KiB and type 3 with 512-byte sectors");
    nsids = '{5, 6};
    max_outstanding = 24;
    run_traffic(60, 20);
    env.drain();
  endtask
endclass

// Coalescing vectors under the vector and the function mask
class test_msix_coalesce_mask extends test_msix_mask;
  localparam int UNIT = 40000;

  function new(tb_env env);
    super.new(env);
    watchdog = 2_000_000;
  endfunction

  // Six CQEs while masked pass the threshold of four and stay within the scoreboard's slack
  virtual task body();
    int base;
    env.hw_reset();
    env.bringup(0, 4);
    env.drv.set_features(8'h08, {16'd0, 8'd1, 8'd3});
    env.sb.coal_thr = 3;
    env.sb.coal_vec[1] = 1;
    env.create_io_queues(1, 64, 64, 4);
    queues = '{1};
    env.msix_exact = 0;

    tb_log::info("coalescing vector 1 masked");
    env.drv.msix_mask(1, 1);
    base = env.sb.msix_count[1];
    run_traffic(6, 0);
    env.drain();
    env.drv.wait_cycles(UNIT + 2000);
    expect_messages(1, base, "while masked");
    expect_pba(1, 1);
    env.drv.msix_mask(1, 0);
    expect_messages(1, base + 1, "after unmasking");
    expect_pba(1, 0);

    tb_log::info("coalescing vector 1 under the function mask");
    env.ctl.cfg_msix_func_mask <= 1'b1;
    @(posedge env.ctl.clk);
    base = env.sb.msix_count[1];
    run_traffic(6, 0);
    env.drain();
    env.drv.wait_cycles(UNIT + 2000);
    expect_messages(1, base, "while the function is masked");
    expect_pba(1, 1);
    env.ctl.cfg_msix_func_mask <= 1'b0;
    expect_messages(1, base + 1, "after the function mask cleared");
    expect_pba(1, 0);

    tb_log::info("coalescing vector 1 unmasked");
    run_traffic(10, 0);
    env.drain();
    env.drv.wait_cycles(UNIT + 2000);
    if (env.sb.pending[1] != 0)
      tb_log::error($sformatf("vector 1: %0d CQEs without a message after the aggregation time", env.sb.pending[1]));
  endtask
endclass

// A 64-entry CQ held full by the host
class test_cq_held_full extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 1_000_000;
  endfunction

  virtual task body();
    int waited = 0;
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(1, 64, 64, 4);
    env.drv.cqs[1].hold = 1;
    for (int i = 0; i < 63; i++) env.drv.submit(env.make_io(`SMB_OPC_READ, 1, 1 + i % 2, 0));
    while (env.outstanding() != 0 && waited < 200000) begin
      env.drv.wait_cycles(100);
      waited += 100;
    end
    tb_log::info($sformatf("CQ 1 holds %0d CQEs with the host head at %0d", env.ref_model.cq[1].tail,
                           env.ref_model.cq[1].host_head));
    if (env.ref_model.cq[1].tail != 63) tb_log::error($sformatf("CQ 1 holds %0d CQEs, expected 63", env.ref_model.cq[1].tail));
    env.drv.release_cq(1);
    queues = '{1};
    run_traffic(40, 10);
    env.drain();
  endtask
endclass

// A 16,384-entry CQ held full, then both queues wrapped
class test_queue_max_wrap extends tb_traffic_test;
  localparam int ENTRIES = 16384;

  function new(tb_env env);
    super.new(env);
    watchdog = 6_000_000;
  endfunction

  // Stop waiting at the first error, since the run is long
  task wait_idle(int timeout);
    int waited = 0;
    while (env.outstanding() != 0 && waited < timeout && tb_log::errors == 0) begin
      env.drv.wait_cycles(100);
      waited += 100;
    end
  endtask

  virtual task body();
    tb_cq_model q;
    env.hw_reset();
    env.host.set_fast();
    env.be.set_at_once();
    env.bringup(0, 4);
    env.drv.create_cq(1, ENTRIES, 1);
    env.drv.create_sq(1, ENTRIES, 1);

    tb_log::info($sformatf("%0d one-block Reads with the CQ held", ENTRIES - 1));
    env.drv.cqs[1].hold = 1;
    for (int i = 0; i < ENTRIES - 1 && tb_log::errors == 0; i++) begin
      env.drv.submit(env.make_io(`SMB_OPC_READ, 1, 1 + i % 2, 0), 0);
      if (i % 256 == 255) env.drv.ring_sq(1);
    end
    env.drv.ring_sq(1);
    wait_idle(2_000_000);
    if (tb_log::errors != 0) return;
    q = env.ref_model.cq[1];
    tb_log::info($sformatf("CQ 1: tail %0d, host head %0d, %0d commands outstanding", q.tail, q.host_head,
                           env.outstanding()));
    if (env.outstanding() != 0 || q.tail != ENTRIES - 1)
      tb_log::error($sformatf("CQ 1 holds %0d CQEs, expected %0d", q.tail, ENTRIES - 1));

    tb_log::info("release the CQ and wrap both queues");
    env.drv.release_cq(1);
    for (int i = 0; i < 40; i++) env.drv.submit(env.make_io(`SMB_OPC_READ, 1, 1 + i % 2, 0));
    env.drain();
    if (env.ref_model.cq[1].tail != 39 || env.ref_model.cq[1].phase != 0)
      tb_log::error($sformatf("CQ 1: tail %0d phase %0d after the wrap, expected 39 and 0", env.ref_model.cq[1].tail,
                              env.ref_model.cq[1].phase));
  endtask
endclass

// SLVERR and DECERR on CQE and MSI-X writes and on Read metadata writes
class test_host_write_errors extends tb_data_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task expect_cfs(bit value, string when);
    bit [31:0] csts;
    env.drv.bar_read(16'(SMB_BAR_CSTS), csts);
    if (((csts & SMB_CSTS_CFS_MASK) != 0) != value)
      tb_log::error($sformatf("CSTS.CFS is %0d %s, expected %0d", (csts & SMB_CSTS_CFS_MASK) != 0, when, value));
  endtask

  task expect_code(bit [7:0] code, int count);
    env.drv.wait_cycles(500);
    if (env.fw.count_events(code) != count)
      tb_log::error($sformatf("error log holds %0d entries of code %02h, expected %0d", env.fw.count_events(code), code,
                              count));
  endtask

  virtual task body();
    tb_err_rule rule;
    int injected = 0;
    for (int kind = tb_err_rule::SLVERR; kind <= tb_err_rule::DECERR; kind++) begin
      bit [63:0] base;
      tb_log::info($sformatf("%s on one CQE write", kind == tb_err_rule::SLVERR ? "SLVERR" : "DECERR"));
      start();
      bring_up(1);
      expect_cfs(0, "after reset");
      base = env.drv.cqs[1].base;
      rule = env.host.add_wr_rule(base, base + 64 * 16 - 1, kind, 1);
      run_traffic(8, 0);
      env.drain();
      if (rule.hits != 1) tb_log::error($sformatf("CQE write error injected %0d times, expected 1", rule.hits));
      injected++;
      expect_code(`SMB_EVC_CQE_WRITE_ERR, injected);
      expect_cfs(1, "after a CQE write error");
    end

    // Vector 4 has a message address of its own 64-byte line
    tb_log::info("SLVERR and DECERR on MSI-X messages");
    start();
    env.bringup(0, 8);
    env.drv.create_cq(1, 64, 4);
    env.drv.create_sq(1, 64, 1);
    queues = '{1};
    expect_cfs(0, "after reset");
    injected = 0;
    for (int kind = tb_err_rule::SLVERR; kind <= tb_err_rule::DECERR; kind++) begin
      bit [63:0] addr = env.drv.msix_base + 64'(16 * 4);
      rule = env.host.add_wr_rule(addr, addr + 63, kind, 1);
      run_traffic(4, 0);
      env.drain();
      if (rule.hits != 1) tb_log::error($sformatf("MSI-X write error injected %0d times, expected 1", rule.hits));
      injected++;
      expect_code(`SMB_EVC_MSIX_WRITE_ERR, injected);
    end
    expect_cfs(0, "after MSI-X write errors");

    tb_log::info("DECERR on Read data writes");
    for (int i = 0; i < 4; i++) begin
      tb_cmd r = env.make_io(`SMB_OPC_READ, 1, 1, 15);
      rule = env.host.add_wr_rule(r.pages[0], r.pages[0] + 4095, tb_err_rule::DECERR, 1);
      env.drv.submit(r);
      wait_room(1);
    end
    env.drain();

    tb_log::info("SLVERR and DECERR on Read metadata writes");
    for (int i = 0; i < 8; i++) begin
      int nsid = 7 + i % 2;
      tb_data_cmd c = model.new_cmd(`SMB_OPC_READ, 1, nsid, random_nlb(nsid));
      if (i % 4 < 2) model.use_prp(c, 0, 0);
      else model.use_sgl(c, tb_urand_range(1, 8));
      model.use_meta(c, c.sgl && tb_chance(50));
      model.predict(c);
      c.exp_status.delete();
      c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
      rule = env.host.add_wr_rule({c.meta_addr[63:6], 6'd0}, c.meta_addr + 64'(c.meta_len) - 1, 1 + i % 2, 1);
      model.submit(c);
      wait_room(1);
      if (rule.hits != 1) tb_log::error($sformatf("%s: metadata write error injected %0d times, expected 1", c.name(), rule.hits));
    end
    finish();
  endtask
endclass

// SQE reads that fail twice, once with each kind of error
class test_sqe_fatal extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 1_000_000;
    max_nlb_512 = 15;
    max_nlb_4k = 1;
  endfunction

  virtual task body();
    int fatal = 0;
    for (int kind = tb_err_rule::POISON; kind <= tb_err_rule::DECERR; kind++) begin
      tb_err_rule rule;
      tb_cmd c;
      bit [63:0] line;
      bit [31:0] csts;
      int waited = 0;
      env.hw_reset();
      env.bringup(0, 4);
      env.create_io_queues(1, 16, 16, 4);
      queues = '{1};
      run_traffic(8, 0);
      env.drain();

      tb_log::info($sformatf("SQE read failing twice with error kind %0d", kind));
      line = env.drv.sqs[1].base + 64'(64 * env.drv.sqs[1].tail);
      rule = env.host.add_rd_rule(line, line + 63, kind, 2);
      c = env.make_io(`SMB_OPC_READ, 1, 1, 0);
      env.drv.submit(c);
      while (rule.hits < 2 && waited < 50000) begin
        env.drv.wait_cycles(10);
        waited += 10;
      end
      env.drv.wait_cycles(3000);
      fatal++;
      if (rule.hits != 2) tb_log::error($sformatf("SQE read failed %0d times, expected 2", rule.hits));
      if (c.cqe_seen) tb_log::error($sformatf("%s: CQE for an SQE whose read failed twice", c.name()));
      env.drv.bar_read(16'(SMB_BAR_CSTS), csts);
      if (!(csts & SMB_CSTS_CFS_MASK)) tb_log::error("CSTS.CFS clear after an SQE read failed twice");
      if (env.fw.count_events(`SMB_EVC_SQE_FATAL) != fatal)
        tb_log::error($sformatf("error log holds %0d entries of code 11h, expected %0d",
                                env.fw.count_events(`SMB_EVC_SQE_FATAL), fatal));

      // The dropped command never completes
      env.sb.forget_leftovers();
    end
    env.hw_reset();
  endtask
endclass

// CC.EN clear, CC.SHN and rst_n in each phase of the traffic
class test_control_phases extends tb_traffic_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
  endfunction

  function void default_knobs();
    env.be.hold = 0;
    env.host.rd_lat_min = 20;
    env.host.rd_lat_max = 200;
    env.host.b_lat_min = 2;
    env.host.b_lat_max = 60;
  endfunction

  task bring_up();
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);
    queues = '{1, 2};
  endtask

  // Start traffic that holds the controller in one phase, and wait for the phase
  task enter(int phase);
    int waited = 0;
    if (phase == tb_cov::QUEUED) env.be.hold = 1;
    if (phase == tb_cov::TO_DEVICE || phase == tb_cov::BOTH) begin
      env.host.rd_lat_min = 600;
      env.host.rd_lat_max = 900;
    end
    if (phase == tb_cov::TO_HOST || phase == tb_cov::BOTH) begin
      env.host.b_lat_min = 600;
      env.host.b_lat_max = 900;
    end
    for (int i = 0; i < 8 && phase != tb_cov::IDLE; i++) begin
      bit [7:0] opc = (phase == tb_cov::TO_DEVICE) ? `SMB_OPC_WRITE :
          (phase == tb_cov::BOTH && i % 2 == 1) ? `SMB_OPC_WRITE : `SMB_OPC_READ;
      env.drv.submit(env.make_io(opc, 1 + i % 2, 1, 31));
    end
    while (env.cov.traffic_phase() != phase && waited < 20000) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    if (env.cov.traffic_phase() != phase)
      tb_log::error($sformatf("traffic did not reach phase %0d within %0d cycles", phase, waited));
  endtask

  task shutdown();
    bit [31:0] csts;
    longint t0;
    env.drv.bar_write(16'(SMB_BAR_CC), (32'd4 << SMB_CC_IOCQES_SHIFT) | (32'd6 << SMB_CC_IOSQES_SHIFT) |
                                           (32'd1 << SMB_CC_SHN_SHIFT) | SMB_CC_EN_MASK);
    t0 = env.ctl.cycle;
    env.sb.forbid_from = t0 + env.stop_slack;
    env.sb.writes_forbidden = 1;
    do begin
      env.drv.bar_read(16'(SMB_BAR_CSTS), csts);
    end while (((csts >> SMB_CSTS_SHST_SHIFT) & 3) != 2 && env.ctl.cycle - t0 < 20000);
    if (((csts >> SMB_CSTS_SHST_SHIFT) & 3) != 2) tb_log::error("shutdown did not complete");
  endtask

  virtual task body();
    string events[3] = '{"CC.EN clear", "CC.SHN", "rst_n"};
    env.hw_reset();
    bring_up();
    for (int event_kind = 0; event_kind < 3; event_kind++) begin
      for (int phase = tb_cov::IDLE; phase <= tb_cov::BOTH; phase++) begin
        bit ok;
        longint cycles;
        enter(phase);
        tb_log::info($sformatf("%s in phase %0d with %0d commands outstanding", events[event_kind], phase,
                               env.outstanding()));
        if (event_kind == 2) begin
          env.hw_reset();
          default_knobs();
          bring_up();
          continue;
        end
        if (event_kind == 1) shutdown();
        env.disable_controller(30000, cycles);
        default_knobs();
        env.sb.writes_forbidden = 0;
        env.drv.enable(32, 32, 0, ok);
        env.create_io_queues(2, 64, 64, 4);
      end
    end
    run_traffic(40, 10);
    env.drain();
  endtask
endclass

// Back-end errors and command timeouts in the states the other tests leave out
class test_error_states extends tb_recovery_test;
  localparam int TIMEOUT = 4000;
  localparam int INTERVAL = 2;

  function new(tb_env env);
    super.new(env);
  endfunction

  function tb_cmd expect_status(tb_cmd c, bit [10:0] st);
    env.ref_model.predict(c);
    c.exp_status.delete();
    c.exp_status.push_back(st);
    return c;
  endfunction

  virtual task body();
    tb_cmd c;
    int limit = TIMEOUT + 2 * 1024 * INTERVAL + 500;
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);

    tb_log::info("back-end errors after the data-done of each Write");
    env.be.abort_pct = 100;
    env.be.lat_min = 3000;
    env.be.lat_max = 3000;
    for (int i = 0; i < 4; i++) begin
      c = env.make_io(`SMB_OPC_WRITE, 1, 1, 0);
      env.drv.submit(c);
      wait_for(c, 1, 20000, "data-done");
      if (c.bec_seen) tb_log::error($sformatf("%s: back-end completion before its data-done", c.name()));
    end
    env.drain();
    env.be.abort_pct = 0;
    env.be.lat_min = 5;
    env.be.lat_max = 150;

    set_timeout(TIMEOUT, INTERVAL);
    tb_log::info("timeout of a Write waiting for credit");
    env.be.credit_window = 0;
    env.drv.wait_cycles(50);
    c = expect_status(env.make_io(`SMB_OPC_WRITE, 1, 1, 7), `SMB_ST_INTERNAL_ERROR);
    env.drv.submit(c);
    wait_for(c, 0, 10000, "Write descriptor");
    env.drv.wait_cycles(limit);
    if (stops.abort_tag_count(c) != 1) tb_log::error($sformatf("%s: %0d abort-tag descriptors", c.name(), stops.abort_tag_count(c)));
    else stops.stop_t[c.serial] = stops.abort_tag_t[c.serial];
    env.be.credit_window = 64'd1 << 30;
    wait_done(c);
    stops.check_stop(c);

    // The data-done goes out clean before the timeout, and the CQE then carries 0/06h
    tb_log::info("timeout of a Write after its data-done");
    env.be.hold = 1;
    c = expect_status(env.make_io(`SMB_OPC_WRITE, 2, 1, 7), `SMB_ST_SUCCESS);
    env.drv.submit(c);
    wait_for(c, 1, 20000, "data-done");
    c.exp_status.delete();
    c.exp_status.push_back(`SMB_ST_INTERNAL_ERROR);
    env.drv.wait_cycles(limit);
    if (stops.abort_tag_count(c) != 1) tb_log::error($sformatf("%s: %0d abort-tag descriptors", c.name(), stops.abort_tag_count(c)));
    env.be.hold = 0;
    wait_done(c);

    // Hold the abort-tag on m_desc and the CQE at the host, so the tag is taken after the completion
    tb_log::info("timeout of a Read whose completion arrives while its abort-tag waits");
    env.be.hold = 1;
    c = expect_status(env.make_io(`SMB_OPC_READ, 1, 1, 7), `SMB_ST_INTERNAL_ERROR);
    env.drv.submit(c);
    wait_for(c, 0, 10000, "Read descriptor");
    env.be.desc_ready_pct = 0;
    env.drv.wait_cycles(limit);
    env.host.awready_pct = 0;
    env.be.hold = 0;
    while (!c.bec_seen) @(posedge env.ctl.clk);
    env.be.desc_ready_pct = 80;
    env.drv.wait_cycles(200);
    env.host.awready_pct = 80;
    wait_done(c);
    if (stops.abort_tag_count(c) > 1) tb_log::error($sformatf("%s: %0d abort-tag descriptors", c.name(), stops.abort_tag_count(c)));
    tb_log::info($sformatf("%s: %0d abort-tag descriptor after its completion", c.name(), stops.abort_tag_count(c)));

    rfw.drain_log();
    if (count_code(tb_recovery_reg::EV_TIMEOUT) != 3)
      tb_log::error($sformatf("%0d timeout log entries for 3 timed-out commands", count_code(tb_recovery_reg::EV_TIMEOUT)));
    set_timeout(0, 1024);
    queues = '{1, 2};
    run_traffic(30, 10);
    env.drain();
  endtask
endclass

function automatic tb_test tb_create_cov_test(string name, tb_env env);
  test_pi_formats t_pi_formats;
  test_msix_coalesce_mask t_msix_coalesce_mask;
  test_cq_held_full t_cq_held_full;
  test_queue_max_wrap t_queue_max_wrap;
  test_host_write_errors t_host_write_errors;
  test_sqe_fatal t_sqe_fatal;
  test_control_phases t_control_phases;
  test_error_states t_error_states;
  case (name)
    "pi_formats": begin
      t_pi_formats = new(env);
      return t_pi_formats;
    end
    "msix_coalesce_mask": begin
      t_msix_coalesce_mask = new(env);
      return t_msix_coalesce_mask;
    end
    "cq_held_full": begin
      t_cq_held_full = new(env);
      return t_cq_held_full;
    end
    "queue_max_wrap": begin
      t_queue_max_wrap = new(env);
      return t_queue_max_wrap;
    end
    "host_write_errors": begin
      t_host_write_errors = new(env);
      return t_host_write_errors;
    end
    "sqe_fatal": begin
      t_sqe_fatal = new(env);
      return t_sqe_fatal;
    end
    "control_phases": begin
      t_control_phases = new(env);
      return t_control_phases;
    end
    "error_states": begin
      t_error_states = new(env);
      return t_error_states;
    end
    default: return null;
  endcase
endfunction
