// Copy protection information tests

// Destination check waiting one edge, so the DRAM agent has taken the responses of that edge
class tb_copy_dest_check;
  int tag;
  longint t_desc;
endclass

// Copy traffic at the back-end port and on the buffer DRAM, followed by tag and first SLBA
// without the Copy model
class tb_copy_trace;
  tb_env env;
  int max_print = 12;
  int printed;

  // Per tag, from the range descriptors and the source descriptor
  bit [63:0] first_slba[int];
  int total[int];
  int entry[int];
  int sector[int];
  bit verified[int];
  bit source_pending[int];
  bit dest_sent[int];
  int next_line[int];
  longint data_pos[int];
  longint line_end[int];
  tb_wr_rec writes[int][$];
  int line_writes[int][int];

  // Per Copy, by its first SLBA
  tb_copy_cmd by_first[bit [63:0]];
  bit ranges_seen[bit [63:0]];
  bit source_seen[bit [63:0]];
  bit dest_seen[bit [63:0]];
  longint last_io[bit [63:0]];
  longint t_source_cpl[bit [63:0]];
  longint t_dest[bit [63:0]];
  longint beats_at_source_cpl[bit [63:0]];
  longint beats_at_dest[bit [63:0]];

  // Totals
  longint verify_beats;
  int dest_checks;
  int slot_compares;
  int late_responses;
  int tuple_writes;
  longint least_wait = -1;
  tb_copy_dest_check pending[$];

  function new(tb_env env);
    this.env = env;
  endfunction

  function void fail(string msg);
    if (printed++ < max_print) tb_log::error(msg);
    else tb_log::errors++;
  endfunction

  function void expect_copy(tb_copy_cmd c);
    by_first[c.ranges[0].slba] = c;
  endfunction

  function bit [63:0] meta_slot(int tag);
    return 64'(env.be.meta_base) + (64'(tag) << `SMB_MSLOT_SHIFT);
  endfunction

  function bit [63:0] data_slot(int tag);
    return 64'(env.be.data_base) + (64'(tag) << `SMB_SLOT_SHIFT);
  endfunction

  function int tuple_lines(int tag);
    return (total[tag] * entry[tag] + 63) / 64;
  endfunction

  // Tag whose metadata slot holds the address, or -1
  function int meta_tag(bit [63:0] a);
    bit [63:0] base = 64'(env.be.meta_base);
    if (a < base || a >= base + (64'd1024 << `SMB_MSLOT_SHIFT)) return -1;
    return int'((a - base) >> `SMB_MSLOT_SHIFT);
  endfunction

  function int data_tag(bit [63:0] a);
    bit [63:0] base = 64'(env.be.data_base);
    if (a < base || a >= base + (64'd1024 << `SMB_SLOT_SHIFT)) return -1;
    return int'((a - base) >> `SMB_SLOT_SHIFT);
  endfunction

  function void note_io(int tag);
    if (first_slba.exists(tag)) last_io[first_slba[tag]] = env.ctl.cycle;
  endfunction

  function void desc(bit [127:0] d, longint now);
    int tag = d[`SMB_DESC_TAG];
    if (d[`SMB_DESC_TYPE] == `SMB_DT_RANGE) begin
      if (d[`SMB_DESC_RANGE_IDX] != 0) return;
      first_slba[tag] = d[`SMB_DESC_SLBA];
      ranges_seen[d[`SMB_DESC_SLBA]] = 1;
      total.delete(tag);
      dest_sent.delete(tag);
      writes[tag].delete();
      line_writes[tag].delete();
      return;
    end
    if (d[`SMB_DESC_TYPE] != `SMB_DT_CMD || d[`SMB_DESC_OPC] != `SMB_OPC_COPY || !first_slba.exists(tag)) return;
    if (d[`SMB_DESC_COPY_STEP] == 1'b0) begin
      total[tag] = int'(d[`SMB_DESC_NLB]) + 1;
      entry[tag] = d[`SMB_DESC_TUPLE16] ? 16 : 8;
      sector[tag] = d[`SMB_DESC_LBA4K] ? 4096 : 512;
      verified[tag] = d[`SMB_DESC_PITYPE] != 0 && d[`SMB_DESC_META];
      next_line[tag] = 0;
      data_pos[tag] = 0;
      line_end[tag] = 0;
      source_pending[tag] = 1;
      source_seen[first_slba[tag]] = 1;
    end else begin
      tb_copy_dest_check check = new();
      dest_sent[tag] = 1;
      dest_seen[first_slba[tag]] = 1;
      t_dest[first_slba[tag]] = now;
      beats_at_dest[first_slba[tag]] = verify_beats;
      check.tag = tag;
      check.t_desc = now;
      pending.push_back(check);
    end
  endfunction

  function void cpl(bit [95:0] w, longint now);
    int tag = w[`SMB_CPL_TAG];
    if (w[`SMB_CPL_QUIESCE] || !source_pending.exists(tag)) return;
    source_pending.delete(tag);
    t_source_cpl[first_slba[tag]] = now;
    beats_at_source_cpl[first_slba[tag]] = verify_beats;
  endfunction

  // Verify reads in sector order: one beat of a tuple line, then the data of its sectors
  function void dram_ar(tb_rd_req r);
    int tag = meta_tag(r.addr);
    if (tag >= 0) begin
      int line = int'((r.addr - meta_slot(tag)) >> 6);
      if (!total.exists(tag)) begin
        fail($sformatf("verify read at %h: tag %0d holds no Copy source", r.addr, tag));
      end else if (r.len != 1 || r.addr[5:0] != 0 || line >= tuple_lines(tag)) begin
        fail($sformatf("verify tuple read at %h of %0d beats: tag %0d has %0d tuple lines", r.addr, r.len, tag,
                       tuple_lines(tag)));
      end else begin
        int per_line = 64 / entry[tag];
        int last = (line + 1) * per_line;
        if (line != next_line[tag] || data_pos[tag] != line_end[tag])
          fail($sformatf("tag %0d: tuple line %0d read with line %0d due and the data read up to byte %0d of %0d",
                         tag, line, next_line[tag], data_pos[tag], line_end[tag]));
        if (last > total[tag]) last = total[tag];
        next_line[tag] = line + 1;
        data_pos[tag] = longint'(line * per_line) * sector[tag];
        line_end[tag] = longint'(last) * sector[tag];
      end
      note_io(tag);
      return;
    end
    tag = data_tag(r.addr);
    if (tag < 0) begin
      fail($sformatf("verify read at %h lies in no slot", r.addr));
    end else if (!total.exists(tag)) begin
      fail($sformatf("verify read at %h: tag %0d holds no Copy source", r.addr, tag));
    end else if (longint'(r.addr - data_slot(tag)) != data_pos[tag] ||
                 longint'(r.addr - data_slot(tag)) + 64 * r.len > line_end[tag]) begin
      fail($sformatf("tag %0d: verify data read at byte %0d of %0d beats, expected byte %0d within the sectors up to %0d",
                     tag, r.addr - data_slot(tag), r.len, data_pos[tag], line_end[tag]));
      data_pos[tag] = longint'(r.addr - data_slot(tag)) + 64 * r.len;
    end else begin
      data_pos[tag] += 64 * r.len;
    end
    if (tag >= 0) note_io(tag);
  endfunction

  // Tuple writes: one beat per line, strobes on the tuples present, once per line
  function void dram_write(tb_wr_rec w);
    int tag = meta_tag(w.addr);
    int line;
    int bytes;
    bit [63:0] expected;
    tuple_writes++;
    if (tag < 0 || !total.exists(tag)) begin
      fail($sformatf("tuple write at %h outside the metadata slot of a Copy", w.addr));
      return;
    end
    line = int'((w.addr - meta_slot(tag)) >> 6);
    if (dest_sent.exists(tag))
      fail($sformatf("tuple write at %h after the destination descriptor of tag %0d", w.addr, tag));
    if (w.len != 1 || w.addr[5:0] != 0 || line >= tuple_lines(tag)) begin
      fail($sformatf("tuple write at %h of %0d beats: tag %0d has %0d sectors of %0d-byte tuples", w.addr, w.len, tag,
                     total[tag], entry[tag]));
      return;
    end
    bytes = total[tag] * entry[tag] - 64 * line;
    expected = (bytes >= 64) ? '1 : (64'd1 << bytes) - 1;
    if (w.strb[0] != expected)
      fail($sformatf("tuple line %0d of tag %0d written with strobes %h, expected %h", line, tag, w.strb[0], expected));
    line_writes[tag][line] = line_writes[tag].exists(line) ? line_writes[tag][line] + 1 : 1;
    if (line_writes[tag][line] > 1) fail($sformatf("tuple line %0d of tag %0d written %0d times", line, tag,
                                                   line_writes[tag][line]));
    writes[tag].push_back(w);
  endfunction

  // At the destination descriptor: every tuple write answered, every line written once,
  // and tuple k at metadata offset k x tuple size
  function void dest_check(tb_copy_dest_check check);
    int tag = check.tag;
    bit [63:0] first = first_slba[tag];
    tb_copy_cmd c = by_first.exists(first) ? by_first[first] : null;
    int bad = 0;
    longint last_wlast = -1;
    dest_checks++;
    foreach (writes[tag][i]) begin
      tb_wr_rec w = writes[tag][i];
      if (w.t_wlast > last_wlast) last_wlast = w.t_wlast;
      if (w.b_done && w.t_b <= check.t_desc) continue;
      late_responses++;
      fail($sformatf("tag %0d: destination descriptor at cycle %0d before the response of tuple write %h%s", tag,
                     check.t_desc, w.addr, w.b_done ? $sformatf(" (taken at %0d)", w.t_b) : ""));
    end
    if (last_wlast >= 0 && (least_wait < 0 || check.t_desc - last_wlast < least_wait))
      least_wait = check.t_desc - last_wlast;
    if (!verified[tag] || c == null) return;
    for (int line = 0; line < tuple_lines(tag); line++)
      if (!line_writes[tag].exists(line))
        fail($sformatf("%s: tuple line %0d of tag %0d not written before the destination descriptor", c.name(), line,
                       tag));
    if (c.dest_tuples.size() != total[tag]) begin
      fail($sformatf("%s: the model predicts %0d destination tuples for %0d sectors", c.name(), c.dest_tuples.size(),
                     total[tag]));
      return;
    end
    for (int k = 0; k < total[tag]; k++) begin
      bit [127:0] got = env.be.read_entry(meta_slot(tag) + 64'(k * entry[tag]), entry[tag]);
      bit [127:0] expected = c.dest_tuples[k];
      if (entry[tag] == 8) expected[127:64] = '0;
      slot_compares++;
      if (got != expected && bad++ < 3)
        fail($sformatf("%s: tuple %0d at metadata offset %0d is %h, expected %h", c.name(), k, k * entry[tag], got,
                       expected));
    end
  endfunction

  task run();
    forever begin
      @(posedge env.ctl.clk);
      while (pending.size() != 0 && pending[0].t_desc < env.ctl.cycle) dest_check(pending.pop_front());
    end
  endtask
endclass

class tb_copy_trace_be extends tb_be_observer;
  tb_copy_trace trace;

  virtual function void on_desc(bit [127:0] desc, longint now);
    trace.desc(desc, now);
  endfunction

  virtual function void on_cpl(bit [95:0] cpl, longint now);
    trace.cpl(cpl, now);
  endfunction
endclass

class tb_copy_trace_dram extends tb_axi_observer;
  tb_copy_trace trace;

  virtual function void on_ar(string name, tb_rd_req r);
    if (name == "dram" && r.id == `SMB_DID_COPY_READ) trace.dram_ar(r);
  endfunction

  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    if (name != "dram" || r.id != `SMB_DID_COPY_READ) return;
    trace.verify_beats++;
    trace.note_io(trace.meta_tag(r.addr) >= 0 ? trace.meta_tag(r.addr) : trace.data_tag(r.addr));
  endfunction

  virtual function void on_write(string name, tb_wr_rec w);
    if (name == "dram" && w.id == `SMB_DID_COPY_WRITE) trace.dram_write(w);
  endfunction

  virtual function void on_bresp(string name, tb_wr_rec w);
    if (name == "dram" && w.id == `SMB_DID_COPY_WRITE) trace.note_io(trace.meta_tag(w.addr));
  endfunction
endclass

// Common set-up, builders and checks of the Copy protection information tests
class tb_copy_pi_test extends tb_copy_test;
  int pif;
  int other_pif;
  bit [63:0] next_lba = 64'd1 << 44;
  int built;
  int depth = 4;
  int model_cases;
  int statuses[bit [10:0]];
  tb_copy_cmd sent[$];
  int expected_step[$];
  tb_copy_trace trace;

  localparam bit [63:0] BIG = 64'hFFFF_FFFF_FFFF_0000;

  // Tuple fault kinds, in the order of the table of checks
  localparam int GUARD = 0;
  localparam int APP = 1;
  localparam int REF = 2;
  localparam int STAG = 3;

  function new(tb_env env);
    tb_copy_trace_be be_watch;
    tb_copy_trace_dram dram_watch;
    super.new(env);
    watchdog = 8_000_000;
    be_watch = new();
    dram_watch = new();
    if (copy == null) copy = new(env);
    if (!$value$plusargs("PIF=%d", pif)) pif = 2;
    other_pif = (pif == 0) ? 2 : 0;
    trace = new(env);
    be_watch.trace = trace;
    dram_watch.trace = trace;
    env.be.observers.push_back(be_watch);
    env.dram.observers.push_back(dram_watch);
  endfunction

  function tb_ns_cfg ns_of(tb_copy_cmd c);
    return env.be.ns[c.nsid-1];
  endfunction

  // STS with a reference tag of 8 to 40 bits, or of 8 to 12 bits when narrow
  function int pick_sts(int format, bit narrow);
    int field = tb_pi::field_width(format);
    int low = narrow ? field - 12 : field - 40;
    int high = field - 8;
    if (low < tb_pi::sts_min(format)) low = tb_pi::sts_min(format);
    if (low < 1) low = 1;
    if (high > tb_pi::sts_max(format)) high = tb_pi::sts_max(format);
    if (low > high) low = high;
    return tb_urand_range(low, high);
  endfunction

  // Reset, namespaces, Copy limits and bring-up
  task pi_setup(int queues = 2);
    env.hw_reset();
    configure_namespaces();
    for (int n = 0; n < 16; n++) begin
      env.be.ns[n].copy_mssrl = 256;
      env.be.ns[n].copy_msrc = 255;
      env.be.ns[n].copy_mcl = 256;
    end
    env.bringup(0, 4);
    env.create_io_queues(queues, 64, 64, 4);
    copy.set_ctrl(TB_COPY_ALL);
    for (int nsid = 1; nsid <= 16; nsid++) if (env.be.ns[nsid-1].valid) copy.set_limits(nsid, 256, 255, 256);
    for (int n = 0; n < 16; n++)
      if (env.be.ns[n].valid) tb_log::info($sformatf("namespace %0d: %s", n + 1, env.be.ns[n].describe()));
    fork
      trace.run();
    join_none
  endtask

  // Namespaces 1 to 6 hold types 1 to 3 on 512-byte and 4 KiB LBAs in the format under
  // test, 7 is type 1 with STS 0 where the format allows it, 8 is type 1 in the other
  // format family, and 9 is plain with 8-byte metadata
  virtual function void configure_namespaces();
    for (int i = 0; i < 6; i++)
      copy.data.set_namespace(i + 1, i % 2, 1 + $urandom % 2, 1 + i / 2, pif, pick_sts(pif, i == 2), BIG);
    copy.data.set_namespace(7, 0, 1, 1, pif, tb_pi::sts_min(pif), BIG);
    copy.data.set_namespace(8, 0, 2, 1, other_pif, pick_sts(other_pif, 0), BIG);
    copy.data.set_namespace(9, 0, 1, 0, 0, 0, BIG);
  endfunction

  function bit [63:0] take_lbas(longint count);
    bit [63:0] a = next_lba;
    next_lba += 64'(count) + 64'(tb_urand_range(16, 80));
    return a;
  endfunction

  // Distance between congruent ranges: a multiple of 2^w, and clear of the LBAs handed out
  function bit [63:0] stride(tb_ns_cfg n);
    return (n.ref_width() > 36 && n.ref_width() < 64) ? (64'd1 << n.ref_width()) : (64'd1 << 36);
  endfunction

  function int max_nlb(int nsid);
    return env.be.ns[nsid-1].lba4k ? 6 : 40;
  endfunction

  // Range lengths whose sum stays within MCL
  function void lengths(int nsid, int ranges, output int nlbs[$]);
    int most = (env.be.ns[nsid-1].lba4k ? 32 : 256) / ranges - 1;
    if (most > max_nlb(nsid)) most = max_nlb(nsid);
    nlbs.delete();
    for (int r = 0; r < ranges; r++) nlbs.push_back(tb_urand_range(0, most));
  endfunction

  // Split a number of sectors over ranges of at least one sector each
  function void split(int sectors, int ranges, output int nlbs[$]);
    int left = sectors;
    nlbs.delete();
    for (int r = 0; r < ranges; r++) begin
      int size = (r == ranges - 1) ? left : tb_urand_range(1, left - (ranges - 1 - r));
      nlbs.push_back(size - 1);
      left -= size;
    end
  endfunction

  function int prefix(tb_copy_cmd c, int range);
    int k = 0;
    for (int r = 0; r < range; r++) k += c.ranges[r].sectors();
    return k;
  endfunction

  // Source LBA, range and sector within the range of Copy sector k
  function bit [63:0] source_lba(tb_copy_cmd c, int k, output int range, output int j);
    int left = k;
    foreach (c.ranges[r]) begin
      if (left < c.ranges[r].sectors()) begin
        range = r;
        j = left;
        return c.ranges[r].slba + 64'(left);
      end
      left -= c.ranges[r].sectors();
    end
    range = -1;
    j = -1;
    return '1;
  endfunction

  // Rewrite the reference tag of a stored tuple, keeping its other fields
  function void store_ref(int nsidx, bit [63:0] lba, bit [63:0] ref_tag);
    tb_ns_cfg n = env.be.ns[nsidx];
    bit [127:0] t = env.be.media_entry(nsidx, lba);
    bit [79:0] field = tb_pi::field_of(n.pif, t);
    field = tb_pi::compose(n.pif, n.sts, tb_pi::stag_of(n.pif, n.sts, field), ref_tag);
    env.be.set_media_entry(nsidx, lba, tb_pi::pack(n.pif, tb_pi::guard_of(n.pif, t), tb_pi::app_of(n.pif, t), field));
  endfunction

  function bit [63:0] ilbrt_of(tb_copy_cmd c);
    tb_ns_cfg n = ns_of(c);
    return tb_pi::ref_of(n.pif, n.sts, env.ref_model.init_field(c));
  endfunction

  function bit [63:0] lbst_of(tb_copy_cmd c);
    tb_ns_cfg n = ns_of(c);
    return tb_pi::stag_of(n.pif, n.sts, env.ref_model.init_field(c));
  endfunction

  function void set_ilbrt(tb_copy_cmd c, bit [63:0] ilbrt);
    env.ref_model.set_pi_field(c, lbst_of(c), ilbrt);
  endfunction

  function void set_lbst(tb_copy_cmd c, bit [63:0] lbst);
    env.ref_model.set_pi_field(c, lbst, ilbrt_of(c));
  endfunction

  function bit [63:0] eilbrt_of(tb_copy_cmd c, int range);
    tb_ns_cfg n = ns_of(c);
    return tb_pi::ref_of(n.pif, n.sts, c.ranges[range].srt);
  endfunction

  function void set_eilbrt(tb_copy_cmd c, int range, bit [63:0] eilbrt);
    tb_ns_cfg n = ns_of(c);
    bit [63:0] stag = tb_pi::stag_of(n.pif, n.sts, c.ranges[range].srt);
    c.ranges[range].srt = tb_pi::compose(n.pif, n.sts, stag, eilbrt);
  endfunction

  // Fields under which every stored tuple passes both sets of checks. Stored tuples hold
  // application tag 0 and the namespace's storage tag, and their reference tags are
  // rewritten to count from each range's EILBRT.
  function void clean_fields(tb_copy_cmd c);
    tb_ns_cfg n = ns_of(c);
    bit keep = !c.prinfow[3];
    bit [63:0] ilbrt;
    int k = 0;
    c.elbatm = 16'($urandom);
    c.elbat = keep ? 16'($urandom) & ~c.elbatm : 16'($urandom);
    if (n.pitype == 0) return;
    ilbrt = (n.pitype == 1 && c.prinfow[`SMB_PRCHK_REF]) ? c.sdlba : {$urandom, $urandom};
    env.ref_model.set_pi_field(c, keep ? n.stag : {$urandom, $urandom}, ilbrt);
    foreach (c.ranges[r]) begin
      tb_copy_range g = c.ranges[r];
      bit [63:0] eilbrt;
      g.elbatm = 16'($urandom);
      g.elbat = 16'($urandom) & ~g.elbatm;
      if (keep && n.pitype != 3 && c.prinfow[`SMB_PRCHK_REF]) eilbrt = ilbrt + 64'(k);
      else if (n.pitype == 1 && c.prinfor[`SMB_PRCHK_REF]) eilbrt = g.slba;
      else eilbrt = {$urandom, $urandom};
      g.srt = tb_pi::compose(n.pif, n.sts, n.stag, eilbrt);
      if (n.pitype != 3)
        for (int j = 0; j < g.sectors(); j++) store_ref(c.nsid - 1, g.slba + 64'(j), eilbrt + 64'(j));
      k += g.sectors();
    end
  endfunction

  // Copy with passing fields. A type 1 Copy that keeps its tuples and checks reference tags
  // on both sides can pass only when each source LBA equals its destination LBA modulo
  // 2^w, so its ranges are then placed that way.
  function tb_copy_cmd build(int nsid, int nlbs[$], bit [3:0] prinfor, bit [3:0] prinfow, bit stcr = 0, bit stcw = 0,
                             bit congruent = 0);
    tb_ns_cfg n = env.be.ns[nsid-1];
    tb_copy_cmd c = copy.new_copy(1 + built % 2, nsid);
    int total = 0;
    int k = 0;
    built++;
    foreach (nlbs[r]) total += nlbs[r] + 1;
    if (n.pitype == 1 && !prinfow[3] && prinfor[`SMB_PRCHK_REF] && prinfow[`SMB_PRCHK_REF]) congruent = 1;
    c.desfmt = (n.pitype != 0 && n.pif != 0) ? `SMB_DESFMT_1 : `SMB_DESFMT_0;
    c.prinfor = prinfor;
    c.prinfow = prinfow;
    c.stcr = stcr;
    c.stcw = stcw;
    c.sdlba = take_lbas(total);
    foreach (nlbs[r]) begin
      bit [63:0] slba = congruent ? c.sdlba + 64'(k) + 64'(r + 1) * stride(n) : take_lbas(nlbs[r] + 1);
      void'(copy.add_range(c, nlbs[r], slba));
      k += nlbs[r] + 1;
    end
    copy.set_dest(c, c.sdlba);
    c.desfmt = (n.pitype != 0 && n.pif != 0) ? `SMB_DESFMT_1 : `SMB_DESFMT_0;
    c.prinfor = prinfor;
    c.prinfow = prinfow;
    c.stcr = stcr;
    c.stcw = stcw;
    clean_fields(c);
    return c;
  endfunction

  // Break one field of the stored tuple of Copy sector k
  function void plant(tb_copy_cmd c, int k, int kind);
    tb_ns_cfg n = ns_of(c);
    int range;
    int j;
    bit [63:0] lba = source_lba(c, k, range, j);
    env.be.set_media_entry(c.nsid - 1, lba, env.be.media_entry(c.nsid - 1, lba) ^ tb_pi::flip(n.pif, n.sts, kind));
  endfunction

  // Stored tuple of sector k with application tag FFFFh, the field all ones or kept, and
  // a broken guard and reference tag
  function void plant_escape(tb_copy_cmd c, int k, bit all_ones, bit bad_guard = 1);
    tb_ns_cfg n = ns_of(c);
    int range;
    int j;
    bit [63:0] lba = source_lba(c, k, range, j);
    bit [127:0] t = env.be.media_entry(c.nsid - 1, lba);
    bit [79:0] field = all_ones ? tb_pi::field_ones(n.pif) : tb_pi::field_of(n.pif, t) ^ 80'd1;
    bit [63:0] guard = tb_pi::guard_of(n.pif, t) ^ (bad_guard ? 64'h0F0F : 64'h0);
    env.be.set_media_entry(c.nsid - 1, lba, tb_pi::pack(n.pif, guard, 16'hFFFF, field));
  endfunction

  // Make the application tag fault (bits 12 and 0) visible to the source checks of a range
  function void expose_app(tb_copy_cmd c, int k, bit visible);
    int range;
    int j;
    void'(source_lba(c, k, range, j));
    if (visible) c.ranges[range].elbatm |= 16'h1001;
    else c.ranges[range].elbatm &= ~16'h1001;
    c.ranges[range].elbat &= ~16'h1001;
  endfunction

  function bit [10:0] kind_status(int kind);
    case (kind)
      GUARD: return `SMB_ST_GUARD_ERROR;
      APP: return `SMB_ST_APPTAG_ERROR;
      REF: return `SMB_ST_REFTAG_ERROR;
      default: return `SMB_ST_STORTAG_ERROR;
    endcase
  endfunction

  function string kind_name(int kind);
    case (kind)
      GUARD: return "guard";
      APP: return "application tag";
      REF: return "reference tag";
      default: return "storage tag";
    endcase
  endfunction

  // PRCHK bit that checks a fault kind
  function bit [2:0] kind_bit(int kind);
    case (kind)
      GUARD: return 3'b100;
      APP: return 3'b010;
      REF: return 3'b001;
      default: return 3'b000;
    endcase
  endfunction

  // Lay the entries out, predict, compare the prediction with the case, and submit
  task send(tb_copy_cmd c, bit [10:0] expected, int step, int index, string what);
    if (tb_chance(25)) copy.lay_sgl(c, tb_urand_range(1, 8), tb_urand_range(1, 4));
    else copy.lay_prp(c, 4 * tb_urand_range(0, 1023), tb_chance(10));
    copy.write_entries(c);
    c.shape = what;
    copy.predict(c);
    if (c.exp_status.size() != 1 || c.exp_status[0] != expected || c.fail_step != step ||
        (index >= 0 && c.fail_index != index)) begin
      model_cases++;
      tb_log::error($sformatf("%s (%s): the model predicts %s at the %s step, index %0d; the case expects %03h at the %s step, index %0d",
                              c.name(), what, c.exp_text(), tb_copy_step_name(c.fail_step), c.fail_index, expected,
                              tb_copy_step_name(step), index));
    end
    tb_log::debug(c.describe());
    trace.expect_copy(c);
    while (copy.open.size() >= depth) env.drv.wait_cycles(16);
    copy.submit(c);
    sent.push_back(c);
    expected_step.push_back(step);
    statuses[expected] = statuses.exists(expected) ? statuses[expected] + 1 : 1;
  endtask

  // Each Copy went as far at the port as its case says
  function void check_reach();
    int wrong = 0;
    foreach (sent[i]) begin
      tb_copy_cmd c = sent[i];
      bit [63:0] first = c.ranges[0].slba;
      string seen = $sformatf("ranges %0d, source %0d, destination %0d", trace.ranges_seen.exists(first),
                              trace.source_seen.exists(first), trace.dest_seen.exists(first));
      bit ok;
      case (expected_step[i])
        TB_COPY_ADMISSION, TB_COPY_LIST: ok = !trace.ranges_seen.exists(first);
        TB_COPY_VERIFY: ok = trace.source_seen.exists(first) && !trace.dest_seen.exists(first);
        default: ok = trace.dest_seen.exists(first);
      endcase
      if (!ok && wrong++ < 10)
        tb_log::error($sformatf("%s (%s): expected to end at the %s step, but the port saw %s", c.name(), c.shape,
                                tb_copy_step_name(expected_step[i]), seen));
    end
  endfunction

  task finish_pi(bit [10:0] wanted[$]);
    env.drain(2_000_000);
    copy.final_check();
    check_reach();
    foreach (statuses[st]) tb_log::info($sformatf("status %03h: %0d Copies", st, statuses[st]));
    foreach (wanted[k])
      if (!statuses.exists(wanted[k])) tb_log::error($sformatf("no Copy was built to end with status %03h", wanted[k]));
    tb_log::info($sformatf("%0d Copies, %0d destination checks, %0d tuples compared in the slots, %0d tuple writes",
                           sent.size(), trace.dest_checks, trace.slot_compares, trace.tuple_writes));
    if (model_cases != 0) tb_log::error($sformatf("%0d cases where the model disagrees with the case", model_cases));
  endtask
endclass

// Every format, PI type, PRACT, PRCHK, storage tag check, escape and mismatch of a Copy
class test_copy_pi extends tb_copy_pi_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  function string fields(tb_copy_cmd c);
    return $sformatf("PRINFOR %04b PRINFOW %04b STCR %0d STCW %0d", c.prinfor, c.prinfow, c.stcr, c.stcw);
  endfunction

  task clean_matrix();
    int nlbs[$];
    tb_log::info("clean Copies: types 1 to 3, both LBA sizes, PRACT set and clear, every PRCHK value");
    for (int nsid = 1; nsid <= 6; nsid++) begin
      tb_ns_cfg n = env.be.ns[nsid-1];
      for (int pract = 0; pract < 2; pract++)
        for (int v = 0; v < 8; v++) begin
          bit [2:0] prchkw = 3'((v + nsid + pract) % 8);
          tb_copy_cmd c;
          lengths(nsid, tb_urand_range(1, 4), nlbs);
          c = build(nsid, nlbs, {1'(pract), 3'(v)}, {1'(pract), prchkw}, n.sts != 0 && tb_chance(50),
                    n.sts != 0 && tb_chance(50));
          send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, $sformatf("clean, type %0d, %s", n.pitype, fields(c)));
        end
      tb_log::info($sformatf("namespace %0d: 16 clean Copies submitted", nsid));
    end

    // Other format family, and a plain namespace that ignores every protection field
    for (int i = 0; i < 4; i++) begin
      tb_copy_cmd c;
      lengths(8, tb_urand_range(1, 5), nlbs);
      c = build(8, nlbs, {1'(i % 2), 3'($urandom)}, {1'(i % 2), 3'($urandom)}, tb_chance(50), tb_chance(50));
      send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, $sformatf("clean, %s, %s", tb_pi::name(other_pif), fields(c)));
    end
    for (int i = 0; i < 2; i++) begin
      tb_copy_cmd c;
      lengths(9, tb_urand_range(1, 5), nlbs);
      c = build(9, nlbs, 4'($urandom), 4'($urandom), 1, 1);
      c.prinfow[3] = !c.prinfor[3];
      send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, $sformatf("plain namespace, %s ignored", fields(c)));
    end
  endtask

  task admission_rules();
    int nlbs[$];
    int type1[2] = '{1, 8};
    tb_copy_cmd c;
    tb_log::info("admission: PRACT of PRINFOR and PRINFOW differing, STCR and STCW with STS 0, ILBRT against SDLBA");
    for (int nsid = 1; nsid <= 6; nsid++) begin
      bit pract = nsid % 2;
      lengths(nsid, 2, nlbs);
      c = build(nsid, nlbs, {pract, 3'($urandom)}, {!pract, 3'($urandom)});
      send(c, `SMB_ST_INVALID_FIELD, TB_COPY_ADMISSION, -1, $sformatf("PRACT differs, %s", fields(c)));
    end

    // PRACT differing comes before the STS and ILBRT rows
    lengths(7, 2, nlbs);
    c = build(7, nlbs, 4'b1001, 4'b0001, 1, 1);
    set_ilbrt(c, c.sdlba ^ 64'd1);
    send(c, `SMB_ST_INVALID_FIELD, TB_COPY_ADMISSION, -1, $sformatf("PRACT differs with STCR, STCW and a bad ILBRT, STS %0d",
                                                                  env.be.ns[6].sts));

    if (env.be.ns[6].sts == 0) begin
      bit [1:0] stc[3] = '{2'b10, 2'b01, 2'b11};
      foreach (stc[i])
        for (int pract = 0; pract < 2; pract++) begin
          lengths(7, 2, nlbs);
          c = build(7, nlbs, {1'(pract), 3'($urandom)}, {1'(pract), 3'($urandom)}, stc[i][1], stc[i][0]);
          send(c, `SMB_ST_INVALID_PI, TB_COPY_ADMISSION, -1, $sformatf("STS 0, %s", fields(c)));
        end
      lengths(7, 2, nlbs);
      c = build(7, nlbs, 4'b1111, 4'b1111, 0, 0);
      send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, "STS 0 without STCR and STCW");
    end else begin
      tb_log::info($sformatf("%s allows no STS of 0, so STCR and STCW with STS 0 are not built", tb_pi::name(pif)));
    end
    for (int nsid = 1; nsid <= 6; nsid++) begin
      if (env.be.ns[nsid-1].sts == 0) continue;
      lengths(nsid, 2, nlbs);
      c = build(nsid, nlbs, {1'(nsid % 2), 3'($urandom)}, {1'(nsid % 2), 3'($urandom)}, 1, 1);
      send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, $sformatf("STS %0d, %s", env.be.ns[nsid-1].sts, fields(c)));
    end

    // Plain namespace ignores the rows
    lengths(9, 2, nlbs);
    c = build(9, nlbs, 4'b1001, 4'b0001, 1, 1);
    set_ilbrt(c, c.sdlba ^ 64'd1);
    send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, "plain namespace, PRACT differs");

    // ILBRT against SDLBA on type 1 in both format families
    foreach (type1[i]) begin
      int nsid = type1[i];
      tb_ns_cfg n = env.be.ns[nsid-1];
      bit [63:0] off[2] = '{64'd1, 64'd1 << (n.ref_width() - 1)};
      foreach (off[m]) begin
        for (int pract = 0; pract < 2; pract++) begin
          lengths(nsid, 3, nlbs);
          c = build(nsid, nlbs, {1'(pract), 3'($urandom)}, {1'(pract), 3'($urandom) | 3'b001});
          set_ilbrt(c, c.sdlba ^ off[m]);
          send(c, `SMB_ST_INVALID_PI, TB_COPY_ADMISSION, -1, $sformatf("%s, ILBRT off SDLBA by %h, %s",
                                                                     tb_pi::name(n.pif), off[m], fields(c)));
        end
        lengths(nsid, 3, nlbs);
        c = build(nsid, nlbs, {1'b1, 3'($urandom)}, {1'b1, 3'($urandom) & 3'b110});
        set_ilbrt(c, c.sdlba ^ off[m]);
        send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, $sformatf("%s, ILBRT off SDLBA by %h without the check, %s",
                                                            tb_pi::name(n.pif), off[m], fields(c)));
      end
    end
    lengths(3, 3, nlbs);
    c = build(3, nlbs, 4'b1111, 4'b1111);
    set_ilbrt(c, c.sdlba ^ 64'd1);
    send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, "type 2, ILBRT off SDLBA");
  endtask

  // EILBRT off SLBA in the first, a middle and the last range, in both format families
  task list_rule();
    int nlbs[$];
    int nsids[3] = '{1, 2, 8};
    int positions[3] = '{0, 2, 4};
    tb_copy_cmd c;
    tb_log::info("list step: type 1 EILBRT against SLBA per range, and its place among the entry checks");
    foreach (nsids[i]) begin
      tb_ns_cfg n = env.be.ns[nsids[i]-1];
      foreach (positions[p])
        for (int m = 0; m < 2; m++) begin
          bit [63:0] off = m ? 64'd1 << (n.ref_width() - 1) : 64'd1;
          lengths(nsids[i], 5, nlbs);
          c = build(nsids[i], nlbs, {1'(m), 3'($urandom) | 3'b001}, {1'(m), 3'($urandom)});
          set_eilbrt(c, positions[p], eilbrt_of(c, positions[p]) ^ off);
          send(c, `SMB_ST_INVALID_PI, TB_COPY_LIST, positions[p], $sformatf("format %0d, %s, EILBRT of range %0d off by %h",
                                                                          c.desfmt, tb_pi::name(n.pif), positions[p], off));

          // Same entry without the check
          lengths(nsids[i], 5, nlbs);
          c = build(nsids[i], nlbs, {1'(m), 3'($urandom) & 3'b110}, {1'(m), 3'($urandom)});
          set_eilbrt(c, positions[p], eilbrt_of(c, positions[p]) ^ off);
          send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, $sformatf("format %0d, EILBRT of range %0d off without PRCHK [0]",
                                                              c.desfmt, positions[p]));
        end
    end

    // Bad EILBRT in the entry whose sum passes MCL: the EILBRT row comes first
    nlbs = '{60, 60, 60, 100};
    c = build(1, nlbs, 4'b1001, 4'b1000);
    set_eilbrt(c, 3, eilbrt_of(c, 3) ^ 64'd1);
    send(c, `SMB_ST_INVALID_PI, TB_COPY_LIST, 3, "bad EILBRT in the entry that passes MCL");

    // An earlier entry past MCL comes first
    nlbs = '{100, 200, 5, 5};
    c = build(1, nlbs, 4'b1001, 4'b1000);
    set_eilbrt(c, 3, eilbrt_of(c, 3) ^ 64'd1);
    send(c, `SMB_ST_CMD_SIZE_LIMIT, TB_COPY_LIST, 1, "entry 1 past MCL before a bad EILBRT in entry 3");

    // LBA range before and after a bad EILBRT
    nlbs = '{3, 3, 3, 3, 5};
    c = build(1, nlbs, 4'b1001, 4'b1000);
    set_eilbrt(c, 2, eilbrt_of(c, 2) ^ 64'd1);
    c.ranges[4].slba = BIG - 2;
    send(c, `SMB_ST_INVALID_PI, TB_COPY_LIST, 2, "bad EILBRT in entry 2 before entry 4 out of range");
    c = build(1, nlbs, 4'b1001, 4'b1000);
    set_eilbrt(c, 3, eilbrt_of(c, 3) ^ 64'd1);
    c.ranges[1].slba = BIG - 2;
    send(c, `SMB_ST_LBA_RANGE, TB_COPY_LIST, 1, "entry 1 out of range before a bad EILBRT in entry 3");

    // Types 2 and 3 have no list rule: type 2 fails the source check, type 3 passes
    lengths(3, 4, nlbs);
    c = build(3, nlbs, 4'b1001, 4'b1000);
    set_eilbrt(c, 2, eilbrt_of(c, 2) ^ 64'd1);
    send(c, `SMB_ST_REFTAG_ERROR, TB_COPY_VERIFY, prefix(c, 2), "type 2, EILBRT of range 2 off");
    lengths(5, 4, nlbs);
    c = build(5, nlbs, 4'b1111, 4'b1000);
    set_eilbrt(c, 2, eilbrt_of(c, 2) ^ 64'd1);
    send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, "type 3, EILBRT of range 2 off");
  endtask

  // A tuple on the media broken in one field, found by the source checks
  task source_faults();
    int nlbs[$];
    int where = 0;
    tb_log::info("source checks: each mismatch kind planted on the media, and with its check off");
    for (int nsid = 1; nsid <= 6; nsid++) begin
      tb_ns_cfg n = env.be.ns[nsid-1];
      for (int kind = GUARD; kind <= STAG; kind++) begin
        for (int enabled = 0; enabled < 2; enabled++) begin
          bit pract = tb_chance(50);
          bit [2:0] prchkr = enabled ? 3'($urandom) | kind_bit(kind) : 3'($urandom) & ~kind_bit(kind);
          bit [2:0] prchkw = (enabled || pract) ? 3'($urandom) : 3'($urandom) & ~kind_bit(kind);
          bit stcr = (kind == STAG) ? enabled : n.sts != 0 && tb_chance(50);
          bit stcw = (kind == STAG && !enabled && !pract) ? 0 : n.sts != 0 && tb_chance(50);
          bit found = enabled && !(kind == REF && n.pitype == 3);
          tb_copy_cmd c;
          int k;
          if (kind == STAG && n.sts == 0) continue;
          lengths(nsid, tb_urand_range(2, 5), nlbs);
          c = build(nsid, nlbs, {pract, prchkr}, {pract, prchkw}, stcr, stcw);
          k = (where % 3 == 0) ? 0 : (where % 3 == 1) ? c.sectors_total() - 1 : tb_urand_range(0, c.sectors_total() - 1);
          where++;
          if (kind == APP) begin
            expose_app(c, k, 1);
            if (!enabled && !pract) c.elbatm &= ~16'h1001;
          end
          plant(c, k, kind);
          send(c, found ? kind_status(kind) : `SMB_ST_SUCCESS, found ? TB_COPY_VERIFY : TB_COPY_DONE, found ? k : -1,
               $sformatf("type %0d, %s fault in sector %0d of %0d, %s", n.pitype, kind_name(kind), k, c.sectors_total(),
                         fields(c)));
        end
      end
      tb_log::info($sformatf("namespace %0d: source faults submitted", nsid));
    end
  endtask

  // PRACT clear: a fault the source checks do not look at, found in the kept tuple
  task destination_faults();
    int nlbs[$];
    tb_copy_cmd c;
    tb_log::info("destination checks with PRACT clear: each mismatch kind, and the SQE fields themselves");
    for (int nsid = 1; nsid <= 6; nsid++) begin
      tb_ns_cfg n = env.be.ns[nsid-1];
      for (int kind = GUARD; kind <= STAG; kind++) begin
        bit [2:0] prchkr = 3'($urandom) & ~kind_bit(kind);
        bit masked = kind == APP && tb_chance(50);
        bit found = !(kind == REF && n.pitype == 3);
        int k;
        if (kind == STAG && n.sts == 0) continue;

        // Keep the application tag check on the source where the mask hides the fault
        if (masked) prchkr |= 3'b010;
        lengths(nsid, tb_urand_range(2, 5), nlbs);
        c = build(nsid, nlbs, {1'b0, prchkr}, {1'b0, 3'($urandom) | kind_bit(kind)}, 1'b0, kind == STAG);
        k = tb_urand_range(0, c.sectors_total() - 1);
        if (kind == APP) begin
          expose_app(c, k, 0);
          c.elbatm |= 16'h1001;
          c.elbat &= ~16'h1001;
        end
        plant(c, k, kind);
        send(c, found ? kind_status(kind) : `SMB_ST_SUCCESS, found ? TB_COPY_VERIFY : TB_COPY_DONE, found ? k : -1,
             $sformatf("type %0d, kept %s fault in sector %0d of %0d%s, %s", n.pitype, kind_name(kind), k,
                       c.sectors_total(), masked ? " masked by ELBATM" : "", fields(c)));

        // Same fault with the destination check off too: the broken tuple is copied as it is
        lengths(nsid, tb_urand_range(2, 5), nlbs);
        c = build(nsid, nlbs, {1'b0, prchkr & ~kind_bit(kind)}, {1'b0, 3'($urandom) & ~kind_bit(kind)}, 1'b0, 1'b0);
        k = tb_urand_range(0, c.sectors_total() - 1);
        if (kind == APP) begin
          expose_app(c, k, 0);
          c.elbatm &= ~16'h1001;
        end
        plant(c, k, kind);
        send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, $sformatf("type %0d, kept %s fault unchecked, %s", n.pitype,
                                                             kind_name(kind), fields(c)));
      end
    end

    // ILBRT one past the kept reference tags
    lengths(4, 3, nlbs);
    c = build(4, nlbs, 4'b0001, 4'b0001);
    set_ilbrt(c, ilbrt_of(c) + 64'd1);
    send(c, `SMB_ST_REFTAG_ERROR, TB_COPY_VERIFY, 0, "type 2, ILBRT one past the kept tags");

    // LBAT against the kept application tag 0, with LBATM covering bit 0 or not
    lengths(1, 3, nlbs);
    c = build(1, nlbs, 4'b0000, 4'b0010);
    c.elbat = 16'h0001;
    c.elbatm = 16'hFFFF;
    send(c, `SMB_ST_APPTAG_ERROR, TB_COPY_VERIFY, 0, "LBAT 0001h against application tag 0");
    lengths(1, 3, nlbs);
    c = build(1, nlbs, 4'b0000, 4'b0010);
    c.elbat = 16'h0001;
    c.elbatm = 16'hFFFE;
    send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, "LBAT 0001h with LBATM FFFEh");

    // LBST against the kept storage tag
    for (int nsid = 1; nsid <= 2; nsid++) begin
      if (env.be.ns[nsid-1].sts == 0) continue;
      lengths(nsid, 3, nlbs);
      c = build(nsid, nlbs, 4'b0000, 4'b0000, 1'b0, 1'b1);
      set_lbst(c, lbst_of(c) ^ 64'd1);
      send(c, `SMB_ST_STORTAG_ERROR, TB_COPY_VERIFY, 0, "LBST off the kept storage tag");
    end
  endtask

  // First failing sector decides, and the source checks of a sector come first
  task order_cases();
    int nlbs[$];
    int nsids[4] = '{1, 2, 3, 4};
    tb_log::info("order: the first failing sector decides, source checks before destination checks");
    foreach (nsids[i]) begin
      int nsid = nsids[i];
      tb_ns_cfg n = env.be.ns[nsid-1];
      bit pract = tb_chance(50);
      tb_copy_cmd c;
      int k1;
      int k2;

      // Destination guard in an earlier sector than a source application tag
      lengths(nsid, 3, nlbs);
      nlbs[0] += 2;
      c = build(nsid, nlbs, 4'b0010, 4'b0100);
      k1 = tb_urand_range(0, c.sectors_total() - 2);
      k2 = tb_urand_range(k1 + 1, c.sectors_total() - 1);
      plant(c, k1, GUARD);
      expose_app(c, k2, 1);
      plant(c, k2, APP);
      send(c, `SMB_ST_GUARD_ERROR, TB_COPY_VERIFY, k1, $sformatf("kept guard bad in sector %0d, source tag in %0d", k1, k2));

      // Source application tag in an earlier sector than a destination guard
      lengths(nsid, 3, nlbs);
      nlbs[0] += 2;
      c = build(nsid, nlbs, 4'b0010, 4'b0100);
      k1 = tb_urand_range(0, c.sectors_total() - 2);
      k2 = tb_urand_range(k1 + 1, c.sectors_total() - 1);
      expose_app(c, k1, 1);
      plant(c, k1, APP);
      plant(c, k2, GUARD);
      send(c, `SMB_ST_APPTAG_ERROR, TB_COPY_VERIFY, k1, $sformatf("source tag bad in sector %0d, kept guard in %0d", k1, k2));

      // One sector: source storage tag against destination guard
      if (n.sts != 0) begin
        lengths(nsid, 3, nlbs);
        c = build(nsid, nlbs, {1'b0, 3'($urandom) & 3'b011}, 4'b0100, 1'b1, 1'b0);
        k1 = tb_urand_range(0, c.sectors_total() - 1);
        plant(c, k1, STAG);
        plant(c, k1, GUARD);
        send(c, `SMB_ST_STORTAG_ERROR, TB_COPY_VERIFY, k1, $sformatf("sector %0d: source storage tag and kept guard bad",
                                                                    k1));
      end

      // One sector: source application tag against destination reference tag
      lengths(nsid, 3, nlbs);
      c = build(nsid, nlbs, 4'b0010, 4'b0001);
      k1 = tb_urand_range(0, c.sectors_total() - 1);
      expose_app(c, k1, 1);
      plant(c, k1, APP);
      plant(c, k1, REF);
      send(c, `SMB_ST_APPTAG_ERROR, TB_COPY_VERIFY, k1, $sformatf("sector %0d: source tag and kept reference tag bad", k1));

      // One sector, two source checks: the table order decides
      lengths(nsid, 3, nlbs);
      c = build(nsid, nlbs, {pract, 3'b111}, {pract, 3'b000});
      k1 = tb_urand_range(0, c.sectors_total() - 1);
      plant(c, k1, REF);
      plant(c, k1, GUARD);
      send(c, `SMB_ST_GUARD_ERROR, TB_COPY_VERIFY, k1, $sformatf("sector %0d: source guard and reference tag bad", k1));
      if (n.sts != 0) begin
        lengths(nsid, 3, nlbs);
        c = build(nsid, nlbs, 4'b1011, 4'b1000, 1'b1, 1'b0);
        k1 = tb_urand_range(0, c.sectors_total() - 1);
        expose_app(c, k1, 1);
        plant(c, k1, STAG);
        plant(c, k1, APP);
        send(c, `SMB_ST_APPTAG_ERROR, TB_COPY_VERIFY, k1, $sformatf("sector %0d: source tag and storage tag bad", k1));
      end
    end
  endtask

  task escapes();
    int nlbs[$];
    tb_copy_cmd c;
    int k;
    tb_log::info("escapes: application tag FFFFh, and for type 3 with the field all ones");
    for (int nsid = 1; nsid <= 4; nsid++) begin
      tb_ns_cfg n = env.be.ns[nsid-1];
      for (int pract = 0; pract < 2; pract++) begin
        lengths(nsid, 3, nlbs);
        c = build(nsid, nlbs, {1'(pract), 3'b111}, {1'(pract), 3'b111}, n.sts != 0, n.sts != 0);
        k = tb_urand_range(0, c.sectors_total() - 1);
        plant_escape(c, k, 0);
        send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, $sformatf("type %0d, sector %0d escaped with a bad guard and tag, %s",
                                                            n.pitype, k, fields(c)));
      end

      // The escape covers its own sector only
      lengths(nsid, 3, nlbs);
      nlbs[0] += 2;
      c = build(nsid, nlbs, 4'b1111, 4'b1111);
      k = tb_urand_range(0, c.sectors_total() - 2);
      plant_escape(c, k, 0);
      plant(c, k + 1, GUARD);
      send(c, `SMB_ST_GUARD_ERROR, TB_COPY_VERIFY, k + 1, $sformatf("type %0d, sector %0d escaped, %0d bad", n.pitype, k,
                                                                   k + 1));
    end
    for (int nsid = 5; nsid <= 6; nsid++) begin
      for (int pract = 0; pract < 2; pract++) begin
        lengths(nsid, 3, nlbs);
        c = build(nsid, nlbs, {1'(pract), 3'b111}, {1'(pract), 3'b111}, env.be.ns[nsid-1].sts != 0, 1'b0);
        k = tb_urand_range(0, c.sectors_total() - 1);
        plant_escape(c, k, 1);
        send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, $sformatf("type 3, sector %0d escaped with the field all ones, %s", k,
                                                            fields(c)));
      end
      lengths(nsid, 3, nlbs);
      c = build(nsid, nlbs, 4'b1100, 4'b1000);
      k = tb_urand_range(0, c.sectors_total() - 1);
      plant_escape(c, k, 0);
      send(c, `SMB_ST_GUARD_ERROR, TB_COPY_VERIFY, k, $sformatf("type 3, sector %0d with FFFFh but the field not all ones",
                                                               k));
      lengths(nsid, 3, nlbs);
      c = build(nsid, nlbs, 4'b0100, 4'b0000);
      k = tb_urand_range(0, c.sectors_total() - 1);
      plant_escape(c, k, 1);
      send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, $sformatf("type 3, PRACT clear, sector %0d escaped and kept", k));
    end
  endtask

  // Reference tags restart at each range's EILBRT and count from ILBRT across the destination
  task reference_tags();
    int nlbs[$];
    tb_copy_cmd c;
    tb_ns_cfg n = env.be.ns[2];
    bit [63:0] top = tb_pi::mask64(n.ref_width());
    int k;
    tb_log::info($sformatf("reference tags per range and across the destination, wrapping at 2^%0d", n.ref_width()));

    // Generated tags wrap from ILBRT, source tags wrap within range 1
    nlbs = '{4, 6, 3, 9};
    c = build(3, nlbs, 4'b1111, 4'b1111);
    set_eilbrt(c, 1, top - 2);
    for (int j = 0; j < c.ranges[1].sectors(); j++) store_ref(2, c.ranges[1].slba + 64'(j), top - 2 + 64'(j));
    set_ilbrt(c, top - 3);
    send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, "type 2, PRACT set, tags wrapping in range 1 and from ILBRT");

    // Kept tags count from ILBRT across the ranges and wrap
    nlbs = '{4, 6, 3, 9};
    c = build(3, nlbs, 4'b0001, 4'b0001);
    set_ilbrt(c, top - 6);
    foreach (c.ranges[r]) begin
      set_eilbrt(c, r, top - 6 + 64'(prefix(c, r)));
      for (int j = 0; j < c.ranges[r].sectors(); j++)
        store_ref(2, c.ranges[r].slba + 64'(j), top - 6 + 64'(prefix(c, r) + j));
    end
    send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, "type 2, PRACT clear, kept tags counting across the ranges and wrapping");

    // Source tags counting on across ranges instead of restarting
    nlbs = '{5, 5, 5};
    c = build(3, nlbs, 4'b1001, 4'b1000);
    k = prefix(c, 1);
    for (int j = 0; j < c.ranges[1].sectors(); j++)
      store_ref(2, c.ranges[1].slba + 64'(j), eilbrt_of(c, 0) + 64'(k + j));
    if (eilbrt_of(c, 1) == ((eilbrt_of(c, 0) + 64'(k)) & top)) set_eilbrt(c, 1, eilbrt_of(c, 1) + 64'd1);
    send(c, `SMB_ST_REFTAG_ERROR, TB_COPY_VERIFY, k, "type 2, range 1 tags continuing range 0");

    // Kept tags restarting per range while the destination counts on
    nlbs = '{5, 5, 5};
    c = build(3, nlbs, 4'b0001, 4'b0001);
    k = prefix(c, 1);
    set_eilbrt(c, 1, eilbrt_of(c, 0) + 64'd100);
    for (int j = 0; j < c.ranges[1].sectors(); j++)
      store_ref(2, c.ranges[1].slba + 64'(j), eilbrt_of(c, 1) + 64'(j));
    send(c, `SMB_ST_REFTAG_ERROR, TB_COPY_VERIFY, k, "type 2, kept tags of range 1 restarting");

    // Type 1 source range and destination both wrapping at 2^w. The LBAs lie far above the
    // others, on a multiple of 2^42, so they cannot meet the ranges handed out so far.
    n = env.be.ns[0];
    top = tb_pi::mask64(n.ref_width());
    nlbs = '{7};
    c = build(1, nlbs, 4'b1111, 4'b1111);
    c.ranges[0].slba = (64'd1 << 60) + (64'(built) << 42) + top - 64'd1;
    set_eilbrt(c, 0, c.ranges[0].slba);
    for (int j = 0; j < 8; j++) store_ref(0, c.ranges[0].slba + 64'(j), c.ranges[0].slba + 64'(j));
    c.sdlba = (64'd1 << 60) + (64'(built) << 42) + (64'd1 << 41) + top - 64'd3;
    set_ilbrt(c, c.sdlba);
    send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, $sformatf("type 1, source and destination wrapping at 2^%0d",
                                                        n.ref_width()));
  endtask

  virtual task body();
    pi_setup();
    tb_log::info($sformatf("Copy protection information in %s, other format family %s", tb_pi::name(pif),
                           tb_pi::name(other_pif)));
    clean_matrix();
    admission_rules();
    list_rule();
    source_faults();
    destination_faults();
    order_cases();
    escapes();
    reference_tags();
    finish_pi('{`SMB_ST_SUCCESS, `SMB_ST_INVALID_FIELD, `SMB_ST_INVALID_PI, `SMB_ST_GUARD_ERROR,
                `SMB_ST_APPTAG_ERROR, `SMB_ST_REFTAG_ERROR, `SMB_ST_STORTAG_ERROR, `SMB_ST_CMD_SIZE_LIMIT,
                `SMB_ST_LBA_RANGE});
  endtask
endclass

// Long Copies with slow tuple write responses, 8- and 16-byte tuples, partial last lines
class test_copy_slots extends tb_copy_pi_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual function void configure_namespaces();
    copy.data.set_namespace(1, 0, 1, 1, 0, pick_sts(0, 0), BIG);
    copy.data.set_namespace(2, 1, 1, 2, 0, pick_sts(0, 0), BIG);
    copy.data.set_namespace(3, 0, 2, 1, 2, pick_sts(2, 0), BIG);
    copy.data.set_namespace(4, 1, 2, 3, 1, pick_sts(1, 0), BIG);
    copy.data.set_namespace(5, 1, 2, 2, 2, pick_sts(2, 0), BIG);
    copy.data.set_namespace(6, 0, 2, 2, 1, pick_sts(1, 0), BIG);
  endfunction

  // Sector count near the slot's limit, with the last tuple line full or partial
  function int long_total(int nsid, bit partial);
    tb_ns_cfg n = env.be.ns[nsid-1];
    int per_line = 64 / n.meta_bytes();
    int most = n.lba4k ? 32 : 256;
    int total = tb_urand_range(most * 3 / 4, most);
    total -= total % per_line;
    if (partial) total -= tb_urand_range(1, per_line - 1);
    return total;
  endfunction

  virtual task body();
    int nlbs[$];
    int failing = 0;
    int checked = 0;
    tb_copy_cmd failed[$];
    pi_setup(2);
    depth = 3;
    env.be.dram_b_delay(300, 900);
    env.dram.bvalid_pct = 60;
    tb_log::info("long Copies with DRAM write responses 300 to 900 cycles late");
    for (int round = 0; round < 3; round++)
      for (int nsid = 1; nsid <= 6; nsid++) begin
        tb_ns_cfg n = env.be.ns[nsid-1];
        bit pract = (round + nsid) % 2;
        tb_copy_cmd c;
        split(long_total(nsid, round != 1), (round == 0) ? 1 : tb_urand_range(2, 8), nlbs);
        c = build(nsid, nlbs, {pract, 3'($urandom)}, {pract, 3'($urandom)}, n.sts != 0 && tb_chance(50),
                  n.sts != 0 && tb_chance(50));
        send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, $sformatf("%0d sectors of %0d bytes, %0d-byte tuples, %0d ranges, %s",
                                                            c.sectors_total(), n.sector_bytes(), n.meta_bytes(),
                                                            c.ranges.size(), fields_text(c)));
      end

    // A bad guard in the last sector, so the failure waits for every slow response
    for (int nsid = 1; nsid <= 6; nsid += 2) begin
      tb_copy_cmd c;
      split(long_total(nsid, 1), 3, nlbs);
      c = build(nsid, nlbs, 4'b1100, 4'b1000);
      plant(c, c.sectors_total() - 1, GUARD);
      send(c, `SMB_ST_GUARD_ERROR, TB_COPY_VERIFY, c.sectors_total() - 1, "bad guard in the last sector");
      failed.push_back(c);
      failing++;
    end
    env.drain(3_000_000);

    // A failed verify step completes only after every DRAM response of the step
    foreach (failed[i]) begin
      bit [63:0] first = failed[i].ranges[0].slba;
      if (!failed[i].cqe_seen || !trace.last_io.exists(first)) continue;
      checked++;
      if (failed[i].t_cqe <= trace.last_io[first])
        tb_log::error($sformatf("%s: CQE at cycle %0d, before the last DRAM response of its verify step at %0d",
                                failed[i].name(), failed[i].t_cqe, trace.last_io[first]));
    end
    tb_log::info($sformatf("%0d of %0d failed Copies checked against their last DRAM response", checked, failing));
    tb_log::info($sformatf("shortest time from the last tuple write to the destination descriptor: %0d cycles",
                           trace.least_wait));
    if (checked != failing) tb_log::error("not every failed Copy could be checked against its DRAM responses");
    if (trace.dest_checks < 18) tb_log::error($sformatf("only %0d destination descriptors checked, expected 18",
                                                        trace.dest_checks));
    finish_pi('{`SMB_ST_SUCCESS, `SMB_ST_GUARD_ERROR});
  endtask

  function string fields_text(tb_copy_cmd c);
    return $sformatf("PRINFOR %04b PRINFOW %04b", c.prinfor, c.prinfow);
  endfunction
endclass

// Verify step rate of one 128 KiB Copy on a 64b Guard namespace
class test_copy_rate extends tb_copy_pi_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 1_000_000;
  endfunction

  virtual function void configure_namespaces();
    copy.data.set_namespace(1, 0, 2, 1, 2, 16, BIG);
  endfunction

  virtual task body();
    int nlbs[$];
    tb_copy_cmd c;
    bit [63:0] first;
    longint cycles;
    longint beats;
    longint expected_beats;
    real rate;
    pi_setup(1);
    env.host.set_fixed(320);
    env.dram.set_fast();
    env.be.set_at_once();
    nlbs = '{127, 127};
    c = build(1, nlbs, 4'b1111, 4'b1111, 1'b1, 1'b1);
    send(c, `SMB_ST_SUCCESS, TB_COPY_DONE, -1, "128 KiB, 64b Guard, PRACT set, every check");
    env.drain(500_000);

    first = c.ranges[0].slba;
    if (!c.cqe_seen || c.cqe[123:113] != `SMB_ST_SUCCESS)
      tb_log::error($sformatf("%s: %s, expected success", c.name(),
                              c.cqe_seen ? $sformatf("status %03h", c.cqe[123:113]) : "no CQE"));
    if (!trace.t_source_cpl.exists(first) || !trace.t_dest.exists(first)) begin
      tb_log::error("the source completion or the destination descriptor was not seen, so no rate is measured");
    end else begin
      cycles = trace.t_dest[first] - trace.t_source_cpl[first];
      beats = trace.beats_at_dest[first] - trace.beats_at_source_cpl[first];
      expected_beats = 256 * 512 / 64 + 256 * 16 / 64;
      rate = (cycles > 0) ? real'(beats) / real'(cycles) : 0.0;
      tb_log::info($sformatf("verify step: %0d beats read (%0d data and tuple beats in the slots) in %0d cycles",
                             beats, expected_beats, cycles));
      $display("copy verify rate: %0.3f", rate);
    end
    finish_pi('{`SMB_ST_SUCCESS});
  endtask
endclass

function automatic tb_test tb_create_copy_pi_test(string name, tb_env env);
  test_copy_pi t_copy_pi;
  test_copy_slots t_copy_slots;
  test_copy_rate t_copy_rate;
  case (name)
    "copy_pi": begin
      t_copy_pi = new(env);
      return t_copy_pi;
    end
    "copy_slots": begin
      t_copy_slots = new(env);
      return t_copy_slots;
    end
    "copy_rate": begin
      t_copy_rate = new(env);
      return t_copy_rate;
    end
    default: return null;
  endcase
endfunction
