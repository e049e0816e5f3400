// Fault tests of moves, device-to-host errors, stops and the quiesce

// Write addresses and reads seen on one port, with the cycle each was first valid
class tb_fault_watch extends tb_axi_observer;
  tb_wr_rec aws[$];
  tb_rd_req failed_reads[$];
  longint failed_read_t[$];
  virtual tb_ctl_if ctl;

  function new(virtual tb_ctl_if ctl);
    this.ctl = ctl;
  endfunction

  virtual function void on_aw(string name, tb_wr_rec w);
    aws.push_back(w);
  endfunction

  tb_rd_req ars[$];

  virtual function void on_ar(string name, tb_rd_req r);
    ars.push_back(r);
  endfunction

  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    if (resp == 0) return;
    failed_reads.push_back(r);
    failed_read_t.push_back(ctl.cycle);
  endfunction
endclass

// Abort-tag descriptors seen at the back end
class tb_fault_be_watch extends tb_be_observer;
  longint abort_tag_t[int];

  virtual function void on_desc(bit [127:0] desc, longint now);
    if (desc[`SMB_DESC_TYPE] == `SMB_DT_ABORT_TAG && !abort_tag_t.exists(int'(desc[`SMB_DESC_TAG])))
      abort_tag_t[int'(desc[`SMB_DESC_TAG])] = now;
  endfunction
endclass

// Firmware that moves one planned range of a vendor admin command (C1h to the slot, C2h
// to the host) and checks the slot
class tb_fault_move_hook extends tb_fw_hook;
  tb_env env;
  tb_cmd cmd;
  int offset;
  int length;
  int buflen;
  bit [10:0] expected;
  bit [10:0] result;
  bit hung;
  bit moved;
  int wait_max = 20000;
  string what;

  function new(tb_env env);
    this.env = env;
  endfunction

  virtual function bit claims(bit [7:0] opc, bit [31:0] dw[16]);
    return cmd != null && opc inside {8'hC1, 8'hC2} && dw[0][31:16] == cmd.cid;
  endfunction

  virtual task handle(int tag, bit [31:0] dw[16], output bit [10:0] st);
    bit from_host = dw[0][7:0] == 8'hC1;
    bit [39:0] slot = env.fw.data_base + (40'(tag) << `SMB_SLOT_SHIFT);
    bit [31:0] value;
    int waited = 0;
    longint t_start;
    st = 0;

    // Fill the slot with a guard byte, or with the pattern the host must receive
    if (from_host) begin
      env.be.admin_slots[tag] = 1;
      for (int l = 0; l < (offset + length + 127) / 64; l++)
        env.dmem.write_line(64'(slot) + 64'(64 * l), {64{8'hA5}}, '1);
    end else begin
      for (int l = 0; l < (offset + length + 127) / 64; l++)
        env.dmem.write_line(64'(slot) + 64'(64 * l), tb_pattern_line(tb_admin_data_key(cmd.cid) + 64'(l)), '1);
    end

    // Start the move and wait for its result
    env.fw.write(16'(`SMB_APB_MOVE_BUFLEN), 32'(buflen));
    env.fw.write(16'(SMB_APB_MOVE_TAG), 32'(tag));
    env.fw.write(16'(SMB_APB_MOVE_OFFSET), 32'(offset));
    env.fw.write(16'(SMB_APB_MOVE_LEN), 32'(length));
    env.fw.write(16'(SMB_APB_MOVE_CMD), 32'(from_host));
    t_start = env.ctl.cycle;
    forever begin
      env.fw.read(16'(SMB_APB_MOVE_DONE), value);
      if (value & SMB_MOVE_DONE_VALID_MASK) break;
      if (waited > wait_max) begin
        bit [31:0] busy;
        env.fw.read(16'(SMB_APB_MOVE_CMD), busy);
        tb_log::error($sformatf("%s: no MOVE_DONE %0d cycles after the move started at cycle %0d, MOVE_CMD %h",
                                what, waited, t_start, busy));
        hung = 1;
        env.be.admin_slots.delete(tag);
        // Leave the command to the reset the test applies next
        while (!env.fw.reset_since(env.fw.work_mark)) @(posedge env.ctl.clk);
        return;
      end
      repeat (8) @(posedge env.ctl.clk);
      waited += 8;
    end
    result = 11'((value >> SMB_MOVE_DONE_ST_SHIFT) & 32'h7FF);
    moved = 1;
    st = result;
    tb_log::info($sformatf("%s: MOVE_DONE status %03h after %0d cycles", what, result, env.ctl.cycle - t_start));
    if ((value & 32'h3FF) != 32'(tag)) tb_log::error($sformatf("%s: MOVE_DONE tag %0d, expected %0d", what, value & 32'h3FF, tag));
    if (result != expected) tb_log::error($sformatf("%s: MOVE_DONE status %03h, expected %03h", what, result, expected));
    if (from_host) begin
      if (result == 0) check_slot(slot);
      env.be.admin_slots.delete(tag);
    end
  endtask

  // Compare the moved bytes with the host buffer and the bytes around them with the guard
  function void check_slot(bit [39:0] slot);
    int wrong = 0;
    for (int x = 0; x < offset + length + 64; x++) begin
      bit [7:0] got = env.dmem.read_byte(64'(slot) + 64'(x));
      bit [7:0] want = (x >= offset && x < offset + length) ? env.hmem.read_byte(cmd.host_addr(x)) : 8'hA5;
      if (got != want && wrong++ < 3)
        tb_log::error($sformatf("%s: slot byte %0d is %02h, expected %02h", what, x, got, want));
    end
    if (wrong != 0) tb_log::error($sformatf("%s: %0d slot bytes wrong", what, wrong));
  endfunction
endclass

// Poisons once the first read that starts at a move's given slot offset. Beats of earlier
// reads of the same host line are left alone.
class tb_fault_read_arm extends tb_axi_observer;
  tb_fault_move_hook hook;
  tb_err_rule rule;
  int slot_x;
  bit [63:0] target;
  bit armed;

  virtual function void on_ar(string name, tb_rd_req r);
    if (rule == null || armed || hook.cmd == null) return;
    target = hook.cmd.host_addr(slot_x);
    if (r.addr != target) return;
    rule.lo = {target[63:6], 6'd0};
    rule.hi = rule.lo;
    rule.from_ar = r.t_ar;
    rule.count = 1;
    armed = 1;
  endfunction
endclass

// Common set-up of the fault tests
class tb_fault_test extends tb_data_test;
  tb_fault_watch host_watch;
  tb_fault_watch dram_watch;
  tb_fault_be_watch be_watch;
  tb_fault_move_hook move_hook;

  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
    host_watch = new(env.ctl);
    dram_watch = new(env.ctl);
    be_watch = new();
    env.host.observers.push_back(host_watch);
    env.dram.observers.push_back(dram_watch);
    env.be.observers.push_back(be_watch);
  endfunction

  // Run one vendor admin command whose data firmware moves as planned
  task move_case(bit from_host, int prp1_off, int bytes, bit chain, int offset, int length, int buflen,
                 bit [1:0] low_bits, bit [10:0] expected, string what, output tb_cmd c);
    int waited = 0;
    c = env.drv.new_admin(from_host ? 8'hC1 : 8'hC2, 32'(bytes / 4 - 1), 0);
    c.to_host = !from_host;
    c.bytes = bytes;
    c.build_prps(env.drv.dalloc, env.hmem, prp1_off, chain);
    c.prp1[1:0] = low_bits;
    move_hook.cmd = c;
    move_hook.offset = offset;
    move_hook.length = length;
    move_hook.buflen = buflen;
    move_hook.expected = expected;
    move_hook.hung = 0;
    move_hook.moved = 0;
    move_hook.what = what;
    tb_log::info($sformatf("%s: PRP1 %h, %0d pages, %0d list pages", what, c.prp1, c.pages.size(), c.list_pages.size()));
    env.ref_model.predict(c);
    c.exp_status = '{expected};
    env.drv.submit(c);
    while (!c.done && !move_hook.hung && waited < 200000) begin
      env.drv.wait_cycles(10);
      waited += 10;
    end
    if (!c.done && !move_hook.hung) tb_log::error($sformatf("%s: no CQE in %0d cycles", what, waited));

    // A move that never ends leaves MOVE_CMD busy, so only a reset frees the block
    if (move_hook.hung || !c.done) begin
      env.hw_reset();
      env.bringup(0, 4);
    end
    move_hook.cmd = null;
  endtask

  // Command offset of a host address in a PRP command's pages, or -1; a line address
  // before PRP1 counts as offset 0
  function int cmd_offset(tb_cmd c, bit [63:0] addr);
    foreach (c.pages[k]) begin
      if (c.pages[k] >> 12 != addr >> 12) continue;
      if (k == 0) return int'(addr[11:0]) < c.prp1_off ? 0 : int'(addr[11:0]) - c.prp1_off;
      return 4096 * k - c.prp1_off + int'(addr[11:0]);
    end
    return -1;
  endfunction

  task wait_cqe(tb_cmd c, int timeout, string what);
    int waited = 0;
    while (!c.done && waited < timeout) begin
      env.drv.wait_cycles(10);
      waited += 10;
    end
    if (!c.done) tb_log::error($sformatf("%s: %s got no CQE in %0d cycles", what, c.name(), timeout));
  endtask

  function void expect_status(tb_cmd c, bit [10:0] st, string what);
    if (c.cqe_seen && c.cqe[123:113] != st)
      tb_log::error($sformatf("%s: %s completed with %03h, expected %03h", what, c.name(), c.cqe[123:113], st));
  endfunction
endclass

// Host-to-slot moves that end in the last line of a host page, in the second slot line
class test_move_last_line extends tb_fault_test;
  tb_fault_read_arm arm;

  function new(tb_env env);
    super.new(env);
    move_hook = new(env);
    watchdog = 3_000_000;
    arm = new();
    arm.hook = move_hook;
    env.host.observers.push_back(arm);
  endfunction

  // Move from offset 0 to a last byte at page offset last_byte of host page pages - 1
  task last_line(int prp1_off, int pages, int last_byte, bit chain, int buflen_kind, int start);
    int length = (4096 - prp1_off) + 4096 * (pages - 2) + last_byte + 1 - start;
    int whole = (4096 - prp1_off) + 4096 * (pages - 1);
    int buflen = buflen_kind == 0 ? whole : buflen_kind == 1 ? 0 : start + length;
    string what = $sformatf("PRP1 offset %0d, move %0d+%0d ending at byte %0d of page %0d%s, MOVE_BUFLEN %0d",
                            prp1_off, start, length, last_byte, pages - 1, chain ? " (chained list)" : "", buflen);
    tb_cmd c;
    if (prp1_off % 64 == 0 || last_byte < 4032 + prp1_off % 64) tb_log::error($sformatf("%s: not a last-line case", what));
    move_case(1, prp1_off, buflen == 0 ? start + length : whole, chain, start, length, buflen, 0, 0, what, c);
    if (chain && c.list_pages.size() < 2) tb_log::error($sformatf("%s: the PRP list does not chain", what));
  endtask

  // Poison the closing read of such a move once. That read starts at the move's last slot
  // line boundary, inside the host page's last line, and goes out only after the stream
  // has moved its boundary up to it, so the refetch must resume the page from there.
  task poisoned_close(int prp1_off, int pages, int last_byte);
    int length = (4096 - prp1_off) + 4096 * (pages - 2) + last_byte + 1;
    int rollbacks = env.fw.count_events(`SMB_EVC_H2D_ROLLBACK);
    int waited = 0;
    string what = $sformatf("PRP1 offset %0d, move of %0d bytes ending at byte %0d of page %0d, closing read poisoned",
                            prp1_off, length, last_byte, pages - 1);
    tb_cmd c;
    bit [63:0] last_page;

    // Arm on the read of the last slot line
    arm.slot_x = (length - 1) & ~63;
    arm.armed = 0;
    arm.rule = env.host.add_rd_rule(0, 0, tb_err_rule::POISON, 0);
    move_case(1, prp1_off, length, 0, 0, length, length, 0, 0, what, c);
    while (env.fw.count_events(`SMB_EVC_H2D_ROLLBACK) == rollbacks && waited < 5000) begin
      env.drv.wait_cycles(10);
      waited += 10;
    end

    // One refetch, then success with the slot compared by the firmware hook
    last_page = c.pages[pages-1];
    if (!arm.armed) tb_log::error($sformatf("%s: no read started at slot offset %0d", what, arm.slot_x));
    else if (arm.target[63:12] != last_page[63:12] || arm.target[5:0] == 6'd0)
      tb_log::error($sformatf("%s: closing read at %h is not inside the last line of page %h", what, arm.target,
                              last_page));
    if (arm.rule.hits != 1) tb_log::error($sformatf("%s: the poison hit %0d beats, expected 1", what, arm.rule.hits));
    if (env.fw.count_events(`SMB_EVC_H2D_ROLLBACK) != rollbacks + 1)
      tb_log::error($sformatf("%s: %0d rollback entries logged, expected 1", what,
                              env.fw.count_events(`SMB_EVC_H2D_ROLLBACK) - rollbacks));
    arm.rule.count = 0;
    arm.rule = null;
  endtask

  task move_range(int prp1_off, int length, bit chain, int buflen);
    tb_cmd c;
    int pages = (prp1_off + length + 4095) / 4096;
    string what = $sformatf("PRP1 offset %0d, move 0+%0d, MOVE_BUFLEN %0d", prp1_off, length, buflen);
    move_case(1, prp1_off, buflen == 0 ? length : buflen, chain && pages > 3, 0, length, buflen, 0, 0, what, c);
  endtask

  virtual task body();
    start();
    bring_up(1);
    env.fw.hook = move_hook;

    tb_log::info("moves that end outside a host page's last line or at a 64-byte PRP1 offset");
    move_range(800, 7344 - 800 + 32, 0, 7392);
    move_range(800, 7356, 0, 7392);
    move_range(832, 7344, 0, 0);
    move_range(768, 4096 * 3 - 768 - 16, 1, 0);

    tb_log::info("host-to-slot move of 7376 bytes at PRP1 offset 800, MOVE_BUFLEN 7392");
    last_line(800, 2, 4079, 0, 0, 0);

    tb_log::info("moves ending in the second slot line of a host page's last line");
    for (int i = 0; i < 12; i++) begin
      int off = 4 * tb_urand_range(1, 1023);
      int last_byte;
      if (off % 64 == 0) off += 4 * tb_urand_range(1, 15);
      last_byte = 4 * tb_urand_range((4032 + off % 64) / 4, 1023) + 3;
      last_line(off, 2 + i % 3, last_byte, 0, i % 3, (i % 4 == 3) ? 4 * tb_urand_range(1, (4096 - off) / 4 - 1) : 0);
    end

    tb_log::info("moves ending in a host page's last line with the closing read poisoned once");
    poisoned_close(800, 2, 4079);
    for (int i = 0; i < 5; i++) begin
      int off = 4 * tb_urand_range(1, 1023);
      if (off % 64 == 0) off += 4 * tb_urand_range(1, 15);
      poisoned_close(off, 2 + i % 3, 4 * tb_urand_range((4032 + off % 64) / 4, 1023) + 3);
    end

    tb_log::info("moves whose last page comes through a chained PRP list");
    for (int i = 0; i < 4; i++) begin
      int off = 4 * tb_urand_range(1, 15) + 64 * tb_urand_range(0, 63);
      last_line(off, 4 + i, 4 * tb_urand_range((4032 + off % 64) / 4, 1023) + 3, 1, i % 2, 0);
    end
    env.drain();
  endtask
endclass

// Buffer DRAM read errors of Reads: a data beat of the first, a middle and the last page,
// and a metadata burst
class test_d2h_dram_error extends tb_fault_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 2_000_000;
  endfunction

  // Fail one DRAM read beat at a slot offset of a held Read, then check its host writes
  task fail_read(int nsid, int nlb, int prp1_off, bit meta, int slot_offset, int kind, string what);
    tb_data_cmd c = model.new_cmd(`SMB_OPC_READ, 1, nsid, nlb);
    tb_err_rule rule;
    bit [39:0] base;
    int first_aw = host_watch.aws.size();
    int stop_x = -1;
    int waited = 0;
    model.use_prp(c, prp1_off, 0);
    if (meta) model.use_meta(c, 0);
    env.be.hold = 1;
    model.submit(c);
    while (!c.desc_seen && waited < 20000) begin
      env.drv.wait_cycles(4);
      waited += 4;
    end
    if (!c.desc_seen) begin
      tb_log::error($sformatf("%s: %s sent no command descriptor", what, c.name()));
      env.be.hold = 0;
      return;
    end

    // Arm the fault on the tag's slot, then let the back end complete
    base = meta ? env.be.meta_base + (40'(c.tag) << `SMB_MSLOT_SHIFT) : env.be.data_base + (40'(c.tag) << `SMB_SLOT_SHIFT);
    rule = env.dram.add_rd_rule(64'(base) + 64'(slot_offset), 64'(base) + 64'(slot_offset) + 63, kind, 1);
    env.be.hold = 0;
    wait_cqe(c, 100000, what);
    env.drv.wait_cycles(200);
    if (rule.hits != 1) tb_log::error($sformatf("%s: the DRAM read fault hit %0d times", what, rule.hits));

    // The failed page and every later one send nothing; with metadata, no metadata write
    if (!meta) begin
      int page = (slot_offset + prp1_off) / 4096;
      stop_x = (page == 0) ? 0 : 4096 * page - prp1_off;
    end
    for (int i = first_aw; i < host_watch.aws.size(); i++) begin
      tb_wr_rec w = host_watch.aws[i];
      int x = cmd_offset(c, w.addr);
      if (w.id < `SMB_ID_D2H0 || w.id > `SMB_ID_D2H0 + 3) continue;
      if (!meta && x >= stop_x)
        tb_log::error($sformatf("%s: host write burst at %h (data offset %0d) at cycle %0d, expected none from offset %0d on",
                                what, w.addr, x, w.t_aw_valid, stop_x));
      if (meta && w.addr < c.meta_addr + 64'(slot_offset + 64) && w.addr + 64'(64 * w.len) > c.meta_addr + 64'(slot_offset))
        tb_log::error($sformatf("%s: host write burst at %h at cycle %0d carries metadata of the failed line at %h", what,
                                w.addr, w.t_aw_valid, c.meta_addr + 64'(slot_offset)));
    end
    expect_status(c, `SMB_ST_DATA_XFER_ERROR, what);
    env.dram.rd_rules.delete();
  endtask

  virtual task body();
    start();
    bring_up(1);
    env.host.awready_pct = 50;
    tb_log::info("32 KiB Reads with one failed DRAM read beat");
    fail_read(2, 7, 0, 0, 'h3500, tb_err_rule::SLVERR, "fourth page, SLVERR");
    fail_read(2, 7, 0, 0, 'h3500, tb_err_rule::DECERR, "fourth page, DECERR");
    fail_read(2, 7, 0, 0, 'h0140, tb_err_rule::SLVERR, "first page, SLVERR");
    fail_read(2, 7, 0, 0, 'h7FC0, tb_err_rule::DECERR, "last page, DECERR");
    fail_read(1, 63, 4 * 200, 0, 'h3500, tb_err_rule::SLVERR, "fourth page at PRP1 offset 800, SLVERR");
    fail_read(2, 7, 4 * 37, 0, 'h0000, tb_err_rule::DECERR, "first beat at PRP1 offset 148, DECERR");
    tb_log::info("Reads with metadata whose metadata burst fails");
    fail_read(8, 7, 0, 1, 'h0000, tb_err_rule::SLVERR, "metadata of a 32 KiB Read, SLVERR");
    fail_read(7, 63, 0, 1, 'h0040, tb_err_rule::DECERR, "metadata of a 32 KiB Read on 512-byte sectors, DECERR");
    finish();
  endtask
endclass

// Error-log information of a Write whose host tuple fails its check on both reads
class test_elog_pi_info extends tb_fault_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task bad_tuple(int nsid, int nlb, int sector, int field);
    tb_data_cmd c = model.new_cmd(`SMB_OPC_WRITE, 1, nsid, nlb);
    tb_ns_cfg n = env.be.ns[nsid-1];
    int first = env.fw.events.size();
    int found = 0;
    string what = $sformatf("namespace %0d, field %0d of sector %0d", nsid, field, sector);
    c.prinfo = 4'b0111;
    model.use_prp(c, 0, 0);
    model.use_meta(c, 0);
    model.host_tuples(c);
    c.tuples[sector] ^= tb_pi::flip(n.pif, n.sts, field);
    model.submit(c);
    tb_log::info($sformatf("%s: %s predicted %s", what, c.name(), c.exp_text()));
    wait_cqe(c, 100000, what);
    env.drv.wait_cycles(500);

    // Both entries carry the status of the check
    for (int i = first; i < env.fw.events.size(); i++) begin
      bit [63:0] e = env.fw.events[i].data;
      if (e[7:0] != `SMB_EVC_H2D_PI_ROLLBACK && e[7:0] != `SMB_EVC_H2D_PI_FAIL) continue;
      found++;
      tb_log::info($sformatf("%s: entry %02h tag %0d information %h", what, e[7:0], e[25:16], e[63:32]));
      if (e[63:32] != 32'(c.exp_status[0]))
        tb_log::error($sformatf("%s: entry %02h read at cycle %0d has information %h, expected %h", what, e[7:0],
                                env.fw.events[i].t, e[63:32], 32'(c.exp_status[0])));
    end
    if (found != 2) tb_log::error($sformatf("%s: %0d entries of codes 26h and 27h, expected 2", what, found));
    expect_status(c, c.exp_status[0], what);
  endtask

  virtual task body();
    start();
    bring_up(1);
    tb_log::info("8 KiB Writes with PRACT clear and PRCHK 7, one bad host tuple");
    bad_tuple(3, 15, 3, 0);
    bad_tuple(4, 1, 1, 0);
    bad_tuple(3, 15, 0, 0);
    bad_tuple(3, 15, 12, 2);
    finish();
  endtask
endclass

// Slot-to-host and host-to-slot moves whose PRP1 is not dword aligned
class test_move_prp1_offset extends tb_fault_test;
  function new(tb_env env);
    super.new(env);
    move_hook = new(env);
  endfunction

  task bad_offset(bit from_host, int prp1_off, bit [1:0] low_bits, int length);
    tb_cmd c;
    int first_host = host_watch.aws.size();
    int first_dram = dram_watch.aws.size();
    int writes = 0;
    bit [10:0] expected = low_bits != 0 ? `SMB_ST_PRP_OFFSET : `SMB_ST_SUCCESS;
    string what = $sformatf("%s move of %0d bytes, PRP1 offset %0d with bits 1:0 = %0d",
                            from_host ? "host-to-slot" : "slot-to-host", length, prp1_off, low_bits);
    move_case(from_host, prp1_off, 16384, 0, 0, length, 16384, low_bits, expected, what, c);
    env.drv.wait_cycles(200);
    if (from_host) begin
      for (int i = first_dram; i < dram_watch.aws.size(); i++)
        if (dram_watch.aws[i].id == `SMB_DID_WRITE && dram_watch.aws[i].addr >= env.fw.data_base) writes++;
    end else begin
      for (int i = first_host; i < host_watch.aws.size(); i++)
        if (cmd_offset(c, host_watch.aws[i].addr) >= 0) begin
          writes++;
          if (low_bits != 0)
            tb_log::error($sformatf("%s: host write at %h at cycle %0d, expected none", what, host_watch.aws[i].addr,
                                    host_watch.aws[i].t_aw_valid));
        end
    end
    if (low_bits != 0 && from_host && writes != 0)
      tb_log::error($sformatf("%s: %0d slot write bursts, expected none", what, writes));
    if (low_bits == 0 && writes == 0) tb_log::error($sformatf("%s: the aligned move wrote nothing", what));
  endtask

  virtual task body();
    start();
    bring_up(1);
    env.fw.hook = move_hook;
    tb_log::info("64-byte moves at offset 0 of a 16 KiB PRP buffer");
    bad_offset(0, 0, 2'd2, 64);
    bad_offset(0, 0, 2'd0, 16384);
    bad_offset(0, 4 * 300, 2'd1, 64);
    bad_offset(0, 4 * 701, 2'd3, 4096);
    bad_offset(0, 4 * 77, 2'd0, 16384);
    bad_offset(1, 0, 2'd2, 64);
    bad_offset(1, 4 * 33, 2'd0, 256);
    bad_offset(1, 4 * 900, 2'd3, 64);
    env.drain();
  endtask
endclass

// Writes with host tuples stopped by an Abort and by SQ deletion after their first page
class test_meta_stop_burst extends tb_fault_test;
  localparam int META16 = 9;
  // Cycles from the start of the deletion sequence to its QOP_CMD write
  localparam int QOP_LEAD = 12;

  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
  endfunction

  // Data-slot write beats of a tag seen so far
  function int slot_beats(int tag);
    int beats = 0;
    bit [63:0] lo = 64'(env.be.data_base) + (64'(tag) << `SMB_SLOT_SHIFT);
    foreach (dram_watch.aws[i])
      if (dram_watch.aws[i].id == `SMB_DID_WRITE && dram_watch.aws[i].addr >= lo &&
          dram_watch.aws[i].addr < lo + (64'd1 << `SMB_SLOT_SHIFT))
        beats += dram_watch.aws[i].len;
    return beats;
  endfunction

  // DRAM bursts of a tag whose address was first valid after a cycle
  // Whether a DRAM burst lies in the data or metadata slot of a tag
  function bit tag_burst(int tag, tb_wr_rec w);
    bit [63:0] data_lo = 64'(env.be.data_base) + (64'(tag) << `SMB_SLOT_SHIFT);
    bit [63:0] meta_lo = 64'(env.be.meta_base) + (64'(tag) << `SMB_MSLOT_SHIFT);
    bit [63:0] a = w.addr & 64'hFF_FFFF_FFFF;
    return (a >= data_lo && a < data_lo + (64'd1 << `SMB_SLOT_SHIFT)) ||
        (a >= meta_lo && a < meta_lo + (64'd1 << `SMB_MSLOT_SHIFT));
  endfunction

  function void check_late(int tag, int first, longint bound, string what);
    for (int i = first; i < dram_watch.aws.size(); i++) begin
      tb_wr_rec w = dram_watch.aws[i];
      bit [63:0] a = w.addr & 64'hFF_FFFF_FFFF;
      bit ours = tag_burst(tag, w);
      if (ours) tb_log::debug($sformatf("%s: DRAM burst ID %0d at %h, %0d beats, valid at %0d", what, w.id, a, w.len, w.t_aw_valid));
      if (ours && w.t_aw_valid > bound)
        tb_log::error($sformatf("%s: DRAM burst on ID %0d at %h starts at cycle %0d, after the stop bound %0d", what,
                                w.id, a, w.t_aw_valid, bound));
    end
  endfunction

  // Latest first-valid cycle of the tag's DRAM bursts from an index on, or -1
  function longint latest_start(int tag, int first);
    longint latest = -1;
    for (int i = first; i < dram_watch.aws.size(); i++)
      if (tag_burst(tag, dram_watch.aws[i]) && dram_watch.aws[i].t_aw_valid > latest)
        latest = dram_watch.aws[i].t_aw_valid;
    return latest;
  endfunction

  // Host reads of the streams from an index on that are due within a cycle range
  function bit read_due(int first, longint lo, longint hi);
    for (int i = first; i < host_watch.ars.size(); i++) begin
      tb_rd_req r = host_watch.ars[i];
      if (r.id >= `SMB_ID_H2D0 && r.id < `SMB_ID_H2D0 + 8 && r.due >= lo && r.due <= hi) return 1;
    end
    return 0;
  endfunction

  function tb_data_cmd make(int sqid, int nsid);
    tb_data_cmd c = model.new_cmd(`SMB_OPC_WRITE, sqid, nsid, env.be.ns[nsid-1].lba4k ? 14 : 119);
    if (env.be.ns[nsid-1].pitype != 0) c.prinfo = 4'b0111;
    model.use_prp(c, 4 * tb_urand_range(0, 3) * 64, 0);
    model.use_meta(c, 0);
    model.host_tuples(c);
    return c;
  endfunction

  // Wait until the first page of the Write is in its data slot
  task wait_first_page(tb_data_cmd c, string what);
    int waited = 0;
    while ((!c.desc_seen || slot_beats(c.tag) < 64) && waited < 60000) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    if (!c.desc_seen || slot_beats(c.tag) < 64) tb_log::error($sformatf("%s: first page not in the slot", what));
  endtask

  task abort_case(int nsid, int delay);
    tb_data_cmd c = make(1, nsid);
    string what = $sformatf("Abort %0d cycles after the first page, namespace %0d", delay, nsid);
    int first;
    bit [31:0] value;
    int waited = 0;
    longint t_ans = -1;
    longint bound;
    model.submit(c);
    wait_first_page(c, what);
    repeat (delay) @(posedge env.ctl.clk);
    first = 0;
    tb_log::debug($sformatf("%s: Abort written from cycle %0d", what, env.ctl.cycle));
    c.exp_status.push_back(`SMB_ST_ABORT_REQUESTED);
    env.fw.write(16'(`SMB_APB_ABORT_REQ), {c.cid, 16'(c.sqid)});
    while (waited < 20000) begin
      env.fw.read(16'(`SMB_APB_ABORT_ANS), value);
      if (value[31]) begin
        t_ans = env.ctl.cycle;
        break;
      end
      waited++;
    end
    if (t_ans < 0 || !value[0]) begin
      tb_log::error($sformatf("%s: Abort of %s %s", what, c.name(), t_ans < 0 ? "not answered" : "not found"));
      wait_cqe(c, 200000, what);
      return;
    end
    c.stopped_at = t_ans;
    wait_cqe(c, 200000, what);
    expect_status(c, `SMB_ST_ABORT_REQUESTED, what);

    // The stop lies no later than the answer and the abort-tag descriptor
    bound = t_ans;
    if (be_watch.abort_tag_t.exists(c.tag) && be_watch.abort_tag_t[c.tag] < bound) bound = be_watch.abort_tag_t[c.tag];
    be_watch.abort_tag_t.delete(c.tag);
    tb_log::info($sformatf("%s: %s stopped by cycle %0d", what, c.name(), bound));
    check_late(c.tag, first, bound, what);
  endtask

  // Delete SQ 2 under a Write of it, then check that no DRAM burst of the Write starts
  // more than 32 cycles after the request
  task delete_sq(tb_data_cmd c, string what, output longint t_delete);
    int tag = c.tag;
    int first = dram_watch.aws.size();
    longint latest;
    bit [10:0] st;
    c.exp_status.push_back(`SMB_ST_ABORT_SQ_DELETE);

    // Delete the SQ through the queue-operation registers, for exact timing. Mask the
    // done cause meanwhile, because the interrupt service would clear the done bit.
    env.fw.write(16'(SMB_APB_IRQ_ENABLE), SMB_IRQ_ALL_MASK & ~SMB_IRQ_QOP_DONE_MASK);
    env.fw.queue_op(QOP_DELETE_SQ, 2, 0, 0, 0, st);
    env.fw.write(16'(SMB_APB_IRQ_ENABLE), SMB_IRQ_ALL_MASK);
    if (st != 0) tb_log::error($sformatf("%s: Delete SQ 2 ended with %03h, %s %s", what, st, c.name(),
                                         c.done ? "completed" : "not completed"));
    env.drv.sqs[2].created = 0;
    env.ref_model.sq[2].created = 0;
    env.drv.wait_cycles(400);
    t_delete = env.fw.last_qop_t;
    latest = latest_start(tag, first);
    tb_log::info($sformatf("%s: Delete SQ 2 written at cycle %0d, %s", what, t_delete,
                           latest < 0 ? "no later DRAM burst of the Write" :
                           $sformatf("the Write's last DRAM burst starts %0d cycles %s it",
                                     latest >= t_delete ? latest - t_delete : t_delete - latest,
                                     latest >= t_delete ? "after" : "before")));
    if (!c.done) begin
      c.cancelled = 1;
      env.sb.live.delete(c.sqid * 65536 + c.cid);
    end
    check_late(tag, first, t_delete + 32, what);
    env.drv.create_sq(2, 64, 2);
  endtask

  // Deletion after the first page, while its tuple blocks may still wait for the DRAM port
  task delete_case(int nsid, int delay);
    tb_data_cmd c = make(2, nsid);
    string what = $sformatf("SQ deletion %0d cycles after the first page, namespace %0d", delay, nsid);
    int first_read = host_watch.ars.size();
    int held = 0;
    longint t_delete;
    model.submit(c);
    wait_first_page(c, what);
    repeat (delay) @(posedge env.ctl.clk);

    // Hold the deletion while a host read of the Write is due from 16 cycles before the
    // request to 48 after it, so no page commits near the stop and only tuple blocks
    // picked before the deletion can meet it
    while (read_due(first_read, env.ctl.cycle + QOP_LEAD - 16, env.ctl.cycle + QOP_LEAD + 48)) begin
      @(posedge env.ctl.clk);
      held++;
    end
    if (held != 0) what = $sformatf("%s, held %0d cycles for host reads", what, held);
    delete_sq(c, what, t_delete);
  endtask

  // Deletion timed from the due cycle of the last host read of the Write's second page,
  // so that it lands across that page's commit
  task commit_case(int nsid, int offset);
    tb_data_cmd c = make(2, nsid);
    string what = $sformatf("SQ deletion %0d cycles from the last read of the second page, namespace %0d", offset, nsid);
    int first_read = host_watch.ars.size();
    bit [63:0] last_read = c.pages[1] + 64'hE00;
    longint due = -1;
    int waited = 0;
    longint t_delete;
    model.submit(c);
    while (due < 0 && waited < 60000) begin
      @(posedge env.ctl.clk);
      waited++;
      for (int i = first_read; i < host_watch.ars.size(); i++)
        if (host_watch.ars[i].addr == last_read) due = host_watch.ars[i].due;
    end
    if (due < 0 || !c.desc_seen) begin
      tb_log::error($sformatf("%s: no host read of %h", what, last_read));
      wait_cqe(c, 200000, what);
      return;
    end
    while (env.ctl.cycle < due + offset - QOP_LEAD) @(posedge env.ctl.clk);
    delete_sq(c, what, t_delete);
    if (t_delete - due != offset)
      tb_log::info($sformatf("%s: the request came %0d cycles from the due cycle", what, t_delete - due));
  endtask

  virtual task body();
    start();
    model.set_namespace(META16, 0, 2, 0, 0, 0);
    env.host.rd_lat_min = 300;
    env.host.rd_lat_max = 300;
    bring_up(2);
    if ($test$plusargs("DELETE_AT_COMMIT")) begin
      env.fw.qop_wait_max = 30000;
      tb_log::info("60 KiB Writes with host tuples and with 16-byte metadata, SQ deletion across a page commit");
      for (int offset = -26; offset <= 2; offset++) begin
        commit_case(3, offset);
        commit_case(META16, offset);
      end
      finish();
      return;
    end
    tb_log::info("60 KiB Writes with host tuples and with 16-byte metadata, stopped after the first page");
    for (int delay = 0; delay < 12; delay += 2) begin
      abort_case(3, delay);
      abort_case(META16, delay);
    end
    env.fw.qop_wait_max = 30000;

    // Slow DRAM write data, so a page's tuple blocks wait behind its data bursts
    tb_log::info("SQ deletion after the first page, DRAM write data ready in 10% of cycles");
    env.dram.wready_pct = 10;
    for (int delay = 0; delay <= 40; delay += 2) begin
      delete_case(3, delay);
      delete_case(META16, delay);
    end
    finish();
  endtask
endclass

// CC.EN cleared while a Delete SQ waits for a held Read, under slow host reads and writes
class test_quiesce_idle extends tb_review_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 6_000_000;
  endfunction

  task round(int index, int delay);
    bit [31:0] value;
    longint cycles;
    tb_cmd held;
    int waited = 0;
    if (index > 0) reenable();
    env.create_io_queues(9, 64, 64, 4);
    rfw.hold_mailbox = 0;
    max_nlb_512 = 63;
    max_nlb_4k = 7;

    // Vary the back end's answer time and the host's write responses from round to round
    env.be.lat_min = 0;
    env.be.lat_max = (index % 4 == 3) ? 150 : index % 3;
    env.be.desc_ready_pct = 100;
    env.be.cpl_valid_pct = 100;
    env.host.b_lat_max = tb_urand_range(10, 400);
    env.host.b_lat_min = (index % 2 == 0) ? env.host.b_lat_max : 2;
    env.host.bvalid_pct = (index % 2 == 0) ? 100 : 90;
    read_pct = 60 + 5 * (index % 5);
    write_pct = 90 - read_pct;

    // Mixed traffic, then the admin commands left in the mailbox
    queues = '{1, 2, 3, 4, 5, 6, 7, 8};
    run_traffic(44, 0);
    env.drv.wait_cycles(tb_urand_range(0, 400));
    rfw.hold_mailbox = 1;
    for (int i = 0; i < 5; i++) begin
      tb_cmd a = env.drv.new_admin(8'h0A, 32'h7, 0);
      env.ref_model.predict(a);
      env.drv.submit(a);
    end

    // A Read of SQ 9 that the back end keeps, while the others complete
    env.be.hold = 1;
    held = env.make_io(`SMB_OPC_READ, 9, 1, 15);
    env.drv.submit(held);
    while (!held.desc_seen && waited < 40000) begin
      env.drv.wait_cycles(2);
      waited += 2;
    end
    if (!held.desc_seen) tb_log::error($sformatf("round %0d: the held Read sent no descriptor", index));
    foreach (env.be.jobs[i]) if (env.be.jobs[i].tag == held.tag) env.be.jobs[i].held = 1;
    env.be.hold = 0;
    held.exp_status.push_back(`SMB_ST_ABORT_SQ_DELETE);
    rfw.direct_qop = 1;
    rfw.write(16'(SMB_APB_QOP_CMD), 32'(QOP_DELETE_SQ) | (32'd9 << SMB_QOP_CMD_QID_SHIFT));
    env.drv.wait_cycles(delay);
    rfw.read(16'(SMB_APB_QOP_STATUS), value);
    if (!(value & SMB_QOP_STATUS_BUSY_MASK))
      tb_log::error($sformatf("round %0d: Delete SQ not waiting at the clear, QOP_STATUS %h", index, value));

    tb_log::info($sformatf("round %0d: CC.EN cleared %0d cycles into Delete SQ 9 with %0d commands outstanding", index,
                           delay, env.outstanding()));
    rfw.quiescing = 1;
    env.disable_controller(8000, cycles);
    tb_log::info($sformatf("round %0d: CSTS.RDY fell %0d cycles after CC.EN was cleared", index, cycles));
    env.be.hold = 0;
    rfw.read(16'(SMB_APB_QOP_STATUS), value);
    if (!(value & SMB_QOP_STATUS_DONE_MASK) || ((value >> SMB_QOP_STATUS_ST_SHIFT) & 7) != tb_recovery_reg::QOP_CANCELLED)
      tb_log::error($sformatf("round %0d: QOP_STATUS reads %h, expected done with status 6", index, value));
    rfw.write(16'(SMB_APB_QOP_STATUS), SMB_QOP_STATUS_DONE_MASK);
    rfw.direct_qop = 0;
    rfw.hold_mailbox = 0;
    rfw.quiescing = 0;
  endtask

  virtual task body();
    env.hw_reset();
    env.host.rd_lat_min = 20;
    env.host.rd_lat_max = 899;
    env.host.awready_pct = 49;
    env.bringup(0, 4);
    round(0, 180);
    for (int i = 1; i < 40; i++) round(i, 150 + 2 * i + tb_urand_range(0, 1));
    tb_log::info("enable and traffic after the quiesces");
    reenable();
    env.create_io_queues(9, 64, 64, 4);
    queues = '{1, 5, 9};
    run_traffic(30, 10);
    env.drain();
  endtask
endclass

// CC.EN cleared while commands of SQ 9 wait for PRP list reads that return during the
// quiesce, with the quiesce completion delayed by 0 to 7 cycles
class test_quiesce_list_return extends tb_review_test;
  localparam int LIST_LATENCY = 900;
  localparam int READS_DELETED = 0;
  localparam int WRITES_DELETED = 1;
  localparam int NOT_DELETED = 2;

  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
  endfunction

  // List reads of the walkers still open at the host
  function int open_list_reads();
    int count = 0;
    foreach (env.host.rd_q[i]) if (env.host.rd_q[i].id == `SMB_ID_LIST) count++;
    if (env.host.r_pending && env.host.cur.id == `SMB_ID_LIST) count++;
    return count;
  endfunction

  task round(int index, int kind, int pages, int cpl_latency);
    bit [31:0] value;
    longint cycles;
    int open_reads;
    bit deleting = kind != NOT_DELETED;
    bit [7:0] first_opc = (kind == WRITES_DELETED) ? `SMB_OPC_WRITE : `SMB_OPC_READ;
    bit [7:0] second_opc = (kind == READS_DELETED) ? `SMB_OPC_READ : `SMB_OPC_WRITE;
    string what = $sformatf("round %0d (%s of %0d and 3 pages%s, quiesce completion after %0d cycles)", index,
                            kind == WRITES_DELETED ? "Writes" : (kind == READS_DELETED ? "Reads" : "Read and Write"),
                            pages, deleting ? ", SQ deleted" : "", cpl_latency);
    if (index > 0) reenable();
    env.create_io_queues(9, 64, 64, 4);

    // Two commands of SQ 9 whose PRP lists the host returns late
    env.be.lat_min = 0;
    env.be.lat_max = 0;
    env.host.id_lat[`SMB_ID_LIST] = LIST_LATENCY;
    env.drv.submit(env.make_io(first_opc, 9, 1, pages * 8 - 1));
    env.drv.wait_cycles(4);
    env.drv.submit(env.make_io(second_opc, 9, 1, 23));
    env.drv.wait_cycles(300);

    // Delete SQ 9, which stops both commands, then clear CC.EN while the list reads are open
    rfw.direct_qop = 1;
    if (deleting) rfw.write(16'(SMB_APB_QOP_CMD), 32'(QOP_DELETE_SQ) | (32'd9 << SMB_QOP_CMD_QID_SHIFT));
    env.drv.wait_cycles(100);
    rfw.read(16'(SMB_APB_QOP_STATUS), value);
    if (deleting && !(value & SMB_QOP_STATUS_BUSY_MASK))
      tb_log::error($sformatf("%s: Delete SQ not waiting at the clear, QOP_STATUS %h", what, value));
    open_reads = open_list_reads();
    if (open_reads == 0) tb_log::error($sformatf("%s: no list read open at the clear", what));
    env.be.lat_min = cpl_latency;
    env.be.lat_max = cpl_latency;
    rfw.quiescing = 1;
    env.disable_controller(8000, cycles);
    tb_log::info($sformatf("%s: CSTS.RDY fell %0d cycles after CC.EN was cleared with %0d list reads open", what,
                           cycles, open_reads));
    env.host.id_lat.delete();

    // Check that the deletion was cancelled by the quiesce
    if (deleting) begin
      rfw.read(16'(SMB_APB_QOP_STATUS), value);
      if (!(value & SMB_QOP_STATUS_DONE_MASK) ||
          ((value >> SMB_QOP_STATUS_ST_SHIFT) & 7) != tb_recovery_reg::QOP_CANCELLED)
        tb_log::error($sformatf("%s: QOP_STATUS reads %h, expected done with status 6", what, value));
      rfw.write(16'(SMB_APB_QOP_STATUS), SMB_QOP_STATUS_DONE_MASK);
    end
    rfw.direct_qop = 0;
    rfw.quiescing = 0;
  endtask

  virtual task body();
    int index = 0;
    env.hw_reset();
    env.host.rd_lat_min = 20;
    env.host.rd_lat_max = 40;
    env.bringup(0, 4);
    for (int kind = READS_DELETED; kind <= NOT_DELETED; kind++) begin
      for (int latency = 0; latency < 8; latency++) begin
        for (int pages = 3; pages < 8; pages += 2) begin
          round(index, kind, pages, latency);
          index++;
        end
      end
    end
    tb_log::info("enable and traffic after the quiesces");
    reenable();
    env.create_io_queues(9, 64, 64, 4);
    queues = '{1, 5, 9};
    run_traffic(30, 10);
    env.drain();
  endtask
endclass

function automatic tb_test tb_create_fault_test(string name, tb_env env);
  test_move_last_line t_move_last_line;
  test_d2h_dram_error t_d2h_dram_error;
  test_elog_pi_info t_elog_pi_info;
  test_move_prp1_offset t_move_prp1_offset;
  test_meta_stop_burst t_meta_stop_burst;
  test_quiesce_idle t_quiesce_idle;
  test_quiesce_list_return t_quiesce_list_return;
  case (name)
    "move_last_line": begin
      t_move_last_line = new(env);
      return t_move_last_line;
    end
    "d2h_dram_error": begin
      t_d2h_dram_error = new(env);
      return t_d2h_dram_error;
    end
    "elog_pi_info": begin
      t_elog_pi_info = new(env);
      return t_elog_pi_info;
    end
    "move_prp1_offset": begin
      t_move_prp1_offset = new(env);
      return t_move_prp1_offset;
    end
    "meta_stop_burst": begin
      t_meta_stop_burst = new(env);
      return t_meta_stop_burst;
    end
    "quiesce_idle": begin
      t_quiesce_idle = new(env);
      return t_quiesce_idle;
    end
    "quiesce_list_return": begin
      t_quiesce_list_return = new(env);
      return t_quiesce_list_return;
    end
    default: return null;
  endcase
endfunction
