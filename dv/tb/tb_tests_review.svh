// Tests of stops, quiesce races and error-log losses

// Hits of the device-to-host checker's cover of a host write address withdrawn by a
// stop, copied in by tb_top, because the cover sits inside the design's hierarchy
int tb_withdraw_hits;

// Quiesce cycle of each mailbox push that arrives while a quiesce runs, noted by tb_top
int tb_mbx_push_cycles[$];

// Stream read IDs in use and SQE data beats of the admin queue
class tb_review_watch extends tb_axi_observer;
  virtual tb_ctl_if ctl;
  tb_scoreboard sb;
  longint stream_ar_t[int];
  int stream_of[int];
  longint page_ar_t[bit [63:0]];
  longint sqe_beat_t[$];
  bit [63:0] sqe_lo;
  bit [63:0] sqe_hi;

  function new(virtual tb_ctl_if ctl, tb_scoreboard sb);
    this.ctl = ctl;
    this.sb = sb;
  endfunction

  // Note the stream of each Write and the first read of each data page
  virtual function void on_ar(string name, tb_rd_req r);
    if (r.id < 8 || r.id > 15) return;
    stream_ar_t[r.id] = r.t_ar;
    if (!page_ar_t.exists(r.addr >> 12)) page_ar_t[r.addr>>12] = r.t_ar;
    if (sb.page_any.exists(r.addr >> 12) && !stream_of.exists(sb.page_any[r.addr>>12].serial))
      stream_of[sb.page_any[r.addr>>12].serial] = r.id - 8;
  endfunction

  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    if (r.id < 8 && r.addr >= sqe_lo && r.addr < sqe_hi) sqe_beat_t.push_back(ctl.cycle);
  endfunction
endclass

// Common set-up of these tests
class tb_review_test extends tb_recovery_test;
  tb_review_watch watch;

  function new(tb_env env);
    super.new(env);
    watch = new(env.ctl, env.sb);
    env.host.observers.push_back(watch);
  endfunction

  // Wait until the given number of streams have issued a data read
  task wait_streams(int count, int timeout, string what);
    int waited = 0;
    while (watch.stream_ar_t.num() < count && waited < timeout) begin
      env.drv.wait_cycles(10);
      waited += 10;
    end
    tb_log::info($sformatf("%s: %0d of 8 streams reading", what, watch.stream_ar_t.num()));
    if (watch.stream_ar_t.num() < count)
      tb_log::error($sformatf("%s: %0d streams read in %0d cycles, expected %0d", what,
                              watch.stream_ar_t.num(), timeout, count));
  endtask

  task wait_all(tb_cmd cmds[$], int timeout = 400000);
    foreach (cmds[i]) wait_done(cmds[i], timeout);
  endtask

  task reenable();
    bit ok;
    env.sb.writes_forbidden = 0;
    env.drv.enable(32, 32, 0, ok);
  endtask
endclass

