// Copy command and model

// Steps of a Copy, where a check fails or a stop lands
localparam int TB_COPY_ADMISSION = 0;
localparam int TB_COPY_WAITING = 1;
localparam int TB_COPY_LIST = 2;
localparam int TB_COPY_SOURCE = 3;
localparam int TB_COPY_VERIFY = 4;
localparam int TB_COPY_DESTINATION = 5;
localparam int TB_COPY_DONE = 6;

// COPY_CTRL bits
localparam bit [2:0] TB_COPY_ENABLE = 3'b001;
localparam bit [2:0] TB_COPY_FMT0 = 3'b010;
localparam bit [2:0] TB_COPY_FMT1 = 3'b100;
localparam bit [2:0] TB_COPY_ALL = 3'b111;

function automatic string tb_copy_step_name(int step);
  case (step)
    TB_COPY_ADMISSION: return "admission";
    TB_COPY_WAITING: return "waiting";
    TB_COPY_LIST: return "list";
    TB_COPY_SOURCE: return "source";
    TB_COPY_VERIFY: return "verify";
    TB_COPY_DESTINATION: return "destination";
    default: return "done";
  endcase
endfunction

// One source range entry
class tb_copy_range;
  bit [63:0] slba;
  int nlb;
  bit [79:0] srt;
  bit [15:0] elbat;
  bit [15:0] elbatm;
  bit [7:0] filler[40];

  function new();
    foreach (filler[i]) filler[i] = 8'($urandom);
  endfunction

  function int sectors();
    return nlb + 1;
  endfunction

  // Byte b of the entry in format 0 (32 bytes) or format 1 (40 bytes)
  function bit [7:0] entry_byte(bit fmt1, int b);
    if (b >= 8 && b < 16) return slba[8*(b-8)+:8];
    if (b == 16 || b == 17) return 8'(nlb >> (8 * (b - 16)));
    if (!fmt1) begin
      if (b >= 24 && b < 28) return srt[8*(b-24)+:8];
      if (b == 28 || b == 29) return elbat[8*(b-28)+:8];
      if (b == 30 || b == 31) return elbatm[8*(b-30)+:8];
    end else begin
      // The 80-bit field is big endian, byte 26 holding its top byte
      if (b >= 26 && b < 36) return srt[8*(35-b)+:8];
      if (b == 36 || b == 37) return elbat[8*(b-36)+:8];
      if (b == 38 || b == 39) return elbatm[8*(b-38)+:8];
    end
    return filler[b];
  endfunction

  function string describe();
    return $sformatf("SLBA %h NLB %0d", slba, nlb);
  endfunction
endclass

