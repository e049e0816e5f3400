// Zone Append tests

// Zone Management commands and reports as the host builds and reads them
class tb_zm_kit;
  tb_env env;

  function new(tb_env env);
    this.env = env;
  endfunction

  // Send with its action in Command Dword 13, and for an extension a buffer of ZDES x 64
  // random bytes
  function tb_cmd send(int sqid, int nsid, bit [63:0] slba, bit [7:0] action, bit select_all = 0, int offset = 0);
    tb_cmd c = new();
    set_send(c, sqid, nsid, slba, action, select_all);
    if (c.bytes > 0) begin
      c.build_prps(env.drv.dalloc, env.hmem, offset, 0);
      fill(c);
    end
    return c;
  endfunction

  function void set_send(tb_cmd c, int sqid, int nsid, bit [63:0] slba, bit [7:0] action, bit select_all);
    c.opc = `SMB_OPC_ZONE_SEND;
    c.sqid = sqid;
    c.nsid = nsid;
    c.slba = slba;
    c.fua = 0;
    c.cdw12 = 0;
    c.cdw13 = {23'd0, select_all, action};
    c.bytes = (action == `SMB_ZSA_SET_ZDE) ? 64 * env.be.ns[nsid-1].zdes : 0;
  endfunction

  // Receive of a given length in bytes, a multiple of 4
  function tb_cmd receive(int sqid, int nsid, bit [63:0] slba, bit [7:0] action, int bytes, bit [7:0] filter = 0,
                          bit partial = 1, int offset = 0);
    tb_cmd c = new();
    set_receive(c, sqid, nsid, slba, action, bytes, filter, partial);
    c.build_prps(env.drv.dalloc, env.hmem, offset, 0);
    return c;
  endfunction

  function void set_receive(tb_cmd c, int sqid, int nsid, bit [63:0] slba, bit [7:0] action, int bytes,
                            bit [7:0] filter, bit partial);
    c.opc = `SMB_OPC_ZONE_RECV;
    c.sqid = sqid;
    c.nsid = nsid;
    c.slba = slba;
    c.fua = 0;
    c.cdw12 = 32'(bytes / 4 - 1);
    c.cdw13 = {15'd0, partial, filter, action};
    c.bytes = bytes;
  endfunction

  // Bytes of a report with one descriptor per zone, and its extensions when extended
  function int report_bytes(int nsid, int zones, bit extended);
    int per_zone = `TB_ZONE_DESC_BYTES + (extended ? 64 * env.be.ns[nsid-1].zdes : 0);
    return `TB_ZONE_HEADER_BYTES + zones * per_zone;
  endfunction

  function void fill(tb_cmd c);
    for (int x = 0; x < c.bytes; x++) env.hmem.write_byte(c.host_addr(x), 8'($urandom));
  endfunction

  // Zone as the agent holds it now, without making an entry
  function tb_zone zone_of(int nsid, bit [63:0] zslba);
    tb_zone z = new(zslba);
    z.state = env.be.zone_state(nsid - 1, zslba);
    z.wp = env.be.zone_wp(nsid - 1, zslba);
    z.zdev = env.be.zone_zdev(nsid - 1, zslba);
    env.be.zone_ext(nsid - 1, zslba, z.ext);
    return z;
  endfunction

  // Sample the stop coverage of a Zone Management command
  function void stopped(tb_cmd c, int stop);
    if (env.cov != null && c.zone_mgmt()) env.cov.zm_stop(c.opc, c.action(), stop);
  endfunction

  function bit [7:0] host_byte(tb_cmd c, int x);
    return env.hmem.read_byte(c.host_addr(x));
  endfunction

  function bit [63:0] host_qword(tb_cmd c, int x);
    bit [63:0] q;
    for (int b = 0; b < 8; b++) q[8*b+:8] = host_byte(c, x + b);
    return q;
  endfunction

  // Zone descriptors that a completed Receive left in its host buffer
  function void parse(tb_cmd c, output longint count, output tb_zone zones[$]);
    bit extended = c.cdw13[7:0] == `SMB_ZRA_EXT_REPORT;
    int ext_bytes = extended ? 64 * env.be.ns[c.nsid-1].zdes : 0;
    int x = `TB_ZONE_HEADER_BYTES;
    zones.delete();
    count = longint'(host_qword(c, 0));
    while (x + `TB_ZONE_DESC_BYTES + ext_bytes <= c.bytes && zones.size() < count) begin
      tb_zone z = new(host_qword(c, x + 16));
      z.state = host_byte(c, x + 1) >> 4;
      z.zdev = host_byte(c, x + 2) >> 7;
      z.wp = host_qword(c, x + 24);
      for (int b = 0; b < ext_bytes; b++) z.ext.push_back(host_byte(c, x + `TB_ZONE_DESC_BYTES + b));
      zones.push_back(z);
      x += `TB_ZONE_DESC_BYTES + ext_bytes;
    end
  endfunction

  // Compare a zone as the host read it with the zone expected
  function int compare(tb_zone got, tb_zone want, bit extended, string what);
    string diff = "";
    if (got.state != want.state) diff = {diff, $sformatf(" state %s, expected %s", tb_zone::state_name(got.state),
                                                         tb_zone::state_name(want.state))};
    if (got.wp != want.wp) diff = {diff, $sformatf(" WP %h, expected %h", got.wp, want.wp)};
    if (got.zdev != want.zdev) diff = {diff, $sformatf(" ZDEV %0d, expected %0d", got.zdev, want.zdev)};
    if (extended && want.zdev && got.ext != want.ext) diff = {diff, " extension bytes"};
    if (diff == "") return 0;
    tb_log::error($sformatf("%s: zone %h as the host reads it differs:%s", what, got.zslba, diff));
    return 1;
  endfunction
endclass

// Back-end rules that need the SQ of a command, which no descriptor carries, and the
// Zone Management fields of each command descriptor against its SQE
class tb_zm_port_watch extends tb_be_observer;
  tb_scoreboard sb;
  tb_cmd send_of_tag[int];
  longint sq_stop_t[int];
  longint cpl_t[int];
  bit [10:0] cpl_status[int];
  int descs_checked;
  int sends_stopped;
  int late_sends;
  int errors;

  function new(tb_scoreboard sb);
    this.sb = sb;
  endfunction

  virtual function void on_desc(bit [127:0] d, longint now);
    int tag = d[`SMB_DESC_TAG];
    bit [7:0] opc = d[`SMB_DESC_OPC];
    case (d[`SMB_DESC_TYPE])
      `SMB_DT_CMD: begin
        send_of_tag.delete(tag);
        sq_stop_t.delete(tag);
        if (opc != `SMB_OPC_ZONE_SEND && opc != `SMB_OPC_ZONE_RECV) return;
        if (!sb.by_tag.exists(tag) || sb.by_tag[tag].opc != opc) return;
        check_fields(sb.by_tag[tag], d);
        if (opc == `SMB_OPC_ZONE_SEND) send_of_tag[tag] = sb.by_tag[tag];
      end
      `SMB_DT_ABORT_SQ: begin
        foreach (send_of_tag[t])
          if (send_of_tag[t].sqid == int'(d[`SMB_DESC_SQID]) && !sq_stop_t.exists(t)) sq_stop_t[t] = now;
      end
      `SMB_DT_QUIESCE: begin
        send_of_tag.delete();
        sq_stop_t.delete();
      end
      default: ;
    endcase
  endfunction

  // An abort-SQ taken in the cycle of the completion came too late for the back end
  virtual function void on_cpl(bit [95:0] w, longint now);
    int tag = w[`SMB_CPL_TAG];
    if (w[`SMB_CPL_QUIESCE]) return;
    if (sb.by_tag.exists(tag)) begin
      cpl_t[sb.by_tag[tag].serial] = now;
      cpl_status[sb.by_tag[tag].serial] = w[`SMB_CPL_STATUS];
    end
    if (!send_of_tag.exists(tag)) return;
    if (sq_stop_t.exists(tag) && sq_stop_t[tag] < now) begin
      sends_stopped++;
      if (w[`SMB_CPL_STATUS] == `SMB_ST_SUCCESS) begin
        late_sends++;
        tb_log::error($sformatf("back end: %s on tag %0d succeeded at cycle %0d after the abort-SQ of its SQ at %0d",
                                send_of_tag[tag].name(), tag, now, sq_stop_t[tag]));
      end
    end
    send_of_tag.delete(tag);
    sq_stop_t.delete(tag);
  endfunction

  // Say what was checked, and fail a run whose Zone Management descriptors were never seen
  function void summary();
    tb_log::info($sformatf("port rules: %0d Zone Management descriptors checked, %0d Sends dropped for an abort-SQ",
                           descs_checked, sends_stopped));
    if (descs_checked == 0) tb_log::error("no Zone Management descriptor was matched to its command");
  endfunction

  // Length in dwords (0-based) and Command Dword 13 as the SQE gives them, the namespace
  // bits as for every command, and FUA and bit 31 clear
  function void check_fields(tb_cmd c, bit [127:0] d);
    bit [511:0] e = c.sqe();
    tb_ns_cfg n = sb.ref_model.ns[c.nsid-1];
    bit [7:0] action = e[`SMB_SQE_ZACT];
    int dwords = 0;
    string what = "";
    descs_checked++;
    if (c.opc == `SMB_OPC_ZONE_RECV) dwords = int'(e[`SMB_SQE_NUMD]);
    else if (action == `SMB_ZSA_SET_ZDE) dwords = n.zdes * 16 - 1;
    if (d[`SMB_DESC_ZDW] != 15'(dwords)) what = {what, $sformatf(" length %0d (expected %0d)", d[`SMB_DESC_ZDW], dwords)};
    if (d[`SMB_DESC_ZCDW13] != e[`SMB_SQE_ZCDW13]) what = {what, " CDW13"};
    if (d[`SMB_DESC_SLBA] != e[`SMB_SQE_SLBA]) what = {what, " SLBA"};
    if (d[`SMB_DESC_NSID] != 4'(c.nsid - 1)) what = {what, " nsid"};
    if (d[`SMB_DESC_LBA4K] != n.lba4k) what = {what, " lba4k"};
    if (d[`SMB_DESC_PITYPE] != 2'(n.pitype)) what = {what, " pitype"};
    if (d[`SMB_DESC_FUA] || d[31]) what = {what, " FUA or bit 31"};
    if (what != "") begin
      errors++;
      tb_log::error($sformatf("%s: Zone Management descriptor fields differ:%s (%h)", c.name(), what, d));
    end
  endfunction
endclass

class tb_zone_test extends tb_data_test;
  tb_cmd appends[$];
  bit [63:0] wp_start[16][bit [63:0]];

  function new(tb_env env);
    super.new(env);
    watchdog = 6_000_000;
  endfunction

  // Move a command behind a waiting twin, because the scoreboard cannot tell twins on
  // different SQs apart
  function void join_twin(tb_cmd c);
    int twin = env.sb.zm_twin_sq(c);
    if (twin >= 0) c.sqid = twin;
  endfunction

  // Load a zoned namespace of one format at the next bring-up
  function void zoned(int nsid, bit lba4k, int ms, int pitype, int pif, int zsze, bit [63:0] size = 64'h1_0000_0000);
    int sts = (pitype == 0) ? 0 : tb_urand_range(tb_pi::sts_min(pif), tb_pi::sts_max(pif));
    model.set_namespace(nsid, lba4k, ms, pitype, pif, sts, size);
    env.zoned_namespace(nsid, zsze);
  endfunction

  function bit [63:0] zone_start(int nsid, int index);
    return 64'(index) << env.be.ns[nsid-1].zsze;
  endfunction

  // Note a zone's write pointer before the test first appends to it
  function void note_zone(int nsid, bit [63:0] zslba);
    if (!wp_start[nsid-1].exists(zslba)) wp_start[nsid-1][zslba] = env.be.write_pointer(nsid - 1, zslba);
  endfunction

  // Outstanding appends are told apart by namespace, ZSLBA and NLB, so pick an NLB that
  // no outstanding append to the zone uses
  function int free_nlb(int nsid, bit [63:0] zslba, int lo, int hi, int want);
    int nlb = want;
    for (int tries = 0; tries <= hi - lo; tries++) begin
      bit busy = 0;
      foreach (appends[i])
        if (!appends[i].cqe_seen && !appends[i].cancelled && appends[i].nsid == nsid && appends[i].slba == zslba &&
            appends[i].nlb == nlb)
          busy = 1;
      if (!busy) return nlb;
      nlb = (nlb >= hi) ? lo : nlb + 1;
    end
    return -1;
  endfunction

  // Zone Append with its pointers and host metadata
  function tb_data_cmd append_cmd(int sqid, int nsid, bit [63:0] zslba, int nlb, bit pract, bit sgl);
    tb_data_cmd c = model.new_cmd(`SMB_OPC_ZONE_APPEND, sqid, nsid, nlb);
    tb_ns_cfg n = env.be.ns[nsid-1];
    c.slba = zslba;
    if (n.pitype != 0) begin
      env.ref_model.default_pi_fields(c);
      c.prinfo[3] = pract;
      c.piremap = n.pitype == 1 || (n.pitype == 2 && tb_chance(50));
      if (n.pitype == 3) c.prinfo[`SMB_PRCHK_REF] = 1'b0;
    end
    if (sgl) model.use_sgl(c, tb_urand_range(1, 16), 0, 0, tb_urand_range(1, 6));
    else model.use_prp(c, tb_chance(50) ? 4 * tb_urand_range(0, 1023) : 0, tb_chance(20));
    if (n.has_meta() && (n.pitype == 0 || !pract)) model.use_meta(c, sgl && tb_chance(50));
    if (c.host_meta) model.host_tuples(c);
    c.shape = $sformatf("%s, %0d sectors, PRACT %0d, PIREMAP %0d", sgl ? "SGL" : "PRP", nlb + 1, c.prinfo[3],
                        c.piremap);
    note_zone(nsid, zslba);
    return c;
  endfunction

  task send_append(tb_cmd c, int limit = 24);
    tb_data_cmd d;
    wait_room(limit);
    appends.push_back(c);
    if ($cast(d, c)) model.submit(d);
    else begin
      env.ref_model.predict(c);
      env.drv.submit(c);
    end
  endtask

  function bit [63:0] cqe_lba(tb_cmd c);
    return {c.cqe[`SMB_CQE_DW1], c.cqe[`SMB_CQE_DW0]};
  endfunction

  // Successful appends lie in their zones, apart from each other, and each zone's write
  // pointer moved by exactly their sectors
  function void check_zones(output int placed, output int refused);
    bit [63:0] moved[16][bit [63:0]];
    int owner[16][bit [63:0]];
    int errors = 0;
    placed = 0;
    refused = 0;
    foreach (appends[i]) begin
      tb_cmd c = appends[i];
      tb_ns_cfg n = env.be.ns[c.nsid-1];
      bit [10:0] status;
      bit [63:0] lba;
      bit [63:0] first;
      if (c.cancelled || !c.cqe_seen) continue;
      status = c.cqe[123:113];
      lba = cqe_lba(c);
      if (status != `SMB_ST_SUCCESS) begin
        refused++;
        continue;
      end
      placed++;
      first = c.slba + wp_start[c.nsid-1][c.slba];
      if (lba < first || lba + 64'(c.nlb + 1) > c.slba + n.capacity()) begin
        if (errors++ < 5)
          tb_log::error($sformatf("%s: LBA %h lies outside the free part %h to %h of its zone", c.name(), lba, first,
                                  c.slba + n.capacity()));
        continue;
      end
      for (int s = 0; s <= c.nlb; s++) begin
        if (owner[c.nsid-1].exists(lba + 64'(s))) begin
          if (errors++ < 5)
            tb_log::error($sformatf("%s: LBA %h was also assigned to cmd#%0d", c.name(), lba + 64'(s),
                                    owner[c.nsid-1][lba+64'(s)]));
          break;
        end
        owner[c.nsid-1][lba+64'(s)] = c.serial;
      end
      if (!moved[c.nsid-1].exists(c.slba)) moved[c.nsid-1][c.slba] = 0;
      moved[c.nsid-1][c.slba] += 64'(c.nlb + 1);
    end
    foreach (wp_start[n]) begin
      foreach (wp_start[n][z]) begin
        bit [63:0] want = wp_start[n][z] + (moved[n].exists(z) ? moved[n][z] : 64'd0);
        bit [63:0] got = env.be.write_pointer(n, z);
        if (got != want)
          tb_log::error($sformatf("namespace %0d zone %h: write pointer %0d, expected %0d from %0d successful appends",
                                  n + 1, z, got, want, placed));
      end
    end
  endfunction

  // The back end keeps the slot's tuples, with reference tags moved by LBA - ZSLBA on a remap
  function void check_tuples();
    int errors = 0;
    int compared = 0;
    foreach (appends[i]) begin
      tb_data_cmd c;
      tb_ns_cfg n = env.be.ns[appends[i].nsid-1];
      if (!$cast(c, appends[i]) || c.cancelled || !c.cqe_seen || c.cqe[123:113] != 0) continue;
      if (n.pitype == 0 || !n.has_meta()) continue;
      for (int s = 0; s <= c.nlb; s++) begin
        bit [63:0] lba = cqe_lba(c) + 64'(s);
        bit [127:0] want = model.slot_tuple(c, s);
        bit [127:0] got;
        if (c.piremap && n.pitype != 3) want = tb_pi::remap(n.pif, n.sts, want, cqe_lba(c) - c.slba);
        got = env.be.zone_tuples[c.nsid-1].exists(lba) ? env.be.zone_tuples[c.nsid-1][lba] : '0;
        compared++;
        if (got != want && errors++ < 5)
          tb_log::error($sformatf("%s: tuple stored for LBA %h is %h, expected %h", c.name(), lba, got, want));
      end
    end
    tb_log::info($sformatf("%0d stored tuples compared", compared));
  endfunction

  task zone_bring_up(int queue_count = 3);
    env.drv.cc_css = 3'(SMB_CC_CSS_ALL);
    bring_up(queue_count);
  endtask

  task zone_finish();
    int placed;
    int refused;
    env.drain(1_000_000);
    model.final_check();
    check_zones(placed, refused);
    check_tuples();
    tb_log::info($sformatf("%0d Zone Appends placed, %0d refused", placed, refused));
  endtask
endclass

// Zone Appends of every size, format and pointer kind
class test_zone_append extends tb_zone_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int nsids[$];
    start();
    backpressure();

    tb_log::info("zoned namespaces: plain, metadata, and PI types 1 to 3 in each format");
    zoned(1, 0, 0, 0, 0, 12);
    zoned(2, 1, 0, 0, 0, 10);
    zoned(3, 0, 1, 0, 0, 12);
    zoned(4, 1, 2, 0, 0, 10);
    for (int pif = 0; pif < 3; pif++)
      for (int pitype = 1; pitype <= 3; pitype++) begin
        int nsid = 5 + 3 * pif + pitype - 1;
        bit lba4k = (pif + pitype) % 2;
        zoned(nsid, lba4k, 1, pitype, pif, lba4k ? 10 : 12);
      end
    for (int nsid = 1; nsid <= 13; nsid++) begin
      nsids.push_back(nsid);
      tb_log::info($sformatf("namespace %0d: %s, zones of %0d LBAs", nsid, env.be.ns[nsid-1].describe(),
                             env.be.ns[nsid-1].zone_size()));
    end
    zone_bring_up(3);

    tb_log::info("appends of 8 sectors up to 128 KiB, PRACT set and clear, PRP and SGL");
    for (int round = 0; round < 8; round++) begin
      nsids.shuffle();
      foreach (nsids[k]) begin
        int nsid = nsids[k];
        int hi = env.be.ns[nsid-1].lba4k ? 31 : 255;
        int want = (round == 0) ? 7 : (round == 1) ? hi : tb_urand_range(7, hi);
        bit [63:0] zslba = zone_start(nsid, 1 + round % 3);
        int nlb = free_nlb(nsid, zslba, 7, hi, want);
        if (nlb < 0) continue;
        send_append(append_cmd(1 + (k + round) % 3, nsid, zslba, nlb, round % 2 == 0, (round / 2) % 2 == 1));
      end
    end
    zone_finish();
  endtask
endclass

// Every admission status of a Zone Append, in the order of the checks
class test_zone_admission extends tb_zone_test;
  tb_data_cmd cases[$];
  bit [10:0] wants[$];

  function new(tb_env env);
    super.new(env);
  endfunction

  // Compare the model with the case's status, then send the command
  task expect_case(tb_data_cmd c, bit [10:0] want, string what);
    model.predict(c);
    c.shape = what;
    if (c.exp_status[0] != want)
      tb_log::error($sformatf("%s: the model predicts %03h, the case expects %03h", what, c.exp_status[0], want));
    c.exp_status.delete();
    c.exp_status.push_back(want);
    c.reaches_be = want == `SMB_ST_SUCCESS;
    cases.push_back(c);
    wants.push_back(want);
    if (c.opc == `SMB_OPC_ZONE_APPEND && want == `SMB_ST_SUCCESS) appends.push_back(c);
    tb_log::info($sformatf("case: %s, expect %03h", what, want));
    model.submit(c);
    env.drv.wait_cycles(tb_urand_range(0, 200));
  endtask

  function tb_data_cmd append(int nsid, bit [63:0] zslba, int nlb);
    return append_cmd(1, nsid, zslba, nlb, 1, 0);
  endfunction

  task zasl_edges(int nsid);
    tb_data_cmd c;
    int sector = env.be.ns[nsid-1].sector_bytes();
    for (int zasl = 0; zasl <= 6; zasl++) begin
      int limit = (zasl >= 1 && zasl <= 4) ? (4096 << zasl) / sector : `SMB_MDTS_BYTES / sector;
      bit [63:0] zslba = zone_start(nsid, 3 + zasl % 4);
      env.fw.set_zasl(zasl == 6 ? 15 : zasl);
      c = append(nsid, zslba, limit - 1);
      expect_case(c, `SMB_ST_SUCCESS, $sformatf("ZASL %0d, %0d sectors of %0d bytes", env.fw.zasl, limit, sector));
      c = append(nsid, zslba, limit);
      expect_case(c, `SMB_ST_INVALID_FIELD, $sformatf("ZASL %0d, %0d sectors of %0d bytes", env.fw.zasl, limit + 1,
                                                      sector));
      env.drain(200_000);
    end
    env.fw.set_zasl(0);
  endtask

  virtual task body();
    tb_data_cmd c;
    bit ok;
    longint cycles;
    bit [63:0] zone;
    start();

    // Namespace 1 is plain and not zoned. Namespace 2 holds exactly 8 zones of 512 LBAs.
    model.set_namespace(1, 0, 0, 0, 0, 0);
    zoned(2, 0, 0, 0, 0, 9, 64'd4096);
    zoned(3, 1, 0, 0, 0, 8);
    zoned(4, 0, 1, 1, 0, 10);
    zoned(5, 1, 1, 2, 2, 8);
    zoned(6, 0, 1, 3, 1, 10);
    model.set_namespace(7, 0, 1, 1, 0, 0);
    model.set_namespace(8, 1, 1, 3, 0, 0);
    zoned(9, 0, 1, 1, 0, 10);
    env.be.ns[8].sts = 0;
    zone_bring_up(2);
    zone = zone_start(2, 1);

    tb_log::info("opcode, FUSE and namespace");
    c = append(1, 0, 7);
    expect_case(c, `SMB_ST_INVALID_OPCODE, "Zone Append on a namespace that is not zoned");
    c = append(1, 0, 7);
    c.fuse = 2'b01;
    expect_case(c, `SMB_ST_INVALID_FIELD, "FUSE set on a namespace that is not zoned");
    c = append(2, zone, 7);
    c.nsid = 17;
    expect_case(c, `SMB_ST_INVALID_NS, "NSID 17");
    c = append(2, zone, 7);
    c.nsid = 32'hFFFF_FFFF;
    expect_case(c, `SMB_ST_INVALID_NS, "NSID FFFFFFFFh");
    c = append(1, 0, 7);
    c.opc = 8'h79;
    expect_case(c, `SMB_ST_INVALID_OPCODE, "Zone Management Send on a namespace that is not zoned");
    c = append(1, 0, 7);
    c.opc = 8'h7A;
    expect_case(c, `SMB_ST_INVALID_OPCODE, "Zone Management Receive on a namespace that is not zoned");
    c = append(2, zone, 7);
    expect_case(c, `SMB_ST_SUCCESS, "Zone Append to zone 1");

    tb_log::info("range and ZSLBA");
    c = append(2, zone_start(2, 7), 255);
    expect_case(c, `SMB_ST_SUCCESS, "256 LBAs into the last zone");
    c = append(2, zone_start(2, 8), 7);
    expect_case(c, `SMB_ST_LBA_RANGE, "ZSLBA equal to the namespace size");
    c = append(2, zone_start(2, 8) + 1, 7);
    expect_case(c, `SMB_ST_LBA_RANGE, "ZSLBA past the namespace size and misaligned");
    c = append(2, 64'h1_0000_0000, 7);
    expect_case(c, `SMB_ST_LBA_RANGE, "ZSLBA far past the namespace size");
    c = append(2, zone + 1, 7);
    expect_case(c, `SMB_ST_INVALID_FIELD, "ZSLBA one past a zone start");
    c = append(2, zone + 511, 7);
    expect_case(c, `SMB_ST_INVALID_FIELD, "ZSLBA one before a zone start");
    c = append(3, zone_start(3, 2) + 128, 3);
    expect_case(c, `SMB_ST_INVALID_FIELD, "ZSLBA in the middle of a 4 KiB zone");
    c = append(2, zone + 1, 7);
    c.prp1[1:0] = 2'b10;
    expect_case(c, `SMB_ST_INVALID_FIELD, "misaligned ZSLBA before a PRP offset");
    c = append(3, zone_start(3, 2), 32);
    expect_case(c, `SMB_ST_INVALID_FIELD, "33 sectors of 4 KiB, past MDTS");
    c = append(2, zone, 7);
    c.psdt = 2'b11;
    expect_case(c, `SMB_ST_INVALID_FIELD, "PSDT 11b");
    c = append(2, zone, 7);
    c.prp1[1:0] = 2'b01;
    expect_case(c, `SMB_ST_PRP_OFFSET, "PRP1 offset not dword aligned");

    tb_log::info("ZASL edges");
    zasl_edges(2);
    zasl_edges(3);
    env.fw.set_zasl(1);
    c = append(2, zone + 3, 31);
    expect_case(c, `SMB_ST_INVALID_FIELD, "misaligned ZSLBA and data over ZASL");
    c = append(2, zone_start(2, 9), 31);
    expect_case(c, `SMB_ST_LBA_RANGE, "ZSLBA out of range and data over ZASL");
    env.fw.set_zasl(0);

    tb_log::info("protection information");
    c = append(4, zone_start(4, 1), 7);
    c.piremap = 0;
    expect_case(c, `SMB_ST_INVALID_PI, "type 1 with PIREMAP clear");
    c = append(4, zone_start(4, 1), 7);
    expect_case(c, `SMB_ST_SUCCESS, "type 1 with PIREMAP set");
    c = append(4, zone_start(4, 1), 8);
    c.prinfo[`SMB_PRCHK_REF] = 1;
    env.ref_model.set_pi_field(c, env.be.ns[3].stag, zone_start(4, 1) + 8);
    expect_case(c, `SMB_ST_INVALID_PI, "type 1 with ILBRT not the ZSLBA");
    c = append(4, zone_start(4, 1), 9);
    c.prinfo[`SMB_PRCHK_REF] = 0;
    env.ref_model.set_pi_field(c, env.be.ns[3].stag, zone_start(4, 1) + 8);
    c.piremap = 1;
    expect_case(c, `SMB_ST_SUCCESS, "type 1 with ILBRT not the ZSLBA and PRCHK reference clear");
    c = append(4, zone_start(4, 1) + 1, 7);
    c.piremap = 0;
    expect_case(c, `SMB_ST_INVALID_FIELD, "type 1 with PIREMAP clear and a misaligned ZSLBA");
    c = append(5, zone_start(5, 1), 7);
    c.piremap = 0;
    expect_case(c, `SMB_ST_SUCCESS, "type 2 with PIREMAP clear");
    c = append(5, zone_start(5, 1), 6);
    c.piremap = 1;
    expect_case(c, `SMB_ST_SUCCESS, "type 2 with PIREMAP set");
    c = append(6, zone_start(6, 1), 7);
    c.piremap = 1;
    expect_case(c, `SMB_ST_INVALID_PI, "type 3 with PIREMAP set");
    c = append(6, zone_start(6, 1), 7);
    c.piremap = 0;
    expect_case(c, `SMB_ST_SUCCESS, "type 3 with PIREMAP clear");
    c = append(9, zone_start(9, 1), 7);
    c.stc = 1;
    expect_case(c, `SMB_ST_INVALID_PI, "STC set with STS 0");
    c = append(3, zone_start(3, 3), 7);
    c.piremap = 1;
    expect_case(c, `SMB_ST_SUCCESS, "PIREMAP set on PI type 0");

    tb_log::info("PIREMAP on Reads and Writes");
    c = model.new_cmd(`SMB_OPC_WRITE, 1, 8, 3);
    c.prinfo = 4'b1000;
    c.piremap = 1;
    model.use_prp(c, 0, 0);
    expect_case(c, `SMB_ST_SUCCESS, "Write on PI type 3 with PIREMAP set");
    c = model.new_cmd(`SMB_OPC_WRITE, 1, 7, 3);
    c.prinfo[3] = 1;
    c.piremap = 0;
    model.use_prp(c, 0, 0);
    expect_case(c, `SMB_ST_SUCCESS, "Write on PI type 1 with PIREMAP clear");
    c = model.new_cmd(`SMB_OPC_WRITE, 1, 4, 3);
    c.prinfo[3] = 1;
    c.piremap = 1;
    model.use_prp(c, 0, 0);
    expect_case(c, `SMB_ST_SUCCESS, "Write on a zoned PI type 1 namespace with PIREMAP set");
    c = model.new_cmd(`SMB_OPC_READ, 1, 8, 3);
    c.prinfo = 4'b1000;
    c.piremap = 1;
    model.use_prp(c, 0, 0);
    expect_case(c, `SMB_ST_SUCCESS, "Read on PI type 3 with PIREMAP set");
    env.drain(400_000);

    tb_log::info("CC.CSS other than 110b");
    for (int k = 0; k < 2; k++) begin
      bit [2:0] css = (k == 0) ? 3'b000 : 3'b111;
      env.disable_controller(40000, cycles);
      env.sb.writes_forbidden = 0;
      env.drv.cc_css = css;
      env.drv.enable(32, 32, 0, ok);
      env.create_io_queues(2, 64, 64, 4);
      c = append(2, zone_start(2, 2), 7);
      expect_case(c, `SMB_ST_INVALID_OPCODE, $sformatf("Zone Append with CC.CSS %03b", css));
      c = append(2, zone_start(2, 2), 7);
      c.nsid = 20;
      expect_case(c, `SMB_ST_INVALID_NS, $sformatf("Zone Append to NSID 20 with CC.CSS %03b", css));
      c = model.new_cmd(`SMB_OPC_WRITE, 2, 2, 7);
      c.slba = zone_start(2, 2) + 64'(8 * k);
      model.use_prp(c, 0, 0);
      expect_case(c, `SMB_ST_SUCCESS, $sformatf("Write to a zoned namespace with CC.CSS %03b", css));
      env.drain(200_000);
    end
    zone_finish();

    foreach (cases[i])
      if (cases[i].cqe_seen && cases[i].cqe[123:113] != wants[i])
        tb_log::error($sformatf("case %s: status %03h, expected %03h", cases[i].shape, cases[i].cqe[123:113],
                                wants[i]));
    tb_log::info($sformatf("%0d admission cases", cases.size()));
  endtask
endclass

// Appends to several zones mixed with Reads, Writes and Zone Management commands, with
// host and DRAM errors
class test_zone_mix extends tb_zone_test;
  localparam int SEND_NSID = 4;
  localparam int SEND_ZONES = 16;

  int zone_nsids[$];
  tb_zm_kit kit;
  tb_zm_port_watch port_watch;
  int zm_count[string];

  function new(tb_env env);
    super.new(env);
    max_nlb_512 = 63;
    max_nlb_4k = 7;
    kit = new(env);
    port_watch = new(env.sb);
    env.be.observers.push_back(port_watch);
  endfunction

  // Report of a few zones from a random one onward, of any kind, filter and length. Its
  // bytes are checked against the back end's report as they reach the host.
  function tb_cmd random_receive(int sqid);
    int nsid = tb_chance(50) ? SEND_NSID : zone_nsids[$urandom % zone_nsids.size()];
    bit extended = env.be.ns[nsid-1].zdes != 0 && tb_chance(50);
    bit [7:0] filters[$] = '{8'h0, 8'h1, 8'h2, 8'h3, 8'h4, 8'h5, 8'h6, 8'h7};
    bit [63:0] zslba = (nsid == SEND_NSID) ? zone_start(nsid, $urandom % SEND_ZONES) : zone_start(nsid, 98 + $urandom % 6);
    int bytes = 4 * tb_urand_range(1, kit.report_bytes(nsid, 8, extended) / 4);
    tb_cmd c = kit.receive(sqid, nsid, zslba, extended ? `SMB_ZRA_EXT_REPORT : `SMB_ZRA_REPORT, bytes,
                           filters[$urandom % filters.size()], tb_chance(50), 4 * tb_urand_range(0, 1023));
    zm_count[extended ? "Extended Report Zones" : "Report Zones"]++;
    return c;
  endfunction

  // Send of any action to the zones kept for Sends, Select All now and then
  function tb_cmd random_send(int sqid);
    bit [7:0] actions[$] = '{`SMB_ZSA_CLOSE, `SMB_ZSA_FINISH, `SMB_ZSA_OPEN, `SMB_ZSA_RESET, `SMB_ZSA_SET_ZDE};
    bit [7:0] action = tb_chance(4) ? `SMB_ZSA_OFFLINE : actions[$urandom % actions.size()];
    bit select_all = action != `SMB_ZSA_SET_ZDE && action != `SMB_ZSA_OFFLINE && tb_chance(10);
    tb_cmd c = kit.send(sqid, SEND_NSID, zone_start(SEND_NSID, $urandom % SEND_ZONES), action, select_all,
                        4 * tb_urand_range(0, 1023));
    zm_count[$sformatf("Send %02h%s", action, select_all ? " with Select All" : "")]++;
    return c;
  endfunction

  // Every zone as the host reads it agrees with the back end
  task read_zones(int nsid, int first, int count);
    bit extended = env.be.ns[nsid-1].zdes != 0;
    tb_cmd r = kit.receive(1, nsid, zone_start(nsid, first), extended ? `SMB_ZRA_EXT_REPORT : `SMB_ZRA_REPORT,
                           kit.report_bytes(nsid, count, extended));
    longint total;
    tb_zone got[$];
    int wrong = 0;
    int waited = 0;
    env.drv.submit(r);
    while (!r.done && waited < 200000) begin
      env.drv.wait_cycles(20);
      waited += 20;
    end
    if (!r.cqe_seen || r.cqe[123:113] != `SMB_ST_SUCCESS) begin
      tb_log::error($sformatf("namespace %0d: report of %0d zones completed with %03h", nsid, count, r.cqe[123:113]));
      return;
    end
    kit.parse(r, total, got);
    if (got.size() != count || total != count)
      tb_log::error($sformatf("namespace %0d: partial report counts %0d zones and holds %0d descriptors, expected %0d",
                              nsid, total, got.size(), count));
    foreach (got[i]) wrong += kit.compare(got[i], kit.zone_of(nsid, got[i].zslba), extended, "zone_mix");
    tb_log::info($sformatf("namespace %0d: %0d zones read back, %0d differ from the back end", nsid, got.size(), wrong));
  endtask

  virtual task body();
    bit [63:0] lo = 64'h0000_0040_0000_0000;
    bit [63:0] hi = 64'h0000_007F_FFFF_FFFF;
    int count = 0;
    env.hw_reset();
    env.sb.infer_read_errors = 1;
    env.be.abort_pct = 5;
    void'(env.dram.add_wr_rule(0, 64'hFF_FFFF_FFFF, tb_err_rule::SLVERR, -1, 10));
    void'(env.host.add_wr_rule(lo, hi, tb_err_rule::SLVERR, -1, 10));
    void'(env.host.add_rd_rule(lo, hi, tb_err_rule::POISON, -1, 2));

    // Namespace 1 is 512 B plain, 3 PI type 1 and 6 PI type 3 on 4 KiB. Zones of namespace 1
    // hold only 700 LBAs, so some appends meet the zone's end.
    env.zoned_namespace(1, 12, 700, 2);
    env.zoned_namespace(3, 12);
    env.zoned_namespace(6, 9);
    env.zoned_namespace(SEND_NSID, 6, 0, 1);
    zone_nsids = '{1, 3, 6};
    nsids = '{1, 2, 3, 4, 5, 6};
    env.drv.cc_css = 3'(SMB_CC_CSS_ALL);
    env.bringup(0, 4);
    env.create_io_queues(4, 64, 64, 4);
    queues = '{1, 2, 3, 4};

    tb_log::info("appends to three zones of each zoned namespace among Reads and Writes");
    for (int i = 0; i < 360; i++) begin
      int sqid = queues[$urandom % queues.size()];
      wait_room(48);
      if (tb_chance(45)) begin
        int nsid = zone_nsids[$urandom % zone_nsids.size()];
        tb_ns_cfg n = env.be.ns[nsid-1];
        int hi_nlb = n.lba4k ? 15 : 63;
        bit [63:0] zslba = zone_start(nsid, 100 + $urandom % 3);
        int nlb = free_nlb(nsid, zslba, 0, hi_nlb, tb_urand_range(0, hi_nlb));
        tb_cmd c;
        if (nlb < 0) continue;
        note_zone(nsid, zslba);
        c = env.make_append(sqid, nsid, zslba, nlb, tb_chance(50) ? 4 * tb_urand_range(0, 1023) : 0);
        send_append(c, 48);
        count++;
      end else if (tb_chance(25)) begin
        tb_cmd c = tb_chance(50) ? random_receive(sqid) : random_send(sqid);
        join_twin(c);
        env.drv.submit(c);
      end else begin
        tb_cmd c = random_cmd(sqid);
        env.ref_model.predict(c);
        env.drv.submit(c);
      end
      if (tb_chance(10)) env.drv.wait_cycles(tb_urand_range(0, 300));
    end
    env.drain(1_000_000);
    begin
      int placed;
      int refused;
      check_zones(placed, refused);
      tb_log::info($sformatf("%0d appends sent, %0d placed, %0d refused", count, placed, refused));
      if (placed == 0) tb_log::error("no append was placed");
    end
    foreach (zm_count[kind]) tb_log::info($sformatf("%0d %s", zm_count[kind], kind));
    port_watch.summary();
    tb_log::info($sformatf("back end: %0d Sends and %0d reports carried out", env.be.zm_sends_done,
                           env.be.zm_reports_done));
    if (env.be.zm_sends_done == 0 || env.be.zm_reports_done == 0)
      tb_log::error("no Send or no report was carried out");
    tb_log::info($sformatf("injected: host read %0d, host write %0d, DRAM write %0d", env.host.rd_rules[0].hits,
                           env.host.wr_rules[0].hits, env.dram.wr_rules[0].hits));

    // Read the zones back without host or back-end errors
    env.be.abort_pct = 0;
    env.host.rd_rules.delete();
    env.host.wr_rules.delete();
    read_zones(SEND_NSID, 0, SEND_ZONES);
    foreach (zone_nsids[k]) read_zones(zone_nsids[k], 98, 6);
    env.drain(200000);
  endtask
endclass

// Zone statuses of the back end reach the host unchanged
class test_zone_status extends tb_zone_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  task one(int nsid, bit [63:0] zslba, int nlb, bit [10:0] want, string what);
    tb_cmd c = env.make_append(1, nsid, zslba, nlb);
    note_zone(nsid, zslba);
    send_append(c);
    env.drv.wait_done(c);
    if (!c.cqe_seen) return;
    if (c.cqe[123:113] != want)
      tb_log::error($sformatf("%s: %s completed with %03h, expected %03h", c.name(), what, c.cqe[123:113], want));
    if (want != `SMB_ST_SUCCESS && cqe_lba(c) != 0)
      tb_log::error($sformatf("%s: %s carries LBA %h, expected 0", c.name(), what, cqe_lba(c)));
    tb_log::info($sformatf("%s: status %03h, LBA %h", what, c.cqe[123:113], cqe_lba(c)));
  endtask

  virtual task body();
    bit [10:0] statuses[$];
    int placed;
    int refused;
    env.hw_reset();
    env.zoned_namespace(1, 12);
    env.zoned_namespace(2, 6, 40);
    env.zoned_namespace(3, 12);
    env.drv.cc_css = 3'(SMB_CC_CSS_ALL);
    env.bringup(0, 4);
    env.create_io_queues(2, 64, 64, 4);

    tb_log::info("forced statuses B8h to BFh");
    for (int sc = 'hB8; sc <= 'hBF; sc++) statuses.push_back({3'd1, 8'(sc)});
    foreach (statuses[k]) begin
      int nsid = (k % 2) ? 3 : 1;
      bit [63:0] zslba = zone_start(nsid, 20 + k);
      env.be.force_zone_status(nsid - 1, zslba, statuses[k]);
      one(nsid, zslba, tb_urand_range(0, 15), statuses[k], $sformatf("forced status %03h", statuses[k]));
      env.be.force_zone_status(nsid - 1, zslba, `SMB_ST_SUCCESS);
      one(nsid, zslba, 3, `SMB_ST_SUCCESS, "the same zone once cleared");
    end

    tb_log::info("capacity of 40 LBAs in a zone of 64");
    one(2, zone_start(2, 3), 31, `SMB_ST_SUCCESS, "32 LBAs into an empty zone");
    one(2, zone_start(2, 3), 15, `TB_ST_ZONE_BOUNDARY, "16 LBAs with 8 left");
    one(2, zone_start(2, 3), 7, `SMB_ST_SUCCESS, "8 LBAs with 8 left");
    one(2, zone_start(2, 3), 0, `TB_ST_ZONE_FULL, "1 LBA into a full zone");

    tb_log::info("Abort of a Zone Append held at the back end after its data-done");
    for (int k = 0; k < 3; k++) begin
      bit [63:0] zslba = zone_start(1, 40 + k);
      tb_cmd c = env.make_append(1 + k % 2, 1, zslba, 8 * k + 7);
      bit [31:0] value;
      int waited = 0;
      env.be.hold = 1;
      send_append(c);
      while (!c.dd_seen && waited < 100000) begin
        env.drv.wait_cycles(16);
        waited += 16;
      end
      if (!c.dd_seen) tb_log::error($sformatf("%s: no data-done descriptor", c.name()));
      env.fw.write(16'(`SMB_APB_ABORT_REQ), {c.cid, 16'(c.sqid)});
      // Release the back end once it has the abort-tag, because the answer waits for the
      // append's completion
      env.drv.wait_cycles(tb_urand_range(20, 400));
      env.be.hold = 0;
      waited = 0;
      forever begin
        env.fw.read(16'(`SMB_APB_ABORT_ANS), value);
        if (value[31] || waited > 100000) break;
        env.drv.wait_cycles(16);
        waited += 16;
      end
      if (!value[31]) tb_log::error($sformatf("%s: no Abort answer", c.name()));
      else if (!value[0]) tb_log::error($sformatf("%s: Abort of an append held at the back end was not found", c.name()));
      else begin
        c.exp_status.delete();
        c.exp_status.push_back(`SMB_ST_ABORT_REQUESTED);
      end
      env.drv.wait_done(c);
      if (c.cqe_seen && c.cqe[123:113] != `SMB_ST_ABORT_REQUESTED)
        tb_log::error($sformatf("%s: aborted append completed with %03h, expected 007", c.name(), c.cqe[123:113]));
      if (env.be.write_pointer(0, zslba) != 0)
        tb_log::error($sformatf("%s: the back end placed an aborted append, write pointer %0d", c.name(),
                                env.be.write_pointer(0, zslba)));
      one(1, zslba, 3, `SMB_ST_SUCCESS, "the zone of an aborted append");
    end

    env.drain();
    check_zones(placed, refused);
    if (env.be.write_pointer(1, zone_start(2, 3)) != 40)
      tb_log::error($sformatf("zone 3 of namespace 2 holds %0d LBAs, expected 40",
                              env.be.write_pointer(1, zone_start(2, 3))));
    tb_log::info($sformatf("%0d Zone Appends placed, %0d refused", placed, refused));
  endtask
endclass

// CAP.CSS, CC.CSS, ZASL and the zone words
class test_zone_regs extends tb_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 600_000;
  endfunction

  task expect_apb(bit [15:0] addr, bit [31:0] value, string what);
    bit [31:0] got;
    env.fw.read(addr, got);
    if (got != value) tb_log::error($sformatf("%s reads %h, expected %h", what, got, value));
  endtask

  virtual task body();
    bit [31:0] words[$] = '{32'h0000_3F01, 32'h00FF_0001, 32'h0000_0A00, 32'h0040_1500, 32'h0001_0C01};
    bit [31:0] value;
    env.hw_reset();

    tb_log::info("CAP.CSS and reset values");
    expect_bar(16'(SMB_BAR_CAP_HI), SMB_CAP_HI_RESET, "CAP high");
    env.drv.bar_read(16'(SMB_BAR_CAP_HI), value);
    if (value[12:5] != 8'h41) tb_log::error($sformatf("CAP.CSS reads %02h, expected 41h", value[12:5]));
    expect_apb(16'(SMB_APB_ZASL), 0, "ZASL after reset");
    for (int n = 0; n < 16; n++)
      expect_apb(16'(SMB_APB_NS_BASE + 16 * n + 12), 0, $sformatf("zone word of namespace %0d after reset", n + 1));

    tb_log::info("ZASL read-back");
    for (int v = 0; v < 16; v++) begin
      env.fw.write(16'(SMB_APB_ZASL), 32'(v));
      expect_apb(16'(SMB_APB_ZASL), 32'(v), $sformatf("ZASL written %0d", v));
    end
    env.fw.write(16'(SMB_APB_ZASL), 32'hFFFF_FFF3);
    expect_apb(16'(SMB_APB_ZASL), 32'h3, "ZASL written FFFFFFF3h");

    tb_log::info("zone word read-back");
    for (int n = 0; n < 16; n++) begin
      bit [31:0] w = words[n%words.size()] ^ (32'(n % 2) << 8);
      env.fw.write(16'(SMB_APB_NS_BASE + 16 * n + 12), w);
    end
    for (int n = 0; n < 16; n++) begin
      bit [31:0] w = words[n%words.size()] ^ (32'(n % 2) << 8);
      expect_apb(16'(SMB_APB_NS_BASE + 16 * n + 12), w, $sformatf("zone word of namespace %0d", n + 1));
      expect_apb(16'(SMB_APB_NS_BASE + 16 * n + 8), 0, $sformatf("format word of namespace %0d", n + 1));
    end
    env.fw.write(16'(SMB_APB_NS_BASE + 12), 32'hFFFF_FFFF);
    expect_apb(16'(SMB_APB_NS_BASE + 12), 32'h00FF_3F01, "zone word written FFFFFFFFh");
    for (int n = 0; n < 16; n++) env.fw.write(16'(SMB_APB_NS_BASE + 16 * n + 12), 0);

    tb_log::info("CC.CSS kept while CC.EN is set");
    env.drv.bar_write(16'(SMB_BAR_CC), 32'(SMB_CC_CSS_ALL) << SMB_CC_CSS_SHIFT);
    env.drv.bar_read(16'(SMB_BAR_CC), value);
    if (value[6:4] != 3'b110) tb_log::error($sformatf("CC.CSS reads %03b, expected 110b", value[6:4]));
    env.drv.cc_css = 3'(SMB_CC_CSS_ALL);
    env.bringup(0, 4);
    env.drv.bar_read(16'(SMB_BAR_CC), value);
    if (value[6:4] != 3'b110) tb_log::error($sformatf("CC.CSS reads %03b once enabled, expected 110b", value[6:4]));
    env.drv.bar_write(16'(SMB_BAR_CC), value & ~32'h70);
    env.drv.bar_read(16'(SMB_BAR_CC), value);
    if (value[6:4] != 3'b110 || value[0] != 1'b1)
      tb_log::error($sformatf("CC reads %h after CSS was cleared with EN set, expected CSS 110b and EN 1", value));
    env.drain(20000);
  endtask
endclass

function automatic tb_test tb_create_zone_test(string name, tb_env env);
  test_zone_append t_zone_append;
  test_zone_admission t_zone_admission;
  test_zone_mix t_zone_mix;
  test_zone_status t_zone_status;
  test_zone_regs t_zone_regs;
  case (name)
    "zone_append": begin
      t_zone_append = new(env);
      return t_zone_append;
    end
    "zone_admission": begin
      t_zone_admission = new(env);
      return t_zone_admission;
    end
    "zone_mix": begin
      t_zone_mix = new(env);
      return t_zone_mix;
    end
    "zone_status": begin
      t_zone_status = new(env);
      return t_zone_status;
    end
    "zone_regs": begin
      t_zone_regs = new(env);
      return t_zone_regs;
    end
    default: return null;
  endcase
endfunction