// Abort and timeout of a Write that waits for a stream while all eight are busy
class test_write_stop_waiting extends tb_review_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
  endfunction

  // Eight 128 KiB Writes hold the streams, and a ninth waits for one
  task stop_waiting_write(bit timeout);
    string what = timeout ? "timeout" : "Abort";
    bit [10:0] want = timeout ? `SMB_ST_INTERNAL_ERROR : `SMB_ST_ABORT_REQUESTED;
    tb_cmd blockers[$];
    tb_cmd w;
    int waited = 0;
    bit stopped = 0;

    tb_log::info($sformatf("%s of a Write waiting for a stream", what));
    watch.stream_ar_t.delete();
    if (!timeout) env.dram.wready_pct = 0;
    for (int i = 0; i < 8; i++) begin
      tb_cmd b = env.make_io(`SMB_OPC_WRITE, 1, 1, 255);
      env.drv.submit(b);
      if (timeout) b.exp_status.push_back(`SMB_ST_INTERNAL_ERROR);
      blockers.push_back(b);
    end
    wait_streams(8, 20000, what);
    w = env.make_io(`SMB_OPC_WRITE, 2, 1, 63);
    env.drv.submit(w);
    wait_for(w, 0, 5000, "command descriptor");
    env.drv.wait_cycles(200);
    if (stops.data_ar_t.exists(w.serial)) tb_log::error($sformatf("%s: %s entered a stream early", what, w.name()));

    // Keep every stream busy with slow reads past the timeouts of all nine Writes
    if (timeout) begin
      env.host.rd_lat_min = 14000;
      env.host.rd_lat_max = 14000;
      w.exp_status.push_back(`SMB_ST_INTERNAL_ERROR);
      set_timeout(3000, 1);
      while (stops.abort_tag_count(w) == 0 && waited < 12000) begin
        env.drv.wait_cycles(10);
        waited += 10;
      end
      stopped = stops.abort_tag_count(w) != 0;
      if (!stopped) tb_log::error($sformatf("timeout: %s did not time out in %0d cycles", w.name(), waited));
      set_timeout(0, 1024);
    end else begin
      direct_abort(w, 1, "waiting for a stream");
      stopped = 1;
    end
    if (stopped && stops.data_ar_t.exists(w.serial))
      tb_log::error($sformatf("%s: %s had left the wait before its stop", what, w.name()));
    else if (stopped) tb_log::info($sformatf("%s: %s stopped while waiting for a stream", what, w.name()));

    env.drv.wait_cycles(300);
    env.host.rd_lat_min = 20;
    env.host.rd_lat_max = 200;
    env.dram.wready_pct = 85;
    wait_done(w);
    wait_all(blockers);
    expect_cqe(w, want, what);
    if (!w.dd_seen) tb_log::error($sformatf("%s: %s sent no data-done", what, w.name()));
    else if (w.dd_blocks != 0 || w.dd_status != want)
      tb_log::error($sformatf("%s: %s data-done with %0d blocks and %03h, expected 0 blocks and %03h", what,
                              w.name(), w.dd_blocks, w.dd_status, want));
    if (stops.data_ar_t.exists(w.serial))
      tb_log::error($sformatf("%s: %s read host data after its stop", what, w.name()));
    if (stops.dram_aw_t.exists(w.serial))
      tb_log::error($sformatf("%s: %s wrote %0d DRAM bursts after its stop", what, w.name(),
                              stops.dram_aw_t[w.serial].size()));
    env.drain();
  endtask

  // No credit left reserved and every stream free again
  task streams_free();
    tb_cmd writes[$];
    tb_log::info("credit for exactly one 128 KiB Write");
    env.be.credit_window = 2048;
    env.drv.wait_cycles(100);
    for (int i = 0; i < 2; i++) begin
      tb_cmd c = env.make_io(`SMB_OPC_WRITE, 1 + i, 1, 255);
      env.drv.submit(c);
      wait_done(c, 100000);
      expect_cqe(c, `SMB_ST_SUCCESS, "credit of one Write");
    end
    env.be.credit_window = 64'd1 << 30;

    tb_log::info("eight Writes take the eight streams");
    watch.stream_ar_t.delete();
    env.dram.wready_pct = 0;
    for (int i = 0; i < 8; i++) begin
      tb_cmd c = env.make_io(`SMB_OPC_WRITE, 1 + i % 2, 1, 255);
      env.drv.submit(c);
      writes.push_back(c);
    end
    wait_streams(8, 20000, "after the stops");
    env.dram.wready_pct = 85;
    wait_all(writes);
  endtask

  virtual task body();
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);
    stop_waiting_write(0);
    stop_waiting_write(1);
    streams_free();
    queues = '{1, 2};
    run_traffic(30, 10);
    env.drain();
  endtask
endclass

// A 128 KiB Write failing at its fifth page by each cause, then a Write that can only take its stream
class test_failed_write_same_stream extends tb_review_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
  endfunction

  task wait_page_read(tb_cmd c, int page, int timeout);
    int waited = 0;
    while (!watch.page_ar_t.exists(c.pages[page] >> 12) && waited < timeout) begin
      env.drv.wait_cycles(10);
      waited += 10;
    end
    if (!watch.page_ar_t.exists(c.pages[page] >> 12))
      tb_log::error($sformatf("%s: page %0d not read in %0d cycles", c.name(), page, timeout));
  endtask

  // Cause 0 poisons page 4 once, 1 twice, 2 is an Abort, 3 a timeout and 4 the deletion of its SQ
  task failed_then_same_stream(int cause);
    string names[5] = '{"poison and clean refetch", "second poison", "Abort", "timeout", "SQ deletion"};
    bit [10:0] want[5] = '{`SMB_ST_SUCCESS, `SMB_ST_DATA_XFER_ERROR, `SMB_ST_ABORT_REQUESTED,
                           `SMB_ST_INTERNAL_ERROR, `SMB_ST_ABORT_SQ_DELETE};
    string what = names[cause];
    tb_cmd a;
    tb_cmd b;
    tb_cmd blockers[$];
    tb_err_rule rule;
    int waited = 0;
    bit blockers_busy;

    tb_log::info($sformatf("128 KiB Write failing at page 5 by %s", what));
    watch.stream_ar_t.delete();
    env.host.rd_lat_min = 1500;
    env.host.rd_lat_max = 1500;
    a = env.make_io(`SMB_OPC_WRITE, 3, 1, 255);
    if (cause <= 1) begin
      bit [63:0] line = a.pages[4] + 64'(64 * tb_urand_range(0, 63));
      rule = env.host.add_rd_rule(line, line + 63, tb_err_rule::POISON, cause + 1);
      env.ref_model.predict(a);
      if (cause == 1) begin
        a.fail_page = 4;
        a.exp_status.delete();
        a.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
      end
    end
    env.drv.submit(a);
    if (cause >= 2) a.exp_status.push_back(want[cause]);

    // Seven Writes take the other streams, then the next Write waits for one
    wait_page_read(a, 3, 40000);
    for (int i = 0; i < 7; i++) begin
      tb_cmd c = env.make_io(`SMB_OPC_WRITE, 1, 1, 255);
      env.drv.submit(c);
      blockers.push_back(c);
    end
    wait_streams(8, 20000, what);
    b = env.make_io(`SMB_OPC_WRITE, 2, 1, 63);
    env.drv.submit(b);
    wait_for(b, 0, 5000, "command descriptor");

    // Stop the Write while its fifth page is read
    if (cause >= 2) begin
      wait_page_read(a, 4, 40000);
      case (cause)
        2: direct_abort(a, 1, what);
        3: begin
          rfw.write(16'(tb_recovery_reg::CMD_TIMEOUT), 32'(env.ctl.cycle - a.t_desc + 50));
          while (stops.abort_tag_count(a) == 0 && waited < 2 * 1024 + 500) begin
            @(posedge env.ctl.clk);
            waited++;
          end
          rfw.write(16'(tb_recovery_reg::CMD_TIMEOUT), 0);
          if (stops.abort_tag_count(a) == 0) tb_log::error($sformatf("%s did not time out in %0d cycles", a.name(), waited));
          else tb_log::info($sformatf("%s timed out %0d cycles after its timeout was set", a.name(), waited));
        end
        default: fork
          env.drv.delete_sq(3);
        join_none
      endcase
    end

    // The next Write must take the failed Write's stream while the others are still busy
    waited = 0;
    while (!watch.stream_of.exists(b.serial) && waited < 150000) begin
      env.drv.wait_cycles(10);
      waited += 10;
    end
    blockers_busy = 1;
    foreach (blockers[i]) if (blockers[i].dd_seen) blockers_busy = 0;
    env.host.rd_lat_min = 20;
    env.host.rd_lat_max = 200;
    if (!watch.stream_of.exists(b.serial))
      tb_log::error($sformatf("%s: the next Write found no stream in %0d cycles", what, waited));
    else begin
      tb_log::info($sformatf("%s: failed Write on stream %0d, next Write on stream %0d", what,
                             watch.stream_of[a.serial], watch.stream_of[b.serial]));
      if (watch.stream_of[b.serial] != watch.stream_of[a.serial])
        tb_log::error($sformatf("%s: next Write on stream %0d, not the failed Write's stream %0d", what,
                                watch.stream_of[b.serial], watch.stream_of[a.serial]));
      if (!blockers_busy) tb_log::error($sformatf("%s: another stream was free for the next Write", what));
    end
    wait_done(a);
    wait_done(b);
    wait_all(blockers);
    expect_cqe(a, want[cause], what);
    expect_cqe(b, `SMB_ST_SUCCESS, what);
    if (a.dd_seen && a.dd_status != want[cause])
      tb_log::error($sformatf("%s: data-done status %03h, expected %03h", what, a.dd_status, want[cause]));
    if (cause <= 1 && rule.hits != cause + 1)
      tb_log::error($sformatf("%s: poison hit %0d times, expected %0d", what, rule.hits, cause + 1));
    env.drain();
    if (cause == 4) env.drv.create_sq(3, 64, 3);
  endtask

  virtual task body();
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(3, 64, 64, 4);
    set_timeout(0, 1);
    for (int cause = 0; cause < 5; cause++) failed_then_same_stream(cause);
    queues = '{1, 2, 3};
    run_traffic(30, 10);
    env.drain();
  endtask
