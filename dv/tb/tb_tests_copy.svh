// Copy tests

// Successful Copies of every shape, checked on the media
class test_copy_basic extends tb_copy_test;
  int expected_checks;

  function new(tb_env env);
    super.new(env);
    watchdog = 8_000_000;
  endfunction

  // Run one Copy to its CQE and count it as one the media must show
  task one(int sqid, int nsid, int nlbs[$], bit sgl, string what, int offset = -1);
    tb_copy_cmd c = make(sqid, nsid, nlbs, sgl, offset);
    tb_log::info($sformatf("%s: %s", what, c.describe()));
    copy.predict(c);
    if (!c.status_ok(`SMB_ST_SUCCESS))
      tb_log::error($sformatf("%s: the model predicts %s for a Copy built to succeed", what, c.exp_text()));
    copy.run(c);
    expected_checks++;
  endtask

  // Lengths (0-based) of count ranges that add up to at most total sectors
  function void split(int count, int total, ref int nlbs[$]);
    int left = total - count;
    nlbs.delete();
    for (int r = 0; r < count; r++) begin
      int extra = (r == count - 1) ? tb_urand_range(0, left) : tb_urand_range(0, left / (count - r));
      nlbs.push_back(extra);
      left -= extra;
    end
  endfunction

  virtual task body();
    int nlbs[$];
    int plain512 = 1;
    int plain4k = 2;
    int pi512 = 3;
    int pi4k = 6;
    int guard32 = 7;
    int guard64 = 8;
    int meta512 = 9;
    int namespaces_all[$] = '{plain512, plain4k, pi512, pi4k, guard32, guard64, meta512};
    tb_copy_cmd pair[$];
    setup();

    tb_log::info("one range on each kind of namespace");
    foreach (namespaces_all[i]) begin
      int nsid = namespaces_all[i];
      int most = env.be.ns[nsid-1].lba4k ? 32 : 256;
      one(1, nsid, '{tb_urand_range(0, most - 1)}, 0, $sformatf("one range, namespace %0d", nsid));
    end

    tb_log::info("two ranges through PRPs and SGLs");
    foreach (namespaces_all[i]) begin
      int nsid = namespaces_all[i];
      int most = env.be.ns[nsid-1].lba4k ? 32 : 256;
      split(2, most, nlbs);
      one(1, nsid, nlbs, i % 2, $sformatf("two ranges, namespace %0d", nsid));
    end

    tb_log::info("256 ranges of one sector, format 0 and format 1, PRP lists and SGL segments");
    nlbs.delete();
    repeat (256) nlbs.push_back(0);
    one(1, plain512, nlbs, 0, "256 ranges, plain, PRP list", 4096 - 64);
    one(1, pi512, nlbs, 1, "256 ranges, 16b Guard, SGL");
    one(2, guard64, nlbs, 0, "256 ranges, format 1, PRP list", 4096 - 1000);
    one(2, guard64, nlbs, 1, "256 ranges, format 1, SGL");
    one(1, meta512, nlbs, 0, "256 ranges, plain metadata, PRP list", 8);

    tb_log::info("4 KiB LBAs up to one data slot");
    split(16, 32, nlbs);
    one(1, plain4k, nlbs, 0, "16 ranges, 4 KiB plain, PRP", 4096 - 96);
    split(32, 32, nlbs);
    one(2, guard32, nlbs, 1, "32 ranges, format 1, 4 KiB");
    one(1, pi4k, nlbs, 0, "32 ranges, type 3, 4 KiB", 4096 - 520);

    tb_log::info("two Copies in flight on two queues");
    for (int q = 1; q <= 2; q++) begin
      tb_copy_cmd c;
      split(tb_urand_range(2, 20), 200, nlbs);
      c = make(q, q == 1 ? pi512 : guard64, nlbs, q == 2);
      copy.submit(c);
      pair.push_back(c);
      expected_checks++;
    end
    foreach (pair[i]) copy.wait_done(pair[i]);

    finish();
    if (copy.media_checks != expected_checks)
      tb_log::error($sformatf("%0d of %0d Copies checked on the media", copy.media_checks, expected_checks));
  endtask
endclass

// MSRC, MSSRL, MCL and LBA range edges, and the first failing entry
class test_copy_limits extends tb_copy_test;
  int cases;

  function new(tb_env env);
    super.new(env);
    watchdog = 8_000_000;
  endfunction

  // Build a Copy of the given ranges and destination, check the model's prediction
  // against the status the case is written for, and run it
  task check(string what, int nsid, bit [63:0] slbas[$], int nlbs[$], bit [63:0] sdlba, bit [10:0] want,
             int sqid = 1, tb_copy_cmd c = null);
    if (c == null) begin
      c = copy.new_copy(sqid, nsid);
      foreach (nlbs[i]) void'(copy.add_range(c, nlbs[i], slbas[i]));
      copy.set_dest(c, sdlba);
      copy.lay_prp(c, 4 * tb_urand_range(0, 1023));
    end
    copy.predict(c);
    if (c.exp_status[0] != want)
      tb_log::error($sformatf("%s: the model predicts %s, the case is written for %03h", what, c.exp_text(), want));
    tb_log::info($sformatf("%s: expect %03h", what, want));
    copy.run(c);
    cases++;
  endtask

  // Fresh source LBAs for ranges of the given lengths
  function void place(int nlbs[$], ref bit [63:0] slbas[$]);
    slbas.delete();
    foreach (nlbs[i]) slbas.push_back(copy.fresh_lbas(nlbs[i] + 1));
  endfunction

  // Ranges of the given lengths with one bad entry at place bad, of kind 0 (too long) or
  // 1 (past the namespace)
  task first_failing(int bad, int kind, int later_kind);
    int nlbs[$] = '{1, 2, 0, 3, 1, 2};
    bit [63:0] slbas[$];
    bit [63:0] size = env.be.ns[0].size;
    if (kind == 0) nlbs[bad] = 8;
    place(nlbs, slbas);
    if (kind == 1) slbas[bad] = size - 64'(nlbs[bad]);

    // A second bad entry after the first must not decide
    if (later_kind >= 0 && bad + 1 < nlbs.size()) begin
      if (later_kind == 0) nlbs[bad+1] = 9;
      else slbas[bad+1] = size;
    end
    check($sformatf("entry %0d of %0d %s, a later entry %s", bad, nlbs.size(), kind ? "past the namespace" : "too long",
                    later_kind < 0 ? "good" : later_kind ? "past the namespace" : "too long"),
          1, slbas, nlbs, copy.fresh_lbas(32), kind ? `SMB_ST_LBA_RANGE : `SMB_ST_CMD_SIZE_LIMIT);
  endtask

  virtual task body();
    int nlbs[$];
    bit [63:0] slbas[$];
    bit [63:0] size;
    bit [31:0] value;
    tb_copy_cmd c;
    setup();
    size = env.be.ns[0].size;

    tb_log::info("MSRC 3, MSSRL 8, MCL 20 on namespace 1");
    copy.set_limits(1, 8, 3, 20);
    nlbs = '{0, 0, 0, 0};
    place(nlbs, slbas);
    check("NR at MSRC", 1, slbas, nlbs, copy.fresh_lbas(4), `SMB_ST_SUCCESS);
    nlbs = '{0, 0, 0, 0, 0};
    place(nlbs, slbas);
    check("NR one past MSRC", 1, slbas, nlbs, copy.fresh_lbas(5), `SMB_ST_CMD_SIZE_LIMIT);
    nlbs = '{7};
    place(nlbs, slbas);
    check("range at MSSRL", 1, slbas, nlbs, copy.fresh_lbas(8), `SMB_ST_SUCCESS);
    nlbs = '{8};
    place(nlbs, slbas);
    check("range one past MSSRL", 1, slbas, nlbs, copy.fresh_lbas(9), `SMB_ST_CMD_SIZE_LIMIT);
    nlbs = '{7, 7, 3};
    place(nlbs, slbas);
    check("total at MCL", 1, slbas, nlbs, copy.fresh_lbas(20), `SMB_ST_SUCCESS);
    nlbs = '{7, 7, 4};
    place(nlbs, slbas);
    check("total one past MCL", 1, slbas, nlbs, copy.fresh_lbas(21), `SMB_ST_CMD_SIZE_LIMIT);

    tb_log::info("LBA range edges of a source and of the destination");
    nlbs = '{3, 2};
    place(nlbs, slbas);
    slbas[1] = size - 3;
    check("source ends at the namespace end", 1, slbas, nlbs, copy.fresh_lbas(7), `SMB_ST_SUCCESS);
    slbas[1] = size - 2;
    check("source one past the namespace end", 1, slbas, nlbs, copy.fresh_lbas(7), `SMB_ST_LBA_RANGE);
    place(nlbs, slbas);
    check("destination ends at the namespace end", 1, slbas, nlbs, size - 7, `SMB_ST_SUCCESS);
    place(nlbs, slbas);
    check("destination one past the namespace end", 1, slbas, nlbs, size - 6, `SMB_ST_LBA_RANGE);
    place(nlbs, slbas);
    nlbs[1] = 8;
    check("destination past the end and a range too long", 1, slbas, nlbs, size - 2, `SMB_ST_CMD_SIZE_LIMIT);

    tb_log::info("first failing entry at the first, a middle and the last place");
    copy.set_limits(1, 8, 7, 20);
    for (int kind = 0; kind <= 1; kind++) begin
      first_failing(0, kind, -1);
      first_failing(3, kind, 1 - kind);
      first_failing(5, kind, -1);
      first_failing(2, kind, kind);
    end

    tb_log::info("within one entry MSSRL comes before the LBA range");
    nlbs = '{0, 8};
    place(nlbs, slbas);
    slbas[1] = size - 4;
    check("entry too long and past the end", 1, slbas, nlbs, copy.fresh_lbas(10), `SMB_ST_CMD_SIZE_LIMIT);

    tb_log::info("MCL written above 256 keeps 256, and one data slot bounds it");
    copy.set_limits(1, 65535, 255, 300);
    copy.set_limits(2, 65535, 255, 300);
    env.fw.read(16'(SMB_APB_COPY_TABLE + 4), value);
    if (value != 256) tb_log::error($sformatf("MCL of namespace 1 reads %0d after a write of 300, expected 256", value));
    env.fw.read(16'(SMB_APB_COPY_TABLE + 8 + 4), value);
    if (value != 32) tb_log::error($sformatf("MCL of namespace 2 reads %0d after a write of 300, expected 32", value));
    nlbs = '{127, 127};
    place(nlbs, slbas);
    check("256 sectors at the kept MCL", 1, slbas, nlbs, copy.fresh_lbas(256), `SMB_ST_SUCCESS);
    nlbs = '{127, 128};
    place(nlbs, slbas);
    check("257 sectors", 1, slbas, nlbs, copy.fresh_lbas(257), `SMB_ST_CMD_SIZE_LIMIT);
    nlbs = '{15, 15};
    place(nlbs, slbas);
    check("32 sectors of 4 KiB", 2, slbas, nlbs, copy.fresh_lbas(32), `SMB_ST_SUCCESS);
    nlbs = '{15, 16};
    place(nlbs, slbas);
    check("33 sectors of 4 KiB", 2, slbas, nlbs, copy.fresh_lbas(33), `SMB_ST_CMD_SIZE_LIMIT);

    tb_log::info("MSRC 255 takes 256 ranges, and MSRC 0 only one");
    nlbs.delete();
    repeat (256) nlbs.push_back(0);
    place(nlbs, slbas);
    check("256 ranges at MSRC 255", 1, slbas, nlbs, copy.fresh_lbas(256), `SMB_ST_SUCCESS);
    copy.set_limits(1, 65535, 0, 256);
    nlbs = '{5};
    place(nlbs, slbas);
    check("one range at MSRC 0", 1, slbas, nlbs, copy.fresh_lbas(6), `SMB_ST_SUCCESS);
    nlbs = '{5, 0};
    place(nlbs, slbas);
    check("two ranges at MSRC 0", 1, slbas, nlbs, copy.fresh_lbas(7), `SMB_ST_CMD_SIZE_LIMIT);

    tb_log::info("reference tag of a type 1 entry, checked in its place among the entry checks");
    c = copy.new_copy(1, 3);
    c.prinfor[`SMB_PRCHK_REF] = 1'b1;
    repeat (4) void'(copy.add_range(c, 1));
    c.ranges[2].srt ^= 80'h10;
    copy.set_dest(c, copy.fresh_lbas(8));
    copy.lay_prp(c);
    check("EILBRT of entry 2 is not its SLBA", 3, slbas, nlbs, 0, `SMB_ST_INVALID_PI, 1, c);

    finish();
    if (cases != 28) tb_log::error($sformatf("%0d limit cases run, expected 28", cases));
  endtask
endclass

// Range entry reads that fail once and twice, in PRP lists and SGL segments
class test_copy_list_errors extends tb_copy_test;
  int cases;

  function new(tb_env env);
    super.new(env);
    watchdog = 8_000_000;
  endfunction

  function int log_count(bit [7:0] code);
    int count = 0;
    foreach (env.fw.events[i]) if (env.fw.events[i].data[7:0] == code) count++;
    return count;
  endfunction

  // One Copy whose entry read at host address target fails times times
  task inject(bit sgl, int kind, int times, bit on_list, string what);
    int nlbs[$];
    tb_copy_cmd c;
    tb_err_rule rule;
    bit [63:0] line;
    int retries = log_count(`SMB_EVC_COPY_LIST_RETRY);
    int fails = log_count(`SMB_EVC_COPY_LIST_FAIL);
    repeat (256) nlbs.push_back(0);
    c = make(1, 1, nlbs, sgl, 4096 - 4 * tb_urand_range(1, 200), 0);

    // Fail a line of the entries, or a line of the PRP list or SGL segment that points at them
    if (!on_list) line = {c.host_addr(32 * tb_urand_range(0, 255))} & ~64'h3F;
    else if (!sgl) line = c.prp2 & ~64'h3F;
    else line = c.segs[c.segs.size() / 2].addr & ~64'h3F;
    copy.predict(c);
    if (times > 1) begin
      c.exp_status.delete();
      c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
      c.fail_step = TB_COPY_LIST;
      c.reaches_source = 0;
      c.reaches_be = 0;
    end
    rule = env.host.add_rd_rule(line, line + 63, kind, times);
    tb_log::info($sformatf("%s: %s, line %h fails %0d times, expect %s", what, c.describe(), line, times, c.exp_text()));
    copy.submit(c);
    copy.wait_done(c);
    if (rule.hits != times)
      tb_log::error($sformatf("%s: the failing line was read %0d times with an error, expected %0d", what, rule.hits,
                              times));
    rule.count = 0;

    // Let firmware drain the log before counting its codes
    repeat (2000) @(posedge env.ctl.clk);
    if (!on_list && log_count(`SMB_EVC_COPY_LIST_RETRY) != retries + 1)
      tb_log::error($sformatf("%s: %0d error-log entries of code 14h, expected %0d", what,
                              log_count(`SMB_EVC_COPY_LIST_RETRY), retries + 1));
    if (!on_list && log_count(`SMB_EVC_COPY_LIST_FAIL) != fails + (times > 1))
      tb_log::error($sformatf("%s: %0d error-log entries of code 15h, expected %0d", what,
                              log_count(`SMB_EVC_COPY_LIST_FAIL), fails + (times > 1)));
    cases++;
  endtask

  virtual task body();
    string kinds[3] = '{"poison", "SLVERR", "DECERR"};
    setup();
    for (int sgl = 0; sgl <= 1; sgl++) begin
      for (int kind = tb_err_rule::POISON; kind <= tb_err_rule::DECERR; kind++) begin
        for (int times = 1; times <= 2; times++) begin
          inject(sgl, kind, times, 0, $sformatf("%s entry read, %s %s", sgl ? "SGL" : "PRP", kinds[kind],
                                               times == 1 ? "once" : "twice"));
        end
      end
      for (int times = 1; times <= 2; times++)
        inject(sgl, tb_err_rule::SLVERR, times, 1, $sformatf("%s line read, SLVERR %s", sgl ? "SGL segment" : "PRP list",
                                                              times == 1 ? "once" : "twice"));
    end
    finish();
    if (cases != 16) tb_log::error($sformatf("%0d list error cases run, expected 16", cases));
  endtask
endclass

function automatic tb_test tb_create_copy_test(string name, tb_env env);
  test_copy_basic t_copy_basic;
  test_copy_limits t_copy_limits;
  test_copy_list_errors t_copy_list_errors;
  case (name)
    "copy_basic": begin
      t_copy_basic = new(env);
      return t_copy_basic;
    end
    "copy_limits": begin
      t_copy_limits = new(env);
      return t_copy_limits;
    end
    "copy_list_errors": begin
      t_copy_list_errors = new(env);
      return t_copy_list_errors;
    end
    default: return null;
  endcase
endfunction