// A Copy as the host builds it, with its prediction and what the agents saw of it
class tb_copy_cmd extends tb_data_cmd;
  // SQE fields (LBST and ILBRT sit in cdw2, cdw3 and eilbrt, LBAT and LBATM in elbat and elbatm)
  tb_copy_range ranges[$];
  bit [3:0] desfmt;
  bit [3:0] prinfor;
  bit [3:0] prinfow;
  bit stcr;
  bit stcw;
  bit [63:0] sdlba;
  bit limited_retry;
  bit [7:0] cdw12_spare;

  // Entry bytes replaced after the layout, as a host that breaks an entry would
  bit [7:0] entry_override[int];

  // Prediction
  int fail_step;
  int fail_index;
  longint total;
  bit [127:0] dest_tuples[$];
  bit [511:0] dest_lines[$];
  bit reaches_source;

  // Observations
  int ranges_seen;
  bit source_seen;
  bit dest_seen;
  bit source_cpl_seen;
  bit dest_cpl_seen;
  bit [10:0] source_status;
  bit [10:0] dest_status;
  int abort_tags;
  longint t_source;
  longint t_dest;
  bit media_checked;

  function new();
    super.new();
    opc = `SMB_OPC_COPY;
    fail_step = TB_COPY_DONE;
    fail_index = -1;
  endfunction

  function int nr();
    return ranges.size() - 1;
  endfunction

  function bit fmt1();
    return desfmt == `SMB_DESFMT_1;
  endfunction

  function int entry_size();
    return fmt1() ? 40 : 32;
  endfunction

  // Length of the entry buffer that the data pointer describes
  function int entry_bytes();
    return ranges.size() * entry_size();
  endfunction

  function bit [7:0] entry_byte(int x);
    if (entry_override.exists(x)) return entry_override[x];
    return ranges[x/entry_size()].entry_byte(fmt1(), x % entry_size());
  endfunction

  function longint sectors_total();
    longint sum = 0;
    foreach (ranges[r]) sum += ranges[r].sectors();
    return sum;
  endfunction

  virtual function bit [511:0] sqe();
    bit [511:0] e = '0;
    e[`SMB_SQE_OPC] = opc;
    e[`SMB_SQE_FUSE] = fuse;
    e[`SMB_SQE_PSDT] = psdt;
    e[`SMB_SQE_CID] = cid;
    e[`SMB_SQE_NSID] = nsid;
    e[`SMB_SQE_MPTR] = mptr;
    e[`SMB_SQE_PRP1] = prp1;
    e[`SMB_SQE_PRP2] = prp2;
    e[`SMB_SQE_CDW2] = cdw2;
    e[`SMB_SQE_CDW3] = cdw3;
    e[`SMB_SQE_SDLBA] = sdlba;
    e[`SMB_SQE_NR] = 8'(nr());
    e[`SMB_SQE_DESFMT] = desfmt;
    e[`SMB_SQE_PRINFOR] = prinfor;
    e[407:400] = cdw12_spare;
    e[`SMB_SQE_STCR] = stcr;
    e[`SMB_SQE_STCW] = stcw;
    e[`SMB_SQE_PRINFOW] = prinfow;
    e[`SMB_SQE_FUA] = fua;
    e[`SMB_SQE_LR] = limited_retry;
    e[`SMB_SQE_CDW13] = cdw13;
    e[`SMB_SQE_EILBRT] = eilbrt;
    e[`SMB_SQE_ELBAT] = elbat;
    e[`SMB_SQE_ELBATM] = elbatm;
    return e;
  endfunction

  function string describe();
    return $sformatf("%s: %0d ranges, %0d sectors, format %0d, SDLBA %h, %s", name(), ranges.size(), sectors_total(),
                     desfmt, sdlba, shape);
  endfunction
endclass

typedef class tb_copy_model;

// Back-end hook that hands the destination check to the model
class tb_copy_be_hook extends tb_be_copy_hook;
  tb_copy_model model;

  virtual function void destination(int tag, bit [127:0] desc, longint now);
    model.destination_check(tag, desc, now);
  endfunction
endclass

class tb_copy_model;
  tb_env env;
  tb_data_model data;
  tb_copy_be_hook be_hook;

  // COPY_CTRL as firmware last wrote it
  bit [2:0] ctrl;

  // Copies not yet completed in submission order, every Copy, and Copies by tag
  tb_copy_cmd open[$];
  tb_copy_cmd all[$];
  tb_copy_cmd by_tag[int];

  // Counts for the end of the test
  int cqes_checked;
  int media_checks;
  int dest_checks;

  function new(tb_env env, tb_data_model data = null);
    this.env = env;
    this.data = data;
    if (this.data == null) begin
      tb_data_model made = new(env);
      this.data = made;
    end
    be_hook = new();
    be_hook.model = this;
    env.be.copy_hook = be_hook;
    env.sb.copy = this;
    ctrl = env.fw.copy_ctrl;
  endfunction

  // Write COPY_CTRL and tell the reference model
  task set_ctrl(bit [2:0] value);
    env.fw.set_copy_ctrl(value);
    ctrl = value;
  endtask

  // Write the Copy table entry of one namespace
  task set_limits(int nsid, int mssrl, int msrc, int mcl);
    tb_ns_cfg n = env.be.ns[nsid-1];
    n.copy_mssrl = mssrl;
    n.copy_msrc = msrc;
    n.copy_mcl = mcl;
    env.fw.set_copy_limits(nsid);
  endtask

  // Effective MCL: the value kept, at most 256, and at most one data slot of sectors
  function int mcl(int nsidx);
    tb_ns_cfg n = env.be.ns[nsidx];
    int kept = (n.copy_mcl > 256) ? 256 : n.copy_mcl;
    int slot = n.lba4k ? 32 : 256;
    return (kept < slot) ? kept : slot;
  endfunction

  function int mssrl(int nsidx);
    return env.be.ns[nsidx].copy_mssrl & SMB_COPY_MSSRL_MASK;
  endfunction

  function int msrc(int nsidx);
    return env.be.ns[nsidx].copy_msrc & SMB_COPY_MSRC_MASK;
  endfunction

  // Format that suits a namespace: 1 with 32b or 64b Guard, else 0
  function bit [3:0] suited_format(int nsid);
    tb_ns_cfg n = env.be.ns[nsid-1];
    return (n.pitype != 0 && n.pif != 0) ? `SMB_DESFMT_1 : `SMB_DESFMT_0;
  endfunction

  // Empty Copy on a namespace, its ignored fields random
  function tb_copy_cmd new_copy(int sqid, int nsid);
    tb_copy_cmd c = new();
    c.sqid = sqid;
    c.nsid = nsid;
    c.desfmt = suited_format(nsid);
    c.fua = tb_chance(30);
    c.limited_retry = tb_chance(50);
    c.cdw12_spare = 8'($urandom);
    c.cdw13 = $urandom;
    c.cdw2 = $urandom;
    c.cdw3 = $urandom;
    c.eilbrt = $urandom;
    c.elbat = 16'($urandom);
    c.elbatm = 16'($urandom);
    if (env.be.ns[nsid-1].pitype != 0) default_pi(c);
    return c;
  endfunction

  // PRINFOR, PRINFOW, STCR and STCW that pass every check against the stored tuples
  function void default_pi(tb_copy_cmd c);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    bit pract = tb_chance(60);
    c.prinfor = {pract, 3'($urandom)};
    c.prinfow = {pract, 3'($urandom)};
    c.stcr = n.sts != 0 && tb_chance(50);
    c.stcw = n.sts != 0 && tb_chance(50);

    // A kept tuple carries its source LBA as reference tag, which the destination would refuse
    if (!pract) c.prinfow[`SMB_PRCHK_REF] = 1'b0;
    c.elbatm = 16'h0000;
  endfunction

  // Fresh LBAs that no earlier command touched
  function bit [63:0] fresh_lbas(longint count);
    bit [63:0] lba = env.next_lba;
    env.next_lba += 64'(count + tb_urand_range(0, 7));
    return lba;
  endfunction

  // Append a range of nlb + 1 sectors at fresh LBAs, or at slba, whose fields pass the checks
  function tb_copy_range add_range(tb_copy_cmd c, int nlb, bit [63:0] slba = '1);
    tb_copy_range r = new();
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    r.nlb = nlb;
    r.slba = (slba == '1) ? fresh_lbas(nlb + 1) : slba;
    r.srt = {16'($urandom), $urandom, $urandom};
    r.elbat = 16'($urandom);
    r.elbatm = 16'($urandom);
    if (n.pitype != 0) begin
      r.srt = tb_pi::compose(n.pif, n.sts, n.stag, r.slba);
      if (!c.fmt1()) r.srt[79:32] = 48'($urandom);
      else if (n.pif == 2) r.srt[79:48] = $urandom;
      r.elbat = 16'h0000;
    end
    c.ranges.push_back(r);
    return r;
  endfunction

  // Set SDLBA and the destination fields that pass the checks
  function void set_dest(tb_copy_cmd c, bit [63:0] sdlba);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    c.sdlba = sdlba;
    if (n.pitype != 0) env.ref_model.set_pi_field(c, n.stag, sdlba);
  endfunction

  // Lay the range entries out through PRPs from the given page offset
  function void lay_prp(tb_copy_cmd c, int offset = 0, bit near_end = 0);
    c.bytes = c.entry_bytes();
    data.use_prp(c, offset, near_end);
    write_entries(c);
  endfunction

  // Lay the range entries out through an SGL of Data Blocks in segments
  function void lay_sgl(tb_copy_cmd c, int max_items = 8, int max_per_seg = 4, bit direct_ok = 1);
    c.bytes = c.entry_bytes();
    data.pack_page = 0;
    data.sgl_items(c, c.bytes, max_items, 0, 1, 40, 0);
    data.sgl_layout(c, max_per_seg, 0, direct_ok);
    write_entries(c);
  endfunction

  // Write the entry bytes at their host addresses
  function void write_entries(tb_copy_cmd c);
    for (int x = 0; x < c.bytes; x++) env.hmem.write_byte(c.host_addr(x), c.entry_byte(x));
  endfunction

  // Source LBA, range and sector within the range of Copy sector k
  function void source_of(tb_copy_cmd c, int k, output bit [63:0] lba, output int range, output int j);
    int base = 0;
    lba = '1;
    range = -1;
    j = -1;
    foreach (c.ranges[r]) begin
      if (k < base + c.ranges[r].sectors()) begin
        range = r;
        j = k - base;
        lba = c.ranges[r].slba + 64'(j);
        return;
      end
      base += c.ranges[r].sectors();
    end
  endfunction

  // Guard over the stored data of one sector
  function bit [63:0] media_guard(int nsidx, bit [63:0] lba);
    tb_ns_cfg n = env.be.ns[nsidx];
    bit [63:0] state = tb_guard::init(n.pif);
    for (int l = 0; l < n.sector_bytes() / 64; l++)
      state = tb_guard_table::update_line(n.pif, state, env.be.media_line(nsidx, lba, l));
    return tb_guard::final_guard(n.pif, state);
  endfunction

  // Admission rows in table order
  function bit [10:0] admission(tb_copy_cmd c);
    tb_ns_cfg n;
    longint bytes = c.entry_bytes();
    if (!ctrl[`SMB_COPYC_EN]) return `SMB_ST_INVALID_OPCODE;
    if (c.fuse != 0) return `SMB_ST_INVALID_FIELD;
    if (c.nsid < 1 || c.nsid > 16 || !env.be.ns[c.nsid-1].usable()) return `SMB_ST_INVALID_NS;
    n = env.be.ns[c.nsid-1];
    if (c.psdt == 2'b11 || c.desfmt > `SMB_DESFMT_1 || c.desfmt != suited_format(c.nsid)) return `SMB_ST_INVALID_FIELD;
    if (!ctrl[c.fmt1() ? `SMB_COPYC_FMT1 : `SMB_COPYC_FMT0]) return `SMB_ST_INVALID_FIELD;
    if (c.nr() > msrc(c.nsid - 1)) return `SMB_ST_CMD_SIZE_LIMIT;
    if (c.psdt == `SMB_PSDT_PRP && c.prp1[1:0] != 0) return `SMB_ST_PRP_OFFSET;
    if (c.psdt == `SMB_PSDT_PRP && c.prp1[11:0] + bytes > 4096) begin
      if (c.prp2[1:0] != 0) return `SMB_ST_PRP_OFFSET;
      if (c.prp1[11:0] + bytes <= 8192 && c.prp2[11:0] != 0) return `SMB_ST_PRP_OFFSET;
    end
    return pi_admission(c);
  endfunction

  // Protection information rows of a Copy, in order
  function bit [10:0] pi_admission(tb_copy_cmd c);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    if (n.pitype == 0) return `SMB_ST_SUCCESS;
    if (c.prinfor[3] != c.prinfow[3]) return `SMB_ST_INVALID_FIELD;
    if (c.stcr && n.sts == 0) return `SMB_ST_INVALID_PI;
    if (c.stcw && n.sts == 0) return `SMB_ST_INVALID_PI;
    if (n.pitype == 1 && c.prinfow[`SMB_PRCHK_REF] &&
        tb_pi::ref_of(n.pif, n.sts, env.ref_model.init_field(c)) != (c.sdlba & tb_pi::mask64(n.ref_width())))
      return `SMB_ST_INVALID_PI;
    return `SMB_ST_SUCCESS;
  endfunction

  // Entry checks in list order, then SDLBA plus the total; index of the failing entry
  function bit [10:0] list_checks(tb_copy_cmd c, output int index);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    bit [64:0] sum = 0;
    index = -1;
    foreach (c.ranges[r]) begin
      tb_copy_range g = c.ranges[r];
      index = r;
      if (g.sectors() > mssrl(c.nsid - 1)) return `SMB_ST_CMD_SIZE_LIMIT;
      if (65'(g.slba) + 65'(g.sectors()) > 65'(n.size)) return `SMB_ST_LBA_RANGE;
      if (n.pitype == 1 && c.prinfor[`SMB_PRCHK_REF] &&
          tb_pi::ref_of(n.pif, n.sts, g.srt) != (g.slba & tb_pi::mask64(n.ref_width())))
        return `SMB_ST_INVALID_PI;
      sum += 65'(g.sectors());
      if (sum > 65'(mcl(c.nsid - 1))) return `SMB_ST_CMD_SIZE_LIMIT;
    end
    index = c.ranges.size();
    if (65'(c.sdlba) + sum > 65'(n.size)) return `SMB_ST_LBA_RANGE;
    index = -1;
    return `SMB_ST_SUCCESS;
  endfunction

  // Source checks, then destination checks or generation, sector by sector; fills the
  // destination tuples and returns the first failing sector's status
  function bit [10:0] verify(tb_copy_cmd c, output int sector);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    int nsidx = c.nsid - 1;
    bit [79:0] init = env.ref_model.init_field(c);
    bit [10:0] first = `SMB_ST_SUCCESS;
    sector = -1;
    c.dest_tuples.delete();
    for (int k = 0; k < c.total; k++) begin
      bit [63:0] lba;
      int r;
      int j;
      bit [127:0] t;
      bit [127:0] out;
      bit [63:0] guard;
      bit [10:0] st;
      source_of(c, k, lba, r, j);
      t = env.be.media_entry(nsidx, lba);
      out = t;
      if (n.pitype != 0) begin
        guard = media_guard(nsidx, lba);
        st = tb_pi::check(n.pif, n.sts, n.pitype, c.prinfor[2:0], c.stcr, t, guard, c.ranges[r].elbat,
                          c.ranges[r].elbatm, c.ranges[r].srt, j);
        if (st == `SMB_ST_SUCCESS && !c.prinfow[3])
          st = tb_pi::check(n.pif, n.sts, n.pitype, c.prinfow[2:0], c.stcw, t, guard, c.elbat, c.elbatm, init, k);
        if (c.prinfow[3]) out = tb_pi::generate_tuple(n.pif, n.sts, n.pitype, guard, c.elbat, init, k);
        if (st != `SMB_ST_SUCCESS && first == `SMB_ST_SUCCESS) begin
          first = st;
          sector = k;
        end
      end
      if (n.meta_bytes() == 8) out[127:64] = '0;
      c.dest_tuples.push_back(out);
    end
    return first;
  endfunction

  // Status a back-end fault gives one step of this Copy, success when none applies
  function bit [10:0] fault_status(tb_copy_cmd c, int step);
    foreach (env.be.copy_faults[i]) begin
      tb_be_copy_fault f = env.be.copy_faults[i];
      if (f.step != step || f.count == 0 || f.never) continue;
      if (f.first_slba != '1 && f.first_slba != c.ranges[0].slba) continue;
      return f.status;
    end
    return `SMB_ST_SUCCESS;
  endfunction

  // Predict status, failing step, destination tuples and data
  function void predict(tb_copy_cmd c);
    bit [10:0] st;
    int index;
    c.total = c.sectors_total();
    c.fail_step = TB_COPY_ADMISSION;
    c.fail_index = -1;
    st = admission(c);
    if (st == `SMB_ST_SUCCESS) begin
      c.fail_step = TB_COPY_LIST;
      st = list_checks(c, index);
      c.fail_index = index;
    end
    c.reaches_source = st == `SMB_ST_SUCCESS;
    if (st == `SMB_ST_SUCCESS) begin
      c.fail_step = TB_COPY_SOURCE;
      st = fault_status(c, 0);
    end
    if (c.reaches_source) begin
      bit [10:0] checks = verify(c, index);
      if (st == `SMB_ST_SUCCESS && checks != `SMB_ST_SUCCESS) begin
        c.fail_step = TB_COPY_VERIFY;
        c.fail_index = index;
        st = checks;
      end
      predict_data(c);
    end
    if (st == `SMB_ST_SUCCESS) begin
      c.fail_step = TB_COPY_DESTINATION;
      st = fault_status(c, 1);
    end
    if (st == `SMB_ST_SUCCESS) c.fail_step = TB_COPY_DONE;
    c.exp_status.delete();
    c.exp_status.push_back(st);
    c.reaches_be = c.reaches_source;
  endfunction

  // Source data as it will land on the destination, taken now so an overlap cannot change it
  function void predict_data(tb_copy_cmd c);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    c.dest_lines.delete();
    for (int k = 0; k < c.total; k++) begin
      bit [63:0] lba;
      int r;
      int j;
      source_of(c, k, lba, r, j);
      for (int l = 0; l < n.sector_bytes() / 64; l++) c.dest_lines.push_back(env.be.media_line(c.nsid - 1, lba, l));
    end
  endfunction

  // Place a Copy on its SQ, predicting it first unless the test already has
  task submit(tb_copy_cmd c, bit ring = 1);
    if (c.exp_status.size() == 0) predict(c);
    all.push_back(c);
    open.push_back(c);
    tb_log::debug($sformatf("%s, expect %s after the %s step", c.describe(), c.exp_text(), tb_copy_step_name(c.fail_step)));
    env.drv.submit(c, ring);
  endtask

  // Wait for the CQE of a Copy
  task wait_done(tb_copy_cmd c, int timeout = 400000);
    int waited = 0;
    while (!c.done && waited < timeout) begin
      repeat (10) @(posedge env.ctl.clk);
      waited += 10;
    end
    if (!c.done)
      tb_log::error($sformatf("%s: no CQE after %0d cycles (ranges %0d, source %0d/%0d, destination %0d/%0d)", c.name(),
                              timeout, c.ranges_seen, c.source_seen, c.source_cpl_seen, c.dest_seen, c.dest_cpl_seen));
  endtask

  // Submit, wait and report
  task run(tb_copy_cmd c, int timeout = 400000);
    submit(c);
    wait_done(c, timeout);
    tb_log::info($sformatf("%s: status %03h, expected %s", c.describe(), c.cqe[123:113], c.exp_text()));
  endtask

  // Scoreboard: a range descriptor or a Copy command descriptor
  function void desc(bit [127:0] d, longint t);
    if (d[`SMB_DESC_TYPE] == `SMB_DT_RANGE) range_desc(d, t);
    else command_desc(d, t);
  endfunction

  // First open Copy whose first range a range descriptor 0 names
  function tb_copy_cmd match_first(bit [127:0] d);
    foreach (open[i]) begin
      tb_copy_cmd c = open[i];
      if (c.tag >= 0 || !c.reaches_source || c.ranges.size() == 0) continue;
      if (c.ranges[0].slba == d[`SMB_DESC_SLBA] && 16'(c.ranges[0].nlb) == d[`SMB_DESC_NLB]) return c;
    end
    return null;
  endfunction

  function void range_desc(bit [127:0] d, longint t);
    int tag = d[`SMB_DESC_TAG];
    int index = d[`SMB_DESC_RANGE_IDX];
    tb_copy_cmd c;
    if (index == 0) begin
      string owner;
      c = match_first(d);
      if (c == null) begin
        tb_log::error($sformatf("range descriptor 0 of tag %0d matches no Copy waiting for its list: %h", tag, d));
        return;
      end
      owner = env.sb.tag_owner(tag, t);
      if (owner != "") tb_log::error($sformatf("%s: tag %0d still in use by %s", c.name(), tag, owner));
      c.tag = tag;
      by_tag[tag] = c;
      env.sb.by_tag[tag] = c;
      env.be.tag_sqid[tag] = c.sqid;
    end else begin
      if (!by_tag.exists(tag) || by_tag[tag].source_seen) begin
        tb_log::error($sformatf("range descriptor %0d of tag %0d belongs to no Copy in its source step", index, tag));
        return;
      end
      c = by_tag[tag];
    end
    if (index != c.ranges_seen) tb_log::error($sformatf("%s: range descriptor %0d after %0d ranges", c.name(), index,
                                                        c.ranges_seen));
    else if (index >= c.ranges.size()) tb_log::error($sformatf("%s: range descriptor %0d past its %0d ranges", c.name(),
                                                               index, c.ranges.size()));
    else if (c.ranges[index].slba != d[`SMB_DESC_SLBA] || 16'(c.ranges[index].nlb) != d[`SMB_DESC_NLB])
      tb_log::error($sformatf("%s: range descriptor %0d carries SLBA %h NLB %0d, expected %s", c.name(), index,
                              d[`SMB_DESC_SLBA], d[`SMB_DESC_NLB], c.ranges[index].describe()));
    c.ranges_seen++;
  endfunction

  // Fields that both command descriptors of a Copy share with a Write
  function string common_fields(tb_copy_cmd c, bit [127:0] d);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    string what = "";
    if (d[`SMB_DESC_NSID] != 4'(c.nsid - 1)) what = {what, " nsid"};
    if (d[`SMB_DESC_LBA4K] != n.lba4k) what = {what, " lba4k"};
    if (d[`SMB_DESC_PITYPE] != 2'(n.pitype)) what = {what, " pitype"};
    if (d[`SMB_DESC_META] != n.has_meta()) what = {what, " metadata"};
    if (n.has_meta() && d[`SMB_DESC_TUPLE16] != (n.meta_bytes() == 16)) what = {what, " entry size"};
    if (d[`SMB_DESC_PIF] != ((n.pitype != 0) ? 2'(n.pif) : 2'd0)) what = {what, " format"};
    if (d[`SMB_DESC_STS] != ((n.pitype != 0) ? 7'(n.sts) : 7'd0)) what = {what, " STS"};
    if (d[`SMB_DESC_PIREMAP] != 1'b0) what = {what, " PI remap"};
    if (env.ref_model.wrr && d[`SMB_DESC_URGENT] != c.urgent) what = {what, " urgent"};
    if (d[127:125] != '0) what = {what, " bits 127:125"};
    if (d[`SMB_DESC_NLB] != 16'(c.total - 1)) what = {what, " nlb"};
    return what;
  endfunction

  function void command_desc(bit [127:0] d, longint t);
    int tag = d[`SMB_DESC_TAG];
    tb_copy_cmd c;
    string what;
    if (!by_tag.exists(tag)) begin
      tb_log::error($sformatf("Copy command descriptor on tag %0d, which holds no Copy: %h", tag, d));
      return;
    end
    c = by_tag[tag];
    what = common_fields(c, d);
    if (!d[`SMB_DESC_COPY_STEP]) begin
      if (c.source_seen) what = {what, " repeated source"};
      if (c.ranges_seen != c.ranges.size()) what = {what, $sformatf(" after %0d ranges", c.ranges_seen)};
      if (d[`SMB_DESC_COPY_NR] != 8'(c.nr())) what = {what, " NR"};
      if (d[95:40] != '0) what = {what, " bits 95:40"};
      if (d[`SMB_DESC_FUA] != 1'b0) what = {what, " fua"};
      if (c.fail_step < TB_COPY_SOURCE)
        what = {what, $sformatf(" sent for a Copy that fails its %s step", tb_copy_step_name(c.fail_step))};
      c.source_seen = 1;
      c.t_source = t;
      c.desc_seen = 1;
      c.t_desc = t;
    end else begin
      if (!c.source_cpl_seen || c.source_status != `SMB_ST_SUCCESS) what = {what, " before a successful source"};
      if (c.dest_seen) what = {what, " repeated destination"};
      if (d[`SMB_DESC_SLBA] != c.sdlba) what = {what, " SDLBA"};
      if (d[`SMB_DESC_FUA] != c.fua) what = {what, " fua"};
      if (c.fail_step < TB_COPY_DESTINATION && c.status_ok(`SMB_ST_SUCCESS) == 0)
        what = {what, $sformatf(" sent for a Copy that fails its %s step", tb_copy_step_name(c.fail_step))};
      c.dest_seen = 1;
      c.t_dest = t;
    end
    if (what != "")
      tb_log::error($sformatf("%s: Copy %s descriptor differs:%s (%h)", c.name(),
                              d[`SMB_DESC_COPY_STEP] ? "destination" : "source", what, d));
  endfunction

  // Scoreboard: the back end completed a step of a Copy
  function void cpl(tb_cmd base, bit [10:0] status, longint t);
    tb_copy_cmd c;
    if (!$cast(c, base)) return;
    if (c.source_seen && !c.source_cpl_seen) begin
      c.source_cpl_seen = 1;
      c.source_status = status;
    end else if (c.dest_seen && !c.dest_cpl_seen) begin
      c.dest_cpl_seen = 1;
      c.dest_status = status;
    end else begin
      tb_log::error($sformatf("%s: back-end completion of tag %0d with no Copy step at the back end", c.name(), c.tag));
      return;
    end

    // The tag stays busy until the last step that the back end answers
    if (status != `SMB_ST_SUCCESS || c.dest_cpl_seen) begin
      c.bec_seen = 1;
      c.bec_status = status;
    end
    if (status != `SMB_ST_SUCCESS && !c.status_ok(status)) begin
      if (c.status_ok(`SMB_ST_SUCCESS)) c.exp_status.delete();
      c.exp_status.push_back(status);
    end
  endfunction

  // Scoreboard: the CQE of a Copy
  function void cqe(tb_cmd base, bit [10:0] status);
    tb_copy_cmd c;
    int step;
    if (!$cast(c, base)) begin
      tb_log::error($sformatf("%s: Copy CQE for a command the Copy model did not build", base.name()));
      return;
    end
    cqes_checked++;
    if (c.ranges_seen != 0 && !c.source_seen)
      tb_log::error($sformatf("%s: CQE after %0d range descriptors and no source descriptor", c.name(), c.ranges_seen));
    if (c.source_seen && !c.source_cpl_seen)
      tb_log::error($sformatf("%s: CQE before the back end completed its source descriptor", c.name()));
    if (c.dest_seen && !c.dest_cpl_seen)
      tb_log::error($sformatf("%s: CQE before the back end completed its destination descriptor", c.name()));
    if (status == `SMB_ST_SUCCESS) begin
      if (!c.dest_cpl_seen) tb_log::error($sformatf("%s: success without a destination step", c.name()));
      else check_media(c);
    end
    if (status == c.exp_status[0] && c.fail_step < TB_COPY_SOURCE && (c.ranges_seen != 0 || c.source_seen))
      tb_log::error($sformatf("%s: descriptors sent for a Copy that fails its %s step", c.name(),
                              tb_copy_step_name(c.fail_step)));
    if (c.dest_seen && !(c.source_cpl_seen && c.source_status == `SMB_ST_SUCCESS))
      tb_log::error($sformatf("%s: destination sent without a successful source", c.name()));
    step = (status == `SMB_ST_SUCCESS) ? TB_COPY_DONE : (status == c.exp_status[0]) ? c.fail_step : -1;
    if (env.cov != null) env.cov.copy_done(c.fmt1(), c.ranges.size(), step);
    foreach (open[i]) if (open[i] == c) begin
      open.delete(i);
      break;
    end
    if (c.tag >= 0 && by_tag.exists(c.tag) && by_tag[c.tag] == c) by_tag.delete(c.tag);
  endfunction

  // Agent: compare the metadata slot with the predicted tuples as the destination is taken
  function void destination_check(int tag, bit [127:0] d, longint now);
    tb_copy_cmd c;
    int entry;
    int errors = 0;
    bit [39:0] mslot = env.be.meta_base + (40'(tag) << `SMB_MSLOT_SHIFT);
    if (!by_tag.exists(tag)) return;
    c = by_tag[tag];
    entry = env.be.ns[c.nsid-1].meta_bytes();
    if (entry == 0) return;
    dest_checks++;
    for (int k = 0; k < c.dest_tuples.size(); k++) begin
      bit [127:0] got = env.be.read_entry(64'(mslot) + 64'(entry * k), entry);
      if (got != c.dest_tuples[k] && errors++ < 3)
        tb_log::error($sformatf("%s: metadata slot entry %0d is %h at the destination step, expected %h", c.name(), k,
                                got, c.dest_tuples[k]));
    end
  endfunction

  // Compare the destination on the media with the prediction
  function void check_media(tb_copy_cmd c);
    tb_ns_cfg n = env.be.ns[c.nsid-1];
    int lines = n.sector_bytes() / 64;
    int errors = 0;
    for (int k = 0; k < c.total; k++) begin
      for (int l = 0; l < lines; l++)
        if (env.be.media_line(c.nsid - 1, c.sdlba + 64'(k), l) != c.dest_lines[k*lines+l] && errors++ < 3)
          tb_log::error($sformatf("%s: destination LBA %h line %0d differs from its source", c.name(), c.sdlba + 64'(k), l));
      if (n.has_meta() && env.be.media_entry(c.nsid - 1, c.sdlba + 64'(k)) != c.dest_tuples[k] && errors++ < 3)
        tb_log::error($sformatf("%s: destination LBA %h holds metadata %h, expected %h", c.name(), c.sdlba + 64'(k),
                                env.be.media_entry(c.nsid - 1, c.sdlba + 64'(k)), c.dest_tuples[k]));
    end
    c.media_checked = 1;
    media_checks++;
  endfunction

  // Scoreboard: a reset or CC.EN clear dropped every open Copy
  function void cancel_all();
    foreach (open[i]) open[i].cancelled = 1;
    open.delete();
    by_tag.delete();
  endfunction

  // Every Copy has its CQE and every successful one its media check
  function void final_check();
    int missing = 0;
    foreach (all[i]) begin
      tb_copy_cmd c = all[i];
      if (c.cancelled) continue;
      if (!c.cqe_seen && missing++ < 5) tb_log::error($sformatf("%s: Copy without a CQE", c.name()));
      if (c.cqe_seen && c.cqe[123:113] == `SMB_ST_SUCCESS && !c.media_checked)
        tb_log::error($sformatf("%s: successful Copy whose destination was not checked", c.name()));
    end
    tb_log::info($sformatf("Copy model: %0d Copies, %0d CQEs checked, %0d destinations checked on the media, %0d metadata slots checked",
                           all.size(), cqes_checked, media_checks, dest_checks));
    tb_log::info($sformatf("back end: %0d Copy sources read, %0d destinations written", env.be.copy_sources_done,
                           env.be.copy_dests_done));
  endfunction
endclass

// Base of the Copy tests
class tb_copy_test extends tb_test;
  tb_copy_model copy;

  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
  endfunction

  // Namespaces 7 to 9: 32b Guard type 1 with 4 KiB LBAs, 64b Guard type 2 with 512-byte
  // LBAs, and 8-byte plain metadata; generous Copy limits on all of them
  virtual function void namespaces();
    copy.data.set_namespace(7, 1, 2, 1, 1, 16);
    copy.data.set_namespace(8, 0, 2, 2, 2, 8);
    copy.data.set_namespace(9, 0, 1, 0, 0, 0);
    for (int n = 0; n < 16; n++) begin
      env.be.ns[n].copy_mssrl = 65535;
      env.be.ns[n].copy_msrc = 255;
      env.be.ns[n].copy_mcl = 256;
    end
  endfunction

  // Reset, Copy namespaces and limits, bring-up and I/O queues
  task setup(int queues = 2, bit [2:0] ctrl = TB_COPY_ALL);
    copy = new(env);
    namespaces();
    env.fw.copy_ctrl = ctrl;
    copy.ctrl = ctrl;
    env.hw_reset();
    env.bringup();
    env.create_io_queues(queues, 64, 64);
  endtask

  // Copy of the given range lengths (0-based) to fresh LBAs, laid out by PRPs or an SGL
  function tb_copy_cmd make(int sqid, int nsid, int nlbs[$], bit sgl = 0, int offset = -1, bit direct_ok = 1);
    tb_copy_cmd c = copy.new_copy(sqid, nsid);
    longint total = 0;
    foreach (nlbs[i]) begin
      void'(copy.add_range(c, nlbs[i]));
      total += nlbs[i] + 1;
    end
    copy.set_dest(c, copy.fresh_lbas(total));
    if (sgl) copy.lay_sgl(c, 8, 4, direct_ok);
    else copy.lay_prp(c, (offset >= 0) ? offset : 4 * tb_urand_range(0, 1023));
    return c;
  endfunction

  // Wait until every Copy has its CQE, then run the model's final checks
  task finish();
    env.drain();
    copy.final_check();
  endtask
endclass
