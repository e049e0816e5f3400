// Back-end agent

// Zoned Namespace Command Set statuses
`define TB_ST_ZONE_BOUNDARY 11'h1B8
`define TB_ST_ZONE_FULL 11'h1B9
`define TB_ST_ZONE_READ_ONLY 11'h1BA
`define TB_ST_ZONE_OFFLINE 11'h1BB
`define TB_ST_ZONE_INVALID_WRITE 11'h1BC
`define TB_ST_TOO_MANY_ACTIVE 11'h1BD
`define TB_ST_TOO_MANY_OPEN 11'h1BE
`define TB_ST_ZONE_TRANSITION 11'h1BF

// Zone descriptor and report sizes in bytes
`define TB_ZONE_DESC_BYTES 64
`define TB_ZONE_HEADER_BYTES 64

// Namespace contents as the back end stores them
function automatic bit [511:0] tb_ns_line(int nsidx, bit [63:0] lba, int line);
  return tb_pattern_line(64'h5A00_0000_0000_0000 ^ (64'(nsidx) << 52) ^ (lba << 8) ^ 64'(line));
endfunction

// One zone: state, write pointer and descriptor extension
class tb_zone;
  localparam bit [3:0] EMPTY = 4'h1;
  localparam bit [3:0] IMPLICIT = 4'h2;
  localparam bit [3:0] EXPLICIT = 4'h3;
  localparam bit [3:0] CLOSED = 4'h4;
  localparam bit [3:0] READ_ONLY = 4'hD;
  localparam bit [3:0] FULL = 4'hE;
  localparam bit [3:0] OFFLINE = 4'hF;

  bit [3:0] state = EMPTY;
  bit [63:0] zslba;
  bit [63:0] wp;
  bit zdev;
  bit [7:0] ext[$];

  function new(bit [63:0] zslba = 0);
    this.zslba = zslba;
    wp = zslba;
  endfunction

  function tb_zone copy();
    tb_zone z = new(zslba);
    z.state = state;
    z.wp = wp;
    z.zdev = zdev;
    z.ext = ext;
    return z;
  endfunction

  function bit is_open();
    return state == IMPLICIT || state == EXPLICIT;
  endfunction

  function bit is_active();
    return is_open() || state == CLOSED;
  endfunction

  static function string state_name(bit [3:0] s);
    case (s)
      EMPTY: return "Empty";
      IMPLICIT: return "Implicitly Opened";
      EXPLICIT: return "Explicitly Opened";
      CLOSED: return "Closed";
      READ_ONLY: return "Read Only";
      FULL: return "Full";
      OFFLINE: return "Offline";
      default: return $sformatf("state %0h", s);
    endcase
  endfunction

  function string describe();
    return $sformatf("zone %h %s, WP %h, ZDEV %0d", zslba, state_name(state), wp, zdev);
  endfunction
endclass