endclass

// Delete SQ with commands in flight when CC.EN clears, then enable, queue creation and traffic
class test_delete_sq_disable extends tb_review_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
  endfunction

  virtual task body();
    int delays[3] = '{2, 60, 600};
    env.hw_reset();
    env.bringup(0, 4);
    foreach (delays[round]) begin
      bit [31:0] value;
      longint cycles;
      if (round > 0) reenable();
      env.create_io_queues(9, 64, 64, 4);

      // Twenty commands of SQ 9 held at the back end, and traffic on the other queues
      env.be.hold = 1;
      for (int i = 0; i < 20; i++) env.drv.submit(env.make_io(i % 2 ? `SMB_OPC_WRITE : `SMB_OPC_READ, 9, 1, 15));
      for (int i = 0; i < 16; i++) env.drv.submit(random_cmd(1 + i % 8));
      env.drv.wait_cycles(1500);
      foreach (env.sb.live[k]) if (env.sb.live[k].sqid == 9) env.sb.live[k].exp_status.push_back(`SMB_ST_ABORT_SQ_DELETE);
      rfw.direct_qop = 1;
      rfw.write(16'(SMB_APB_QOP_CMD), 32'(QOP_DELETE_SQ) | (32'd9 << SMB_QOP_CMD_QID_SHIFT));
      env.drv.wait_cycles(delays[round]);
      rfw.read(16'(SMB_APB_QOP_STATUS), value);
      if (!(value & SMB_QOP_STATUS_BUSY_MASK))
        tb_log::error($sformatf("round %0d: Delete SQ not running at the clear, QOP_STATUS %h", round, value));

      tb_log::info($sformatf("round %0d: CC.EN cleared %0d cycles into Delete SQ 9 with %0d commands outstanding",
                             round, delays[round], env.outstanding()));
      rfw.quiescing = 1;
      env.disable_controller(8000, cycles);
      tb_log::info($sformatf("round %0d: CSTS.RDY fell %0d cycles after CC.EN was cleared", round, cycles));
      env.be.hold = 0;

      // The deletion ends cancelled and the register unit takes the next operation
      rfw.read(16'(SMB_APB_QOP_STATUS), value);
      if ((value & SMB_QOP_STATUS_BUSY_MASK) || !(value & SMB_QOP_STATUS_DONE_MASK) ||
          ((value >> SMB_QOP_STATUS_ST_SHIFT) & 7) != tb_recovery_reg::QOP_CANCELLED)
        tb_log::error($sformatf("round %0d: QOP_STATUS reads %h, expected done with status 6", round, value));
      rfw.read(16'(tb_recovery_reg::QSC_DROP), value);
      if (!(value & tb_recovery_reg::QSC_QOP_MASK))
        tb_log::error($sformatf("round %0d: QSC_DROP reads %h without the cancelled queue operation", round, value));
      rfw.write(16'(SMB_APB_QOP_STATUS), SMB_QOP_STATUS_DONE_MASK);
      rfw.direct_qop = 0;
      rfw.quiescing = 0;
    end

    tb_log::info("enable, queue operations and traffic after the cancelled deletions");
    reenable();
    env.create_io_queues(9, 64, 64, 4);
    queues = '{1, 5, 9};
    run_traffic(40, 10);
    env.drain();
    env.drv.delete_sq(9);
    env.drv.delete_cq(9);
    env.drv.create_cq(9, 32, 1);
    env.drv.create_sq(9, 32, 9);
    run_traffic(30, 10);
    env.drain();
  endtask
endclass

// An admin SQE arriving around the start of a quiesce, swept one cycle at a time
class test_mailbox_quiesce extends tb_review_test;
  int delta_drop[int];
  bit pushed_in[int];
  int trials;

  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
  endfunction

  // Ring one admin command, clear CC.EN after wait cycles, and check the drop
  task trial(int wait_cycles, output int delta, output int dropped);
    tb_cmd a;
    bit [31:0] value;
    longint cycles;
    longint t_clear;
    tb_host_sq s = env.drv.sqs[0];
    trials++;
    reenable();
    rfw.hold_mailbox = 1;
    watch.sqe_lo = s.base;
    watch.sqe_hi = s.base + 64 * s.size;
    watch.sqe_beat_t.delete();
    tb_mbx_push_cycles.delete();
    a = env.drv.new_admin(8'h0A, 32'd7, 0);
    a.sqid = 0;
    env.drv.submit(a);
    env.drv.wait_cycles(wait_cycles);
    t_clear = env.ctl.cycle;
    rfw.quiescing = 1;
    env.disable_controller(8000, cycles);
    delta = watch.sqe_beat_t.size() ? int'(watch.sqe_beat_t[0] - t_clear) : 99999;

    // The mailbox is empty after the drop, and stays empty through the next enable
    rfw.read(16'(tb_recovery_reg::QSC_DROP), value);
    dropped = value & 32'h1F;
    rfw.read(16'(SMB_APB_MBX_STATUS), value);
    if ((value & SMB_MBX_COUNT_MASK) != 0)
      tb_log::error($sformatf("SQE %0d cycles after the clear: mailbox holds %0d after the quiesce, QSC_DROP counts %0d",
                              delta, value & SMB_MBX_COUNT_MASK, dropped));
    if (dropped > 1) tb_log::error($sformatf("QSC_DROP counts %0d for one admin command", dropped));
    rfw.quiescing = 0;
    reenable();
    rfw.read(16'(SMB_APB_MBX_STATUS), value);
    if ((value & SMB_MBX_COUNT_MASK) != 0)
      tb_log::error($sformatf("SQE %0d cycles after the clear: mailbox holds %0d after the enable",
                              delta, value & SMB_MBX_COUNT_MASK));
    rfw.discard_mailbox();
    rfw.hold_mailbox = 0;
    env.drain(20000);
    rfw.quiescing = 1;
    env.disable_controller(8000, cycles);
    rfw.quiescing = 0;
    delta_drop[delta] = dropped;
    foreach (tb_mbx_push_cycles[i]) begin
      pushed_in[tb_mbx_push_cycles[i]] = 1;
      tb_log::info($sformatf("mailbox push in quiesce cycle %0d, QSC_DROP counts %0d", tb_mbx_push_cycles[i], dropped));
      if (dropped != 1)
        tb_log::error($sformatf("mailbox push in quiesce cycle %0d not counted by QSC_DROP", tb_mbx_push_cycles[i]));
    end
    tb_log::info($sformatf("wait %0d: SQE beat %0d cycles after the CC.EN write, QSC_DROP counts %0d", wait_cycles,
                           delta, dropped));
  endtask

  virtual task body();
    int first_kept = -1;
    int last_dropped = -99999;
    int delta;
    int dropped;
    env.hw_reset();
    env.host.set_fixed(120);
    env.bringup(0, 4);
    rfw.quiescing = 1;
    begin
      longint cycles;
      env.disable_controller(8000, cycles);
    end
    rfw.quiescing = 0;

    // Find the wait at which the SQE stops reaching the mailbox, then step one cycle at a time
    for (int w = 0; w <= 240; w += 24) begin
      trial(w, delta, dropped);
      if (dropped != 0 && first_kept < 0) first_kept = w;
    end
    if (first_kept < 0) tb_log::error("no SQE reached the mailbox before the clear");
    else
      for (int w = first_kept - 24; w <= first_kept; w++) begin
        if (w < 0) continue;
        trial(w, delta, dropped);
      end

    // The sweep must hold one-cycle steps across the switch between dropped and never admitted
    foreach (delta_drop[d]) begin
      if (delta_drop[d] != 0 && d > last_dropped) last_dropped = d;
    end
    for (int d = last_dropped - 3; d <= last_dropped + 6; d++)
      if (!delta_drop.exists(d))
        tb_log::error($sformatf("no trial with the SQE beat %0d cycles after the CC.EN write", d));
    tb_log::info($sformatf("%0d trials, last SQE counted as dropped at %0d cycles after the CC.EN write, every cycle from %0d to %0d tried",
                           trials, last_dropped, last_dropped - 3, last_dropped + 6));
    // Require a push in the first quiesce cycle, and report the later cycles the sweep reached
    if (!pushed_in.exists(0)) tb_log::error("no mailbox push arrived in the first quiesce cycle");
    for (int q = 1; q < 3; q++)
      if (!pushed_in.exists(q))
        tb_log::info($sformatf("no mailbox push arrived in quiesce cycle %0d at any SQE arrival tried", q));
    reenable();
    env.create_io_queues(2, 32, 32, 4);
    queues = '{1, 2};
    run_traffic(30, 10);
    env.drain();
  endtask
endclass

// Abort of Reads while the host holds the write address channel
class test_read_stop_aw_held extends tb_review_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 2_000_000;
  endfunction

  virtual task body();
    int hits0;
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);
    hits0 = tb_withdraw_hits;
    for (int round = 0; round < 4; round++) begin
      tb_cmd reads[$];
      for (int i = 0; i < 4; i++) begin
        tb_cmd r = env.make_io(`SMB_OPC_READ, 1 + i % 2, 1, 255);
        env.drv.submit(r);
        reads.push_back(r);
      end
      wait_bursts(reads[0], 1, 40000);
      env.host.awready_pct = 0;
      env.drv.wait_cycles(100 + 100 * round);
      foreach (reads[i]) direct_abort(reads[i], -1, "Read with the write address held");
      env.drv.wait_cycles(300);
      env.host.awready_pct = 80;
      wait_all(reads);
      foreach (reads[i]) stops.check_stop(reads[i]);
      tb_log::info($sformatf("round %0d: %0d address withdrawals by a stop so far", round, tb_withdraw_hits - hits0));
    end
    if (tb_withdraw_hits == hits0) tb_log::error("no host write address was withdrawn by a stop");
    queues = '{1, 2};
    run_traffic(30, 10);
    env.drain();
  endtask
