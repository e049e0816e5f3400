// Ordering and handover tests

// Descriptor and completion handshakes at the back-end port, by cycle
class tb_order_be_watch extends tb_be_observer;
  longint desc_t[$];
  bit [127:0] descs[$];
  longint cpl_t[$];
  bit [95:0] cpls[$];

  virtual function void on_desc(bit [127:0] desc, longint now);
    descs.push_back(desc);
    desc_t.push_back(now);
  endfunction

  virtual function void on_cpl(bit [95:0] cpl, longint now);
    cpls.push_back(cpl);
    cpl_t.push_back(now);
  endfunction

  // Cycle of the first descriptor of a type on a tag (any tag when tag is negative), or -1
  function longint first_desc(int dtype, int tag, longint after = 0);
    foreach (descs[i])
      if (descs[i][`SMB_DESC_TYPE] == dtype && (tag < 0 || descs[i][`SMB_DESC_TAG] == tag) && desc_t[i] >= after)
        return desc_t[i];
    return -1;
  endfunction

  function longint first_cpl(int tag, longint after = 0);
    foreach (cpls[i]) if (!cpls[i][`SMB_CPL_QUIESCE] && cpls[i][`SMB_CPL_TAG] == tag && cpl_t[i] >= after) return cpl_t[i];
    return -1;
  endfunction
endclass

// Host data reads and DRAM slot writes, by cycle
class tb_order_port_watch extends tb_axi_observer;
  bit dram;
  bit any_id;
  string report;
  bit [63:0] lo;
  bit [63:0] hi;
  longint ar_t[$];
  bit [63:0] ar_addr[$];
  longint aw_t[$];
  bit [63:0] aw_addr[$];

  function new(bit dram);
    this.dram = dram;
  endfunction

  virtual function void on_ar(string name, tb_rd_req r);
    bit [63:0] a = dram ? r.addr & 64'hFF_FFFF_FFFF : r.addr;
    if ((dram && report == "") || (!any_id && (r.id < `SMB_ID_H2D0 || r.id > `SMB_ID_H2D0 + 7)) || a < lo || a > hi) return;
    ar_t.push_back(r.t_ar_valid);
    ar_addr.push_back(a);
    if (report != "")
      tb_log::error($sformatf("%s: %s read at %h on ID %0d shown at cycle %0d", report, name, a, r.id, r.t_ar_valid));
  endfunction

  virtual function void on_aw(string name, tb_wr_rec w);
    bit [63:0] a = dram ? w.addr & 64'hFF_FFFF_FFFF : w.addr;
    if (a < lo || a > hi) return;
    aw_t.push_back(w.t_aw_valid);
    aw_addr.push_back(a);
    if (report != "")
      tb_log::error($sformatf("%s: %s write at %h on ID %0d shown at cycle %0d", report, name, a, w.id, w.t_aw_valid));
  endfunction

  function void watch(bit [63:0] lo, bit [63:0] hi);
    this.lo = lo;
    this.hi = hi;
    ar_t.delete();
    ar_addr.delete();
    aw_t.delete();
    aw_addr.delete();
  endfunction
endclass

