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
    if (dram || r.id < `SMB_ID_H2D0 || r.id > `SMB_ID_H2D0 + 7 || r.addr < lo || r.addr > hi) return;
    ar_t.push_back(r.t_ar_valid);
    ar_addr.push_back(r.addr);
  endfunction

  virtual function void on_aw(string name, tb_wr_rec w);
    bit [63:0] a = dram ? w.addr & 64'hFF_FFFF_FFFF : w.addr;
    if (a < lo || a > hi) return;
    aw_t.push_back(w.t_aw_valid);
    aw_addr.push_back(a);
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
      string mode = align ? "aligned" : "offered at once";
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
    return delta < 0 ? "completion a cycle ahead" : delta > 0 ? "completion a cycle behind" : "completion in the same cycle";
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

    // Move the offer until each spacing has been hit twice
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

function automatic tb_test tb_create_order_test(string name, tb_env env);
  test_bar0_back_to_back t_bar0_back_to_back;
  test_timeout_handshake t_timeout_handshake;
  test_write_after_handover t_write_after_handover;
  test_cpl_datadone_same_cycle t_cpl_datadone_same_cycle;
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
    default: return null;
  endcase
endfunction
