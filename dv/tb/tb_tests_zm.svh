// Zone Management tests

class tb_zm_test extends tb_zone_test;
  tb_cmd reports[$];
  bit [7:0] report_want[int][$];
  bit [10:0] report_status[int];
  string report_text[int];
  int reports_checked;
  int sends_checked;

  function new(tb_env env);
    super.new(env);
    watchdog = 40_000_000;
  endfunction

  // Zoned namespace without metadata
  function void zm_namespace(int nsid, bit lba4k, int zsze, int zdes, bit [63:0] size, bit [63:0] zone_cap = 0);
    model.set_namespace(nsid, lba4k, 0, 0, 0, 0, size);
    env.zoned_namespace(nsid, zsze, zone_cap, zdes);
    tb_log::info($sformatf("namespace %0d: %0d-byte sectors, %0d zones of %0d LBAs, capacity %0d, ZDES %0d", nsid,
                           env.be.ns[nsid-1].sector_bytes(), env.be.ns[nsid-1].zone_count(),
                           env.be.ns[nsid-1].zone_size(), env.be.ns[nsid-1].capacity(), zdes));
  endfunction

  function bit [10:0] cqe_status(tb_cmd c);
    return c.cqe[123:113];
  endfunction

  // Submit one command and wait for its CQE
  task run_cmd(tb_cmd c);
    tb_data_cmd d;
    join_twin(c);
    if ($cast(d, c)) model.submit(d);
    else env.drv.submit(c);
    env.drv.wait_done(c, 1_000_000);
  endtask

  // Fill a command's host buffer with fresh bytes and return them
  function void fill_host(tb_cmd c, output bit [7:0] bytes[$]);
    bytes.delete();
    for (int x = 0; x < c.bytes; x++) begin
      bit [7:0] b = 8'($urandom);
      env.hmem.write_byte(c.host_addr(x), b);
      bytes.push_back(b);
    end
  endfunction

  // Carry out one Send now and compare its CQE with the mirror
  task send(int nsid, bit [63:0] slba, bit [7:0] action, bit select_all = 0);
    tb_cmd c = env.make_zone_send(tb_urand_range(1, 2), nsid, slba, action, select_all, 4 * tb_urand_range(0, 1023));
    bit [7:0] ext[$];
    bit [10:0] want;
    if (c.zde()) fill_host(c, ext);
    c.cdw14 = $urandom;
    c.cdw15 = $urandom;
    c.cdw13[31:17] = 15'($urandom);
    env.ref_model.predict(c);
    want = c.exp_status[0];
    if (want == `SMB_ST_SUCCESS) want = env.ref_model.expect_send(nsid - 1, slba, c.cdw13[16:0], ext);
    run_cmd(c);
    sends_checked++;
    tb_log::info($sformatf("%s: %s%s at %h of namespace %0d, status %03h, expected %03h", c.name(),
                           action_name(action), select_all ? " all" : "", slba, nsid, cqe_status(c), want));
    if (c.cqe_seen && cqe_status(c) != want) begin
      tb_log::error($sformatf("%s: status %03h, the zone model expects %03h", c.name(), cqe_status(c), want));
      env.ref_model.sync_zones(env.be, nsid - 1);
    end
  endtask

  // Append nlb + 1 sectors now and compare status and LBA with the mirror
  task append_now(int nsid, bit [63:0] zslba, int nlb);
    tb_cmd c = env.make_append(tb_urand_range(1, 2), nsid, zslba, nlb, 4 * tb_urand_range(0, 1023));
    bit [63:0] lba;
    bit [10:0] want;
    env.ref_model.predict(c);
    want = c.exp_status[0];
    if (want == `SMB_ST_SUCCESS) want = env.ref_model.expect_append(nsid - 1, zslba, nlb, lba);
    run_cmd(c);
    tb_log::info($sformatf("%s: Zone Append of %0d sectors to %h, status %03h LBA %h, expected %03h LBA %h",
                           c.name(), nlb + 1, zslba, cqe_status(c), cqe_lba(c), want, lba));
    if (!c.cqe_seen) return;
    if (cqe_status(c) != want || (want == `SMB_ST_SUCCESS && cqe_lba(c) != lba)) begin
      tb_log::error($sformatf("%s: status %03h LBA %h, the zone model expects %03h LBA %h", c.name(), cqe_status(c),
                              cqe_lba(c), want, lba));
      env.ref_model.sync_zones(env.be, nsid - 1);
    end
  endtask

  // Put a zone in a state that no command reaches, in the back end and the mirror
  function void media_state(int nsid, bit [63:0] zslba, bit [3:0] state);
    env.be.set_zone_state(nsid - 1, zslba, state);
    env.ref_model.mirror_set(nsid - 1, zslba, state);
    tb_log::info($sformatf("namespace %0d zone %h set %s", nsid, zslba, tb_zone::state_name(state)));
  endfunction

  function string action_name(bit [7:0] action);
    case (action)
      `SMB_ZSA_CLOSE: return "Close";
      `SMB_ZSA_FINISH: return "Finish";
      `SMB_ZSA_OPEN: return "Open";
      `SMB_ZSA_RESET: return "Reset";
      `SMB_ZSA_OFFLINE: return "Offline";
      `SMB_ZSA_SET_ZDE: return "Set Zone Descriptor Extension";
      default: return $sformatf("action %02h", action);
    endcase
  endfunction

  // Receive with its expected report taken from the mirror now
  function tb_cmd receive(int nsid, bit [63:0] slba, bit [7:0] action, bit [7:0] filter, bit partial, bit [31:0] numd,
                          int shape);
    tb_data_cmd c = model.new_zm_cmd(`SMB_OPC_ZONE_RECV, tb_urand_range(1, 2), nsid, slba, numd,
                                     {15'($urandom), partial, filter, action});
    bit [7:0] want[$];
    longint size;
    case (shape)
      0: model.use_prp(c, 0, 0);
      1: model.use_prp(c, 4 * tb_urand_range(1, 1023), tb_chance(30));
      default: model.use_sgl(c, tb_urand_range(2, 12), 0, tb_chance(30) ? tb_urand_range(1, 300) : 0,
                             tb_urand_range(1, 4));
    endcase
    report_status[c.serial] = env.ref_model.expected_report(nsid - 1, slba, c.cdw13[16:0], c.bytes, want, size);
    report_want[c.serial] = want;
    c.shape = $sformatf("%s, %s, filter %02h, partial %0d, %0d bytes, report %0d bytes", c.shape,
                        action == `SMB_ZRA_EXT_REPORT ? "extended" : "report", filter, partial, c.bytes, size);
    report_text[c.serial] = c.shape;
    return c;
  endfunction

  task queue_report(tb_cmd c, int limit = 12);
    tb_data_cmd d;
    wait_room(limit);
    reports.push_back(c);
    join_twin(c);
    if ($cast(d, c)) model.submit(d);
    else env.drv.submit(c);
  endtask

  // Compare a Receive's CQE and host buffer with the mirror's report followed by zeros
  function void check_report(tb_cmd c);
    bit [7:0] want[$] = report_want[c.serial];
    bit [10:0] want_status = report_status[c.serial];
    int wrong = 0;
    if (!c.cqe_seen || c.cancelled) return;
    reports_checked++;
    tb_log::info($sformatf("%s: status %03h, %0d report bytes (%s)", c.name(), cqe_status(c), c.report.size(),
                           report_text[c.serial]));
    if (c.exp_status[0] != `SMB_ST_SUCCESS) want_status = c.exp_status[0];
    if (cqe_status(c) != want_status) begin
      tb_log::error($sformatf("%s: status %03h, expected %03h (%s)", c.name(), cqe_status(c), want_status,
                              report_text[c.serial]));
      return;
    end
    if (want_status != `SMB_ST_SUCCESS) return;

    // Keep only the length the back end reported, when it cut its report
    while (longint'(want.size()) > longint'(c.bec_lba)) void'(want.pop_back());
    for (int x = 0; x < c.bytes; x++) begin
      bit [7:0] got = env.hmem.read_byte(c.host_addr(x));
      bit [7:0] expected = (x < want.size()) ? want[x] : 8'h00;
      if (got != expected && wrong++ < 3)
        tb_log::error($sformatf("%s: host byte %0d is %02h, the zone model expects %02h (%s)", c.name(), x, got,
                                expected, report_text[c.serial]));
    end
    check_descriptors(c);
  endfunction

  // Each descriptor the host got agrees with the back end's own zone
  function void check_descriptors(tb_cmd c);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    int each = 64 + ((c.action() == `SMB_ZRA_EXT_REPORT) ? 64 * n.zdes : 0);
    int wrong = 0;
    for (int x = 64; x + 64 <= c.bytes && x + 64 <= c.report.size(); x += each) begin
      bit [63:0] zslba = host_qword(c, x + 16);
      bit [3:0] state = env.hmem.read_byte(c.host_addr(x + 1)) >> 4;
      bit [63:0] wp = host_qword(c, x + 24);
      if ((state != env.be.zone_state(c.nsid - 1, zslba) || wp != env.be.zone_wp(c.nsid - 1, zslba)) && wrong++ < 3)
        tb_log::error($sformatf("%s: host sees zone %h %s WP %h, the back end holds %s WP %h", c.name(), zslba,
                                tb_zone::state_name(state), wp,
                                tb_zone::state_name(env.be.zone_state(c.nsid - 1, zslba)),
                                env.be.zone_wp(c.nsid - 1, zslba)));
    end
  endfunction

  // Little-endian quadword at command offset x, byte by byte because a run may end inside it
  function bit [63:0] host_qword(tb_cmd c, int x);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) value[8*i+:8] = env.hmem.read_byte(c.host_addr(x + i));
    return value;
  endfunction

  function void check_reports();
    foreach (reports[i]) check_report(reports[i]);
    reports.delete();
  endfunction

  // Read the whole zone table of a namespace through the block and check it
  task read_all(int nsid);
    tb_ns_cfg n = env.be.ns[nsid-1];
    bit [7:0] action = (n.zdes != 0) ? `SMB_ZRA_EXT_REPORT : `SMB_ZRA_REPORT;
    longint bytes = 64 + longint'(n.zone_count()) * (64 + ((n.zdes != 0) ? 64 * n.zdes : 0));
    tb_cmd c;
    if (bytes > `SMB_MDTS_BYTES) bytes = `SMB_MDTS_BYTES;
    c = receive(nsid, 0, action, 8'h00, 0, 32'(bytes / 4 - 1), tb_urand_range(0, 2));
    run_cmd(c);
    check_report(c);
    compare_zones(nsid);
  endtask

  // The back end and the mirror hold the same zones
  function void compare_zones(int nsid);
    int wrong = 0;
    tb_ns_cfg n = env.be.ns[nsid-1];
    for (bit [63:0] z = 0; z < n.zone_count(); z++) begin
      bit [63:0] zslba = z << n.zsze;
      bit [7:0] be_ext[$];
      tb_zone m = env.ref_model.zones[nsid-1].exists(zslba) ? env.ref_model.zones[nsid-1][zslba] : null;
      bit [3:0] state = (m == null) ? tb_zone::EMPTY : m.state;
      bit [63:0] wp = (m == null) ? zslba : m.wp;
      env.be.zone_ext(nsid - 1, zslba, be_ext);
      if (env.be.zone_state(nsid - 1, zslba) != state || env.be.zone_wp(nsid - 1, zslba) != wp ||
          env.be.zone_zdev(nsid - 1, zslba) != (m != null && m.zdev) ||
          (m != null && m.zdev && be_ext != m.ext)) begin
        if (wrong++ < 5)
          tb_log::error($sformatf("namespace %0d zone %h: back end %s WP %h ZDEV %0d, expected %s WP %h", nsid, zslba,
                                  tb_zone::state_name(env.be.zone_state(nsid - 1, zslba)),
                                  env.be.zone_wp(nsid - 1, zslba), env.be.zone_zdev(nsid - 1, zslba),
                                  tb_zone::state_name(state), wp));
      end
    end
  endfunction
endclass

// Admission of both commands, row by row, with the status the reference model predicts
class test_zone_mgmt_admission extends tb_zm_test;
  tb_cmd cases[$];
  bit [10:0] aims[$];

  function new(tb_env env);
    super.new(env);
  endfunction

  // Submit one case; the scoreboard checks the CQE against the model, and the model's
  // prediction must be the row the case aims at
  task try_case(tb_cmd c, bit [10:0] aim, string what);
    wait_room(8);
    env.ref_model.predict(c);
    tb_log::info($sformatf("case %0d: %s, model predicts %03h", cases.size(), what, c.exp_status[0]));
    if (c.exp_status[0] != aim)
      tb_log::error($sformatf("case %0d (%s): model predicts %03h, the case aims at %03h", cases.size(), what,
                              c.exp_status[0], aim));
    c.cdw14 = $urandom;
    c.cdw15 = $urandom;
    cases.push_back(c);
    aims.push_back(c.exp_status[0]);
    env.drv.submit(c);
  endtask

  function tb_cmd recv(int nsid, bit [63:0] slba, bit [7:0] action, bit [31:0] numd, int offset = 0);
    return env.make_zone_recv(1, nsid, slba, action, 8'h00, tb_chance(50), numd, offset);
  endfunction

  function tb_cmd zsend(int nsid, bit [63:0] slba, bit [7:0] action, bit select_all = 0, int offset = 0);
    return env.make_zone_send(1, nsid, slba, action, select_all, offset);
  endfunction

  task opcode_rows(string when, bit zoned_css);
    tb_cmd c;
    bit [10:0] ok = zoned_css ? `SMB_ST_SUCCESS : `SMB_ST_INVALID_OPCODE;
    c = recv(1, 0, `SMB_ZRA_REPORT, 15);
    try_case(c, ok, {"Receive on a zoned namespace, ", when});
    c = zsend(1, 64'd4 << 5, `SMB_ZSA_OPEN);
    try_case(c, ok, {"Open on a zoned namespace, ", when});
    c = recv(3, 0, `SMB_ZRA_REPORT, 15);
    try_case(c, `SMB_ST_INVALID_OPCODE, {"Receive on a namespace that is not zoned, ", when});
    c = zsend(3, 0, `SMB_ZSA_RESET);
    try_case(c, `SMB_ST_INVALID_OPCODE, {"Reset on a namespace that is not zoned, ", when});
    c = recv(1, 0, `SMB_ZRA_REPORT, 15);
    c.fuse = 2'b01;
    try_case(c, `SMB_ST_INVALID_FIELD, {"Receive with FUSE 01b, ", when});
    c = zsend(1, 0, `SMB_ZSA_CLOSE);
    c.nsid = 17;
    try_case(c, `SMB_ST_INVALID_NS, {"Close of NSID 17, ", when});
  endtask

  virtual task body();
    bit [31:0] nsids[4] = '{0, 4, 17, 32'hFFFF_FFFF};
    bit [7:0] bad[7] = '{8'h00, 8'h06, 8'h0F, 8'h11, 8'hFF, 8'h07, 8'h20};
    bit [7:0] good[5] = '{`SMB_ZSA_CLOSE, `SMB_ZSA_FINISH, `SMB_ZSA_OPEN, `SMB_ZSA_RESET, `SMB_ZSA_OFFLINE};
    tb_cmd c;
    bit [63:0] size = 64'd64 << 5;
    bit [63:0] last;
    bit ok;
    longint cycles;
    start();
    backpressure();
    zm_namespace(1, 0, 5, 2, size);
    zm_namespace(2, 1, 4, 0, 64'd32 << 4);
    model.set_namespace(3, 0, 0, 0, 0, 0);
    env.be.ns[3].valid = 0;
    zone_bring_up(2);
    last = size - 1;

    tb_log::info("opcode, FUSE and NSID rows");
    opcode_rows("CC.CSS 110b", 1);
    c = recv(1, 0, `SMB_ZRA_REPORT, 15);
    c.fuse = 2'b10;
    c.nsid = 0;
    try_case(c, `SMB_ST_INVALID_FIELD, "Receive with FUSE 10b and NSID 0");
    foreach (nsids[k]) begin
      c = recv(1, 0, `SMB_ZRA_REPORT, 15);
      c.nsid = nsids[k];
      try_case(c, `SMB_ST_INVALID_NS, $sformatf("Receive of NSID %h", nsids[k]));
      c = zsend(1, 0, `SMB_ZSA_FINISH, k % 2);
      c.nsid = nsids[k];
      try_case(c, `SMB_ST_INVALID_NS, $sformatf("Finish of NSID %h", nsids[k]));
    end
    c = zsend(3, size, `SMB_ZSA_SET_ZDE);
    try_case(c, `SMB_ST_INVALID_OPCODE, "extension on a namespace that is not zoned, SLBA out of range");

    tb_log::info("LBA range rows");
    c = recv(1, last, `SMB_ZRA_REPORT, 31);
    try_case(c, `SMB_ST_SUCCESS, "Receive at SLBA size - 1");
    c = recv(1, size, `SMB_ZRA_REPORT, 31);
    try_case(c, `SMB_ST_LBA_RANGE, "Receive at SLBA size");
    c = recv(1, size, 8'hFF, 32'hFFFF_FFFF);
    try_case(c, `SMB_ST_LBA_RANGE, "Receive at SLBA size with ZRA FFh and NUMD FFFFFFFFh");
    c = recv(1, 64'hFFFF_FFFF_FFFF_FFFF, `SMB_ZRA_REPORT, 31);
    try_case(c, `SMB_ST_LBA_RANGE, "Receive at SLBA all ones");
    c = zsend(1, last, `SMB_ZSA_CLOSE);
    try_case(c, `SMB_ST_INVALID_FIELD, "Close at SLBA size - 1, off a zone start");
    c = zsend(1, size, `SMB_ZSA_CLOSE);
    try_case(c, `SMB_ST_LBA_RANGE, "Close at SLBA size");
    c = zsend(1, size, 8'h00);
    try_case(c, `SMB_ST_LBA_RANGE, "ZSA 00h at SLBA size");
    c = zsend(1, last, `SMB_ZSA_CLOSE, 1);
    try_case(c, `SMB_ST_SUCCESS, "Close all at SLBA size - 1");
    c = zsend(1, size, `SMB_ZSA_CLOSE, 1);
    try_case(c, `SMB_ST_SUCCESS, "Close all at SLBA size");
    c = zsend(1, 64'hFFFF_FFFF_FFFF_FFFF, `SMB_ZSA_FINISH, 1);
    try_case(c, `SMB_ST_SUCCESS, "Finish all at SLBA all ones");

    tb_log::info("field rows");
    c = zsend(1, 64'd3 << 5, `SMB_ZSA_OPEN);
    try_case(c, `SMB_ST_SUCCESS, "Open on a zone start");
    c = zsend(1, (64'd3 << 5) + 1, `SMB_ZSA_OPEN);
    try_case(c, `SMB_ST_INVALID_FIELD, "Open one LBA past a zone start");
    c = zsend(1, (64'd3 << 5) + 16, `SMB_ZSA_OPEN, 1);
    try_case(c, `SMB_ST_SUCCESS, "Open all with SLBA off a zone start");
    foreach (bad[k]) begin
      c = zsend(1, 64'd5 << 5, bad[k], k % 2);
      try_case(c, `SMB_ST_INVALID_FIELD, $sformatf("ZSA %02h, Select All %0d", bad[k], k % 2));
    end
    foreach (good[k]) begin
      c = zsend(1, 64'(k + 8) << 5, good[k]);
      try_case(c, `SMB_ST_SUCCESS, $sformatf("%s, Select All clear", action_name(good[k])));
      c = zsend(1, 64'(k + 8) << 5, good[k], 1);
      try_case(c, `SMB_ST_SUCCESS, $sformatf("%s, Select All set", action_name(good[k])));
    end
    c = zsend(1, 64'd20 << 5, `SMB_ZSA_SET_ZDE);
    try_case(c, `SMB_ST_SUCCESS, "extension with ZDES 2");
    c = zsend(1, 64'd20 << 5, `SMB_ZSA_SET_ZDE, 1);
    try_case(c, `SMB_ST_INVALID_FIELD, "extension with Select All");
    c = zsend(2, 64'd2 << 4, `SMB_ZSA_SET_ZDE);
    try_case(c, `SMB_ST_INVALID_FIELD, "extension on a namespace with ZDES 0");
    c = recv(1, 0, `SMB_ZRA_REPORT, 100);
    try_case(c, `SMB_ST_SUCCESS, "ZRA 00h");
    c = recv(1, 0, `SMB_ZRA_EXT_REPORT, 100);
    try_case(c, `SMB_ST_SUCCESS, "ZRA 01h with ZDES 2");
    c = recv(2, 0, `SMB_ZRA_EXT_REPORT, 100);
    try_case(c, `SMB_ST_INVALID_FIELD, "ZRA 01h with ZDES 0");
    c = recv(1, 0, 8'h02, 100);
    try_case(c, `SMB_ST_INVALID_FIELD, "ZRA 02h");
    c = recv(1, 0, 8'hFF, 100);
    try_case(c, `SMB_ST_INVALID_FIELD, "ZRA FFh");
    c = recv(1, 0, 8'h02, 100);
    c.prp1[1:0] = 2'b10;
    try_case(c, `SMB_ST_INVALID_FIELD, "ZRA 02h with PRP1 bit 1 set");

    tb_log::info("transfer length rows");
    c = recv(1, 0, `SMB_ZRA_REPORT, 32766, 4 * tb_urand_range(1, 1023));
    try_case(c, `SMB_ST_SUCCESS, "NUMD 32766, one dword short of MDTS");
    c = recv(1, 0, `SMB_ZRA_EXT_REPORT, 32767);
    try_case(c, `SMB_ST_SUCCESS, "NUMD 32767, exactly MDTS");
    c = recv(1, 0, `SMB_ZRA_REPORT, 32768);
    try_case(c, `SMB_ST_INVALID_FIELD, "NUMD 32768, one dword past MDTS");
    c = recv(1, 0, `SMB_ZRA_REPORT, 32'h0001_0000);
    try_case(c, `SMB_ST_INVALID_FIELD, "NUMD 10000h");
    c = recv(1, 0, `SMB_ZRA_REPORT, 32'hFFFF_FFFF);
    try_case(c, `SMB_ST_INVALID_FIELD, "NUMD FFFFFFFFh, whose byte count wraps in 32 bits");
    c = recv(1, 0, `SMB_ZRA_REPORT, 32'h3FFF_FFFF);
    try_case(c, `SMB_ST_INVALID_FIELD, "NUMD 3FFFFFFFh, whose byte count wraps to 0 in 32 bits");
    c = recv(1, 0, `SMB_ZRA_REPORT, 0);
    try_case(c, `SMB_ST_SUCCESS, "NUMD 0");
    c = recv(1, 0, `SMB_ZRA_REPORT, 15);
    c.psdt = 2'b11;
    try_case(c, `SMB_ST_INVALID_FIELD, "Receive with PSDT 11b");
    c = zsend(1, 64'd6 << 5, `SMB_ZSA_RESET);
    c.psdt = 2'b11;
    try_case(c, `SMB_ST_INVALID_FIELD, "Reset with PSDT 11b");
    c = zsend(1, 64'd21 << 5, `SMB_ZSA_SET_ZDE);
    c.psdt = 2'b11;
    try_case(c, `SMB_ST_INVALID_FIELD, "extension with PSDT 11b");

    tb_log::info("PRP offset rows");
    c = recv(1, 0, `SMB_ZRA_REPORT, 63, 8);
    c.prp1[1:0] = 2'b01;
    try_case(c, `SMB_ST_PRP_OFFSET, "Receive with PRP1 bit 0 set");
    c = recv(1, 0, `SMB_ZRA_REPORT, 63, 4096 - 64);
    c.prp2[11:0] = 12'h100;
    try_case(c, `SMB_ST_PRP_OFFSET, "Receive over two pages with PRP2 offset 100h");
    c = recv(1, 0, `SMB_ZRA_REPORT, 4095, 4096 - 64);
    c.prp2[1:0] = 2'b10;
    try_case(c, `SMB_ST_PRP_OFFSET, "Receive over five pages with a list pointer at bit 1");
    c = recv(1, 0, `SMB_ZRA_REPORT, 4095, 4096 - 64);
    try_case(c, `SMB_ST_SUCCESS, "Receive over five pages with a good list");
    c = recv(1, 0, `SMB_ZRA_REPORT, 15, 4096 - 64);
    c.prp2 = 64'h3;
    try_case(c, `SMB_ST_SUCCESS, "Receive in one page with PRP2 unused and bad");
    c = zsend(1, 64'd22 << 5, `SMB_ZSA_SET_ZDE, 0, 64);
    c.prp1[1:0] = 2'b11;
    try_case(c, `SMB_ST_PRP_OFFSET, "extension with PRP1 bits 1:0 set");
    c = zsend(1, 64'd23 << 5, `SMB_ZSA_SET_ZDE, 0, 4096 - 64);
    c.prp2[11:0] = 12'h040;
    try_case(c, `SMB_ST_PRP_OFFSET, "extension over two pages with PRP2 offset 40h");
    c = zsend(1, 64'd24 << 5, `SMB_ZSA_SET_ZDE, 0, 4096 - 64);
    try_case(c, `SMB_ST_SUCCESS, "extension over two pages");
    c = zsend(1, 64'd25 << 5, `SMB_ZSA_FINISH);
    c.prp1 = 64'h1003;
    c.prp2 = 64'h7;
    try_case(c, `SMB_ST_SUCCESS, "Finish with bad PRP1 and PRP2, which are not checked");
    c = zsend(1, 64'd26 << 5, `SMB_ZSA_OPEN, 1);
    c.prp1 = 64'h2;
    try_case(c, `SMB_ST_SUCCESS, "Open all with bad PRP1");
    c = zsend(1, (64'd26 << 5) + 1, `SMB_ZSA_OPEN);
    c.prp1 = 64'h2;
    try_case(c, `SMB_ST_INVALID_FIELD, "Open off a zone start with bad PRP1");

    tb_log::info("rows that apply only to Read, Write and Zone Append");
    c = recv(1, 0, `SMB_ZRA_REPORT, 15);
    c.mptr = 64'h1001;
    try_case(c, `SMB_ST_SUCCESS, "Receive with MPTR not dword aligned");
    env.drain(2_000_000);

    tb_log::info("CC.CSS other than 110b");
    for (int k = 0; k < 2; k++) begin
      bit [2:0] css = (k == 0) ? 3'b000 : 3'b111;
      env.disable_controller(40000, cycles);
      env.sb.writes_forbidden = 0;
      env.drv.cc_css = css;
      env.drv.enable(32, 32, 0, ok);
      env.create_io_queues(2, 64, 64, 4);
      opcode_rows($sformatf("CC.CSS %03b", css), 0);
      env.drain(400_000);
    end
    foreach (cases[i])
      if (cases[i].cqe_seen && cqe_status(cases[i]) != aims[i] && aims[i] != `SMB_ST_SUCCESS)
        tb_log::error($sformatf("case %0d: status %03h, admission should give %03h", i, cqe_status(cases[i]), aims[i]));
    model.final_check();
    tb_log::info($sformatf("%0d admission cases", cases.size()));
  endtask
endclass

// Report Zones and Extended Report Zones over every filter, length and buffer shape
class test_zone_report extends tb_zm_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  // Zones in every state, through commands where a command reaches the state
  task populate();
    tb_log::info("namespace 1: appends, opens, closes, finishes and media states");
    for (int z = 0; z < 10; z++) append_now(1, 64'(z) << 6, tb_urand_range(0, 20));
    for (int z = 10; z < 15; z++) send(1, 64'(z) << 6, `SMB_ZSA_OPEN);
    append_now(1, 64'd11 << 6, 5);
    send(1, 64'd3 << 6, `SMB_ZSA_CLOSE);
    send(1, 64'd4 << 6, `SMB_ZSA_CLOSE);
    send(1, 64'd13 << 6, `SMB_ZSA_CLOSE);
    for (int z = 20; z < 25; z++) send(1, 64'(z) << 6, `SMB_ZSA_FINISH);
    append_now(1, 64'd26 << 6, 47);
    send(1, 64'd22 << 6, `SMB_ZSA_RESET);
    media_state(1, 64'd30 << 6, tb_zone::READ_ONLY);
    media_state(1, 64'd31 << 6, tb_zone::READ_ONLY);
    media_state(1, 64'd32 << 6, tb_zone::OFFLINE);
    media_state(1, 64'd4093 << 6, tb_zone::READ_ONLY);
    send(1, 64'd4094 << 6, `SMB_ZSA_FINISH);
    append_now(1, 64'd4095 << 6, 3);

    tb_log::info("namespace 2: extensions, opens and finishes");
    for (int z = 0; z < 6; z++) send(2, 64'(z) << 3, `SMB_ZSA_SET_ZDE);
    send(2, 64'd2 << 3, `SMB_ZSA_OPEN);
    send(2, 64'd3 << 3, `SMB_ZSA_FINISH);
    for (int z = 6; z < 9; z++) append_now(2, 64'(z) << 3, tb_urand_range(0, 6));
    send(2, 64'd9 << 3, `SMB_ZSA_OPEN);
    media_state(2, 64'd12 << 3, tb_zone::OFFLINE);
    media_state(2, 64'd2990 << 3, tb_zone::READ_ONLY);
    send(2, 64'd2999 << 3, `SMB_ZSA_SET_ZDE);
  endtask

  function bit [63:0] random_slba(int nsid);
    tb_ns_cfg n = env.be.ns[nsid-1];
    case ($urandom % 4)
      0: return 0;
      1: return 64'(tb_urand_range(0, 40)) << n.zsze;
      2: return (64'(tb_urand_range(0, 40)) << n.zsze) + 64'(tb_urand_range(1, n.zone_size() - 1));
      default: return n.size - 64'(tb_urand_range(1, 3 * n.zone_size()));
    endcase
  endfunction

  virtual task body();
    int numds[$] = '{0, 1, 15, 16, 17, 1023, 32767};
    bit [7:0] filters[$] = '{8'h00, 8'h01, 8'h02, 8'h03, 8'h04, 8'h05, 8'h06, 8'h07, 8'h10};
    bit [10:0] errors[3] = '{11'h006, 11'h281, 11'h1BF};
    tb_cmd c;
    start();
    backpressure();
    zm_namespace(1, 0, 6, 0, 64'd4096 << 6, 48);
    zm_namespace(2, 1, 3, 3, 64'd3000 << 3);
    zone_bring_up(2);
    populate();
    read_all(1);
    read_all(2);

    tb_log::info("NUMD from 0 to MDTS over every filter, Partial Report clear and set");
    foreach (filters[f]) begin
      for (int partial = 0; partial < 2; partial++) begin
        foreach (numds[k]) begin
          int nsid = 1 + (k + f) % 2;
          bit [7:0] action = (nsid == 2 && tb_chance(60)) ? `SMB_ZRA_EXT_REPORT : `SMB_ZRA_REPORT;
          c = receive(nsid, random_slba(nsid), action, filters[f], 1'(partial), numds[k], tb_urand_range(0, 2));
          queue_report(c);
        end
      end
      env.drain(4_000_000);
      check_reports();
    end

    tb_log::info("reports shorter than the buffer, with the marker behind them in the slot");
    for (int k = 0; k < 24; k++) begin
      int nsid = 1 + k % 2;
      bit [7:0] filter = (k % 3 == 0) ? 8'h06 : (k % 3 == 1) ? 8'h07 : 8'h04;
      int numd = tb_urand_range(16, 4000);
      env.be.zm_marker = 8'($urandom);
      c = receive(nsid, 0, (nsid == 2 && k % 4 == 1) ? `SMB_ZRA_EXT_REPORT : `SMB_ZRA_REPORT, filter, k % 2, numd,
                  k % 3);
      queue_report(c, 4);
    end
    env.drain(4_000_000);
    check_reports();

    tb_log::info("report lengths above the transfer, reported whole by the back end");
    env.be.zm_rlen_over_pct = 100;
    for (int k = 0; k < 12; k++) begin
      c = receive(1 + k % 2, 0, `SMB_ZRA_REPORT, 8'h00, 0, tb_urand_range(0, 3000), k % 3);
      queue_report(c);
    end
    env.drain(4_000_000);
    check_reports();
    env.be.zm_rlen_over_pct = 0;

    tb_log::info("report lengths cut to any byte count by the back end");
    env.be.zm_rlen_cut_pct = 100;
    for (int k = 0; k < 16; k++) begin
      c = receive(1 + k % 2, random_slba(1 + k % 2), `SMB_ZRA_REPORT, 8'h00, k % 2, tb_urand_range(15, 2000), k % 3);
      queue_report(c);
    end
    env.drain(4_000_000);
    check_reports();
    env.be.zm_rlen_cut_pct = 0;

    tb_log::info("PRP lists and SGLs across host pages, random lengths");
    for (int k = 0; k < 40; k++) begin
      int nsid = 1 + k % 2;
      bit [7:0] action = (nsid == 2 && tb_chance(50)) ? `SMB_ZRA_EXT_REPORT : `SMB_ZRA_REPORT;
      c = receive(nsid, random_slba(nsid), action, filters[$urandom % filters.size()], tb_chance(50),
                  tb_urand_range(1000, 32767), 1 + k % 2);
      queue_report(c, 6);
    end
    env.drain(8_000_000);
    check_reports();

    tb_log::info("back-end errors on a Receive: no data moves and the CQE carries the error");
    foreach (errors[k]) begin
      c = receive(1, 0, `SMB_ZRA_REPORT, 8'h00, 0, 1023, k);
      report_status[c.serial] = errors[k];
      wait_room(1);
      env.be.zm_next_status = errors[k];
      reports.push_back(c);
      run_cmd(c);
    end
    c = receive(1, 0, `SMB_ZRA_REPORT, 8'h08, 0, 255, 0);
    reports.push_back(c);
    run_cmd(c);
    c = receive(2, 0, `SMB_ZRA_EXT_REPORT, 8'hFF, 1, 255, 2);
    reports.push_back(c);
    run_cmd(c);
    check_reports();

    env.drain(1_000_000);
    model.final_check();
    tb_log::info($sformatf("%0d reports checked, %0d Sends checked", reports_checked, sends_checked));
    if (reports_checked < 150) tb_log::error($sformatf("only %0d reports checked", reports_checked));
  endtask
endclass

// Every Zone Send Action, its transitions and errors, with reports after each step
class test_zone_send extends tb_zm_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  function bit [63:0] zs(int z);
    return 64'(z) << 5;
  endfunction

  task step(int nsid, bit [63:0] slba, bit [7:0] action, bit select_all = 0);
    send(nsid, slba, action, select_all);
    read_all(nsid);
  endtask

  virtual task body();
    bit [63:0] zslba;
    start();
    backpressure();
    zm_namespace(1, 0, 5, 2, 64'd64 << 5, 24);
    zm_namespace(2, 1, 4, 0, 64'd32 << 4);
    env.be.ns[1].max_open = 2;
    env.be.ns[1].max_active = 3;
    zone_bring_up(2);
    read_all(1);

    tb_log::info("Open: Empty, Implicitly Opened, Closed, Explicitly Opened, Full, Read Only, Offline");
    step(1, zs(0), `SMB_ZSA_OPEN);
    step(1, zs(0), `SMB_ZSA_OPEN);
    append_now(1, zs(1), 3);
    step(1, zs(1), `SMB_ZSA_OPEN);
    append_now(1, zs(2), 3);
    step(1, zs(2), `SMB_ZSA_CLOSE);
    step(1, zs(2), `SMB_ZSA_OPEN);
    step(1, zs(3), `SMB_ZSA_FINISH);
    step(1, zs(3), `SMB_ZSA_OPEN);
    media_state(1, zs(4), tb_zone::READ_ONLY);
    step(1, zs(4), `SMB_ZSA_OPEN);
    media_state(1, zs(5), tb_zone::OFFLINE);
    step(1, zs(5), `SMB_ZSA_OPEN);

    tb_log::info("Close: opened with and without data, Closed, Empty, Full, Read Only");
    step(1, zs(0), `SMB_ZSA_CLOSE);
    step(1, zs(1), `SMB_ZSA_CLOSE);
    step(1, zs(1), `SMB_ZSA_CLOSE);
    step(1, zs(6), `SMB_ZSA_CLOSE);
    step(1, zs(3), `SMB_ZSA_CLOSE);
    step(1, zs(4), `SMB_ZSA_CLOSE);

    tb_log::info("Finish: Empty, opened, Closed, Full, Read Only, Offline");
    step(1, zs(7), `SMB_ZSA_FINISH);
    append_now(1, zs(8), 9);
    step(1, zs(8), `SMB_ZSA_FINISH);
    step(1, zs(1), `SMB_ZSA_FINISH);
    step(1, zs(7), `SMB_ZSA_FINISH);
    step(1, zs(4), `SMB_ZSA_FINISH);
    step(1, zs(5), `SMB_ZSA_FINISH);

    tb_log::info("Reset: Full, opened, Closed, Empty, Read Only, Offline");
    step(1, zs(7), `SMB_ZSA_RESET);
    step(1, zs(2), `SMB_ZSA_RESET);
    append_now(1, zs(9), 0);
    step(1, zs(9), `SMB_ZSA_CLOSE);
    step(1, zs(9), `SMB_ZSA_RESET);
    step(1, zs(10), `SMB_ZSA_RESET);
    step(1, zs(4), `SMB_ZSA_RESET);
    step(1, zs(5), `SMB_ZSA_RESET);

    tb_log::info("Offline: Read Only, Offline, Empty, Full");
    step(1, zs(4), `SMB_ZSA_OFFLINE);
    step(1, zs(4), `SMB_ZSA_OFFLINE);
    step(1, zs(11), `SMB_ZSA_OFFLINE);
    step(1, zs(3), `SMB_ZSA_OFFLINE);

    tb_log::info("Set Zone Descriptor Extension: Empty, Closed, opened, Full, then Reset and Close");
    step(1, zs(12), `SMB_ZSA_SET_ZDE);
    step(1, zs(12), `SMB_ZSA_SET_ZDE);
    step(1, zs(12), `SMB_ZSA_OPEN);
    step(1, zs(12), `SMB_ZSA_CLOSE);
    step(1, zs(13), `SMB_ZSA_OPEN);
    step(1, zs(13), `SMB_ZSA_SET_ZDE);
    step(1, zs(3), `SMB_ZSA_SET_ZDE);
    step(1, zs(14), `SMB_ZSA_SET_ZDE);
    step(1, zs(14), `SMB_ZSA_RESET);
    step(1, zs(14), `SMB_ZSA_SET_ZDE);
    append_now(1, zs(12), 5);

    tb_log::info("a zone filled by Zone Appends, reset by the host and appended to again");
    zslba = zs(20);
    for (int k = 0; k < 4; k++) append_now(1, zslba, 5);
    append_now(1, zslba, 0);
    read_all(1);
    step(1, zslba, `SMB_ZSA_RESET);
    append_now(1, zslba, 7);
    append_now(1, zslba, 20);
    append_now(1, zslba, 15);
    read_all(1);

    tb_log::info("Select All for every action");
    media_state(1, zs(30), tb_zone::READ_ONLY);
    append_now(1, zs(31), 2);
    step(1, zs(32), `SMB_ZSA_OPEN);
    step(1, 0, `SMB_ZSA_CLOSE, 1);
    step(1, 0, `SMB_ZSA_CLOSE, 1);
    step(1, 0, `SMB_ZSA_OPEN, 1);
    step(1, 0, `SMB_ZSA_FINISH, 1);
    step(1, 0, `SMB_ZSA_OFFLINE, 1);
    step(1, 0, `SMB_ZSA_OFFLINE, 1);
    step(1, 0, `SMB_ZSA_RESET, 1);
    step(1, 0, `SMB_ZSA_RESET, 1);
    step(1, 0, `SMB_ZSA_FINISH, 1);
    step(1, 0, `SMB_ZSA_OPEN, 1);

    tb_log::info("open and active limits on namespace 2: 2 open, 3 active");
    read_all(2);
    step(2, 64'd0 << 4, `SMB_ZSA_OPEN);
    step(2, 64'd1 << 4, `SMB_ZSA_OPEN);
    step(2, 64'd2 << 4, `SMB_ZSA_OPEN);
    append_now(2, 64'd2 << 4, 1);
    step(2, 64'd1 << 4, `SMB_ZSA_CLOSE);
    append_now(2, 64'd3 << 4, 1);
    append_now(2, 64'd4 << 4, 1);
    step(2, 64'd4 << 4, `SMB_ZSA_FINISH);
    step(2, 64'd5 << 4, `SMB_ZSA_FINISH);
    step(2, 64'd1 << 4, `SMB_ZSA_OPEN);
    append_now(2, 64'd6 << 4, 1);
    step(2, 64'd0 << 4, `SMB_ZSA_CLOSE);
    step(2, 0, `SMB_ZSA_OPEN, 1);
    step(2, 0, `SMB_ZSA_RESET, 1);
    append_now(2, 64'd7 << 4, 1);
    append_now(2, 64'd8 << 4, 1);
    append_now(2, 64'd9 << 4, 1);
    append_now(2, 64'd10 << 4, 1);
    step(2, 64'd11 << 4, `SMB_ZSA_OPEN);
    step(2, 0, `SMB_ZSA_CLOSE, 1);
    step(2, 0, `SMB_ZSA_OPEN, 1);
    step(2, 0, `SMB_ZSA_FINISH, 1);

    env.drain(1_000_000);
    compare_zones(1);
    compare_zones(2);
    model.final_check();
    tb_log::info($sformatf("%0d Sends and %0d reports checked, %0d Sends carried out by the back end", sends_checked,
                           reports_checked, env.be.zm_sends_done));
  endtask
endclass

function automatic tb_test tb_create_zm_test(string name, tb_env env);
  test_zone_mgmt_admission t_admission;
  test_zone_report t_report;
  test_zone_send t_send;
  case (name)
    "zone_mgmt_admission": begin
      t_admission = new(env);
      return t_admission;
    end
    "zone_report": begin
      t_report = new(env);
      return t_report;
    end
    "zone_send": begin
      t_send = new(env);
      return t_send;
    end
    default: return null;
  endcase
endfunction
