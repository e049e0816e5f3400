// Review cases of the protection information formats

// Restore corrupted host data once a stream has read it, so the refetch is clean
class tb_data_heal extends tb_axi_observer;
  tb_mem hmem;
  bit [511:0] good[bit [63:0]];
  int healed;

  function new(tb_mem hmem);
    this.hmem = hmem;
  endfunction

  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    bit [63:0] line;
    if (name != "host" || r.id < 8 || r.id > 15) return;
    line = {r.addr[63:6], 6'd0} + 64'(64 * r.beat);
    if (!good.exists(line)) return;
    hmem.write_line(line, good[line], '1);
    good.delete(line);
    healed++;
  endfunction
endclass

// Buffer-DRAM bursts on the metadata slots
class tb_meta_slot_watch extends tb_axi_observer;
  bit [39:0] base;
  bit armed;
  longint read_bytes;
  longint write_bytes;
  int read_tags[int];
  int write_tags[int];
  int strays;

  function bit in_slots(bit [63:0] a);
    return armed && a >= 64'(base) && a < 64'(base) + (64'd1024 << `SMB_MSLOT_SHIFT);
  endfunction

  // Note a burst that leaves the slot of its first byte
  function int note(bit [63:0] a, int beats);
    int tag = int'((a - 64'(base)) >> `SMB_MSLOT_SHIFT);
    int last = int'((a + 64'(64 * beats) - 1 - 64'(base)) >> `SMB_MSLOT_SHIFT);
    if (last != tag && strays++ < 3)
      tb_log::error($sformatf("metadata burst at %h of %0d beats leaves the slot of tag %0d", a, beats, tag));
    return tag;
  endfunction

  virtual function void on_ar(string name, tb_rd_req r);
    if (name != "dram" || !in_slots(r.addr)) return;
    read_bytes += 64 * r.len;
    read_tags[note(r.addr, r.len)] = 1;
  endfunction

  virtual function void on_write(string name, tb_wr_rec w);
    if (name != "dram" || !in_slots(w.addr)) return;
    write_bytes += 64 * w.len;
    write_tags[note(w.addr, w.len)] = 1;
  endfunction
endclass

// Common set-up of the review cases
class tb_pif_review_test extends tb_pif_test;
  tb_data_heal heal;
  tb_meta_slot_watch slots;
  int most_outstanding;

  function new(tb_env env);
    super.new(env);
    watchdog = 3_000_000;
    heal = new(env.hmem);
    slots = new();
    env.host.observers.push_back(heal);
    env.dram.observers.push_back(slots);
  endfunction

  // Slot base as the register holds it, with bits 11:0 dropped
  function void arm_slot_watch();
    env.be.meta_base = {env.fw.meta_base[39:12], 12'd0};
    slots.base = env.be.meta_base;
    slots.armed = 1;
  endfunction

  task send_tracked(tb_data_cmd c, int room = 16);
    wait_room(room);
    model.submit(c);
    statuses[c.exp_status[0]]++;
    if (env.outstanding() > most_outstanding) most_outstanding = env.outstanding();
  endtask

  // Host metadata buffer at a given page offset, by MPTR or through a metadata SGL
  function void meta_at(tb_data_cmd c, bit msgl, int offset);
    int len = env.be.ns[c.nsid-1].meta_bytes() * c.sectors();
    int count = (offset + len + 4095) / 4096;
    bit [63:0] base = env.drv.dalloc.pages(count);
    c.host_meta = 1;
    c.meta_len = len;
    c.meta_addr = base + 64'(offset);
    for (int p = 0; p < count; p++) c.add_page(base + 64'(4096 * p));
    if (msgl) begin
      bit [63:0] page = env.drv.dalloc.page();
      c.psdt = `SMB_PSDT_SGL_MSGL;
      c.msgl_addr = page + 64'(8 * tb_urand_range(0, 500));
      c.add_list_page(page);
      c.mptr = c.msgl_addr;
      env.hmem.write64(c.msgl_addr, c.meta_addr);
      env.hmem.write64(c.msgl_addr + 8, tb_sgl_bits(`SMB_SGLT_DATA, 0, 32'(len)) >> 64);
    end else begin
      c.mptr = c.meta_addr;
    end
    c.shape = $sformatf("%s, metadata at page offset %03h%s", c.shape, offset, msgl ? " through an SGL" : "");
  endfunction

  // Protection fields of a command whose tuples must pass
  function void clean_fields(tb_data_cmd c, bit pract, bit [2:0] prchk);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    c.prinfo = {pract, prchk};
    if (n.pitype == 0) return;
    c.stc = n.sts != 0 && tb_chance(50);
    c.elbatm = 16'($urandom);
    c.elbat = (c.opc == `SMB_OPC_READ) ? 16'($urandom) & ~c.elbatm : 16'($urandom);
  endfunction

  // Data pointer: 0 PRP at offset 0, 1 PRP at a dword offset, 2 random SGL, 3 one Data Block per 4 KiB
  function void pointer(tb_data_cmd c, int kind, int offset = -1);
    case (kind)
      0: model.use_prp(c, 0, tb_chance(30));
      1: model.use_prp(c, (offset >= 0) ? offset : 4 * tb_urand_range(1, 1023), tb_chance(30));
      2: model.use_sgl(c, tb_urand_range(1, 24), 0, 0, tb_urand_range(1, 6), 0);
      default: begin
        model.sgl_fixed_items(c, 4096, tb_chance(50));
        model.sgl_layout(c, 8);
      end
    endcase
  endfunction

  // Stored tuples that follow the command's own initial field, so a Read of any ILBRT passes
  function void store_following(tb_data_cmd c);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    bit [79:0] init = env.ref_model.init_field(c);
    for (int s = 0; s < c.sectors(); s++) begin
      bit [63:0] lba = c.slba + 64'(s);
      bit [127:0] t = model.stored_tuple(c.nsid - 1, lba);
      bit [63:0] ref_tag = tb_pi::expected_ref(n.pif, n.sts, n.pitype, init, s);
      model.set_stored(c.nsid - 1, lba, tb_pi::pack(n.pif, tb_pi::guard_of(n.pif, t), 16'h0000,
                                                     tb_pi::compose(n.pif, n.sts, n.stag, ref_tag)));
    end
  endfunction

  function void expect_all_success(string what);
    foreach (statuses[st])
      if (st != `SMB_ST_SUCCESS) tb_log::error($sformatf("%s: %0d commands predicted %03h", what, statuses[st], st));
    foreach (model.cmds[i])
      if (model.cmds[i].cqe_seen && model.cmds[i].cqe[123:113] != 0)
        tb_log::error($sformatf("%s: %s completed with %03h", what, model.cmds[i].name(), model.cmds[i].cqe[123:113]));
  endfunction
endclass

// Full-length Reads and Writes of 16-byte tuples on several tags at once
class test_pif_g1_full_length extends tb_pif_review_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] value;
    int meta_reads = 0;
    int meta_writes = 0;
    start();
    model.set_namespace(1, 0, 2, 1, 1, pick_sts(1, 0), BIG);
    model.set_namespace(2, 0, 2, 1, 2, pick_sts(2, 1), BIG);
    model.set_namespace(3, 0, 2, 2, 2, pick_sts(2, 2), BIG);
    model.set_namespace(4, 0, 2, 3, 1, pick_sts(1, 1), BIG);
    model.set_namespace(5, 0, 2, 0, 0, 0);

    // Write the metadata base 2 KiB off a 4 KiB block, as in the failing case of the review
    env.fw.meta_base = 40'h00_2000_0800;
    bring_up(3);
    arm_slot_watch();
    show_namespaces();
    env.fw.read(16'(SMB_APB_META_BASE_LO), value);
    tb_log::info($sformatf("META_BASE written %h, reads %h", env.fw.meta_base[31:0], value));
    if (value != env.be.meta_base[31:0])
      tb_log::error($sformatf("META_BASE low reads %h, expected %h", value, env.be.meta_base[31:0]));

    tb_log::info("128 KiB Reads and Writes, PRACT set and clear");
    for (int nsid = 1; nsid <= 5; nsid++)
      for (int pract = 0; pract < 2; pract++)
        for (int dir = 0; dir < 2; dir++) begin
          bit [7:0] opc = dir ? `SMB_OPC_WRITE : `SMB_OPC_READ;
          tb_data_cmd c;
          tb_ns_cfg n = env.be.ns[nsid-1];
          if (n.pitype == 0 && pract) continue;
          c = model.new_cmd(opc, 1 + (nsid + dir) % 3, nsid, 255);
          clean_fields(c, pract, (n.pitype == 0) ? 3'($urandom) : 3'b111);
          pointer(c, $urandom % 4);
          if (n.pitype == 0 || !pract) meta_at(c, c.sgl && tb_chance(50), c.sgl ? tb_urand_range(0, 4095) :
                                               4 * tb_urand_range(0, 1023));
          if (opc == `SMB_OPC_WRITE && c.host_meta) model.host_tuples(c);
          if (opc == `SMB_OPC_READ) meta_reads++;
          else meta_writes++;
          send_tracked(c, 12);
        end
    finish();

    expect_all_success("full length");
    tb_log::info($sformatf("metadata slots: %0d bytes read on %0d tags, %0d written on %0d tags, %0d in flight",
                           slots.read_bytes, slots.read_tags.num(), slots.write_bytes, slots.write_tags.num(),
                           most_outstanding));
    if (slots.read_bytes < 64'(4096 * meta_reads))
      tb_log::error($sformatf("%0d bytes read from metadata slots, expected at least %0d", slots.read_bytes,
                              4096 * meta_reads));
    if (slots.write_bytes < 64'(4096 * meta_writes))
      tb_log::error($sformatf("%0d bytes written to metadata slots, expected at least %0d", slots.write_bytes,
                              4096 * meta_writes));
    if (most_outstanding < 4 || slots.read_tags.num() < 4 || slots.write_tags.num() < 4)
      tb_log::error("fewer than four full-length commands on distinct tags at once");
  endtask
endclass

// Slot base registers ignore their low bits, and the slots follow the value read
class test_pif_g1_meta_base extends tb_pif_review_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  // Write a register and compare the bits in the mask with the value it must hold
  task expect_apb(int unsigned addr, bit [31:0] written, bit [31:0] want, bit [31:0] mask, string what);
    bit [31:0] value;
    env.fw.write(16'(addr), written);
    env.fw.read(16'(addr), value);
    if ((value & mask) != (want & mask))
      tb_log::error($sformatf("%s written %h reads %h, expected %h in the bits %h", what, written, value, want, mask));
  endtask

  virtual task body();
    bit [31:0] patterns[5] = '{32'hFFFF_FFFF, 32'h0000_0800, 32'h0000_0FFF, 32'h1234_5ABC, 32'h0000_0000};
    start();
    tb_log::info("META_BASE and DATA_BASE with ones in their low bits");
    foreach (patterns[k]) begin
      expect_apb(SMB_APB_META_BASE_LO, patterns[k], patterns[k] & 32'hFFFF_F000, '1, "META_BASE low");
      expect_apb(SMB_APB_META_BASE_HI, patterns[k], patterns[k], 32'h0000_00FF, "META_BASE high");
      expect_apb(SMB_APB_DATA_BASE_LO, patterns[k], patterns[k] & 32'hFFFE_0000, '1, "DATA_BASE low");
    end

    tb_log::info("traffic with ones written in bits 11:0 of the metadata base");
    model.set_namespace(1, 0, 2, 1, 2, pick_sts(2, 0), BIG);
    model.set_namespace(2, 0, 2, 1, 1, pick_sts(1, 1), BIG);
    model.set_namespace(3, 1, 2, 3, 2, pick_sts(2, 2), BIG);
    env.fw.meta_base = 40'h00_2100_0FFF;
    bring_up(2);
    arm_slot_watch();
    for (int i = 0; i < 16; i++) begin
      int nsid = 1 + i % 3;
      bit [7:0] opc = (i % 4 < 2) ? `SMB_OPC_READ : `SMB_OPC_WRITE;
      tb_data_cmd c = model.new_cmd(opc, 1 + i % 2, nsid, random_nlb(nsid, 255, 31));
      clean_fields(c, i % 2, 3'b111);
      pointer(c, $urandom % 4);
      if (!c.prinfo[3]) meta_at(c, 0, 4 * tb_urand_range(0, 1023));
      if (opc == `SMB_OPC_WRITE && c.host_meta) model.host_tuples(c);
      send_tracked(c, 8);
    end
    finish();
    expect_all_success("metadata base");
    if (slots.read_tags.num() == 0 || slots.write_tags.num() == 0)
      tb_log::error("no metadata slot was read or written at the aligned base");
  endtask
endclass

// 128 KiB Writes of 16-byte tuples at awkward MPTR offsets, every PRCHK value
class test_pif_g2_mptr_offsets extends tb_pif_review_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 5_000_000;
  endfunction

  // Command with PRACT clear, its metadata at a page offset, and PRP or SGL data
  function tb_data_cmd offset_cmd(bit [7:0] opc, int nsid, int sqid, bit [2:0] prchk, bit sgl_data, bit msgl,
                                  int offset, bit full = 1);
    int nlb = env.be.ns[nsid-1].lba4k ? 31 : 255;
    tb_data_cmd c = model.new_cmd(opc, sqid, nsid, full ? nlb : tb_urand_range(15, nlb / 4));
    clean_fields(c, 0, prchk);
    if (!sgl_data) pointer(c, tb_chance(50) ? 0 : 1);
    else pointer(c, tb_chance(50) ? 2 : 3);
    meta_at(c, msgl, offset);
    if (opc == `SMB_OPC_WRITE) model.host_tuples(c);
    c.shape = $sformatf("%s, PRCHK %03b", c.shape, prchk);
    return c;
  endfunction

  // Break the tuple of the last sector in a page, which sits in the third host beat of it
  function void break_last_tuple(tb_data_cmd c, int fault);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    int per_page = n.lba4k ? 1 : 8;
    int s = per_page * tb_urand_range(0, c.sectors() / per_page - 1) + per_page - 1;
    c.tuples[s] = faulty(n, c.tuples[s], fault);
    c.shape = $sformatf("%s, fault %0d in the tuple of sector %0d", c.shape, fault, s);
  endfunction

  // Blocks of each successful Write against ceil(bytes/64) plus ceil(sectors x 16 / 64)
  function void check_reservations();
    int checked = 0;
    foreach (model.cmds[i]) begin
      tb_data_cmd c = model.cmds[i];
      int want = c.bytes / 64 + (c.sectors() * env.be.ns[c.nsid-1].meta_bytes() + 63) / 64;
      if (c.opc != `SMB_OPC_WRITE || !c.dd_seen || c.dd_status != 0) continue;
      checked++;
      if (c.dd_blocks != want)
        tb_log::error($sformatf("%s: data-done with %0d blocks, expected %0d", c.name(), c.dd_blocks, want));
    end
    tb_log::info($sformatf("%0d successful Writes consumed their full reservation", checked));
    if (checked == 0) tb_log::error("no successful Write to check");
  endfunction

  virtual task body();
    int prp_offsets[3] = '{'h000, 'h03C, 'hFFC};
    int sgl_offsets[5] = '{'h000, 'h03C, 'hFFC, 'h03D, 'hFFF};
    int pi_ns[4] = '{1, 2, 3, 4};
    int k = 0;
    start();
    model.set_namespace(1, 0, 2, 1, 1, pick_sts(1, 0), BIG);
    model.set_namespace(2, 0, 2, 1, 2, pick_sts(2, 1), BIG);
    model.set_namespace(3, 0, 2, 2, 2, pick_sts(2, 2), BIG);
    model.set_namespace(4, 0, 2, 3, 1, pick_sts(1, 2), BIG);
    model.set_namespace(5, 0, 2, 0, 0, 0);
    model.set_namespace(6, 1, 2, 1, 2, pick_sts(2, 0), BIG);
    bring_up(3);
    arm_slot_watch();
    show_namespaces();

    tb_log::info("offsets 000h, 03Ch and FFCh, contiguous (PSDT 00b) and through an SGL (PSDT 10b), every PRCHK value");
    for (int i = 0; i < 12; i++) begin
      bit msgl = (i / 3) % 2;
      send_tracked(offset_cmd(`SMB_OPC_WRITE, pi_ns[i%4], 1 + i % 3, 3'(i % 8), msgl, msgl, prp_offsets[i%3]), 12);
    end

    tb_log::info("byte-aligned buffers, SGL data with a contiguous MPTR (PSDT 01b), and 4 KiB sectors");
    send_tracked(offset_cmd(`SMB_OPC_WRITE, pi_ns[k++ % 4], 1, 3'b111, 1, 1, sgl_offsets[3], 0), 12);
    send_tracked(offset_cmd(`SMB_OPC_WRITE, pi_ns[k++ % 4], 2, 3'($urandom), 1, 1, sgl_offsets[4], 0), 12);
    send_tracked(offset_cmd(`SMB_OPC_WRITE, pi_ns[k++ % 4], 3, 3'($urandom), 1, 0, sgl_offsets[$urandom%5], 0), 12);
    send_tracked(offset_cmd(`SMB_OPC_WRITE, 6, 1, 3'($urandom), 0, 0, prp_offsets[2], 0), 12);
    send_tracked(offset_cmd(`SMB_OPC_WRITE, 6, 2, 3'($urandom), 1, 1, sgl_offsets[4], 0), 12);

    tb_log::info("Reads that write 16-byte entries to the same offsets");
    for (int o = 0; o < 5; o++)
      send_tracked(offset_cmd(`SMB_OPC_READ, (o == 4) ? 6 : pi_ns[o%4], 1 + o % 3, 3'($urandom), o >= 3, o >= 3,
                              sgl_offsets[o], 0), 12);

    tb_log::info("16-byte metadata without protection information");
    for (int o = 0; o < 3; o++)
      send_tracked(offset_cmd(`SMB_OPC_WRITE, 5, 1 + o, 3'($urandom), o == 1, o == 1, prp_offsets[o], o == 0), 12);

    tb_log::info("a broken tuple in the third host beat of a page, checked and unchecked");
    for (int o = 0; o < 4; o++) begin
      int offset = (o < 3) ? prp_offsets[o] : sgl_offsets[3];
      bit checked = o == 1 || o == 2;
      bit [2:0] prchk = checked ? 3'b100 | 3'($urandom) : 3'b000;
      tb_data_cmd c = offset_cmd(`SMB_OPC_WRITE, pi_ns[o%2], 1 + o % 3, prchk, o % 2, o % 2, offset, 0);
      if (!checked) begin
        c.stc = 0;
        model.host_tuples(c);
      end
      break_last_tuple(c, checked ? 1 : 1 + $urandom % 3);
      send_tracked(c, 12);
    end
    finish();

    tb_log::info("credit for exactly one full Write of 16-byte tuples");
    env.be.credit_window = 2048 + 64;
    env.be.credit_lost_pct = 50;
    env.drv.wait_cycles(100);
    send_tracked(offset_cmd(`SMB_OPC_WRITE, pi_ns[$urandom%4], 1, 3'($urandom), 0, 0, prp_offsets[$urandom%3]), 12);
    send_tracked(offset_cmd(`SMB_OPC_WRITE, 5, 2, 3'($urandom), 1, 1, sgl_offsets[$urandom%5]), 12);
    finish();
    check_failures();
    check_reservations();
    report_statuses('{`SMB_ST_SUCCESS, `SMB_ST_GUARD_ERROR});
    if (slots.write_bytes == 0) tb_log::error("no metadata slot write seen");
  endtask
endclass

// A bad guard at the end of a page and in a sector cut by a page, once and twice
class test_pif_g3_bad_guard_boundary extends tb_pif_review_test;
  tb_data_cmd bad[$];
  bit [63:0] bad_line[$];
  bit twice_of[$];

  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
  endfunction

  // Sector whose first and last bytes lie in different page requests, or -1
  function int crossing_sector(tb_data_cmd c);
    int sector = env.be.ns[c.nsid-1].sector_bytes();
    int picks[$];
    for (int s = 0; s < c.sectors(); s++)
      if (c.page_start(s * sector) != c.page_start((s + 1) * sector - 1)) picks.push_back(s);
    if (picks.size() == 0) return -1;
    return picks[$urandom%picks.size()];
  endfunction

  // Last sector of a page request that ends on a sector boundary
  function int page_end_sector(tb_data_cmd c);
    int sector = env.be.ns[c.nsid-1].sector_bytes();
    int picks[$];
    for (int s = 0; s + 1 < c.sectors(); s++)
      if (c.page_start((s + 1) * sector) == (s + 1) * sector) picks.push_back(s);
    if (picks.size() == 0) return c.sectors() - 1;
    return picks[$urandom%picks.size()];
  endfunction

  // Flip one data bit of sector s in the page that completes it, and restore it after the first read
  // unless the failure must repeat. A tuple fault stays for both reads.
  function void bad_guard(tb_data_cmd c, int s, bit twice);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    int sector = n.sector_bytes();
    int last = (s + 1) * sector - 1;
    int first = c.page_start(last);
    int x;
    bit [63:0] a;
    bit [63:0] line;
    if (first < s * sector) first = s * sector;
    x = tb_urand_range(first, last);
    a = c.host_addr(x);
    line = {a[63:6], 6'd0};
    if (twice && tb_chance(40)) begin
      c.tuples[s] ^= tb_pi::flip(n.pif, n.sts, 0);
    end else begin
      if (!twice) heal.good[line] = env.hmem.read_line(line);
      env.hmem.write_byte(a, env.hmem.read_byte(a) ^ 8'(1 << ($urandom % 8)));
    end
    model.predict(c);
    if (c.exp_status[0] != `SMB_ST_GUARD_ERROR)
      tb_log::error($sformatf("%s: model predicts %03h for a bad guard in sector %0d", c.name(), c.exp_status[0], s));
    if (!twice) begin
      c.exp_status.delete();
      c.exp_status.push_back(`SMB_ST_SUCCESS);
      c.stop = c.bytes;
    end
    c.shape = $sformatf("%s, bad guard in sector %0d at offset %0d, %s", c.shape, s, x, twice ? "twice" : "once");
    bad.push_back(c);
    bad_line.push_back(line);
    twice_of.push_back(twice);
  endfunction

  function tb_data_cmd guarded_write(int nsid, int sqid, int shape);
    tb_ns_cfg n = env.be.ns[nsid-1];
    tb_data_cmd c = model.new_cmd(`SMB_OPC_WRITE, sqid, nsid, n.lba4k ? tb_urand_range(2, 15) : tb_urand_range(16, 63));
    clean_fields(c, 0, 3'b100 | 3'($urandom));
    case (shape)
      0: pointer(c, 0);
      1: pointer(c, 1, n.lba4k ? 4 * tb_urand_range(1, 1023) : (tb_chance(50) ? 'h20 : 4 * tb_urand_range(1, 1023)));
      default: begin
        model.sgl_fixed_items(c, tb_urand_range(600, 9000), 0);
        model.sgl_layout(c, 8);
      end
    endcase
    model.use_meta(c, c.sgl && tb_chance(50));
    model.host_tuples(c);
    return c;
  endfunction

  virtual task body();
    string shapes[3] = '{"last sector of a page", "sector cut by the PRP1 offset", "sector cut by an SGL"};
    int rollbacks = 0;
    int failures = 0;
    start();
    for (int f = 0; f < 3; f++) begin
      model.set_namespace(1 + 2 * f, 0, 2, 1, f, pick_sts(f, f), BIG);
      model.set_namespace(2 + 2 * f, 1, 2, 1 + f, f, pick_sts(f, f + 1), BIG);
    end
    bring_up(3);
    arm_slot_watch();
    show_namespaces();

    // Return each data burst without gaps, so a check result meets the commit of the page before
    env.host.rvalid_pct = 100;
    env.host.interleave = 0;

    for (int f = 0; f < 3; f++) begin
      tb_log::info($sformatf("%s: bad guards at page boundaries", tb_pi::name(f)));
      for (int lba4k = 0; lba4k < 2; lba4k++)
        for (int shape = 0; shape < 3; shape++)
          for (int twice = 0; twice < 2; twice++) begin
            int nsid = 1 + 2 * f + lba4k;
            tb_data_cmd c = guarded_write(nsid, 1 + shape, shape);
            int s = (shape == 0) ? page_end_sector(c) : crossing_sector(c);
            if (s < 0) begin
              c = guarded_write(nsid, 1 + shape, 1);
              s = crossing_sector(c);
            end
            if (s < 0) begin
              tb_log::error($sformatf("%s: no sector crosses a page (%s)", c.name(), c.shape));
              continue;
            end
            bad_guard(c, s, twice);
            tb_log::info($sformatf("%s: %s, %s", c.name(), shapes[shape], c.shape));
            send_tracked(c, 12);

            // A clean Write beside it on another stream
            c = guarded_write(nsid, 1 + (shape + 1) % 3, $urandom % 3);
            send_tracked(c, 12);
          end
    end
    finish();

    foreach (bad[i]) begin
      int reads = line_reads.reads_of(bad_line[i]);
      rollbacks++;
      if (twice_of[i]) failures++;
      if (reads < 2)
        tb_log::error($sformatf("%s: the line with the bad guard was read %0d times, expected a refetch", bad[i].name(),
                                reads));
    end
    if (heal.good.num() != 0) tb_log::error($sformatf("%0d corrupted lines were never read", heal.good.num()));
    tb_log::info($sformatf("%0d bad guards, %0d of them twice, %0d lines restored after their first read", bad.size(),
                           failures, heal.healed));
    expect_events(`SMB_EVC_H2D_PI_ROLLBACK, rollbacks);
    expect_events(`SMB_EVC_H2D_PI_FAIL, failures);
    report_statuses('{`SMB_ST_SUCCESS, `SMB_ST_GUARD_ERROR});
  endtask
endclass

// Admission of every format and type: the type 1 ILBRT rule, STC with STS 0, entries not valid
class test_pif_g4_admission extends tb_pif_review_test;
  int rule_hits[3];

  function new(tb_env env);
    super.new(env);
  endfunction

  function void g4_namespaces();
    // Types 1 to 3 in each format, type 1 with its widest reference tag
    model.set_namespace(1, 0, 1, 1, 0, 0, BIG);
    model.set_namespace(2, 0, 1, 2, 0, 0, BIG);
    model.set_namespace(3, 1, 1, 3, 0, 32, BIG);
    model.set_namespace(4, 0, 2, 1, 1, 16, BIG);
    model.set_namespace(5, 1, 2, 2, 1, 40, BIG);
    model.set_namespace(6, 0, 2, 3, 1, 64, BIG);
    model.set_namespace(7, 0, 2, 1, 2, 0, BIG);
    model.set_namespace(8, 1, 2, 2, 2, 0, BIG);
    model.set_namespace(9, 0, 2, 3, 2, 48, BIG);

    // Type 1 with a narrow reference tag, and with none at all
    model.set_namespace(10, 0, 1, 1, 0, 16, BIG);
    model.set_namespace(11, 0, 2, 1, 2, 48, BIG);

    // Entries outside the rules
    model.set_namespace(12, 0, 1, 2, 0, 33);
    model.set_namespace(13, 0, 2, 1, 1, 0);
    model.set_namespace(14, 1, 2, 3, 1, 65);
    model.set_namespace(15, 0, 2, 1, 2, 49);
    model.set_namespace(16, 0, 2, 2, 3, 0);
  endfunction

  // ILBRT 0 on the LBA, 1 off in bit 0, 2 off in the top bit of the reference tag, 3 on the LBA
  // modulo 2^w with LBA bits above the width
  function tb_data_cmd ilbrt_cmd(bit [7:0] opc, int nsid, bit pract, bit [2:0] prchk, int mode);
    tb_ns_cfg n = env.be.ns[nsid-1];
    tb_data_cmd c = model.new_cmd(opc, 1 + mode % 2, nsid, n.lba4k ? tb_urand_range(0, 3) : tb_urand_range(0, 15));
    int w = n.ref_width();
    clean_fields(c, pract, prchk);
    c.stc = 0;
    if (mode == 3) move_lba(c, (64'(tb_urand_range(1, 255)) << 48) + {16'd0, 16'($urandom), $urandom});
    if (mode == 1) env.ref_model.set_pi_field(c, n.stag, c.slba ^ 64'd1);
    if (mode == 2 && w > 0) env.ref_model.set_pi_field(c, n.stag, c.slba ^ (64'd1 << (w - 1)));
    pointer(c, $urandom % 3);
    if (!pract) model.use_meta(c, c.sgl && tb_chance(50));
    if (opc == `SMB_OPC_READ && n.pitype == 2) store_following(c);
    if (opc == `SMB_OPC_WRITE && c.host_meta) model.host_tuples(c);
    c.shape = $sformatf("%s, PRACT %0d, PRCHK %03b, ILBRT mode %0d, width %0d", c.shape, pract, prchk, mode, w);
    return c;
  endfunction

  virtual task body();
    start();
    g4_namespaces();
    bring_up(2);
    show_namespaces();

    tb_log::info("type 1 ILBRT rule in every format, types 2 and 3 unchecked");
    for (int nsid = 1; nsid <= 11; nsid++) begin
      tb_ns_cfg n = env.be.ns[nsid-1];
      for (int mode = 0; mode < 4; mode++)
        for (int ref_check = 0; ref_check < 2; ref_check++)
          for (int dir = 0; dir < 2; dir++) begin
            bit [2:0] prchk = {2'($urandom), 1'(ref_check)};
            tb_data_cmd c = ilbrt_cmd(dir ? `SMB_OPC_WRITE : `SMB_OPC_READ, nsid, 1'($urandom), prchk, mode);
            model.predict(c);
            if (c.exp_status[0] == `SMB_ST_INVALID_PI) rule_hits[n.pif]++;
            if (n.pitype != 1 && c.exp_status[0] == `SMB_ST_INVALID_PI)
              tb_log::error($sformatf("%s: model refuses a type %0d command", c.name(), n.pitype));
            if (n.pitype == 1 && mode inside {1, 2} && n.ref_width() > 0 &&
                (c.exp_status[0] == `SMB_ST_INVALID_PI) != ref_check)
              tb_log::error($sformatf("%s: model gives %03h with PRCHK %03b", c.name(), c.exp_status[0], prchk));
            send_tracked(c, 24);
          end
    end
    foreach (rule_hits[f]) begin
      tb_log::info($sformatf("%s: %0d commands refused by the ILBRT rule", tb_pi::name(f), rule_hits[f]));
      if (rule_hits[f] == 0) tb_log::error($sformatf("%s: no command refused by the ILBRT rule", tb_pi::name(f)));
    end

    tb_log::info("STC with STS 0, and with STS set");
    for (int nsid = 1; nsid <= 11; nsid++)
      for (int dir = 0; dir < 2; dir++) begin
        tb_ns_cfg n = env.be.ns[nsid-1];
        tb_data_cmd c = ilbrt_cmd(dir ? `SMB_OPC_WRITE : `SMB_OPC_READ, nsid, 1'($urandom), 3'($urandom),
                                  tb_chance(25) ? 1 : 0);
        c.stc = 1;
        if (c.host_meta && dir) model.host_tuples(c);
        model.predict(c);
        if (n.sts == 0 && c.exp_status[0] != `SMB_ST_INVALID_PI)
          tb_log::error($sformatf("%s: model gives %03h for STC with STS 0", c.name(), c.exp_status[0]));
        send_tracked(c, 24);
      end

    tb_log::info("Reads, Writes and Flushes on entries outside the rules");
    for (int nsid = 12; nsid <= 16; nsid++) begin
      for (int dir = 0; dir < 2; dir++) begin
        tb_data_cmd c = model.new_cmd(dir ? `SMB_OPC_WRITE : `SMB_OPC_READ, 1, nsid, 0);
        c.prinfo = 4'($urandom);
        c.stc = tb_chance(50);
        pointer(c, 0);
        model.predict(c);
        if (c.exp_status[0] != `SMB_ST_INVALID_NS)
          tb_log::error($sformatf("namespace %0d: model gives %03h", nsid, c.exp_status[0]));
        send_tracked(c, 24);
      end
      env.drv.submit(env.make_io(`SMB_OPC_FLUSH, 2, nsid, 0));
    end
    finish();
    report_statuses('{`SMB_ST_SUCCESS, `SMB_ST_INVALID_PI, `SMB_ST_INVALID_NS});
  endtask
endclass

// Poison in the last beat of a protected 4 KiB page with 64b Guard
class test_pif_corner_poison_last_beat extends tb_pif_review_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    tb_err_rule rules[$];
    int counts[$];
    tb_data_cmd victims[$];
    bit [63:0] lines[$];
    start();
    model.set_namespace(1, 0, 2, 1, 2, pick_sts(2, 0), BIG);
    model.set_namespace(2, 1, 2, 1, 2, pick_sts(2, 1), BIG);
    model.set_namespace(3, 1, 2, 3, 2, pick_sts(2, 2), BIG);
    bring_up(2);
    arm_slot_watch();
    show_namespaces();

    for (int i = 0; i < 24; i++) begin
      int nsid = 1 + i % 3;
      int count = 1 + (i / 3) % 2;
      bit pract = (i / 6) % 2;
      tb_ns_cfg n = env.be.ns[nsid-1];
      tb_data_cmd c = model.new_cmd(`SMB_OPC_WRITE, 1 + i % 2, nsid,
                                    n.lba4k ? tb_urand_range(1, 15) : tb_urand_range(15, 63));
      bit [63:0] line;

      // Gapless bursts in the second half put the poisoned beat right behind the clean ones
      if (i == 12) begin
        env.host.rvalid_pct = 100;
        env.host.interleave = 0;
      end
      clean_fields(c, pract, 3'($urandom));
      pointer(c, tb_chance(40) ? 3 : (tb_chance(70) ? 0 : 1));
      if (!pract) model.use_meta(c, c.sgl && tb_chance(50));
      if (c.host_meta) model.host_tuples(c);
      model.predict(c);
      line = model.lone_line(c, 1);
      if (line == 0) begin
        tb_log::info($sformatf("%s: no whole last line of a page, sent clean", c.name()));
        send_tracked(c, 12);
        continue;
      end
      if (count == 2) begin
        c.stop = model.page_stop(c, c.offset_of(line));
        c.exp_status.delete();
        c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
      end
      c.shape = $sformatf("%s, PRACT %0d, last line of a page at %h poisoned %0d times", c.shape, pract, line, count);
      rules.push_back(env.host.add_rd_rule(line, line + 63, tb_err_rule::POISON, count));
      counts.push_back(count);
      victims.push_back(c);
      lines.push_back(line);
      send_tracked(c, 12);
      if ((i + 1) % 8 == 0) tb_log::info($sformatf("%0d of 24 submitted", i + 1));
    end
    finish();

    begin
      int retries = 0;
      int fails = 0;
      foreach (rules[i]) begin
        if (rules[i].hits != counts[i])
          tb_log::error($sformatf("%s: poison at %h hit %0d times, expected %0d", victims[i].name(), rules[i].lo,
                                  rules[i].hits, counts[i]));
        if (line_reads.reads_of(lines[i]) < 2)
          tb_log::error($sformatf("%s: poisoned line read %0d times", victims[i].name(),
                                  line_reads.reads_of(lines[i])));
        retries++;
        fails += counts[i] >= 2;
      end
      if (rules.size() < 8) tb_log::error($sformatf("only %0d commands had a last line to poison", rules.size()));
      expect_events(`SMB_EVC_H2D_ROLLBACK, retries);
      expect_events(`SMB_EVC_H2D_FAIL, fails);
    end
    report_statuses('{`SMB_ST_SUCCESS, `SMB_ST_DATA_XFER_ERROR});
  endtask
endclass

// A PRP list chaining on its last entry, with a PRP1 offset and host tuples of 64b Guard
class test_pif_corner_prp_chain_offset extends tb_pif_review_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int chained = 0;
    start();
    model.set_namespace(1, 0, 2, 1, 2, pick_sts(2, 0), BIG);
    model.set_namespace(2, 1, 2, 1, 2, pick_sts(2, 1), BIG);
    model.set_namespace(3, 0, 2, 2, 2, pick_sts(2, 2), BIG);
    bring_up(2);
    arm_slot_watch();
    show_namespaces();

    for (int i = 0; i < 24; i++) begin
      int nsid = 1 + i % 3;
      tb_ns_cfg n = env.be.ns[nsid-1];
      bit [7:0] opc = (i % 2) ? `SMB_OPC_WRITE : `SMB_OPC_READ;
      int nlb = (i < 12) ? (n.lba4k ? 31 : 255) : (n.lba4k ? tb_urand_range(3, 30) : tb_urand_range(24, 250));
      tb_data_cmd c = model.new_cmd(opc, 1 + i % 2, nsid, nlb);
      int offset = (i % 4 < 2) ? 4 * tb_urand_range(1, 1023) : (tb_chance(50) ? 'h004 : 'hFFC);
      clean_fields(c, 0, 3'($urandom));
      model.use_prp(c, offset, 1);
      model.use_meta(c, 0);
      if (opc == `SMB_OPC_WRITE) model.host_tuples(c);

      // A bad guard in the last sector, on a page reached only through the chained list
      if (i % 6 >= 4) begin
        int s = c.sectors() - 1;
        c.prinfo[`SMB_PRCHK_GUARD] = 1;
        if (opc == `SMB_OPC_READ) model.corrupt_stored(nsid - 1, c.slba + 64'(s), tb_pi::flip(n.pif, n.sts, 0));
        else c.tuples[s] ^= tb_pi::flip(n.pif, n.sts, 0);
        c.shape = $sformatf("%s, bad guard in sector %0d", c.shape, s);
      end
      if (c.list_pages.size() >= 2) chained++;
      c.shape = $sformatf("%s, PRP1 offset %03h, %0d list pages", c.shape, offset, c.list_pages.size());
      send_tracked(c, 8);
    end
    finish();
    check_failures();
    tb_log::info($sformatf("%0d of 24 commands chain their PRP list", chained));
    if (chained < 24) tb_log::error($sformatf("only %0d commands chain their PRP list", chained));
    report_statuses('{`SMB_ST_SUCCESS, `SMB_ST_GUARD_ERROR});
  endtask
endclass

function automatic tb_test tb_create_pif_review_test(string name, tb_env env);
  test_pif_g1_full_length t_g1_full_length;
  test_pif_g1_meta_base t_g1_meta_base;
  test_pif_g2_mptr_offsets t_g2_mptr_offsets;
  test_pif_g3_bad_guard_boundary t_g3_bad_guard_boundary;
  test_pif_g4_admission t_g4_admission;
  test_pif_corner_poison_last_beat t_corner_poison_last_beat;
  test_pif_corner_prp_chain_offset t_corner_prp_chain_offset;
  case (name)
    "pif_g1_full_length": begin
      t_g1_full_length = new(env);
      return t_g1_full_length;
    end
    "pif_g1_meta_base": begin
      t_g1_meta_base = new(env);
      return t_g1_meta_base;
    end
    "pif_g2_mptr_offsets": begin
      t_g2_mptr_offsets = new(env);
      return t_g2_mptr_offsets;
    end
    "pif_g3_bad_guard_boundary": begin
      t_g3_bad_guard_boundary = new(env);
      return t_g3_bad_guard_boundary;
    end
    "pif_g4_admission": begin
      t_g4_admission = new(env);
      return t_g4_admission;
    end
    "pif_corner_poison_last_beat": begin
      t_corner_poison_last_beat = new(env);
      return t_corner_poison_last_beat;
    end
    "pif_corner_prp_chain_offset": begin
      t_corner_prp_chain_offset = new(env);
      return t_corner_prp_chain_offset;
    end
    default: return null;
  endcase
endfunction
