// Protected sectors cut by a host page

// Restore host tuple lines once the read that starts at the entry has returned
class tb_entry_heal extends tb_axi_observer;
  tb_mem hmem;
  bit [63:0] lines[bit [63:0]][$];
  bit [511:0] good[bit [63:0]];
  int healed;

  function new(tb_mem hmem);
    this.hmem = hmem;
  endfunction

  function void add(bit [63:0] trigger, bit [63:0] line);
    lines[trigger].push_back(line);
    good[line] = hmem.read_line(line);
  endfunction

  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    bit [63:0] restore[$];
    if (name != "host" || r.id < 8 || r.id > 15 || !lines.exists(r.addr) || r.beat != r.len - 1) return;
    restore = lines[r.addr];
    foreach (restore[k]) hmem.write_line(restore[k], good[restore[k]], '1);
    lines.delete(r.addr);
    healed++;
  endfunction
endclass

// Host beats per line, and buffer-DRAM writes into the watched sectors
class tb_split_watch extends tb_axi_observer;
  tb_env env;
  tb_data_cmd cmds[$];
  int first[$];
  int last[$];
  bit [63:0] end_line[$];
  bit never[$];
  int written[$];
  longint early[$];
  int beats[bit [63:0]];

  function new(tb_env env);
    this.env = env;
  endfunction

  function void watch(tb_data_cmd c, int s, bit fails);
    int sector = env.be.ns[c.nsid-1].sector_bytes();
    bit [63:0] a = c.host_addr((s + 1) * sector - 1);
    cmds.push_back(c);
    first.push_back(s * sector);
    last.push_back((s + 1) * sector - 1);
    end_line.push_back({a[63:6], 6'd0});
    never.push_back(fails);
    written.push_back(0);
    early.push_back(-1);
  endfunction

  function int beats_of(bit [63:0] line);
    return beats.exists(line) ? beats[line] : 0;
  endfunction

  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    bit [63:0] line;
    if (name != "host" || r.id < 8 || r.id > 15) return;
    line = {r.addr[63:6], 6'd0} + 64'(64 * r.beat);
    beats[line] = beats_of(line) + 1;
  endfunction

  // A sector counts as checked once the line with its last byte has come back twice,
  // because its first return carried the fault
  virtual function void on_aw(string name, tb_wr_rec w);
    bit [63:0] a = w.addr & 64'hFF_FFFF_FFFF;
    int tag;
    int lo;
    int hi;
    if (name != "dram" || w.id != `SMB_DID_WRITE) return;
    if (a < env.be.data_base || a >= env.be.data_base + (64'd1024 << `SMB_SLOT_SHIFT)) return;
    tag = int'((a - env.be.data_base) >> `SMB_SLOT_SHIFT);
    lo = int'((a - env.be.data_base) & ((64'd1 << `SMB_SLOT_SHIFT) - 64));
    hi = lo + 64 * w.len - 1;
    foreach (cmds[i]) begin
      tb_data_cmd c = cmds[i];
      if (!c.desc_seen || c.dd_seen || c.tag != tag || hi < first[i] || lo > last[i]) continue;
      written[i]++;
      if (early[i] >= 0 || (!never[i] && beats_of(end_line[i]) >= 2)) continue;
      early[i] = tb_log::now();
      if (never[i])
        tb_log::error($sformatf("%s: DRAM burst at offset %0d writes sector bytes %0d to %0d, whose check fails twice",
                                c.name(), lo, first[i], last[i]));
      else
        tb_log::error($sformatf("%s: DRAM burst at offset %0d writes sector bytes %0d to %0d after %0d returns of its last line, before the refetch",
                                c.name(), lo, first[i], last[i], beats_of(end_line[i])));
    end
  endfunction
endclass

// Bad guard, application tag or reference tag in a sector that starts in one host page
// and ends in the next, refetched clean or failing twice
class test_pif_split_sector extends tb_pif_review_test;
  tb_entry_heal entry_heal;
  tb_split_watch watch;
  tb_data_cmd bad[$];
  int bad_sector[$];
  bit [63:0] fault_line[$];
  bit twice_of[$];

  localparam int DATA_LATE = 0;
  localparam int DATA_EARLY = 1;
  localparam int TUPLE_GUARD = 2;
  localparam int TUPLE_APP = 3;
  localparam int TUPLE_REF = 4;
  localparam int KINDS = 5;

  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
    entry_heal = new(env.hmem);
    watch = new(env);
    env.host.observers.push_back(entry_heal);
    env.host.observers.push_back(watch);
    env.dram.observers.push_back(watch);
  endfunction

  function string kind_name(int kind);
    case (kind)
      DATA_LATE: return "data byte in the later page";
      DATA_EARLY: return "data byte in the earlier page";
      TUPLE_GUARD: return "guard of the tuple";
      TUPLE_APP: return "application tag";
      default: return "reference tag";
    endcase
  endfunction

  // PRP1 offset that leaves at least one whole line of a cut sector in the earlier page
  function int split_offset(bit lba4k);
    if (lba4k) return 4 * tb_urand_range(1, 1008);
    return 512 * tb_urand_range(0, 6) + 4 * tb_urand_range(1, 112);
  endfunction

  // Write with PRACT clear, every check on and an LBAT that one flip cannot turn into FFFFh
  function tb_data_cmd split_write(int nsid, int sqid);
    tb_ns_cfg n = env.be.ns[nsid-1];
    tb_data_cmd c = model.new_cmd(`SMB_OPC_WRITE, sqid, nsid, n.lba4k ? tb_urand_range(1, 5) : tb_urand_range(12, 40));
    clean_fields(c, 0, 3'b111);
    c.elbat &= 16'h7FFE;
    c.elbatm = 16'hFFFF;
    model.use_prp(c, split_offset(n.lba4k), tb_chance(30));
    model.use_meta(c, 0);
    model.host_tuples(c);
    c.shape = $sformatf("%s, PRP1 offset %03hh", c.shape, c.prp1_off);
    return c;
  endfunction

  // Sector whose first and last bytes lie in different pages, or -1
  function int cut_sector(tb_data_cmd c);
    int sector = env.be.ns[c.nsid-1].sector_bytes();
    int picks[$];
    for (int s = 0; s < c.sectors(); s++)
      if (c.page_start(s * sector) != c.page_start((s + 1) * sector - 1)) picks.push_back(s);
    if (picks.size() == 0) return -1;
    return picks[$urandom%picks.size()];
  endfunction

  // Break sector s, and restore the host copy after its first read unless it must fail twice
  function void inject_split(tb_data_cmd c, int s, int kind, bit twice);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    int sector = n.sector_bytes();
    int cut = c.page_start((s + 1) * sector - 1);
    int entry = n.meta_bytes();
    bit [127:0] clean_tuple = c.tuples[s];
    bit [10:0] want;
    bit [63:0] line;
    if (kind <= DATA_EARLY) begin
      int x = (kind == DATA_LATE) ? tb_urand_range(cut, (s + 1) * sector - 1) : tb_urand_range(s * sector, cut - 1);
      bit [63:0] a = c.host_addr(x);
      line = {a[63:6], 6'd0};
      if (!twice) heal.good[line] = env.hmem.read_line(line);
      env.hmem.write_byte(a, env.hmem.read_byte(a) ^ 8'(1 << ($urandom % 8)));
      want = `SMB_ST_GUARD_ERROR;
      c.shape = $sformatf("%s, bad byte at offset %0d", c.shape, x);
    end else begin
      bit [63:0] ea = c.meta_addr + 64'(entry * s);
      bit [63:0] ea_end = ea + 64'(entry - 1);
      model.write_host_tuples(c);
      line = {ea[63:6], 6'd0};
      if (!twice) begin
        entry_heal.add(ea, line);
        if (ea_end[63:6] != ea[63:6]) entry_heal.add(ea, {ea_end[63:6], 6'd0});
      end
      c.tuples[s] = faulty(n, c.tuples[s], kind - 1);
      want = (kind == TUPLE_GUARD) ? `SMB_ST_GUARD_ERROR :
          (kind == TUPLE_APP) ? `SMB_ST_APPTAG_ERROR : `SMB_ST_REFTAG_ERROR;
    end
    model.predict(c);
    if (c.exp_status[0] != want)
      tb_log::error($sformatf("%s: model predicts %03h for a fault in sector %0d, expected %03h", c.name(),
                              c.exp_status[0], s, want));

    // The sector is held until checked, so a failed Write keeps nothing of it
    if (twice) begin
      c.stop = s * sector;
    end else begin
      c.exp_status.delete();
      c.exp_status.push_back(`SMB_ST_SUCCESS);
      c.stop = c.bytes;
      c.tuples[s] = clean_tuple;
    end
    c.shape = $sformatf("%s, %s of sector %0d (bytes %0d to %0d, cut at %0d), %s", c.shape, kind_name(kind), s,
                        s * sector, (s + 1) * sector - 1, cut, twice ? "twice" : "once");
    watch.watch(c, s, twice);
    bad.push_back(c);
    bad_sector.push_back(s);
    fault_line.push_back(line);
    twice_of.push_back(twice);
  endfunction

  // Data-done of each broken Write against the blocks the rule allows
  function void check_data_done();
    foreach (bad[i]) begin
      tb_data_cmd c = bad[i];
      tb_ns_cfg n = env.be.ns[c.nsid-1];
      int s = bad_sector[i];
      int full = c.bytes / 64 + (c.sectors() * n.meta_bytes() + 63) / 64;
      int most = s * n.sector_bytes() / 64 + (s * n.meta_bytes() + 63) / 64;
      if (!c.dd_seen) begin
        tb_log::error($sformatf("%s: no data-done", c.name()));
        continue;
      end
      if (c.dd_status != c.exp_status[0])
        tb_log::error($sformatf("%s: data-done status %03h, expected %03h", c.name(), c.dd_status, c.exp_status[0]));
      if (!twice_of[i] && c.dd_blocks != full)
        tb_log::error($sformatf("%s: data-done with %0d blocks after a refetch, expected %0d", c.name(), c.dd_blocks,
                                full));
      if (twice_of[i] && c.dd_blocks > most)
        tb_log::error($sformatf("%s: data-done with %0d blocks, but only %0d lie before the failing sector %0d",
                                c.name(), c.dd_blocks, most, s));
      if (!twice_of[i] && watch.written[i] == 0)
        tb_log::error($sformatf("%s: sector %0d never written to DRAM", c.name(), s));
    end
  endfunction

  virtual task body();
    int fails = 0;
    start();

    // Namespaces 1 to 6 cycle through the PI types, and 7 to 12 hold type 1 or 2 with
    // the widest reference tag for the reference tag faults
    for (int f = 0; f < 3; f++)
      for (int lba4k = 0; lba4k < 2; lba4k++) begin
        model.set_namespace(1 + 2 * f + lba4k, lba4k, 2, 1 + (f + 2 * lba4k) % 3, f, pick_sts(f, f + lba4k), BIG);
        model.set_namespace(7 + 2 * f + lba4k, lba4k, 2, 1 + (f + lba4k) % 2, f, tb_pi::sts_min(f), BIG);
      end
    bring_up(3);
    arm_slot_watch();
    show_namespaces();

    // Return each data burst without gaps, so a check result meets the commit of the page before
    env.host.rvalid_pct = 100;
    env.host.interleave = 0;

    for (int f = 0; f < 3; f++) begin
      tb_log::info($sformatf("%s: faults in sectors cut by the PRP1 offset", tb_pi::name(f)));
      for (int lba4k = 0; lba4k < 2; lba4k++)
        for (int kind = 0; kind < KINDS; kind++)
          for (int twice = 0; twice < 2; twice++) begin
            int nsid = 1 + 2 * f + lba4k;
            tb_data_cmd c;
            int s;

            if (kind == TUPLE_REF) nsid += 6;
            c = split_write(nsid, 1 + kind % 3);
            s = cut_sector(c);
            if (s < 0) begin
              tb_log::error($sformatf("%s: no sector crosses a page (%s)", c.name(), c.shape));
              continue;
            end
            inject_split(c, s, kind, twice);
            tb_log::info($sformatf("%s: %s", c.name(), c.shape));
            send_tracked(c, 12);

            // A clean Write beside it on another stream
            send_tracked(split_write(nsid, 1 + (kind + 1) % 3), 12);
          end
    end
    finish();

    tb_log::info("refetches, data-done and DRAM writes of the broken sectors");
    foreach (bad[i]) begin
      int reads = line_reads.reads_of(fault_line[i]);
      if (twice_of[i]) fails++;
      if (reads < 2)
        tb_log::error($sformatf("%s: the line with the fault was read %0d times, expected a refetch", bad[i].name(),
                                reads));
    end
    check_data_done();
    if (heal.good.num() != 0) tb_log::error($sformatf("%0d corrupted data lines were never read", heal.good.num()));
    if (entry_heal.lines.num() != 0)
      tb_log::error($sformatf("%0d corrupted tuples were never read", entry_heal.lines.num()));
    tb_log::info($sformatf("%0d broken sectors, %0d of them twice, %0d data lines and %0d tuples restored", bad.size(),
                           fails, heal.healed, entry_heal.healed));
    begin
      int early_count = 0;
      foreach (watch.early[i]) early_count += watch.early[i] >= 0;
      tb_log::info($sformatf("%0d of %0d broken sectors reached DRAM before they had passed their check", early_count,
                             watch.early.size()));
    end
    expect_events(`SMB_EVC_H2D_PI_ROLLBACK, bad.size());
    expect_events(`SMB_EVC_H2D_PI_FAIL, fails);
    report_statuses('{`SMB_ST_SUCCESS, `SMB_ST_GUARD_ERROR, `SMB_ST_APPTAG_ERROR, `SMB_ST_REFTAG_ERROR});
  endtask
endclass

function automatic tb_test tb_create_pif_split_test(string name, tb_env env);
  test_pif_split_sector t_pif_split_sector;
  case (name)
    "pif_split_sector": begin
      t_pif_split_sector = new(env);
      return t_pif_split_sector;
    end
    default: return null;
  endcase
endfunction
