// Tests of SGL data pointers, host metadata and PRACT clear

class tb_data_test extends tb_traffic_test;
  tb_data_model model;

  function new(tb_env env);
    super.new(env);
    model = new(env);
    watchdog = 4_000_000;
  endfunction

  function void backpressure();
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
  endfunction

  task start(int queue_count = 2, int sq_size = 64);
    env.hw_reset();
    model.meta_namespaces();
  endtask

  task bring_up(int queue_count = 2, int sq_size = 64);
    env.bringup(0, 4);
    env.create_io_queues(queue_count, sq_size, sq_size, 4);
    queues.delete();
    for (int q = 1; q <= queue_count; q++) queues.push_back(q);
  endtask

  task wait_room(int limit);
    while (env.outstanding() >= limit) env.drv.wait_cycles(8);
  endtask

  task finish();
    env.drain(1_000_000);
    model.final_check();
  endtask

  // Compare the error-log entries of one code with the number expected
  function void expect_events(bit [7:0] code, int count);
    int seen = env.fw.count_events(code);
    tb_log::info($sformatf("error log: %0d entries of code %02h, expected %0d", seen, code, count));
    if (seen != count) tb_log::error($sformatf("error log holds %0d entries of code %02h, expected %0d", seen, code, count));
  endfunction

  function int random_nlb(int nsid, int max_512 = 63, int max_4k = 7);
    return env.be.ns[nsid-1].lba4k ? tb_urand_range(0, max_4k) : tb_urand_range(0, max_512);
  endfunction

  // Random SGL of any shape over a fresh command
  function tb_data_cmd random_sgl_cmd(bit [7:0] opc, int sqid, int nsid, int nlb);
    tb_data_cmd c = model.new_cmd(opc, sqid, nsid, nlb);
    int extra = tb_chance(25) ? tb_urand_range(1, 9000) : 0;
    int junk = (extra == 0 && tb_chance(20)) ? tb_urand_range(1, 3) : 0;
    model.use_sgl(c, tb_urand_range(1, 40), opc == `SMB_OPC_READ ? 25 : 0, extra, tb_urand_range(1, 10), 1, junk);
    return c;
  endfunction
endclass

// Random SGL shapes on Reads and Writes under backpressure
class test_sgl_shapes extends tb_data_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    tb_data_cmd c;
    start();
    backpressure();
    bring_up(3);

    tb_log::info("one-byte blocks, blocks crossing 4 KiB and bit buckets");
    c = model.new_cmd(`SMB_OPC_READ, 1, 1, 0);
    for (int k = 0; k < 128; k++) begin
      tb_extent e = new();
      e.offset = k;
      e.length = 1;
      e.bucket = tb_chance(30);
      if (!e.bucket) e.addr = model.place(c, 1, 1, 0);
      c.exts.push_back(e);
    end
    begin
      tb_extent e = new();
      e.offset = 128;
      e.length = c.bytes - 128;
      e.addr = model.place(c, e.length, 0, 100);
      c.exts.push_back(e);
    end
    model.sgl_layout(c, 24);
    model.submit(c);
    c = model.new_cmd(`SMB_OPC_WRITE, 2, 2, 3);
    model.sgl_items(c, c.bytes, 16, 0, 1, 100, 0);
    model.sgl_layout(c, 3);
    model.submit(c);
    env.drain();

    tb_log::info("random shapes");
    for (int i = 0; i < 160; i++) begin
      int nsid = tb_chance(50) ? 1 : 2;
      bit [7:0] opc = tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE;
      c = random_sgl_cmd(opc, 1 + i % 3, nsid, random_nlb(nsid, 255, 31));
      wait_room(48);
      model.submit(c);
      if ((i + 1) % 40 == 0) tb_log::info($sformatf("%0d of 160 submitted, %0d outstanding", i + 1, env.outstanding()));
      if (tb_chance(20)) env.drv.wait_cycles(tb_urand_range(1, 200));
    end
    finish();
  endtask
endclass

// Protection information with PRACT set through SGLs, with corrupted tuples on Reads
class test_sgl_pi extends tb_data_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    start();
    bring_up(2);
    for (int i = 0; i < 120; i++) begin
      int nsid = 3 + i % 4;
      bit [7:0] opc = tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE;
      tb_data_cmd c = random_sgl_cmd(opc, 1 + i % 2, nsid, random_nlb(nsid));
      if (opc == `SMB_OPC_READ && tb_chance(30)) begin
        int s = tb_urand_range(0, c.nlb);
        int field = tb_urand_range(0, 2);
        bit [63:0] mask = (field == 0) ? 64'h0000_0000_0000_0101 : (field == 1) ? 64'h0000_0000_0401_0000 :
            64'h1000_0000_0000_0000;
        model.corrupt_stored(nsid - 1, c.slba + 64'(s), mask);
        c.shape = $sformatf("%s, stored tuple %0d corrupted in field %0d", c.shape, s, field);
      end
      wait_room(32);
      model.submit(c);
      if ((i + 1) % 30 == 0) tb_log::info($sformatf("%0d of 120 submitted", i + 1));
    end
    finish();
  endtask
endclass

// Every SGL error status, and where the walk stops
class test_sgl_errors extends tb_data_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int counts[bit [10:0]];
    start();
    bring_up(2);

    tb_log::info("bad descriptors reached by the walk");
    for (int round = 0; round < 4; round++) begin
      for (int kind = 0; kind <= 7; kind++) begin
        for (int dir = 0; dir < 2; dir++) begin
          bit [7:0] opc = dir ? `SMB_OPC_WRITE : `SMB_OPC_READ;
          int nsid = tb_chance(50) ? 1 : 2;
          tb_data_cmd c;
          if ((kind == 3 || kind == 7) && opc == `SMB_OPC_READ) continue;
          c = model.new_cmd(opc, 1 + dir, nsid, random_nlb(nsid));
          model.use_sgl(c, tb_urand_range(2, 16), 0, 0, tb_urand_range(1, 5));
          if (!model.sgl_break(c, kind)) continue;
          counts[c.walk_status]++;
          model.submit(c);
        end
      end
      tb_log::info($sformatf("round %0d submitted", round));
    end

    tb_log::info("SGLs that end early, in SGL1 and in a Last Segment");
    for (int i = 0; i < 12; i++) begin
      int nsid = tb_chance(50) ? 1 : 2;
      tb_data_cmd c = model.new_cmd(i % 2 ? `SMB_OPC_WRITE : `SMB_OPC_READ, 1, nsid, random_nlb(nsid));
      model.sgl_short(c, i % 4 < 2);
      counts[c.walk_status]++;
      model.submit(c);
    end

    tb_log::info("descriptors past the data are not checked");
    for (int i = 0; i < 8; i++) begin
      tb_data_cmd c = model.new_cmd(i % 2 ? `SMB_OPC_WRITE : `SMB_OPC_READ, 2, 1, random_nlb(1));
      model.use_sgl(c, 8, 0, 0, 4, 1, tb_urand_range(1, 3));
      model.submit(c);
    end

    tb_log::info("metadata SGL errors");
    for (int i = 0; i < 12; i++) begin
      int nsid = 7 + i % 2;
      tb_data_cmd c = model.new_cmd(i % 4 < 2 ? `SMB_OPC_WRITE : `SMB_OPC_READ, 1, nsid, random_nlb(nsid));
      model.use_sgl(c, 8, 0, 0, 4);
      model.use_meta(c, 1);
      if (c.opc == `SMB_OPC_WRITE) model.host_tuples(c);
      model.msgl_break(c, i % 3);
      counts[c.walk_status]++;
      model.submit(c);
    end

    tb_log::info("admission: PSDT 11b and misaligned MPTR");
    for (int i = 0; i < 6; i++) begin
      int nsid = 7 + i % 2;
      tb_data_cmd c = model.new_cmd(i % 2 ? `SMB_OPC_WRITE : `SMB_OPC_READ, 2, nsid, random_nlb(nsid));
      if (i < 2) begin
        model.use_sgl(c, 4, 0, 0, 2);
        c.psdt = 2'b11;
      end else if (i < 4) begin
        model.use_prp(c, 0, 0);
        model.use_meta(c, 0);
        c.mptr[1:0] = 2'(tb_urand_range(1, 3));
      end else begin
        model.use_sgl(c, 4, 0, 0, 2);
        model.use_meta(c, 1);
        c.mptr[2:0] = 3'(tb_urand_range(1, 7));
      end
      if (c.opc == `SMB_OPC_WRITE) model.host_tuples(c);
      model.submit(c);
      if (c.exp_status[0] != `SMB_ST_INVALID_FIELD)
        tb_log::error($sformatf("%s: model predicts %03h for a refused command", c.name(), c.exp_status[0]));
    end
    finish();
    foreach (counts[st]) tb_log::info($sformatf("status %03h: %0d commands", st, counts[st]));
    if (counts.num() != 5) tb_log::error($sformatf("%0d distinct SGL error statuses used, expected 5", counts.num()));
  endtask
endclass

// Poison, SLVERR and DECERR on Write data and on segment reads, once and twice
class test_sgl_host_errors extends tb_data_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    tb_err_rule rules[$];
    int counts[$];
    bit on_list[$];
    start();
    bring_up(2);
    for (int i = 0; i < 60; i++) begin
      int kind = i % 3;
      int count = 1 + (i / 3) % 2;
      bit on_segment = (i / 6) % 2;
      bit [7:0] opc = (on_segment && tb_chance(50)) ? `SMB_OPC_READ : `SMB_OPC_WRITE;
      int nsid = tb_chance(50) ? 1 : 2;
      tb_data_cmd c = model.new_cmd(opc, 1 + i % 2, nsid, random_nlb(nsid));
      bit [63:0] line;
      model.use_sgl(c, tb_urand_range(4, 24), opc == `SMB_OPC_READ ? 20 : 0, 0, tb_urand_range(1, 6), 0);
      model.predict(c);
      if (on_segment && c.segs.size() != 0) begin
        tb_sgl_seg s = c.segs[$urandom % c.segs.size()];
        line = {s.addr[63:6], 6'd0} + 64'(64 * ($urandom % ((s.addr[5:0] + 16 * s.descs.size() + 63) / 64)));
        if (count == 2) begin
          c.stop = model.seg_line_stop(c, line);
          if (c.stop < c.bytes) begin
            c.exp_status.delete();
            c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
          end
        end
      end else if (opc == `SMB_OPC_WRITE) begin
        line = model.lone_line(c);
        if (line == 0) begin
          model.submit(c);
          continue;
        end
        if (count == 2) begin
          c.stop = model.page_stop(c, c.offset_of(line));
          c.exp_status.delete();
          c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
        end
      end else begin
        model.submit(c);
        continue;
      end
      rules.push_back(env.host.add_rd_rule(line, line + 63, kind, count));
      counts.push_back(count);
      on_list.push_back(on_segment && c.segs.size() != 0);
      model.submit(c);
      wait_room(16);
      env.drv.wait_cycles(tb_urand_range(0, 300));
    end

    tb_log::info("metadata SGL descriptor read errors");
    for (int i = 0; i < 6; i++) begin
      int count = 1 + i % 2;
      tb_data_cmd c = model.new_cmd(i < 3 ? `SMB_OPC_WRITE : `SMB_OPC_READ, 1, 7, random_nlb(7));
      model.use_sgl(c, 6, 0, 0, 3, 0);
      model.use_meta(c, 1);
      if (c.opc == `SMB_OPC_WRITE) model.host_tuples(c);
      model.predict(c);
      if (count == 2) begin
        c.stop = 0;
        c.exp_status.delete();
        c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
      end
      rules.push_back(env.host.add_rd_rule({c.msgl_addr[63:6], 6'd0}, {c.msgl_addr[63:6], 6'd63}, i % 3, count));
      counts.push_back(count);
      on_list.push_back(1);
      model.submit(c);
    end
    finish();
    begin
      int retries[2] = '{0, 0};
      int fails[2] = '{0, 0};
      foreach (rules[i]) begin
        if (rules[i].hits != counts[i])
          tb_log::error($sformatf("injection at %h hit %0d times, expected %0d", rules[i].lo, rules[i].hits, counts[i]));
        retries[on_list[i]] += counts[i] >= 1;
        fails[on_list[i]] += counts[i] >= 2;
      end
      expect_events(`SMB_EVC_H2D_ROLLBACK, retries[0]);
      expect_events(`SMB_EVC_H2D_FAIL, fails[0]);
      expect_events(`SMB_EVC_LIST_RETRY, retries[1]);
      expect_events(`SMB_EVC_LIST_FAIL, fails[1]);
    end
  endtask
endclass

// Abort and SQ deletion of SGL commands in mid-transfer
class test_sgl_abort extends tb_data_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task abort(tb_data_cmd c, output bit found);
    bit [31:0] value;
    int waited = 0;
    found = 0;
    c.exp_status.push_back(`SMB_ST_ABORT_REQUESTED);
    env.fw.write(16'(`SMB_APB_ABORT_REQ), {c.cid, 16'(c.sqid)});
    forever begin
      env.fw.read(16'(`SMB_APB_ABORT_ANS), value);
      if (value[31]) break;
      if (waited > 100000) begin
        tb_log::error($sformatf("%s: no Abort answer", c.name()));
        return;
      end
      env.drv.wait_cycles(16);
      waited += 16;
    end
    found = value[0];
    if (found) c.stopped_at = env.ctl.cycle;
  endtask

  virtual task body();
    tb_data_cmd victims[$];
    bit found[$];
    start();
    env.host.rd_lat_min = 100;
    env.host.rd_lat_max = 1200;
    bring_up(3);

    tb_log::info("Abort of SGL commands in mid-transfer");
    for (int i = 0; i < 24; i++) begin
      tb_data_cmd c = random_sgl_cmd(i % 2 ? `SMB_OPC_WRITE : `SMB_OPC_READ, 1, 1, tb_urand_range(63, 255));
      bit hit;
      model.submit(c);
      env.drv.wait_cycles(tb_urand_range(50, 2500));
      abort(c, hit);
      victims.push_back(c);
      found.push_back(hit);
    end
    env.drain();
    foreach (victims[i]) begin
      bit [10:0] status = victims[i].cqe[123:113];
      if (!victims[i].cqe_seen) continue;
      tb_log::info($sformatf("%s: Abort %s, CQE status %03h", victims[i].name(), found[i] ? "found" : "not found",
                             status));
      if (found[i] != (status == `SMB_ST_ABORT_REQUESTED))
        tb_log::error($sformatf("%s: Abort answered found %0d, CQE status %03h", victims[i].name(), found[i], status));
    end
    begin
      int n = 0;
      foreach (found[i]) n += found[i];
      tb_log::info($sformatf("%0d of %0d Aborts found their command", n, found.size()));
    end

    tb_log::info("SQ deletion with SGL commands in mid-transfer");
    for (int round = 0; round < 2; round++) begin
      tb_data_cmd open[$];
      for (int i = 0; i < 24; i++) begin
        tb_data_cmd c = random_sgl_cmd(tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE, 3, 1, tb_urand_range(63, 255));
        model.submit(c);
        open.push_back(c);
      end
      for (int i = 0; i < 10; i++) model.submit(random_sgl_cmd(tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE, 2, 2, 3));
      env.drv.wait_cycles(tb_urand_range(500, 3000));
      foreach (open[i]) if (!open[i].done) open[i].exp_status.push_back(`SMB_ST_ABORT_SQ_DELETE);
      env.drv.delete_sq(3);
      foreach (open[i]) begin
        if (!open[i].done) begin
          open[i].cancelled = 1;
          env.sb.live.delete(open[i].sqid * 65536 + open[i].cid);
        end
      end
      env.drv.create_sq(3, 64, 3);
      env.drain();
    end
    finish();
  endtask
endclass

// PRACT clear on types 1 to 3, every PRCHK bit against every corrupted field
class test_pract_clear extends tb_data_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 6_000_000;
  endfunction

  // Corrupt field 0 guard, 1 application tag, 2 reference tag, 3 escape, 4 escape with a bad guard
  function tb_data_cmd make(bit [7:0] opc, int nsid, bit use_sgl, int prchk, int field, int sqid);
    tb_data_cmd c = model.new_cmd(opc, sqid, nsid, random_nlb(nsid, 31, 5));
    tb_ns_cfg n = env.be.ns[nsid-1];
    int s = tb_urand_range(0, c.nlb);
    c.prinfo = {1'b0, 3'(prchk)};
    c.elbatm = tb_chance(50) ? 16'hFFFF : 16'($urandom);
    c.elbat = 16'($urandom) & 16'h7FFF;

    // A type 1 ILBRT off the LBA fails admission when PRCHK asks for the reference tag
    if (tb_chance(n.pitype == 1 ? 5 : 30)) env.ref_model.set_pi_field(c, n.stag, {$urandom, $urandom});
    if (use_sgl) model.use_sgl(c, tb_urand_range(1, 16), 0, 0, tb_urand_range(1, 6));
    else model.use_prp(c, tb_chance(50) ? 4 * tb_urand_range(0, 1023) : 0, tb_chance(20));
    model.use_meta(c, use_sgl && tb_chance(50));
    if (opc == `SMB_OPC_READ) begin
      // Stored tuples carry application tag 0 and the LBA as reference tag
      if (n.pitype != 1 && !tb_chance(30)) env.ref_model.set_pi_field(c, n.stag, c.slba);
      if (tb_chance(50)) c.elbat = 16'h0000;
      if (field < 3) model.corrupt_stored(nsid - 1, c.slba + 64'(s), tb_pi::flip(n.pif, n.sts, field));
      else model.set_stored(nsid - 1, c.slba + 64'(s),
                            tb_pi::escape(n.pif, n.pitype, model.stored_tuple(nsid - 1, c.slba + 64'(s)), field == 4));
    end else begin
      model.host_tuples(c);
      if (field < 3) c.tuples[s] ^= tb_pi::flip(n.pif, n.sts, field);
      else c.tuples[s] = tb_pi::escape(n.pif, n.pitype, c.tuples[s], field == 4);
    end
    c.shape = $sformatf("%s, PRCHK %03b, field %0d of sector %0d", c.shape, prchk, field, s);
    return c;
  endfunction

  virtual task body();
    int statuses[bit [10:0]];
    bit [10:0] checked[4] = '{`SMB_ST_SUCCESS, `SMB_ST_GUARD_ERROR, `SMB_ST_APPTAG_ERROR, `SMB_ST_REFTAG_ERROR};
    start();
    bring_up(2);
    for (int nsid = 3; nsid <= 6; nsid++) begin
      tb_log::info($sformatf("namespace %0d: %s", nsid, env.be.ns[nsid-1].describe()));
      for (int prchk = 0; prchk < 8; prchk++) begin
        for (int field = 0; field < 6; field++) begin
          for (int dir = 0; dir < 2; dir++) begin
            tb_data_cmd c = make(dir ? `SMB_OPC_WRITE : `SMB_OPC_READ, nsid, tb_chance(50), prchk, field, 1 + dir);
            wait_room(24);
            model.submit(c);
            statuses[c.exp_status[0]]++;
          end
        end
      end
    end
    finish();
    begin
      int write_fails = 0;
      int read_fails = 0;
      foreach (model.cmds[i]) begin
        if (!(model.cmds[i].exp_status[0] inside {`SMB_ST_GUARD_ERROR, `SMB_ST_APPTAG_ERROR, `SMB_ST_REFTAG_ERROR,
                                                  `SMB_ST_STORTAG_ERROR}))
          continue;
        if (model.cmds[i].opc == `SMB_OPC_WRITE) write_fails++;
        else read_fails++;
      end
      expect_events(`SMB_EVC_H2D_PI_ROLLBACK, write_fails);
      expect_events(`SMB_EVC_H2D_PI_FAIL, write_fails);
      expect_events(`SMB_EVC_PI_READ_ERR, read_fails);
    end
    foreach (statuses[st]) tb_log::info($sformatf("status %03h: %0d commands", st, statuses[st]));
    foreach (checked[k])
      if (!statuses.exists(checked[k])) tb_log::error($sformatf("no command completed with status %03h", checked[k]));
  endtask
endclass

// Poison on metadata reads and in the last beat of a protected 4 KiB page, PRACT clear
class test_meta_poison extends tb_data_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    tb_err_rule rules[$];
    int counts[$];
    start();
    bring_up(2);

    tb_log::info("metadata reads poisoned once and twice, 512-byte sectors");
    for (int i = 0; i < 24; i++) begin
      int nsid = (i % 3 == 0) ? 7 : 3;
      int count = 1 + i % 2;
      tb_data_cmd c = model.new_cmd(`SMB_OPC_WRITE, 1 + i % 2, nsid, tb_urand_range(15, 63));
      int page;
      bit [63:0] line;
      c.prinfo[3] = 0;
      if (i % 4 < 2) model.use_prp(c, 0, 0);
      else begin
        model.sgl_fixed_items(c, 4096, 1);
        model.sgl_layout(c, 8);
      end
      model.use_meta(c, 0, 1);
      model.host_tuples(c);
      model.predict(c);
      page = tb_urand_range(0, c.bytes / 4096 - 1);
      line = c.meta_addr + 64'(64 * page);
      if (count == 2) begin
        c.stop = 4096 * page;
        c.exp_status.delete();
        c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
      end
      rules.push_back(env.host.add_rd_rule(line, line + 63, i % 3, count));
      counts.push_back(count);
      model.submit(c);
      env.drv.wait_cycles(tb_urand_range(0, 400));
    end

    tb_log::info("metadata read poisoned once, 4 KiB sectors");
    for (int i = 0; i < 6; i++) begin
      tb_data_cmd c = model.new_cmd(`SMB_OPC_WRITE, 1, i % 2 ? 8 : 4, tb_urand_range(1, 15));
      c.prinfo[3] = 0;
      model.use_prp(c, 0, 0);
      model.use_meta(c, 0);
      model.host_tuples(c);
      model.predict(c);
      rules.push_back(env.host.add_rd_rule({c.meta_addr[63:6], 6'd0}, {c.meta_addr[63:6], 6'd63}, 0, 1));
      counts.push_back(1);
      model.submit(c);
    end

    tb_log::info("poison in the last beat of a protected 4 KiB page");
    for (int i = 0; i < 8; i++) begin
      int count = 1 + i % 2;
      tb_data_cmd c = model.new_cmd(`SMB_OPC_WRITE, 2, 4, tb_urand_range(1, 15));
      bit [63:0] line;
      c.prinfo[3] = 0;
      if (i < 4) model.use_prp(c, 0, 0);
      else begin
        model.sgl_fixed_items(c, 4096, 1);
        model.sgl_layout(c, 8);
      end
      model.use_meta(c, i % 4 == 3 && c.sgl);
      model.host_tuples(c);
      model.predict(c);
      line = model.lone_line(c, 1);
      if (count == 2) begin
        c.stop = model.page_stop(c, c.offset_of(line));
        c.exp_status.delete();
        c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
      end
      rules.push_back(env.host.add_rd_rule(line, line + 63, tb_err_rule::POISON, count));
      counts.push_back(count);
      model.submit(c);
    end
    finish();
    begin
      int retries = 0;
      int fails = 0;
      foreach (rules[i]) begin
        if (rules[i].hits != counts[i])
          tb_log::error($sformatf("injection at %h hit %0d times, expected %0d", rules[i].lo, rules[i].hits, counts[i]));
        retries += counts[i] >= 1;
        fails += counts[i] >= 2;
      end
      expect_events(`SMB_EVC_H2D_ROLLBACK, retries);
      expect_events(`SMB_EVC_H2D_FAIL, fails);
    end
  endtask
endclass

// Metadata without protection information in both directions, under backpressure
class test_meta_plain extends tb_data_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    start();
    backpressure();
    bring_up(3);
    for (int i = 0; i < 150; i++) begin
      int nsid = tb_chance(50) ? 7 : 8;
      bit [7:0] opc = tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE;
      int pointer = $urandom % 3;
      tb_data_cmd c = model.new_cmd(opc, 1 + i % 3, nsid, random_nlb(nsid, 255, 31));
      c.prinfo = 4'($urandom);
      if (pointer == 0) model.use_prp(c, tb_chance(50) ? 4 * tb_urand_range(0, 1023) : 0, tb_chance(30));
      else model.use_sgl(c, tb_urand_range(1, 24), opc == `SMB_OPC_READ ? 20 : 0, tb_chance(20) ? 777 : 0,
                         tb_urand_range(1, 8));
      model.use_meta(c, pointer == 2, 0, tb_chance(30) ? tb_urand_range(1, 200) : 0);
      if (opc == `SMB_OPC_WRITE) model.host_tuples(c);
      wait_room(40);
      model.submit(c);
      if ((i + 1) % 50 == 0) tb_log::info($sformatf("%0d of 150 submitted", i + 1));
    end
    finish();
  endtask
endclass

// Firmware moves through SGLs and PRPs at dword offsets, and the SGLS field of Identify
class test_sgl_moves extends tb_data_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    tb_data_cmd c;
    start();
    bring_up(1);

    tb_log::info("Identify Controller reports SGLS");
    model.identify_sgls = 1;
    c = new();
    c.admin = 1;
    c.opc = 8'h06;
    c.cdw10 = 1;
    c.to_host = 1;
    c.bytes = 4096;
    c.stop = 4096;
    model.use_sgl(c, 6, 0, 0, 3);
    for (int b = 0; b < 4; b++) c.expect_byte[536+b] = tb_data_model::SGLS[8*b+:8];
    model.submit_admin(c);
    env.drv.wait_done(c);
    begin
      bit [31:0] sgls;
      for (int b = 0; b < 4; b++) sgls[8*b+:8] = env.hmem.read_byte(c.host_addr(536 + b));
      if (sgls != tb_data_model::SGLS) tb_log::error($sformatf("Identify SGLS reads %h at the host", sgls));
    end
    model.identify_sgls = 0;

    tb_log::info("moves in both directions in pieces, with MOVE_BUFLEN");
    for (int i = 0; i < 24; i++) begin
      bit to_host = i % 2;
      int bytes = 4 * tb_urand_range(2, 4096);
      c = model.new_admin_move(to_host, bytes);
      if (i % 6 < 2) begin
        model.use_prp(c, 4 * tb_urand_range(0, 1023), 0);
        c.prp1_off = int'(c.prp1[11:0]);
      end else begin
        model.sgl_items(c, bytes + (tb_chance(30) ? 100 : 0), tb_urand_range(1, 12), to_host ? 20 : 0, 1);
        model.sgl_layout(c, tb_urand_range(1, 5));
      end
      model.submit_admin(c);
      env.drv.wait_done(c);
    end

    tb_log::info("host-to-slot move through a bit bucket");
    c = model.new_admin_move(0, 1024);
    model.sgl_items(c, 1024, 4, 0, 1);
    model.sgl_layout(c, 4, 0, 0);
    model.move_pieces_max = 1;
    if (model.sgl_break(c, 3)) begin
      model.submit_admin(c);
      env.drv.wait_done(c);
    end
    finish();
    tb_log::info($sformatf("%0d moves", model.moves_done));
  endtask
endclass

// Sequential 128 KiB transfers through SGLs against the bandwidth target
class test_perf_sgl extends tb_data_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  function void report_target(string what, real value, real target);
    bit met = value >= target;
    tb_log::info($sformatf("TARGET %s: %0.2f (target >= %0.0f) %s", what, value, target, met ? "met" : "MISSED"));
    if (!met) tb_log::error($sformatf("target missed: %s %0.2f, target >= %0.0f", what, value, target));
  endfunction

  task stream(bit [7:0] opc, bit per_page, int total, int depth, output real rate);
    tb_data_cmd cmds[$];
    longint t_start;
    longint t_end;
    longint bytes = 0;
    int warm = 8;
    for (int i = 0; i < total; i++) begin
      tb_data_cmd c = model.new_cmd(opc, 1 + i % 4, 1, 255);
      model.sgl_fixed_items(c, per_page ? 4096 : c.bytes, 1);
      if (per_page) model.sgl_layout(c, 32, 0, 0, 1);
      else model.sgl_direct(c);
      while (env.outstanding() >= depth) @(posedge env.ctl.clk);
      model.submit(c);
      cmds.push_back(c);
    end
    env.drain();
    t_start = cmds[warm-1].t_cqe;
    t_end = cmds[0].t_cqe;
    // Count only the data of commands that completed with success
    foreach (cmds[i]) begin
      if (cmds[i].t_cqe > t_end) t_end = cmds[i].t_cqe;
      if (i >= warm && cmds[i].cqe_seen && cmds[i].cqe[123:113] == 0) bytes += cmds[i].bytes;
    end
    rate = (t_end > t_start) ? real'(bytes) / real'(t_end - t_start) : 0.0;
  endtask

  virtual task body();
    real rate;
    start();
    env.host.set_fixed(320);
    env.dram.set_fast();
    env.be.set_at_once();
    env.drv.cq_db_delay_max = 0;
    bring_up(4);
    stream(`SMB_OPC_READ, 0, 72, 32, rate);
    report_target("128 KiB sequential reads, one Data Block, bytes per cycle", rate, 40);
    stream(`SMB_OPC_WRITE, 0, 72, 32, rate);
    report_target("128 KiB sequential writes, one Data Block, bytes per cycle", rate, 40);
    stream(`SMB_OPC_READ, 1, 72, 32, rate);
    report_target("128 KiB sequential reads, a Data Block per 4 KiB, bytes per cycle", rate, 40);
    stream(`SMB_OPC_WRITE, 1, 72, 32, rate);
    report_target("128 KiB sequential writes, a Data Block per 4 KiB, bytes per cycle", rate, 40);
    model.final_check();
  endtask
endclass

// Credit for exactly one full Write with host metadata, with lost limit updates
class test_meta_credit extends tb_data_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    start();
    env.be.credit_window = 2080;
    env.be.credit_lost_pct = 50;
    bring_up(3);
    for (int i = 0; i < 48; i++) begin
      int nsid = (i % 3 == 0) ? 7 : (i % 3 == 1) ? 3 : 8;
      bit [7:0] opc = (i % 4 == 3) ? `SMB_OPC_READ : `SMB_OPC_WRITE;
      tb_data_cmd c = model.new_cmd(opc, 1 + i % 3, nsid, env.be.ns[nsid-1].lba4k ? 31 : 255);
      if (nsid == 3) c.prinfo[3] = tb_chance(50);
      if (tb_chance(50)) model.use_prp(c, 4 * tb_urand_range(0, 1023), 0);
      else model.use_sgl(c, tb_urand_range(1, 16), 0, 0, tb_urand_range(1, 6));
      if (!(env.be.ns[nsid-1].pitype != 0 && c.prinfo[3])) model.use_meta(c, c.sgl && tb_chance(50));
      if (opc == `SMB_OPC_WRITE && c.host_meta) model.host_tuples(c);
      model.submit(c);
      if ((i + 1) % 12 == 0) tb_log::info($sformatf("%0d of 48 submitted, %0d outstanding", i + 1, env.outstanding()));
    end
    finish();
  endtask
endclass

// PRP traffic through the model, with corrupted tuples on Reads
class test_data_model_prp extends tb_data_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    start();
    backpressure();
    bring_up(2);
    for (int i = 0; i < 120; i++) begin
      int nsid = 1 + $urandom % 6;
      bit [7:0] opc = tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE;
      tb_data_cmd c = model.new_cmd(opc, 1 + i % 2, nsid, random_nlb(nsid));
      model.use_prp(c, tb_chance(50) ? 4 * tb_urand_range(0, 1023) : 0, tb_chance(20));
      if (env.be.ns[nsid-1].pitype != 0 && opc == `SMB_OPC_READ && tb_chance(30)) begin
        int s = tb_urand_range(0, c.nlb);
        model.corrupt_stored(nsid - 1, c.slba + 64'(s), (i % 3 == 0) ? 64'h1 : (i % 3 == 1) ? 64'h0100_0000 : 64'h0100_0000_0000_0000);
        c.elbatm = 16'hFFFF;
      end
      wait_room(32);
      model.submit(c);
    end
    finish();
  endtask
endclass

function automatic tb_test tb_create_data_test(string name, tb_env env);
  test_sgl_shapes t_sgl_shapes;
  test_sgl_pi t_sgl_pi;
  test_sgl_errors t_sgl_errors;
  test_sgl_host_errors t_sgl_host_errors;
  test_sgl_abort t_sgl_abort;
  test_pract_clear t_pract_clear;
  test_meta_poison t_meta_poison;
  test_meta_plain t_meta_plain;
  test_sgl_moves t_sgl_moves;
  test_perf_sgl t_perf_sgl;
  test_data_model_prp t_data_model_prp;
  test_meta_credit t_meta_credit;
  case (name)
    "sgl_shapes": begin
      t_sgl_shapes = new(env);
      return t_sgl_shapes;
    end
    "sgl_pi": begin
      t_sgl_pi = new(env);
      return t_sgl_pi;
    end
    "sgl_errors": begin
      t_sgl_errors = new(env);
      return t_sgl_errors;
    end
    "sgl_host_errors": begin
      t_sgl_host_errors = new(env);
      return t_sgl_host_errors;
    end
    "sgl_abort": begin
      t_sgl_abort = new(env);
      return t_sgl_abort;
    end
    "pract_clear": begin
      t_pract_clear = new(env);
      return t_pract_clear;
    end
    "meta_poison": begin
      t_meta_poison = new(env);
      return t_meta_poison;
    end
    "meta_plain": begin
      t_meta_plain = new(env);
      return t_meta_plain;
    end
    "sgl_moves": begin
      t_sgl_moves = new(env);
      return t_sgl_moves;
    end
    "perf_sgl": begin
      t_perf_sgl = new(env);
      return t_perf_sgl;
    end
    "meta_credit": begin
      t_meta_credit = new(env);
      return t_meta_credit;
    end
    "data_model_prp": begin
      t_data_model_prp = new(env);
      return t_data_model_prp;
    end
    default: return null;
  endcase
endfunction