endclass

// Doorbell errors faster than the error log drains, and the lost-event count
class test_elog_loss extends tb_review_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 1_000_000;
  endfunction

  virtual task body();
    int first;
    int caused = 0;
    int invalid_reg = 0;
    int invalid_value = 0;
    longint lost = 0;
    int records = 0;
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(1, 16, 16, 4);
    env.drain();
    rfw.drain_log();
    first = rfw.events.size();

    // Hold the log, so firmware reads nothing while the doorbells arrive
    rfw.write(16'(SMB_APB_IRQ_ENABLE), SMB_IRQ_ALL_MASK & ~SMB_IRQ_ELOG_MASK);
    for (int round = 0; round < 4; round++) begin
      bit [31:0] data[$];
      for (int i = 0; i < 16; i++) data.push_back(1);
      env.drv.bar_burst_write(16'(SMB_BAR_DB_BASE + 8 * (40 + 8 * round)), 2'b01, data);
      caused += 16;
      data = {};
      for (int i = 0; i < 16; i++) data.push_back(20);
      env.drv.bar_burst_write(16'(SMB_BAR_DB_BASE + 8 * 1), 2'b00, data);
      caused += 16;
      data = {};
      for (int i = 0; i < 16; i++) data.push_back(17);
      env.drv.bar_burst_write(16'(SMB_BAR_DB_BASE + 8 * 1 + 4), 2'b00, data);
      caused += 16;
    end
    env.drv.wait_cycles(2000);
    rfw.write(16'(SMB_APB_IRQ_ENABLE), SMB_IRQ_ALL_MASK);
    repeat (4) begin
      env.drv.wait_cycles(1000);
      rfw.drain_log();
    end

    // Every doorbell error is either in the log or counted as lost
    for (int i = first; i < rfw.events.size(); i++) begin
      bit [63:0] e = rfw.events[i].data;
      case (e[7:0])
        `SMB_EVC_DB_INVALID_REG: invalid_reg++;
        `SMB_EVC_DB_INVALID_VALUE: invalid_value++;
        8'h7F: begin
          records++;
          lost += e[63:32];
          if (e[25:8] != 0) tb_log::error($sformatf("lost-event entry %h with a queue ID or tag", e));
        end
        default: tb_log::error($sformatf("unexpected error-log entry %h", e));
      endcase
    end
    tb_log::info($sformatf("%0d doorbell errors: %0d invalid register and %0d invalid value entries, %0d lost in %0d records",
                           caused, invalid_reg, invalid_value, lost, records));
    if (invalid_reg > 64 || invalid_value > 128)
      tb_log::error("more doorbell error entries than doorbell errors");
    if (invalid_reg + invalid_value + lost != caused)
      tb_log::error($sformatf("%0d entries and %0d lost for %0d doorbell errors", invalid_reg + invalid_value, lost,
                              caused));
    if (lost == 0) tb_log::error("no event was lost");
    queues = '{1};
    run_traffic(20, 10);
    env.drain();
  endtask
endclass

// Test selection for these tests
function automatic tb_test tb_create_review_test(string name, tb_env env);
  test_failed_write_same_stream t_failed_write_same_stream;
  test_write_stop_waiting t_write_stop_waiting;
  test_delete_sq_disable t_delete_sq_disable;
  test_mailbox_quiesce t_mailbox_quiesce;
  test_read_stop_aw_held t_read_stop_aw_held;
  test_elog_loss t_elog_loss;
  case (name)
    "failed_write_same_stream": begin
      t_failed_write_same_stream = new(env);
      return t_failed_write_same_stream;
    end
    "write_stop_waiting": begin
      t_write_stop_waiting = new(env);
      return t_write_stop_waiting;
    end
    "delete_sq_disable": begin
      t_delete_sq_disable = new(env);
      return t_delete_sq_disable;
    end
    "mailbox_quiesce": begin
      t_mailbox_quiesce = new(env);
      return t_mailbox_quiesce;
    end
    "read_stop_aw_held": begin
      t_read_stop_aw_held = new(env);
      return t_read_stop_aw_held;
    end
    "elog_loss": begin
      t_elog_loss = new(env);
      return t_elog_loss;
    end
    default: return null;
  endcase
endfunction