// BAR0 reads offered back to back: single CSTS reads, INCR bursts from CAP and MSI-X
// table reads, each address taken at the edge that takes the previous last beat
class test_bar0_back_to_back extends tb_test;
  localparam int VECTORS = 4;

  function new(tb_env env);
    super.new(env);
    watchdog = 300_000;
  endfunction

  // Register values after bring-up, from the register map
  function bit [31:0] expected(bit [15:0] addr);
    int v = (int'(addr) - SMB_BAR_MSIX_TABLE) / 16;
    bit [63:0] msg = env.drv.msix_base + 64'(16 * v);
    case (addr)
      16'(SMB_BAR_CAP_LO): return SMB_CAP_LO_RESET;
      16'(SMB_BAR_CAP_HI): return SMB_CAP_HI_RESET;
      16'(SMB_BAR_VS): return SMB_VS_RESET;
      16'(SMB_BAR_CSTS): return SMB_CSTS_RDY_MASK;
      default: ;
    endcase
    case (addr % 16)
      0: return msg[31:0];
      4: return msg[63:32];
      8: return 32'h0000_4000 + 32'(v);
      default: return 0;
    endcase
  endfunction

  // Build one series of reads of the given kind
  function void series(int kind, int count, ref bit [15:0] addr[$], ref int beats[$], ref bit [1:0] burst[$]);
    addr = {};
    beats = {};
    burst = {};
    for (int i = 0; i < count; i++) begin
      int pick = (kind == 3) ? $urandom % 3 : kind;
      case (pick)
        0: begin
          addr.push_back(16'(SMB_BAR_CSTS));
          beats.push_back(1);
        end
        1: begin
          addr.push_back(16'(SMB_BAR_CAP_LO));
          beats.push_back(tb_urand_range(2, 3));
        end
        default: begin
          int v = $urandom % VECTORS;
          int first = $urandom % 4;
          addr.push_back(16'(SMB_BAR_MSIX_TABLE + 16 * v + 4 * first));
          beats.push_back(tb_urand_range(1, 4 - first));
        end
      endcase
      burst.push_back(2'b01);
    end
  endfunction

  task run_series(string what, int kind, int rready_pct, bit align);
    bit [15:0] addr[$];
    int beats[$];
    bit [1:0] burst[$];
    bit [31:0] data[$];
    int overlaps;
    int k = 0;
    int wrong = 0;
    series(kind, 48, addr, beats, burst);
    env.drv.bar_read_pipe(addr, beats, burst, rready_pct, align, data, overlaps);
    foreach (addr[i])
      for (int b = 0; b < beats[i]; b++) begin
        bit [31:0] want = expected(addr[i] + 16'(4 * b));
        if (k < data.size() && data[k] !== want && wrong++ < 5)
          tb_log::error($sformatf("%s: read %0d beat %0d at %h returned %h, expected %h", what, i, b, addr[i] + 16'(4 * b),
                                  data[k], want));
        k++;
      end
    if (data.size() != k) tb_log::error($sformatf("%s: %0d beats read, expected %0d", what, data.size(), k));
    tb_log::info($sformatf("%s: %0d reads, %0d addresses taken with the previous last beat", what, addr.size(), overlaps));
    if (overlaps == 0) tb_log::error($sformatf("%s: no address was taken at the edge of the previous last beat", what));
  endtask

  virtual task body();
    env.hw_reset();
    env.bringup(0, VECTORS, 16);
    for (int align = 0; align < 2; align++) begin
      string mode = "offered at once";
      if (align) mode = "aligned";
      run_series($sformatf("CSTS singles, %s, RREADY high", mode), 0, 100, align);
      run_series($sformatf("CAP bursts, %s, RREADY high", mode), 1, 100, align);
      run_series($sformatf("MSI-X table reads, %s, RREADY high", mode), 2, 100, align);
      run_series($sformatf("mixed reads, %s, RREADY high", mode), 3, 100, align);
      run_series($sformatf("CSTS singles, %s, RREADY at 50%%", mode), 0, 50, align);
      run_series($sformatf("CAP bursts, %s, RREADY at 50%%", mode), 1, 50, align);
      run_series($sformatf("MSI-X table reads, %s, RREADY at 50%%", mode), 2, 50, align);
      run_series($sformatf("mixed reads, %s, RREADY at 50%%", mode), 3, 50, align);
    end
    env.drain(20000);
  endtask
endclass

// A Read's command descriptor held at the port for 3,000 cycles under a timeout of 2,000:
// its age counts from the handshake
class test_timeout_handshake extends tb_recovery_test;
  localparam int TIMEOUT = 2000;
  localparam int INTERVAL = 3;
  localparam int HELD = 3000;
  tb_order_be_watch be_watch;

  function new(tb_env env);
    super.new(env);
    watchdog = 200_000;
    be_watch = new();
    env.be.observers.push_back(be_watch);
  endfunction

  task one_read(int round);
    tb_cmd c = env.make_io(`SMB_OPC_READ, 1, 1, 7);
    longint t_offer;
    longint t_abort;
    longint latest;
    int waited = 0;
    env.ref_model.predict(c);
    c.exp_status.delete();
    c.exp_status.push_back(`SMB_ST_INTERNAL_ERROR);

    // Offer the descriptor with the port held, then take it
    env.be.desc_ready_pct = 0;
    env.be.hold = 1;
    env.drv.submit(c);
    while (!(env.be.vif.desc_valid === 1'b1 && env.be.vif.desc_data[`SMB_DESC_TYPE] == `SMB_DT_CMD) && waited < 20000) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    t_offer = env.ctl.cycle;
    tb_log::info($sformatf("round %0d: %s descriptor offered, port held for %0d cycles", round, c.name(), HELD));
    while (env.ctl.cycle - t_offer < HELD) @(posedge env.ctl.clk);
    env.be.desc_ready_pct = 100;
    wait_for(c, 0, 100, "command descriptor");
    if (!c.desc_seen) return;
    tb_log::info($sformatf("round %0d: descriptor taken at cycle %0d", round, c.t_desc));

    // Expect the abort-tag no sooner than the timeout and no later than a sweep and a period after it
    latest = c.t_desc + TIMEOUT + 1025 * INTERVAL + 16;
    while (stops.abort_tag_count(c) == 0 && env.ctl.cycle < latest + 200) @(posedge env.ctl.clk);
    if (stops.abort_tag_count(c) == 0)
      tb_log::error($sformatf("%s: no abort-tag descriptor by cycle %0d, taken at %0d with CMD_TIMEOUT %0d", c.name(),
                              env.ctl.cycle, c.t_desc, TIMEOUT));
    else begin
      t_abort = stops.abort_tag_t[c.serial];
      tb_log::info($sformatf("round %0d: abort-tag descriptor %0d cycles after the handshake", round, t_abort - c.t_desc));
      if (t_abort - c.t_desc < TIMEOUT)
        tb_log::error($sformatf("%s: abort-tag descriptor at cycle %0d, %0d cycles after its descriptor was taken at %0d, expected no timeout before %0d",
                                c.name(), t_abort, t_abort - c.t_desc, c.t_desc, c.t_desc + TIMEOUT));
      if (t_abort > latest)
        tb_log::error($sformatf("%s: abort-tag descriptor at cycle %0d, expected by %0d", c.name(), t_abort, latest));
    end
    env.be.hold = 0;
    wait_done(c, 20000);
    expect_cqe(c, `SMB_ST_INTERNAL_ERROR, $sformatf("round %0d", round));
  endtask

  virtual task body();
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(1, 64, 64, 4);
    set_timeout(TIMEOUT, INTERVAL);
    for (int round = 0; round < 3; round++) one_read(round);
    rfw.drain_log();
    if (count_code(tb_recovery_reg::EV_TIMEOUT) != 3)
      tb_log::error($sformatf("%0d timeout log entries for 3 timed-out Reads", count_code(tb_recovery_reg::EV_TIMEOUT)));
    set_timeout(0, INTERVAL);
    env.drain(20000);
  endtask
endclass

// Writes whose command descriptor is held at the port move no data before the handshake
class test_write_after_handover extends tb_recovery_test;
  tb_order_port_watch host_reads;
  tb_order_port_watch dram_writes;

  function new(tb_env env);
    super.new(env);
    watchdog = 300_000;
    host_reads = new(0);
    dram_writes = new(1);
    env.host.observers.push_back(host_reads);
    env.dram.observers.push_back(dram_writes);
  endfunction

  task one_write(int nsid, int nlb, int offset, int held);
    tb_cmd c = env.make_io(`SMB_OPC_WRITE, 1, nsid, nlb, offset);
    longint t_offer;
    int waited = 0;
    bit [63:0] slots_hi = 64'(env.be.data_base) + (64'd1024 << `SMB_SLOT_SHIFT) - 1;
    host_reads.watch(c.pages[0], c.pages[$] + 4095);
    dram_writes.watch(64'(env.be.data_base), slots_hi);

    // Hold the port while the descriptor is offered
    env.be.desc_ready_pct = 0;
    env.drv.submit(c);
    while (!(env.be.vif.desc_valid === 1'b1 && env.be.vif.desc_data[`SMB_DESC_TYPE] == `SMB_DT_CMD) && waited < 20000) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    t_offer = env.ctl.cycle;
    while (env.ctl.cycle - t_offer < held) @(posedge env.ctl.clk);
    env.be.desc_ready_pct = 100;
    wait_for(c, 0, 100, "command descriptor");
    wait_done(c, 50000);
    tb_log::info($sformatf("%s of %0d bytes: offered at %0d, taken at %0d, %0d data reads, %0d DRAM bursts", c.name(),
                           c.bytes, t_offer, c.t_desc, host_reads.ar_t.size(), dram_writes.aw_t.size()));

    // Expect every data read and slot write after the handshake
    if (host_reads.ar_t.size() == 0) tb_log::error($sformatf("%s: no host data read seen", c.name()));
    foreach (host_reads.ar_t[i])
      if (!c.desc_seen || host_reads.ar_t[i] <= c.t_desc) begin
        tb_log::error($sformatf("%s: host data read at %h shown at cycle %0d, its command descriptor was taken at cycle %0d",
                                c.name(), host_reads.ar_addr[i], host_reads.ar_t[i], c.t_desc));
        break;
      end
    foreach (dram_writes.aw_t[i])
      if (!c.desc_seen || dram_writes.aw_t[i] <= c.t_desc) begin
        tb_log::error($sformatf("%s: DRAM write at %h shown at cycle %0d, its command descriptor was taken at cycle %0d",
                                c.name(), dram_writes.aw_addr[i], dram_writes.aw_t[i], c.t_desc));
        break;
      end
  endtask

  virtual task body();
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(1, 64, 64, 4);
    one_write(1, 15, 0, 3000);
    one_write(2, 1, 0, 600);
    one_write(3, 15, 512, 2000);
    one_write(1, 255, 64, 1500);
    env.drain(20000);
  endtask
endclass

// Failed read beats on one host line, by cycle
class tb_order_error_watch extends tb_axi_observer;
  bit [63:0] line;
  longint beat_t[$];

  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    if ((resp != 2'b00 || poison) && r.addr <= line && r.addr + 64'(64 * r.len) > line) beat_t.push_back(r.t_ar);
  endfunction
endclass

// A Write's failed data-done and its back-end error completion taken in one cycle, and
// one cycle apart either way, with the descriptor port always ready
class test_cpl_datadone_same_cycle extends tb_recovery_test;
  tb_order_be_watch be_watch;
  tb_order_error_watch error_watch;
  int lag = 8;
  int reached[3];

  function new(tb_env env);
    super.new(env);
    watchdog = 600_000;
    be_watch = new();
    error_watch = new();
    env.be.observers.push_back(be_watch);
    env.host.observers.push_back(error_watch);
  endfunction

  function string case_name(int delta);
    if (delta < 0) return "completion a cycle ahead";
    if (delta > 0) return "completion a cycle behind";
    return "completion in the same cycle";
  endfunction

  // Run one 6 KiB Write whose last line fails twice and offer its 280h completion lag
  // cycles after the second failure; return the completion's cycle less the data-done's
  task one_write(int delta, output int seen);
    tb_cmd c = env.make_io(`SMB_OPC_WRITE, 1, 1, 11);
    bit [63:0] line = c.host_addr(c.bytes - 64);
    tb_err_rule rule = env.host.add_rd_rule(line, line + 63, tb_err_rule::SLVERR, 2);
    string what = case_name(delta);
    int waited = 0;
    longint t_fail;
    longint t_dd;
    longint t_cpl;
    bit [10:0] want;
    tb_be_job job;
    seen = 99;
    env.ref_model.predict(c);
    c.fail_page = c.pages.size() - 1;
    c.exp_status.delete();
    c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
    c.exp_status.push_back(`SMB_ST_WRITE_FAULT);
    error_watch.line = line;
    error_watch.beat_t.delete();

    // Wait for the second failed read of the line
    env.be.hold = 1;
    env.drv.submit(c);
    wait_for(c, 0, 20000, "command descriptor");
    while (error_watch.beat_t.size() < 2 && waited < 40000) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    if (error_watch.beat_t.size() < 2) begin
      tb_log::error($sformatf("%s: %s: %0d failed reads of %h", what, c.name(), error_watch.beat_t.size(), line));
      env.be.hold = 0;
      return;
    end
    t_fail = env.ctl.cycle;
    foreach (env.be.jobs[i]) if (env.be.jobs[i].tag == c.tag) job = env.be.jobs[i];
    if (job == null) begin
      tb_log::error($sformatf("%s: %s: the back end holds no job for tag %0d", what, c.name(), c.tag));
      env.be.hold = 0;
      return;
    end

    // Offer the completion at the chosen cycle
    while (env.ctl.cycle < t_fail + lag + delta) @(posedge env.ctl.clk);
    @(negedge env.ctl.clk);
    job.status = `SMB_ST_WRITE_FAULT;
    job.wait_dd = 0;
    job.due = 0;
    env.be.hold = 0;
    wait_done(c, 20000);

    // Expect the completion's status when it is taken no later than the data-done
    t_dd = be_watch.first_desc(`SMB_DT_DATA_DONE, c.tag, c.t_desc);
    t_cpl = be_watch.first_cpl(c.tag, c.t_desc);
    if (t_dd < 0 || t_cpl < 0) begin
      tb_log::error($sformatf("%s: %s: completion at cycle %0d, data-done at %0d", what, c.name(), t_cpl, t_dd));
      return;
    end
    seen = int'(t_cpl - t_dd);
    want = (t_cpl <= t_dd) ? `SMB_ST_WRITE_FAULT : `SMB_ST_DATA_XFER_ERROR;
    tb_log::info($sformatf("%s: %s data-done %03h taken at cycle %0d, completion 280h at cycle %0d, CQE %03h", what,
                           c.name(), c.dd_status, t_dd, t_cpl, c.cqe[123:113]));
    if (rule.hits != 2) tb_log::error($sformatf("%s: %s: read error injected %0d times, expected 2", what, c.name(), rule.hits));
    if (c.dd_status != `SMB_ST_DATA_XFER_ERROR)
      tb_log::error($sformatf("%s: %s: data-done status %03h, expected 004h", what, c.name(), c.dd_status));
    if (c.cqe_seen && c.cqe[123:113] != want)
      tb_log::error($sformatf("%s: %s: CQE status %03h at cycle %0d, expected %03h (completion at cycle %0d, data-done at %0d)",
                              what, c.name(), c.cqe[123:113], c.t_cqe, want, t_cpl, t_dd));
  endtask

  virtual task body();
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(1, 64, 64, 4);
    env.be.set_at_once();
    env.host.rd_lat_min = 40;
    env.host.rd_lat_max = 40;
    env.host.rvalid_pct = 100;
    env.host.arready_pct = 100;
    env.host.interleave = 0;

    // Move the offer feed_end each spacing has been hit twice
    for (int delta = -1; delta <= 1; delta++)
      for (int tries = 0; tries < 12 && reached[delta+1] < 2; tries++) begin
        int seen;
        one_write(delta, seen);
        if (seen == delta) reached[delta+1]++;
        else if (seen != 99) lag += delta - seen;
      end
    for (int delta = -1; delta <= 1; delta++)
      if (reached[delta+1] < 2)
        tb_log::error($sformatf("%s: reached %0d times in 12 Writes", case_name(delta), reached[delta+1]));
    env.drain(20000);
  endtask
endclass

// Firmware that leaves one admin opcode popped and unanswered
class tb_fw_park extends tb_fw_recovery;
  bit [7:0] park_opc = 8'h02;
  bit parking;
  int parked_tag = -1;

  function new(tb_fw_model base);
    super.new(base);
  endfunction

  virtual task handle(int tag, bit [31:0] dw[16]);
    if (parking && dw[0][7:0] == park_opc) begin
      parked_tag = tag;
      parking = 0;
      tb_log::info($sformatf("firmware holds admin opcode %02h on tag %0d", park_opc, tag));
      return;
    end
    super.handle(tag, dw);
  endtask
endclass

// Firmware move, queue operation, Abort and completion requests written after a quiesce
// or a shutdown has completed are ignored, and the next enable runs clean
class test_fw_after_disable extends tb_traffic_test;
  localparam int QUIESCE = 0;
  localparam int SHUTDOWN = 1;
  localparam int STALE_QID = 7;
  localparam int WATCH = 2000;
  tb_fw_park pfw;
  tb_order_port_watch host_watch;
  tb_order_port_watch dram_watch;

  function new(tb_env env);
    super.new(env);
    watchdog = 600_000;
    pfw = new(env.fw);
    env.fw = pfw;
    host_watch = new(0);
    host_watch.any_id = 1;
    dram_watch = new(1);
    env.host.observers.push_back(host_watch);
    env.dram.observers.push_back(dram_watch);
  endfunction

  // Read a firmware register and expect its busy bit clear
  task expect_idle(int unsigned addr, bit [31:0] mask, string reg_name, string what);
    bit [31:0] value;
    pfw.read(16'(addr), value);
    if (value & mask) tb_log::error($sformatf("%s: %s reads %h, busy with a request written while stopped", what, reg_name, value));
  endtask

  // Run one stop with a queue operation, an Abort and the given move (-1 none, 0 slot to
  // host, 1 host to slot) and completion
  task one_round(int stop, int move, bit with_cpl);
    bit from_host = move == 1;
    string what = "after quiesce";
    tb_cmd c = env.drv.new_admin(8'h02, {16'd1023, 16'h0001}, 0);
    bit [63:0] qbase = env.drv.qalloc.pages(1);
    bit [63:0] slot;
    bit [31:0] csts;
    bit [31:0] value;
    longint cycles;
    longint t_stop;
    int waited = 0;
    bit ok;

    // Name the round
    if (stop == SHUTDOWN) what = "after shutdown";
    what = {what, ", queue operation, Abort"};
    if (move == 0) what = {what, ", slot-to-host move"};
    if (move == 1) what = {what, ", host-to-slot move"};
    if (with_cpl) what = {what, ", completion"};

    // Leave an admin command with a 4 KiB buffer with firmware
    c.to_host = !from_host;
    c.bytes = 4096;
    c.prp1_off = 0;
    c.pages.push_back(env.drv.dalloc.page());
    c.prp1 = c.pages[0];
    c.sqid = 0;
    pfw.parked_tag = -1;
    pfw.parking = 1;
    env.ref_model.predict(c);
    env.drv.submit(c);
    while (pfw.parked_tag < 0 && waited < 20000) begin
      env.drv.wait_cycles(10);
      waited += 10;
    end
    if (pfw.parked_tag < 0) begin
      tb_log::error($sformatf("%s: firmware never popped the admin command", what));
      return;
    end
    slot = 64'(env.be.data_base) + (64'(pfw.parked_tag) << `SMB_SLOT_SHIFT);

    // Stop the controller
    if (stop == QUIESCE) env.disable_controller(20000, cycles);
    else begin
      env.drv.bar_write(16'(SMB_BAR_CC), (32'd4 << SMB_CC_IOCQES_SHIFT) | (32'd6 << SMB_CC_IOSQES_SHIFT) |
                                             (32'd1 << SMB_CC_SHN_SHIFT) | SMB_CC_EN_MASK);
      t_stop = env.ctl.cycle;
      env.sb.forbid_from = t_stop + env.stop_slack;
      env.sb.writes_forbidden = 1;
      do env.drv.bar_read(16'(SMB_BAR_CSTS), csts);
      while (((csts >> SMB_CSTS_SHST_SHIFT) & 3) != 2 && env.ctl.cycle - t_stop < 20000);
      if (((csts >> SMB_CSTS_SHST_SHIFT) & 3) != 2) tb_log::error($sformatf("%s: shutdown did not complete", what));
    end
    t_stop = env.ctl.cycle;
    host_watch.watch(c.pages[0], c.pages[0] + 4095);
    dram_watch.watch(slot, slot + (64'd1 << `SMB_SLOT_SHIFT) - 1);
    host_watch.report = $sformatf("%s: stopped at cycle %0d, the stopped command's buffer sees a host", what, t_stop);
    dram_watch.report = $sformatf("%s: stopped at cycle %0d, the slot of tag %0d sees a DRAM", what, t_stop, pfw.parked_tag);
    tb_log::info($sformatf("%s: stopped, firmware writes its requests for tag %0d", what, pfw.parked_tag));

    // Write each request as firmware still working on the command would
    if (move >= 0) begin
      pfw.write(16'(SMB_APB_MOVE_TAG), 32'(pfw.parked_tag));
      pfw.write(16'(SMB_APB_MOVE_OFFSET), 0);
      pfw.write(16'(SMB_APB_MOVE_LEN), 256);
      pfw.write(16'(tb_recovery_reg::MOVE_BUFLEN), 4096);
      pfw.write(16'(SMB_APB_MOVE_CMD), 32'(from_host));
    end
    pfw.write(16'(SMB_APB_QOP_BASE_LO), qbase[31:0]);
    pfw.write(16'(SMB_APB_QOP_BASE_HI), qbase[63:32]);
    pfw.write(16'(SMB_APB_QOP_SIZE), 63);
    pfw.write(16'(SMB_APB_QOP_ATTR), (32'd1 << SMB_QOP_ATTR_VECTOR_SHIFT) | (32'd1 << SMB_QOP_ATTR_IEN_SHIFT));
    pfw.write(16'(SMB_APB_QOP_CMD), 32'(QOP_CREATE_CQ) | (32'(STALE_QID) << SMB_QOP_CMD_QID_SHIFT));
    pfw.write(16'(tb_recovery_reg::ABORT_REQ), {c.cid, 8'd0, 8'd0});
    if (with_cpl) pfw.complete(pfw.parked_tag, 0, 0);
    env.drv.wait_cycles(200);
    expect_idle(SMB_APB_MOVE_CMD, 32'h8000, "MOVE_CMD", what);
    expect_idle(tb_recovery_reg::ABORT_REQ, tb_recovery_reg::BUSY_MASK, "ABORT_REQ", what);
    expect_idle(SMB_APB_QOP_STATUS, SMB_QOP_STATUS_BUSY_MASK | SMB_QOP_STATUS_DONE_MASK, "QOP_STATUS", what);
    pfw.write(16'(SMB_APB_QOP_STATUS), SMB_QOP_STATUS_DONE_MASK);

    // Enable again, clearing CC.EN first after a shutdown
    if (stop == SHUTDOWN) env.disable_controller(20000, cycles);
    env.sb.writes_forbidden = 0;
    env.drv.enable(32, 32, 0, ok);
    tb_log::info($sformatf("%s: enabled again", what));
    env.drv.wait_cycles(WATCH);

    // Expect nothing of the stale requests after the enable
    host_watch.report = "";
    dram_watch.report = "";
    pfw.read(16'(SMB_APB_MOVE_DONE), value);
    if (value & SMB_MOVE_DONE_VALID_MASK)
      tb_log::error($sformatf("%s: MOVE_DONE reads %h after the enable, a result of a move written while stopped", what, value));
    pfw.read(16'(tb_recovery_reg::ABORT_ANS), value);
    if (value & tb_recovery_reg::VALID_MASK)
      tb_log::error($sformatf("%s: ABORT_ANS reads %h after the enable, an answer to a request written while stopped", what, value));
    expect_idle(SMB_APB_MOVE_CMD, 32'h8000, "MOVE_CMD", {what, ", after the enable"});
    expect_idle(tb_recovery_reg::ABORT_REQ, tb_recovery_reg::BUSY_MASK, "ABORT_REQ", {what, ", after the enable"});

    // Expect the queue of the stale request to be free, and to work
    env.drv.create_cq(STALE_QID, 64, 1, 1, 0);
    if (!env.drv.cqs[STALE_QID].created)
      tb_log::error($sformatf("%s: Create CQ %0d failed after the enable at cycle %0d", what, STALE_QID, env.ctl.cycle));
    else begin
      env.drv.create_sq(STALE_QID, 64, STALE_QID);
      queues = '{STALE_QID};
      run_traffic(12, 20);
      env.drain(50000);
    end
  endtask

  virtual task body();
    env.hw_reset();
    env.bringup(0, 4);

    // Run the moves and completions last, since a checker may stop the run at them
    one_round(QUIESCE, -1, 0);
    one_round(SHUTDOWN, -1, 0);
    one_round(QUIESCE, 1, 0);
    one_round(SHUTDOWN, 0, 0);
    one_round(SHUTDOWN, 1, 0);
    one_round(QUIESCE, 0, 0);
    one_round(QUIESCE, -1, 1);
    one_round(SHUTDOWN, -1, 1);
  endtask
endclass

// Back-end completions of probe Reads, by cycle
class tb_order_cpl_watch extends tb_be_observer;
  tb_scoreboard sb;
  longint cpl_t[int];

  function new(tb_scoreboard sb);
    this.sb = sb;
  endfunction

  virtual function void on_cpl(bit [95:0] cpl, longint now);
    int tag = cpl[`SMB_CPL_TAG];
    if (cpl[`SMB_CPL_QUIESCE] || !sb.by_tag.exists(tag)) return;
    cpl_t[sb.by_tag[tag].serial] = now;
  endfunction
endclass

// Fourteen SQs kept full of Flushes, completed a cycle after their descriptors, so that
// completions come faster than CQEs leave. Probe Reads among them must each get their CQE
// within 1,024 other CQEs of their last event, and every SQ must keep fetching.
class test_cqe_fairness extends tb_traffic_test;
  localparam int FEED = 40000;
  localparam int BOUND = 1024;
  localparam int PROBE_EVERY = 8;
  int sq_ids[$] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 17, 18};
  tb_order_cpl_watch cpl_watch;
  tb_cmd probes[$];
  longint cqe_t[$];

  function new(tb_env env);
    super.new(env);
    watchdog = 400_000;
    cpl_watch = new(env.sb);
    env.be.observers.push_back(cpl_watch);
  endfunction

  task feed(int q, longint feed_end);
    int n = 0;
    while (env.ctl.cycle < feed_end) begin
      while (env.drv.sq_room(q) > 0) begin
        tb_cmd c;
        if (n++ % PROBE_EVERY == PROBE_EVERY - 1) begin
          c = env.make_io(`SMB_OPC_READ, q, 1, 0);
          probes.push_back(c);
        end else c = env.make_io(`SMB_OPC_FLUSH, q, 1, 0);
        env.drv.submit(c, 0);
      end
      env.drv.ring_sq(q);
      env.drv.wait_cycles(30);
    end
  endtask

  // CQE write addresses issued before cycle t
  function int posted_before(longint t);
    int lo = 0;
    int hi = cqe_t.size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (cqe_t[mid] < t) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  virtual task body();
    longint feed_end;
    longint worst = 0;
    int late = 0;
    env.hw_reset();
    env.bringup(0, 16);
    env.drv.set_features(8'h01, 32'd2);
    foreach (sq_ids[i]) begin
      env.drv.create_cq(sq_ids[i], 64, sq_ids[i] % 16);
      env.drv.create_sq(sq_ids[i], 128, sq_ids[i]);
    end

    // Fast host and back end, so the CQE writes are the bottleneck
    env.host.fixed_mode = 0;
    env.host.rd_lat_min = 20;
    env.host.rd_lat_max = 20;
    env.host.rvalid_pct = 100;
    env.host.arready_pct = 100;
    env.host.awready_pct = 100;
    env.host.wready_pct = 100;
    env.host.bvalid_pct = 100;
    env.host.b_lat_min = 2;
    env.host.b_lat_max = 2;
    env.be.set_at_once();
    env.be.lat_min = 1;
    env.be.lat_max = 1;
    env.be.at_once = 0;
    env.drv.cq_db_delay_max = 0;

    feed_end = env.ctl.cycle + FEED;
    tb_log::info($sformatf("feeding %0d SQs for %0d cycles", sq_ids.size(), FEED));
    foreach (sq_ids[i]) begin
      fork
        automatic int q = sq_ids[i];
        feed(q, feed_end);
      join_none
    end
    while (env.ctl.cycle < feed_end) begin
      env.drv.wait_cycles(5000);
      tb_log::info($sformatf("%0d CQEs, %0d commands outstanding", env.sb.cqes, env.outstanding()));
    end
    env.drv.wait_cycles(100);
    env.drain(100000);
    foreach (env.sb.all_cmds[i]) if (env.sb.all_cmds[i].cqe_seen) cqe_t.push_back(env.sb.all_cmds[i].t_cqe);
    cqe_t.sort();

    // Count the CQEs posted between each probe's last event and its own CQE
    foreach (probes[i]) begin
      tb_cmd c = probes[i];
      longint ready;
      longint others;
      if (!c.cqe_seen || !cpl_watch.cpl_t.exists(c.serial)) continue;
      ready = cpl_watch.cpl_t[c.serial];
      if (c.last_b > ready) ready = c.last_b;
      others = posted_before(c.t_cqe) - posted_before(ready + 1);
      if (others > worst) worst = others;
      if (others > BOUND && late++ < 10)
        tb_log::error($sformatf("%s on tag %0d: ready at cycle %0d (completion %0d, last data response %0d), CQE at cycle %0d after %0d other CQEs, expected at most %0d",
                                c.name(), c.tag, ready, cpl_watch.cpl_t[c.serial], c.last_b, c.t_cqe, others, BOUND));
    end
    tb_log::info($sformatf("%0d probe Reads, at most %0d other CQEs before a ready probe's CQE, %0d over %0d", probes.size(),
                           worst, late, BOUND));
    report_fetches();
  endtask

  // Commands of each SQ completed in the feed, which round robin must share out evenly
  function void report_fetches();
    int done[int];
    int total = 0;
    int lo = -1;
    int hi = 0;
    foreach (env.sb.all_cmds[i]) begin
      tb_cmd c = env.sb.all_cmds[i];
      if (c.admin || !c.cqe_seen) continue;
      done[c.sqid] = done.exists(c.sqid) ? done[c.sqid] + 1 : 1;
    end
    foreach (sq_ids[i]) begin
      int n = done.exists(sq_ids[i]) ? done[sq_ids[i]] : 0;
      total += n;
      if (lo < 0 || n < lo) lo = n;
      if (n > hi) hi = n;
    end
    foreach (sq_ids[i])
      tb_log::info($sformatf("SQ %0d: %0d commands completed", sq_ids[i], done.exists(sq_ids[i]) ? done[sq_ids[i]] : 0));
    if (lo * 2 < total / sq_ids.size())
      tb_log::error($sformatf("SQs always holding entries completed between %0d and %0d commands, mean %0d", lo, hi,
                              total / sq_ids.size()));
  endfunction
endclass

function automatic tb_test tb_create_order_test(string name, tb_env env);
  test_bar0_back_to_back t_bar0_back_to_back;
  test_timeout_handshake t_timeout_handshake;
  test_write_after_handover t_write_after_handover;
  test_cpl_datadone_same_cycle t_cpl_datadone_same_cycle;
  test_fw_after_disable t_fw_after_disable;
  test_cqe_fairness t_cqe_fairness;
  case (name)
    "bar0_back_to_back": begin
      t_bar0_back_to_back = new(env);
      return t_bar0_back_to_back;
    end
    "timeout_handshake": begin
      t_timeout_handshake = new(env);
      return t_timeout_handshake;
    end
    "write_after_handover": begin
      t_write_after_handover = new(env);
      return t_write_after_handover;
    end
    "cpl_datadone_same_cycle": begin
      t_cpl_datadone_same_cycle = new(env);
      return t_cpl_datadone_same_cycle;
    end
    "fw_after_disable": begin
      t_fw_after_disable = new(env);
      return t_fw_after_disable;
    end
    "cqe_fairness": begin
      t_cqe_fairness = new(env);
      return t_cqe_fairness;
    end
    default: return null;
  endcase
endfunction
