// Zone Management races

// Port events of one Send around its stop, in clock edges
class tb_zm_trial;
  localparam int ABORT = 0;
  localparam int TIMEOUT = 1;
  localparam int DELETION = 2;

  int index;
  int stop;
  int aim;
  tb_cmd send;
  tb_zone zone_before;
  tb_zone zone_after;
  longint t_stop = -1;
  longint t_predicted = -1;
  longint t_ans = -1;
  longint t_cpl = -1;
  longint t_tag_first = -1;
  longint t_tag_last = -1;
  longint t_sq_first = -1;
  bit [10:0] be_status;
  bit answered;
  bit found;
  int timeouts_logged;

  static function string stop_name(int stop);
    return (stop == ABORT) ? "Abort" : (stop == TIMEOUT) ? "timeout" : "SQ deletion";
  endfunction

  function bit placed();
    return t_cpl >= 0 && be_status == `SMB_ST_SUCCESS;
  endfunction

  // A timeout is seen at the port only by its abort-tag, so a trial without one counts
  // from the predicted offer
  function longint stop_point();
    if (stop != TIMEOUT) return t_stop;
    return (t_tag_first >= 0) ? t_tag_first : t_predicted;
  endfunction

  function int offset();
    return int'(t_cpl - stop_point());
  endfunction
endclass

// Common set-up of the Zone Management race tests
class tb_zm_race_test extends tb_zone_review_test;
  localparam int ZDES = 4;

  tb_fw_abort_race race_fw;
  tb_zm_kit kit;
  tb_zm_port_watch port_watch;
  tb_zm_trial cur;
  int next_zone = 1;

  // Back-end rule broken on purpose to show that the port checks catch it: 1 extensions
  // completed before their data-done, 2 Sends carried out after their abort-tag, 3 after
  // the abort-SQ of their SQ
  int break_rule = 0;

  function new(tb_env env);
    super.new(env);
    watchdog = 20_000_000;
    void'($value$plusargs("BREAK_SEND_RULE=%d", break_rule));
    race_fw = new(rfw);
    race_fw.ref_model = env.ref_model;
    rfw = race_fw;
    env.fw = race_fw;
    kit = new(env);
    port_watch = new(env.sb);
    env.be.observers.push_back(port_watch);
  endfunction

  function bit [63:0] fresh_zone(int nsid);
    return 64'(next_zone++) * zone_lbas(nsid);
  endfunction

  function tb_zone zone_now(int nsid, bit [63:0] zslba);
    return kit.zone_of(nsid, zslba);
  endfunction

  // Fill part of a zone with Zone Appends, so a Reset Zone has something to undo
  task write_zone(int sqid, int nsid, bit [63:0] zslba, int appends);
    for (int i = 0; i < appends; i++) append_one(sqid, nsid, zslba, tb_urand_range(0, 15), `SMB_ST_SUCCESS, "fill");
  endtask

  // Undo the agent's bookkeeping between its steps, so its next completion breaks the rule
  task break_rules();
    tb_log::info($sformatf("back-end rule %0d broken on purpose", break_rule));
    forever begin
      @(negedge env.ctl.clk);
      foreach (env.be.jobs[i]) begin
        tb_be_job j = env.be.jobs[i];
        if (j.opc != `SMB_OPC_ZONE_SEND) continue;
        if (break_rule == 1 && j.zde && j.wait_dd) begin
          j.wait_dd = 0;
          j.due = env.ctl.cycle;
        end
        if (break_rule == 2) j.aborted = 0;
        if (break_rule == 3) j.sq_aborted = 0;
      end
    end
  endtask

  // Wait until the back end holds a Send whose completion alone is missing
  task automatic wait_held(tb_cmd c, string what, output bit held);
    int waited = 0;
    while (!(c.zde() ? c.dd_seen : c.desc_seen) && !c.cqe_seen && waited < 40000) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    held = c.zde() ? c.dd_seen : c.desc_seen;
    if (!held)
      tb_log::error($sformatf("%s: %s reached no %s, CQE %s", what, c.name(), c.zde() ? "data-done" : "descriptor",
                              c.cqe_seen ? $sformatf("%03h", c.cqe[123:113]) : "not seen"));
  endtask

  // Record the trial's port events at each edge
  task watch_ports();
    forever begin
      @(posedge env.ctl.clk);
      if (cur != null && env.ctl.rst_n === 1'b1) sample(cur, env.ctl.cycle);
    end
  endtask

  function void sample(tb_zm_trial t, longint now);
    virtual tb_apb_if apb = race_fw.apb;
    virtual tb_be_if be = env.be.vif;
    int tag = t.send.tag;

    if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1) begin
      if (apb.pwrite === 1'b1 && t.t_stop < 0 &&
          ((t.stop == tb_zm_trial::ABORT && apb.paddr == `SMB_APB_ABORT_REQ) ||
           (t.stop == tb_zm_trial::DELETION && apb.paddr == 16'(SMB_APB_QOP_CMD))))
        t.t_stop = now;
      if (apb.pwrite === 1'b0 && apb.paddr == `SMB_APB_ABORT_ANS && apb.prdata[31] === 1'b1 && t.t_ans < 0)
        t.t_ans = now;
    end
    if (tag < 0) return;

    if (be.cpl_valid === 1'b1 && be.cpl_ready === 1'b1 && be.cpl_data[`SMB_CPL_QUIESCE] === 1'b0 &&
        int'(be.cpl_data[`SMB_CPL_TAG]) == tag && t.t_cpl < 0) begin
      t.t_cpl = now;
      t.be_status = be.cpl_data[`SMB_CPL_STATUS];
    end

    // Note every cycle an abort-tag of the trial's tag or an abort-SQ of its SQ is shown
    if (be.desc_valid === 1'b1 && be.desc_data[`SMB_DESC_TYPE] == `SMB_DT_ABORT_TAG &&
        int'(be.desc_data[`SMB_DESC_TAG]) == tag) begin
      if (t.t_tag_first < 0) t.t_tag_first = now;
      t.t_tag_last = now;
    end
    if (be.desc_valid === 1'b1 && be.desc_data[`SMB_DESC_TYPE] == `SMB_DT_ABORT_SQ &&
        int'(be.desc_data[`SMB_DESC_SQID]) == t.send.sqid && t.t_sq_first < 0)
      t.t_sq_first = now;
  endfunction

  // Zone after a Send that the back end carried out, from the agent's zone before it
  function void expect_zone(tb_zm_trial t, ref tb_zone want);
    tb_cmd c = t.send;
    want = t.zone_before.copy();
    if (!t.placed()) return;
    if (c.zde()) begin
      want.state = tb_zone::CLOSED;
      want.zdev = 1;
      want.ext.delete();
      for (int x = 0; x < c.bytes; x++) want.ext.push_back(kit.host_byte(c, x));
    end else if (c.action() == `SMB_ZSA_RESET) begin
      want.state = tb_zone::EMPTY;
      want.wp = want.zslba;
      want.zdev = 0;
      want.ext.delete();
    end
  endfunction

  function void check_zone(tb_zm_trial t, string what);
    tb_zone want;
    expect_zone(t, want);
    t.zone_after = zone_now(t.send.nsid, t.send.slba);
    if (t.zone_after.state != want.state || t.zone_after.wp != want.wp || t.zone_after.zdev != want.zdev ||
        (want.zdev && t.zone_after.ext != want.ext))
      tb_log::error($sformatf("%s: %s %s, the back end holds %s, expected %s", what, t.send.name(),
                              t.placed() ? "placed" : "not placed", t.zone_after.describe(), want.describe()));
  endfunction

  // Read every zone from the first back through Extended Report Zones and compare each
  // with the agent
  task read_back(int nsid, bit [63:0] first, int zones, string what);
    tb_cmd r = kit.receive(1, nsid, first, `SMB_ZRA_EXT_REPORT, kit.report_bytes(nsid, zones, 1));
    longint count;
    tb_zone got[$];
    int wrong = 0;
    env.drv.submit(r);
    wait_done(r);
    expect_cqe(r, `SMB_ST_SUCCESS, what);
    if (!r.cqe_seen || r.cqe[123:113] != `SMB_ST_SUCCESS) return;
    kit.parse(r, count, got);
    if (got.size() != zones || count != zones)
      tb_log::error($sformatf("%s: partial report counts %0d zones and holds %0d descriptors, expected %0d", what, count,
                              got.size(), zones));
    foreach (got[i]) if (wrong < 5) wrong += kit.compare(got[i], zone_now(nsid, got[i].zslba), 1, what);
    tb_log::info($sformatf("%s: %0d zones read back, %0d differ from the back end", what, got.size(), wrong));
  endtask
endclass

// Abort, timeout and SQ deletion swept across the completion of a Reset Zone and of a
// Set Zone Descriptor Extension
class test_zone_send_race extends tb_zm_race_test;
  localparam int SPAN = 20;
  localparam int RACES = 40;
  localparam int SWEEP_PERIOD = 3;
  localparam int SWEEP_CYCLES = 1024 * SWEEP_PERIOD;

  tb_zm_trial trials[$];
  bit [63:0] first_zone;

  // Sweep phase: the cycle at which a reference tag's abort-tag was or would have been
  // offered, and the stall that follows a timeout while its log entry is taken
  longint ref_offer = -1;
  int ref_tag;
  bit ref_timed_out;
  longint log_wait;

  function new(tb_env env);
    super.new(env);
  endfunction

  // Cycle at which the sweep will offer the abort-tag of a tag, at or after a cycle
  function longint predict_offer(int tag, longint earliest);
    longint p = ref_offer + (ref_timed_out ? log_wait : 0) + SWEEP_PERIOD * ((tag - ref_tag + 1023) % 1024 + 1);
    while (p < earliest) p += SWEEP_CYCLES;
    return p;
  endfunction

  task release_at(longint cycle);
    while (env.ctl.cycle < cycle) @(negedge env.ctl.clk);
    env.be.hold = 0;
  endtask

  // One Send held at the back end, then stopped and released aim cycles apart
  task trial(int stop, bit extension, int aim);
    int sqid = (stop == tb_zm_trial::DELETION) ? 2 : 1;
    bit [63:0] zslba = fresh_zone(1);
    tb_zm_trial t = new();
    tb_cmd c;
    tb_cmd abort_cmd;
    int events = count_code(tb_recovery_reg::EV_TIMEOUT);
    int waited;
    bit held;
    string what;

    if (!extension) write_zone(1, 1, zslba, tb_urand_range(1, 3));
    c = kit.send(sqid, 1, zslba, extension ? `SMB_ZSA_SET_ZDE : `SMB_ZSA_RESET);
    t.index = trials.size();
    t.stop = stop;
    t.aim = aim;
    t.send = c;
    t.zone_before = zone_now(1, zslba).copy();
    what = $sformatf("trial %0d, %s of %s, aim %0d", t.index, tb_zm_trial::stop_name(stop),
                     extension ? "an extension" : "a Reset Zone", aim);

    // Hold the completion past the data-done
    env.be.hold = 1;
    env.drv.submit(c);
    wait_held(c, what, held);
    if (!held) begin
      env.be.hold = 0;
      wait_done(c);
      return;
    end
    cur = t;
    kit.stopped(c, stop);

    case (stop)
      tb_zm_trial::ABORT: begin
        abort_cmd = env.drv.new_admin(8'h08, {c.cid, 16'(c.sqid)}, 0);
        stops.requested(c);
        fork
          env.drv.admin(abort_cmd);
        join_none
        waited = 0;
        while (!race_fw.holding && waited < 40000) begin
          @(posedge env.ctl.clk);
          waited++;
        end
        if (!race_fw.holding) begin
          tb_log::error($sformatf("%s: firmware never took the Abort command", what));
          env.be.hold = 0;
          cur = null;
          return;
        end

        // Start both from one falling edge. Each path takes two edges to reach the port.
        @(negedge env.ctl.clk);
        fork
          begin
            repeat (aim > 0 ? aim : 0) @(negedge env.ctl.clk);
            env.be.hold = 0;
          end
          begin
            repeat (aim < 0 ? -aim : 0) @(negedge env.ctl.clk);
            race_fw.write(16'(`SMB_APB_ABORT_REQ), {c.cid, 8'd0, 8'(c.sqid)});
          end
        join
        answer(t, what);
        wait_done(c);
        wait_done(abort_cmd);
        stops.answered(c, t.found, t.t_ans);
      end

      tb_zm_trial::DELETION: begin
        bit [31:0] value;
        c.exp_status = '{`SMB_ST_SUCCESS, `SMB_ST_ABORT_SQ_DELETE};
        rfw.direct_qop = 1;
        @(negedge env.ctl.clk);
        fork
          begin
            repeat (aim > 0 ? aim : 0) @(negedge env.ctl.clk);
            env.be.hold = 0;
          end
          begin
            repeat (aim < 0 ? -aim : 0) @(negedge env.ctl.clk);
            rfw.write(16'(SMB_APB_QOP_CMD), 32'(QOP_DELETE_SQ) | (32'(sqid) << SMB_QOP_CMD_QID_SHIFT));
          end
        join
        waited = 0;
        do begin
          rfw.read(16'(SMB_APB_QOP_STATUS), value);
          waited++;
        end while (!(value & SMB_QOP_STATUS_DONE_MASK) && waited < 20000);
        if (!(value & SMB_QOP_STATUS_DONE_MASK)) tb_log::error($sformatf("%s: Delete SQ never finished", what));
        else if (((value >> SMB_QOP_STATUS_ST_SHIFT) & 7) != 0)
          tb_log::error($sformatf("%s: Delete SQ ended with QOP_STATUS %h", what, value));
        rfw.write(16'(SMB_APB_QOP_STATUS), SMB_QOP_STATUS_DONE_MASK);
        rfw.direct_qop = 0;
        wait_done(c);
        env.drv.sqs[sqid].created = 0;
        env.ref_model.sq[sqid].created = 0;
        env.drv.create_sq(sqid, 64, sqid);
      end

      tb_zm_trial::TIMEOUT: begin
        set_timeout(1, SWEEP_PERIOD);
        if (ref_offer < 0) begin
          // Learn the sweep's phase from the first timeout
          waited = 0;
          while (t.t_tag_first < 0 && waited < 2 * SWEEP_CYCLES) begin
            @(posedge env.ctl.clk);
            waited++;
          end
          t.t_predicted = t.t_tag_first;
          release_at(env.ctl.cycle + aim);
        end else begin
          t.t_predicted = predict_offer(c.tag, env.ctl.cycle + 16);
          release_at(t.t_predicted + aim);
        end
        wait_done(c);
        set_timeout(0, SWEEP_PERIOD);
        if (t.t_tag_first >= 0) begin
          if (ref_offer >= 0 && ref_timed_out) log_wait += t.t_tag_first - t.t_predicted;
          ref_offer = t.t_tag_first;
          ref_timed_out = 1;
        end else begin
          ref_offer = t.t_predicted;
          ref_timed_out = 0;
        end
        ref_tag = c.tag;
        env.drv.wait_cycles(100);
        rfw.drain_log();
        t.timeouts_logged = count_code(tb_recovery_reg::EV_TIMEOUT) - events;
      end
      default: ;
    endcase

    env.drv.wait_cycles(4);
    cur = null;
    check_trial(t, what);
    trials.push_back(t);
  endtask

  // Poll the answer back to back and hand dword 0 back to the held Abort command
  task answer(tb_zm_trial t, string what);
    bit [31:0] value;
    int waited = 0;
    do begin
      race_fw.read(16'(`SMB_APB_ABORT_ANS), value);
      waited++;
    end while (!value[31] && waited < 20000);
    if (!value[31]) tb_log::error($sformatf("%s: no Abort answer", what));
    t.answered = value[31];
    t.found = value[31] && value[0];
    race_fw.finish_dw0 = {31'd0, !t.found};
    race_fw.finish = 1;
  endtask

  // One outcome, agreed on by the answer, the CQE, the back end and the zone
  function void check_trial(tb_zm_trial t, string what);
    tb_cmd c = t.send;
    bit [10:0] status = c.cqe[123:113];
    bit [10:0] not_placed;

    tb_log::info($sformatf("%s: stop at %0d, completion at %0d (%0d from the stop), %s, CQE %03h", what,
                           t.stop_point(), t.t_cpl, t.offset(), t.placed() ? "placed" : "not placed", status));
    if (!c.cqe_seen) return;
    if (t.t_cpl < 0) begin
      tb_log::error($sformatf("%s: %s has no back-end completion", what, c.name()));
      return;
    end
    check_zone(t, what);
    if (c.cqe[63:0] != 0) tb_log::error($sformatf("%s: %s has dwords 0 and 1 of %h", what, c.name(), c.cqe[63:0]));

    // An abort-tag shown or queued before the tag is freed may still reach the back end
    // after the completion, but one first shown after the CQE write was dropped too late
    if (t.placed() && t.t_tag_last > t.t_cpl && t.t_tag_first >= c.t_cqe)
      tb_log::error($sformatf("%s: abort-tag of placed %s first shown at cycle %0d, after its CQE write at %0d", what,
                              c.name(), t.t_tag_first, c.t_cqe));
    if (t.placed() && status != `SMB_ST_SUCCESS)
      tb_log::error($sformatf("%s: placed %s completed with %03h, expected 000", what, c.name(), status));

    case (t.stop)
      tb_zm_trial::ABORT: begin
        if (t.found != (status == `SMB_ST_ABORT_REQUESTED))
          tb_log::error($sformatf("%s: %s answered %s, its CQE carries %03h", what, c.name(),
                                  t.found ? "found" : "not found", status));
        if (t.placed() && t.found)
          tb_log::error($sformatf("%s: %s was placed at cycle %0d, but its Abort answered found", what, c.name(),
                                  t.t_cpl));
        if (!t.placed() && !t.found)
          tb_log::error($sformatf("%s: %s was not placed, but its Abort answered not found", what, c.name()));
        if (!t.placed() && (t.t_tag_first < 0 || t.t_tag_first >= t.t_cpl))
          tb_log::error($sformatf("%s: %s not placed, abort-tag at cycle %0d and completion at %0d", what, c.name(),
                                  t.t_tag_first, t.t_cpl));
      end
      tb_zm_trial::DELETION: begin
        not_placed = `SMB_ST_ABORT_SQ_DELETE;
        if (!t.placed() && status != not_placed)
          tb_log::error($sformatf("%s: %s not placed completed with %03h, expected %03h", what, c.name(), status,
                                  not_placed));
        if (!t.placed() && (t.t_sq_first < 0 || t.t_sq_first >= t.t_cpl))
          tb_log::error($sformatf("%s: %s not placed, abort-SQ at cycle %0d and completion at %0d", what, c.name(),
                                  t.t_sq_first, t.t_cpl));
        if (t.t_sq_first < 0) tb_log::error($sformatf("%s: Delete SQ sent no abort-SQ descriptor", what));
      end
      tb_zm_trial::TIMEOUT: begin
        // A timed-out Send that is not placed carries the first error, here the back end's
        if (!t.placed() && status != t.be_status)
          tb_log::error($sformatf("%s: %s not placed completed with %03h, the back end reported %03h", what,
                                  c.name(), status, t.be_status));
        if (!t.placed() && (t.t_tag_first < 0 || t.t_tag_first >= t.t_cpl))
          tb_log::error($sformatf("%s: %s failed without a timeout, abort-tag at cycle %0d and completion at %0d",
                                  what, c.name(), t.t_tag_first, t.t_cpl));
        if (t.t_tag_first >= 0 && t.timeouts_logged != 1)
          tb_log::error($sformatf("%s: abort-tag sent with %0d timeout log entries", what, t.timeouts_logged));
        if (t.timeouts_logged > 1 || (t.timeouts_logged == 1 && t.t_tag_first < 0 && !t.placed()))
          tb_log::error($sformatf("%s: %0d timeout log entries, abort-tag at cycle %0d", what, t.timeouts_logged,
                                  t.t_tag_first));
      end
      default: ;
    endcase
  endfunction

  // Trials per offset, with their outcomes, for one stop and one command
  function void report(int stop, bit extension);
    int count[int];
    int placed_count[int];
    int lo = 1000;
    int hi = -1000;
    int last_placed = -1000;
    int first_not = 1000;
    string what = $sformatf("%s of %s", tb_zm_trial::stop_name(stop), extension ? "an extension" : "a Reset Zone");
    foreach (trials[i]) begin
      tb_zm_trial t = trials[i];
      int d;
      if (t.stop != stop || t.send.zde() != extension || t.t_cpl < 0 || t.stop_point() < 0) continue;
      d = t.offset();
      if (!count.exists(d)) begin
        count[d] = 0;
        placed_count[d] = 0;
      end
      count[d]++;
      if (t.placed()) placed_count[d]++;
      if (t.placed() && d > last_placed) last_placed = d;
      if (!t.placed() && d < first_not) first_not = d;
      if (d < lo) lo = d;
      if (d > hi) hi = d;
    end
    tb_log::info($sformatf("%s: edges from the stop to the completion, outcomes", what));
    for (int d = lo; d <= hi; d++)
      if (count.exists(d)) tb_log::info($sformatf("  %4d: %0d trials, %0d placed", d, count[d], placed_count[d]));
    tb_log::info($sformatf("%s: latest placed offset %0d, earliest offset not placed %0d", what, last_placed,
                           first_not));
    if (last_placed == -1000 || first_not == 1000)
      tb_log::error($sformatf("%s: the sweep did not give both outcomes, so it missed the race", what));
  endfunction

  // An extension and a Zone Append to the same empty zone: whichever the back end
  // carries out first decides, and an extension after a placed append is refused
  task extension_vs_append(int index, ref int extension_first, ref int append_first);
    bit [63:0] zslba = fresh_zone(1);
    tb_cmd ext = kit.send(1, 1, zslba, `SMB_ZSA_SET_ZDE, 0, 4 * tb_urand_range(0, 1023));
    tb_cmd app = append(2, 1, zslba, tb_urand_range(0, 7));
    int gap = tb_urand_range(-40, 40);
    string what = $sformatf("race %0d, append %0d cycles after the extension", index, gap);
    bit ext_placed;
    bit app_placed;
    longint t_ext;
    longint t_app;
    tb_zone want;
    tb_zone got;

    fork
      begin
        if (gap < 0) env.drv.wait_cycles(-gap);
        env.drv.submit(ext);
      end
      begin
        if (gap > 0) env.drv.wait_cycles(gap);
        env.drv.submit(app);
      end
    join
    wait_done(ext);
    wait_done(app);
    if (!ext.cqe_seen || !app.cqe_seen) return;
    if (!port_watch.cpl_t.exists(ext.serial) || !port_watch.cpl_t.exists(app.serial)) begin
      tb_log::error($sformatf("%s: a back-end completion is missing", what));
      return;
    end
    t_ext = port_watch.cpl_t[ext.serial];
    t_app = port_watch.cpl_t[app.serial];
    ext_placed = port_watch.cpl_status[ext.serial] == `SMB_ST_SUCCESS;
    app_placed = port_watch.cpl_status[app.serial] == `SMB_ST_SUCCESS;
    tb_log::info($sformatf("%s: extension completed at %0d with %03h, append at %0d with %03h", what, t_ext,
                           port_watch.cpl_status[ext.serial], t_app, port_watch.cpl_status[app.serial]));

    // Outcome at the back end, in the order it carried the two out
    if (!app_placed)
      tb_log::error($sformatf("%s: append to an Empty or Closed zone failed with %03h", what,
                              port_watch.cpl_status[app.serial]));
    if (ext_placed && app_placed && t_ext > t_app)
      tb_log::error($sformatf("%s: extension carried out at %0d, after the append placed at %0d", what, t_ext, t_app));
    if (!ext_placed && !(app_placed && t_app < t_ext))
      tb_log::error($sformatf("%s: extension refused with %03h before any append had placed", what,
                              port_watch.cpl_status[ext.serial]));
    if (!ext_placed && port_watch.cpl_status[ext.serial] != `TB_ST_ZONE_TRANSITION)
      tb_log::error($sformatf("%s: extension on a written zone refused with %03h, expected %03h", what,
                              port_watch.cpl_status[ext.serial], `TB_ST_ZONE_TRANSITION));
    if (ext_placed) extension_first++;
    else append_first++;

    // CQEs carry the back end's outcome
    expect_cqe(ext, port_watch.cpl_status[ext.serial], what);
    expect_append(app, port_watch.cpl_status[app.serial], zslba, what);
    if (app_placed && app.cqe[123:113] == `SMB_ST_SUCCESS) placed(1, zslba, app.nlb);

    // The zone holds the append, and the extension only when it came first
    want = new(zslba);
    want.state = tb_zone::IMPLICIT;
    want.wp = zslba + (app_placed ? 64'(app.nlb + 1) : 64'd0);
    want.zdev = ext_placed;
    if (ext_placed) for (int x = 0; x < ext.bytes; x++) want.ext.push_back(kit.host_byte(ext, x));
    got = zone_now(1, zslba);
    if (got.state != want.state || got.wp != want.wp || got.zdev != want.zdev || got.ext != want.ext)
      tb_log::error($sformatf("%s: the back end holds %s, expected %s", what, got.describe(), want.describe()));
  endtask

  virtual task body();
    int aims[$];
    int extension_first = 0;
    int append_first = 0;
    zoned(1, 0, 10, 64'h100_0000);
    env.be.ns[0].zdes = ZDES;
    start();
    env.be.set_at_once();
    set_timeout(0, SWEEP_PERIOD);
    first_zone = 64'(next_zone) * zone_lbas(1);
    fork
      watch_ports();
    join_none
    if (break_rule != 0) begin
      fork
        break_rules();
      join_none
    end

    for (int stop = 0; stop < 3; stop++) begin
      for (int extension = 0; extension < 2; extension++) begin
        aims.delete();
        for (int d = -SPAN; d <= SPAN; d++) aims.push_back(d);
        aims.shuffle();
        tb_log::info($sformatf("%s of %s: %0d trials, released %0d to %0d cycles from the stop",
                               tb_zm_trial::stop_name(stop), extension ? "an extension" : "a Reset Zone", aims.size(),
                               -SPAN, SPAN));
        foreach (aims[i]) trial(stop, extension, aims[i]);
      end
    end
    env.drain();
    for (int stop = 0; stop < 3; stop++) for (int extension = 0; extension < 2; extension++) report(stop, extension);

    tb_log::info("extensions racing Zone Appends to empty zones");
    env.be.at_once = 0;
    env.be.lat_min = 0;
    env.be.lat_max = 80;
    env.be.cpl_valid_pct = 90;
    env.be.desc_ready_pct = 80;
    for (int i = 0; i < RACES; i++) extension_vs_append(i, extension_first, append_first);
    tb_log::info($sformatf("%0d races: extension first in %0d, append first in %0d", RACES, extension_first,
                           append_first));
    if (extension_first == 0 || append_first == 0)
      tb_log::error("the extension and append races did not give both orders");
    port_watch.summary();
    read_back(1, first_zone, next_zone - int'(first_zone / zone_lbas(1)), "trial zones");
    env.drain();
  endtask
endclass

// CC.EN cleared while Zone Appends and Zone Management commands are in flight
class test_zone_mgmt_cc_en extends tb_zm_race_test;
  localparam int ZONES = 24;
  localparam int ROUNDS = 4;
  localparam int COMMANDS = 48;

  function new(tb_env env);
    super.new(env);
  endfunction

  // Carry one command that the back end completed with success into the replayed zone
  function void apply(tb_cmd c, tb_zone z);
    bit [63:0] cap = env.be.ns[c.nsid-1].zone_capacity(z.zslba);
    if (c.opc == `SMB_OPC_ZONE_APPEND) begin
      z.wp += 64'(c.nlb + 1);
      if (z.wp - z.zslba >= cap) z.state = tb_zone::FULL;
      else if (z.state != tb_zone::EXPLICIT) z.state = tb_zone::IMPLICIT;
      return;
    end
    case (c.action())
      `SMB_ZSA_OPEN: z.state = tb_zone::EXPLICIT;
      `SMB_ZSA_CLOSE: z.state = (z.wp == z.zslba && !z.zdev) ? tb_zone::EMPTY : tb_zone::CLOSED;
      `SMB_ZSA_FINISH: begin
        z.state = tb_zone::FULL;
        z.wp = z.zslba + cap;
      end
      `SMB_ZSA_RESET: begin
        z.state = tb_zone::EMPTY;
        z.wp = z.zslba;
        z.zdev = 0;
        z.ext.delete();
      end
      `SMB_ZSA_SET_ZDE: begin
        z.state = tb_zone::CLOSED;
        z.zdev = 1;
        z.ext.delete();
        for (int x = 0; x < c.bytes; x++) z.ext.push_back(kit.host_byte(c, x));
      end
      default: ;
    endcase
  endfunction

  // Back-end jobs that may complete with success now
  function int due_jobs();
    int count = 0;
    foreach (env.be.jobs[i]) begin
      tb_be_job j = env.be.jobs[i];
      if (!j.quiesce && !j.wait_dd && !j.held && !j.aborted && !j.sq_aborted && j.due <= env.ctl.cycle &&
          j.status == `SMB_ST_SUCCESS)
        count++;
    end
    return count;
  endfunction

  // Commands whose back-end completion with success was taken after cycle t
  function int successes_after(ref tb_cmd cmds[$], input longint t);
    int count = 0;
    foreach (cmds[i])
      if (port_watch.cpl_t.exists(cmds[i].serial) && port_watch.cpl_t[cmds[i].serial] > t &&
          port_watch.cpl_status[cmds[i].serial] == `SMB_ST_SUCCESS)
        count++;
    return count;
  endfunction

  // Hold the back end's completions until one is due, then clear CC.EN. Once the clear has
  // its response, let them out while the descriptor port is held, so the block takes them
  // before its quiesce descriptor. A success taken then was carried out and must never get
  // a CQE. The other rounds reach this case only by chance.
  task clear_over_completions(int r, ref tb_cmd cmds[$], output longint cycles);
    longint t_before = env.t_disabled;
    int desc_ready_pct = env.be.desc_ready_pct;
    int waited = 0;
    int due;
    int taken = 0;
    env.be.hold = 1;
    while (due_jobs() == 0 && waited < 4000) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    due = due_jobs();
    env.be.desc_ready_pct = 0;
    fork
      env.disable_controller(40000, cycles);
      begin
        while (env.t_disabled == t_before) @(posedge env.ctl.clk);
        env.be.hold = 0;
        waited = 0;
        while (taken == 0 && env.be.jobs.size() != 0 && waited < 4000) begin
          @(posedge env.ctl.clk);
          waited++;
          taken = successes_after(cmds, env.t_disabled + env.stop_slack);
        end
        env.be.desc_ready_pct = desc_ready_pct;
      end
    join
    taken = successes_after(cmds, env.t_disabled + env.stop_slack);
    tb_log::info($sformatf("round %0d: %0d completions held over the clear, %0d taken with success after it", r, due,
                           taken));
    if (taken == 0)
      tb_log::error($sformatf("round %0d: no back-end completion with success was taken after the clear", r));
  endtask

  function tb_cmd random_cmd_of(int sqid, bit [63:0] zslba);
    bit [7:0] actions[$] = '{`SMB_ZSA_OPEN, `SMB_ZSA_CLOSE, `SMB_ZSA_FINISH, `SMB_ZSA_RESET, `SMB_ZSA_SET_ZDE};
    int roll = $urandom % 100;
    if (roll < 35) return append(sqid, 1, zslba, tb_urand_range(0, 7));
    if (roll < 50) return kit.receive(sqid, 1, zslba, tb_chance(50) ? `SMB_ZRA_EXT_REPORT : `SMB_ZRA_REPORT,
                                      kit.report_bytes(1, tb_urand_range(1, 4), 1), 0, tb_chance(50));
    return kit.send(sqid, 1, zslba, actions[$urandom % actions.size()], 0, 4 * tb_urand_range(0, 1023));
  endfunction

  task round(int r, ref int stopped, ref int unseen);
    bit [63:0] first = 64'(r * ZONES) * zone_lbas(1);
    tb_cmd cmds[$];
    tb_cmd done[$];
    tb_zone replay[bit [63:0]];
    longint t_clear;
    longint cycles;
    int in_flight = 0;
    int late = 0;
    tb_cmd r_cmd;
    longint count;
    tb_zone got[$];
    int wrong = 0;

    // Commands to the round's zones, many of them held long at the back end
    env.be.at_once = 0;
    env.be.lat_min = 100;
    env.be.lat_max = 2000;
    for (int z = 0; z < ZONES; z++) replay[first+64'(z)*zone_lbas(1)] = new(first + 64'(z) * zone_lbas(1));
    for (int i = 0; i < COMMANDS; i++) begin
      tb_cmd c = random_cmd_of(1 + i % 2, first + 64'($urandom % ZONES) * zone_lbas(1));
      // The scoreboard tells appends of one zone apart by their NLB while they are outstanding
      if (c.opc == `SMB_OPC_ZONE_APPEND) foreach (cmds[k])
        if (cmds[k].opc == c.opc && cmds[k].slba == c.slba && cmds[k].nlb == c.nlb && !cmds[k].cqe_seen) begin
          c = null;
          break;
        end
      // Zone Management commands that share every descriptor field are matched in submission
      // order, which the block keeps only within one SQ, so a twin on the other SQ is left out
      // until the first has its descriptor
      if (c != null && c.zone_mgmt()) foreach (cmds[k])
        if (cmds[k].sqid != c.sqid && cmds[k].opc == c.opc && cmds[k].slba == c.slba &&
            cmds[k].cdw13[16:0] == c.cdw13[16:0] && cmds[k].bytes == c.bytes && !cmds[k].desc_seen) begin
          c = null;
          break;
        end
      if (c == null) continue;
      env.drv.submit(c);
      cmds.push_back(c);
      env.drv.wait_cycles(tb_urand_range(0, 40));
    end
    env.drv.wait_cycles(tb_urand_range(50, 1500));

    // Clear CC.EN with the rest in flight
    foreach (cmds[i]) if (!cmds[i].cqe_seen) begin
      in_flight++;
      kit.stopped(cmds[i], 3);
    end
    tb_log::info($sformatf("round %0d: CC.EN cleared with %0d of %0d commands in flight", r, in_flight, cmds.size()));
    if (r == ROUNDS - 1) clear_over_completions(r, cmds, cycles);
    else env.disable_controller(40000, cycles);

    // Count from the write response of the CC.EN clear, as the scoreboard does
    t_clear = env.t_disabled;

    // A CQE comes before the clear or never, and one with success means the back end
    // carried the command out
    foreach (cmds[i]) begin
      tb_cmd c = cmds[i];
      bit carried = port_watch.cpl_status.exists(c.serial) && port_watch.cpl_status[c.serial] == `SMB_ST_SUCCESS;
      // A CQE address shown in time may be taken late by the host
      if (c.cqe_seen && c.t_cqe_shown > t_clear + env.stop_slack) late++;
      if (!c.cqe_seen && !c.cancelled) tb_log::error($sformatf("round %0d: %s neither completed nor cancelled", r, c.name()));
      if (c.cqe_seen && c.cqe[123:113] == `SMB_ST_SUCCESS && !carried)
        tb_log::error($sformatf("round %0d: %s completed with success, but the back end did not carry it out", r,
                                c.name()));
      if (carried && c.opc != `SMB_OPC_ZONE_RECV) done.push_back(c);
      if (carried && !c.cqe_seen) unseen++;
    end
    stopped += in_flight;
    if (late != 0) tb_log::error($sformatf("round %0d: %0d CQEs written after CC.EN was cleared", r, late));

    // Replay what the back end carried out, in the order of its completions
    done.sort(c) with (port_watch.cpl_t[c.serial]);
    foreach (done[i]) apply(done[i], replay[done[i].slba]);
    tb_log::info($sformatf("round %0d: %0d commands carried out by the back end, %0d CQEs", r, done.size(),
                           cmds.size() - in_flight));

    // Enable again and read every zone of the round
    reenable();
    env.create_io_queues(2, 64, 64, 4);
    env.be.set_at_once();
    r_cmd = kit.receive(1, 1, first, `SMB_ZRA_EXT_REPORT, kit.report_bytes(1, ZONES, 1));
    env.drv.submit(r_cmd);
    wait_done(r_cmd);
    expect_cqe(r_cmd, `SMB_ST_SUCCESS, "read back");
    kit.parse(r_cmd, count, got);
    if (got.size() != ZONES || count != ZONES)
      tb_log::error($sformatf("round %0d: partial report counts %0d zones and holds %0d descriptors, expected %0d", r,
                              count, got.size(), ZONES));
    foreach (got[i]) begin
      if (!replay.exists(got[i].zslba)) begin
        tb_log::error($sformatf("round %0d: report names zone %h", r, got[i].zslba));
        continue;
      end
      if (wrong < 5) wrong += kit.compare(got[i], replay[got[i].zslba], 1, $sformatf("round %0d, replayed", r));
    end
    tb_log::info($sformatf("round %0d: %0d zones read back, %0d differ from the replay", r, got.size(), wrong));
  endtask

  virtual task body();
    int stopped = 0;
    int unseen = 0;
    zoned(1, 0, 6, 64'h10_0000);
    env.be.ns[0].zdes = 2;
    start();
    set_timeout(0, 16);
    for (int r = 0; r < ROUNDS; r++) round(r, stopped, unseen);
    tb_log::info($sformatf("%0d commands stopped by the clear, %0d of them carried out by the back end", stopped,
                           unseen));
    if (stopped == 0 || unseen == 0) tb_log::error("no command was in flight at the back end when CC.EN was cleared");
    port_watch.summary();
    env.drain();
  endtask
endclass

// Set Zone Descriptor Extension of every size over PRP and SGL, with host read errors
// and a tight credit window, read back with Extended Report Zones
class test_zone_extension extends tb_zone_test;
  tb_zm_kit kit;
  tb_zm_port_watch port_watch;
  int next_zone[16];
  int checked;

  function new(tb_env env);
    super.new(env);
    kit = new(env);
    port_watch = new(env.sb);
    env.be.observers.push_back(port_watch);
  endfunction

  function bit [63:0] fresh_zone(int nsid);
    return zone_start(nsid, ++next_zone[nsid-1]);
  endfunction

  task wait_cmd(tb_cmd c, int timeout = 400000);
    int waited = 0;
    while (!c.done && waited < timeout) begin
      env.drv.wait_cycles(20);
      waited += 20;
    end
    if (!c.done) tb_log::error($sformatf("%s: no CQE within %0d cycles", c.name(), timeout));
  endtask

  // Extension over a fresh PRP buffer or an SGL of several Data Blocks
  function tb_cmd extension(int sqid, int nsid, bit [63:0] zslba, bit sgl);
    tb_data_cmd d;
    if (!sgl) return kit.send(sqid, nsid, zslba, `SMB_ZSA_SET_ZDE, 0, 4 * tb_urand_range(0, 1023));
    d = new();
    kit.set_send(d, sqid, nsid, zslba, `SMB_ZSA_SET_ZDE, 0);
    d.stop = d.bytes;
    model.use_sgl(d, tb_urand_range(1, 12), 0, 0, tb_urand_range(1, 4));
    kit.fill(d);
    d.shape = "SGL";
    return d;
  endfunction

  // Read one zone back and compare it with what the host wrote, or with its state before
  task read_zone(int nsid, bit [63:0] zslba, tb_cmd ext, bit applied, tb_zone zone_before, string what);
    tb_cmd r = kit.receive(1 + $urandom % 2, nsid, zslba, `SMB_ZRA_EXT_REPORT, kit.report_bytes(nsid, 1, 1), 0, 1,
                           4 * tb_urand_range(0, 1023));
    tb_zone want;
    longint count;
    tb_zone got[$];
    env.drv.submit(r);
    wait_cmd(r);
    if (!r.cqe_seen || r.cqe[123:113] != `SMB_ST_SUCCESS) begin
      tb_log::error($sformatf("%s: Extended Report Zones completed with %03h", what, r.cqe[123:113]));
      return;
    end
    kit.parse(r, count, got);
    if (got.size() != 1 || count != 1 || got[0].zslba != zslba) begin
      tb_log::error($sformatf("%s: partial report of zone %h counts %0d zones and holds %0d descriptors", what, zslba,
                              count, got.size()));
      return;
    end
    want = zone_before.copy();
    if (applied) begin
      want.state = tb_zone::CLOSED;
      want.zdev = 1;
      want.ext.delete();
      for (int x = 0; x < ext.bytes; x++) want.ext.push_back(kit.host_byte(ext, x));
    end
    void'(kit.compare(got[0], want, 1, what));
    void'(kit.compare(kit.zone_of(nsid, zslba), want, 1, {what, ", back end"}));
    checked++;
  endtask

  // One extension on a fresh zone, its host data failing once or twice on one line
  task one(int nsid, bit sgl, int kind, int count, string what);
    bit [63:0] zslba = fresh_zone(nsid);
    tb_cmd c = extension(1 + $urandom % 2, nsid, zslba, sgl);
    tb_zone zone_before = kit.zone_of(nsid, zslba);
    bit [10:0] want = (count >= 2) ? `SMB_ST_DATA_XFER_ERROR : `SMB_ST_SUCCESS;
    int blocks = env.be.ns[nsid-1].zdes;
    tb_err_rule rule;
    what = $sformatf("%s, ZDES %0d, %s", what, blocks, sgl ? "SGL" : "PRP");
    if (count > 0) begin
      bit [63:0] a = c.host_addr(tb_urand_range(0, c.bytes - 1));
      rule = env.host.add_rd_rule({a[63:6], 6'd0}, {a[63:6], 6'd0}, kind, count);
    end
    env.drv.submit(c);
    if (count >= 2) c.exp_status = '{`SMB_ST_DATA_XFER_ERROR};
    wait_cmd(c);
    expect_status(c, want, what);
    if (rule != null && rule.hits != count)
      tb_log::error($sformatf("%s: %0d of %0d read errors were injected", what, rule.hits, count));
    if (!c.dd_seen) tb_log::error($sformatf("%s: %s has no data-done", what, c.name()));
    else if (want == `SMB_ST_SUCCESS && (c.dd_status != 0 || c.dd_blocks != blocks))
      tb_log::error($sformatf("%s: data-done of %0d blocks with %03h, expected %0d blocks and success", what,
                              c.dd_blocks, c.dd_status, blocks));
    else if (want != `SMB_ST_SUCCESS && c.dd_status == `SMB_ST_SUCCESS)
      tb_log::error($sformatf("%s: %s failed with a successful data-done", what, c.name()));
    read_zone(nsid, zslba, c, want == `SMB_ST_SUCCESS, zone_before, what);
  endtask

  function void expect_status(tb_cmd c, bit [10:0] want, string what);
    if (!c.cqe_seen) return;
    if (c.cqe[123:113] != want)
      tb_log::error($sformatf("%s: %s completed with %03h, expected %03h", what, c.name(), c.cqe[123:113], want));
    else tb_log::info($sformatf("%s: %s completed with %03h", what, c.name(), want));
  endfunction

  // Extensions of the largest sizes at once under a window that fits one of them
  task tight_credit();
    tb_cmd cmds[$];
    bit [63:0] zones[$];
    tb_zone zones_before[$];
    int nsids[$];
    env.be.credit_window = 256;
    env.drv.wait_cycles(200);
    for (int i = 0; i < 12; i++) begin
      int nsid = (i % 3 == 0) ? 3 : (i % 3 == 1) ? 4 : 1 + i % 2;
      bit [63:0] zslba = fresh_zone(nsid);
      tb_cmd c = extension(1 + i % 2, nsid, zslba, i % 4 == 3);
      nsids.push_back(nsid);
      zones.push_back(zslba);
      zones_before.push_back(kit.zone_of(nsid, zslba));
      cmds.push_back(c);
      env.drv.submit(c);
    end
    foreach (cmds[i]) begin
      wait_cmd(cmds[i]);
      expect_status(cmds[i], `SMB_ST_SUCCESS, "tight credit");
    end
    foreach (cmds[i]) read_zone(nsids[i], zones[i], cmds[i], 1, zones_before[i], "tight credit");
    env.be.credit_window = 64'd1 << 30;
  endtask

  // An extension needs an Empty zone, so the back end refuses it on a written or
  // extended zone and leaves the zone as it was
  task not_empty(int nsid);
    bit [63:0] zslba = fresh_zone(nsid);
    tb_cmd a = env.make_append(1, nsid, zslba, 3);
    tb_cmd c;
    tb_zone zone_before;
    note_zone(nsid, zslba);
    send_append(a);
    wait_cmd(a);
    zone_before = kit.zone_of(nsid, zslba);
    c = extension(2, nsid, zslba, 0);
    env.drv.submit(c);
    wait_cmd(c);
    expect_status(c, `TB_ST_ZONE_TRANSITION, "extension of a written zone");
    read_zone(nsid, zslba, c, 0, zone_before, "extension of a written zone");

    zslba = fresh_zone(nsid);
    one(nsid, 0, 0, 0, "first extension of a zone");
    zslba = zone_start(nsid, next_zone[nsid-1]);
    zone_before = kit.zone_of(nsid, zslba);
    c = extension(1, nsid, zslba, 1);
    env.drv.submit(c);
    wait_cmd(c);
    expect_status(c, `TB_ST_ZONE_TRANSITION, "second extension of a zone");
    read_zone(nsid, zslba, c, 0, zone_before, "second extension of a zone");
  endtask

  virtual task body();
    start();
    zoned(1, 0, 0, 0, 0, 10);
    zoned(2, 1, 0, 0, 0, 8);
    zoned(3, 0, 1, 1, 0, 10);
    zoned(4, 1, 0, 0, 0, 8);
    env.be.ns[0].zdes = 1;
    env.be.ns[1].zdes = 2;
    env.be.ns[2].zdes = 64;
    env.be.ns[3].zdes = 255;
    zone_bring_up(2);

    tb_log::info("extensions of 1, 2, 64 and 255 units over PRP and SGL");
    for (int nsid = 1; nsid <= 4; nsid++) for (int sgl = 0; sgl < 2; sgl++) one(nsid, sgl, 0, 0, "plain");

    tb_log::info("host read errors on the extension data, once and twice");
    for (int nsid = 1; nsid <= 4; nsid++)
      for (int kind = tb_err_rule::POISON; kind <= tb_err_rule::DECERR; kind++)
        for (int count = 1; count <= 2; count++)
          one(nsid, 0, kind, count, $sformatf("%s %s", count == 1 ? "one" : "two",
                                              kind == 0 ? "poisoned reads" : kind == 1 ? "SLVERR" : "DECERR"));

    tb_log::info("credit window of 256 blocks");
    tight_credit();

    tb_log::info("extension of a zone that is not Empty");
    for (int nsid = 1; nsid <= 4; nsid++) not_empty(nsid);
    zone_finish();
    tb_log::info($sformatf("%0d zones read back", checked));
    port_watch.summary();
  endtask
endclass

function automatic tb_test tb_create_zm_race_test(string name, tb_env env);
  test_zone_send_race t_zone_send_race;
  test_zone_extension t_zone_extension;
  test_zone_mgmt_cc_en t_zone_mgmt_cc_en;
  case (name)
    "zone_mgmt_cc_en": begin
      t_zone_mgmt_cc_en = new(env);
      return t_zone_mgmt_cc_en;
    end
    "zone_extension": begin
      t_zone_extension = new(env);
      return t_zone_extension;
    end
    "zone_send_race": begin
      t_zone_send_race = new(env);
      return t_zone_send_race;
    end
    default: return null;
  endcase
endfunction
