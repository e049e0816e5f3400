// Tests of the protection information formats

// Count host data reads of each 64-byte line
class tb_line_reads extends tb_axi_observer;
  int count[bit [63:0]];
  virtual function void on_ar(string name, tb_rd_req r);
    if (name != "host" || r.id < 8 || r.id > 15) return;
    for (int k = 0; k < r.len; k++) count[(r.addr>>6)+64'(k)]++;
  endfunction
  function int reads_of(bit [63:0] addr);
    return count.exists(addr >> 6) ? count[addr>>6] : 0;
  endfunction
endclass

class tb_pif_test extends tb_data_test;
  int pif;
  string sts_choice;
  int pi_nsids[$];
  int statuses[bit [10:0]];
  tb_line_reads line_reads;
  int wrap_count;

  localparam bit [63:0] BIG = 64'hFFFF_FFFF_FFFF_0000;

  // Tuple faults: 1 guard, 2 application tag, 3 reference tag, 4 storage tag, 5 escape with a
  // bad guard, 6 application tag FFFFh with a bad guard and the field left alone
  localparam int FAULTS = 6;

  function new(tb_env env);
    super.new(env);
    watchdog = 6_000_000;
    if (!$value$plusargs("PIF=%d", pif)) pif = 2;
    if (!$value$plusargs("STS=%s", sts_choice)) sts_choice = "mixed";
    line_reads = new();
    env.host.observers.push_back(line_reads);
  endfunction

  function int pick_sts(int format, int index);
    case (sts_choice)
      "low": return tb_pi::sts_min(format);
      "high": return tb_pi::sts_max(format);
      default: begin
        if (index % 3 == 0) return tb_pi::sts_min(format);
        if (index % 3 == 1) return tb_pi::sts_max(format);
        return tb_urand_range(tb_pi::sts_min(format), tb_pi::sts_max(format));
      end
    endcase
  endfunction

  // Namespaces 1 to 6 hold types 1 to 3 on 512-byte and 4 KiB sectors in one format, with
  // every metadata size field, and 7 to 9 hold plain metadata of 8 and 16 bytes
  function void format_namespaces();
    pi_nsids.delete();
    for (int i = 0; i < 6; i++) begin
      model.set_namespace(i + 1, i % 2, i % 4, 1 + i / 2, pif, pick_sts(pif, i), BIG);
      pi_nsids.push_back(i + 1);
    end
    model.set_namespace(7, 0, 1, 0, 0, 0);
    model.set_namespace(8, 1, 2, 0, 0, 0);
    model.set_namespace(9, 0, 2, 0, 0, 0);
  endfunction

  function void show_namespaces();
    for (int n = 0; n < 16; n++)
      if (env.be.ns[n].valid)
        tb_log::info($sformatf("namespace %0d: %s%s", n + 1, env.be.ns[n].describe(),
                               env.be.ns[n].usable() ? "" : ", not valid"));
  endfunction

  // Random PRCHK with the bit that catches the fault set
  function bit [2:0] prchk_for(int fault);
    bit [2:0] p = 3'($urandom);
    if (fault == 1 || fault >= 5) p[`SMB_PRCHK_GUARD] = 1;
    if (fault == 2) p[`SMB_PRCHK_APP] = 1;
    if (fault == 3) p[`SMB_PRCHK_REF] = 1;
    return p;
  endfunction

  // Read or Write with its pointers, host metadata and one tuple fault
  function tb_data_cmd pi_cmd(bit [7:0] opc, int sqid, int nsid, bit pract, bit [2:0] prchk, bit stc, int fault,
                              int nlb = -1, bit prp_only = 0);
    tb_data_cmd c = model.new_cmd(opc, sqid, nsid, (nlb < 0) ? random_nlb(nsid, 31, 5) : nlb);
    tb_ns_cfg n = env.be.ns[nsid-1];
    int s = tb_urand_range(0, c.nlb);
    c.prinfo = {pract, prchk};
    c.stc = stc;
    c.elbatm = (fault == 2 && tb_chance(80)) ? 16'hFFFF : 16'($urandom);

    // Stored tuples carry application tag 0
    c.elbat = (opc == `SMB_OPC_READ) ? 16'($urandom) & ~c.elbatm : 16'($urandom);
    if (prp_only || tb_chance(50)) model.use_prp(c, tb_chance(50) ? 4 * tb_urand_range(0, 1023) : 0, tb_chance(20));
    else model.use_sgl(c, tb_urand_range(1, 16), opc == `SMB_OPC_READ ? 15 : 0, 0, tb_urand_range(1, 6));
    if (n.has_meta() && (n.pitype == 0 || !pract)) model.use_meta(c, c.sgl && tb_chance(50));
    if (opc == `SMB_OPC_WRITE && c.host_meta) model.host_tuples(c);
    if (fault != 0) inject(c, fault, s);
    c.shape = $sformatf("%s, PRACT %0d, PRCHK %03b, STC %0d, fault %0d in sector %0d", c.shape, pract, prchk, stc,
                        fault, s);
    return c;
  endfunction

  function bit [127:0] faulty(tb_ns_cfg n, bit [127:0] t, int fault);
    if (fault <= 4) return t ^ tb_pi::flip(n.pif, n.sts, fault - 1);
    if (fault == 5) return tb_pi::escape(n.pif, n.pitype, t, 1);
    return tb_pi::pack(n.pif, tb_pi::guard_of(n.pif, t) ^ 64'h0F0F, 16'hFFFF, tb_pi::field_of(n.pif, t));
  endfunction

  // Break the stored tuple of a Read, or the host tuple of a Write
  function void inject(tb_data_cmd c, int fault, int s);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    if (n.pitype == 0) return;
    if (c.opc == `SMB_OPC_READ) begin
      bit [63:0] lba = c.slba + 64'(s);
      model.set_stored(c.nsid - 1, lba, faulty(n, model.stored_tuple(c.nsid - 1, lba), fault));
    end else if (c.host_meta) begin
      c.tuples[s] = faulty(n, c.tuples[s], fault);
    end
  endfunction

  task send(tb_data_cmd c);
    wait_room(24);
    model.submit(c);
    statuses[c.exp_status[0]]++;
  endtask

  function bit pi_status(bit [10:0] st);
    return st inside {`SMB_ST_GUARD_ERROR, `SMB_ST_APPTAG_ERROR, `SMB_ST_REFTAG_ERROR, `SMB_ST_STORTAG_ERROR};
  endfunction

  // Failed Reads still sent their data, and failed Writes read their page again and logged both tries
  function void check_failures();
    int read_fails = 0;
    int write_fails = 0;
    int short_reads = 0;
    int no_refetch = 0;
    foreach (model.cmds[i]) begin
      tb_data_cmd c = model.cmds[i];
      if (c.cancelled || !pi_status(c.exp_status[0])) continue;
      if (c.opc == `SMB_OPC_READ) begin
        read_fails++;
        if (c.bytes_written != c.bytes && short_reads++ < 3)
          tb_log::error($sformatf("%s: failed with %03h after writing %0d of %0d data bytes", c.name(), c.exp_status[0],
                                  c.bytes_written, c.bytes));
      end else begin
        int reads = line_reads.reads_of(c.host_addr(c.stop));
        write_fails++;
        if (reads < 2 && no_refetch++ < 3)
          tb_log::error($sformatf("%s: failed with %03h but the failing page at offset %0d was read %0d times",
                                  c.name(), c.exp_status[0], c.stop, reads));
      end
    end
    expect_events(`SMB_EVC_H2D_PI_ROLLBACK, write_fails);
    expect_events(`SMB_EVC_H2D_PI_FAIL, write_fails);
    expect_events(`SMB_EVC_PI_READ_ERR, read_fails);
  endfunction

  function void report_statuses(bit [10:0] wanted[$]);
    foreach (statuses[st]) tb_log::info($sformatf("status %03h: %0d commands", st, statuses[st]));
    foreach (wanted[k])
      if (!statuses.exists(wanted[k])) tb_log::error($sformatf("no command completed with status %03h", wanted[k]));
  endfunction

  // Move a command to another LBA and keep its initial field on the LBA
  function void move_lba(tb_data_cmd c, bit [63:0] slba);
    c.slba = slba;
    env.ref_model.set_pi_field(c, env.be.ns[c.nsid-1].stag, slba);
  endfunction

  // LBA whose reference tag is two short of wrapping, apart from every other one used
  function bit [63:0] wrap_lba(int w);
    wrap_count++;
    return (64'd1 << 56) + (64'(wrap_count) << w) - 2;
  endfunction
endclass

// Every namespace, PRACT, PRCHK, STC and tuple fault in one format
class test_pif_checks extends tb_pif_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [10:0] wanted[$];
    bit ref_checked = 0;
    bit stag_checked = 0;
    bit sts_zero = 0;
    start();
    format_namespaces();
    bring_up(2);
    tb_log::info($sformatf("%s, STS %s", tb_pi::name(pif), sts_choice));
    show_namespaces();

    tb_log::info("clean commands on every namespace, PRACT set and clear, STC set and clear");
    foreach (pi_nsids[k]) begin
      tb_ns_cfg n = env.be.ns[pi_nsids[k]-1];
      if (n.pitype != 3 && n.ref_width() > 0) ref_checked = 1;
      if (n.sts != 0) stag_checked = 1;
      else sts_zero = 1;
      for (int pract = 0; pract < 2; pract++)
        for (int dir = 0; dir < 2; dir++)
          for (int stc = 0; stc < 2; stc++)
            send(pi_cmd(dir ? `SMB_OPC_WRITE : `SMB_OPC_READ, 1 + dir, pi_nsids[k], pract, 3'($urandom), stc, 0));
    end

    tb_log::info("every PRCHK value in both directions");
    for (int prchk = 0; prchk < 8; prchk++)
      for (int dir = 0; dir < 2; dir++)
        for (int pract = 0; pract < 2; pract++) begin
          int nsid = pi_nsids[$urandom%pi_nsids.size()];
          int fault = (dir == 1 && pract == 1) ? 0 : tb_urand_range(0, 4);
          send(pi_cmd(dir ? `SMB_OPC_WRITE : `SMB_OPC_READ, 1 + dir, nsid, pract, 3'(prchk),
                      env.be.ns[nsid-1].sts != 0 && tb_chance(50), fault));
        end

    tb_log::info("each tuple fault and escape on every namespace");
    foreach (pi_nsids[k])
      for (int fault = 1; fault <= FAULTS; fault++)
        for (int dir = 0; dir < 2; dir++) begin
          tb_ns_cfg n = env.be.ns[pi_nsids[k]-1];
          bit pract = dir ? 0 : tb_chance(50);
          bit stc = n.sts != 0 && (fault == 4 || tb_chance(30));
          send(pi_cmd(dir ? `SMB_OPC_WRITE : `SMB_OPC_READ, 1 + dir, pi_nsids[k], pract, prchk_for(fault), stc, fault));
        end

    tb_log::info("plain metadata with PRINFO and STC set");
    for (int i = 0; i < 12; i++)
      send(pi_cmd(i % 2 ? `SMB_OPC_WRITE : `SMB_OPC_READ, 1 + i % 2, 7 + i % 3, 1'($urandom), 3'($urandom), 1, 0));
    finish();
    check_failures();

    wanted = '{`SMB_ST_SUCCESS, `SMB_ST_GUARD_ERROR, `SMB_ST_APPTAG_ERROR};
    if (ref_checked) wanted.push_back(`SMB_ST_REFTAG_ERROR);
    if (stag_checked) wanted.push_back(`SMB_ST_STORTAG_ERROR);
    if (sts_zero) wanted.push_back(`SMB_ST_INVALID_PI);
    report_statuses(wanted);
  endtask
endclass

// Reference tags wrapping within their width, with the storage tag left alone
class test_pif_wrap extends tb_pif_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  // Types 1 and 2 with a narrow reference tag, and with the widest the format allows
  function void wrap_namespaces();
    int narrow = (pif == 0) ? 24 : (pif == 1) ? 64 : 40;
    pi_nsids.delete();
    for (int i = 0; i < 8; i++) begin
      model.set_namespace(i + 1, i % 2, 0, 1 + (i / 2) % 2, pif, (i < 4) ? narrow : tb_pi::sts_min(pif), BIG);
      pi_nsids.push_back(i + 1);
    end
  endfunction

  // Tuple of sector i that a Read must pass, for an ILBRT of any value
  function void store_good(tb_data_cmd c);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    bit [79:0] init = env.ref_model.init_field(c);
    for (int s = 0; s < c.sectors(); s++) begin
      bit [63:0] lba = c.slba + 64'(s);
      bit [127:0] t = model.stored_tuple(c.nsid - 1, lba);
      model.set_stored(c.nsid - 1, lba, tb_pi::pack(n.pif, tb_pi::guard_of(n.pif, t), 16'h0000,
                                                     tb_pi::compose(n.pif, n.sts, n.stag,
                                                                    tb_pi::expected_ref(n.pif, n.sts, n.pitype, init, s))));
    end
  endfunction

  // Host tuples whose whole field was incremented, carrying into the storage tag at the wrap
  function void carry_into_stag(tb_data_cmd c);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    bit [79:0] init = env.ref_model.init_field(c);
    for (int s = 0; s < c.sectors(); s++) begin
      bit [79:0] field = (init + 80'(s)) & tb_pi::field_ones(n.pif);
      c.tuples[s] = tb_pi::pack(n.pif, tb_pi::guard_of(n.pif, c.tuples[s]), tb_pi::app_of(n.pif, c.tuples[s]), field);
    end
  endfunction

  virtual task body();
    start();
    wrap_namespaces();
    bring_up(2);
    tb_log::info($sformatf("%s, reference tag wrap", tb_pi::name(pif)));
    show_namespaces();
    for (int round = 0; round < 3; round++) begin
      foreach (pi_nsids[k]) begin
        int nsid = pi_nsids[k];
        tb_ns_cfg n = env.be.ns[nsid-1];
        int w = n.ref_width();
        bit type1_wraps = w < 60;
        for (int mode = 0; mode < 4; mode++) begin
          bit [7:0] opc = (mode == 0) ? `SMB_OPC_READ : `SMB_OPC_WRITE;
          bit pract = mode == 1;
          tb_data_cmd c;
          int nlb = n.lba4k ? 3 : 7;
          if (n.pitype == 1 && !type1_wraps) continue;
          if (mode == 3 && n.sts == 0) continue;
          c = pi_cmd(opc, 1 + mode % 2, nsid, pract, 3'b111, n.sts != 0, 0, nlb);

          // Type 1 wraps where the LBA does, type 2 from any ILBRT
          if (n.pitype == 1) move_lba(c, wrap_lba(w));
          else env.ref_model.set_pi_field(c, n.stag, tb_pi::mask64(w) - 64'(tb_urand_range(1, 3)));
          if (opc == `SMB_OPC_READ) store_good(c);
          if (c.host_meta) model.host_tuples(c);
          if (mode == 3) carry_into_stag(c);
          c.shape = $sformatf("%s, wrapping at %0d bits, mode %0d", c.shape, w, mode);
          send(c);
        end
      end
    end
    finish();
    report_statuses('{`SMB_ST_SUCCESS, `SMB_ST_STORTAG_ERROR});
  endtask
endclass

// 16-byte metadata without protection information, next to 8-byte metadata
class test_pif_meta16 extends tb_pif_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    start();
    backpressure();
    model.set_namespace(7, 0, 2, 0, 0, 0);
    model.set_namespace(8, 1, 2, 0, 0, 0);
    model.set_namespace(9, 0, 1, 0, 0, 0);
    model.set_namespace(10, 1, 1, 0, 0, 0);

    // A format and STS a plain namespace ignores
    model.set_namespace(11, 0, 2, 0, 3, 100);
    bring_up(3);
    show_namespaces();
    for (int i = 0; i < 120; i++) begin
      int nsid = 7 + i % 5;
      bit [7:0] opc = tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE;
      tb_data_cmd c = model.new_cmd(opc, 1 + i % 3, nsid, random_nlb(nsid, 255, 31));
      c.prinfo = 4'($urandom);
      c.stc = tb_chance(50);
      c.cdw2 = $urandom;
      c.cdw3 = $urandom;
      if (tb_chance(40)) model.use_prp(c, tb_chance(50) ? 4 * tb_urand_range(0, 1023) : 0, tb_chance(30));
      else model.use_sgl(c, tb_urand_range(1, 24), opc == `SMB_OPC_READ ? 20 : 0, 0, tb_urand_range(1, 8));
      model.use_meta(c, c.sgl && tb_chance(50), tb_chance(30), tb_chance(30) ? tb_urand_range(1, 200) : 0);
      if (opc == `SMB_OPC_WRITE) model.host_tuples(c);
      send(c);
      if ((i + 1) % 40 == 0) tb_log::info($sformatf("%0d of 120 submitted", i + 1));
    end
    finish();
    report_statuses('{`SMB_ST_SUCCESS});
    if (statuses.num() != 1) tb_log::error("a plain metadata command failed");
  endtask
endclass

// Namespace validity and the protection information rules of admission
class test_pif_admission extends tb_pif_test;
  function new(tb_env env);
    super.new(env);
  endfunction

  function void admission_namespaces();
    model.set_namespace(1, 0, 1, 1, 0, 0, BIG);
    model.set_namespace(2, 1, 2, 1, 1, 16, BIG);
    model.set_namespace(3, 0, 0, 1, 2, 0, BIG);
    model.set_namespace(4, 1, 2, 2, 2, 48, BIG);
    model.set_namespace(5, 0, 3, 3, 0, 32, BIG);
    model.set_namespace(6, 0, 2, 1, 1, 64, BIG);
    model.set_namespace(7, 0, 1, 0, 0, 0);
    model.set_namespace(8, 0, 0, 0, 0, 0);

    // Entries the block must treat as not valid, and one plain entry that is
    model.set_namespace(9, 0, 1, 1, 3, 0);
    model.set_namespace(10, 0, 1, 1, 0, 33);
    model.set_namespace(11, 1, 2, 2, 1, 15);
    model.set_namespace(12, 0, 2, 3, 1, 65);
    model.set_namespace(13, 0, 2, 1, 2, 49);
    model.set_namespace(14, 0, 3, 0, 0, 0);
    model.set_namespace(15, 1, 2, 0, 3, 100);
    model.set_namespace(16, 0, 2, 1, 1, 0);
  endfunction

  function tb_data_cmd wrong_ilbrt(bit [7:0] opc, int nsid, bit pract, bit [2:0] prchk, bit prp_only = 0);
    tb_data_cmd c = pi_cmd(opc, 1, nsid, pract, prchk, 0, 0, -1, prp_only);
    tb_ns_cfg n = env.be.ns[nsid-1];
    env.ref_model.set_pi_field(c, n.stag, c.slba + 64'(tb_urand_range(1, 1000)));
    if (c.host_meta && opc == `SMB_OPC_WRITE) model.host_tuples(c);
    c.shape = $sformatf("%s, ILBRT off the LBA", c.shape);
    return c;
  endfunction

  virtual task body();
    int type1[4] = '{1, 2, 3, 6};
    start();
    admission_namespaces();
    bring_up(2);
    show_namespaces();

    tb_log::info("Reads, Writes and Flushes on entries that are not valid");
    for (int nsid = 9; nsid <= 16; nsid++) begin
      if (env.be.ns[nsid-1].usable()) continue;
      for (int dir = 0; dir < 2; dir++) begin
        tb_data_cmd c = pi_cmd(dir ? `SMB_OPC_WRITE : `SMB_OPC_READ, 1, nsid, 1, 3'b000, 0, 0, 0);
        send(c);
        if (c.exp_status[0] != `SMB_ST_INVALID_NS) tb_log::error($sformatf("namespace %0d predicted valid", nsid));
      end
      env.drv.submit(env.make_io(`SMB_OPC_FLUSH, 2, nsid, 0));
    end

    tb_log::info("type 1 ILBRT off the LBA, in every format");
    foreach (type1[k]) begin
      int nsid = type1[k];
      for (int dir = 0; dir < 2; dir++)
        for (int pract = 0; pract < 2; pract++) begin
          send(wrong_ilbrt(dir ? `SMB_OPC_WRITE : `SMB_OPC_READ, nsid, pract, 3'b001 | 3'($urandom)));
          send(wrong_ilbrt(dir ? `SMB_OPC_WRITE : `SMB_OPC_READ, nsid, pract, 3'($urandom) & 3'b110));
        end

      // ILBRT is the LBA modulo 2^w, whatever the LBA's upper bits hold
      for (int dir = 0; dir < 2; dir++) begin
        tb_data_cmd c = pi_cmd(dir ? `SMB_OPC_WRITE : `SMB_OPC_READ, 2, nsid, 1, 3'b111, 0, 0);
        move_lba(c, (64'(tb_urand_range(1, 255)) << 48) + (64'($urandom) << 16) + 64'(tb_urand_range(0, 65535)));
        c.shape = $sformatf("%s, LBA above the reference tag width", c.shape);
        send(c);
      end
    end

    tb_log::info("types 2 and 3 with any ILBRT");
    for (int i = 0; i < 8; i++)
      send(wrong_ilbrt(i % 2 ? `SMB_OPC_WRITE : `SMB_OPC_READ, 4 + (i / 2) % 2, i % 4 < 2, 3'b111));

    tb_log::info("STC with STS 0 and with STS set");
    for (int i = 0; i < 12; i++) begin
      int nsid = (i % 4 == 0) ? 1 : (i % 4 == 1) ? 3 : (i % 4 == 2) ? 2 : 4;
      send(pi_cmd(i % 2 ? `SMB_OPC_WRITE : `SMB_OPC_READ, 1, nsid, i % 3 == 0, 3'($urandom), 1, 0));
    end

    tb_log::info("plain namespaces ignore PRINFO and STC");
    for (int i = 0; i < 9; i++) begin
      int nsid = (i % 3 == 0) ? 7 : (i % 3 == 1) ? 8 : 15;
      tb_data_cmd c = pi_cmd(i % 2 ? `SMB_OPC_WRITE : `SMB_OPC_READ, 2, nsid, 1'($urandom), 3'($urandom), 1, 0);
      c.eilbrt = $urandom;
      c.cdw2 = $urandom;
      c.cdw3 = $urandom;
      send(c);
    end

    tb_log::info("earlier admission checks win over 1/81h");
    for (int kind = 0; kind < 5; kind++)
      for (int dir = 0; dir < 2; dir++) begin
        bit [7:0] opc = dir ? `SMB_OPC_WRITE : `SMB_OPC_READ;
        tb_data_cmd c;
        case (kind)
          0: begin
            c = wrong_ilbrt(opc, 1, 1, 3'b111, 1);
            c.slba = env.be.ns[0].size - 1;
            c.nlb = 1;
          end
          1: begin
            c = wrong_ilbrt(opc, 3, 0, 3'b111, 1);
            c.mptr[1:0] = 2'b10;
          end
          2: begin
            c = wrong_ilbrt(opc, 2, 1, 3'b111, 1);
            c.psdt = 2'b11;
          end
          3: begin
            c = pi_cmd(opc, 1, 1, 1, 3'b000, 1, 0, -1, 1);
            c.prp1[1:0] = 2'b01;
          end
          default: begin
            c = pi_cmd(opc, 1, 3, 1, 3'b000, 1, 0, 0, 1);
            c.fuse = 2'b01;
          end
        endcase
        model.predict(c);
        if (c.exp_status[0] == `SMB_ST_INVALID_PI || c.exp_status[0] == `SMB_ST_SUCCESS)
          tb_log::error($sformatf("%s: model gives %03h for an earlier admission error", c.name(), c.exp_status[0]));
        send(c);
      end
    finish();
    report_statuses('{`SMB_ST_SUCCESS, `SMB_ST_INVALID_NS, `SMB_ST_INVALID_PI, `SMB_ST_LBA_RANGE,
                      `SMB_ST_INVALID_FIELD});
  endtask
endclass

// Random traffic over namespaces of every format
class test_pif_mix extends tb_pif_test;
  function new(tb_env env);
    super.new(env);
    watchdog = 8_000_000;
  endfunction

  function void mixed_namespaces();
    pi_nsids.delete();
    for (int i = 0; i < 16; i++) begin
      int kind = i % 5;
      if (kind < 3) begin
        model.set_namespace(i + 1, 1'($urandom), tb_urand_range(0, 3), tb_urand_range(1, 3), kind,
                            tb_urand_range(tb_pi::sts_min(kind), tb_pi::sts_max(kind)), BIG);
      end else begin
        model.set_namespace(i + 1, 1'($urandom), (kind == 3) ? tb_urand_range(1, 2) : 0, 0, 0, 0);
      end
      pi_nsids.push_back(i + 1);
    end
  endfunction

  virtual task body();
    start();
    backpressure();
    mixed_namespaces();
    bring_up(3);
    show_namespaces();
    for (int i = 0; i < 240; i++) begin
      int nsid = pi_nsids[$urandom%pi_nsids.size()];
      tb_ns_cfg n = env.be.ns[nsid-1];
      bit [7:0] opc = tb_chance(50) ? `SMB_OPC_READ : `SMB_OPC_WRITE;
      bit pract = tb_chance(50);
      int fault = tb_chance(20) ? tb_urand_range(1, FAULTS) : 0;
      tb_data_cmd c;
      if (opc == `SMB_OPC_WRITE && fault != 0) pract = 0;
      c = pi_cmd(opc, 1 + i % 3, nsid, pract, fault ? prchk_for(fault) : 3'($urandom),
                 n.sts != 0 ? tb_chance(50) : tb_chance(3), fault, random_nlb(nsid, 255, 31));
      if (n.pitype == 1 && tb_chance(4)) begin
        env.ref_model.set_pi_field(c, n.stag, {$urandom, $urandom});
        if (c.host_meta && opc == `SMB_OPC_WRITE) model.host_tuples(c);
      end
      send(c);
      if ((i + 1) % 60 == 0) tb_log::info($sformatf("%0d of 240 submitted, %0d outstanding", i + 1, env.outstanding()));
    end
    finish();
    check_failures();
    report_statuses('{`SMB_ST_SUCCESS, `SMB_ST_GUARD_ERROR});
  endtask
endclass

function automatic tb_test tb_create_pif_test(string name, tb_env env);
  test_pif_checks t_pif_checks;
  test_pif_wrap t_pif_wrap;
  test_pif_meta16 t_pif_meta16;
  test_pif_admission t_pif_admission;
  test_pif_mix t_pif_mix;
  case (name)
    "pif_checks": begin
      t_pif_checks = new(env);
      return t_pif_checks;
    end
    "pif_wrap": begin
      t_pif_wrap = new(env);
      return t_pif_wrap;
    end
    "pif_meta16": begin
      t_pif_meta16 = new(env);
      return t_pif_meta16;
    end
    "pif_admission": begin
      t_pif_admission = new(env);
      return t_pif_admission;
    end
    "pif_mix": begin
      t_pif_mix = new(env);
      return t_pif_mix;
    end
    default: return null;
  endcase
endfunction
