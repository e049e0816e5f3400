// Recovery tests

// Firmware registers of the recovery paths
class tb_recovery_reg;
  localparam int unsigned QSC_DROP = 'h0010;
  localparam int unsigned CMD_TIMEOUT = 'h0514;
  localparam int unsigned SWEEP_INTERVAL = 'h0518;
  localparam int unsigned MOVE_BUFLEN = 'h0614;
  localparam int unsigned ABORT_REQ = 'h0800;
  localparam int unsigned ABORT_ANS = 'h0804;
  localparam int unsigned BUSY_MASK = 'h8000;
  localparam int unsigned VALID_MASK = 'h8000_0000;
  localparam int unsigned QSC_QOP_MASK = 'h100;
  localparam int unsigned QSC_MOVE_MASK = 'h200;
  localparam int unsigned QSC_ABORT_MASK = 'h400;
  localparam int QOP_CANCELLED = 6;
  localparam bit [7:0] EV_SQE_RETRY = 8'h10;
  localparam bit [7:0] EV_SQE_FATAL = 8'h11;
  localparam bit [7:0] EV_TIMEOUT = 8'h40;
  localparam bit [7:0] EV_UNINDEXED = 8'h41;
endclass

class tb_abort_answer;
  int sqid;
  bit [15:0] cid;
  bit answered;
  bit found;
  longint t_req;
  longint t_ans;
endclass

