// Abort racing a Zone Append's completion

// Firmware that takes an Abort admin command from the mailbox and holds it, so the
// test can write ABORT_REQ itself at an exact cycle and then hand back dword 0
class tb_fw_abort_race extends tb_fw_recovery;
  bit holding;
  int held_tag;
  bit [31:0] held_dw10;
  bit finish;
  bit [31:0] finish_dw0;

  function new(tb_fw_model base);
    super.new(base);
  endfunction

  virtual task handle(int tag, bit [31:0] dw[16]);
    if (dw[0][7:0] != 8'h08) begin
      super.handle(tag, dw);
      return;
    end
    held_tag = tag;
    held_dw10 = dw[10];
    finish = 0;
    holding = 1;
    while (!finish && !reset_since(work_mark)) @(posedge apb.clk);
    holding = 0;
    if (!reset_since(work_mark)) complete(tag, finish_dw0, 0);
  endtask
endclass

// Port events of one trial, in clock edges
class tb_race_trial;
  int index;
  int aim;
  tb_cmd append;
  longint t_req = -1;
  longint t_irq = -1;
  longint t_ans = -1;
  longint t_cpl = -1;
  longint t_tag_first = -1;
  longint t_tag_last = -1;
  bit irq_low_at_req;
  bit [10:0] be_status;
  bit [63:0] be_lba;
  bit found;

  function bit placed();
    return t_cpl >= 0 && be_status == `SMB_ST_SUCCESS;
  endfunction

  function int offset_req();
    return int'(t_cpl - t_req);
  endfunction

  function int offset_irq();
    return int'(t_cpl - t_irq);
  endfunction
endclass

// Abort of a Zone Append swept across the cycle in which s_cpl takes its completion
class test_zone_abort_race extends tb_zone_review_test;
  localparam int ZONES = 16;
  localparam int SPAN = 20;
  localparam int REPEATS = 2;

  tb_fw_abort_race race_fw;
  tb_race_trial cur;
  tb_race_trial trials[$];
  bit [63:0] success_sectors[ZONES];

  function new(tb_env env);
    super.new(env);
    watchdog = 6_000_000;
    race_fw = new(rfw);
    race_fw.ref_model = env.ref_model;
    rfw = race_fw;
    env.fw = race_fw;
  endfunction

  // Record the trial's port events at each edge
  task watch_ports();
    forever begin
      @(posedge env.ctl.clk);
      if (cur != null && env.ctl.rst_n === 1'b1) sample(cur, env.ctl.cycle);
    end
  endtask

  function void sample(tb_race_trial t, longint now);
    virtual tb_apb_if apb = race_fw.apb;
    virtual tb_be_if be = env.be.vif;
    int tag = t.append.tag;

    if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1) begin
      if (apb.pwrite === 1'b1 && apb.paddr == `SMB_APB_ABORT_REQ && t.t_req < 0) begin
        t.t_req = now;
        t.irq_low_at_req = env.ctl.fw_irq === 1'b0;
      end
      if (apb.pwrite === 1'b0 && apb.paddr == `SMB_APB_ABORT_ANS && apb.prdata[31] === 1'b1 && t.t_ans < 0)
        t.t_ans = now;
    end
    if (t.t_req >= 0 && t.t_irq < 0 && env.ctl.fw_irq === 1'b1) t.t_irq = now;

    if (be.cpl_valid === 1'b1 && be.cpl_ready === 1'b1 && be.cpl_data[`SMB_CPL_QUIESCE] === 1'b0 &&
        int'(be.cpl_data[`SMB_CPL_TAG]) == tag && t.t_cpl < 0) begin
      t.t_cpl = now;
      t.be_status = be.cpl_data[`SMB_CPL_STATUS];
      t.be_lba = be.cpl_data[`SMB_CPL_LBA];
    end

    // Note every cycle an abort-tag of the trial's tag is shown, taken or not
    if (be.desc_valid === 1'b1 && be.desc_data[`SMB_DESC_TYPE] == `SMB_DT_ABORT_TAG &&
        int'(be.desc_data[`SMB_DESC_TAG]) == tag) begin
      if (t.t_tag_first < 0) t.t_tag_first = now;
      t.t_tag_last = now;
    end
  endfunction

  // One Zone Append and its Abort, with the completion released aim cycles after the request
  task trial(int index, int aim);
    bit [63:0] zslba = 64'(index % ZONES) * zone_lbas(1);
    int nlb = tb_urand_range(0, 15);
    tb_cmd c = append(1, 1, zslba, nlb);
    bit [63:0] lba = next_lba(1, zslba);
    bit [63:0] wp_before = env.be.write_pointer(0, zslba);
    tb_race_trial t = new();
    tb_cmd abort_cmd;
    bit [31:0] value;
    int waited;
    string what;

    t.index = index;
    t.aim = aim;
    t.append = c;
    what = $sformatf("trial %0d, aim %0d", index, aim);

    // Hold the completion past the data-done
    env.be.hold = 1;
    env.drv.submit(c);
    wait_for(c, 1, 40000, "data-done");
    cur = t;

    // Queue the Abort admin command and wait until firmware holds it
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
      return;
    end
    if (race_fw.held_dw10 != {c.cid, 16'(c.sqid)})
      tb_log::error($sformatf("%s: Abort command dword 10 reads %h", what, race_fw.held_dw10));

    // Start both from one falling edge. Each path takes two edges to reach the port, so
    // the completion is taken aim edges after the request is.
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

    // Poll the answer back to back
    waited = 0;
    do begin
      race_fw.read(16'(`SMB_APB_ABORT_ANS), value);
      waited++;
    end while (!value[31] && waited < 20000);
    if (!value[31]) tb_log::error($sformatf("%s: no Abort answer", what));
    t.found = value[31] && value[0];
    race_fw.finish_dw0 = {31'd0, !t.found};
    race_fw.finish = 1;

    wait_done(c);
    wait_done(abort_cmd);
    stops.answered(c, t.found, t.t_ans);
    env.drv.wait_cycles(4);
    cur = null;
    check_trial(t, abort_cmd, lba, wp_before, what);
    trials.push_back(t);
  endtask

  // One outcome, agreed on by the answer, both CQEs and the back end
  function void check_trial(tb_race_trial t, tb_cmd abort_cmd, bit [63:0] lba, bit [63:0] wp_before, string what);
    tb_cmd c = t.append;
    bit [10:0] status = c.cqe[123:113];
    bit [63:0] wp_after = env.be.write_pointer(0, c.slba);
    bit [63:0] moved = wp_after - wp_before;

    tb_log::info($sformatf("%s: request at %0d, fw_irq at %0d, completion at %0d (%0d from the request), %s, %s, CQE %03h",
                           what, t.t_req, t.t_irq, t.t_cpl, t.offset_req(), t.found ? "found" : "not found",
                           t.placed() ? "placed" : "not placed", status));
    if (!c.cqe_seen || !abort_cmd.cqe_seen) return;
    if (status == `SMB_ST_SUCCESS) success_sectors[t.index%ZONES] += 64'(c.nlb + 1);

    if (abort_cmd.cqe[123:113] != `SMB_ST_SUCCESS || abort_cmd.cqe[0] != !t.found)
      tb_log::error($sformatf("%s: Abort command CQE status %03h, dword 0 %h, for an answer %s", what,
                              abort_cmd.cqe[123:113], abort_cmd.cqe[31:0], t.found ? "found" : "not found"));
    if (t.found != (status == `SMB_ST_ABORT_REQUESTED))
      tb_log::error($sformatf("%s: %s answered %s, its CQE carries %03h", what, c.name(),
                              t.found ? "found" : "not found", status));
    if (t.t_cpl < 0) tb_log::error($sformatf("%s: %s has no back-end completion", what, c.name()));

    if (t.placed()) begin
      if (t.found)
        tb_log::error($sformatf("%s: %s was placed by the back end at cycle %0d, but its Abort answered found",
                                what, c.name(), t.t_cpl));
      if (status != `SMB_ST_SUCCESS)
        tb_log::error($sformatf("%s: placed %s completed with %03h, expected 000", what, c.name(), status));
      else if (cqe_lba(c) != lba || t.be_lba != lba)
        tb_log::error($sformatf("%s: placed %s carries LBA %0hh, the back end assigned %0hh, expected %0hh", what,
                                c.name(), cqe_lba(c), t.be_lba, lba));
      // An abort-tag shown or queued before the tag is freed may still reach the back end
      // after the completion, but one first shown after the CQE write was dropped too late
      if (t.t_tag_last > t.t_cpl && t.t_tag_first >= c.t_cqe)
        tb_log::error($sformatf("%s: abort-tag descriptor of placed %s first shown at cycle %0d, after its CQE write at %0d",
                                what, c.name(), t.t_tag_first, c.t_cqe));
      if (moved != 64'(c.nlb + 1))
        tb_log::error($sformatf("%s: write pointer moved by %0d for %0d placed sectors", what, moved, c.nlb + 1));
      placed(1, c.slba, c.nlb);
    end else begin
      if (t.t_cpl >= 0 && t.be_status != `SMB_ST_ABORT_REQUESTED)
        tb_log::error($sformatf("%s: back end completed %s with %03h", what, c.name(), t.be_status));
      if (t.t_tag_first < 0 || (t.t_cpl >= 0 && t.t_tag_first >= t.t_cpl))
        tb_log::error($sformatf("%s: %s not placed, abort-tag at cycle %0d and completion at %0d", what, c.name(),
                                t.t_tag_first, t.t_cpl));
      if (!t.found) tb_log::error($sformatf("%s: %s was not placed, but its Abort answered not found", what, c.name()));
      if (moved != 0) tb_log::error($sformatf("%s: write pointer moved by %0d without a placement", what, moved));
    end
  endfunction

  // Trials per offset, with their outcomes
  function void report();
    int count[int];
    int found[int];
    int placed_count[int];
    int irq_lo[int];
    int irq_hi[int];
    int lo = 0;
    int hi = 0;
    int last_placed = -1000;
    int first_found = 1000;
    foreach (trials[i]) begin
      tb_race_trial t = trials[i];
      int d = t.offset_req();
      if (t.t_req < 0 || t.t_cpl < 0) continue;
      if (!count.exists(d)) begin
        count[d] = 0;
        found[d] = 0;
        placed_count[d] = 0;
        irq_lo[d] = 1000;
        irq_hi[d] = -1000;
      end
      count[d]++;
      if (t.found) found[d]++;
      if (t.placed()) placed_count[d]++;
      if (t.placed() && d > last_placed) last_placed = d;
      if (t.found && d < first_found) first_found = d;
      if (t.irq_low_at_req && t.t_irq >= 0) begin
        if (t.offset_irq() < irq_lo[d]) irq_lo[d] = t.offset_irq();
        if (t.offset_irq() > irq_hi[d]) irq_hi[d] = t.offset_irq();
      end
      if (d < lo) lo = d;
      if (d > hi) hi = d;
    end
    tb_log::info("edges from the ABORT_REQ write to the completion (and from the rise of fw_irq): outcomes");
    for (int d = lo; d <= hi; d++) begin
      string irq;
      if (!count.exists(d)) continue;
      if (irq_lo[d] > irq_hi[d]) irq = "fw_irq not seen";
      else if (irq_lo[d] == irq_hi[d]) irq = $sformatf("fw_irq %0d", irq_lo[d]);
      else irq = $sformatf("fw_irq %0d to %0d", irq_lo[d], irq_hi[d]);
      tb_log::info($sformatf("  %3d (%s): %0d trials, %0d found, %0d placed", d, irq, count[d], found[d],
                             placed_count[d]));
    end
    tb_log::info($sformatf("latest placed offset %0d, earliest found offset %0d", last_placed, first_found));
    if (last_placed == -1000 || first_found == 1000)
      tb_log::error("the sweep did not give both outcomes, so it missed the race");
  endfunction

  // Every zone's write pointer holds exactly the appends that the host saw succeed
  function void check_write_pointers();
    for (int z = 0; z < ZONES; z++) begin
      bit [63:0] zslba = 64'(z) * zone_lbas(1);
      if (env.be.write_pointer(0, zslba) != success_sectors[z])
        tb_log::error($sformatf("zone %0d: write pointer %0d, the successful CQEs account for %0d", z,
                                env.be.write_pointer(0, zslba), success_sectors[z]));
    end
  endfunction

  virtual task body();
    int aims[$];
    zoned(1, 0, 10, 64'h10_0000);
    start();
    env.be.set_at_once();
    fork
      watch_ports();
    join_none

    for (int r = 0; r < REPEATS; r++) for (int d = -SPAN; d <= SPAN; d++) aims.push_back(d);
    aims.shuffle();
    tb_log::info($sformatf("%0d trials, completion released %0d to %0d cycles from the Abort request", aims.size(),
                           -SPAN, SPAN));
    foreach (aims[i]) trial(i, aims[i]);

    env.drain();
    report();
    check_write_pointers();
  endtask
endclass

function automatic tb_test tb_create_zone_race_test(string name, tb_env env);
  test_zone_abort_race t_zone_abort_race;
  case (name)
    "zone_abort_race": begin
      t_zone_abort_race = new(env);
      return t_zone_abort_race;
    end
    default: return null;
  endcase
endfunction