class tb_ns_cfg;
  bit valid;
  bit [63:0] size;
  bit lba4k;
  int ms;
  int pitype;
  int pif;
  int sts;

  // Zones: size 2^zsze LBAs, and a capacity below that when zone_cap is not 0
  bit zoned;
  int zsze;
  bit [63:0] zone_cap;

  // Zone descriptor extension size in 64-byte units, and the open and active zone
  // limits that the back end keeps (0 for none)
  int zdes;
  int max_open;
  int max_active;

  // Storage tag that the back end keeps in every tuple of the namespace
  bit [63:0] stag;

  // Copy table entry as firmware writes it: MSSRL, MSRC (0-based) and MCL
  int copy_mssrl;
  int copy_msrc;
  int copy_mcl;

  function int sector_bytes();
    return lba4k ? 4096 : 512;
  endfunction

  // Entries with a reserved format, an STS out of range or metadata size 3 are not valid
  function bit usable();
    if (!valid) return 0;
    if (pitype != 0) return tb_pi::sts_ok(pif, sts);
    return ms != 3;
  endfunction

  function int meta_bytes();
    if (pitype != 0) return tb_pi::entry_bytes(pif);
    return (ms == 1) ? 8 : (ms == 2) ? 16 : 0;
  endfunction

  function bit has_meta();
    return meta_bytes() != 0;
  endfunction

  function int ref_width();
    return tb_pi::ref_width(pif, sts);
  endfunction

  function bit [63:0] zone_size();
    return 64'd1 << zsze;
  endfunction

  function bit [63:0] capacity();
    return (zone_cap != 0 && zone_cap < zone_size()) ? zone_cap : zone_size();
  endfunction

  // Capacity of the zone at zslba, cut by the end of the namespace
  function bit [63:0] zone_capacity(bit [63:0] zslba);
    bit [63:0] cap = capacity();
    if (zslba + cap > size) return size - zslba;
    return cap;
  endfunction

  function bit [63:0] zone_count();
    return (size + zone_size() - 1) >> zsze;
  endfunction

  function bit [63:0] zone_start(bit [63:0] lba);
    return (lba >> zsze) << zsze;
  endfunction

  function bit [31:0] zone_word();
    return 32'(zoned) | (32'(zsze & 'h3F) << SMB_NS_ZONE_ZSZE_SHIFT) | (32'(zdes & 'hFF) << SMB_NS_ZONE_ZDES_SHIFT);
  endfunction

  function string describe();
    if (pitype == 0) return $sformatf("%0d-byte sectors, %0d bytes of metadata", sector_bytes(), meta_bytes());
    return $sformatf("%0d-byte sectors, PI type %0d, %s, STS %0d", sector_bytes(), pitype, tb_pi::name(pif), sts);
  endfunction
endclass

// Copy seen by the back end on one tag, from its first range descriptor on
class tb_be_copy;
  int tag;
  bit [127:0] ranges[$];
  bit [127:0] source;
  bit [127:0] dest;
  bit source_seen;
  bit source_done;
  bit dest_seen;
  bit dest_done;
  bit [10:0] source_status;
  bit [10:0] dest_status;
  int abort_tags;

  function bit [63:0] first_slba();
    return (ranges.size() == 0) ? '1 : ranges[0][`SMB_DESC_SLBA];
  endfunction
endclass

// Fault on one step of a Copy: a status, extra latency, or no answer until the abort-tag.
// first_slba picks the Copy by its first range, and all ones matches any Copy.
class tb_be_copy_fault;
  int step;
  bit [10:0] status;
  int delay;
  bit never;
  bit [63:0] first_slba;
  int count;
endclass

// Check that the model makes when the back end takes a Copy's destination descriptor
class tb_be_copy_hook;
  virtual function void destination(int tag, bit [127:0] desc, longint now);
  endfunction
endclass

class tb_be_job;
  int tag;
  int dtype;
  bit [7:0] opc;
  int nsidx;
  bit [63:0] slba;
  int nlb;
  bit lba4k;
  int pitype;
  bit meta;
  bit tuple16;
  int pif;
  int sts;
  longint due;
  bit [10:0] status;
  bit wait_dd;
  bit dd_seen;
  bit quiesce;
  bit corrupt_guard;
  bit remap;
  bit aborted;
  bit [10:0] dd_status;
  bit [63:0] lba;

  // Zone Management: transfer in dwords (0-based), Command Dword 13 bits 16:0, a Set
  // Zone Descriptor Extension, and an abort-SQ descriptor seen for its SQ
  int zdw;
  bit [16:0] zcdw13;
  bit zde;
  bit sq_aborted;

  // Copy: the step (0 source, 1 destination), its record, and a job held until its abort-tag
  int copy_step = -1;
  tb_be_copy copy;
  bit held;

  function bit zone_mgmt();
    return opc == `SMB_OPC_ZONE_SEND || opc == `SMB_OPC_ZONE_RECV;
  endfunction

  function int zm_bytes();
    if (opc == `SMB_OPC_ZONE_RECV || zde) return (zdw + 1) * 4;
    return 0;
  endfunction
endclass

class tb_be_observer;
  virtual function void on_desc(bit [127:0] desc, longint now);
  endfunction
  virtual function void on_cpl(bit [95:0] cpl, longint now);
  endfunction
  virtual function void on_place(tb_be_job j, bit [127:0] tuples[$], longint now);
  endfunction
  virtual function void on_limit(bit [31:0] limit, longint now);
  endfunction
endclass

typedef class tb_be_hook;

class tb_be_agent;
  virtual tb_be_if vif;
  virtual tb_ctl_if ctl;
  tb_mem dram_mem;
  tb_ns_cfg ns[16];
  bit [39:0] data_base;
  bit [39:0] meta_base;

  // Knobs
  int desc_ready_pct = 80;
  int lat_min = 5;
  int lat_max = 150;
  bit at_once = 0;
  int abort_pct = 0;
  int cpl_valid_pct = 90;
  int corrupt_guard_pct = 0;

  // Test mode that answers Zone Appends before their data-done, against the back-end rule
  bit early_appends = 0;

  // Share of Receives whose completion reports the whole report length even when it
  // exceeds the transfer, and a status forced on the next Zone Management command
  int zm_rlen_over_pct = 0;
  bit [10:0] zm_next_status = `SMB_ST_SUCCESS;

  // Share of Receives whose completion reports a length cut to any byte count, as a back
  // end that stops its report early would
  int zm_rlen_cut_pct = 0;

  // Byte written over a Receive's transfer in its slot before the report
  bit [7:0] zm_marker = 8'hA5;

  // Credit driver
  longint credit_window = 64'd1 << 30;
  bit credit_from_beats = 0;
  int credit_lost_pct = 0;
  int credit_period = 8;
  longint seen_blocks;
  longint seen_beats;
  bit [31:0] limit;

  bit hold;
  bit corrupted[int];
  bit admin_slots[int];
  tb_be_hook place_hook;
  longint open_cmds;
  longint open_cmds_max;

  // Zones per namespace keyed by ZSLBA, created Empty when first touched, and a status
  // that a test forces on every Zone Append to the zone
  tb_zone zones[16][bit [63:0]];
  bit [10:0] zone_forced[16][bit [63:0]];

  // SQ of each tag, noted by the scoreboard, for abort-SQ descriptors
  int tag_sqid[int];

  // Report of the last successful Receive on each tag, and its reported length
  bit [7:0] zm_report[int][$];
  longint zm_rlen[int];
  int zm_sends_done;
  int zm_reports_done;
  bit [127:0] zone_tuples[16][bit [63:0]];

  // Copy: records by tag, faults, the destination hook, and the media it reads and writes
  tb_be_copy copies[int];
  tb_be_copy_fault copy_faults[$];
  tb_be_copy_hook copy_hook;
  tb_axi_slave dram_port;
  bit [511:0] media_data[16][bit [63:0]];
  bit [127:0] media_meta[16][bit [63:0]];
  int copy_sources_done;
  int copy_dests_done;

  tb_be_observer observers[$];
  tb_be_job jobs[$];
  tb_be_job cur;
  bit cpl_pending;
  longint desc_count;
  longint cpl_count;

  function new(virtual tb_be_if vif, virtual tb_ctl_if ctl, tb_mem dram_mem);
    this.vif = vif;
    this.ctl = ctl;
    this.dram_mem = dram_mem;
    foreach (ns[i]) ns[i] = new();
  endfunction

  function void set_at_once();
    at_once = 1;
    desc_ready_pct = 100;
    cpl_valid_pct = 100;
    lat_min = 0;
    lat_max = 0;
  endfunction

  function void hw_reset();
    jobs.delete();
    copies.delete();
    open_cmds = 0;
    cur = null;
    cpl_pending = 0;
    seen_blocks = 0;
    seen_beats = 0;
    limit = 32'(credit_window);
  endfunction

  task run();
    hw_reset();
    forever begin
      @(posedge vif.clk);
      if (ctl.rst_n !== 1'b1) begin
        hw_reset();
        vif.desc_ready <= 1'b0;
        vif.cpl_valid <= 1'b0;
        vif.cpl_data <= '0;
        ctl.be_credit_limit <= limit;
        continue;
      end
      step();
    end
  endtask

  function void step();
    longint now = ctl.cycle;

    if (vif.desc_valid === 1'b1 && vif.desc_ready === 1'b1) take_desc(vif.desc_data, now);
    if (cpl_pending && vif.cpl_ready === 1'b1) begin
      cpl_pending = 0;
      cpl_count++;
      if (!cur.quiesce) open_cmds--;
      foreach (observers[i]) observers[i].on_cpl(cpl_word(cur), now);
      cur = null;
    end

    drive_cpl(now);
    vif.desc_ready <= tb_chance(desc_ready_pct);

    // Update the credit limit, losing some updates
    if (now % credit_period == 0 && !tb_chance(credit_lost_pct)) begin
      limit = 32'((credit_from_beats ? seen_beats : seen_blocks) + credit_window);
      void'(tb_fault::fire(tb_fault::CREDIT));
      foreach (observers[i]) observers[i].on_limit(tb_fault::active(tb_fault::CREDIT) ? 32'd0 : limit, now);
    end
    ctl.be_credit_limit <= limit;
  endfunction

  function bit [95:0] cpl_word(tb_be_job j);
    bit [95:0] w = '0;
    w[`SMB_CPL_TAG] = 10'(j.tag);
    w[`SMB_CPL_QUIESCE] = j.quiesce;
    w[`SMB_CPL_STATUS] = j.status;
    w[`SMB_CPL_LBA] = j.lba;
    return w;
  endfunction

  // Sectors written in a zone so far
  function bit [63:0] write_pointer(int nsidx, bit [63:0] zslba);
    if (!zones[nsidx].exists(zslba) || zones[nsidx][zslba].state == tb_zone::OFFLINE) return 64'd0;
    return zones[nsidx][zslba].wp - zslba;
  endfunction

  // Zone at zslba, made Empty on first use
  function tb_zone zone_at(int nsidx, bit [63:0] zslba);
    if (!zones[nsidx].exists(zslba)) begin
      tb_zone z = new(zslba);
      zones[nsidx][zslba] = z;
    end
    return zones[nsidx][zslba];
  endfunction

  function bit [3:0] zone_state(int nsidx, bit [63:0] zslba);
    return zones[nsidx].exists(zslba) ? zones[nsidx][zslba].state : tb_zone::EMPTY;
  endfunction

  function bit [63:0] zone_wp(int nsidx, bit [63:0] zslba);
    return zones[nsidx].exists(zslba) ? zones[nsidx][zslba].wp : zslba;
  endfunction

  function bit zone_zdev(int nsidx, bit [63:0] zslba);
    return zones[nsidx].exists(zslba) && zones[nsidx][zslba].zdev;
  endfunction

  function void zone_ext(int nsidx, bit [63:0] zslba, output bit [7:0] ext[$]);
    ext.delete();
    if (zones[nsidx].exists(zslba)) ext = zones[nsidx][zslba].ext;
  endfunction

  // Put a zone in a state directly, as media events would (Read Only, Offline)
  function void set_zone_state(int nsidx, bit [63:0] zslba, bit [3:0] state);
    tb_zone z = zone_at(nsidx, zslba);
    z.state = state;
    if (state == tb_zone::EMPTY) begin
      z.wp = zslba;
      z.zdev = 0;
      z.ext.delete();
    end
    if (state == tb_zone::FULL) z.wp = zslba + ns[nsidx].zone_capacity(zslba);
    if (state == tb_zone::OFFLINE) z.wp = '1;
  endfunction

  // Forget every zone of a namespace, leaving them Empty
  function void clear_zones(int nsidx);
    zones[nsidx].delete();
    zone_forced[nsidx].delete();
  endfunction

  function int zones_in(int nsidx, bit open_only);
    int count = 0;
    for (bit [63:0] k = 0, bit more = zones[nsidx].first(k); more; more = zones[nsidx].next(k))
      if (open_only ? zones[nsidx][k].is_open() : zones[nsidx][k].is_active()) count++;
    return count;
  endfunction

  // Close an opened zone, which returns to Empty when nothing was written and it has no extension
  function void close_zone(tb_zone z);
    z.state = (z.wp == z.zslba && !z.zdev) ? tb_zone::EMPTY : tb_zone::CLOSED;
  endfunction

  // Make room for one more active or open zone. At the open limit the lowest
  // implicitly opened zone is closed; without one the limit holds.
  function bit [10:0] zone_room(int nsidx, bit need_active, bit need_open);
    tb_ns_cfg n = ns[nsidx];
    if (need_active && n.max_active != 0 && zones_in(nsidx, 0) >= n.max_active) return `TB_ST_TOO_MANY_ACTIVE;
    if (need_open && n.max_open != 0 && zones_in(nsidx, 1) >= n.max_open) begin
      for (bit [63:0] k = 0, bit more = zones[nsidx].first(k); more; more = zones[nsidx].next(k)) begin
        if (zones[nsidx][k].state != tb_zone::IMPLICIT) continue;
        close_zone(zones[nsidx][k]);
        return `SMB_ST_SUCCESS;
      end
      return `TB_ST_TOO_MANY_OPEN;
    end
    return `SMB_ST_SUCCESS;
  endfunction

  function void zone_to_full(tb_zone z, int nsidx);
    z.state = tb_zone::FULL;
    z.wp = z.zslba + ns[nsidx].zone_capacity(z.zslba);
  endfunction

  // Carry out one Zone Send Action on one zone, or on every zone with Select All
  function bit [10:0] zone_send(int nsidx, bit [63:0] slba, bit [16:0] cdw13, bit [7:0] ext[$]);
    bit [7:0] action = cdw13[7:0];
    tb_zone z;
    bit [10:0] st;
    if (cdw13[8]) return zone_send_all(nsidx, action);
    z = zone_at(nsidx, ns[nsidx].zone_start(slba));
    case (action)
      `SMB_ZSA_CLOSE: begin
        if (z.is_open()) close_zone(z);
        else if (z.state != tb_zone::CLOSED) return `TB_ST_ZONE_TRANSITION;
      end
      `SMB_ZSA_FINISH: begin
        if (z.state == tb_zone::EMPTY) begin
          st = zone_room(nsidx, 1, 0);
          if (st != `SMB_ST_SUCCESS) return st;
          zone_to_full(z, nsidx);
        end else if (z.is_active()) zone_to_full(z, nsidx);
        else if (z.state != tb_zone::FULL) return `TB_ST_ZONE_TRANSITION;
      end
      `SMB_ZSA_OPEN: begin
        if (z.state == tb_zone::EMPTY || z.state == tb_zone::CLOSED) begin
          st = zone_room(nsidx, z.state == tb_zone::EMPTY, 1);
          if (st != `SMB_ST_SUCCESS) return st;
          z.state = tb_zone::EXPLICIT;
        end else if (z.state == tb_zone::IMPLICIT) z.state = tb_zone::EXPLICIT;
        else if (z.state != tb_zone::EXPLICIT) return `TB_ST_ZONE_TRANSITION;
      end
      `SMB_ZSA_RESET: begin
        if (z.is_active() || z.state == tb_zone::FULL) set_zone_state(nsidx, z.zslba, tb_zone::EMPTY);
        else if (z.state != tb_zone::EMPTY) return `TB_ST_ZONE_TRANSITION;
      end
      `SMB_ZSA_OFFLINE: begin
        if (z.state == tb_zone::READ_ONLY) set_zone_state(nsidx, z.zslba, tb_zone::OFFLINE);
        else if (z.state != tb_zone::OFFLINE) return `TB_ST_ZONE_TRANSITION;
      end
      `SMB_ZSA_SET_ZDE: begin
        if (z.state != tb_zone::EMPTY) return `TB_ST_ZONE_TRANSITION;
        st = zone_room(nsidx, 1, 0);
        if (st != `SMB_ST_SUCCESS) return st;
        z.state = tb_zone::CLOSED;
        z.zdev = 1;
        z.ext = ext;
      end
      default: return `SMB_ST_INVALID_FIELD;
    endcase
    return `SMB_ST_SUCCESS;
  endfunction

  // Select All: every zone in the states the action names, none of them an error
  function bit [10:0] zone_send_all(int nsidx, bit [7:0] action);
    tb_ns_cfg n = ns[nsidx];
    if (action == `SMB_ZSA_OPEN && n.max_open != 0) begin
      int closed = 0;
      for (bit [63:0] k = 0, bit more = zones[nsidx].first(k); more; more = zones[nsidx].next(k))
        if (zones[nsidx][k].state == tb_zone::CLOSED) closed++;
      if (closed != 0 && zones_in(nsidx, 1) + closed > n.max_open) return `TB_ST_TOO_MANY_OPEN;
    end
    for (bit [63:0] k = 0, bit more = zones[nsidx].first(k); more; more = zones[nsidx].next(k)) begin
      tb_zone z = zones[nsidx][k];
      case (action)
        `SMB_ZSA_CLOSE: if (z.is_open()) close_zone(z);
        `SMB_ZSA_FINISH: if (z.is_active()) zone_to_full(z, nsidx);
        `SMB_ZSA_OPEN: if (z.state == tb_zone::CLOSED) z.state = tb_zone::EXPLICIT;
        `SMB_ZSA_RESET: if (z.is_active() || z.state == tb_zone::FULL) set_zone_state(nsidx, k, tb_zone::EMPTY);
        `SMB_ZSA_OFFLINE: if (z.state == tb_zone::READ_ONLY) set_zone_state(nsidx, k, tb_zone::OFFLINE);
        default: return `SMB_ST_INVALID_FIELD;
      endcase
    end
    return `SMB_ST_SUCCESS;
  endfunction

  // Reporting Options: 0 every zone, 1 to 7 one state, 10h zones with RZR set (none here)
  function int zone_matches(bit [7:0] filter, bit [3:0] state);
    case (filter)
      8'h00: return 1;
      8'h01: return state == tb_zone::EMPTY;
      8'h02: return state == tb_zone::IMPLICIT;
      8'h03: return state == tb_zone::EXPLICIT;
      8'h04: return state == tb_zone::CLOSED;
      8'h05: return state == tb_zone::FULL;
      8'h06: return state == tb_zone::READ_ONLY;
      8'h07: return state == tb_zone::OFFLINE;
      8'h10: return 0;
      default: return -1;
    endcase
  endfunction

  // Append one zone descriptor, and its extension for an Extended Report Zones
  function void report_zone(int nsidx, tb_zone z, bit extended, int limit, ref bit [7:0] out[$]);
    bit [7:0] d[`TB_ZONE_DESC_BYTES];
    foreach (d[i]) d[i] = 8'h00;
    d[0] = 8'h02;
    d[1] = {z.state, 4'h0};
    d[2] = {z.zdev, 7'h00};
    for (int i = 0; i < 8; i++) begin
      bit [63:0] cap = ns[nsidx].zone_capacity(z.zslba);
      d[8+i] = cap[8*i+:8];
      d[16+i] = z.zslba[8*i+:8];
      d[24+i] = z.wp[8*i+:8];
    end
    foreach (d[i]) if (out.size() < limit) out.push_back(d[i]);
    if (!extended) return;
    for (int i = 0; i < 64 * ns[nsidx].zdes && out.size() < limit; i++)
      out.push_back((z.zdev && i < z.ext.size()) ? z.ext[i] : 8'h00);
  endfunction

  // Build a Report Zones or Extended Report Zones of at most limit bytes. Returns the
  // status, and the report's whole length in size.
  function bit [10:0] build_report(int nsidx, bit [63:0] slba, bit [16:0] cdw13, int limit, ref bit [7:0] out[$],
                                   output longint size);
    tb_ns_cfg n = ns[nsidx];
    bit extended = cdw13[7:0] == `SMB_ZRA_EXT_REPORT;
    bit [7:0] filter = cdw13[15:8];
    bit partial = cdw13[16];
    longint desc_bytes = `TB_ZONE_DESC_BYTES + (extended ? 64 * n.zdes : 0);
    bit [63:0] first = slba >> n.zsze;
    bit [63:0] total = n.zone_count();
    longint matching = 0;
    longint fit;
    longint count;
    out.delete();
    size = 0;
    if (cdw13[7:0] > `SMB_ZRA_EXT_REPORT || (extended && n.zdes == 0)) return `SMB_ST_INVALID_FIELD;
    if (zone_matches(filter, tb_zone::EMPTY) < 0) return `SMB_ST_INVALID_FIELD;

    // Count the matching zones from the zone that holds SLBA
    if (first < total) begin
      if (filter <= 8'h01) matching = longint'(total - first);
      for (bit [63:0] k = 0, bit more = zones[nsidx].first(k); more; more = zones[nsidx].next(k)) begin
        if ((k >> n.zsze) < first) continue;
        if (filter == 8'h01 && zones[nsidx][k].state != tb_zone::EMPTY) matching--;
        else if (filter != 8'h00 && filter != 8'h01 && zone_matches(filter, zones[nsidx][k].state) == 1) matching++;
      end
    end
    fit = (limit > `TB_ZONE_HEADER_BYTES) ? (limit - `TB_ZONE_HEADER_BYTES) / desc_bytes : 0;
    count = partial ? ((matching < fit) ? matching : fit) : matching;
    size = `TB_ZONE_HEADER_BYTES + (partial ? count : matching) * desc_bytes;

    // Header, then descriptors until the limit
    for (int i = 0; i < `TB_ZONE_HEADER_BYTES && out.size() < limit; i++)
      out.push_back((i < 8) ? 8'(64'(count) >> (8 * i)) : 8'h00);
    if (filter == 8'h00 || filter == 8'h01) begin
      for (bit [63:0] index = first; index < total && out.size() < limit; index++) begin
        bit [63:0] zslba = index << n.zsze;
        tb_zone z = zones[nsidx].exists(zslba) ? zones[nsidx][zslba] : null;
        if (z == null) begin
          z = new(zslba);
        end else if (filter == 8'h01 && z.state != tb_zone::EMPTY) begin
          continue;
        end
        if (partial && out.size() >= size) break;
        report_zone(nsidx, z, extended, limit, out);
      end
    end else begin
      for (bit [63:0] k = 0, bit more = zones[nsidx].first(k); more; more = zones[nsidx].next(k)) begin
        if ((k >> n.zsze) < first || zone_matches(filter, zones[nsidx][k].state) != 1) continue;
        if (out.size() >= limit || (partial && out.size() >= size)) break;
        report_zone(nsidx, zones[nsidx][k], extended, limit, out);
      end
    end
    return `SMB_ST_SUCCESS;
  endfunction

  function void force_zone_status(int nsidx, bit [63:0] zslba, bit [10:0] status);
    if (status == `SMB_ST_SUCCESS) zone_forced[nsidx].delete(zslba);
    else zone_forced[nsidx][zslba] = status;
  endfunction

  // Decide a Zone Append at its completion, placing it when its zone has room
  function void finish_append(tb_be_job j, longint now);
    tb_ns_cfg n = ns[j.nsidx];
    bit [63:0] written = write_pointer(j.nsidx, j.slba);
    bit [63:0] cap = n.zone_capacity(j.slba);
    bit [3:0] state = zone_state(j.nsidx, j.slba);
    j.lba = '0;
    if (j.aborted) j.status = `SMB_ST_ABORT_REQUESTED;
    else if (j.dd_status != `SMB_ST_SUCCESS) j.status = `SMB_ST_WRITE_FAULT;
    else if (j.status != `SMB_ST_SUCCESS) return;
    else if (zone_forced[j.nsidx].exists(j.slba)) j.status = zone_forced[j.nsidx][j.slba];
    else if (state == tb_zone::READ_ONLY) j.status = `TB_ST_ZONE_READ_ONLY;
    else if (state == tb_zone::OFFLINE) j.status = `TB_ST_ZONE_OFFLINE;
    else if (state == tb_zone::FULL || written >= cap) j.status = `TB_ST_ZONE_FULL;
    else if (written + 64'(j.nlb + 1) > cap) j.status = `TB_ST_ZONE_BOUNDARY;
    else if (state == tb_zone::EMPTY || state == tb_zone::CLOSED) begin
      j.status = zone_room(j.nsidx, state == tb_zone::EMPTY, 1);
      if (j.status == `SMB_ST_SUCCESS) place_append(j, written, now);
    end else place_append(j, written, now);
  endfunction

  // Decide a Send at its completion, carrying it out only when it succeeds
  function void finish_send(tb_be_job j);
    bit [7:0] ext[$];
    if (j.aborted) j.status = `SMB_ST_ABORT_REQUESTED;
    else if (j.sq_aborted) j.status = `SMB_ST_ABORT_SQ_DELETE;
    else if (j.zde && j.dd_status != `SMB_ST_SUCCESS) j.status = `SMB_ST_WRITE_FAULT;
    else if (j.status != `SMB_ST_SUCCESS) return;
    else begin
      if (j.zde) begin
        bit [39:0] slot = data_base + (40'(j.tag) << `SMB_SLOT_SHIFT);
        for (int i = 0; i < j.zm_bytes(); i++) ext.push_back(dram_mem.read_byte(64'(slot) + 64'(i)));
      end
      j.status = zone_send(j.nsidx, j.slba, j.zcdw13, ext);
      if (j.status == `SMB_ST_SUCCESS) zm_sends_done++;
    end
  endfunction

  // Write a Receive's report into the tag's slot and report its length
  function void finish_receive(tb_be_job j);
    bit [39:0] slot = data_base + (40'(j.tag) << `SMB_SLOT_SHIFT);
    bit [7:0] out[$];
    longint size;
    zm_report.delete(j.tag);
    zm_rlen.delete(j.tag);
    j.lba = '0;
    if (j.status != `SMB_ST_SUCCESS) return;
    j.status = build_report(j.nsidx, j.slba, j.zcdw13, j.zm_bytes(), out, size);
    if (j.status != `SMB_ST_SUCCESS) return;
    foreach (out[i]) dram_mem.write_byte(64'(slot) + 64'(i), out[i]);
    j.lba = 64'(out.size());
    if (size > out.size() && tb_chance(zm_rlen_over_pct)) j.lba = 64'(size);
    else if (tb_chance(zm_rlen_cut_pct)) j.lba = 64'(tb_urand_range(0, out.size()));
    zm_report[j.tag] = out;
    zm_rlen[j.tag] = longint'(j.lba);
    zm_reports_done++;
  endfunction

  // Cover a Receive's transfer in its slot with the marker, so a stale byte shows
  function void mark_slot(tb_be_job j);
    bit [39:0] slot = data_base + (40'(j.tag) << `SMB_SLOT_SHIFT);
    bit [511:0] line;
    for (int i = 0; i < 64; i++) line[8*i+:8] = zm_marker ^ 8'(i);
    for (int x = 0; x < j.zm_bytes(); x += 64) dram_mem.write_line(64'(slot) + 64'(x), line, '1);
  endfunction

  // Take the data and tuples from the tag's slots, remapping reference tags by the
  // distance from the ZSLBA when the descriptor asks for it
  function void place_append(tb_be_job j, bit [63:0] written, longint now);
    bit [127:0] tuples[$];
    int entry = j.tuple16 ? 16 : 8;
    bit [39:0] mslot = meta_base + (40'(j.tag) << `SMB_MSLOT_SHIFT);
    tb_zone z = zone_at(j.nsidx, j.slba);
    j.lba = j.slba + written;
    z.wp = j.lba + 64'(j.nlb + 1);
    if (z.state != tb_zone::EXPLICIT) z.state = tb_zone::IMPLICIT;
    if (written + 64'(j.nlb + 1) >= ns[j.nsidx].zone_capacity(j.slba)) z.state = tb_zone::FULL;
    for (int s = 0; s <= j.nlb && j.meta; s++) begin
      bit [127:0] t = read_entry(64'(mslot) + 64'(entry * s), entry);
      if (j.pitype != 0 && j.remap) t = tb_pi::remap(j.pif, j.sts, t, written);
      zone_tuples[j.nsidx][j.lba+64'(s)] = t;
      tuples.push_back(t);
    end
    foreach (observers[i]) observers[i].on_place(j, tuples, now);
  endfunction

  // Force a status, a delay or no answer on one step of Copies, count times
  function tb_be_copy_fault copy_fault(int step, bit [10:0] status, int delay = 0, bit never = 0,
                                       bit [63:0] first_slba = '1, int count = 1);
    tb_be_copy_fault f = new();
    f.step = step;
    f.status = status;
    f.delay = delay;
    f.never = never;
    f.first_slba = first_slba;
    f.count = count;
    copy_faults.push_back(f);
    return f;
  endfunction

  function void clear_copy_faults();
    copy_faults.delete();
  endfunction

  // Hold every DRAM write response for lo to hi cycles
  function void dram_b_delay(int lo, int hi);
    if (dram_port == null) return;
    dram_port.b_lat_min = lo;
    dram_port.b_lat_max = hi;
  endfunction

  // Answer a Copy step held by a never fault with the given status
  function void release_copy(int tag, bit [10:0] status);
    foreach (jobs[i]) begin
      if (jobs[i].tag != tag || !jobs[i].held) continue;
      jobs[i].held = 0;
      jobs[i].status = status;
      jobs[i].due = ctl.cycle + latency();
    end
  endfunction

  // One line of a stored sector, as the media holds it
  function bit [511:0] media_line(int nsidx, bit [63:0] lba, int line);
    bit [63:0] key = (lba << 6) | 64'(line);
    if (media_data[nsidx].exists(key)) return media_data[nsidx][key];
    return tb_ns_line(nsidx, lba, line);
  endfunction

  // Metadata entry of a stored sector: a tuple with application tag 0 under protection
  // information, a pattern otherwise
  function bit [127:0] media_entry(int nsidx, bit [63:0] lba);
    tb_ns_cfg n = ns[nsidx];
    bit [127:0] t;
    if (media_meta[nsidx].exists(lba)) return media_meta[nsidx][lba];
    if (n.pitype != 0) begin
      bit [63:0] state = tb_guard::init(n.pif);
      for (int l = 0; l < n.sector_bytes() / 64; l++)
        state = tb_guard_table::update_line(n.pif, state, media_line(nsidx, lba, l));
      t = tb_pi::pack(n.pif, tb_guard::final_guard(n.pif, state), 16'h0000, tb_pi::compose(n.pif, n.sts, n.stag, lba));
    end else begin
      t = {tb_mix64(64'h3E7B_0000_0000_0000 ^ (64'(nsidx) << 52) ^ lba),
           tb_mix64(64'h3E7A_0000_0000_0000 ^ (64'(nsidx) << 52) ^ lba)};
    end
    if (n.meta_bytes() == 8) t[127:64] = '0;
    return t;
  endfunction

  function void set_media_line(int nsidx, bit [63:0] lba, int line, bit [511:0] value);
    media_data[nsidx][(lba << 6) | 64'(line)] = value;
  endfunction

  function void set_media_entry(int nsidx, bit [63:0] lba, bit [127:0] value);
    media_meta[nsidx][lba] = value;
  endfunction

  function longint latency();
    return at_once ? 0 : tb_urand_range(lat_min, lat_max);
  endfunction

  function void take_desc(bit [127:0] d, longint now);
    int dtype = d[`SMB_DESC_TYPE];
    bit [127:0] seen = d;
    desc_count++;
    if (dtype == `SMB_DT_CMD && d[`SMB_DESC_OPC] != `SMB_OPC_FLUSH && d[`SMB_DESC_OPC] != `SMB_OPC_ZONE_SEND &&
        d[`SMB_DESC_OPC] != `SMB_OPC_ZONE_RECV && tb_fault::fire(tb_fault::DESC_NLB))
      seen[`SMB_DESC_NLB] = seen[`SMB_DESC_NLB] ^ 16'h1;
    foreach (observers[i]) observers[i].on_desc(seen, now);
    if (dtype == `SMB_DT_CMD && d[`SMB_DESC_OPC] == `SMB_OPC_COPY) begin
      take_copy(d, now);
      return;
    end
    case (dtype)
      `SMB_DT_RANGE: take_range(d, now);
      `SMB_DT_CMD: begin
        tb_be_job j = new();
        j.tag = d[`SMB_DESC_TAG];
        j.dtype = dtype;
        j.opc = d[`SMB_DESC_OPC];
        j.nsidx = d[`SMB_DESC_NSID];
        j.slba = d[`SMB_DESC_SLBA];
        j.nlb = d[`SMB_DESC_NLB];
        j.lba4k = d[`SMB_DESC_LBA4K];
        j.pitype = d[`SMB_DESC_PITYPE];
        j.meta = d[`SMB_DESC_META];
        j.tuple16 = d[`SMB_DESC_TUPLE16];
        j.pif = d[`SMB_DESC_PIF];
        j.sts = d[`SMB_DESC_STS];
        j.remap = d[`SMB_DESC_PIREMAP];
        j.status = `SMB_ST_SUCCESS;
        j.due = now + latency();
        close_copy(j.tag);

        // Zone Management carries its transfer and Command Dword 13 in place of the NLB
        if (j.zone_mgmt()) begin
          j.nlb = 0;
          j.meta = 0;
          j.tuple16 = 0;
          j.pif = 0;
          j.sts = 0;
          j.remap = 0;
          j.zdw = d[`SMB_DESC_ZDW];
          j.zcdw13 = d[`SMB_DESC_ZCDW13];
          j.zde = j.opc == `SMB_OPC_ZONE_SEND && j.zcdw13[7:0] == `SMB_ZSA_SET_ZDE;
          if (j.opc == `SMB_OPC_ZONE_RECV) mark_slot(j);
          if (zm_next_status != `SMB_ST_SUCCESS) begin
            j.status = zm_next_status;
            zm_next_status = `SMB_ST_SUCCESS;
          end
        end
        j.wait_dd = (j.opc == `SMB_OPC_WRITE || j.opc == `SMB_OPC_ZONE_APPEND || j.zde);
        if (tb_chance(abort_pct)) begin
          j.status = (j.opc == `SMB_OPC_READ) ? `SMB_ST_READ_ERROR :
              (j.opc == `SMB_OPC_WRITE || j.opc == `SMB_OPC_ZONE_APPEND || j.zde) ? `SMB_ST_WRITE_FAULT :
              `SMB_ST_INTERNAL_ERROR;
          // A Zone Append or an extension is answered only after its data-done, whatever its status
          j.wait_dd = (j.opc == `SMB_OPC_ZONE_APPEND || j.zde);
        end
        if (j.opc == `SMB_OPC_ZONE_APPEND && early_appends) j.wait_dd = 0;
        if (j.opc == `SMB_OPC_READ && j.pitype != 0 && tb_chance(corrupt_guard_pct))
          j.corrupt_guard = 1;
        jobs.push_back(j);
        open_cmds++;
        if (open_cmds > open_cmds_max) open_cmds_max = open_cmds;
      end
      `SMB_DT_DATA_DONE: begin
        int tag = d[`SMB_DESC_TAG];
        seen_blocks += d[`SMB_DESC_BLOCKS];
        foreach (jobs[i]) begin
          if (jobs[i].tag == tag && (jobs[i].opc == `SMB_OPC_WRITE || jobs[i].opc == `SMB_OPC_ZONE_APPEND ||
                                     jobs[i].zde) && !jobs[i].quiesce) begin
            jobs[i].dd_seen = 1;
            jobs[i].dd_status = d[`SMB_DESC_STATUS];
            if (jobs[i].wait_dd) begin
              jobs[i].wait_dd = 0;
              jobs[i].due = now + latency();
            end
          end
        end
      end
      `SMB_DT_ABORT_TAG: begin
        int tag = d[`SMB_DESC_TAG];
        if (copies.exists(tag)) copy_abort(copies[tag]);
        foreach (jobs[i]) begin
          if (jobs[i].tag != tag) continue;
          jobs[i].due = now + latency();
          jobs[i].aborted = 1;
          jobs[i].held = 0;
        end
      end
      `SMB_DT_ABORT_SQ: begin
        int sqid = d[`SMB_DESC_SQID];
        // A tag whose SQ is not known is taken to be of this SQ, so no Send is carried out late
        foreach (jobs[i]) begin
          if (jobs[i].opc != `SMB_OPC_ZONE_SEND) continue;
          if (!tag_sqid.exists(jobs[i].tag) || tag_sqid[jobs[i].tag] == sqid) jobs[i].sq_aborted = 1;
        end
      end
      `SMB_DT_QUIESCE: begin
        tb_be_job j = new();
        if (d[`SMB_DESC_CONSUMED] > seen_blocks) seen_blocks = d[`SMB_DESC_CONSUMED];
        // Drop every open tag, keeping a completion already on the bus
        jobs.delete();
        copies.delete();
        open_cmds = 0;
        j.quiesce = 1;
        j.status = `SMB_ST_SUCCESS;
        j.due = now + latency();
        jobs.push_back(j);
      end
      default: ;
    endcase
  endfunction

  function void drive_cpl(longint now);
    int pick = -1;
    if (cpl_pending) return;
    vif.cpl_valid <= 1'b0;
    if (jobs.size() == 0 || !tb_chance(cpl_valid_pct)) return;
    foreach (jobs[i]) begin
      if (jobs[i].wait_dd || jobs[i].held || jobs[i].due > now || (hold && !jobs[i].quiesce)) continue;
      if (pick < 0 || (!at_once && tb_chance(30))) pick = i;
      if (at_once) break;
    end
    if (pick < 0) return;
    cur = jobs[pick];
    jobs.delete(pick);
    if (!cur.quiesce && cur.opc == `SMB_OPC_READ && cur.status == `SMB_ST_SUCCESS) place_read(cur);
    if (!cur.quiesce && cur.opc == `SMB_OPC_ZONE_APPEND) finish_append(cur, now);
    if (!cur.quiesce && cur.opc == `SMB_OPC_ZONE_SEND) finish_send(cur);
    if (!cur.quiesce && cur.opc == `SMB_OPC_ZONE_RECV) finish_receive(cur);
    if (!cur.quiesce && cur.copy_step == 0) finish_copy_source(cur);
    if (!cur.quiesce && cur.copy_step == 1) finish_copy_dest(cur);
    if (!cur.quiesce && cur.corrupt_guard) corrupted[cur.tag] = 1;
    else if (!cur.quiesce) corrupted.delete(cur.tag);
    vif.cpl_valid <= 1'b1;
    vif.cpl_data <= cpl_word(cur);
    cpl_pending = 1;
  endfunction

  // Range descriptor: index order, before the Copy's source descriptor
  function void take_range(bit [127:0] d, longint now);
    int tag = d[`SMB_DESC_TAG];
    int index = d[`SMB_DESC_RANGE_IDX];
    bit [127:0] unused = d;
    tb_be_copy cp;
    unused[`SMB_DESC_TYPE] = '0;
    unused[`SMB_DESC_TAG] = '0;
    unused[`SMB_DESC_RANGE_IDX] = '0;
    unused[`SMB_DESC_SLBA] = '0;
    unused[`SMB_DESC_NLB] = '0;
    if (unused != '0) tb_log::error($sformatf("back end: range descriptor with bits set outside its fields: %h", d));
    if (index == 0) begin
      if (copies.exists(tag) && !copies[tag].source_seen)
        tb_log::error($sformatf("back end: tag %0d starts a new range list while %0d ranges wait for their source descriptor",
                                tag, copies[tag].ranges.size()));
      cp = new();
      cp.tag = tag;
      copies[tag] = cp;
    end else if (!copies.exists(tag) || copies[tag].source_seen) begin
      tb_log::error($sformatf("back end: range %0d of tag %0d without the ranges before it", index, tag));
      return;
    end else begin
      cp = copies[tag];
    end
    if (index != cp.ranges.size())
      tb_log::error($sformatf("back end: range %0d of tag %0d arrives after %0d ranges", index, tag, cp.ranges.size()));
    cp.ranges.push_back(d);
  endfunction

  // Copy command descriptor: the source after its ranges, the destination after a
  // successful source completion
  function void take_copy(bit [127:0] d, longint now);
    tb_be_job j = new();
    int tag = d[`SMB_DESC_TAG];
    int step = d[`SMB_DESC_COPY_STEP];
    tb_be_copy cp = copies.exists(tag) ? copies[tag] : null;
    if (step == 0) begin
      longint total = 0;
      if (cp == null || cp.source_seen) begin
        tb_log::error($sformatf("back end: Copy source descriptor of tag %0d without range descriptors", tag));
        cp = new();
        cp.tag = tag;
        copies[tag] = cp;
      end
      foreach (cp.ranges[r]) total += longint'(cp.ranges[r][`SMB_DESC_NLB]) + 1;
      if (int'(d[`SMB_DESC_COPY_NR]) + 1 != cp.ranges.size())
        tb_log::error($sformatf("back end: Copy source of tag %0d has NR %0d after %0d ranges", tag,
                                d[`SMB_DESC_COPY_NR], cp.ranges.size()));
      if (cp.ranges.size() != 0 && longint'(d[`SMB_DESC_NLB]) + 1 != total)
        tb_log::error($sformatf("back end: Copy source of tag %0d has NLB %0d, its ranges hold %0d sectors", tag,
                                d[`SMB_DESC_NLB], total));
      if (d[95:40] != '0 || d[`SMB_DESC_FUA] != 1'b0)
        tb_log::error($sformatf("back end: Copy source of tag %0d with SLBA bits or FUA set: %h", tag, d));
      cp.source_seen = 1;
      cp.source = d;
    end else begin
      if (cp == null || !cp.source_done || cp.source_status != `SMB_ST_SUCCESS || cp.dest_seen) begin
        tb_log::error($sformatf("back end: Copy destination descriptor of tag %0d without a successful source", tag));
        if (cp == null) begin
          cp = new();
          cp.tag = tag;
          copies[tag] = cp;
        end
      end
      if (copy_hook != null) copy_hook.destination(tag, d, now);
      cp.dest_seen = 1;
      cp.dest = d;
    end
    j.tag = tag;
    j.dtype = `SMB_DT_CMD;
    j.opc = `SMB_OPC_COPY;
    j.nsidx = d[`SMB_DESC_NSID];
    j.slba = step ? d[`SMB_DESC_SLBA] : 64'd0;
    j.nlb = d[`SMB_DESC_NLB];
    j.lba4k = d[`SMB_DESC_LBA4K];
    j.pitype = d[`SMB_DESC_PITYPE];
    j.meta = d[`SMB_DESC_META];
    j.tuple16 = d[`SMB_DESC_TUPLE16];
    j.pif = d[`SMB_DESC_PIF];
    j.sts = d[`SMB_DESC_STS];
    j.status = `SMB_ST_SUCCESS;
    j.due = now + latency();
    j.copy_step = step;
    j.copy = cp;

    // Apply the first fault that matches this step
    foreach (copy_faults[i]) begin
      tb_be_copy_fault f = copy_faults[i];
      if (f.step != step || f.count == 0 || (f.first_slba != '1 && f.first_slba != cp.first_slba())) continue;
      j.status = f.status;
      j.due += f.delay;
      j.held = f.never;
      if (--f.count == 0) copy_faults.delete(i);
      break;
    end
    jobs.push_back(j);
    open_cmds++;
    if (open_cmds > open_cmds_max) open_cmds_max = open_cmds;
  endfunction

  // Abort-tag of a Copy: never before its source descriptor, and at most one
  function void copy_abort(tb_be_copy cp);
    if (!cp.source_seen)
      tb_log::error($sformatf("back end: abort-tag of tag %0d before its Copy source descriptor", cp.tag));
    if (++cp.abort_tags > 1) tb_log::error($sformatf("back end: abort-tag %0d of the Copy on tag %0d", cp.abort_tags, cp.tag));
  endfunction

  // A plain command descriptor on a tag ends the Copy that held it
  function void close_copy(int tag);
    if (!copies.exists(tag)) return;
    if (!copies[tag].source_seen)
      tb_log::error($sformatf("back end: command on tag %0d while %0d Copy ranges wait for their source", tag,
                              copies[tag].ranges.size()));
    copies.delete(tag);
  endfunction

  // Read the ranges from the media into the tag's slots, sector k of the Copy at data
  // offset k x LBA size and metadata offset k x entry size
  function void finish_copy_source(tb_be_job j);
    tb_be_copy cp = j.copy;
    int sector = j.lba4k ? 4096 : 512;
    int entry = j.tuple16 ? 16 : 8;
    bit [39:0] slot = data_base + (40'(j.tag) << `SMB_SLOT_SHIFT);
    bit [39:0] mslot = meta_base + (40'(j.tag) << `SMB_MSLOT_SHIFT);
    int k = 0;
    if (j.aborted && j.status == `SMB_ST_SUCCESS) j.status = `SMB_ST_ABORT_REQUESTED;
    cp.source_done = 1;
    cp.source_status = j.status;
    if (j.status != `SMB_ST_SUCCESS) return;
    foreach (cp.ranges[r]) begin
      bit [63:0] slba = cp.ranges[r][`SMB_DESC_SLBA];
      int nlb = cp.ranges[r][`SMB_DESC_NLB];
      for (int s = 0; s <= nlb; s++, k++) begin
        // Stay inside the slots, as the checks above have already reported the excess
        if (k * sector >= (1 << `SMB_SLOT_SHIFT)) return;
        for (int l = 0; l < sector / 64; l++)
          dram_mem.write_line(64'(slot) + 64'(k * sector + l * 64), media_line(j.nsidx, slba + 64'(s), l), '1);
        if (j.meta) write_entry(64'(mslot) + 64'(k * entry), media_entry(j.nsidx, slba + 64'(s)), entry);
      end
    end
    copy_sources_done++;
  endfunction

  // Write the tag's slots to the media from SDLBA on
  function void finish_copy_dest(tb_be_job j);
    tb_be_copy cp = j.copy;
    int sector = j.lba4k ? 4096 : 512;
    int entry = j.tuple16 ? 16 : 8;
    bit [39:0] slot = data_base + (40'(j.tag) << `SMB_SLOT_SHIFT);
    bit [39:0] mslot = meta_base + (40'(j.tag) << `SMB_MSLOT_SHIFT);
    if (j.aborted && j.status == `SMB_ST_SUCCESS) j.status = `SMB_ST_ABORT_REQUESTED;
    cp.dest_done = 1;
    cp.dest_status = j.status;
    if (j.status != `SMB_ST_SUCCESS) return;
    for (int k = 0; k <= j.nlb && k * sector < (1 << `SMB_SLOT_SHIFT); k++) begin
      for (int l = 0; l < sector / 64; l++)
        set_media_line(j.nsidx, j.slba + 64'(k), l, dram_mem.read_line(64'(slot) + 64'(k * sector + l * 64)));
      if (j.meta) set_media_entry(j.nsidx, j.slba + 64'(k), read_entry(64'(mslot) + 64'(k * entry), entry));
    end
    copy_dests_done++;
  endfunction

  // Put a Read's data and tuples into the tag's slots, laid out as the descriptor says
  function void place_read(tb_be_job j);
    int sector = j.lba4k ? 4096 : 512;
    int lines_per = sector / 64;
    int entry = j.tuple16 ? 16 : 8;
    bit [39:0] slot = data_base + (40'(j.tag) << `SMB_SLOT_SHIFT);
    bit [39:0] mslot = meta_base + (40'(j.tag) << `SMB_MSLOT_SHIFT);
    for (int s = 0; s <= j.nlb; s++) begin
      bit [63:0] lba = j.slba + 64'(s);
      bit [63:0] state = tb_guard::init(j.pif);
      for (int l = 0; l < lines_per; l++) begin
        bit [511:0] line = tb_ns_line(j.nsidx, lba, l);
        dram_mem.write_line(64'(slot) + 64'(s * sector + l * 64), line, '1);
        if (j.pitype != 0) state = tb_guard_table::update_line(j.pif, state, line);
      end
      if (j.pitype != 0 && j.meta) begin
        bit [63:0] guard = tb_guard::final_guard(j.pif, state);
        bit [79:0] field = tb_pi::compose(j.pif, j.sts, ns[j.nsidx].stag, lba);
        if (j.corrupt_guard && s == j.nlb) guard = ~guard & tb_guard::mask(j.pif);
        write_entry(64'(mslot) + 64'(entry * s), tb_pi::pack(j.pif, guard, 16'h0000, field), entry);
      end
    end
    if (place_hook != null) place_hook.placed(j, mslot);
  endfunction

  function void write_entry(bit [63:0] addr, bit [127:0] value, int bytes);
    for (int b = 0; b < bytes; b++) dram_mem.write_byte(addr + 64'(b), value[8*b+:8]);
  endfunction

  function bit [127:0] read_entry(bit [63:0] addr, int bytes);
    bit [127:0] value = '0;
    for (int b = 0; b < bytes; b++) value[8*b+:8] = dram_mem.read_byte(addr + 64'(b));
    return value;
  endfunction
endclass