// Firmware with Abort, Asynchronous Event Requests and moves at any dword offset
class tb_fw_recovery extends tb_fw_model;
  bit hold_mailbox;
  bit quiescing;
  bit direct_qop;
  bit moving;
  int aer_tags[$];
  bit [15:0] aer_cids[$];
  tb_abort_answer answers[$];
  int abort_wait_max = 100000;
  int move_pieces = 3;

  function new(tb_fw_model base);
    super.new(base.apb, base.ctl, base.be, base.dmem);
    hmem = base.hmem;
  endfunction

  virtual task run();
    running = 1;
    forever begin
      bit [31:0] status;
      @(posedge apb.clk);
      if (ctl.rst_n !== 1'b1 || ctl.fw_irq !== 1'b1) continue;
      work_mark = ctl.reset_edges;
      read(16'(SMB_APB_IRQ_STATUS), status);
      if (status & SMB_IRQ_CC_CHANGE_MASK) begin
        write(16'(SMB_APB_IRQ_STATUS), SMB_IRQ_CC_CHANGE_MASK);
        check_quiesce();
      end
      if (status & SMB_IRQ_ELOG_MASK) drain_log();
      if ((status & SMB_IRQ_MBX_MASK) && !hold_mailbox) service_mailbox();
      // A queue operation started by the test reads its own done bit, which shares this cause
      if (direct_qop) status &= ~SMB_IRQ_QOP_DONE_MASK;
      if (status & (SMB_IRQ_ABORT_ANS_MASK | SMB_IRQ_MOVE_DONE_MASK | SMB_IRQ_QOP_DONE_MASK))
        write(16'(SMB_APB_IRQ_STATUS),
              status & (SMB_IRQ_ABORT_ANS_MASK | SMB_IRQ_MOVE_DONE_MASK | SMB_IRQ_QOP_DONE_MASK));
      // Leave a standing cause without spinning on it
      if (hold_mailbox || direct_qop) repeat (16) @(posedge apb.clk);
    end
  endtask

  // Drop work tied to commands while CC.EN is clear or a shutdown was asked for
  task check_quiesce();
    bit [31:0] value;
    read(16'(SMB_APB_CTRL_STATUS), value);
    quiescing = !value[0] || value[9:8] != 0;
  endtask

  // Send one Abort request and wait for its answer
  task abort_request(int sqid, bit [15:0] cid, output tb_abort_answer a);
    bit [31:0] value;
    int waited = 0;
    a = new();
    a.sqid = sqid;
    a.cid = cid;
    write(16'(tb_recovery_reg::ABORT_REQ), {cid, 8'd0, 8'(sqid)});
    a.t_req = ctl.cycle;
    forever begin
      read(16'(tb_recovery_reg::ABORT_ANS), value);
      if (value & tb_recovery_reg::VALID_MASK) begin
        a.answered = 1;
        a.found = value[0];
        a.t_ans = ctl.cycle;
        break;
      end
      if (ctl.rst_n !== 1'b1 || quiescing || waited > abort_wait_max) break;
      repeat (4) @(posedge apb.clk);
      waited += 4;
      if (waited % 256 == 0) check_quiesce();
    end
    if (!a.answered && !quiescing && ctl.rst_n === 1'b1)
      tb_log::error($sformatf("Abort of SQ %0d CID %h got no answer in %0d cycles", sqid, cid, waited));
    answers.push_back(a);
    tb_log::info($sformatf("Abort of SQ %0d CID %h: %s", sqid, cid,
                           !a.answered ? "no answer" : a.found ? "found" : "not found"));
  endtask

  // Move a range of a command's data in pieces at dword offsets
  task move_pieces_of(bit from_host, int tag, int first, int len, int buflen, output bit [10:0] st);
    int cuts[$];
    int pos = first;
    st = 0;
    for (int i = 1; i < move_pieces; i++) cuts.push_back(first + 4 * tb_urand_range(1, len / 4 - 1));
    cuts.sort();
    cuts.push_back(first + len);
    foreach (cuts[i]) begin
      bit [10:0] piece_st;
      if (cuts[i] <= pos) continue;
      move_range(from_host, tag, pos, cuts[i] - pos, buflen, piece_st);
      if (piece_st != 0 && st == 0) st = piece_st;
      pos = cuts[i];
      if (quiescing) return;
    end
  endtask

  task move_range(bit from_host, int tag, int offset, int len, int buflen, output bit [10:0] st);
    bit [31:0] value;
    int waited = 0;
    write(16'(SMB_APB_MOVE_TAG), 32'(tag));
    write(16'(SMB_APB_MOVE_OFFSET), 32'(offset));
    write(16'(SMB_APB_MOVE_LEN), 32'(len));
    write(16'(tb_recovery_reg::MOVE_BUFLEN), 32'(buflen));
    write(16'(SMB_APB_MOVE_CMD), 32'(from_host));
    tb_log::debug($sformatf("move tag %0d offset %0d length %0d buffer %0d %s", tag, offset, len, buflen,
                            from_host ? "to the slot" : "to the host"));
    st = 11'h006;
    moving = 1;
    forever begin
      read(16'(SMB_APB_MOVE_DONE), value);
      if (value & SMB_MOVE_DONE_VALID_MASK) break;
      if (ctl.rst_n !== 1'b1 || quiescing || waited > 200000) begin
        if (waited > 200000) tb_log::error($sformatf("move of tag %0d at offset %0d never finished", tag, offset));
        moving = 0;
        return;
      end
      repeat (8) @(posedge apb.clk);
      waited += 8;
      if (waited % 256 == 0) check_quiesce();
    end
    moving = 0;
    write(16'(SMB_APB_IRQ_STATUS), SMB_IRQ_MOVE_DONE_MASK);
    if ((value & 32'h3FF) != 32'(tag))
      tb_log::error($sformatf("move-done for tag %0d, expected %0d", value & 32'h3FF, tag));
    st = 11'((value >> SMB_MOVE_DONE_ST_SHIFT) & 32'h7FF);
  endtask

  // Remove whatever the mailbox still holds, without answering it
  task discard_mailbox();
    bit [31:0] count;
    read(16'(SMB_APB_MBX_STATUS), count);
    repeat (count & SMB_MBX_COUNT_MASK) write(16'(SMB_APB_MBX_POP), 0);
  endtask

  virtual task handle(int tag, bit [31:0] dw[16]);
    bit [7:0] opc = dw[0][7:0];
    bit [15:0] cid = dw[0][31:16];
    bit [10:0] st = 0;
    bit [31:0] dw0 = 0;
    case (opc)
      8'h08: begin
        tb_abort_answer a;
        abort_request(dw[10][15:0], dw[10][31:16], a);
        if (!a.answered) return;
        // Dword 0 bit 0 set means the command was not aborted
        dw0 = {31'd0, !a.found};
      end
      `SMB_OPC_ADMIN_AER: begin
        aer_tags.push_back(tag);
        aer_cids.push_back(cid);
        tb_log::info($sformatf("Asynchronous Event Request CID %h held on tag %0d", cid, tag));
        return;
      end
      8'h06: begin
        bit [39:0] slot = data_base + (40'(tag) << 17);
        bit [63:0] key = tb_admin_data_key(cid);
        for (int l = 0; l < 64; l++) dmem.write_line(64'(slot) + 64'(64 * l), tb_pattern_line(key + 64'(l)), '1);
        move_range(0, tag, 0, 4096, 4096, st);
      end
      8'h02: begin
        int bytes = 4 * ({dw[11][15:0], dw[10][31:16]} + 1);
        bit [39:0] slot = data_base + (40'(tag) << 17);
        bit [63:0] key = tb_admin_data_key(cid);
        for (int l = 0; l < (bytes + 63) / 64; l++)
          dmem.write_line(64'(slot) + 64'(64 * l), tb_pattern_line(key + 64'(l)), '1);
        move_pieces_of(0, tag, 0, bytes, bytes, st);
      end
      8'h11: begin
        int bytes = 4 * (dw[10] + 1);
        be.admin_slots[tag] = 1;
        move_pieces_of(1, tag, 0, bytes, bytes, st);
        check_download(tag, dw, bytes);
        be.admin_slots.delete(tag);
      end
      default: begin
        super.handle(tag, dw);
        return;
      end
    endcase
    if (ctl.rst_n !== 1'b1 || quiescing) return;
    complete(tag, dw0, st);
  endtask

  // The slot must hold exactly the downloaded bytes, and the guard bytes after them must be untouched
  function void check_download(int tag, bit [31:0] dw[16], int bytes);
    bit [63:0] prp1 = {dw[7], dw[6]};
    bit [63:0] prp2 = {dw[9], dw[8]};
    bit [39:0] slot = data_base + (40'(tag) << 17);
    int wrong = 0;
    for (int x = 0; x < bytes + 64; x++) begin
      bit [7:0] expected;
      if (x < bytes) begin
        bit [63:0] host = (x < 4096 - prp1[11:0]) ? prp1 + 64'(x) : prp2 + 64'(x - (4096 - prp1[11:0]));
        expected = hmem.read_byte(host);
      end else begin
        expected = 8'hA5;
      end
      if (dmem.read_byte(64'(slot) + 64'(x)) != expected && wrong++ < 3)
        tb_log::error($sformatf("download tag %0d: slot byte %0d is %02h, expected %02h", tag, x,
                                dmem.read_byte(64'(slot) + 64'(x)), expected));
    end
    tb_log::info($sformatf("download of %0d bytes into tag %0d checked, %0d bytes wrong", bytes, tag, wrong));
  endfunction
endclass

// Abort answers, stop times and abort-tag descriptors
class tb_stop_model;
  tb_scoreboard sb;
  tb_be_agent be;
  longint stop_t[int];
  longint host_aw_t[int][$];
  longint dram_aw_t[int][$];
  longint data_ar_t[int];
  int abort_tags[int];
  longint abort_tag_t[int];
  int found_count;
  int missed_count;

  function new(tb_scoreboard sb, tb_be_agent be);
    this.sb = sb;
    this.be = be;
  endfunction

  // Allow Command Abort Requested until the answer is known
  function void requested(tb_cmd c);
    if (!c.status_ok(`SMB_ST_ABORT_REQUESTED)) c.exp_status.push_back(`SMB_ST_ABORT_REQUESTED);
  endfunction

  // The answer and the completion must agree
  function void answered(tb_cmd c, bit found, longint t);
    bit [10:0] kept[$];
    if (found) begin
      found_count++;
      stop_t[c.serial] = t;
      if (c.cqe_seen && c.cqe[123:113] != `SMB_ST_ABORT_REQUESTED)
        tb_log::error($sformatf("%s: Abort answered found, but the CQE carries %03h", c.name(), c.cqe[123:113]));
      c.exp_status.delete();
      c.exp_status.push_back(`SMB_ST_ABORT_REQUESTED);
      check_stop(c);
    end else begin
      missed_count++;
      if (c.cqe_seen && c.cqe[123:113] == `SMB_ST_ABORT_REQUESTED)
        tb_log::error($sformatf("%s: Abort answered not found, but the CQE carries 0/07h", c.name()));
      foreach (c.exp_status[i]) if (c.exp_status[i] != `SMB_ST_ABORT_REQUESTED) kept.push_back(c.exp_status[i]);
      c.exp_status = kept;
    end
  endfunction

  // A Write is stopped within 32 cycles of the stop or of entering its stream, whichever is later
  function longint dram_bound(tb_cmd c);
    longint bound = stop_t[c.serial];
    if (data_ar_t.exists(c.serial) && data_ar_t[c.serial] > bound) bound = data_ar_t[c.serial];
    return bound + 32;
  endfunction

  // Data of a stopped command: no host or DRAM burst starts after the stop
  function void check_stop(tb_cmd c);
    if (!stop_t.exists(c.serial)) return;
    if (host_aw_t.exists(c.serial))
      foreach (host_aw_t[c.serial][i])
        if (host_aw_t[c.serial][i] > stop_t[c.serial])
          tb_log::error($sformatf("%s: host data burst at cycle %0d after its stop at %0d", c.name(),
                                  host_aw_t[c.serial][i], stop_t[c.serial]));
    if (dram_aw_t.exists(c.serial))
      foreach (dram_aw_t[c.serial][i])
        if (dram_aw_t[c.serial][i] > dram_bound(c))
          tb_log::error($sformatf("%s: DRAM burst at cycle %0d after its stop at %0d", c.name(),
                                  dram_aw_t[c.serial][i], stop_t[c.serial]));
  endfunction

  function void host_aw(tb_wr_rec w);
    bit [63:0] pfn = w.addr >> 12;
    tb_cmd c;
    if (w.id < 16 || w.id > 19 || !sb.page_cmd.exists(pfn)) return;
    c = sb.page_cmd[pfn];
    // An address already presented cannot be withdrawn, so it counts from its first valid
    // cycle. One queued at the host port behind a presented address counts from that one.
    host_aw_t[c.serial].push_back(w.t_issue);
    if (stop_t.exists(c.serial) && w.t_issue > stop_t[c.serial])
      tb_log::error($sformatf("%s: host data burst at %h presented at cycle %0d after its stop at cycle %0d",
                              c.name(), w.addr, w.t_aw_valid, stop_t[c.serial]));
  endfunction

  function void dram_aw(tb_wr_rec w);
    bit [63:0] a = w.addr & 64'hFF_FFFF_FFFF;
    int tag;
    tb_cmd c;
    if (a < be.data_base || a >= be.data_base + (64'd1024 << 17)) return;
    tag = int'((a - be.data_base) >> 17);
    if (!sb.by_tag.exists(tag)) return;
    c = sb.by_tag[tag];
    dram_aw_t[c.serial].push_back(w.t_aw);
    if (stop_t.exists(c.serial) && w.t_aw > dram_bound(c))
      tb_log::error($sformatf("%s: DRAM burst at %h after its stop at cycle %0d", c.name(), w.addr,
                              stop_t[c.serial]));
  endfunction

  // A timed-out or found command gets at most one abort-tag descriptor
  function void desc(bit [127:0] d, longint t);
    int tag = d[`SMB_DESC_TAG];
    tb_cmd c;
    if (d[`SMB_DESC_TYPE] != `SMB_DT_ABORT_TAG) return;
    if (!sb.by_tag.exists(tag)) return;
    c = sb.by_tag[tag];
    abort_tags[c.serial] = abort_tags.exists(c.serial) ? abort_tags[c.serial] + 1 : 1;
    abort_tag_t[c.serial] = t;
    if (abort_tags[c.serial] > 1) tb_log::error($sformatf("%s: second abort-tag descriptor", c.name()));
  endfunction

  function int abort_tag_count(tb_cmd c);
    return abort_tags.exists(c.serial) ? abort_tags[c.serial] : 0;
  endfunction

  function int host_bursts(tb_cmd c);
    return host_aw_t.exists(c.serial) ? host_aw_t[c.serial].size() : 0;
  endfunction
endclass

class tb_stop_host_watch extends tb_axi_observer;
  tb_stop_model m;
  longint sqe_ar_t[int];
  function new(tb_stop_model m);
    this.m = m;
  endfunction
  virtual function void on_aw(string name, tb_wr_rec w);
    m.host_aw(w);
  endfunction
  // Remember when each SQ entry's read was issued
  virtual function void on_ar(string name, tb_rd_req r);
    if (r.id >= 8 && r.id <= 15 && m.sb.page_any.exists(r.addr >> 12)) begin
      tb_cmd c = m.sb.page_any[r.addr>>12];
      if (!m.data_ar_t.exists(c.serial)) m.data_ar_t[c.serial] = r.t_ar;
    end
    if (r.id > 7) return;
    foreach (m.sb.ref_model.sq[q]) begin
      tb_sq_model s = m.sb.ref_model.sq[q];
      if (s.created && r.addr >= s.base && r.addr < s.base + 64 * s.size)
        for (int k = 0; k < r.len; k++) sqe_ar_t[q*65536+int'((r.addr-s.base)/64)+k] = r.t_ar;
    end
  endfunction
endclass

class tb_stop_dram_watch extends tb_axi_observer;
  tb_stop_model m;
  function new(tb_stop_model m);
    this.m = m;
  endfunction
  virtual function void on_aw(string name, tb_wr_rec w);
    m.dram_aw(w);
  endfunction
endclass

class tb_stop_be_watch extends tb_be_observer;
  tb_stop_model m;
  function new(tb_stop_model m);
    this.m = m;
  endfunction
  virtual function void on_desc(bit [127:0] desc, longint now);
    m.desc(desc, now);
  endfunction
endclass

// Common set-up of the recovery tests
class tb_recovery_test extends tb_traffic_test;
  tb_fw_recovery rfw;
  tb_stop_model stops;
  tb_stop_host_watch host_watch;

  function new(tb_env env);
    tb_stop_dram_watch dram_watch;
    tb_stop_be_watch be_watch;
    super.new(env);
    watchdog = 4_000_000;
    rfw = new(env.fw);
    env.fw = rfw;
    stops = new(env.sb, env.be);
    host_watch = new(stops);
    dram_watch = new(stops);
    be_watch = new(stops);
    env.host.observers.push_back(host_watch);
    env.dram.observers.push_back(dram_watch);
    env.be.observers.push_back(be_watch);
  endfunction

  // Wait for the command descriptor (0) or the data-done (1) of a command
  task wait_for(tb_cmd c, int which, int timeout, string what);
    int waited = 0;
    while (!(which == 0 ? c.desc_seen : c.dd_seen) && waited < timeout) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    if (!(which == 0 ? c.desc_seen : c.dd_seen))
      tb_log::error($sformatf("%s: %s did not come within %0d cycles", c.name(), what, timeout));
  endtask

  task wait_bursts(tb_cmd c, int count, int timeout);
    int waited = 0;
    while (stops.host_bursts(c) < count && waited < timeout) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    if (stops.host_bursts(c) < count) tb_log::error($sformatf("%s: no host data burst in %0d cycles", c.name(), timeout));
  endtask

  // Cycle at which the SQE of a command was read, or -1
  function longint sqe_ar_cycle(tb_cmd c);
    int key = c.sqid * 65536 + c.slot;
    if (!host_watch.sqe_ar_t.exists(key) || host_watch.sqe_ar_t[key] < c.t_submit) return -1;
    return host_watch.sqe_ar_t[key];
  endfunction

  task wait_sqe_ar(tb_cmd c, int timeout);
    int waited = 0;
    while (sqe_ar_cycle(c) < 0 && waited < timeout) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    if (sqe_ar_cycle(c) < 0) tb_log::error($sformatf("%s: SQE read not issued in %0d cycles", c.name(), timeout));
  endtask

  // Abort through an admin command, as the host does it
  task admin_abort(tb_cmd c, int expect_found, string state);
    tb_cmd a = env.drv.new_admin(8'h08, {c.cid, 16'(c.sqid)}, 0);
    bit found;
    stops.requested(c);
    env.drv.admin(a);
    if (!a.cqe_seen) return;
    found = !a.cqe[0];
    stops.answered(c, found, rfw.answers.size() > 0 ? rfw.answers[$].t_ans : env.ctl.cycle);
    report_answer(c, found, expect_found, state);
  endtask

  // Abort written by firmware directly, for exact timing
  task direct_abort(tb_cmd c, int expect_found, string state);
    tb_abort_answer a;
    stops.requested(c);
    rfw.abort_request(c.sqid, c.cid, a);
    if (!a.answered) return;
    stops.answered(c, a.found, a.t_ans);
    report_answer(c, a.found, expect_found, state);
  endtask

  function void report_answer(tb_cmd c, bit found, int expect_found, string state);
    tb_log::info($sformatf("%s: Abort of %s answered %s", state, c.name(), found ? "found" : "not found"));
    if (expect_found >= 0 && found != expect_found)
      tb_log::error($sformatf("%s: Abort of %s answered %s, expected %s", state, c.name(),
                              found ? "found" : "not found", expect_found ? "found" : "not found"));
  endfunction

  task wait_done(tb_cmd c, int timeout = 400000);
    int waited = 0;
    while (!c.done && waited < timeout) begin
      env.drv.wait_cycles(20);
      waited += 20;
    end
    if (!c.done) tb_log::error($sformatf("%s: no CQE within %0d cycles", c.name(), timeout));
  endtask

  function void expect_cqe(tb_cmd c, bit [10:0] st, string state);
    if (c.cqe_seen && c.cqe[123:113] != st)
      tb_log::error($sformatf("%s: %s completed with %03h, expected %03h", state, c.name(), c.cqe[123:113], st));
  endfunction

  function int count_code(bit [7:0] code);
    return rfw.count_events(code);
  endfunction

  task read_apb(int unsigned addr, output bit [31:0] value);
    rfw.read(16'(addr), value);
  endtask

  task set_timeout(int unsigned cycles, int unsigned interval);
    rfw.write(16'(tb_recovery_reg::CMD_TIMEOUT), cycles);
    rfw.write(16'(tb_recovery_reg::SWEEP_INTERVAL), interval);
  endtask
endclass

// Abort of a command in every state
class test_abort_states extends tb_recovery_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    tb_cmd c;
    tb_cmd r;
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);

    tb_log::info("state: not yet fetched");
    c = env.make_io(`SMB_OPC_READ, 1, 1, 7);
    env.drv.submit(c, 0);
    admin_abort(c, 0, "not yet fetched");
    env.drv.ring_sq(1);
    wait_done(c);
    expect_cqe(c, `SMB_ST_SUCCESS, "not yet fetched");

    tb_log::info("state: fetch in flight");
    env.host.rd_lat_min = 1500;
    env.host.rd_lat_max = 1500;
    c = env.make_io(`SMB_OPC_WRITE, 1, 1, 7);
    env.drv.submit(c);
    wait_sqe_ar(c, 2000);
    env.host.rd_lat_min = 20;
    env.host.rd_lat_max = 200;
    direct_abort(c, 1, "fetch in flight");
    wait_done(c);

    tb_log::info("state: waiting for a stream (no credit)");
    env.be.credit_window = 0;
    env.drv.wait_cycles(50);
    c = env.make_io(`SMB_OPC_WRITE, 1, 1, 15);
    env.drv.submit(c);
    wait_for(c, 0, 5000, "command descriptor");
    env.drv.wait_cycles(300);
    admin_abort(c, 1, "waiting for a stream");
    env.be.credit_window = 64'd1 << 30;
    wait_done(c);
    if (c.dd_seen && c.dd_status != `SMB_ST_ABORT_REQUESTED)
      tb_log::error($sformatf("%s: data-done status %03h after a found Abort", c.name(), c.dd_status));

    tb_log::info("state: Write data in staging");
    env.dram.wready_pct = 0;
    c = env.make_io(`SMB_OPC_WRITE, 1, 1, 63);
    env.drv.submit(c);
    wait_for(c, 0, 5000, "command descriptor");
    env.drv.wait_cycles(1500);
    admin_abort(c, 1, "Write data in staging");
    env.dram.wready_pct = 85;
    wait_done(c);
    if (c.dd_seen && c.dd_status != `SMB_ST_ABORT_REQUESTED)
      tb_log::error($sformatf("%s: data-done status %03h after a found Abort", c.name(), c.dd_status));

    tb_log::info("state: at the back end");
    env.be.hold = 1;
    c = env.make_io(`SMB_OPC_WRITE, 1, 1, 7);
    r = env.make_io(`SMB_OPC_READ, 1, 1, 7);
    env.drv.submit(c);
    env.drv.submit(r);
    wait_for(c, 1, 20000, "data-done of the Write");
    wait_for(r, 0, 5000, "command descriptor of the Read");
    admin_abort(c, 1, "Write at the back end");
    admin_abort(r, 1, "Read at the back end");
    env.drv.wait_cycles(200);
    if (stops.abort_tag_count(c) != 1 || stops.abort_tag_count(r) != 1)
      tb_log::error($sformatf("abort-tag descriptors: %0d for the Write, %0d for the Read, expected 1 each",
                              stops.abort_tag_count(c), stops.abort_tag_count(r)));
    env.be.hold = 0;
    wait_done(c);
    wait_done(r);
    if (stops.host_bursts(r) != 0)
      tb_log::error($sformatf("%s: %0d host data bursts after a found Abort before its back-end completion",
                              r.name(), stops.host_bursts(r)));

    tb_log::info("state: Read data moving to the host");
    env.host.wready_pct = 8;
    r = env.make_io(`SMB_OPC_READ, 1, 1, 255);
    env.drv.submit(r);
    wait_bursts(r, 1, 40000);
    admin_abort(r, 1, "Read data moving");
    env.host.wready_pct = 85;
    wait_done(r);
    stops.check_stop(r);
    if (r.bytes_written >= r.bytes)
      tb_log::error($sformatf("%s: every byte was written although the Read was stopped", r.name()));
    tb_log::info($sformatf("stopped Read wrote %0d of %0d bytes in %0d bursts", r.bytes_written, r.bytes,
                           stops.host_bursts(r)));

    // Every tag held at the back end, so the last commands wait for one
    tb_log::info("state: waiting for a tag");
    begin
      tb_cmd waiting[$];
      int waited = 0;
      env.be.hold = 1;
      env.create_io_queues(8, 160, 160, 4, 3, 3);
      for (int i = 0; i < 1030; i++) begin
        tb_cmd w = env.make_io(`SMB_OPC_READ, 3 + i % 8, 1, 0);
        env.drv.submit(w, 0);
        waiting.push_back(w);
      end
      for (int q = 3; q <= 10; q++) env.drv.ring_sq(q);
      while (env.be.open_cmds < 1024 && waited < 200000) begin
        env.drv.wait_cycles(50);
        waited += 50;
      end
      tb_log::info($sformatf("%0d commands held at the back end", env.be.open_cmds));
      if (env.be.open_cmds < 1024) tb_log::error("the tag pool did not fill");
      c = waiting[$];
      // An admin Abort would need a tag itself, so firmware writes the request
      direct_abort(c, -1, "waiting for a tag");
      env.be.hold = 0;
      wait_done(c);
      env.drain();
    end

    tb_log::info("state: already completed");
    c = env.make_io(`SMB_OPC_READ, 2, 1, 7);
    env.drv.submit(c);
    wait_done(c);
    admin_abort(c, 0, "already completed");

    tb_log::info("state: admin command");
    begin
      tb_cmd aer = env.drv.new_admin(`SMB_OPC_ADMIN_AER, 0, 0);
      tb_abort_answer a;
      aer.sqid = 0;
      env.drv.submit(aer);
      while (rfw.aer_tags.size() == 0) env.drv.wait_cycles(20);
      stops.requested(aer);
      rfw.abort_request(0, aer.cid, a);
      if (a.answered) stops.answered(aer, a.found, a.t_ans);
      rfw.complete(rfw.aer_tags.pop_front(), 0, 0);
      void'(rfw.aer_cids.pop_front());
      wait_done(aer);
    end

    tb_log::info("traffic after the Aborts");
    queues = '{1, 2};
    run_traffic(40, 10);
    env.drain();
    tb_log::info($sformatf("Aborts found %0d, not found %0d", stops.found_count, stops.missed_count));
  endtask
endclass

// Abort racing the fetch of its own command, then the CID reused
class test_abort_race extends tb_recovery_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int offsets[$] = '{-40, -8, -3, -2, -1, 0, 1, 2, 3, 8, 40};
    int latency = 600;
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);
    foreach (offsets[i]) begin
      tb_cmd c;
      tb_cmd again;
      longint t_ret;
      longint t_req;
      bit [15:0] cid;
      tb_abort_answer a;
      env.be.hold = 1;
      env.host.rd_lat_min = latency;
      env.host.rd_lat_max = latency;
      c = env.make_io(tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE, 1, 1, 7);
      env.drv.submit(c);
      wait_sqe_ar(c, 4000);
      env.host.rd_lat_min = 20;
      env.host.rd_lat_max = 200;

      // Place the request relative to the cycle the SQE read returns
      t_ret = sqe_ar_cycle(c) + latency;
      while (env.ctl.cycle < t_ret + offsets[i] - 2) @(posedge env.ctl.clk);
      stops.requested(c);
      rfw.abort_request(c.sqid, c.cid, a);
      t_req = a.t_req;
      tb_log::info($sformatf("race %0d: request %0d cycles %s the SQE read data", i, t_req > t_ret ? t_req - t_ret : t_ret - t_req,
                             t_req > t_ret ? "after" : t_req == t_ret ? "with" : "before"));
      if (a.answered) begin
        stops.answered(c, a.found, a.t_ans);
        report_answer(c, a.found, 1, "race");
      end
      env.be.hold = 0;
      wait_done(c);

      // Reuse the CID at once, which must not be aborted
      cid = c.cid;
      again = env.make_io(`SMB_OPC_READ, 1, 1, 7);
      env.drv.sqs[1].next_cid = cid;
      env.drv.submit(again);
      wait_done(again);
      expect_cqe(again, `SMB_ST_SUCCESS, "reused CID");
    end
    env.drain();
  endtask
endclass

// Strided CIDs that fill one set of the CID table
class test_cid_set_fill extends tb_recovery_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  // Set function of the CID table
  function int cid_set(int sqid, bit [15:0] cid);
    bit [7:0] q = 8'(sqid);
    bit [8:0] s = cid[8:0] ^ {cid[15:9], 2'b00} ^ {q, 1'b0} ^ {2'b00, q[0], q[7:2]};
    return s;
  endfunction

  // The k-th CID of a queue that lands in the given set
  function bit [15:0] cid_in_set(int sqid, int target, int k);
    for (int v = 0; v < 65536; v++) begin
      if (cid_set(sqid, 16'(v)) == target) begin
        if (k == 0) return 16'(v);
        k--;
      end
    end
    return 0;
  endfunction

  virtual task body();
    int target = 9'h0A5;
    tb_cmd cmds[$];
    tb_cmd urgent[$];
    int unindexed = 0;
    env.hw_reset();
    env.bringup(1, 4);
    env.drv.create_cq(1, 64, 1);
    env.drv.create_sq(1, 64, 1, 2);
    env.drv.create_cq(2, 64, 2);
    env.drv.create_sq(2, 64, 2, 0);
    env.be.hold = 1;

    // Sixteen commands in one set: 4 ways and 8 overflow entries hold twelve
    for (int k = 0; k < 16; k++) begin
      tb_cmd c = env.make_io(`SMB_OPC_READ, 1, 1, 0);
      env.drv.sqs[1].next_cid = cid_in_set(1, target, k);
      env.drv.submit(c);
      cmds.push_back(c);
    end
    foreach (cmds[k]) wait_for(cmds[k], 0, 20000, $sformatf("descriptor of strided command %0d", k));
    tb_log::info("sixteen strided commands admitted");

    // Urgent commands in the same set must be admitted without waiting
    for (int k = 0; k < 4; k++) begin
      tb_cmd c = env.make_io(`SMB_OPC_READ, 2, 1, 0);
      longint t0;
      env.drv.sqs[2].next_cid = cid_in_set(2, target, k);
      env.drv.submit(c);
      t0 = env.ctl.cycle;
      wait_for(c, 0, 2000, $sformatf("descriptor of urgent command %0d", k));
      tb_log::info($sformatf("urgent command %0d admitted %0d cycles after its doorbell", k, c.t_desc - t0));
      urgent.push_back(c);
    end
    env.drv.wait_cycles(500);

    // Entries past the twelfth are logged and cannot be found
    foreach (rfw.events[i]) if (rfw.events[i].data[7:0] == tb_recovery_reg::EV_UNINDEXED) unindexed++;
    // Four of SQ 1 and the four urgent ones of SQ 2 find the set and the overflow full
    if (unindexed != 8)
      tb_log::error($sformatf("%0d unindexed-entry log entries, expected 8", unindexed));
    for (int k = 12; k < 16; k++) begin
      bit logged = 0;
      foreach (rfw.events[i])
        if (rfw.events[i].data[7:0] == tb_recovery_reg::EV_UNINDEXED && rfw.events[i].data[15:8] == 1 &&
            rfw.events[i].data[47:32] == cmds[k].cid) logged = 1;
      if (!logged) tb_log::error($sformatf("%s: admitted unindexed without a 41h log entry", cmds[k].name()));
      direct_abort(cmds[k], 0, "unindexed");
    end
    direct_abort(cmds[0], 1, "indexed in a way");
    direct_abort(cmds[8], 1, "indexed in overflow");
    env.be.hold = 0;
    env.drain();
    expect_cqe(cmds[0], `SMB_ST_ABORT_REQUESTED, "indexed");
    for (int k = 12; k < 16; k++) expect_cqe(cmds[k], `SMB_ST_SUCCESS, "unindexed");
  endtask
endclass

// SQ deleted with a slow fetch read outstanding, then created again on the same ID
class test_sq_recreate extends tb_recovery_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int delays[$] = '{0, 150, 1200};
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(2, 32, 32, 4);
    foreach (delays[round]) begin
      tb_cmd stale[$];
      tb_host_sq s = env.drv.sqs[2];
      bit [10:0] st;
      env.host.rd_lat_min = 3000;
      env.host.rd_lat_max = 3000;
      for (int i = 0; i < 6; i++) begin
        tb_cmd c = env.make_io(tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE, 2, 1, 7);
        env.drv.submit(c, 0);
        stale.push_back(c);
      end
      env.drv.ring_sq(2);
      wait_sqe_ar(stale[0], 4000);
      env.host.rd_lat_min = 20;
      env.host.rd_lat_max = 200;
      env.drv.wait_cycles(delays[round]);

      // Delete and create again at once; the stale SQEs must never be admitted
      tb_log::info($sformatf("round %0d: deleting SQ 2 with its fetch read outstanding", round));
      rfw.direct_qop = 1;
      rfw.queue_op(QOP_DELETE_SQ, 2, 0, 0, 0, st);
      if (st != 0) tb_log::error($sformatf("delete SQ 2: status %03h", st));
      foreach (stale[i]) begin
        stale[i].cancelled = 1;
        env.sb.live.delete(stale[i].sqid * 65536 + stale[i].cid);
        env.sb.by_slba.delete(stale[i].slba);
      end
      rfw.queue_op(QOP_CREATE_SQ, 2, s.base, s.size - 1, 32'd2 | (32'd3 << SMB_QOP_ATTR_PRIO_SHIFT), st);
      if (st != 0) tb_log::error($sformatf("create SQ 2 again: status %03h", st));
      rfw.direct_qop = 0;
      s.tail = 0;
      s.head = 0;
      s.rung = 0;
      s.submitted = 0;
      s.next_cid = 16'h7000 + 16'(round * 256);
      env.drv.model_sq(s);
      env.drv.wait_cycles(4000);
      tb_log::info("SQ 2 created again, new commands follow");
      queues = '{1, 2};
      run_traffic(30, 5);
      env.drain();
    end
  endtask
endclass

// Slots refilled at once from the SQ head of each CQE, with slow and poisoned SQE reads
class test_sqe_retry extends tb_recovery_test;
  function new(tb_env env);
    super.new(env);
    max_nlb_512 = 15;
    max_nlb_4k = 1;
  endfunction

  virtual task body();
    tb_err_rule rule;
    bit [31:0] csts;
    int poisoned = 0;
    env.hw_reset();
    env.bringup(0, 4);
    env.drv.create_cq(1, 16, 1);
    env.drv.create_sq(1, 8, 1);
    env.drv.create_cq(2, 64, 2);
    env.drv.create_sq(2, 64, 2);
    env.host.rd_lat_min = 300;
    env.host.rd_lat_max = 900;
    env.drv.cq_db_delay_max = 0;
    queues = '{1};
    fork
      run_traffic(240, 0);
      begin
        // Poison one SQE read at a time, so each one is retried once
        bit [63:0] lo = env.drv.sqs[1].base;
        for (int i = 0; i < 3; i++) begin
          int waited = 0;
          env.drv.wait_cycles(tb_urand_range(2000, 6000));
          rule = env.host.add_rd_rule(lo, lo + 64 * 8 - 1, tb_err_rule::POISON, 1);
          while (rule.hits == 0 && waited < 100000) begin
            env.drv.wait_cycles(10);
            waited += 10;
          end
          poisoned += rule.hits;
          tb_log::info($sformatf("SQE read poisoned %0d of 3", poisoned));
        end
      end
    join
    env.drain();

    // Hold the descriptor stream so SQEs wait at admission
    tb_log::info("descriptor stream held with SQEs arriving");
    env.be.desc_ready_pct = 0;
    queues = '{1, 2};
    fork
      run_traffic(60, 0);
      begin
        env.drv.wait_cycles(4000);
        env.be.desc_ready_pct = 80;
      end
    join
    env.drain();
    rfw.drain_log();
    if (count_code(tb_recovery_reg::EV_SQE_RETRY) != poisoned)
      tb_log::error($sformatf("%0d SQE retry log entries for %0d poisoned reads", count_code(tb_recovery_reg::EV_SQE_RETRY),
                              poisoned));
    if (count_code(tb_recovery_reg::EV_SQE_FATAL) != 0) tb_log::error("an SQE read failed twice");
    env.drv.bar_read(16'(SMB_BAR_CSTS), csts);
    if (csts & SMB_CSTS_CFS_MASK) tb_log::error("CSTS.CFS set after retried SQE reads");
  endtask
endclass

// CC.EN cleared at every phase of a long host write burst
class test_cc_en_burst extends tb_recovery_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  // Wait for the AW of a long data burst and return its length
  task wait_long_burst(output int beats);
    beats = 0;
    for (int waited = 0; waited < 100000; waited++) begin
      @(posedge env.ctl.clk);
      if (env.host.vif.awvalid === 1'b1 && env.host.vif.awready === 1'b1 && env.host.vif.awid >= 16 &&
          env.host.vif.awid <= 19 && env.host.vif.awlen >= 31) begin
        beats = env.host.vif.awlen + 1;
        return;
      end
    end
    tb_log::error("no long host write burst seen");
  endtask

  virtual task body();
    string phases[3] = '{"address only", "part of the data sent", "last beat sent, response outstanding"};
    env.hw_reset();
    for (int round = 0; round < 6; round++) begin
      int phase = round % 3;
      int beats;
      longint cycles;
      bit ok;
      if (round == 0) env.bringup(0, 4);
      else begin
        env.sb.writes_forbidden = 0;
        env.drv.enable(32, 32, 0, ok);
      end
      env.create_io_queues(2, 64, 64, 4);
      env.host.fixed_mode = 0;
      env.host.wready_pct = 85;
      env.host.b_lat_min = 2;
      env.host.b_lat_max = 60;
      if (phase == 2) begin
        env.host.b_lat_min = 2500;
        env.host.b_lat_max = 2500;
      end
      for (int i = 0; i < 6; i++) env.drv.submit(env.make_io(i % 2 ? `SMB_OPC_WRITE : `SMB_OPC_READ, 1 + i % 2, 1, 255));
      wait_long_burst(beats);
      if (phase == 0) env.host.wready_pct = 0;
      if (phase == 1) begin
        int sent = 0;
        while (sent < beats / 2) begin
          @(posedge env.ctl.clk);
          if (env.host.vif.wvalid === 1'b1 && env.host.vif.wready === 1'b1) sent++;
        end
        env.host.wready_pct = 0;
      end
      if (phase == 2) begin
        do @(posedge env.ctl.clk);
        while (!(env.host.vif.wvalid === 1'b1 && env.host.vif.wready === 1'b1 && env.host.vif.wlast === 1'b1));
      end
      tb_log::info($sformatf("round %0d: CC.EN cleared with a %0d-beat burst at %s", round, beats, phases[phase]));
      fork
        begin
          env.drv.wait_cycles(600);
          env.host.wready_pct = 85;
        end
      join_none
      env.disable_controller(40000, cycles);
      tb_log::info($sformatf("CSTS.RDY fell %0d cycles after CC.EN was cleared", cycles));
      if (env.host.aw_q.size() != 0 || env.host.b_q.size() != 0 || env.host.b_pending)
        tb_log::error("CSTS.RDY fell with a host write burst or response still outstanding");
      env.host.b_lat_min = 2;
      env.host.b_lat_max = 60;
      env.drv.wait_cycles(3000);
    end
    begin
      bit ok;
      env.sb.writes_forbidden = 0;
      env.drv.enable(32, 32, 0, ok);
    end
    env.create_io_queues(2, 64, 64, 4);
    queues = '{1, 2};
    run_traffic(40, 5);
    env.drain();
    if (env.sb.quiesce_count != 6)
      tb_log::error($sformatf("%0d quiesce descriptors for 6 disables", env.sb.quiesce_count));
  endtask
endclass

// Each reset alone in mid-traffic, the firmware quiesce rules and an access on every port after it
class test_reset_each extends tb_recovery_test;
  function new(tb_env env);
    super.new(env);
    max_nlb_512 = 255;
    max_nlb_4k = 31;
  endfunction

  // Every ready that the block drives must be high in the first cycle after a reset or quiesce ends
  task first_cycle_access(string what);
    bit [31:0] vs;
    bit [31:0] id;
    @(posedge env.ctl.clk);
    if (env.be.vif.cpl_ready !== 1'b1 || env.host.vif.rready !== 1'b1 || env.host.vif.bready !== 1'b1 ||
        env.dram.vif.rready !== 1'b1 || env.dram.vif.bready !== 1'b1)
      tb_log::error($sformatf("%s: a ready is low in the first cycle after it ends", what));
    fork
      env.drv.bar_read(16'(SMB_BAR_VS), vs);
      rfw.read(16'(SMB_APB_ID), id);
    join
    if (vs != SMB_VS_RESET) tb_log::error($sformatf("%s: VS reads %h in the first cycle after it", what, vs));
    if (id != SMB_ID_RESET) tb_log::error($sformatf("%s: ID reads %h in the first cycle after it", what, id));
  endtask

  // Identify whose CQE nobody waits for, since the reset may take it
  task start_identify();
    tb_cmd c = env.drv.new_admin(8'h06, 32'd1, 0);
    c.sqid = 0;
    c.to_host = 1;
    c.bytes = 4096;
    c.pages.push_back(env.drv.dalloc.page());
    c.prp1 = c.pages[0];
    env.drv.submit(c);
  endtask

  task traffic();
    queues = '{1, 2, 3};
    for (int i = 0; i < 30; i++) env.drv.submit(random_cmd(queues[i%3]));
    start_identify();
    env.drv.wait_cycles(tb_urand_range(300, 900));
  endtask

  virtual task body();
    int handled_before;
    bit ok;
    longint cycles;
    bit [31:0] value;
    bit [31:0] csts;
    longint t0;
    offset_pct = 60;
    near_end_pct = 30;
    env.hw_reset();

    tb_log::info("rst_n in mid-traffic");
    env.bringup(0, 4);
    env.create_io_queues(3, 64, 64, 4);
    traffic();
    tb_log::info($sformatf("rst_n with %0d commands outstanding", env.outstanding()));
    env.ctl.rst_n <= 1'b0;
    @(posedge env.ctl.clk);
    env.sb.hw_reset();
    env.drv.reset_queues();
    repeat (tb_urand_range(2, 20)) @(posedge env.ctl.clk);
    env.ctl.rst_n <= 1'b1;
    first_cycle_access("rst_n");

    tb_log::info("CC.EN in mid-traffic with firmware state pending");
    env.bringup(0, 4);
    env.create_io_queues(4, 64, 64, 4);
    handled_before = rfw.handled;
    traffic();
    begin
      tb_cmd held[$];
      tb_cmd slow;
      int waited = 0;

      // Let the Identify of the traffic finish, so the mailbox holds exactly the three below
      while (rfw.handled == handled_before && waited < 40000) begin
        env.drv.wait_cycles(10);
        waited += 10;
      end
      if (rfw.handled == handled_before) tb_log::error("the Identify of the traffic was never handled");
      waited = 0;

      // Queue operation that cannot finish: delete SQ 3 with its Reads held at the back end
      env.be.hold = 1;
      for (int i = 0; i < 3; i++) env.drv.submit(env.make_io(`SMB_OPC_READ, 3, 1, 7));
      env.drv.wait_cycles(1500);
      foreach (env.sb.live[k]) if (env.sb.live[k].sqid == 3) env.sb.live[k].exp_status.push_back(`SMB_ST_ABORT_SQ_DELETE);
      rfw.direct_qop = 1;
      rfw.write(16'(SMB_APB_QOP_CMD), 32'(QOP_DELETE_SQ) | (32'd3 << SMB_QOP_CMD_QID_SHIFT));

      // Abort request waiting for a slow fetch read of SQ 4
      env.host.rd_lat_min = 6000;
      env.host.rd_lat_max = 6000;
      slow = env.make_io(`SMB_OPC_READ, 4, 1, 0);
      env.drv.submit(slow);
      wait_sqe_ar(slow, 4000);
      env.host.rd_lat_min = 20;
      env.host.rd_lat_max = 200;
      rfw.write(16'(tb_recovery_reg::ABORT_REQ), {slow.cid, 8'd0, 8'd4});

      // Move held by slow write responses, then three admin commands left in the mailbox
      env.host.b_lat_min = 8000;
      env.host.b_lat_max = 8000;
      start_identify();
      while (!rfw.moving && waited < 20000) begin
        env.drv.wait_cycles(10);
        waited += 10;
      end
      if (!rfw.moving) tb_log::error("no move in progress before the quiesce");
      rfw.hold_mailbox = 1;
      for (int i = 0; i < 3; i++) begin
        tb_cmd a = env.drv.new_admin(8'h0A, 32'd7, 0);
        a.sqid = 0;
        env.drv.submit(a);
      end
      waited = 0;
      do begin
        env.drv.wait_cycles(50);
        waited += 50;
        rfw.read(16'(SMB_APB_MBX_STATUS), value);
      end while ((value & SMB_MBX_COUNT_MASK) < 3 && waited < 20000);
      tb_log::info($sformatf("quiesce with %0d admin commands in the mailbox", value & SMB_MBX_COUNT_MASK));

      rfw.quiescing = 1;
      env.disable_controller(60000, cycles);
      tb_log::info($sformatf("CSTS.RDY fell %0d cycles after CC.EN was cleared", cycles));
      first_cycle_access("CC.EN");
      env.be.hold = 0;
      env.host.b_lat_min = 2;
      env.host.b_lat_max = 60;

      // Firmware state dropped by the quiesce
      rfw.read(16'(tb_recovery_reg::QSC_DROP), value);
      tb_log::info($sformatf("QSC_DROP %h", value));
      if ((value & 32'h1F) != 3 || !(value & tb_recovery_reg::QSC_QOP_MASK) || !(value & tb_recovery_reg::QSC_MOVE_MASK) ||
          !(value & tb_recovery_reg::QSC_ABORT_MASK))
        tb_log::error($sformatf("QSC_DROP reads %h, expected 3 admin commands and the queue operation, move and Abort cancelled",
                                value));
      rfw.read(16'(SMB_APB_MBX_STATUS), value);
      if ((value & SMB_MBX_COUNT_MASK) != 0) tb_log::error($sformatf("mailbox holds %0d after the quiesce", value & 31));
      rfw.read(16'(SMB_APB_QOP_STATUS), value);
      if ((value & SMB_QOP_STATUS_BUSY_MASK) || !(value & SMB_QOP_STATUS_DONE_MASK) ||
          ((value >> SMB_QOP_STATUS_ST_SHIFT) & 7) != tb_recovery_reg::QOP_CANCELLED)
        tb_log::error($sformatf("QOP_STATUS reads %h, expected done with status 6", value));
      rfw.read(16'(SMB_APB_MOVE_CMD), value);
      if (value & tb_recovery_reg::BUSY_MASK) tb_log::error("MOVE_CMD busy after the quiesce");
      rfw.read(16'(SMB_APB_MOVE_DONE), value);
      if (value & SMB_MOVE_DONE_VALID_MASK) tb_log::error("a move result survived the quiesce");
      rfw.read(16'(tb_recovery_reg::ABORT_REQ), value);
      if (value & tb_recovery_reg::BUSY_MASK) tb_log::error("ABORT_REQ busy after the quiesce");
      rfw.read(16'(tb_recovery_reg::ABORT_ANS), value);
      if (value & tb_recovery_reg::VALID_MASK) tb_log::error("an Abort answer was given for a cancelled request");
      rfw.discard_mailbox();
      rfw.hold_mailbox = 0;
      rfw.quiescing = 0;
      rfw.write(16'(SMB_APB_QOP_STATUS), SMB_QOP_STATUS_DONE_MASK);
      rfw.direct_qop = 0;
    end

    tb_log::info("CC.SHN in mid-traffic");
    env.sb.writes_forbidden = 0;
    env.drv.enable(32, 32, 0, ok);
    env.create_io_queues(3, 64, 64, 4);
    traffic();
    env.drv.bar_write(16'(SMB_BAR_CC), (32'd4 << SMB_CC_IOCQES_SHIFT) | (32'd6 << SMB_CC_IOSQES_SHIFT) |
                                           (32'd1 << SMB_CC_SHN_SHIFT) | SMB_CC_EN_MASK);
    t0 = env.ctl.cycle;
    env.sb.forbid_from = t0 + env.stop_slack;
    env.sb.writes_forbidden = 1;
    do env.drv.bar_read(16'(SMB_BAR_CSTS), csts);
    while (((csts >> SMB_CSTS_SHST_SHIFT) & 3) != 2 && env.ctl.cycle - t0 < 40000);
    if (((csts >> SMB_CSTS_SHST_SHIFT) & 3) != 2) tb_log::error("shutdown did not complete");
    if (!(csts & SMB_CSTS_RDY_MASK)) tb_log::error("CSTS.RDY fell on shutdown");
    first_cycle_access("CC.SHN");
    env.disable_controller(20000, cycles);

    tb_log::info("traffic after the three resets");
    env.sb.writes_forbidden = 0;
    env.drv.enable(32, 32, 0, ok);
    env.create_io_queues(2, 64, 64, 4);
    queues = '{1, 2};
    run_traffic(40, 5);
    env.drain();
  endtask
endclass

// Asynchronous Event Requests with small admin CQs
class test_aer_admin extends tb_recovery_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int sizes[2] = '{2, 4};
    foreach (sizes[round]) begin
      int acq = sizes[round];
      int count = acq + 1;
      tb_cmd aers[$];
      tb_cmd io[$];
      tb_cmd victim;
      bit ok;
      env.hw_reset();
      rfw.aer_tags.delete();
      rfw.aer_cids.delete();
      rfw.init();
      for (int v = 0; v < 4; v++) env.drv.msix_setup(v);
      env.drv.enable(32, acq, 0, ok);
      tb_log::info($sformatf("admin CQ of %0d entries, %0d Asynchronous Event Requests", acq, count));
      for (int i = 0; i < count; i++) begin
        tb_cmd a = env.drv.new_admin(`SMB_OPC_ADMIN_AER, 0, 0);
        a.sqid = 0;
        env.drv.submit(a);
        aers.push_back(a);
      end
      begin
        int waited = 0;
        while (rfw.aer_tags.size() < count && waited < 50000) begin
          env.drv.wait_cycles(50);
          waited += 50;
        end
        if (rfw.aer_tags.size() < count) begin
          tb_log::error($sformatf("firmware holds %0d of %0d Asynchronous Event Requests, the admin queue stopped",
                                  rfw.aer_tags.size(), count));
          return;
        end
      end

      // Other admin commands still complete
      env.drv.identify(1);
      env.create_io_queues(2, 32, 32, 4);
      env.be.hold = 1;
      victim = env.make_io(`SMB_OPC_READ, 1, 1, 7);
      env.drv.submit(victim);
      wait_for(victim, 0, 20000, "descriptor of the Abort victim");
      admin_abort(victim, 1, "Abort with requests outstanding");
      env.be.hold = 0;
      wait_done(victim);

      // A completed request waits for room without holding the I/O CQs
      env.drv.cqs[0].hold = 1;
      env.drv.identify(1);
      if (acq == 4) env.drv.identify(1);
      if (acq == 4) env.drv.identify(1);
      tb_log::info("admin CQ held full by the host");
      rfw.complete(rfw.aer_tags.pop_front(), 32'h0001_0002, 0);
      void'(rfw.aer_cids.pop_front());
      for (int i = 0; i < 20; i++) begin
        tb_cmd c = env.make_io(tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE, 1 + i % 2, 1, 7);
        env.drv.submit(c);
        io.push_back(c);
      end
      foreach (io[i]) wait_done(io[i], 100000);
      if (aers[0].done) tb_log::error("Asynchronous Event completion posted into a full admin CQ");
      tb_log::info("I/O completed while the event completion waited");
      env.drv.release_cq(0);
      wait_done(aers[0], 20000);

      // Complete the rest so the next round starts clean
      while (rfw.aer_tags.size() > 0) begin
        rfw.complete(rfw.aer_tags.pop_front(), 0, 0);
        void'(rfw.aer_cids.pop_front());
      end
      env.drain();
    end
  endtask
endclass

// Back-end command timeouts on Writes in their stream and on Reads before their completion
class test_cmd_timeout extends tb_recovery_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    tb_cmd reads[$];
    tb_cmd writes[$];
    int timeout = 4000;
    int interval = 2;
    int limit = timeout + 2 * 1024 * interval + 500;
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);
    set_timeout(timeout, interval);

    tb_log::info("Reads held at the back end");
    env.be.hold = 1;
    for (int i = 0; i < 4; i++) begin
      tb_cmd c = env.make_io(`SMB_OPC_READ, 1, 1, 15);
      env.ref_model.predict(c);
      c.exp_status.delete();
      c.exp_status.push_back(`SMB_ST_INTERNAL_ERROR);
      env.drv.submit(c);
      reads.push_back(c);
    end
    foreach (reads[i]) wait_for(reads[i], 0, 10000, "Read descriptor");
    env.drv.wait_cycles(limit);
    foreach (reads[i]) begin
      if (stops.abort_tag_count(reads[i]) != 1)
        tb_log::error($sformatf("%s: %0d abort-tag descriptors %0d cycles after its descriptor", reads[i].name(),
                                stops.abort_tag_count(reads[i]), env.ctl.cycle - reads[i].t_desc));
      else stops.stop_t[reads[i].serial] = stops.abort_tag_t[reads[i].serial];
    end
    env.be.hold = 0;
    foreach (reads[i]) wait_done(reads[i]);
    foreach (reads[i])
      if (stops.host_bursts(reads[i]) != 0)
        tb_log::error($sformatf("%s: timed out but wrote %0d host bursts", reads[i].name(), stops.host_bursts(reads[i])));

    tb_log::info("Writes in their stream with slow host reads");
    env.host.rd_lat_min = 2500;
    env.host.rd_lat_max = 3500;
    for (int i = 0; i < 3; i++) begin
      tb_cmd c = env.make_io(`SMB_OPC_WRITE, 2, 1, 255);
      env.ref_model.predict(c);
      c.exp_status.delete();
      c.exp_status.push_back(`SMB_ST_INTERNAL_ERROR);
      env.drv.submit(c);
      writes.push_back(c);
    end
    foreach (writes[i]) wait_for(writes[i], 0, 20000, "Write descriptor");
    env.drv.wait_cycles(limit);
    env.host.rd_lat_min = 20;
    env.host.rd_lat_max = 200;
    foreach (writes[i]) begin
      if (stops.abort_tag_count(writes[i]) != 1)
        tb_log::error($sformatf("%s: %0d abort-tag descriptors", writes[i].name(), stops.abort_tag_count(writes[i])));
      else stops.stop_t[writes[i].serial] = stops.abort_tag_t[writes[i].serial];
    end
    foreach (writes[i]) wait_done(writes[i]);
    foreach (writes[i]) begin
      stops.check_stop(writes[i]);
      if (writes[i].dd_seen && writes[i].dd_status != `SMB_ST_INTERNAL_ERROR)
        tb_log::error($sformatf("%s: data-done status %03h after its timeout", writes[i].name(), writes[i].dd_status));
    end
    rfw.drain_log();
    if (count_code(tb_recovery_reg::EV_TIMEOUT) != 7)
      tb_log::error($sformatf("%0d timeout log entries for 7 timed-out commands", count_code(tb_recovery_reg::EV_TIMEOUT)));

    tb_log::info("ordinary traffic under a long timeout");
    set_timeout(400000, 16);
    queues = '{1, 2};
    max_nlb_512 = 63;
    run_traffic(60, 10);
    env.drain();
  endtask
endclass

// Firmware moves at dword offsets and lengths in both directions
class test_move_offsets extends tb_recovery_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task get_log_page(int dwords, int offset);
    tb_cmd c = env.drv.new_admin(8'h02, {16'(dwords - 1), 16'h0002}, 0);
    c.to_host = 1;
    c.bytes = 4 * dwords;
    c.build_prps(env.drv.dalloc, env.hmem, offset, 0);
    c.cdw11 = 32'((dwords - 1) >> 16);
    tb_log::info($sformatf("Get Log Page of %0d dwords at PRP1 offset %0d", dwords, offset));
    env.drv.admin(c);
  endtask

  task download(int dwords, int offset);
    tb_cmd c = env.drv.new_admin(8'h11, 32'(dwords - 1), 0);
    bit [39:0] slot_hint;
    c.bytes = 4 * dwords;
    c.build_prps(env.drv.dalloc, env.hmem, offset, 0);
    tb_log::info($sformatf("Firmware Image Download of %0d dwords at PRP1 offset %0d", dwords, offset));
    // Fill every slot's guard area once, so a byte written past the end shows
    for (int t = 0; t < 1024; t += 1) begin
      slot_hint = rfw.data_base + (40'(t) << 17);
      for (int x = c.bytes; x < c.bytes + 64; x++) env.dmem.write_byte(64'(slot_hint) + 64'(x), 8'hA5);
    end
    env.drv.admin(c);
  endtask

  virtual task body();
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(1, 32, 32, 4);
    get_log_page(777, 4 * 73);
    get_log_page(2049, 4 * 1001);
    get_log_page(5003, 4 * 17);
    download(1001, 4 * 259);
    download(1023, 0);
    download(3, 4 * 1022);
    queues = '{1};
    run_traffic(20, 5);
    env.drain();
  endtask
endclass

// Test selection for the recovery tests
// A CQE write error that returns after the command's tag carries a new command
class test_elog_cqe_reuse extends tb_traffic_test;
  localparam int HOLD_B = 60000;
  localparam int REUSE_QUEUES = 8;
  localparam int REUSE_DEPTH = 150;

  longint error_b = -1;

  function new(tb_env env);
    super.new(env);
    watchdog = 2_000_000;
  endfunction

  // Note the cycle the failed CQE write's response is taken
  task watch_b();
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n === 1'b1 && error_b < 0 && env.host.vif.bvalid === 1'b1 &&
          env.host.vif.bready === 1'b1 && env.host.vif.bid === `SMB_ID_CQ && env.host.vif.bresp[1] === 1'b1)
        error_b = env.ctl.cycle;
    end
  endtask

  // A later command that was given the failed command's tag
  function tb_cmd find_reuser(tb_cmd failed);
    for (int i = env.sb.all_cmds.size() - 1; i >= 0; i--) begin
      tb_cmd c = env.sb.all_cmds[i];
      if (c.serial <= failed.serial) break;
      if (c.desc_seen && c.tag == failed.tag) return c;
    end
    return null;
  endfunction

  task read_entry(output bit valid, output bit [63:0] entry);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    env.fw.read(16'(SMB_APB_ELOG_STATUS), status);
    valid = status[0];
    entry = '0;
    if (!valid) return;
    env.fw.read(16'(SMB_APB_ELOG_DATA0), low);
    env.fw.read(16'(SMB_APB_ELOG_DATA1), high);
    env.fw.write(16'(SMB_APB_ELOG_POP), 0);
    entry = {high, low};
  endtask

  virtual task body();
    tb_err_rule rule;
    tb_cmd failed;
    tb_cmd reuser;
    bit [63:0] base;
    bit [63:0] entry;
    bit [63:0] expected;
    bit [31:0] csts;
    bit valid;
    int found = 0;
    int waited = 0;
    int b_lat_min = env.host.b_lat_min;
    int b_lat_max = env.host.b_lat_max;

    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(1 + REUSE_QUEUES, REUSE_DEPTH + 10, REUSE_DEPTH + 10, 4);

    // Keep the log for this test, read over the firmware port
    env.fw.write(16'(SMB_APB_IRQ_ENABLE), SMB_IRQ_ALL_MASK & ~SMB_IRQ_ELOG_MASK);
    queues = '{1};
    run_traffic(tb_urand_range(3, 9), 0);
    env.drain();
    do read_entry(valid, entry); while (valid);
    fork
      watch_b();
    join_none

    // Fail the next CQE write of CQ 1 and hold its response back
    base = env.drv.cqs[1].base;
    rule = env.host.add_wr_rule(base, base + 64 * 16 - 1, tb_err_rule::SLVERR, 1);
    env.host.b_lat_min = HOLD_B;
    env.host.b_lat_max = HOLD_B;
    failed = env.make_io(`SMB_OPC_WRITE, 1, 1, 0);
    env.drv.submit(failed);
    while (!failed.cqe_seen && waited < 50000) begin
      env.drv.wait_cycles(4);
      waited += 4;
    end
    env.host.b_lat_min = b_lat_min;
    env.host.b_lat_max = b_lat_max;
    tb_log::info($sformatf("%s on tag %0d, its CQE written with the response held for %0d cycles", failed.name(),
                           failed.tag, HOLD_B));

    // Fill every tag with commands held at the back end, so the pool hands out the failed one again
    env.be.hold = 1;
    for (int i = 0; i < REUSE_QUEUES * REUSE_DEPTH; i++) begin
      int q = 2 + i % REUSE_QUEUES;
      env.drv.submit(env.make_io(`SMB_OPC_READ, q, 1, 0), 0);
      if (i % REUSE_QUEUES == REUSE_QUEUES - 1) for (int s = 2; s <= 1 + REUSE_QUEUES; s++) env.drv.ring_sq(s);
    end
    for (int s = 2; s <= 1 + REUSE_QUEUES; s++) env.drv.ring_sq(s);
    waited = 0;
    while (reuser == null && waited < HOLD_B) begin
      env.drv.wait_cycles(20);
      waited += 20;
      reuser = find_reuser(failed);
    end
    if (reuser != null)
      tb_log::info($sformatf("tag %0d carries %s from cycle %0d, %0d commands open at the back end", failed.tag,
                             reuser.name(), reuser.t_desc, env.be.open_cmds));
    env.be.hold = 0;
    env.drain(2 * HOLD_B);
    tb_log::info($sformatf("error response at cycle %0d", error_b));
    if (rule.hits != 1) tb_log::error($sformatf("CQE write error injected %0d times, expected 1", rule.hits));
    if (reuser == null)
      tb_log::error($sformatf("tag %0d was not reused while the error response was held", failed.tag));
    else if (error_b < 0 || error_b <= reuser.t_desc)
      tb_log::error($sformatf("the error response at cycle %0d did not follow the reuse of tag %0d at cycle %0d", error_b,
                              failed.tag, reuser.t_desc));

    // One entry of code 30h, for the failed command and not the one now on its tag
    expected = {14'd0, 2'b10, failed.cid, 6'd0, 10'd0, 8'(failed.sqid), `SMB_EVC_CQE_WRITE_ERR};
    forever begin
      read_entry(valid, entry);
      if (!valid) break;
      if (entry[7:0] != `SMB_EVC_CQE_WRITE_ERR) begin
        tb_log::error($sformatf("unexpected error-log entry %h", entry));
        continue;
      end
      found++;
      tb_log::info($sformatf("error-log entry %h, expected %h", entry, expected));
      if (entry != expected)
        tb_log::error($sformatf("CQE write error entry %h, expected %h for %s (queue ID %0d, CID %h, tag 0)%s", entry,
                                expected, failed.name(), failed.sqid, failed.cid,
                                reuser == null ? "" : $sformatf(", the tag now carries %s", reuser.name())));
    end
    if (found != 1) tb_log::error($sformatf("%0d error-log entries of code 30h, expected 1", found));
    env.drv.bar_read(16'(SMB_BAR_CSTS), csts);
    if (!(csts & SMB_CSTS_CFS_MASK)) tb_log::error("CSTS.CFS clear after a CQE write error");
  endtask
endclass

function automatic tb_test tb_create_recovery_test(string name, tb_env env);
  test_abort_states t_abort_states;
  test_abort_race t_abort_race;
  test_cid_set_fill t_cid_set_fill;
  test_sq_recreate t_sq_recreate;
  test_sqe_retry t_sqe_retry;
  test_cc_en_burst t_cc_en_burst;
  test_reset_each t_reset_each;
  test_aer_admin t_aer_admin;
  test_cmd_timeout t_cmd_timeout;
  test_move_offsets t_move_offsets;
  test_elog_cqe_reuse t_elog_cqe_reuse;
  case (name)
    "abort_states": begin
      t_abort_states = new(env);
      return t_abort_states;
    end
    "abort_race": begin
      t_abort_race = new(env);
      return t_abort_race;
    end
    "cid_set_fill": begin
      t_cid_set_fill = new(env);
      return t_cid_set_fill;
    end
    "sq_recreate": begin
      t_sq_recreate = new(env);
      return t_sq_recreate;
    end
    "sqe_retry": begin
      t_sqe_retry = new(env);
      return t_sqe_retry;
    end
    "cc_en_burst": begin
      t_cc_en_burst = new(env);
      return t_cc_en_burst;
    end
    "reset_each": begin
      t_reset_each = new(env);
      return t_reset_each;
    end
    "aer_admin": begin
      t_aer_admin = new(env);
      return t_aer_admin;
    end
    "cmd_timeout": begin
      t_cmd_timeout = new(env);
      return t_cmd_timeout;
    end
    "move_offsets": begin
      t_move_offsets = new(env);
      return t_move_offsets;
    end
    "elog_cqe_reuse": begin
      t_elog_cqe_reuse = new(env);
      return t_elog_cqe_reuse;
    end
    default: return null;
  endcase
endfunction
