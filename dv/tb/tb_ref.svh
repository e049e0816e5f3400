// Reference model and scoreboard

class tb_cq_model;
  bit created;
  bit [63:0] base;
  int size;
  int tail;
  bit phase;
  int vector;
  bit ien;
  int host_head;
endclass

class tb_sq_model;
  bit created;
  bit [63:0] base;
  int size;
  int cqid;
  int prio;
  int host_tail;
  longint rung_total;
endclass

class tb_ref_model;
  tb_ns_cfg ns[16];
  tb_cq_model cq[129];
  tb_sq_model sq[129];
  tb_mem hmem;
  bit wrr;

  // CC.CSS as last enabled, and ZASL as firmware last wrote it
  bit [2:0] cc_css;
  int zasl;

  // Zones as the host expects them, keyed by ZSLBA
  tb_zone zones[16][bit [63:0]];

  // Read data cache
  bit [63:0] cache_key;
  bit [511:0] cache_line;
  bit cache_valid;

  function new(tb_mem hmem);
    this.hmem = hmem;
    foreach (ns[i]) ns[i] = new();
    foreach (cq[i]) cq[i] = new();
    foreach (sq[i]) sq[i] = new();
  endfunction

  function void reset_queues();
    foreach (cq[i]) cq[i] = new();
    foreach (sq[i]) sq[i] = new();
  endfunction

  function int lbads(tb_cmd c);
    if (c.nsid >= 1 && c.nsid <= 16 && ns[c.nsid-1].lba4k) return 12;
    return 9;
  endfunction

  // Largest Zone Append that ZASL allows, in bytes
  function longint zasl_bytes();
    if (zasl >= 1 && zasl <= 4) return longint'(4096) << zasl;
    return `SMB_MDTS_BYTES;
  endfunction

  function bit opcode_known(bit [7:0] opc);
    return opc inside {`SMB_OPC_READ, `SMB_OPC_WRITE, `SMB_OPC_FLUSH, `SMB_OPC_ZONE_APPEND, `SMB_OPC_ZONE_SEND,
                       `SMB_OPC_ZONE_RECV};
  endfunction

  // Zone Append and Zone Management need a zoned namespace and every I/O command set enabled
  function bit append_refused(tb_cmd c);
    tb_ns_cfg n = ns[c.nsid-1];
    return (c.opc == `SMB_OPC_ZONE_APPEND || c.zone_mgmt()) && (!n.zoned || cc_css != 3'(SMB_CC_CSS_ALL));
  endfunction

  // A Zone Append, a Receive or a Send is out of range only when its SLBA lies past the
  // namespace, and a Send with Select All is not checked
  function bit range_bad(tb_cmd c);
    tb_ns_cfg n = ns[c.nsid-1];
    if (c.zone_send() && c.select_all()) return 0;
    if (c.opc == `SMB_OPC_ZONE_APPEND || c.zone_mgmt()) return c.slba >= n.size;
    return c.slba + c.nlb + 1 > n.size;
  endfunction

  function bit size_bad(tb_cmd c, longint bytes);
    tb_ns_cfg n = ns[c.nsid-1];
    if (bytes > `SMB_MDTS_BYTES || c.psdt == 2'b11) return 1;
    if (c.zone_mgmt()) return zm_field_bad(c);
    if (c.opc != `SMB_OPC_ZONE_APPEND) return 0;
    return (c.slba & (n.zone_size() - 1)) != 0 || bytes > zasl_bytes();
  endfunction

  // Zone Management fields that the block checks for Invalid Field in Command
  function bit zm_field_bad(tb_cmd c);
    tb_ns_cfg n = ns[c.nsid-1];
    if (c.zone_recv())
      return !(c.action() inside {`SMB_ZRA_REPORT, `SMB_ZRA_EXT_REPORT}) ||
             (c.action() == `SMB_ZRA_EXT_REPORT && n.zdes == 0);
    if (!c.select_all() && (c.slba & (n.zone_size() - 1)) != 0) return 1;
    if (!(c.action() inside {`SMB_ZSA_CLOSE, `SMB_ZSA_FINISH, `SMB_ZSA_OPEN, `SMB_ZSA_RESET, `SMB_ZSA_OFFLINE,
                             `SMB_ZSA_SET_ZDE}))
      return 1;
    return c.action() == `SMB_ZSA_SET_ZDE && (c.select_all() || n.zdes == 0);
  endfunction

  // Transfer of a Zone Management command in bytes: NUMD + 1 dwords for a Receive,
  // ZDES x 64 for an extension, none for another Send
  function longint zm_bytes(tb_cmd c);
    if (c.zone_recv()) return (longint'(c.cdw12) + 1) * 4;
    if (c.zde() && c.nsid >= 1 && c.nsid <= 16) return longint'(ns[c.nsid-1].zdes) * 64;
    return 0;
  endfunction

  // Descriptor transfer field: dwords, 0-based
  function bit [14:0] zm_dwords(tb_cmd c);
    if (c.zone_recv()) return 15'(c.cdw12);
    if (c.zde()) return 15'(ns[c.nsid-1].zdes * 16 - 1);
    return '0;
  endfunction

  // Kind that Abort, timeout, SQ deletion and CC.EN see: Read, Write or Flush
  function bit [7:0] zm_kind(tb_cmd c);
    if (c.zone_recv()) return `SMB_OPC_READ;
    if (c.zde()) return `SMB_OPC_WRITE;
    if (c.zone_send()) return `SMB_OPC_FLUSH;
    return c.opc;
  endfunction

  // A Send is placed, and keeps its success over Abort, timeout and SQ deletion
  function bit placed_kind(tb_cmd c);
    return c.opc == `SMB_OPC_ZONE_APPEND || c.zone_send();
  endfunction

  // Admission status in the order the specification checks
  function bit [10:0] admission(tb_cmd c);
    tb_ns_cfg n;
    longint bytes;
    if (c.admin) return `SMB_ST_SUCCESS;
    if (!opcode_known(c.opc)) return `SMB_ST_INVALID_OPCODE;
    if (c.fuse != 0) return `SMB_ST_INVALID_FIELD;
    if (c.nsid < 1 || c.nsid > 16 || !ns[c.nsid-1].usable()) return `SMB_ST_INVALID_NS;
    if (c.opc == `SMB_OPC_FLUSH) return `SMB_ST_SUCCESS;
    if (append_refused(c)) return `SMB_ST_INVALID_OPCODE;
    n = ns[c.nsid-1];
    if (range_bad(c)) return `SMB_ST_LBA_RANGE;
    bytes = c.zone_mgmt() ? zm_bytes(c) : longint'(c.nlb + 1) << lbads(c);
    if (size_bad(c, bytes)) return `SMB_ST_INVALID_FIELD;
    if (c.zone_send() && !c.zde()) return `SMB_ST_SUCCESS;
    if (c.psdt == 0 && c.prp1[1:0] != 0) return `SMB_ST_PRP_OFFSET;
    if (c.psdt == 0 && c.prp1[11:0] + bytes > 4096) begin
      if (c.prp2[1:0] != 0) return `SMB_ST_PRP_OFFSET;
      if (c.prp1[11:0] + bytes <= 8192 && c.prp2[11:0] != 0) return `SMB_ST_PRP_OFFSET;
    end
    if (c.zone_mgmt()) return `SMB_ST_SUCCESS;
    if (n.has_meta() && c.mptr[1:0] != 0 && c.psdt == 0) return `SMB_ST_INVALID_FIELD;
    if (n.has_meta() && c.mptr[2:0] != 0 && c.psdt == 2'b10) return `SMB_ST_INVALID_FIELD;
    return pi_admission(c);
  endfunction

  // Protection information rules, checked after every other admission check
  function bit [10:0] pi_admission(tb_cmd c);
    tb_ns_cfg n = ns[c.nsid-1];
    bit [79:0] init;
    if (n.pitype == 0 || !(c.opc inside {`SMB_OPC_READ, `SMB_OPC_WRITE, `SMB_OPC_ZONE_APPEND}))
      return `SMB_ST_SUCCESS;
    init = init_field(c);
    if (n.pitype == 1 && c.prinfo[`SMB_PRCHK_REF] &&
        tb_pi::ref_of(n.pif, n.sts, init) != (c.slba & tb_pi::mask64(n.ref_width())))
      return `SMB_ST_INVALID_PI;
    if (c.stc && n.sts == 0) return `SMB_ST_INVALID_PI;
    if (c.opc == `SMB_OPC_ZONE_APPEND && ((n.pitype == 1 && !c.piremap) || (n.pitype == 3 && c.piremap)))
      return `SMB_ST_INVALID_PI;
    return `SMB_ST_SUCCESS;
  endfunction

  // Initial storage and reference field of a command, in its namespace's format
  function bit [79:0] init_field(tb_cmd c);
    return tb_pi::sqe_field(ns[c.nsid-1].pif, c.cdw2, c.cdw3, c.eilbrt);
  endfunction

  // Place LBST and ILBRT in the command dwords of the namespace's format
  function void set_pi_field(tb_cmd c, bit [63:0] lbst, bit [63:0] ilbrt);
    tb_ns_cfg n = ns[c.nsid-1];
    tb_pi::split_field(n.pif, tb_pi::compose(n.pif, n.sts, lbst, ilbrt), c.cdw2, c.cdw3, c.eilbrt);
  endfunction

  // Fields of a fresh command on a protected namespace that pass every check
  function void default_pi_fields(tb_cmd c);
    tb_ns_cfg n = ns[c.nsid-1];
    c.prinfo = {1'b1, 3'($urandom)};
    c.elbat = 16'($urandom);
    c.elbatm = 16'h0000;
    c.stc = n.sts != 0 && tb_chance(50);
    set_pi_field(c, n.stag, c.slba);
  endfunction

  function void predict(tb_cmd c);
    bit [10:0] st = admission(c);
    c.exp_status.delete();
    c.exp_status.push_back(st);
    c.reaches_be = !c.admin && st == `SMB_ST_SUCCESS;
    if (c.zone_mgmt()) c.bytes = int'(zm_bytes(c) > `SMB_MDTS_BYTES ? 0 : zm_bytes(c));
    else if (!c.admin && c.opc != `SMB_OPC_FLUSH) c.bytes = (c.nlb + 1) << lbads(c);
  endfunction

  // PI remap bit of a command descriptor
  function bit remap_expected(tb_cmd c);
    tb_ns_cfg n = ns[c.nsid-1];
    return c.opc == `SMB_OPC_ZONE_APPEND && c.piremap && (n.pitype == 1 || n.pitype == 2);
  endfunction

  // Expected CQE dwords 0 and 1: the assigned LBA of a successful Zone Append, else 0
  function bit [63:0] cqe_lba(tb_cmd c, bit [10:0] status);
    if (c.admin || c.opc != `SMB_OPC_ZONE_APPEND || status != `SMB_ST_SUCCESS) return '0;
    return c.bec_lba;
  endfunction

  // Zone mirror: what the host expects of each zone from the commands it has seen complete

  function tb_zone mirror_zone(int nsidx, bit [63:0] zslba);
    if (!zones[nsidx].exists(zslba)) zones[nsidx][zslba] = new(zslba);
    return zones[nsidx][zslba];
  endfunction

  function bit [3:0] mirror_state(int nsidx, bit [63:0] zslba);
    return zones[nsidx].exists(zslba) ? zones[nsidx][zslba].state : tb_zone::EMPTY;
  endfunction

  // Copy the back end's zones into the mirror, after traffic whose order the back end chose
  function void sync_zones(tb_be_agent be, int nsidx);
    zones[nsidx].delete();
    for (bit [63:0] k = 0, bit more = be.zones[nsidx].first(k); more; more = be.zones[nsidx].next(k))
      zones[nsidx][k] = be.zones[nsidx][k].copy();
  endfunction

  // Set a zone's state as the back end would on its own (Read Only, Offline)
  function void mirror_set(int nsidx, bit [63:0] zslba, bit [3:0] state);
    tb_zone z = mirror_zone(nsidx, zslba);
    z.state = state;
    case (state)
      tb_zone::EMPTY: begin
        z.wp = zslba;
        z.zdev = 0;
        z.ext.delete();
      end
      tb_zone::FULL: z.wp = zslba + ns[nsidx].zone_capacity(zslba);
      tb_zone::OFFLINE: z.wp = '1;
      default: ;
    endcase
  endfunction

  function int mirror_count(int nsidx, bit [3:0] states[$]);
    int count = 0;
    for (bit [63:0] k = 0, bit more = zones[nsidx].first(k); more; more = zones[nsidx].next(k))
      if (zones[nsidx][k].state inside {states}) count++;
    return count;
  endfunction

  // Take one active or open resource; at the open limit the lowest implicitly opened
  // zone is closed to make room
  function bit [10:0] mirror_room(int nsidx, bit need_active, bit need_open);
    tb_ns_cfg n = ns[nsidx];
    int active = mirror_count(nsidx, '{tb_zone::IMPLICIT, tb_zone::EXPLICIT, tb_zone::CLOSED});
    int open = mirror_count(nsidx, '{tb_zone::IMPLICIT, tb_zone::EXPLICIT});
    if (need_active && n.max_active > 0 && active >= n.max_active) return `TB_ST_TOO_MANY_ACTIVE;
    if (!need_open || n.max_open == 0 || open < n.max_open) return `SMB_ST_SUCCESS;
    for (bit [63:0] k = 0, bit more = zones[nsidx].first(k); more; more = zones[nsidx].next(k))
      if (zones[nsidx][k].state == tb_zone::IMPLICIT) begin
        mirror_close(zones[nsidx][k]);
        return `SMB_ST_SUCCESS;
      end
    return `TB_ST_TOO_MANY_OPEN;
  endfunction

  function void mirror_close(tb_zone z);
    if (z.wp == z.zslba && !z.zdev) z.state = tb_zone::EMPTY;
    else z.state = tb_zone::CLOSED;
  endfunction

  // Zone Send Action rules: the state an action leaves, the resources it takes, and
  // Invalid Zone State Transition for a state it does not accept
  function bit [10:0] send_rule(bit [3:0] state, bit [7:0] action, output bit [3:0] next, output bit need_active,
                                output bit need_open);
    bit opened = state == tb_zone::IMPLICIT || state == tb_zone::EXPLICIT;
    next = state;
    need_active = 0;
    need_open = 0;
    case (action)
      `SMB_ZSA_CLOSE: begin
        if (opened) next = tb_zone::CLOSED;
        else if (state != tb_zone::CLOSED) return `TB_ST_ZONE_TRANSITION;
      end
      `SMB_ZSA_FINISH: begin
        if (!(state inside {tb_zone::EMPTY, tb_zone::IMPLICIT, tb_zone::EXPLICIT, tb_zone::CLOSED, tb_zone::FULL}))
          return `TB_ST_ZONE_TRANSITION;
        need_active = state == tb_zone::EMPTY;
        next = tb_zone::FULL;
      end
      `SMB_ZSA_OPEN: begin
        if (!(state inside {tb_zone::EMPTY, tb_zone::IMPLICIT, tb_zone::EXPLICIT, tb_zone::CLOSED}))
          return `TB_ST_ZONE_TRANSITION;
        need_active = state == tb_zone::EMPTY;
        need_open = state == tb_zone::EMPTY || state == tb_zone::CLOSED;
        next = tb_zone::EXPLICIT;
      end
      `SMB_ZSA_RESET: begin
        if (!(state inside {tb_zone::EMPTY, tb_zone::IMPLICIT, tb_zone::EXPLICIT, tb_zone::CLOSED, tb_zone::FULL}))
          return `TB_ST_ZONE_TRANSITION;
        next = tb_zone::EMPTY;
      end
      `SMB_ZSA_OFFLINE: begin
        if (state != tb_zone::READ_ONLY && state != tb_zone::OFFLINE) return `TB_ST_ZONE_TRANSITION;
        next = tb_zone::OFFLINE;
      end
      `SMB_ZSA_SET_ZDE: begin
        if (state != tb_zone::EMPTY) return `TB_ST_ZONE_TRANSITION;
        need_active = 1;
        next = tb_zone::CLOSED;
      end
      default: return `SMB_ST_INVALID_FIELD;
    endcase
    return `SMB_ST_SUCCESS;
  endfunction

  // States that a Select All action works on
  function bit select_all_source(bit [7:0] action, bit [3:0] state);
    case (action)
      `SMB_ZSA_CLOSE: return state inside {tb_zone::IMPLICIT, tb_zone::EXPLICIT};
      `SMB_ZSA_FINISH: return state inside {tb_zone::IMPLICIT, tb_zone::EXPLICIT, tb_zone::CLOSED};
      `SMB_ZSA_OPEN: return state == tb_zone::CLOSED;
      `SMB_ZSA_RESET: return state inside {tb_zone::IMPLICIT, tb_zone::EXPLICIT, tb_zone::CLOSED, tb_zone::FULL};
      `SMB_ZSA_OFFLINE: return state == tb_zone::READ_ONLY;
      default: return 0;
    endcase
  endfunction

  // Expected status of a Send that the back end carries out now, applied to the mirror
  function bit [10:0] expect_send(int nsidx, bit [63:0] slba, bit [16:0] cdw13, bit [7:0] ext[$]);
    bit [7:0] action = cdw13[7:0];
    bit [3:0] next;
    bit need_active;
    bit need_open;
    bit [10:0] st;
    tb_zone z;
    if (cdw13[8]) begin
      int targets = 0;
      for (bit [63:0] k = 0, bit more = zones[nsidx].first(k); more; more = zones[nsidx].next(k))
        if (select_all_source(action, zones[nsidx][k].state)) targets++;
      if (action == `SMB_ZSA_OPEN && ns[nsidx].max_open > 0 && targets > 0 &&
          mirror_count(nsidx, '{tb_zone::IMPLICIT, tb_zone::EXPLICIT}) + targets > ns[nsidx].max_open)
        return `TB_ST_TOO_MANY_OPEN;
      for (bit [63:0] k = 0, bit more = zones[nsidx].first(k); more; more = zones[nsidx].next(k)) begin
        if (!select_all_source(action, zones[nsidx][k].state)) continue;
        void'(send_rule(zones[nsidx][k].state, action, next, need_active, need_open));
        apply_send(nsidx, zones[nsidx][k], action, next, ext);
      end
      return `SMB_ST_SUCCESS;
    end
    z = mirror_zone(nsidx, ns[nsidx].zone_start(slba));
    st = send_rule(z.state, action, next, need_active, need_open);
    if (st != `SMB_ST_SUCCESS) return st;
    if (next != z.state) begin
      st = mirror_room(nsidx, need_active, need_open);
      if (st != `SMB_ST_SUCCESS) return st;
    end
    apply_send(nsidx, z, action, next, ext);
    return `SMB_ST_SUCCESS;
  endfunction

  function void apply_send(int nsidx, tb_zone z, bit [7:0] action, bit [3:0] next, bit [7:0] ext[$]);
    if (next == z.state) return;
    if (action == `SMB_ZSA_CLOSE) mirror_close(z);
    else mirror_set(nsidx, z.zslba, next);
    if (action == `SMB_ZSA_SET_ZDE) begin
      z.zdev = 1;
      z.ext = ext;
    end
  endfunction

  // Expected status and LBA of a Zone Append that the back end decides now
  function bit [10:0] expect_append(int nsidx, bit [63:0] zslba, int nlb, output bit [63:0] lba);
    tb_zone z = mirror_zone(nsidx, zslba);
    bit [63:0] cap = ns[nsidx].zone_capacity(zslba);
    bit [10:0] st;
    lba = '0;
    case (z.state)
      tb_zone::FULL: return `TB_ST_ZONE_FULL;
      tb_zone::READ_ONLY: return `TB_ST_ZONE_READ_ONLY;
      tb_zone::OFFLINE: return `TB_ST_ZONE_OFFLINE;
      default: ;
    endcase
    if (z.wp - zslba + 64'(nlb + 1) > cap) return `TB_ST_ZONE_BOUNDARY;
    if (z.state == tb_zone::EMPTY || z.state == tb_zone::CLOSED) begin
      st = mirror_room(nsidx, z.state == tb_zone::EMPTY, 1);
      if (st != `SMB_ST_SUCCESS) return st;
      z.state = tb_zone::IMPLICIT;
    end
    lba = z.wp;
    z.wp += 64'(nlb + 1);
    if (z.wp - zslba == cap) z.state = tb_zone::FULL;
    return `SMB_ST_SUCCESS;
  endfunction

  // Expected report of a Receive from the mirror, cut at limit bytes; size is the
  // report's whole length
  function bit [10:0] expected_report(int nsidx, bit [63:0] slba, bit [16:0] cdw13, int limit, ref bit [7:0] out[$],
                                      output longint size);
    tb_ns_cfg n = ns[nsidx];
    bit [7:0] action = cdw13[7:0];
    bit [7:0] filter = cdw13[15:8];
    int ext_bytes = (action == `SMB_ZRA_EXT_REPORT) ? 64 * n.zdes : 0;
    longint each = 64 + ext_bytes;
    bit [63:0] first = slba >> n.zsze;
    bit [63:0] last = n.zone_count();
    bit [63:0] listed[$];
    longint matching;
    longint shown;
    out.delete();
    size = 0;
    if (action > `SMB_ZRA_EXT_REPORT || (ext_bytes == 0 && action == `SMB_ZRA_EXT_REPORT)) return `SMB_ST_INVALID_FIELD;
    if (!(filter inside {[8'h00 : 8'h07], 8'h10})) return `SMB_ST_INVALID_FIELD;

    // Zones that match, counted without listing the Empty ones nobody touched
    matching = 0;
    if (filter <= 8'h01 && first < last) matching = longint'(last - first);
    for (bit [63:0] k = 0, bit more = zones[nsidx].first(k); more; more = zones[nsidx].next(k)) begin
      bit hit;
      if ((k >> n.zsze) < first) continue;
      hit = filter_hit(filter, zones[nsidx][k].state);
      if (filter == 8'h01 && !hit) matching--;
      if (filter > 8'h01 && hit) matching++;
    end
    shown = matching;
    if (cdw13[16]) begin
      longint room = (limit >= 64) ? (limit - 64) / each : 0;
      if (room < shown) shown = room;
      size = 64 + shown * each;
    end else size = 64 + matching * each;

    // Header, then descriptors as far as the limit reaches
    for (int i = 0; i < 64; i++) out.push_back((i < 8) ? 8'(shown >> (8 * i)) : 8'h00);
    for (bit [63:0] index = first; index < last && longint'(out.size()) < size && out.size() < limit; index++) begin
      bit [63:0] zslba = index << n.zsze;
      tb_zone z = zones[nsidx].exists(zslba) ? zones[nsidx][zslba] : null;
      bit [7:0] d[$];
      if (z == null && filter > 8'h01) begin
        // Skip to the next zone that the mirror holds. The search walks from first(), because
        // next() under Verilator returns 0 for an index that the array does not hold.
        bit [63:0] k;
        bit more;
        more = zones[nsidx].first(k);
        while (more && k < zslba) more = zones[nsidx].next(k);
        if (!more) break;
        index = (k >> n.zsze) - 1;
        continue;
      end
      if (z == null) z = new(zslba);
      if (!filter_hit(filter, z.state)) continue;
      d = '{64{8'h00}};
      d[0] = 8'h02;
      d[1] = 8'(z.state) << 4;
      d[2] = z.zdev ? 8'h80 : 8'h00;
      for (int i = 0; i < 8; i++) begin
        d[8+i] = 8'(n.zone_capacity(zslba) >> (8 * i));
        d[16+i] = 8'(zslba >> (8 * i));
        d[24+i] = 8'(z.wp >> (8 * i));
      end
      for (int i = 0; i < ext_bytes; i++) d.push_back((z.zdev && i < z.ext.size()) ? z.ext[i] : 8'h00);
      foreach (d[i]) out.push_back(d[i]);
    end
    while (out.size() > limit) void'(out.pop_back());
    return `SMB_ST_SUCCESS;
  endfunction

  function bit filter_hit(bit [7:0] filter, bit [3:0] state);
    case (filter)
      8'h00: return 1;
      8'h01: return state == tb_zone::EMPTY;
      8'h02: return state == tb_zone::IMPLICIT;
      8'h03: return state == tb_zone::EXPLICIT;
      8'h04: return state == tb_zone::CLOSED;
      8'h05: return state == tb_zone::FULL;
      8'h06: return state == tb_zone::READ_ONLY;
      8'h07: return state == tb_zone::OFFLINE;
      default: return 0;
    endcase
  endfunction

  // Expected byte of a Read at command offset x, from the back end's namespace
  function bit [7:0] read_byte(tb_cmd c, int x);
    int sector = 1 << lbads(c);
    bit [63:0] key;
    if (c.zone_recv()) return (x < c.report.size()) ? c.report[x] : 8'h00;
    if (c.admin) key = c.data_key + 64'(x / 64);
    else key = {c.slba + 64'(x / sector), 8'(c.nsid), 8'((x % sector) / 64)};
    if (!cache_valid || key != cache_key) begin
      cache_key = key;
      cache_valid = 1;
      if (c.admin) cache_line = tb_pattern_line(key);
      else cache_line = tb_ns_line(c.nsid - 1, c.slba + 64'(x / sector), (x % sector) / 64);
    end
    return cache_line[8*(x%64)+:8];
  endfunction

  // Expected DRAM line of a Write at command offset x
  function bit [511:0] write_line(tb_cmd c, int x);
    bit [511:0] line;
    for (int i = 0; i < 64; i++) line[8*i+:8] = hmem.read_byte(c.host_addr(x + i));
    return line;
  endfunction

  function int meta_blocks(tb_cmd c);
    if (c.nsid < 1 || c.nsid > 16 || c.zone_mgmt()) return 0;
    return ((c.nlb + 1) * ns[c.nsid-1].meta_bytes() + 63) / 64;
  endfunction

  // Guard of sector i of a command's host data
  function bit [63:0] host_guard(tb_cmd c, int i);
    int sector = 1 << lbads(c);
    int pif = ns[c.nsid-1].pif;
    bit [63:0] state = tb_guard::init(pif);
    for (int b = 0; b < sector; b++)
      state = tb_guard_table::update(pif, state, hmem.read_byte(c.host_addr(i * sector + b)));
    return tb_guard::final_guard(pif, state);
  endfunction

  // Expected tuple of sector i of a Write with PRACT set
  function bit [127:0] write_tuple(tb_cmd c, int i);
    tb_ns_cfg n = ns[c.nsid-1];
    return tb_pi::generate_tuple(n.pif, n.sts, n.pitype, host_guard(c, i), c.elbat, init_field(c), i);
  endfunction
endclass

// Forward agent events to the scoreboard
typedef class tb_scoreboard;
typedef class tb_sb_hook;
typedef class tb_cov;
typedef class tb_copy_model;

class tb_host_watch extends tb_axi_observer;
  tb_scoreboard sb;
  function new(tb_scoreboard sb);
    this.sb = sb;
  endfunction
  virtual function void on_aw(string name, tb_wr_rec w);
    sb.host_aw(w);
  endfunction
  virtual function void on_write(string name, tb_wr_rec w);
    sb.host_write(w);
  endfunction
  virtual function void on_bresp(string name, tb_wr_rec w);
    sb.host_bresp(w);
  endfunction
  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    sb.host_rbeat(r, resp, poison);
  endfunction
  virtual function void on_ar(string name, tb_rd_req r);
    sb.host_ar(r);
  endfunction
endclass

class tb_dram_watch extends tb_axi_observer;
  tb_scoreboard sb;
  function new(tb_scoreboard sb);
    this.sb = sb;
  endfunction
  virtual function void on_ar(string name, tb_rd_req r);
    sb.dram_burst("read", r.addr, r.len);
  endfunction
  virtual function void on_aw(string name, tb_wr_rec w);
    sb.dram_burst("write", w.addr, w.len);
  endfunction
  virtual function void on_write(string name, tb_wr_rec w);
    sb.dram_write(w);
  endfunction
  virtual function void on_bresp(string name, tb_wr_rec w);
    sb.dram_bresp(w);
  endfunction
  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    sb.dram_rbeat(r, resp);
  endfunction
endclass

class tb_be_watch extends tb_be_observer;
  tb_scoreboard sb;
  function new(tb_scoreboard sb);
    this.sb = sb;
  endfunction
  virtual function void on_desc(bit [127:0] desc, longint now);
    sb.desc(desc, now);
  endfunction
  virtual function void on_cpl(bit [95:0] cpl, longint now);
    sb.cpl(cpl, now);
  endfunction
  virtual function void on_place(tb_be_job j, bit [127:0] tuples[$], longint now);
    sb.placed(j, tuples, now);
  endfunction
  virtual function void on_limit(bit [31:0] limit, longint now);
    sb.limit = limit;
  endfunction
endclass

class tb_scoreboard;
  tb_ref_model ref_model;
  tb_mem hmem;
  tb_mem dmem;
  virtual tb_ctl_if ctl;
  tb_be_agent be;

  // Live commands
  tb_cmd live[int];
  tb_cmd by_slba[bit [63:0]];
  tb_cmd appends[$];
  tb_cmd zms[$];
  tb_cmd flushes[$];
  int flush_descs[int];
  int flush_tags[int];
  bit [10:0] flush_errs[int][$];
  tb_cmd by_tag[int];
  tb_cmd all_cmds[$];

  // Host address ownership
  tb_cmd page_cmd[bit [63:0]];
  tb_cmd page_any[bit [63:0]];
  int abort_sq_descs;
  longint sqe_fetch_t[int];
  int abort_tag_descs;
  int page_lo[bit [63:0]];
  int page_delta[bit [63:0]];
  int cq_page[bit [63:0]];
  int msix_vec[bit [63:0]];
  bit [31:0] msix_data[128];
  bit msix_masked[128];
  bit msix_masked_ever[128];
  int msix_count[128];
  int pending[128];
  bit coal_vec[128];
  int coal_thr;
  int cqe_count[128];
  longint last_cqe_t[128];
  longint last_msix_t[128];

  // MSI-X Enable and Function Mask at each edge where the block saw them change
  longint port_edge[$];
  bit port_blocked[$];

  // Vector mask writes through the table, oldest first
  bit mask_value[128][$];
  longint mask_start[128][$];
  longint mask_done[128][$];

  // CQEs of each vector since its last message, those of them posted while it was open,
  // and the issue cycle of the first
  int unannounced[128];
  int open_unannounced[128];
  longint first_unannounced_t[128];
  int coal_time;

  // Messages each vector may still send: one for each CQE posted while it was open and
  // not yet paid (by the cycle its address was shown, oldest first), and one shared by
  // the CQEs posted while it was closed since its last message
  longint open_debt[128][$];
  bit closed_group[128];
  longint debt_scanned_to[128];

  // CQEs waiting for the edges around them to be known, oldest first
  int unsorted_vector[$];
  longint unsorted_t[$];

  // Vectors last seen pending in the PBA, with their message count at that read
  bit pba_seen[128];
  longint pba_seen_t[128];
  int pba_seen_count[128];

  // Messages issued 0, 1 and 2 cycles after their vector was masked or disabled
  int port_grace[3];
  int table_grace;

  // DRAM accounting
  int dram_lines[int][int];
  int meta_lines[int][int];
  longint dram_beats;
  bit [31:0] limit;

  longint bme_fall;
  bit infer_read_errors;

  // Quiesce window
  bit writes_forbidden;
  bit reads_forbidden;
  longint reads_forbid_from;
  longint forbid_from;
  longint quiesce_count;
  mailbox #(int) cq_notify;

  // Counters
  longint cqes;
  longint descs;
  longint dds;
  longint msix_total;
  bit check_msix_each = 1;
  tb_sb_hook hook;
  tb_cov cov;
  tb_copy_model copy;

  localparam longint COAL_UNIT = 40000;
  localparam longint COAL_SLACK = 1000;
  localparam longint CQE_SIDE_SLACK = 4;
  localparam longint CQE_SORT_DELAY = CQE_SIDE_SLACK + 2;

  function new(tb_ref_model ref_model, tb_mem hmem, tb_mem dmem, virtual tb_ctl_if ctl,
               tb_be_agent be);
    this.ref_model = ref_model;
    this.hmem = hmem;
    this.dmem = dmem;
    this.ctl = ctl;
    this.be = be;
    cq_notify = new();
  endfunction

  function longint now();
    return ctl.cycle;
  endfunction

  // Register a submitted command and its buffers
  function void submitted(tb_cmd c);
    int key = c.sqid * 65536 + c.cid;
    if (live.exists(key)) tb_log::error($sformatf("%s: CID already live on SQ %0d", c.name(), c.sqid));
    live[key] = c;
    all_cmds.push_back(c);
    if (c.reaches_be) begin
      if (c.opc == `SMB_OPC_FLUSH) flushes.push_back(c);
      else if (c.opc == `SMB_OPC_ZONE_APPEND) appends.push_back(c);
      else if (c.zone_mgmt()) zms.push_back(c);
      else if (!c.copy()) by_slba[c.slba] = c;
    end
    if ((c.opc == `SMB_OPC_READ && !c.admin) || c.zone_recv() || (c.admin && c.to_host)) own_pages(c);
    foreach (c.pages[k]) page_any[c.pages[k] >> 12] = c;
    foreach (c.list_pages[k]) page_any[c.list_pages[k] >> 12] = c;
  endfunction

  function void own_pages(tb_cmd c);
    int start = 0;
    foreach (c.pages[k]) begin
      bit [63:0] pfn = c.pages[k] >> 12;
      int first = (k == 0) ? c.prp1_off : 0;
      page_cmd[pfn] = c;
      page_lo[pfn] = first;
      page_delta[pfn] = start - first;
      start += 4096 - first;
    end
  endfunction

  function void add_cq(int qid);
    tb_cq_model q = ref_model.cq[qid];
    for (int p = 0; p < (16 * q.size + 4095) / 4096; p++) cq_page[(q.base >> 12) + p] = qid;
  endfunction

  function void remove_cq(int qid);
    tb_cq_model q = ref_model.cq[qid];
    for (int p = 0; p < (16 * q.size + 4095) / 4096; p++) cq_page.delete((q.base >> 12) + p);
  endfunction

  function void set_msix(int v, bit [63:0] addr, bit [31:0] data);
    msix_vec[addr] = v;
    msix_data[v] = data;
  endfunction

  // Record MSI-X Enable and Function Mask as the block samples them at each edge
  task watch_msix_port();
    forever begin
      bit blocked;
      @(posedge ctl.clk);
      blocked = ctl.cfg_msix_func_mask !== 1'b0 || ctl.cfg_msix_enable !== 1'b1;
      if (port_blocked.size() == 0 || port_blocked[$] != blocked) begin
        port_edge.push_back(ctl.cycle);
        port_blocked.push_back(blocked);
      end

      // Sort the CQEs whose edges are all known
      if (unsorted_t.size() != 0) sort_cqes();
    end
  endtask

  function bit port_blocked_at(longint t);
    for (int i = port_edge.size() - 1; i >= 0; i--) if (port_edge[i] <= t) return port_blocked[i];
    return 0;
  endfunction

  // Edges are counted as the agents sample them. A port change first sampled at edge m
  // takes effect two cycles later, so a message whose address is issued at edge m + 1 or
  // m + 2 may still follow the old value and one issued from m + 3 on may not.
  // Returns 1 masked or disabled, 0 open, -1 changing.
  function int port_state(longint t);
    bit older = port_blocked_at(t - 3);
    bit newer = port_blocked_at(t - 2);
    if (older && newer) return 1;
    if (!older && !newer) return 0;
    return -1;
  endfunction

  // Note a write of a vector's mask bit before it starts and once its response is in
  function void mask_write_start(int v, bit masked);
    mask_value[v].push_back(masked);
    mask_start[v].push_back(now());
    mask_done[v].push_back(-1);
    if (mask_value[v].size() > 16) begin
      void'(mask_value[v].pop_front());
      void'(mask_start[v].pop_front());
      void'(mask_done[v].pop_front());
    end
  endfunction

  function void mask_write_done(int v);
    if (mask_done[v].size() != 0) mask_done[v][$] = now();
  endfunction

  // A table write is applied before its response, and is given the same two cycles from
  // that response. Returns 1 masked, 0 unmasked, -1 changing.
  function int vector_mask_state(int v, longint t);
    for (int i = mask_value[v].size() - 1; i >= 0; i--) begin
      if (mask_start[v][i] > t) continue;
      if (mask_done[v][i] < 0 || t <= mask_done[v][i] + 2) return -1;
      return mask_value[v][i];
    end
    return 1;
  endfunction

  // Vector v at edge t: 1 masked or disabled, 0 enabled and unmasked, -1 changing
  function int vector_state(int v, longint t);
    int port = port_state(t);
    int own = vector_mask_state(v, t);
    if (port == 1 || own == 1) return 1;
    if (port == 0 && own == 0) return 0;
    return -1;
  endfunction

  // A message breaks the rule when its vector was masked or disabled at every cycle from
  // the earliest to the latest that its address may have been issued in
  function bit sent_blocked(int v, tb_wr_rec w);
    for (longint t = w.t_issue; t <= w.t_aw_valid; t++) if (vector_state(v, t) != 1) return 0;
    return 1;
  endfunction

  // A CQE shown within four cycles of a change of its vector may count on either side,
  // so it is taken as posted while open if the vector may have been open at any edge
  // of that range
  function bit posted_open(int v, longint t);
    for (longint t2 = t - CQE_SIDE_SLACK; t2 <= t + CQE_SIDE_SLACK; t2++) if (vector_state(v, t2) != 1) return 1;
    return 0;
  endfunction

  // Move CQEs into the open debt or the closed group of their vectors. Every CQE whose
  // edges are known is moved, and with v given, every CQE of vector v as well, taken as
  // open while its edges are not all known.
  function void sort_cqes(int v = -1);
    int i = 0;
    while (i < unsorted_t.size()) begin
      int u = unsorted_vector[i];
      bit known = now() > unsorted_t[i] + CQE_SORT_DELAY;
      if (!known && u != v) begin
        if (v < 0) break;
        i++;
        continue;
      end
      if (!known || posted_open(u, unsorted_t[i])) open_debt[u].push_back(unsorted_t[i]);
      else closed_group[u] = 1;
      unsorted_vector.delete(i);
      unsorted_t.delete(i);
    end
  endfunction

  // A vector closed at an edge withdraws the messages still waiting, and sends one
  // message for all of them once it opens. Fold the open debt of the CQEs shown more
  // than four cycles before the last such edge ahead of t into the closed group, since
  // a CQE nearer the edge may count as written after it. Edges before the oldest table
  // write still recorded are skipped, because the mask is no longer known there.
  function void fold_debt(int v, longint t);
    longint low;
    if (open_debt[v].size() == 0) return;
    low = open_debt[v][0] + CQE_SIDE_SLACK + 1;
    if (debt_scanned_to[v] > low) low = debt_scanned_to[v];
    if (mask_start[v].size() >= 16 && mask_start[v][0] > low) low = mask_start[v][0];
    for (longint edge_t = t - 1; edge_t >= low; edge_t--) begin
      if (vector_state(v, edge_t) != 1) continue;
      while (open_debt[v].size() != 0 && open_debt[v][0] + CQE_SIDE_SLACK < edge_t) begin
        void'(open_debt[v].pop_front());
        closed_group[v] = 1;
      end
      break;
    end
    if (t > debt_scanned_to[v]) debt_scanned_to[v] = t;
  endfunction

  // Describe the last port changes and table write before edge t
  function string mask_history(int v, longint t);
    string text = "port";
    int shown = 0;
    for (int i = port_edge.size() - 1; i >= 0 && shown < 3; i--) begin
      if (port_edge[i] > t) continue;
      text = $sformatf("%s%s %s from cycle %0d", text, shown ? "," : "", port_blocked[i] ? "closed" : "open",
                       port_edge[i]);
      shown++;
    end
    if (shown == 0) text = "port open from reset";
    for (int i = mask_value[v].size() - 1; i >= 0; i--) begin
      if (mask_start[v][i] > t) continue;
      return $sformatf("%s, vector %s by the write of cycles %0d to %0d", text, mask_value[v][i] ? "masked" : "unmasked",
                       mask_start[v][i], mask_done[v][i]);
    end
    return {text, ", vector masked from reset"};
  endfunction

  // Count messages issued inside the two cycles after a masking change
  function void note_grace(int v, longint t);
    for (int i = port_edge.size() - 1; i >= 0; i--) begin
      if (port_edge[i] > t) continue;
      if (port_blocked[i] && t - port_edge[i] <= 2) port_grace[t-port_edge[i]]++;
      break;
    end
    for (int i = mask_value[v].size() - 1; i >= 0; i--) begin
      if (mask_start[v][i] > t) continue;
      if (mask_value[v][i] && (mask_done[v][i] < 0 || t <= mask_done[v][i] + 2)) table_grace++;
      break;
    end
  endfunction

  // Expected PBA bit of vector v in a settled state: 0, 1, or -1 while the coalescing
  // timer may or may not have run out
  function int expected_pba(int v, bit blocked);
    longint elapsed;
    if (!blocked || unannounced[v] == 0) return 0;
    if (!coal_vec[v] || unannounced[v] > coal_thr) return 1;
    if (coal_time == 0) return -1;
    elapsed = now() - first_unannounced_t[v];
    if (elapsed < COAL_UNIT * (coal_time - 1) - COAL_SLACK) return 0;
    if (elapsed > COAL_UNIT * coal_time + COAL_SLACK) return 1;
    return -1;
  endfunction

  // Compare a PBA read taken with traffic and masks settled, and check that every CQE has
  // its message or its pending bit. Returns the number of vectors pending.
  function int check_pba(bit [31:0] words[4], string when, output int unsure);
    int count = 0;
    unsure = 0;
    for (int v = 0; v < 128; v++) begin
      bit got = words[v/32][v%32];
      int state = vector_state(v, now());
      int expected;
      if (state < 0) begin
        tb_log::error($sformatf("%s: PBA read while vector %0d was changing", when, v));
        continue;
      end
      expected = expected_pba(v, state == 1);
      if (expected < 0) unsure++;
      else if (got != expected)
        tb_log::error($sformatf("%s: PBA bit of vector %0d is %0d, expected %0d (%0d CQEs since its last message, %s)",
                                when, v, got, expected, unannounced[v], state ? "masked or disabled" :
                                "enabled and unmasked"));
      if (state == 0 && unannounced[v] > 0 && (!coal_vec[v] || expected_pba(v, 1) == 1))
        tb_log::error($sformatf("%s: vector %0d enabled and unmasked with %0d CQEs since its last message",
                                when, v, unannounced[v]));
      if (state == 0 && pba_seen[v] && msix_count[v] == pba_seen_count[v])
        tb_log::error($sformatf("%s: vector %0d, pending at cycle %0d, sent no message once enabled and unmasked",
                                when, v, pba_seen_t[v]));
      if (state == 0) pba_seen[v] = 0;
      if (got) begin
        count++;
        pba_seen[v] = 1;
        pba_seen_t[v] = now();
        pba_seen_count[v] = msix_count[v];
      end
    end
    return count;
  endfunction

  // Bus master enable must hold back every new request. A request counts from the
  // cycle its address was first shown, because the host may hold it after that.
  function void check_bme(string what, bit [63:0] addr, longint shown);
    if (ctl.cfg_bus_master_en !== 1'b1 && shown - bme_fall > 2)
      tb_log::error($sformatf("%s at %h while bus master enable is low", what, addr));
  endfunction

  // Remember when each SQ entry was returned to the controller
  function void note_sqe_fetch(bit [63:0] a);
    foreach (ref_model.sq[q]) begin
      tb_sq_model s = ref_model.sq[q];
      if (s.created && a >= s.base && a < s.base + 64 * s.size) begin
        sqe_fetch_t[q*65536+int'((a-s.base)/64)] = now();
        return;
      end
    end
  endfunction

  function longint fetched_at(tb_cmd c);
    int key = c.sqid * 65536 + c.slot;
    if (!sqe_fetch_t.exists(key) || sqe_fetch_t[key] < c.t_submit) return -1;
    return sqe_fetch_t[key];
  endfunction

  // Check each read against what its ID may fetch
  function void host_ar(tb_rd_req r);
    bit [63:0] pfn = r.addr >> 12;
    check_bme("host AR", r.addr, r.t_ar_valid);
    if (reads_forbidden && r.t_ar > reads_forbid_from)
      tb_log::error($sformatf("host AR at %h id %0d after CSTS.RDY fell", r.addr, r.id));
    if (r.id <= 7) begin
      bit found = 0;
      foreach (ref_model.sq[q]) begin
        tb_sq_model s = ref_model.sq[q];
        if (s.created && r.addr >= s.base && r.addr < s.base + 64 * s.size) begin
          found = 1;
          if (r.addr[5:0] != 0 || r.len > 8 || r.addr + 64 * r.len > s.base + 64 * s.size)
            tb_log::error($sformatf("SQE read of SQ %0d at %h, %0d entries, passes the queue end or 8 entries",
                                    q, r.addr, r.len));
        end
      end
      if (!found) tb_log::error($sformatf("SQE read at %h id %0d outside every SQ", r.addr, r.id));
    end else if (r.id <= 15) begin
      if (r.len > 8) tb_log::error($sformatf("data read at %h id %0d of %0d beats", r.addr, r.id, r.len));
      if (!page_any.exists(pfn) || (!page_any[pfn].host_to_device() && !page_any[pfn].admin) ||
          page_any[pfn].to_host)
        tb_log::error($sformatf("data read at %h id %0d outside every Write buffer", r.addr, r.id));
    end else if (r.id == `SMB_ID_LIST) begin
      if (!page_any.exists(pfn))
        tb_log::error($sformatf("list read at %h outside every command's pages", r.addr));
    end else if (r.id == `SMB_ID_COPY) begin
      if (r.len > 8) tb_log::error($sformatf("Copy range read at %h of %0d beats", r.addr, r.len));
      if (!page_any.exists(pfn) || !page_any[pfn].copy())
        tb_log::error($sformatf("Copy range read at %h outside every Copy's range entries", r.addr));
    end else begin
      tb_log::error($sformatf("host read at %h with id %0d", r.addr, r.id));
    end
  endfunction

  // Host writes
  function void host_aw(tb_wr_rec w);
    bit [63:0] pfn = w.addr >> 12;
    check_bme("host AW", w.addr, w.t_aw_valid);
    // An address shown before the stop cannot be withdrawn, so it counts from its first valid cycle
    if (writes_forbidden && w.t_aw_valid > forbid_from)
      tb_log::error($sformatf("host AW at %h id %0d shown at cycle %0d, after the controller stopped (from cycle %0d)",
                              w.addr, w.id, w.t_aw_valid, forbid_from));
    if (page_cmd.exists(pfn)) begin
      tb_cmd c = page_cmd[pfn];
      w.kind = 1;
      c.open_bursts++;
      if (!c.admin && !c.reaches_be)
        tb_log::error($sformatf("%s: data write at %h for a command that failed admission", c.name(), w.addr));
      else if (!c.admin && !c.bec_seen)
        tb_log::error($sformatf("%s: data write at %h before the back end completed tag %0d",
                                c.name(), w.addr, c.tag));
      else if (!c.admin && c.bec_status != `SMB_ST_SUCCESS)
        tb_log::error($sformatf("%s: data write at %h after the back end failed the Read", c.name(),
                                w.addr));
    end
  endfunction

  function void host_write(tb_wr_rec w);
    bit [63:0] pfn = w.addr >> 12;
    if (cq_page.exists(pfn)) check_cqe(w, cq_page[pfn]);
    else if (msix_vec.exists(w.addr & ~64'h3F) || msix_vec.exists(w.addr)) check_msix(w);
    else if (page_cmd.exists(pfn)) check_data(w, page_cmd[pfn]);
    else begin
      bit [63:0] first = w.addr;
      foreach (w.strb[b]) if (w.strb[b] != 0) begin
        first = {w.addr[63:6], 6'd0} + 64 * b;
        break;
      end
      if (msix_vec.exists(first + 64'(find_first_lane(w.strb[0])))) check_msix(w);
      else tb_log::error($sformatf("stray host write at %h len %0d id %0d", w.addr, w.len, w.id));
    end
  endfunction

  function int find_first_lane(bit [63:0] strb);
    for (int i = 0; i < 64; i++) if (strb[i]) return i;
    return 0;
  endfunction

  function void check_data(tb_wr_rec w, tb_cmd c);
    bit [63:0] pfn = w.addr >> 12;
    int lo = page_lo[pfn];
    int delta = page_delta[pfn];
    int errors = 0;
    if (hook != null && hook.host_data(w, c)) return;
    if (w.id < 16 || w.id > 19)
      tb_log::error($sformatf("%s: data write with AWID %0d", c.name(), w.id));
    if (c.cqe_seen) tb_log::error($sformatf("%s: data write at %h after its CQE", c.name(), w.addr));
    foreach (w.data[b]) begin
      bit [63:0] line = {w.addr[63:6], 6'd0} + 64 * b;
      for (int i = 0; i < 64; i++) begin
        if (w.strb[b][i]) begin
          int in_page = int'(line[11:0]) + i;
          int x = in_page + delta;
          if (in_page < lo || x >= c.bytes) begin
            if (errors++ < 3)
              tb_log::error($sformatf("%s: write at %h outside its buffer", c.name(), line + i));
            continue;
          end
          c.bytes_written++;
          // Data of a Read that failed in DRAM is undefined
          if (c.status_ok(`SMB_ST_DATA_XFER_ERROR)) continue;
          if (w.data[b][8*i+:8] != ref_model.read_byte(c, x)) begin
            if (errors++ < 3)
              tb_log::error($sformatf("%s: host byte %h (offset %0d) is %02h, expected %02h", c.name(),
                                      line + i, x, w.data[b][8*i+:8], ref_model.read_byte(c, x)));
          end
        end
      end
    end
  endfunction

  function void host_bresp(tb_wr_rec w);
    bit [63:0] pfn = w.addr >> 12;
    if (w.kind == 1 && page_cmd.exists(pfn)) begin
      tb_cmd c = page_cmd[pfn];
      c.open_bursts--;
      if (w.t_b > c.last_b) c.last_b = w.t_b;
      if (w.resp != 0) begin
        if (c.status_ok(`SMB_ST_SUCCESS)) c.exp_status.delete();
        c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
      end
    end
  endfunction

  // A failed read of a command's data or list may end it with Data Transfer Error
  function void host_rbeat(tb_rd_req r, bit [1:0] resp, bit poison);
    bit [63:0] pfn = (r.addr + 64 * r.beat) >> 12;
    if (r.id <= 7 && resp == 0 && !poison) note_sqe_fetch({r.addr[63:6], 6'd0} + 64 * r.beat);
    if (!infer_read_errors || (resp == 0 && !poison)) return;
    if (page_any.exists(pfn)) begin
      tb_cmd c = page_any[pfn];
      c.err_hits++;
      if (!c.status_ok(`SMB_ST_DATA_XFER_ERROR) && c.fail_page < 0) c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
    end
  endfunction

  function void check_cqe(tb_wr_rec w, int qid);
    tb_cq_model q = ref_model.cq[qid];
    bit [63:0] entry_addr;
    bit [127:0] e;
    int lane = -1;
    int slot;
    int key;
    tb_cmd c;
    tb_sq_model s;
    bit [10:0] status;

    if (w.len != 1 || w.id != `SMB_ID_CQ)
      tb_log::error($sformatf("CQ %0d: CQE write len %0d id %0d", qid, w.len, w.id));
    for (int k = 0; k < 4; k++) if (w.strb[0][16*k+:16] == 16'hFFFF) lane = k;
    if (lane < 0 || $countones(w.strb[0]) != 16) begin
      tb_log::error($sformatf("CQ %0d: CQE strobe %h", qid, w.strb[0]));
      return;
    end
    entry_addr = {w.addr[63:6], 6'd0} + 64'(16 * lane);
    e = w.data[0][128*lane+:128];
    slot = int'((entry_addr - q.base) / 16);
    if (!q.created) begin
      tb_log::error($sformatf("CQE at %h for CQ %0d that does not exist", entry_addr, qid));
      return;
    end
    if (slot != q.tail)
      tb_log::error($sformatf("CQ %0d: CQE in slot %0d, expected tail %0d", qid, slot, q.tail));
    if (e[`SMB_CQE_PHASE] != q.phase)
      tb_log::error($sformatf("CQ %0d slot %0d: phase %0d, expected %0d", qid, slot,
                              e[`SMB_CQE_PHASE], q.phase));
    if ((q.tail - q.host_head + q.size) % q.size >= q.size - 1)
      tb_log::error($sformatf("CQ %0d: CQE in slot %0d overruns host head %0d", qid, slot, q.host_head));
    q.tail = (q.tail + 1) % q.size;
    if (q.tail == 0) q.phase = !q.phase;

    key = e[`SMB_CQE_SQID] * 65536 + e[`SMB_CQE_CID];
    if (!live.exists(key)) begin
      tb_log::error($sformatf("CQ %0d: CQE for SQ %0d CID %h, no such command outstanding", qid,
                              e[`SMB_CQE_SQID], e[`SMB_CQE_CID]));
      return;
    end
    c = live[key];
    live.delete(key);
    c.cqe = e;
    c.cqe_seen = 1;
    c.t_cqe = w.t_aw;
    c.t_cqe_shown = w.t_aw_valid;
    cqes++;
    status = e[123:113];
    if (cov != null) begin
      cov.cq_posted(q, c);
      cov.completed(c, status);
    end
    if (c.cqid != qid) tb_log::error($sformatf("%s: CQE on CQ %0d, bound to CQ %0d", c.name(), qid, c.cqid));
    if (!c.status_ok(status) && !flush_error_token(c, status))
      tb_log::error($sformatf("%s: status %03h, expected %s", c.name(), status, c.exp_text()));

    // SQ head must lie past this entry and not past the tail the host rang
    s = ref_model.sq[c.sqid];
    if (s.size > 0) begin
      int sqhd = e[`SMB_CQE_SQHD];
      longint span = s.rung_total - c.sq_seq;
      int d_head = (sqhd - c.slot - 1 + s.size) % s.size;
      if (sqhd >= s.size || (span <= s.size && d_head >= span))
        tb_log::error($sformatf("%s: SQ head %0d is not past slot %0d and within tail %0d", c.name(),
                                sqhd, c.slot, s.host_tail));
    end

    // Data of the command must be complete and acknowledged
    if (c.open_bursts != 0)
      tb_log::error($sformatf("%s: CQE with %0d data writes unacknowledged", c.name(), c.open_bursts));
    if (c.t_tag_reuse >= 0 && w.t_issue > c.t_tag_reuse)
      tb_log::error($sformatf("%s: CQE write issued at cycle %0d, after its tag carried a new command at cycle %0d",
                              c.name(), w.t_issue, c.t_tag_reuse));
    if (c.last_b >= 0 && c.last_b >= w.t_aw)
      tb_log::error($sformatf("%s: CQE AW at cycle %0d, last data B at %0d", c.name(), w.t_aw, c.last_b));
    if (status == `SMB_ST_SUCCESS &&
        ((c.opc == `SMB_OPC_READ && !c.admin) || c.zone_recv() || (c.admin && c.to_host)) &&
        c.bytes_written != c.bytes)
      tb_log::error($sformatf("%s: %0d of %0d data bytes written before the CQE", c.name(),
                              c.bytes_written, c.bytes));
    if (c.host_to_device() && c.desc_seen && !c.dd_seen && status == `SMB_ST_SUCCESS)
      tb_log::error($sformatf("%s: CQE before its data-done descriptor", c.name()));

    // Check dwords 0 and 1, leaving an admin command's dword 0 to firmware
    if (c.admin && e[`SMB_CQE_DW1] != 32'h0)
      tb_log::error($sformatf("%s: CQE dword 1 is %h, expected 0", c.name(), e[`SMB_CQE_DW1]));
    if (!c.admin && {e[`SMB_CQE_DW1], e[`SMB_CQE_DW0]} != ref_model.cqe_lba(c, status))
      tb_log::error($sformatf("%s: CQE dwords 1 and 0 are %h with status %03h, expected %h", c.name(),
                              {e[`SMB_CQE_DW1], e[`SMB_CQE_DW0]}, status, ref_model.cqe_lba(c, status)));
    if (c.reaches_be && c.opc == `SMB_OPC_FLUSH && !c.admin) begin
      int nsidx = c.nsid - 1;
      if (!flush_descs.exists(nsidx) || flush_descs[nsidx] == 0)
        tb_log::error($sformatf("%s: CQE without a command descriptor", c.name()));
      else flush_descs[nsidx]--;
      c.desc_seen = 1;
      foreach (flushes[i]) if (flushes[i] == c) begin
        flushes.delete(i);
        break;
      end
    end else if (c.copy()) begin
      if (copy == null) tb_log::error($sformatf("%s: Copy CQE with no Copy model", c.name()));
      else copy.cqe(c, status);
    end else if (c.reaches_be && !c.desc_seen)
      tb_log::error($sformatf("%s: CQE without a command descriptor", c.name()));
    if (!c.copy() && !c.reaches_be && c.desc_seen)
      tb_log::error($sformatf("%s: command descriptor for a command that fails admission", c.name()));

    if (c.tag >= 0 && by_tag.exists(c.tag) && by_tag[c.tag] == c &&
        !(c.host_to_device() && !c.dd_seen))
      by_tag.delete(c.tag);
    if (q.ien) begin
      cqe_count[q.vector]++;
      last_cqe_t[q.vector] = w.t_aw;
      pending[q.vector]++;
      if (unannounced[q.vector]++ == 0) first_unannounced_t[q.vector] = w.t_issue;
      unsorted_vector.push_back(q.vector);
      unsorted_t.push_back(w.t_aw_valid);

      // Count against the threshold only the CQEs posted while the vector could send
      if (vector_state(q.vector, w.t_aw_valid) == 0) open_unannounced[q.vector]++;
      if (coal_vec[q.vector] && open_unannounced[q.vector] > coal_thr + 1 + 4)
        tb_log::error($sformatf("vector %0d: %0d CQEs without a message while enabled and unmasked, threshold %0d",
                                q.vector, open_unannounced[q.vector], coal_thr));
    end
    c.done = 1;
    void'(cq_notify.try_put(qid));
  endfunction

  // A Flush failed by the back end is known only by its namespace
  function bit flush_error_token(tb_cmd c, bit [10:0] status);
    int nsidx = c.nsid - 1;
    if (c.admin || c.opc != `SMB_OPC_FLUSH || !flush_errs.exists(nsidx)) return 0;
    foreach (flush_errs[nsidx][i]) begin
      if (flush_errs[nsidx][i] == status) begin
        flush_errs[nsidx].delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  function void check_msix(tb_wr_rec w);
    int lane = find_first_lane(w.strb[0]);
    bit [63:0] addr = {w.addr[63:6], 6'd0} + 64'(lane);
    int v;
    if (!msix_vec.exists(addr)) begin
      tb_log::error($sformatf("MSI-X write at %h matches no vector", addr));
      return;
    end
    v = msix_vec[addr];
    if (cov != null) cov.message(v);
    msix_count[v]++;
    if (coal_vec[v]) begin
      if (pending[v] == 0) tb_log::error($sformatf("vector %0d: message with no CQE since the last one", v));
      pending[v] = 0;
    end else if (pending[v] > 0) pending[v]--;
    unannounced[v] = 0;
    open_unannounced[v] = 0;
    msix_total++;
    last_msix_t[v] = w.t_aw;
    if (w.len != 1 || w.id != `SMB_ID_CQ || $countones(w.strb[0]) != 4)
      tb_log::error($sformatf("MSI-X vector %0d: len %0d id %0d strobe %h", v, w.len, w.id, w.strb[0]));
    if (w.data[0][8*lane+:32] != msix_data[v])
      tb_log::error($sformatf("MSI-X vector %0d: data %h, expected %h", v, w.data[0][8*lane+:32],
                              msix_data[v]));
    if (sent_blocked(v, w))
      tb_log::error($sformatf("MSI-X vector %0d shown at cycle %0d, more than two cycles after it was masked or disabled (%s)",
                              v, w.t_aw_valid, mask_history(v, w.t_issue)));
    note_grace(v, w.t_issue);
    if (check_msix_each && msix_count[v] > cqe_count[v])
      tb_log::error($sformatf("MSI-X vector %0d: message %0d with only %0d CQEs", v, msix_count[v],
                              cqe_count[v]));

    // Pay the closed group first, since that order never fails a message that could be owed
    sort_cqes(v);
    fold_debt(v, w.t_issue);
    if (closed_group[v]) closed_group[v] = 0;
    else if (open_debt[v].size() != 0) void'(open_debt[v].pop_front());
    else if (check_msix_each)
      tb_log::error($sformatf("MSI-X vector %0d: message at cycle %0d covers no CQE that owes one", v,
                              w.t_aw_valid));
  endfunction

  // Back-end side
  function void desc(bit [127:0] d, longint t);
    int dtype = d[`SMB_DESC_TYPE];
    int tag = d[`SMB_DESC_TAG];
    descs++;
    if (dtype == `SMB_DT_RANGE || (dtype == `SMB_DT_CMD && d[`SMB_DESC_OPC] == `SMB_OPC_COPY)) begin
      if (copy == null) tb_log::error($sformatf("Copy descriptor with no Copy model: %h", d));
      else copy.desc(d, t);
      return;
    end
    case (dtype)
      `SMB_DT_CMD: begin
        tb_cmd c;
        string owner;
        bit [7:0] opc = d[`SMB_DESC_OPC];
        if (opc == `SMB_OPC_FLUSH) begin
          // Flushes carry no LBA, so a descriptor is matched to one at its CQE
          int nsidx = d[`SMB_DESC_NSID];
          int open = 0;
          foreach (flushes[i]) if (flushes[i].nsid - 1 == nsidx && !flushes[i].desc_seen) open++;
          if (open <= (flush_descs.exists(nsidx) ? flush_descs[nsidx] : 0))
            tb_log::error($sformatf("Flush descriptor for namespace %0d with no Flush outstanding", nsidx + 1));
          flush_descs[nsidx] = (flush_descs.exists(nsidx) ? flush_descs[nsidx] : 0) + 1;
          owner = tag_owner(tag, t);
          if (owner != "") tb_log::error($sformatf("Flush descriptor: tag %0d still in use by %s", tag, owner));
          flush_tags[tag] = nsidx;
          return;
        end else if (opc == `SMB_OPC_ZONE_APPEND) begin
          c = take_append(d);
        end else if (opc == `SMB_OPC_ZONE_SEND || opc == `SMB_OPC_ZONE_RECV) begin
          c = take_zm(d);
        end else if (by_slba.exists(d[`SMB_DESC_SLBA])) begin
          c = by_slba[d[`SMB_DESC_SLBA]];
          by_slba.delete(d[`SMB_DESC_SLBA]);
        end
        if (c == null) begin
          tb_log::error($sformatf("command descriptor matches no command: %h", d));
          return;
        end
        owner = tag_owner(tag, t);
        if (owner != "") tb_log::error($sformatf("%s: tag %0d still in use by %s", c.name(), tag, owner));
        c.tag = tag;
        c.desc_seen = 1;
        c.t_desc = t;
        by_tag[tag] = c;
        be.tag_sqid[tag] = c.sqid;
        check_cmd_desc(c, d);
      end
      `SMB_DT_DATA_DONE: data_done(d, t);
      `SMB_DT_QUIESCE: begin
        quiesce_count++;
        if (d[`SMB_DESC_CONSUMED] != 32'(dram_beats))
          tb_log::error($sformatf("quiesce descriptor consumed %0d, DRAM saw %0d write blocks",
                                  d[`SMB_DESC_CONSUMED], dram_beats));
      end
      `SMB_DT_ABORT_TAG: begin
        abort_tag_descs++;
        tb_log::debug($sformatf("abort-tag descriptor %h", d));
      end
      `SMB_DT_ABORT_SQ: begin
        abort_sq_descs++;
        tb_log::debug($sformatf("abort-SQ descriptor %h", d));
      end
      default: tb_log::error($sformatf("descriptor of unknown type %0d", dtype));
    endcase
  endfunction

  // Zone Appends share their ZSLBA, so a descriptor takes the oldest outstanding one
  // with the same namespace, ZSLBA and NLB
  function tb_cmd take_append(bit [127:0] d);
    foreach (appends[i]) begin
      tb_cmd c = appends[i];
      if (c.desc_seen || 4'(c.nsid - 1) != d[`SMB_DESC_NSID] || c.slba != d[`SMB_DESC_SLBA] ||
          16'(c.nlb) != d[`SMB_DESC_NLB])
        continue;
      appends.delete(i);
      return c;
    end
    return null;
  endfunction

  // Zone Management commands may share every field that a descriptor carries. One SQ
  // admits its commands in queue order, so only the oldest waiting twin of each SQ can own
  // the descriptor, and only once its SQE has been read. Owners on two SQs cannot be told
  // apart, and such a match is reported because its tags may be swapped.
  function bit zm_fits(tb_cmd c, bit [127:0] d);
    return !c.desc_seen && !c.cqe_seen && !c.cancelled && c.opc == d[`SMB_DESC_OPC] &&
        4'(c.nsid - 1) == d[`SMB_DESC_NSID] && c.slba == d[`SMB_DESC_SLBA] &&
        ref_model.zm_dwords(c) == d[`SMB_DESC_ZDW] && c.cdw13[16:0] == d[`SMB_DESC_ZCDW13];
  endfunction

  function tb_cmd take_zm(bit [127:0] d);
    int oldest[int];
    int pick = -1;
    string owners = "";
    int count = 0;
    foreach (zms[i]) if (zm_fits(zms[i], d) && !oldest.exists(zms[i].sqid)) oldest[zms[i].sqid] = i;
    foreach (oldest[q]) begin
      if (fetched_at(zms[oldest[q]]) < 0) continue;
      count++;
      owners = {owners, " ", zms[oldest[q]].name()};
      if (pick < 0 || oldest[q] < pick) pick = oldest[q];
    end
    if (count > 1)
      tb_log::error($sformatf("Zone Management descriptor %h fits waiting commands on %0d SQs:%s", d, count, owners));
    if (pick < 0) begin
      if (oldest.num() != 0)
        tb_log::error($sformatf("Zone Management descriptor %h fits only commands whose SQE was not read", d));
      return null;
    end
    begin
      tb_cmd c = zms[pick];
      zms.delete(pick);
      return c;
    end
  endfunction

  // SQ of a waiting Zone Management command that shares every descriptor field with c on
  // another SQ, or -1. A test that sends c on that SQ keeps the match unambiguous.
  function int zm_twin_sq(tb_cmd c);
    foreach (zms[i]) begin
      tb_cmd w = zms[i];
      if (w.sqid == c.sqid || w.desc_seen || w.cqe_seen || w.cancelled) continue;
      if (w.opc == c.opc && w.nsid == c.nsid && w.slba == c.slba && ref_model.zm_dwords(w) == ref_model.zm_dwords(c) &&
          w.cdw13[16:0] == c.cdw13[16:0])
        return w.sqid;
    end
    return -1;
  endfunction

  // A tag is freed once its CQE write has been issued, so its next command may reach the
  // back end before that CQE reaches host memory. Every other event of the command must be in.
  function string tag_owner(int tag, longint t);
    tb_cmd p;
    if (flush_tags.exists(tag)) return $sformatf("a Flush of namespace %0d", flush_tags[tag] + 1);
    if (!by_tag.exists(tag)) return "";
    p = by_tag[tag];
    if (!p.bec_seen || p.open_bursts != 0 || (p.host_to_device() && !p.dd_seen)) return p.name();
    p.t_tag_reuse = t;
    by_tag.delete(tag);
    return "";
  endfunction

  function void check_cmd_desc(tb_cmd c, bit [127:0] d);
    tb_ns_cfg n = ref_model.ns[c.nsid-1];
    string what = "";
    if (d[`SMB_DESC_OPC] != c.opc) what = {what, " opcode"};
    if (d[`SMB_DESC_NSID] != 4'(c.nsid - 1)) what = {what, " nsid"};
    if (d[`SMB_DESC_LBA4K] != n.lba4k) what = {what, " lba4k"};
    if (d[`SMB_DESC_PITYPE] != 2'(n.pitype)) what = {what, " pitype"};
    if (c.zone_mgmt()) begin
      if (d[`SMB_DESC_FUA] != 1'b0) what = {what, " fua"};
      if (d[`SMB_DESC_ZDW] != ref_model.zm_dwords(c)) what = {what, " transfer"};
      if (d[`SMB_DESC_ZCDW13] != c.cdw13[16:0]) what = {what, " dword 13"};
      if (ref_model.wrr && d[`SMB_DESC_URGENT] != c.urgent) what = {what, " urgent"};
      if (what != "") tb_log::error($sformatf("%s: descriptor fields differ:%s (%h)", c.name(), what, d));
      return;
    end
    if (d[`SMB_DESC_META] != n.has_meta()) what = {what, " metadata"};
    if (n.has_meta() && d[`SMB_DESC_TUPLE16] != (n.meta_bytes() == 16)) what = {what, " entry size"};
    if (d[`SMB_DESC_PIF] != ((n.pitype != 0) ? 2'(n.pif) : 2'd0)) what = {what, " format"};
    if (d[`SMB_DESC_STS] != ((n.pitype != 0) ? 7'(n.sts) : 7'd0)) what = {what, " STS"};
    if (c.opc != `SMB_OPC_FLUSH) begin
      if (d[`SMB_DESC_FUA] != c.fua) what = {what, " fua"};
      if (d[`SMB_DESC_NLB] != 16'(c.nlb)) what = {what, " nlb"};
    end
    if (ref_model.wrr && d[`SMB_DESC_URGENT] != c.urgent) what = {what, " urgent"};
    if (d[`SMB_DESC_PIREMAP] != ref_model.remap_expected(c)) what = {what, " PI remap"};
    if (what != "") tb_log::error($sformatf("%s: descriptor fields differ:%s (%h)", c.name(), what, d));
  endfunction

  function void data_done(bit [127:0] d, longint t);
    int tag = d[`SMB_DESC_TAG];
    int blocks = d[`SMB_DESC_BLOCKS];
    bit [10:0] status = d[`SMB_DESC_STATUS];
    tb_cmd c;
    int data_count = dram_lines.exists(tag) ? dram_lines[tag].num() : 0;
    int meta_count = meta_lines.exists(tag) ? meta_lines[tag].num() : 0;
    dds++;
    if (!by_tag.exists(tag)) begin
      tb_log::error($sformatf("data-done for tag %0d with no live command", tag));
      return;
    end
    c = by_tag[tag];
    if (!c.host_to_device()) begin
      tb_log::error($sformatf("%s: data-done for a command that moves no host data into the block", c.name()));
      return;
    end
    if (c.dd_seen) tb_log::error($sformatf("%s: second data-done", c.name()));
    c.dd_seen = 1;
    c.dd_status = status;
    c.dd_blocks = blocks;
    if (blocks != data_count + meta_count)
      tb_log::error($sformatf("%s: data-done reports %0d blocks, DRAM got %0d data and %0d metadata",
                              c.name(), blocks, data_count, meta_count));
    if (status == `SMB_ST_SUCCESS) begin
      if (data_count != c.bytes / 64 || meta_count != ref_model.meta_blocks(c))
        tb_log::error($sformatf("%s: successful data-done after %0d data and %0d metadata blocks, expected %0d and %0d",
                                c.name(), data_count, meta_count, c.bytes / 64, ref_model.meta_blocks(c)));
    end
    if (!c.status_ok(status) && !(c.bec_seen && c.bec_status != 0))
      tb_log::error($sformatf("%s: data-done status %03h, expected %s", c.name(), status, c.exp_text()));
    if (hook == null || !hook.data_done(c, blocks, status)) check_dram_contents(c);
    dram_lines.delete(tag);
    meta_lines.delete(tag);
    if (c.cqe_seen) by_tag.delete(tag);
  endfunction

  // Compare every DRAM line the command wrote with the host data
  function void check_dram_contents(tb_cmd c);
    bit [39:0] slot = be.data_base + (40'(c.tag) << `SMB_SLOT_SHIFT);
    bit [39:0] mslot = be.meta_base + (40'(c.tag) << `SMB_MSLOT_SHIFT);
    int errors = 0;
    if (dram_lines.exists(c.tag)) begin
      int lines[int] = dram_lines[c.tag];
      foreach (lines[x]) begin
        bit [511:0] got = dmem.read_line(64'(slot) + 64'(x));
        if (x >= c.bytes) begin
          tb_log::error($sformatf("%s: DRAM line at offset %0d past the data", c.name(), x));
          continue;
        end
        if (c.fail_page >= 0) begin
          int first = (c.fail_page == 0) ? 0 : 4096 - c.prp1_off + (c.fail_page - 1) * 4096;
          int last = (c.fail_page == 0) ? 4096 - c.prp1_off : first + 4096;
          if (x < last && x + 64 > first)
            tb_log::error($sformatf("%s: DRAM holds offset %0d, which depends on the failed page %0d",
                                    c.name(), x, c.fail_page));
        end
        if (got != ref_model.write_line(c, x) && errors++ < 3)
          tb_log::error($sformatf("%s: DRAM data at offset %0d differs from the host data", c.name(), x));
      end
    end
    if (meta_lines.exists(c.tag) && c.prinfo[3] && ref_model.ns[c.nsid-1].pitype != 0) begin
      int lines[int] = meta_lines[c.tag];
      int entry = ref_model.ns[c.nsid-1].meta_bytes();
      foreach (lines[x]) begin
        for (int k = 0; k < 64 / entry; k++) begin
          int sector = x / entry + k;
          bit [127:0] got;
          bit [127:0] want;
          if (sector > c.nlb) break;
          got = be.read_entry(64'(mslot) + 64'(entry * sector), entry);
          want = ref_model.write_tuple(c, sector);
          if (got != want && errors++ < 3)
            tb_log::error($sformatf("%s: tuple of sector %0d is %h, expected %h", c.name(), sector, got, want));
        end
      end
    end
  endfunction

  function void cpl(bit [95:0] w, longint t);
    int tag = w[`SMB_CPL_TAG];
    bit [10:0] status = w[`SMB_CPL_STATUS];
    tb_cmd c;
    if (w[`SMB_CPL_QUIESCE]) return;
    if (!by_tag.exists(tag) && flush_tags.exists(tag)) begin
      if (status != `SMB_ST_SUCCESS) flush_errs[flush_tags[tag]].push_back(status);
      flush_tags.delete(tag);
      return;
    end
    if (!by_tag.exists(tag)) return;
    c = by_tag[tag];
    if (c.copy() && copy != null) begin
      copy.cpl(c, status, t);
      return;
    end
    c.bec_seen = 1;
    c.bec_status = status;
    c.bec_lba = w[`SMB_CPL_LBA];
    if ((c.opc == `SMB_OPC_ZONE_APPEND || c.zde()) && !c.dd_seen)
      tb_log::error($sformatf("%s: back-end completion before its data-done descriptor", c.name()));
    if (c.zone_recv()) receive_report(c, w);
    if (status == `SMB_ST_SUCCESS && be.corrupted.exists(tag) && c.prinfo[3] && c.prinfo[2]) begin
      c.exp_status.delete();
      c.exp_status.push_back(`SMB_ST_GUARD_ERROR);
    end
    // A Zone Append's or an extension's completion follows its data-done, whose error comes first
    if ((c.opc == `SMB_OPC_ZONE_APPEND || c.zde()) && c.dd_seen && c.dd_status != `SMB_ST_SUCCESS) begin
      c.exp_status.delete();
      c.exp_status.push_back(c.dd_status);
    end else if (status != `SMB_ST_SUCCESS) begin
      if (c.status_ok(`SMB_ST_SUCCESS)) c.exp_status.delete();
      c.exp_status.push_back(status);
    end
  endfunction

  // The host buffer of a Receive gets the report's first RLEN bytes, as the back end
  // wrote them, and zeros after them
  function void receive_report(tb_cmd c, bit [95:0] w);
    longint rlen = longint'(w[`SMB_CPL_RLEN]);
    c.report.delete();
    if (w[`SMB_CPL_STATUS] != `SMB_ST_SUCCESS) return;
    if (!be.zm_report.exists(c.tag)) begin
      tb_log::error($sformatf("%s: successful completion with no report from the back end", c.name()));
      return;
    end
    begin
      bit [7:0] written[$] = be.zm_report[c.tag];
      foreach (written[i]) if (i < rlen && i < c.bytes) c.report.push_back(written[i]);
    end
    if (cov != null) cov.zm_report(c, rlen);
  endfunction

  // A placed Zone Append keeps the slot's tuples, with reference tags moved by the
  // distance of its LBA from the ZSLBA when the descriptor asked for a remap
  function void placed(tb_be_job j, bit [127:0] tuples[$], longint t);
    tb_cmd c;
    tb_ns_cfg n;
    bit [63:0] delta;
    int errors = 0;
    if (!by_tag.exists(j.tag)) return;
    c = by_tag[j.tag];
    n = ref_model.ns[c.nsid-1];
    delta = j.lba - j.slba;
    if (j.lba < c.slba || j.lba + 64'(c.nlb) >= c.slba + n.zone_size())
      tb_log::error($sformatf("%s: placed at LBA %h, outside the zone at %h", c.name(), j.lba, c.slba));
    if (n.pitype == 0 || !c.prinfo[3] || !n.has_meta()) return;
    foreach (tuples[s]) begin
      bit [127:0] want = ref_model.write_tuple(c, s);
      if (ref_model.remap_expected(c)) want = tb_pi::remap(n.pif, n.sts, want, delta);
      if (tuples[s] != want && errors++ < 3)
        tb_log::error($sformatf("%s: placed tuple of sector %0d is %h, expected %h", c.name(), s, tuples[s], want));
    end
  endfunction

  function void dram_write(tb_wr_rec w);
    foreach (w.data[b]) begin
      bit [63:0] a = ({w.addr[63:6], 6'd0} + 64 * b) & 64'hFF_FFFF_FFFF;
      // Admin moves into a slot use no credit
      if (w.id == `SMB_DID_WRITE && a >= be.data_base && be.admin_slots.exists(int'((a - be.data_base) >> 17)))
        continue;
      // Copy tuple writes stay in the metadata slots and consume no credit
      if (w.id == `SMB_DID_COPY_WRITE) begin
        if (a < be.meta_base || a >= be.meta_base + (64'd1024 << `SMB_MSLOT_SHIFT))
          tb_log::error($sformatf("DRAM Copy tuple write at %h outside every metadata slot", a));
        continue;
      end
      dram_beats++;
      be.seen_beats++;
      if ($signed(limit - 32'(dram_beats)) < 0)
        tb_log::error($sformatf("DRAM write block %0d beyond the credit limit %0d", dram_beats, limit));
      if (w.id == `SMB_DID_WRITE && a >= be.data_base && a < be.data_base + (64'd1024 << 17)) begin
        int tag = int'((a - be.data_base) >> 17);
        int x = int'((a - be.data_base) & 64'h1FFFF);
        if (dram_lines.exists(tag) && dram_lines[tag].exists(x))
          tb_log::error($sformatf("DRAM data line tag %0d offset %0d written twice", tag, x));
        dram_lines[tag][x] = 1;
        if (w.strb[b] != '1)
          tb_log::error($sformatf("DRAM data write tag %0d offset %0d with strobe %h", tag, x, w.strb[b]));
      end else if (w.id == `SMB_DID_META_WRITE && a >= be.meta_base &&
                   a < be.meta_base + (64'd1024 << `SMB_MSLOT_SHIFT)) begin
        int tag = int'((a - be.meta_base) >> `SMB_MSLOT_SHIFT);
        int x = int'((a - be.meta_base) & ((64'd1 << `SMB_MSLOT_SHIFT) - 1));
        if (meta_lines.exists(tag) && meta_lines[tag].exists(x))
          tb_log::error($sformatf("DRAM metadata line tag %0d offset %0d written twice", tag, x));
        meta_lines[tag][x] = 1;
      end else begin
        tb_log::error($sformatf("DRAM write at %h id %0d outside every slot", a, w.id));
      end
    end
  endfunction

  // No DRAM burst may cross a 4 KiB boundary
  function void dram_burst(string what, bit [63:0] addr, int len);
    if (int'(addr[11:0]) + 64 * len > 4096)
      tb_log::error($sformatf("DRAM %s burst at %h of %0d beats crosses a 4 KiB boundary", what, addr, len));
  endfunction

  function void dram_bresp(tb_wr_rec w);
    bit [63:0] a = w.addr & 64'hFF_FFFF_FFFF;
    int tag = -1;
    if (w.resp == 0) return;
    if (w.id == `SMB_DID_WRITE) tag = int'((a - be.data_base) >> 17);
    else tag = int'((a - be.meta_base) >> `SMB_MSLOT_SHIFT);
    if (by_tag.exists(tag)) begin
      tb_cmd c = by_tag[tag];
      if (c.status_ok(`SMB_ST_SUCCESS)) c.exp_status.delete();
      if (!c.status_ok(`SMB_ST_DATA_XFER_ERROR)) c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
    end
  endfunction

  function void dram_rbeat(tb_rd_req r, bit [1:0] resp);
    bit [63:0] a = r.addr & 64'hFF_FFFF_FFFF;
    int tag = -1;
    if (resp == 0) return;
    if (a >= be.data_base && a < be.data_base + (64'd1024 << 17)) tag = int'((a - be.data_base) >> 17);
    else if (a >= be.meta_base && a < be.meta_base + (64'd1024 << `SMB_MSLOT_SHIFT))
      tag = int'((a - be.meta_base) >> `SMB_MSLOT_SHIFT);
    if (tag >= 0 && by_tag.exists(tag)) begin
      tb_cmd c = by_tag[tag];
      if (c.status_ok(`SMB_ST_SUCCESS)) c.exp_status.delete();
      if (!c.status_ok(`SMB_ST_DATA_XFER_ERROR)) c.exp_status.push_back(`SMB_ST_DATA_XFER_ERROR);
    end
  endfunction

  // Drop every command after a reset or a disable
  function void cancel_all();
    // A message not yet sent when the controller stopped is never sent
    foreach (cqe_count[v]) begin
      if (msix_count[v] < cqe_count[v]) cqe_count[v] = msix_count[v];
      if (last_msix_t[v] < last_cqe_t[v]) last_cqe_t[v] = last_msix_t[v];
    end

    // Leave one message to a vector that still owes any, because a disable does not
    // clear its PBA bit, which may bring that message once the vector opens
    foreach (unsorted_vector[i]) closed_group[unsorted_vector[i]] = 1;
    unsorted_vector.delete();
    unsorted_t.delete();
    foreach (open_debt[v]) begin
      if (open_debt[v].size() != 0) closed_group[v] = 1;
      open_debt[v].delete();
    end
    foreach (live[k]) live[k].cancelled = 1;
    live.delete();
    if (copy != null) copy.cancel_all();
    by_slba.delete();
    appends.delete();
    zms.delete();
    flushes.delete();
    flush_descs.delete();
    flush_tags.delete();
    flush_errs.delete();
    by_tag.delete();
    dram_lines.delete();
    meta_lines.delete();
    cq_page.delete();
    ref_model.reset_queues();
  endfunction

  function void hw_reset();
    cancel_all();
    dram_beats = 0;
    foreach (msix_masked[v]) begin
      msix_masked[v] = 1;
      mask_value[v].delete();
      mask_start[v].delete();
      mask_done[v].delete();
      unannounced[v] = 0;
      open_unannounced[v] = 0;
      pba_seen[v] = 0;
      closed_group[v] = 0;
    end
  endfunction

  // Forget commands and interrupt counts left over after a planted fault
  function void forget_leftovers();
    foreach (live[k]) begin
      live[k].cancelled = 1;
      if (live[k].tag >= 0) by_tag.delete(live[k].tag);
    end
    live.delete();
    foreach (cqe_count[v]) begin
      cqe_count[v] = msix_count[v];
      pending[v] = 0;
      unannounced[v] = 0;
      open_unannounced[v] = 0;
      open_debt[v].delete();
      closed_group[v] = 0;
      last_cqe_t[v] = last_msix_t[v];
    end
    unsorted_vector.delete();
    unsorted_t.delete();
  endfunction

  function void dump_live(int max);
    int n = 0;
    foreach (live[k]) begin
      tb_cmd c = live[k];
      if (n++ >= max) break;
      $display("  outstanding %s: slot %0d tag %0d desc %0d bec %0d/%03h dd %0d/%03h written %0d of %0d, submitted at %0d",
               c.name(), c.slot, c.tag, c.desc_seen, c.bec_seen, c.bec_status, c.dd_seen, c.dd_status,
               c.bytes_written, c.bytes, c.t_submit);
    end
  endfunction

  // Checks at the end of a run
  function void final_check(bit msix_exact);
    int missing = 0;
    foreach (all_cmds[i]) begin
      tb_cmd c = all_cmds[i];
      if (c.cancelled) continue;
      if (!c.cqe_seen && missing++ < 5) tb_log::error($sformatf("%s: no CQE", c.name()));
      if (c.host_to_device() && c.desc_seen && !c.dd_seen)
        tb_log::error($sformatf("%s: no data-done descriptor", c.name()));
    end
    if (missing > 5) tb_log::error($sformatf("%0d commands in all without a CQE", missing));
    foreach (cqe_count[v]) begin
      if (msix_exact && !msix_masked_ever[v] && !coal_vec[v] && msix_count[v] != cqe_count[v])
        tb_log::error($sformatf("vector %0d: %0d messages for %0d CQEs", v, msix_count[v], cqe_count[v]));
      if (cqe_count[v] > 0 && !msix_masked[v] && last_msix_t[v] < last_cqe_t[v])
        tb_log::error($sformatf("vector %0d: last CQE at %0d has no message after it", v, last_cqe_t[v]));
    end
  endfunction
endclass
