// Protected sectors cut by a host page

// Restore host tuple lines once the read that starts at the entry has been issued and
// each line has come back from it or from a later read. The stream may split the entry
// at a line boundary into a second read, which must still find the fault.
class tb_entry_heal extends tb_axi_observer;
  tb_mem hmem;
  bit [63:0] lines[bit [63:0]][$];
  bit [511:0] good[bit [63:0]];
  longint armed[bit [63:0]];
  int healed;

  function new(tb_mem hmem);
    this.hmem = hmem;
  endfunction

  function void add(bit [63:0] trigger, bit [63:0] line);
    lines[trigger].push_back(line);
    good[line] = hmem.read_line(line);
  endfunction

  function int pending();
    return lines.num() + armed.num();
  endfunction

  virtual function void on_ar(string name, tb_rd_req r);
    bit [63:0] restore[$];
    if (name != "host" || r.id < 8 || r.id > 15 || !lines.exists(r.addr)) return;
    restore = lines[r.addr];
    foreach (restore[k]) armed[restore[k]] = r.t_ar;
    lines.delete(r.addr);
  endfunction

  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    bit [63:0] line;
    if (name != "host" || r.id < 8 || r.id > 15) return;
    line = {r.addr[63:6], 6'd0} + 64'(64 * r.beat);
    if (!armed.exists(line) || r.t_ar < armed[line]) return;
    hmem.write_line(line, good[line], '1);
    armed.delete(line);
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
  bit [63:0] bad_line[$];
  int bad_reads[$];
  int need_reads[$];
  longint refetch_at[$];
  bit refetched[$];
  int by_bad_line[bit [63:0]][$];
  int by_end_line[bit [63:0]][$];

  function new(tb_env env);
    this.env = env;
  endfunction

  function void watch(tb_data_cmd c, int s, bit fails, bit [63:0] line = 0, int need = 2);
    int sector = env.be.ns[c.nsid-1].sector_bytes();
    bit [63:0] a = c.host_addr((s + 1) * sector - 1);
    cmds.push_back(c);
    first.push_back(s * sector);
    last.push_back((s + 1) * sector - 1);
    end_line.push_back({a[63:6], 6'd0});
    never.push_back(fails);
    written.push_back(0);
    early.push_back(-1);
    bad_line.push_back(line);
    bad_reads.push_back(0);
    need_reads.push_back(need);
    refetch_at.push_back(-1);
    refetched.push_back(0);
    if (line != 0) begin
      by_bad_line[line].push_back(cmds.size() - 1);
      by_end_line[{a[63:6], 6'd0}].push_back(cmds.size() - 1);
    end
  endfunction

  function int beats_of(bit [63:0] line);
    return beats.exists(line) ? beats[line] : 0;
  endfunction

  // A sector counts as checked once the line with its last byte has come back twice,
  // because its first return carried the fault. With a broken data line the last line
  // must come from a read issued no earlier than the second read of the broken line,
  // because a read error can cut the first attempt short.
  function bit checked(int i);
    if (bad_line[i] != 0) return refetched[i];
    return beats_of(end_line[i]) >= 2;
  endfunction

  // Note the read of each broken line that starts the last refetch, by default its second
  virtual function void on_ar(string name, tb_rd_req r);
    if (name != "host" || r.id < 8 || r.id > 15) return;
    for (int k = 0; k < r.len; k++) begin
      bit [63:0] line = {r.addr[63:6], 6'd0} + 64'(64 * k);
      int hits[$];
      if (!by_bad_line.exists(line)) continue;
      hits = by_bad_line[line];
      foreach (hits[j]) begin
        int i = hits[j];
        bad_reads[i]++;
        if (bad_reads[i] == need_reads[i]) refetch_at[i] = r.t_ar;
      end
    end
  endfunction

  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    bit [63:0] line;
    if (name != "host" || r.id < 8 || r.id > 15) return;
    line = {r.addr[63:6], 6'd0} + 64'(64 * r.beat);
    beats[line] = beats_of(line) + 1;

    // Mark the sectors whose last line has come back from the refetch
    if (by_end_line.exists(line)) begin
      int hits[$] = by_end_line[line];
      foreach (hits[j])
        if (refetch_at[hits[j]] >= 0 && r.t_ar >= refetch_at[hits[j]]) refetched[hits[j]] = 1;
    end
  endfunction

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
      if (early[i] >= 0 || (!never[i] && checked(i))) continue;
      early[i] = tb_log::now();
      if (never[i])
        tb_log::error($sformatf("%s: DRAM burst at offset %0d writes sector bytes %0d to %0d, which fail twice",
                                c.name(), lo, first[i], last[i]));
      else if (bad_line[i] != 0)
        tb_log::error($sformatf("%s: DRAM burst at offset %0d writes sector bytes %0d to %0d before the refetch has returned its last line",
                                c.name(), lo, first[i], last[i]));
      else
        tb_log::error($sformatf("%s: DRAM burst at offset %0d writes sector bytes %0d to %0d after %0d returns of its last line, before the refetch",
                                c.name(), lo, first[i], last[i], beats_of(end_line[i])));
    end
  endfunction
endclass

// Faults armed pass by pass. A pass of a watched sector starts with each read of the
// line that holds the sector's first byte, which a stream reads once per walk.
class tb_pass_inject extends tb_axi_observer;
  tb_axi_slave host;
  tb_mem hmem;
  bit [63:0] trigger[$];
  int passes[$];
  int owner[$];
  int pass_of[$];
  bit [63:0] line_of[$];
  int kind_of[$];
  bit [63:0] flip_addr[$];
  bit [7:0] flip_mask[$];
  tb_err_rule rule_of[$];
  longint armed_at[$];
  bit [511:0] good_of[$];
  int flips_read[$];

  localparam int FLIP = -1;

  function new(tb_axi_slave host, tb_mem hmem);
    this.host = host;
    this.hmem = hmem;
  endfunction

  function int add_sector(bit [63:0] first_line);
    trigger.push_back(first_line);
    passes.push_back(0);
    return trigger.size() - 1;
  endfunction

  // Read error of a tb_err_rule kind, or a flipped bit at addr when kind is FLIP
  function void add(int sector, int pass, bit [63:0] addr, int kind);
    owner.push_back(sector);
    pass_of.push_back(pass);
    line_of.push_back({addr[63:6], 6'd0});
    kind_of.push_back(kind);
    flip_addr.push_back(addr);
    flip_mask.push_back(8'(1 << ($urandom % 8)));
    rule_of.push_back(null);
    armed_at.push_back(-1);
    good_of.push_back('0);
    flips_read.push_back(0);
  endfunction

  // Times each fault took effect, which must be exactly once
  function int hits(int j);
    if (kind_of[j] == FLIP) return flips_read[j];
    return (rule_of[j] == null) ? 0 : rule_of[j].hits;
  endfunction

  function void arm(int j, longint t);
    armed_at[j] = t;
    if (kind_of[j] != FLIP) begin
      rule_of[j] = host.add_rd_rule(line_of[j], line_of[j] + 63, kind_of[j], 1);
      rule_of[j].from_ar = t;
      return;
    end
    good_of[j] = hmem.read_line(line_of[j]);
    hmem.write_byte(flip_addr[j], hmem.read_byte(flip_addr[j]) ^ flip_mask[j]);
  endfunction

  virtual function void on_ar(string name, tb_rd_req r);
    if (name != "host" || r.id < 8 || r.id > 15) return;
    foreach (trigger[i]) begin
      bit [63:0] lo = {r.addr[63:6], 6'd0};
      if (trigger[i] < lo || trigger[i] >= lo + 64'(64 * r.len)) continue;
      passes[i]++;
      foreach (owner[j])
        if (owner[j] == i && pass_of[j] == passes[i]) arm(j, r.t_ar);
    end
  endfunction

  // Restore a flipped line once a read of this pass has returned it
  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    bit [63:0] line;
    if (name != "host" || r.id < 8 || r.id > 15) return;
    line = {r.addr[63:6], 6'd0} + 64'(64 * r.beat);
    foreach (owner[j]) begin
      if (kind_of[j] != FLIP || armed_at[j] < 0 || flips_read[j] != 0 || line_of[j] != line || r.t_ar < armed_at[j])
        continue;
      hmem.write_line(line, good_of[j], '1);
      flips_read[j]++;
    end
  endfunction
endclass

// Bad guard, application tag or reference tag in a sector that starts in one host page
// and ends in the next, then bad data or tuples in sectors spread over short SGL Data
// Blocks, each refetched clean or failing twice, and faults on chosen passes of such a
// sector
class test_pif_split_sector extends tb_pif_review_test;
  tb_entry_heal entry_heal;
  tb_split_watch watch;
  tb_pass_inject pass_inject;
  tb_data_cmd bad[$];
  int bad_sector[$];
  bit [63:0] fault_line[$];
  bit twice_of[$];
  int rollbacks_of[$];
  int pi_rollbacks_of[$];
  bit pi_fail_of[$];
  tb_err_rule rules[$];
  int rule_counts[$];
  int spread[$];

  localparam int DATA_LATE = 0;
  localparam int DATA_EARLY = 1;
  localparam int TUPLE_GUARD = 2;
  localparam int TUPLE_APP = 3;
  localparam int TUPLE_REF = 4;
  localparam int KINDS = 5;
  localparam int BLOCK_FLIP = 5;
  localparam int BLOCK_POISON = 6;
  localparam int BLOCK_SLVERR = 7;
  localparam int BLOCK_DECERR = 8;

  localparam int FIRST_BLOCK = 0;
  localparam int MIDDLE_BLOCK = 1;
  localparam int LAST_BLOCK = 2;

  localparam int LEG_EARLIER = 0;
  localparam int LEG_LATER = 1;
  int passes_of[$];

  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
    entry_heal = new(env.hmem);
    watch = new(env);
    pass_inject = new(env.host, env.hmem);
    env.host.observers.push_back(entry_heal);
    env.host.observers.push_back(watch);
    env.host.observers.push_back(pass_inject);
    env.dram.observers.push_back(watch);
  endfunction

  function string kind_name(int kind);
    case (kind)
      DATA_LATE: return "data byte in the later page";
      DATA_EARLY: return "data byte in the earlier page";
      TUPLE_GUARD: return "guard of the tuple";
      TUPLE_APP: return "application tag";
      TUPLE_REF: return "reference tag";
      BLOCK_FLIP: return "flipped data byte";
      BLOCK_POISON: return "poisoned line";
      BLOCK_SLVERR: return "SLVERR on the line";
      default: return "DECERR on the line";
    endcase
  endfunction

  function string place_name(int place);
    case (place)
      FIRST_BLOCK: return "the first";
      MIDDLE_BLOCK: return "a middle";
      default: return "the last";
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

    // Expect success after a clean refetch, else the model's stop at the sector
    if (!twice) begin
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
    rollbacks_of.push_back(0);
    pi_rollbacks_of.push_back(1);
    pi_fail_of.push_back(twice);
    spread.push_back(pieces(c, s));
  endfunction

  function void add_run(tb_data_cmd c, int offset, int length, bit [63:0] addr);
    tb_extent e = new();
    e.offset = offset;
    e.length = length;
    e.addr = addr;
    c.exts.push_back(e);
  endfunction

  // Data Blocks of 16 to 64 bytes, each alone in a 128-byte slot so that no host line
  // holds two of them. Half the time the slots start 64 bytes into a page, so a block
  // can cross a 4 KiB boundary and become two page requests.
  function void short_runs(tb_data_cmd c);
    int lengths[$];
    int x = 0;
    int shift = tb_chance(50) ? 64 : 0;
    int count;
    bit [63:0] base;
    while (x < c.bytes) begin
      int left = c.bytes - x;
      int len = (left <= 64) ? left : tb_urand_range(16, 64);
      if (left > 64 && left - len < 16) len = left - 16;
      lengths.push_back(len);
      x += len;
    end

    count = (shift + 128 * lengths.size() + 4095) / 4096;
    base = env.drv.dalloc.pages(count);
    for (int p = 0; p < count; p++) c.add_page(base + 64'(4096 * p));
    x = 0;
    foreach (lengths[k]) begin
      bit [63:0] slot = base + 64'(shift + 128 * k);
      int off = tb_urand_range(0, 128 - lengths[k]);
      if (slot[11:0] == 12'hFC0 && tb_chance(50)) off = tb_urand_range(65 - lengths[k], 63);
      add_run(c, x, lengths[k], slot + 64'(off));
      x += lengths[k];
    end
  endfunction

  // Quarter-sector Data Blocks, each inside one page, so no sector needs more than four
  // page requests
  function void quarter_runs(tb_data_cmd c);
    int len = env.be.ns[c.nsid-1].sector_bytes() / 4;
    for (int x = 0; x < c.bytes; x += len) begin
      bit [63:0] page = env.drv.dalloc.page();
      c.add_page(page);
      add_run(c, x, len, page + 64'(tb_urand_range(0, 4096 - len)));
    end
  endfunction

  // Write with PRACT clear and every check on over Data Blocks, short or a quarter sector
  function tb_data_cmd block_write(int nsid, int sqid, bit short_blocks);
    tb_ns_cfg n = env.be.ns[nsid-1];
    tb_data_cmd c = model.new_cmd(`SMB_OPC_WRITE, sqid, nsid, n.lba4k ? tb_urand_range(0, 1) : tb_urand_range(1, 5));
    clean_fields(c, 0, 3'b111);
    c.elbat &= 16'h7FFE;
    c.elbatm = 16'hFFFF;
    c.exts.delete();
    if (short_blocks) short_runs(c);
    else quarter_runs(c);
    model.sgl_layout(c, tb_urand_range(16, 128), 0, 0, tb_chance(50));
    model.use_meta(c, tb_chance(30));
    model.host_tuples(c);
    c.shape = $sformatf("%s, %s blocks", c.shape, short_blocks ? "short" : "quarter-sector");
    return c;
  endfunction

  // First command byte that a host line carries
  function int first_offset(tb_data_cmd c, bit [63:0] line);
    int best = -1;
    foreach (c.exts[k]) begin
      tb_extent e = c.exts[k];
      bit [63:0] from;
      int x;
      if (e.bucket || e.length == 0 || e.addr >= line + 64 || e.addr + 64'(e.length) <= line) continue;
      from = (e.addr > line) ? e.addr : line;
      x = e.offset + int'(from - e.addr);
      if (best < 0 || x < best) best = x;
    end
    return best;
  endfunction

  // Page requests that hold bytes of sector s
  function int pieces(tb_data_cmd c, int s);
    int sector = env.be.ns[c.nsid-1].sector_bytes();
    int count = 0;
    for (int x = s * sector; x < (s + 1) * sector; x = c.page_end(x)) count++;
    return count;
  endfunction

  // Break sector s by a flipped byte or a read error in its first, a middle or its last
  // Data Block, or by a bad tuple, and restore the host copy after its first read unless
  // it must fail twice
  function void inject_block(tb_data_cmd c, int s, int kind, int place, bit twice);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    int sector = n.sector_bytes();
    int lo = s * sector;
    int hi = (s + 1) * sector;
    int blocks[$];
    bit [127:0] clean_tuple = c.tuples[s];
    bit [10:0] want = `SMB_ST_SUCCESS;
    bit [63:0] line;
    bit [63:0] data_line = 0;
    int x = -1;

    // Blocks that hold bytes of the sector
    foreach (c.exts[k])
      if (c.exts[k].length != 0 && c.exts[k].offset < hi && c.exts[k].offset + c.exts[k].length > lo)
        blocks.push_back(k);

    if (kind >= BLOCK_FLIP) begin
      int k = (place == FIRST_BLOCK) ? blocks[0] :
          (place == LAST_BLOCK) ? blocks[$] : blocks[tb_urand_range(1, blocks.size() - 2)];
      tb_extent e = c.exts[k];
      int from = (e.offset > lo) ? e.offset : lo;
      int to = (e.offset + e.length < hi) ? e.offset + e.length : hi;
      bit [63:0] a;
      x = tb_urand_range(from, to - 1);
      a = c.host_addr(x);
      line = {a[63:6], 6'd0};
      data_line = line;
      if (kind == BLOCK_FLIP) begin
        if (!twice) heal.good[line] = env.hmem.read_line(line);
        env.hmem.write_byte(a, env.hmem.read_byte(a) ^ 8'(1 << ($urandom % 8)));
        want = `SMB_ST_GUARD_ERROR;
      end else begin
        rules.push_back(env.host.add_rd_rule(line, line + 63, kind - BLOCK_POISON, twice ? 2 : 1));
        rule_counts.push_back(twice ? 2 : 1);
      end
      c.shape = $sformatf("%s, %s at offset %0d in %s block of sector %0d (block %0d of %0d at offset %0d, %0d bytes)",
                          c.shape, kind_name(kind), x, place_name(place), s, k - blocks[0] + 1, blocks.size(),
                          e.offset, e.length);
    end else begin
      bit [63:0] ea = c.meta_addr + 64'(n.meta_bytes() * s);
      bit [63:0] ea_end = ea + 64'(n.meta_bytes() - 1);
      model.write_host_tuples(c);
      line = {ea[63:6], 6'd0};
      if (!twice) begin
        entry_heal.add(ea, line);
        if (ea_end[63:6] != ea[63:6]) entry_heal.add(ea, {ea_end[63:6], 6'd0});
      end
      c.tuples[s] = faulty(n, c.tuples[s], kind - 1);
      want = (kind == TUPLE_GUARD) ? `SMB_ST_GUARD_ERROR :
          (kind == TUPLE_APP) ? `SMB_ST_APPTAG_ERROR : `SMB_ST_REFTAG_ERROR;
      c.shape = $sformatf("%s, %s of sector %0d, entry at %h", c.shape, kind_name(kind), s, ea);
    end
    model.predict(c);
    if (c.exp_status[0] != want)
      tb_log::error($sformatf("%s: model predicts %03h for a fault in sector %0d, expected %03h", c.name(),
                              c.exp_status[0], s, want));

    // Expect success after a clean refetch, else the model's stop at the sector or, for a
    // read error, at the failing page
    if (!twice) begin
      c.exp_status.delete();
      c.exp_status.push_back(`SMB_ST_SUCCESS);
      c.stop = c.bytes;
      c.tuples[s] = clean_tuple;
    end else if (kind >= BLOCK_POISON) begin
      c.exp_status.delete();
      c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
      c.stop = model.page_stop(c, first_offset(c, line));
    end
    spread.push_back(pieces(c, s));
    c.shape = $sformatf("%s, sector bytes %0d to %0d over %0d page requests, %s", c.shape, lo, hi - 1, spread[$],
                        twice ? "twice" : "once");
    watch.watch(c, s, twice, data_line);
    bad.push_back(c);
    bad_sector.push_back(s);
    fault_line.push_back(line);
    twice_of.push_back(twice);
    rollbacks_of.push_back(kind >= BLOCK_POISON);
    pi_rollbacks_of.push_back(kind < BLOCK_POISON);
    pi_fail_of.push_back(kind < BLOCK_POISON && twice);
  endfunction

  // Page requests wholly inside sector s, by their first offset
  function void inner_pieces(tb_data_cmd c, int s, ref int starts[$]);
    int sector = env.be.ns[c.nsid-1].sector_bytes();
    starts.delete();
    for (int x = s * sector; x < (s + 1) * sector; x = c.page_end(x))
      if (c.page_start(x) >= s * sector && c.page_end(x) <= (s + 1) * sector) starts.push_back(x);
  endfunction

  // Arm a flip or a read error on one pass in the page request that starts at x
  function tb_stream_fault pass_fault(tb_data_cmd c, int id, int x, int kind, int pass);
    tb_stream_fault t = new();
    int y = tb_urand_range(x, c.page_end(x) - 1);
    bit [63:0] a = c.host_addr(y);
    bit [63:0] line = {a[63:6], 6'd0};
    t.pass = pass;
    t.check = kind == BLOCK_FLIP;
    if (!t.check) begin
      t.offset = first_offset(c, line);
      t.status = `SMB_ST_DATA_XFER_ERROR;
      pass_inject.add(id, pass, line, kind - BLOCK_POISON);
      return t;
    end

    // Take the check status from the model with the bit flipped, then put it back for the
    // injector, which flips it again when the pass starts
    t.offset = y;
    pass_inject.add(id, pass, a, tb_pass_inject::FLIP);
    env.hmem.write_byte(a, env.hmem.read_byte(a) ^ pass_inject.flip_mask[$]);
    model.predict(c);
    t.status = c.exp_status[0];
    env.hmem.write_byte(a, env.hmem.read_byte(a) ^ pass_inject.flip_mask[$]);
    if (t.status == `SMB_ST_SUCCESS)
      tb_log::error($sformatf("%s: model finds no check failure for a flip at offset %0d", c.name(), y));
    return t;
  endfunction

  // Fail sector s once on the first pass in one page request and once on the second pass
  // in an earlier or a later one, and take status, stop and passes from the model's replay.
  // With early set the first fault lies within the sector's first four page requests,
  // else past them.
  function void inject_passes(tb_data_cmd c, int s, int leg, int first_kind, int second_kind, bit early);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    int sector = n.sector_bytes();
    int starts[$];
    int id;
    int b;
    int other;
    bit [63:0] a = c.host_addr(s * sector);
    tb_stream_fault faults[$];
    tb_stream_outcome o;
    bit fails = leg == LEG_EARLIER || first_kind == BLOCK_FLIP;
    bit [63:0] both_line;
    int lead = (c.page_start(s * sector) < s * sector) ? 1 : 0;
    int lo;
    int hi;

    inner_pieces(c, s, starts);
    if (starts.size() < 2) begin
      tb_log::error($sformatf("%s: sector %0d holds only %0d whole page requests", c.name(), s, starts.size()));
      return;
    end

    // Pick the first fault by its place among the sector's page requests, then the other
    lo = (leg == LEG_EARLIER) ? 1 : 0;
    hi = (leg == LEG_EARLIER) ? starts.size() - 1 : starts.size() - 2;
    if (early) hi = 3 - lead;
    else lo = 4 - lead;
    if (lo > hi) begin
      tb_log::error($sformatf("%s: sector %0d has no page request for the first fault", c.name(), s));
      return;
    end
    b = tb_urand_range(lo, hi);
    other = (leg == LEG_EARLIER) ? tb_urand_range(0, b - 1) : tb_urand_range(b + 1, starts.size() - 1);

    // Arm both faults on passes counted from the line with the sector's first byte
    id = pass_inject.add_sector({a[63:6], 6'd0});
    faults.push_back(pass_fault(c, id, starts[b], first_kind, 1));
    faults.push_back(pass_fault(c, id, starts[other], second_kind, 2));
    c.stop = -1;
    model.predict(c);
    o = model.stream_replay(c, faults);
    c.exp_status.delete();
    c.exp_status.push_back(o.status);
    c.stop = o.stop;

    // Hold the model to the rule on second attempts
    if (fails && o.status != faults[1].status)
      tb_log::error($sformatf("%s: model predicts %03h, expected %03h from the second fault", c.name(), o.status,
                              faults[1].status));
    if (!fails && (o.status != `SMB_ST_SUCCESS || o.passes != 3))
      tb_log::error($sformatf("%s: model predicts %03h after %0d passes, expected success after 3", c.name(),
                              o.status, o.passes));
    if (fails && o.stop != s * sector)
      tb_log::error($sformatf("%s: model stops at %0d, expected the sector start %0d", c.name(), o.stop, s * sector));

    // Expect a refetch of the earlier fault's line, which both passes read
    both_line = c.host_addr(faults[leg == LEG_EARLIER ? 1 : 0].offset);
    both_line[5:0] = 0;
    passes_of.push_back(o.passes);
    spread.push_back(pieces(c, s));
    c.shape = $sformatf("%s, %s in page request %0d of sector %0d on the first pass, %s in page request %0d on the second, sector bytes %0d to %0d over %0d page requests, %s after %0d passes",
                        c.shape, kind_name(first_kind), lead + b + 1, s, kind_name(second_kind), lead + other + 1,
                        s * sector, (s + 1) * sector - 1, spread[$],
                        (o.status == `SMB_ST_SUCCESS) ? "success" : "failure", o.passes);
    watch.watch(c, s, o.status != `SMB_ST_SUCCESS, {a[63:6], 6'd0}, o.passes);
    bad.push_back(c);
    bad_sector.push_back(s);
    fault_line.push_back(both_line);
    twice_of.push_back(o.status != `SMB_ST_SUCCESS);
    rollbacks_of.push_back(o.rollbacks);
    pi_rollbacks_of.push_back(o.pi_rollbacks);
    pi_fail_of.push_back(o.status != `SMB_ST_SUCCESS && o.failed_check);
  endfunction

  // Data-done of each broken Write against the blocks the rule allows
  function void check_data_done();
    foreach (bad[i]) begin
      tb_data_cmd c = bad[i];
      tb_ns_cfg n = env.be.ns[c.nsid-1];
      int s = bad_sector[i];
      int full = c.bytes / 64 + (c.sectors() * n.meta_bytes() + 63) / 64;
      int most = c.stop / 64 + (c.stop / n.sector_bytes() * n.meta_bytes() + 63) / 64;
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
        tb_log::error($sformatf("%s: data-done with %0d blocks, but the data stops at offset %0d for sector %0d, which leaves at most %0d",
                                c.name(), c.dd_blocks, c.stop, s, most));
      if (!twice_of[i] && watch.written[i] == 0)
        tb_log::error($sformatf("%s: sector %0d never written to DRAM", c.name(), s));
    end
  endfunction

  // Faults of every kind and place in Writes over short or quarter-sector Data Blocks
  task block_cases(bit short_blocks);
    for (int f = 0; f < 3; f++)
      for (int lba4k = 0; lba4k < 2; lba4k++) begin
        int sent = 0;
        tb_log::info($sformatf("%s, %0d-byte sectors: faults in sectors over %s Data Blocks", tb_pi::name(f),
                               lba4k ? 4096 : 512, short_blocks ? "short" : "quarter-sector"));
        for (int kind = TUPLE_GUARD; kind <= BLOCK_DECERR; kind++)
          for (int place = 0; place < 3; place++)
            for (int twice = 0; twice < 2; twice++) begin
              int nsid = 1 + 2 * f + lba4k;
              tb_data_cmd c;
              if (kind < BLOCK_FLIP && place != LAST_BLOCK) continue;
              if (kind == TUPLE_REF) nsid += 6;
              c = block_write(nsid, 1 + (kind + place) % 3, short_blocks);
              inject_block(c, tb_urand_range(0, c.nlb), kind, place, twice);
              if (short_blocks && spread[$] <= 4)
                tb_log::error($sformatf("%s: broken sector spans only %0d page requests", c.name(), spread[$]));
              tb_log::info($sformatf("%s: %s", c.name(), c.shape));
              send_tracked(c, 12);
              sent++;

              // A clean Write beside it on another stream
              if (twice) send_tracked(block_write(nsid, 1 + (kind + place + 1) % 3, 0), 12);
            end
        tb_log::info($sformatf("%0d broken Writes sent, %0d outstanding", sent, env.outstanding()));
      end
  endtask

  // Faults on the first and second passes of a sector over short Data Blocks. A fault on
  // the second pass before the first one's page request meets a second attempt and fails
  // the command, and one past it meets a first attempt and is refetched, unless the first
  // was a check, which puts the whole sector on its second attempt.
  task pass_cases();
    for (int f = 0; f < 3; f++)
      for (int lba4k = 0; lba4k < 2; lba4k++) begin
        tb_log::info($sformatf("%s, %0d-byte sectors: faults on two passes of a sector over short Data Blocks",
                               tb_pi::name(f), lba4k ? 4096 : 512));
        for (int k = 0; k < 9; k++) begin
          int nsid = 1 + 2 * f + lba4k;
          int read_kind = BLOCK_POISON + int'($urandom % 3);
          int s;
          tb_data_cmd c = block_write(nsid, 1 + k % 3, 1);
          s = tb_urand_range(0, c.nlb);
          case (k)
            0, 1, 2:
            inject_passes(c, s, LEG_EARLIER, read_kind, BLOCK_POISON + (k + f + lba4k) % 3, k == 0);
            3: inject_passes(c, s, LEG_EARLIER, BLOCK_FLIP, BLOCK_FLIP, tb_chance(50));
            4: inject_passes(c, s, LEG_LATER, BLOCK_FLIP, read_kind, tb_chance(50));
            default: inject_passes(c, s, LEG_LATER, read_kind, BLOCK_FLIP + k - 5, k % 2);
          endcase
          if (spread[$] <= 4)
            tb_log::error($sformatf("%s: broken sector spans only %0d page requests", c.name(), spread[$]));
          tb_log::info($sformatf("%s: %s", c.name(), c.shape));
          send_tracked(c, 12);
        end
      end
  endtask

  virtual task body();
    int fails = 0;
    int rollbacks = 0;
    int read_fails = 0;
    int pi_rollbacks = 0;
    int wide = 0;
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

    // Quarter-sector blocks keep every sector within four page requests, and short blocks
    // spread it over many more
    block_cases(0);
    block_cases(1);
    pass_cases();
    finish();

    tb_log::info("refetches, data-done and DRAM writes of the broken sectors");
    foreach (bad[i]) begin
      int reads = line_reads.reads_of(fault_line[i]);
      rollbacks += rollbacks_of[i];
      pi_rollbacks += pi_rollbacks_of[i];
      fails += pi_fail_of[i];
      read_fails += twice_of[i] && !pi_fail_of[i];
      wide += spread[i] > 4;
      if (reads < 2)
        tb_log::error($sformatf("%s: the line with the fault was read %0d times, expected a refetch", bad[i].name(),
                                reads));
    end
    foreach (rules[i])
      if (rules[i].hits != rule_counts[i])
        tb_log::error($sformatf("read error at %h hit %0d times, expected %0d", rules[i].lo, rules[i].hits,
                                rule_counts[i]));
    foreach (pass_inject.owner[j])
      if (pass_inject.hits(j) != 1)
        tb_log::error($sformatf("fault %0d at %h on pass %0d took effect %0d times, expected once", j,
                                pass_inject.line_of[j], pass_inject.pass_of[j], pass_inject.hits(j)));
    foreach (passes_of[i])
      if (pass_inject.passes[i] < passes_of[i])
        tb_log::error($sformatf("sector first line %h read %0d times, expected %0d passes", pass_inject.trigger[i],
                                pass_inject.passes[i], passes_of[i]));
    check_data_done();
    if (heal.good.num() != 0) tb_log::error($sformatf("%0d corrupted data lines were never read", heal.good.num()));
    if (entry_heal.pending() != 0)
      tb_log::error($sformatf("%0d corrupted tuple lines were never read", entry_heal.pending()));
    tb_log::info($sformatf("%0d broken sectors, %0d of them over more than four page requests, %0d failing twice",
                           bad.size(), wide, fails + read_fails));
    tb_log::info($sformatf("%0d data lines and %0d tuple lines restored, %0d read errors injected", heal.healed,
                           entry_heal.healed, rules.size()));
    begin
      int early_count = 0;
      foreach (watch.early[i]) early_count += watch.early[i] >= 0;
      tb_log::info($sformatf("%0d of %0d broken sectors reached DRAM before they had passed their check", early_count,
                             watch.early.size()));
    end
    expect_events(`SMB_EVC_H2D_PI_ROLLBACK, pi_rollbacks);
    expect_events(`SMB_EVC_H2D_PI_FAIL, fails);
    expect_events(`SMB_EVC_H2D_ROLLBACK, rollbacks);
    expect_events(`SMB_EVC_H2D_FAIL, read_fails);
    report_statuses('{`SMB_ST_SUCCESS, `SMB_ST_GUARD_ERROR, `SMB_ST_APPTAG_ERROR, `SMB_ST_REFTAG_ERROR,
                      `SMB_ST_DATA_XFER_ERROR});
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
