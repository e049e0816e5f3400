// Host-to-device unit testbench

`timescale 1ns / 1ps
`include "smb_defs.vh"
`include "tb_crc.svh"

module tb_smb_h2d;

  localparam logic [`SMB_DADDR_W-1:0] DATA_BASE = 40'h20_0000_0000;
  localparam logic [`SMB_DADDR_W-1:0] META_BASE = 40'h30_0000_0000;
  localparam int NTAGS = 48;
  localparam int MODE_NONE = 0;
  localparam int MODE_SINGLE = 1;
  localparam int MODE_DOUBLE = 2;
  localparam int MODE_PAGE_ERR = 3;
  localparam int MODE_DRAM_ERR = 4;
  localparam int MODE_DELETE = 5;
  localparam int MODE_STOP = 6;
  localparam int MODE_META_SINGLE = 7;
  localparam int MODE_META_DOUBLE = 8;
  localparam int MODE_CHECK = 9;

  // A deletion must stop a Write within 32 cycles, seen here two cycles late
  localparam int DELETE_BOUND = 34;
  int meta_after_stop = 0;

  // Tuple faults
  localparam int FAULT_NONE = 0;
  localparam int FAULT_GUARD = 1;
  localparam int FAULT_APP = 2;
  localparam int FAULT_REF = 3;
  localparam int FAULT_ESC_APP = 4;
  localparam int FAULT_ESC_BOTH = 5;
  localparam int FAULT_APP_UNMASKED = 6;
  localparam int FAULT_ESC_REF = 7;
  localparam int FAULT_STORAGE = 8;
  localparam int FAULT_REF_STORAGE = 9;

  // One command and what the models saw of it
  class Cmd;
    int id;
    int tag;
    int qid;
    int stream;
    bit move;
    bit urgent;
    int bytes;
    int offset;
    longint unsigned pg_addr[$];
    int pg_len[$];
    int pg_off[$];
    int mode;
    int inj_page;
    longint unsigned inj_beat;
    bit inj_slverr;
    bit inj_decerr;
    int inj_left;
    int inj_sent;
    Cmd after;
    bit wait_done;
    int dram_err_left;
    int del_delay;
    bit stop_early;
    int stop_beat;
    bit stop_sent;
    bit stopped_mid;
    bit stop_walked;
    bit stop_in_unit;
    bit taken;
    longint stop_cycle;
    int stop_code;
    longint delete_cycle;
    longint walk_cycle;
    longint dd_first;
    int rsv_blocks;
    int done_cnt;
    int dd_cnt;
    int dd_blocks;
    int dd_status;
    int done_status;
    bit done_move;
    int wbeats;
    bit written[int];
    bit walked;
    bit pi;
    bit lba4k;
    int pitype;
    int pif;
    int sts;
    bit stc;
    bit tuple16;
    logic [79:0] srt = '0;
    logic [15:0] apptag = '0;
    logic [127:0] tuples[$];
    bit meta_written[int];
    int mblocks;
    bit host;
    bit meta;
    bit pract;
    logic [2:0] prchk = '0;
    logic [15:0] appmask = '0;
    longint unsigned meta_addr;
    logic [127:0] host_tuples[$];
    int fault;
    int fault_sec;
    int fault_byte;
    int fault_left;
    bit fault_once;
    logic [127:0] fault_tuple;
    longint unsigned fault_read;
    longint unsigned inj_start_lo;
    longint unsigned inj_start_hi;
    int want_status;
    bit check_fails;
    bit hold;
    int gap_page = -1;
    int gap_cycles;
    longint gap_due;
    longint last_beat_cycle = -1;
    int gap_seen = -1;
    longint unsigned bad_addr;
    int bad_left;
  endclass

  logic clk = 1'b0;
  always #1.25 clk = ~clk;
  logic rst_n;

  // Unit ports
  logic qsc_stop, qsc_clear, urgent_active;
  logic [`SMB_NQ-1:0] sq_deleting;
  logic stop_valid;
  logic [`SMB_TAG_W-1:0] stop_tag;
  logic [`SMB_STATUS_W-1:0] stop_status;
  logic h2dq_valid, h2dq_ready;
  logic [`SMB_XF_W-1:0] h2dq_xfer;
  logic walk_valid, walk_ready;
  logic [`SMB_STREAM_W-1:0] walk_stream;
  logic [`SMB_XF_W-1:0] walk_xfer;
  logic [`SMB_NSTREAM-1:0] pg_room;
  logic pg_valid;
  logic [`SMB_NSTREAM-1:0] pg_free;
  logic [`SMB_STREAM_W-1:0] pg_stream;
  logic [`SMB_PG_W-1:0] pg_data;
  logic [`SMB_NSTREAM-1:0] rewalk_valid;
  logic [`SMB_REWALK_W-1:0] rewalk_offset;
  logic [`SMB_NSTREAM-1:0] rewalk_done;
  logic ar_valid, ar_ready;
  logic [`SMB_MID_W-1:0] ar_id;
  logic [`SMB_HADDR_W-1:0] ar_addr;
  logic [`SMB_LEN_W-1:0] ar_len;
  logic r_valid;
  logic [`SMB_MID_W-1:0] r_id;
  logic [`SMB_DATA_W-1:0] r_data;
  logic r_last;
  logic [1:0] r_resp;
  logic r_poison;
  logic [`SMB_DID_W-1:0] m_dram_awid;
  logic [`SMB_DADDR_W-1:0] m_dram_awaddr;
  logic [`SMB_LEN_W-1:0] m_dram_awlen;
  logic [2:0] m_dram_awsize;
  logic [1:0] m_dram_awburst;
  logic m_dram_awvalid, m_dram_awready;
  logic [`SMB_DATA_W-1:0] m_dram_wdata;
  logic [`SMB_STRB_W-1:0] m_dram_wstrb;
  logic m_dram_wlast, m_dram_wvalid, m_dram_wready;
  logic [`SMB_DID_W-1:0] m_dram_bid;
  logic [1:0] m_dram_bresp;
  logic m_dram_bvalid;
  logic crd_rsv_valid, crd_rsv_ready;
  logic [`SMB_BLK_W-1:0] crd_rsv_blocks;
  logic crd_use_valid, crd_free_valid;
  logic [`SMB_BLK_W-1:0] crd_free_blocks;
  logic dd_valid, dd_ready;
  logic [`SMB_TAG_W-1:0] dd_tag;
  logic [`SMB_BLK_W-1:0] dd_blocks;
  logic [`SMB_STATUS_W-1:0] dd_status;
  logic done_valid;
  logic [`SMB_TAG_W-1:0] done_tag;
  logic [`SMB_STATUS_W-1:0] done_status;
  logic done_move;
  logic ev_valid;
  logic [`SMB_EV_W-1:0] ev_data;
  logic idle;

  smb_h2d dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .qsc_stop       (qsc_stop),
      .qsc_clear      (qsc_clear),
      .data_base      (DATA_BASE),
      .meta_base      (META_BASE),
      .urgent_active  (urgent_active),
      .sq_deleting    (sq_deleting),
      .stop_valid     (stop_valid),
      .stop_tag       (stop_tag),
      .stop_status    (stop_status),
      .h2dq_valid     (h2dq_valid && !qsc_stop),
      .h2dq_ready     (h2dq_ready),
      .h2dq_xfer      (h2dq_xfer),
      .walk_valid     (walk_valid),
      .walk_ready     ({`SMB_NSTREAM{walk_ready}}),
      .walk_stream    (walk_stream),
      .walk_xfer      (walk_xfer),
      .pg_room        (pg_room),
      .pg_valid       (pg_valid),
      .pg_ready       (pg_free),
      .pg_stream      (pg_stream),
      .pg_data        (pg_data),
      .rewalk_valid   (rewalk_valid),
      .rewalk_offset  (rewalk_offset),
      .rewalk_done    (rewalk_done),
      .ar_valid       (ar_valid),
      .ar_ready       (ar_ready),
      .ar_id          (ar_id),
      .ar_addr        (ar_addr),
      .ar_len         (ar_len),
      .r_valid        (r_valid),
      .r_id           (r_id),
      .r_data         (r_data),
      .r_last         (r_last),
      .r_resp         (r_resp),
      .r_poison       (r_poison),
      .m_dram_awid    (m_dram_awid),
      .m_dram_awaddr  (m_dram_awaddr),
      .m_dram_awlen   (m_dram_awlen),
      .m_dram_awsize  (m_dram_awsize),
      .m_dram_awburst (m_dram_awburst),
      .m_dram_awvalid (m_dram_awvalid),
      .m_dram_awready (m_dram_awready),
      .m_dram_wdata   (m_dram_wdata),
      .m_dram_wstrb   (m_dram_wstrb),
      .m_dram_wlast   (m_dram_wlast),
      .m_dram_wvalid  (m_dram_wvalid),
      .m_dram_wready  (m_dram_wready),
      .m_dram_bid     (m_dram_bid),
      .m_dram_bresp   (m_dram_bresp),
      .m_dram_bvalid  (m_dram_bvalid),
      .crd_rsv_valid  (crd_rsv_valid),
      .crd_rsv_ready  (crd_rsv_ready),
      .crd_rsv_blocks (crd_rsv_blocks),
      .crd_use_valid  (crd_use_valid),
      .crd_free_valid (crd_free_valid),
      .crd_free_blocks(crd_free_blocks),
      .dd_valid       (dd_valid),
      .dd_ready       (dd_ready),
      .dd_tag         (dd_tag),
      .dd_blocks      (dd_blocks),
      .dd_status      (dd_status),
      .done_valid     (done_valid),
      .done_tag       (done_tag),
      .done_status    (done_status),
      .done_move      (done_move),
      .ev_valid       (ev_valid),
      .ev_data        (ev_data),
      .idle           (idle)
  );

  // Knobs of the current phase
  int lat_min = 20;
  int lat_max = 400;
  int ar_ready_pct = 80;
  int aw_ready_pct = 80;
  int w_ready_pct = 80;
  int b_lat_max = 40;
  int rsv_ready_pct = 80;
  int walk_ready_pct = 70;
  int pg_pct = 60;
  int dd_ready_pct = 70;
  int feed_pct = 50;
  bit in_order_host = 0;
  bit move_dword = 0;
  int sgl_pages = 0;
  bit hold_drain = 0;

  // Scoreboard state
  Cmd cmds[$];
  Cmd by_tag[int];
  Cmd by_frame[longint unsigned];
  Cmd feed_q[$];
  int free_tags[$];
  int errors = 0;
  int case_errors = 0;
  longint unsigned cycle = 0;
  longint unsigned frame_next = 64'h0000_0012_3450_0;
  int ev_rollback = 0;
  int ev_fail = 0;
  int ev_dram = 0;
  int ev_pi_rollback = 0;
  int ev_pi_fail = 0;
  int stops_mid = 0;
  int stops_behind = 0;
  int stops_stray = 0;
  int stray_pct = 0;
  longint aw_seen_cycle = 0;
  Cmd drain_held = null;
  bit aw_waiting = 0;
  longint unsigned crd_use_total = 0;
  longint unsigned dram_beats_counted = 0;

  // Host model state
  typedef struct {
    longint unsigned addr;
    int beats;
    int bad_beat;
    bit slverr;
    bit decerr;
    longint unsigned start;
    longint unsigned due;
  } read_t;
  read_t host_q[32][$];
  int host_cur = -1;
  int host_beat = 0;

  // Walker model state
  Cmd walk_cmd[`SMB_NSTREAM];
  Cmd meta_by_frame[longint unsigned];
  int walk_next[`SMB_NSTREAM];
  bit walk_busy[`SMB_NSTREAM];
  int walk_skip[`SMB_NSTREAM];
  int rewalk_wait[`SMB_NSTREAM];
  bit rewalk_taken[`SMB_NSTREAM];
  int rewalks = 0;

  // DRAM model state
  typedef struct {
    longint unsigned addr;
    int beats;
    bit meta;
  } aw_t;
  typedef struct {
    longint unsigned due;
    bit err;
  } b_t;
  aw_t aw_q[$];
  int w_beat = 0;
  bit w_err_pending = 0;
  b_t b_q[$];
  logic [3:0] b_id_q[$];
  int rsv_q[$];
  int free_q[$];

  function automatic logic [7:0] host_byte(longint unsigned a);
    logic [63:0] x;
    x = a;
    return (x[7:0] ^ (x[15:8] * 8'd3) ^ (x[23:16] * 8'd5) ^ (x[31:24] * 8'd7) ^
            (x[39:32] * 8'd11)) + 8'h35;
  endfunction

  function automatic logic [511:0] host_beat_data(longint unsigned base);
    logic [511:0] d;
    for (int j = 0; j < 64; j++) d[j*8+:8] = host_byte(base + j);
    return d;
  endfunction

  // Host memory beat, with the tuples of metadata buffers and a faulty tuple while it lasts
  // A once-only fault is spent by the first read of the entries of its page, which starts at
  // that page's first entry, and not by a neighbouring page's read of the same line.
  function automatic logic [511:0] host_read_beat(longint unsigned base, longint unsigned start);
    logic [511:0] d = host_beat_data(base);
    Cmd c;
    bit faulty;
    // Flip a data byte for as many reads as the command's data fault lasts
    if (by_frame.exists(base >> 12)) begin
      c = by_frame[base>>12];
      if ((c.bad_left > 0) && (c.bad_addr >= base) && (c.bad_addr < base + 64)) begin
        d[(c.bad_addr-base)*8+:8] = ~d[(c.bad_addr-base)*8+:8];
        c.bad_left--;
      end
    end
    if (!meta_by_frame.exists(base >> 12)) return d;
    c = meta_by_frame[base>>12];
    faulty = (c.fault_left > 0) && (start >= c.fault_read) &&
        (start <= c.meta_addr + entry_size(c) * c.fault_sec + c.fault_byte) &&
        (c.meta_addr + entry_size(c) * c.fault_sec + c.fault_byte >= base) &&
        (c.meta_addr + entry_size(c) * c.fault_sec + c.fault_byte < base + 64);
    for (int j = 0; j < 64; j++) begin
      longint unsigned a = base + j;
      if ((a >= c.meta_addr) && (a < c.meta_addr + entry_size(c) * c.host_tuples.size())) begin
        int sec = int'((a - c.meta_addr) / entry_size(c));
        int byte_idx = int'((a - c.meta_addr) % entry_size(c));
        logic [127:0] t = (faulty && (sec == c.fault_sec)) ? c.fault_tuple : c.host_tuples[sec];
        if ((sec == c.fault_sec) && !c.fault_once) t = c.fault_tuple;
        d[j*8+:8] = t[byte_idx*8+:8];
      end
    end
    if (faulty) c.fault_left--;
    return d;
  endfunction

  // Expected slot beat, from the command's own page list
  function automatic logic [511:0] expect_beat(Cmd c, int off);
    logic [511:0] d;
    int p = 0;
    d = '0;
    for (int j = 0; j < 64; j++) begin
      while ((p < c.pg_off.size()) && (off + j >= c.pg_off[p] + c.pg_len[p])) p++;
      if ((p < c.pg_off.size()) && (off + j >= c.pg_off[p]))
        d[j*8+:8] = host_byte(c.pg_addr[p] + (off + j - c.pg_off[p]));
    end
    return d;
  endfunction

  // Host byte behind a command byte
  function automatic logic [7:0] cmd_byte(Cmd c, int x, ref int p);
    while ((p < c.pg_off.size() - 1) && (x >= c.pg_off[p] + c.pg_len[p])) p++;
    return host_byte(c.pg_addr[p] + (x - c.pg_off[p]));
  endfunction

  // Metadata entry size in bytes
  function automatic int entry_size(Cmd c);
    return c.tuple16 ? 16 : 8;
  endfunction

  // Width of the storage and reference field of a format
  function automatic int field_width(int pif);
    case (pif)
      0: return 32;
      1: return 80;
      default: return 48;
    endcase
  endfunction

  // Reference tag bits of the field: the low width minus STS bits
  function automatic logic [79:0] ref_mask_of(Cmd c);
    logic [79:0] m = '0;
    for (int i = 0; i < field_width(c.pif) - c.sts; i++) m[i] = 1'b1;
    return m;
  endfunction

  // Storage tag bits of the field: the upper STS bits
  function automatic logic [79:0] st_mask_of(Cmd c);
    logic [79:0] m = '0;
    for (int i = field_width(c.pif) - c.sts; i < field_width(c.pif); i++) m[i] = 1'b1;
    return m;
  endfunction

  // Expected field of a sector: reference tag plus the index within its width, storage kept
  function automatic logic [79:0] sector_field(Cmd c, int sec);
    logic [79:0] m = ref_mask_of(c);
    if (c.pitype == 3) return c.srt;
    return (c.srt & ~m) | ((c.srt + 80'(sec)) & m);
  endfunction

  // Tuple bytes: guard, application tag, field, each big endian, byte k at bits 8k
  function automatic logic [127:0] pack_tuple(Cmd c, logic [63:0] g, logic [15:0] a, logic [79:0] f);
    logic [127:0] t = '0;
    int gb = tb_guard::width(c.pif) / 8;
    int fb = field_width(c.pif) / 8;
    for (int k = 0; k < gb; k++) t[8*k+:8] = g[8*(gb-1-k)+:8];
    t[8*gb+:8] = a[15:8];
    t[8*(gb+1)+:8] = a[7:0];
    for (int k = 0; k < fb; k++) t[8*(gb+2+k)+:8] = f[8*(fb-1-k)+:8];
    return t;
  endfunction

  function automatic void unpack_tuple(Cmd c, logic [127:0] t, output logic [63:0] g,
                                       output logic [15:0] a, output logic [79:0] f);
    int gb = tb_guard::width(c.pif) / 8;
    int fb = field_width(c.pif) / 8;
    g = '0;
    f = '0;
    for (int k = 0; k < gb; k++) g[8*(gb-1-k)+:8] = t[8*k+:8];
    a = {t[8*gb+:8], t[8*(gb+1)+:8]};
    for (int k = 0; k < fb; k++) f[8*(fb-1-k)+:8] = t[8*(gb+2+k)+:8];
  endfunction

  // Outcome of checking one host tuple, by the rules of the specification
  function automatic int check_tuple(Cmd c, int sec, logic [127:0] t, logic [63:0] guard);
    logic [63:0] g;
    logic [15:0] a;
    logic [79:0] f;
    logic [79:0] want = sector_field(c, sec);
    logic [79:0] rm = ref_mask_of(c);
    logic [79:0] sm = st_mask_of(c);
    bit escape;
    if (c.pitype == 0) return `SMB_ST_SUCCESS;
    unpack_tuple(c, t, g, a, f);
    escape = (c.pitype == 3) ? ((a == 16'hFFFF) && (f == (rm | sm))) : (a == 16'hFFFF);
    if (escape) return `SMB_ST_SUCCESS;
    if (c.prchk[`SMB_PRCHK_GUARD] && (g != guard)) return `SMB_ST_GUARD_ERROR;
    if (c.prchk[`SMB_PRCHK_APP] && (((a ^ c.apptag) & c.appmask) != 16'h0000))
      return `SMB_ST_APPTAG_ERROR;
    if (c.prchk[`SMB_PRCHK_REF] && (c.pitype != 3) && (((f ^ want) & rm) != '0))
      return `SMB_ST_REFTAG_ERROR;
    if (c.stc && (c.sts != 0) && (((f ^ want) & sm) != '0)) return `SMB_ST_STORTAG_ERROR;
    return `SMB_ST_SUCCESS;
  endfunction

  // Guard of one sector in the command's format, from the bit-serial reference
  function automatic logic [63:0] sector_crc(Cmd c, int i);
    int size = c.lba4k ? 4096 : 512;
    int p = 0;
    bit [63:0] state = tb_guard::init(c.pif);
    for (int j = 0; j < size; j++)
      state = tb_guard::update(c.pif, state, cmd_byte(c, c.offset + i * size + j, p));
    return tb_guard::final_guard(c.pif, state);
  endfunction

  // Host tuples of a command with host metadata, one of them faulty as asked
  function automatic void make_host_tuples(Cmd c, int fault, bit once, int sec = -1);
    int sectors = c.bytes / (c.lba4k ? 4096 : 512);
    int gb = tb_guard::width(c.pif) / 8;
    int fw = field_width(c.pif);
    logic [63:0] g;
    logic [15:0] a;
    logic [79:0] f;
    c.host_tuples.delete();
    for (int i = 0; i < sectors; i++) begin
      logic [127:0] t = pack_tuple(c, sector_crc(c, i), c.apptag, sector_field(c, i));
      // Plain metadata carries any bytes
      if (c.pitype == 0) t = {$urandom, $urandom, $urandom, $urandom};
      if (!c.tuple16) t[127:64] = '0;
      c.host_tuples.push_back(t);
    end
    // A fault of several bytes may straddle two beats, so it stays for every read
    if ((fault == FAULT_ESC_APP) || (fault == FAULT_ESC_BOTH) || (fault == FAULT_ESC_REF) ||
        (fault == FAULT_APP_UNMASKED) || (fault == FAULT_REF_STORAGE))
      once = 0;
    c.fault = fault;
    c.fault_once = once;
    c.fault_sec = -1;
    c.fault_left = 0;
    c.want_status = `SMB_ST_SUCCESS;
    c.check_fails = 0;
    if (fault == FAULT_NONE) return;
    c.fault_sec = (sec >= 0) ? sec : $urandom_range(0, sectors - 1);
    g = sector_crc(c, c.fault_sec);
    a = c.apptag;
    f = sector_field(c, c.fault_sec);
    c.fault_byte = 0;
    case (fault)
      FAULT_GUARD: g[8*gb-8] = ~g[8*gb-8];
      FAULT_APP: begin
        int bit_idx = $urandom_range(0, 15);
        if (c.appmask != 16'h0000) while (!c.appmask[bit_idx]) bit_idx = $urandom_range(0, 15);
        a[bit_idx]   = ~a[bit_idx];
        c.fault_byte = (bit_idx >= 8) ? gb : gb + 1;
      end
      FAULT_REF: begin
        f[0] = ~f[0];
        c.fault_byte = gb + 1 + fw / 8;
      end
      FAULT_STORAGE: begin
        // Lowest storage tag bit, or the reference tag when there is no storage tag
        int b = (c.sts != 0) ? fw - c.sts : 0;
        f[b] = ~f[b];
        c.fault_byte = gb + 1 + fw / 8 - b / 8;
      end
      FAULT_REF_STORAGE: begin
        f[0] = ~f[0];
        f[fw-1] = ~f[fw-1];
      end
      FAULT_ESC_APP: begin
        a = 16'hFFFF;
        g[8*gb-8] = ~g[8*gb-8];
      end
      FAULT_ESC_BOTH: begin
        a = 16'hFFFF;
        f = ref_mask_of(c) | st_mask_of(c);
        g[8*gb-8] = ~g[8*gb-8];
      end
      FAULT_APP_UNMASKED: begin
        a ^= ~c.appmask;
        c.fault_byte = gb;
      end
      default: begin
        f = ref_mask_of(c) | st_mask_of(c);
        g[8*gb-8] = ~g[8*gb-8];
      end
    endcase
    c.fault_tuple = pack_tuple(c, g, a, f);
    c.fault_left  = once ? 1 : 1000;
    c.want_status = check_tuple(c, c.fault_sec, c.fault_tuple, sector_crc(c, c.fault_sec));
    c.check_fails = (c.want_status != `SMB_ST_SUCCESS);
  endfunction

  // Expected tuples: generated in the command's format, or the host's as they were read
  function automatic void make_tuples(Cmd c);
    int size = c.lba4k ? 4096 : 512;
    c.tuples.delete();
    for (int i = 0; i < c.bytes / size; i++) begin
      logic [63:0] crc = sector_crc(c, i);
      if (c.host) begin
        logic [127:0] t = c.host_tuples[i];
        if (i == c.fault_sec) begin
          int outcome = check_tuple(c, i, c.fault_tuple, crc);
          t = ((outcome != `SMB_ST_SUCCESS) && c.fault_once) ? c.host_tuples[i] : c.fault_tuple;
        end
        c.tuples.push_back(t);
        continue;
      end
      c.tuples.push_back(pack_tuple(c, crc, c.apptag, sector_field(c, i)));
    end
  endfunction

  // Entry l of a metadata block, zero above its size
  function automatic logic [127:0] entry_of(logic [511:0] block, int l, int es);
    logic [127:0] t = '0;
    for (int k = 0; k < es; k++) t[8*k+:8] = block[8*(l*es+k)+:8];
    return t;
  endfunction

  // Slot blocks that a command touches
  function automatic int blocks_of(Cmd c);
    return (c.offset % 64 + c.bytes + 63) / 64;
  endfunction

  function automatic int meta_blocks_of(Cmd c);
    int sectors = c.bytes / (c.lba4k ? 4096 : 512);
    return (c.pi || c.host) ? (sectors * entry_size(c) + 63) / 64 : 0;
  endfunction

  // Offset where the data of a command that fails for good stops
  // Nothing of the failing page is written, except that on a protected namespace with
  // host tuples a sector cut by the page start commits by itself once the page ends more
  // than 4 KiB past the sector's first byte. A failing sector stops the data at its first
  // byte, however many page requests it spans.
  function automatic int stop_offset(Cmd c);
    int size = c.lba4k ? 4096 : 512;
    int cut = c.pg_off[c.inj_page];
    int cut_end = (cut + size - 1) / size * size;
    if (!c.host || (c.pitype == 0) || c.pract || c.move) return cut;
    if ((c.mode == MODE_CHECK) && (c.fault_sec >= 0) && (c.fault_sec * size < cut))
      return c.fault_sec * size;
    if ((cut_end != cut) && (cut + c.pg_len[c.inj_page] - (cut_end - size) > 4096)) return cut_end;
    return cut;
  endfunction

  // Whether a page of the command fails twice and ends it
  function automatic bit page_failed(Cmd c);
    return (c.mode == MODE_DOUBLE) || (c.mode == MODE_PAGE_ERR) || (c.mode == MODE_META_DOUBLE) ||
        ((c.mode == MODE_CHECK) && c.check_fails && !c.fault_once);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("[%0t] %s", $time, msg);
  endfunction

  function automatic longint unsigned new_frame();
    frame_next = frame_next + 1 + $urandom_range(0, 3);
    return frame_next << 12;
  endfunction

  // Append one host page to a command
  function automatic void add_page(Cmd c, longint unsigned a, int len, int off);
    c.pg_addr.push_back(a);
    c.pg_len.push_back(len);
    c.pg_off.push_back(off);
    by_frame[a>>12] = c;
  endfunction

  // Whether a deletion command of the phase already has this SQ
  function automatic bit deleted_sq_used(int qid);
    foreach (cmds[i]) if ((cmds[i].mode == MODE_DELETE) && (cmds[i].qid == qid)) return 1;
    return 0;
  endfunction

  // Build a command and its host pages
  function automatic Cmd make_cmd(int bytes, bit aligned, int mode, bit move, bit urgent);
    Cmd c = new;
    longint unsigned a;
    int left;
    int off;
    c.id = cmds.size();
    c.bytes = bytes;
    c.move = move;
    c.urgent = urgent;
    c.offset = !move ? 0 : move_dword ? 4 * $urandom_range(0, 16383) : 64 * $urandom_range(0, 1023);
    c.qid = (mode == MODE_DELETE) ? 100 + $urandom_range(0, 20) : $urandom_range(1, 64);

    // Give each deleted SQ to one command of the phase, because the end of that command
    // clears the deletion
    if (mode == MODE_DELETE)
      while (deleted_sq_used(c.qid)) c.qid = (c.qid == 120) ? 100 : c.qid + 1;
    c.mode = mode;
    a = new_frame() + (aligned ? 0 : 4 * $urandom_range(0, 1023));
    left = bytes;
    off = c.offset;
    if (bytes == 0) begin
      c.pg_addr.push_back(a);
      c.pg_len.push_back(0);
      c.pg_off.push_back(off);
    end
    if (sgl_pages != 0) begin
      int piece = (sgl_pages == 2) ? 24 : 4096;
      int l0 = $urandom_range(1, piece);
      a = new_frame() + $urandom_range(0, 4096 - l0);
    end
    while (left > 0) begin
      int len = 4096 - int'(a % 4096);
      if (sgl_pages != 0) begin
        int piece = (sgl_pages == 2) ? 24 : 4096;
        len = $urandom_range(1, piece);
        if ($urandom_range(0, 3) == 0) len = $urandom_range(1, 3);
        if (len > 4096 - int'(a % 4096)) len = 4096 - int'(a % 4096);
      end
      if (len > left) len = left;
      add_page(c, a, len, off);
      left -= len;
      off += len;
      a = new_frame();
      if (sgl_pages != 0) a = a + $urandom_range(0, (sgl_pages == 2) ? 4000 : 2048);
    end
    c.inj_page = $urandom_range(0, c.pg_addr.size() - 1);
    if ((mode == MODE_SINGLE) || (mode == MODE_DOUBLE)) begin
      longint unsigned first = c.pg_addr[c.inj_page] & ~64'd63;
      longint unsigned last = (c.pg_addr[c.inj_page] + c.pg_len[c.inj_page] - 1) & ~64'd63;
      int nb = int'((last - first) / 64) + 1;
      c.inj_beat   = ($urandom_range(0, 2) == 0) ? last : first + 64 * $urandom_range(0, nb - 1);
      c.inj_slverr = $urandom_range(0, 1);
      c.inj_left   = (mode == MODE_DOUBLE) ? 2 : 1;
      c.inj_sent   = c.inj_left;
    end
    c.inj_decerr = c.inj_slverr && ($urandom_range(0, 1) == 0);
    c.inj_start_lo = 0;
    c.inj_start_hi = '1;
    c.fault_sec = -1;
    c.dram_err_left = (mode == MODE_DRAM_ERR) ? 1 : 0;
    c.del_delay = $urandom_range(50, 3000);
    c.stop_cycle = -1;
    c.delete_cycle = -1;
    c.stop_code = `SMB_ST_ABORT_REQUESTED;
    c.walk_cycle = -1;
    c.dd_first = -1;
    cmds.push_back(c);
    return c;
  endfunction

  function automatic logic [`SMB_XF_W-1:0] xfer_of(Cmd c);
    logic [`SMB_XF_W-1:0] x;
    x = '0;
    x[`SMB_XF_TAG] = c.tag;
    x[`SMB_XF_QID] = c.qid;
    x[`SMB_XF_MOVE] = c.move;
    x[`SMB_XF_URGENT] = c.urgent;
    x[`SMB_XF_BYTES] = c.bytes;
    x[`SMB_XF_OFFSET] = c.offset;
    x[`SMB_XF_PRP1] = c.pg_addr[0];
    x[`SMB_XF_PRACT] = c.host ? c.pract : c.pi;
    x[`SMB_XF_META] = c.pi || c.meta;
    x[`SMB_XF_TUPLE16] = c.tuple16;
    x[`SMB_XF_PIF] = c.pif;
    x[`SMB_XF_STS] = c.sts;
    x[`SMB_XF_STC] = c.stc;
    x[`SMB_XF_PRCHK] = c.prchk;
    x[`SMB_XF_APPMASK] = c.appmask;
    x[`SMB_XF_TOTAL] = c.offset + c.bytes;
    x[`SMB_XF_PITYPE] = c.pitype;
    x[`SMB_XF_LBA4K] = c.lba4k;
    x[`SMB_XF_SRT] = c.srt;
    x[`SMB_XF_APPTAG] = c.apptag;
    return x;
  endfunction

  // Command feed with tag allocation
  // Hold the record back in a stop, as the tag unit does
  task automatic feed_step();
    if (h2dq_valid && h2dq_ready && !qsc_stop) begin
      h2dq_valid <= 1'b0;
      feed_q[0].taken = 1;
      void'(feed_q.pop_front());
    end else if (!h2dq_valid && (feed_q.size() > 0) && ($urandom_range(0, 99) < feed_pct)) begin
      Cmd c = feed_q[0];
      // Hold a command until the stream of the one it follows is free again
      if ((c.after != null) && !(c.after.walked &&
          (dut.stream_ready[c.after.stream] || (c.after.done_cnt != 0))))
        return;
      // Hold a command until every command taken before it is done
      if (c.wait_done) foreach (cmds[i]) if (cmds[i].taken && (cmds[i].done_cnt == 0)) return;
      if (c.tag < 0) begin
        if (free_tags.size() == 0) return;
        c.tag = free_tags.pop_front();
        by_tag[c.tag] = c;
      end
      h2dq_valid <= 1'b1;
      h2dq_xfer  <= xfer_of(c);
    end
  endtask

  // Walkers: walk requests and page requests
  task automatic walker_step();
    if (walk_valid && walk_ready) begin
      Cmd c = by_tag[int'(walk_xfer[`SMB_XF_TAG])];
      if (walk_busy[walk_stream]) fail("walk on a stream whose walker is busy");
      if (urgent_active && !c.urgent && (walk_stream == `SMB_STREAM_URGENT))
        fail("normal command on the urgent stream");
      if (walk_xfer != xfer_of(c)) fail("walk record differs from the queued record");
      c.stream = walk_stream;
      c.walked = 1;
      c.walk_cycle = cycle;
      walk_cmd[walk_stream] = c;
      walk_next[walk_stream] = c.host ? -1 : 0;
      walk_skip[walk_stream] = 0;
      walk_busy[walk_stream] = 1;
      if (!c.move) begin
        int expect_blocks = (c.bytes + 63) / 64 + meta_blocks_of(c);
        if (rsv_q.size() == 0) fail("walk without a credit reservation");
        else begin
          c.rsv_blocks = rsv_q.pop_front();
          if (c.rsv_blocks != expect_blocks)
            fail($sformatf(
                 "tag %0d reserved %0d blocks, expected %0d", c.tag, c.rsv_blocks, expect_blocks));
        end
      end
    end
    walk_ready <= ($urandom_range(0, 99) < walk_ready_pct);

    // Restart a walk where the stream asks, after a random delay, as the walker does
    // once nothing of the old walk is left in it
    rewalk_done <= '0;
    for (int s = 0; s < `SMB_NSTREAM; s++) begin
      if (!rewalk_valid[s]) begin
        rewalk_taken[s] = 0;
        rewalk_wait[s]  = -1;
      end else if (!rewalk_taken[s]) begin
        if (rewalk_wait[s] < 0) rewalk_wait[s] = $urandom_range(1, 12);
        else if (rewalk_wait[s] > 0) rewalk_wait[s]--;
        else begin
          Cmd c = walk_cmd[s];
          int off = int'(rewalk_offset[s*`SMB_BYTES_W+:`SMB_BYTES_W]);
          int p = 0;
          while ((p < c.pg_off.size() - 1) && (off >= c.pg_off[p] - c.offset + c.pg_len[p])) p++;
          walk_next[s] = p;
          walk_skip[s] = off - (c.pg_off[p] - c.offset);
          walk_busy[s] = 1;
          rewalk_taken[s] = 1;
          rewalks++;
          rewalk_done[s] <= 1'b1;
          if (c.move) fail($sformatf("tag %0d: restart of a move", c.tag));
          if ((walk_skip[s] < 0) || (walk_skip[s] >= c.pg_len[p]))
            fail($sformatf("tag %0d: restart at offset %0d outside the pages", c.tag, off));
        end
      end
    end

    if (pg_valid) begin
      if (!pg_free[pg_stream]) fail("page request refused");
    end
    pg_valid <= 1'b0;
    if ($urandom_range(0, 99) < pg_pct) begin
      int start = $urandom_range(0, `SMB_NSTREAM - 1);
      for (int i = 0; i < `SMB_NSTREAM; i++) begin
        int s = (start + i) % `SMB_NSTREAM;
        bit sent_now = pg_valid && (pg_stream == s);
        if (walk_busy[s] && pg_room[s] && !sent_now && !walk_cmd[s].hold && !rewalk_valid[s]) begin
          Cmd c = walk_cmd[s];
          int p = walk_next[s];
          logic [`SMB_PG_W-1:0] d;
          d = '0;
          if (p < 0) begin
            // Metadata buffer ahead of the data pages
            d[`SMB_PG_ADDR] = c.meta_addr;
            d[`SMB_PG_LEN]  = entry_size(c) * c.host_tuples.size();
            d[`SMB_PG_META] = 1'b1;
          end else begin
            d[`SMB_PG_ADDR] = c.pg_addr[p] + walk_skip[s];
            d[`SMB_PG_LEN] = c.pg_len[p] - walk_skip[s];
            d[`SMB_PG_OFFSET] = c.pg_off[p] + walk_skip[s];
            d[`SMB_PG_LAST] = (p == c.pg_addr.size() - 1);
            walk_skip[s] = 0;
          end
          if ((c.mode == MODE_PAGE_ERR) && (p == c.inj_page)) begin
            d[`SMB_PG_ERR] = 1'b1;
            d[`SMB_PG_STATUS] = `SMB_ST_PRP_OFFSET;
            d[`SMB_PG_LAST] = 1'b1;
          end
          pg_valid  <= 1'b1;
          pg_stream <= s;
          pg_data   <= d;
          walk_next[s] = p + 1;
          if (d[`SMB_PG_LAST]) walk_busy[s] = 0;
          break;
        end
      end
    end
  endtask

  // Place the first beat of the page after a gap page a set number of cycles after the
  // last beat of the gap page, and measure where the first poisoned beat lands
  function automatic void note_gap_beat(Cmd c, longint unsigned base, bit bad, int id);
    longint unsigned next_addr;
    if (c.gap_page < 0) return;
    if (base == ((c.pg_addr[c.gap_page] + c.pg_len[c.gap_page] - 1) & ~64'd63)) begin
      c.last_beat_cycle = cycle;
      c.gap_due = cycle + c.gap_cycles;
      next_addr = c.pg_addr[c.gap_page+1];
      for (int i = 0; i < host_q[id].size(); i++)
      if ((host_q[id][i].addr >= next_addr) && (host_q[id][i].addr < next_addr + c.pg_len[c.gap_page+1]) &&
          (host_q[id][i].due < c.gap_due))
        host_q[id][i].due = c.gap_due;
    end
    if (bad && (c.gap_seen < 0) && (c.last_beat_cycle >= 0))
      c.gap_seen = int'(cycle - c.last_beat_cycle);
  endfunction

  // Host memory: reads in order per ID, any order across IDs
  task automatic host_step();
    if (ar_valid && ar_ready) begin
      read_t rd;
      longint unsigned first = ar_addr & ~64'd63;
      Cmd c;
      rd.addr = ar_addr;
      rd.start = ar_addr;
      rd.beats = ar_len + 1;
      rd.bad_beat = -1;
      rd.slverr = 0;
      rd.decerr = 0;
      rd.due = cycle + $urandom_range(lat_min, lat_max);
      if (host_q[ar_id].size() > 0 && host_q[ar_id][$].due > rd.due) rd.due = host_q[ar_id][$].due;
      if (((ar_addr & 64'hfff) + 64 * ar_len) >= 4096 + 64) fail("read crosses a host page");
      if (by_frame.exists(ar_addr >> 12)) begin
        c = by_frame[ar_addr>>12];
        if (c.stream + 8 != ar_id) fail("read on the wrong stream ID");
        // A metadata fault hits only a read of its own page's entries, not a neighbour's read
        // of the same line
        if ((c.inj_left > 0) && (c.inj_beat >= first) && (c.inj_beat < first + 64 * rd.beats) &&
            (ar_addr >= c.inj_start_lo) && (ar_addr < c.inj_start_hi)) begin
          rd.bad_beat = int'((c.inj_beat - first) / 64);
          rd.slverr   = c.inj_slverr;
          rd.decerr   = c.inj_decerr;
          c.inj_left--;
        end
        // Hold back the read of the page after a gap page until its gap has passed
        if ((c.gap_page >= 0) && (c.gap_page + 1 < c.pg_addr.size()) &&
            (ar_addr >= c.pg_addr[c.gap_page+1]) &&
            (ar_addr < c.pg_addr[c.gap_page+1] + c.pg_len[c.gap_page+1]) && (c.gap_due > rd.due))
          rd.due = c.gap_due;
      end else fail($sformatf("read of unknown host address %h", ar_addr));
      host_q[ar_id].push_back(rd);
    end
    ar_ready <= ($urandom_range(0, 99) < ar_ready_pct);

    r_valid  <= 1'b0;
    if (host_cur < 0) begin
      longint unsigned best = 0;
      int pick = -1;
      int start = $urandom_range(0, 31);
      for (int i = 0; i < 32; i++) begin
        int id = in_order_host ? i : (start + i) % 32;
        if ((host_q[id].size() > 0) && (host_q[id][0].due <= cycle)) begin
          if ((pick < 0) || (in_order_host && host_q[id][0].due < best)) begin
            pick = id;
            best = host_q[id][0].due;
          end
        end
      end
      host_cur  = pick;
      host_beat = 0;
    end
    if (host_cur >= 0) begin
      read_t rd = host_q[host_cur][0];
      longint unsigned base = (rd.addr & ~64'd63) + 64 * host_beat;
      bit bad = (rd.bad_beat == host_beat) || (rd.slverr && rd.bad_beat >= 0 && host_beat > rd.bad_beat);
      r_valid <= 1'b1;
      r_id <= host_cur;
      r_data <= bad ? ~host_read_beat(base, rd.start) : host_read_beat(base, rd.start);
      r_last <= (host_beat == rd.beats - 1);
      if (by_frame.exists(base >> 12)) note_gap_beat(by_frame[base>>12], base, bad, host_cur);
      r_poison <= bad && !rd.slverr;
      r_resp <= !(bad && rd.slverr) ? `SMB_RESP_OKAY : rd.decerr ? `SMB_RESP_DECERR :
          `SMB_RESP_SLVERR;
      host_beat++;
      if (host_beat == rd.beats) begin
        void'(host_q[host_cur].pop_front());
        host_cur = -1;
      end else if (!in_order_host && ($urandom_range(0, 3) == 0)) begin
        host_q[host_cur][0].addr = rd.addr;
        host_q[host_cur][0].bad_beat = rd.bad_beat - host_beat;
        host_q[host_cur][0].beats = rd.beats - host_beat;
        host_q[host_cur][0].addr = (rd.addr & ~64'd63) + 64 * host_beat;
        host_cur = -1;
      end
    end
  endtask

  // Buffer DRAM: check every beat against the command it belongs to
  task automatic dram_step();
    // Note when each AW is first presented
    if (m_dram_awvalid && !aw_waiting) aw_seen_cycle = cycle;
    aw_waiting = m_dram_awvalid && !m_dram_awready;
    if (m_dram_awvalid && m_dram_awready) begin
      aw_t aw;
      aw.addr  = m_dram_awaddr;
      aw.beats = m_dram_awlen + 1;
      aw.meta  = (m_dram_awid == `SMB_DID_META_WRITE);
      if ((m_dram_awaddr & 64'hfff) + 64 * aw.beats > 4096) fail("DRAM burst crosses 4 KiB");
      if (!aw.meta && (m_dram_awaddr >= DATA_BASE) && by_tag.exists(
              (m_dram_awaddr - DATA_BASE) >> 17
          )) begin
        Cmd c = by_tag[(m_dram_awaddr-DATA_BASE)>>17];
        int off = int'((m_dram_awaddr - DATA_BASE) & 64'h1ffff);
        if (page_failed(c) && (off + 64 * aw.beats > stop_offset(c)))
          fail($sformatf("tag %0d burst over a failed page at offset %0d", c.tag, off));
        // A burst taken in the cycle the stop lands is presented two cycles after it is driven
        if (c.stop_sent && c.stop_walked && (aw_seen_cycle > c.stop_cycle + 2))
          fail($sformatf(
               "tag %0d burst at offset %0d presented %0d cycles after its stop",
               c.tag,
               off,
               aw_seen_cycle - c.stop_cycle
               ));
      end
      // A metadata burst obeys the same stop bounds as a data burst
      if (aw.meta && (m_dram_awaddr >= META_BASE) && by_tag.exists(
              (m_dram_awaddr - META_BASE) >> 12
          )) begin
        Cmd c = by_tag[(m_dram_awaddr-META_BASE)>>12];
        if (c.stop_sent && c.stop_walked && (aw_seen_cycle > c.stop_cycle + 2)) begin
          fail($sformatf("tag %0d metadata burst presented %0d cycles after its stop", c.tag,
                         aw_seen_cycle - c.stop_cycle));
        end
        if ((c.delete_cycle >= 0) && (aw_seen_cycle > c.delete_cycle + DELETE_BOUND)) begin
          fail($sformatf("tag %0d metadata burst presented %0d cycles after its deletion",
                         c.tag, aw_seen_cycle - c.delete_cycle));
        end
        if (c.stop_sent || (c.delete_cycle >= 0)) meta_after_stop++;
      end
      if ((m_dram_awsize != 3'd6) || (m_dram_awburst != 2'b01))
        fail("DRAM burst not INCR of 64 bytes");
      if (m_dram_awaddr >= META_BASE) begin
        if (!aw.meta || aw.beats != 1) fail("metadata burst with the wrong AWID or length");
      end else if (m_dram_awid != `SMB_DID_WRITE) fail("data burst with the wrong AWID");
      aw_q.push_back(aw);
    end
    if (m_dram_wvalid && m_dram_wready) begin
      if (aw_q.size() == 0) fail("W beat without AW");
      else if (aw_q[0].meta) begin
        longint unsigned a = aw_q[0].addr;
        int tag = int'((a - META_BASE) >> 12);
        int blk = int'(((a - META_BASE) & 64'hfff) / 64);
        if (!by_tag.exists(tag)) fail($sformatf("metadata write outside any live slot %h", a));
        else begin
          Cmd c = by_tag[tag];
          int sectors = c.bytes / (c.lba4k ? 4096 : 512);
          int es = entry_size(c);
          int per = 64 / es;
          int n = sectors - per * blk;
          logic [63:0] strb;
          if (n > per) n = per;
          strb = '0;
          for (int l = 0; l < n * es; l++) strb[l] = 1'b1;
          if (!(c.pi || c.host) || n <= 0)
            fail($sformatf("tag %0d metadata block %0d not expected", tag, blk));
          else begin
            if (c.tuples.size() == 0) make_tuples(c);
            if (m_dram_wstrb !== strb)
              fail($sformatf("tag %0d metadata block %0d strobe %h", tag, blk, m_dram_wstrb));
            for (int l = 0; l < n; l++)
            if (entry_of(m_dram_wdata, l, es) !== c.tuples[per*blk+l])
              fail($sformatf(
                   "tag %0d sector %0d tuple %h, expected %h (fault %0d on sector %0d, once %0d, fails %0d, prchk %b, type %0d)",
                   tag,
                   per * blk + l,
                   entry_of(m_dram_wdata, l, es),
                   c.tuples[per*blk+l],
                   c.fault,
                   c.fault_sec,
                   c.fault_once,
                   c.check_fails,
                   c.prchk,
                   c.pitype
                   ));
            if (page_failed(
                    c
                ) && ((per * blk + n) * (c.lba4k ? 4096 : 512) > stop_offset(c) - c.offset))
              fail($sformatf("tag %0d tuple of a failed page reached DRAM", tag));
          end
          if (c.meta_written.exists(blk))
            fail($sformatf("tag %0d metadata block %0d written twice", tag, blk));
          c.meta_written[blk] = 1;
          c.mblocks++;
          dram_beats_counted++;
        end
        if (!m_dram_wlast) fail("metadata WLAST missing");
        begin
          b_t b;
          b.due = cycle + $urandom_range(1, b_lat_max);
          if (b_q.size() > 0 && b_q[$].due > b.due) b.due = b_q[$].due;
          b.err = 0;
          b_q.push_back(b);
          b_id_q.push_back(`SMB_DID_META_WRITE);
        end
        void'(aw_q.pop_front());
        w_beat = 0;
      end else begin
        longint unsigned a = aw_q[0].addr + 64 * w_beat;
        int tag = int'((a - DATA_BASE) >> 17);
        int off = int'((a - DATA_BASE) & 64'h1ffff);
        if ((a < DATA_BASE) || !by_tag.exists(tag))
          fail($sformatf("DRAM write outside any live slot %h", a));
        else begin
          Cmd c = by_tag[tag];
          logic [63:0] want_strb;
          logic [511:0] want_data;
          logic [511:0] lane_mask;
          for (int l = 0; l < 64; l++) begin
            want_strb[l] = (off + l >= c.offset) && (off + l < c.offset + c.bytes);
            lane_mask[l*8+:8] = {8{want_strb[l]}};
          end
          want_data = expect_beat(c, off);
          if (want_strb == '0)
            fail($sformatf("tag %0d write at offset %0d outside the command", tag, off));
          else if (m_dram_wstrb !== want_strb)
            fail($sformatf(
                 "tag %0d strobe %h at offset %0d, expected %h", tag, m_dram_wstrb, off, want_strb
                 ));
          else if ((m_dram_wdata & lane_mask) !== (want_data & lane_mask))
            fail($sformatf("tag %0d data mismatch at offset %0d", tag, off));
          if (c.written.exists(off / 64))
            fail($sformatf("tag %0d offset %0d written twice", tag, off));
          c.written[off/64] = 1;
          c.wbeats++;

          // Hold the drain of a command after its first beat while the stop or deletion of
          // the command behind it is still due, so it always meets a command that is draining
          if (hold_drain && (drain_held == null) && (c.wbeats < blocks_of(c)))
            foreach (cmds[i])
            if ((cmds[i].after == c) && (((cmds[i].mode == MODE_STOP) && !cmds[i].stop_sent) ||
                                         ((cmds[i].mode == MODE_DELETE) && (cmds[i].delete_cycle < 0))))
              drain_held = c;

          if (!c.move) dram_beats_counted++;
          if (page_failed(c) && (off + 64 > stop_offset(c)))
            fail($sformatf("tag %0d byte of a failed page reached DRAM at offset %0d", tag, off));
          if ((w_beat == 0) && (c.dram_err_left > 0) && (off >= c.offset + c.bytes / 2)) begin
            w_err_pending = 1;
            c.dram_err_left--;
          end
        end
        w_beat++;
        if (m_dram_wlast != (w_beat == aw_q[0].beats)) fail("WLAST misplaced");
        if (w_beat == aw_q[0].beats) begin
          b_t b;
          b.due = cycle + $urandom_range(1, b_lat_max);
          if (b_q.size() > 0 && b_q[$].due > b.due) b.due = b_q[$].due;
          b.err = w_err_pending;
          w_err_pending = 0;
          b_q.push_back(b);
          b_id_q.push_back(`SMB_DID_WRITE);
          void'(aw_q.pop_front());
          w_beat = 0;
        end
      end
    end
    m_dram_awready <= ($urandom_range(0, 99) < aw_ready_pct) && (drain_held == null);
    m_dram_wready  <= ($urandom_range(0, 99) < w_ready_pct) && (drain_held == null);

    // The unit takes a response on its valid, because smb_top drives its ready as rst_n
    if (m_dram_bvalid) begin
      void'(b_q.pop_front());
      void'(b_id_q.pop_front());
    end
    m_dram_bvalid <= 1'b0;
    if ((b_q.size() > 0) && (b_q[0].due <= cycle)) begin
      m_dram_bvalid <= 1'b1;
      m_dram_bid <= b_id_q[0];
      m_dram_bresp <= b_q[0].err ? `SMB_RESP_SLVERR : `SMB_RESP_OKAY;
    end
  endtask

  // Back end: credit and data-done
  task automatic backend_step();
    if (crd_rsv_valid && crd_rsv_ready) rsv_q.push_back(crd_rsv_blocks);
    crd_rsv_ready <= ($urandom_range(0, 99) < rsv_ready_pct);
    if (crd_use_valid) crd_use_total++;
    if (crd_free_valid) begin
      if (free_q.size() == 0) fail("credit freed with nothing to free");
      else begin
        int f = free_q.pop_front();
        if (f != crd_free_blocks)
          fail($sformatf("freed %0d blocks, expected %0d", crd_free_blocks, f));
      end
    end
    if (dd_valid && by_tag.exists(dd_tag) && (by_tag[dd_tag].dd_first < 0))
      by_tag[dd_tag].dd_first = cycle;
    if (dd_valid && dd_ready) begin
      if (!by_tag.exists(dd_tag)) fail("data-done for an unknown tag");
      else begin
        Cmd c = by_tag[dd_tag];
        c.dd_cnt++;
        c.dd_blocks = dd_blocks;
        c.dd_status = dd_status;
        if (c.move) fail("data-done for a move");
        if (dd_blocks != c.wbeats + c.mblocks)
          fail($sformatf(
               "tag %0d consumed %0d, DRAM saw %0d beats and %0d blocks",
               c.tag,
               dd_blocks,
               c.wbeats,
               c.mblocks
               ));
        if (c.rsv_blocks - dd_blocks != 0) free_q.push_back(c.rsv_blocks - dd_blocks);
      end
    end
    dd_ready <= ($urandom_range(0, 99) < dd_ready_pct);
    if (done_valid) begin
      if (!by_tag.exists(done_tag)) fail("done for an unknown tag");
      else begin
        Cmd c = by_tag[done_tag];
        c.done_cnt++;
        c.done_status = done_status;
        c.done_move   = done_move;
        if (!c.move && (c.dd_cnt != 1)) fail("done before data-done");
        by_tag.delete(done_tag);
        free_tags.push_back(c.tag);
        if (c.mode == MODE_DELETE) deleting_next[c.qid] = 1'b0;
      end
    end
    if (ev_valid) begin
      case (ev_data[`SMB_EV_CODE])
        `SMB_EVC_H2D_ROLLBACK: ev_rollback++;
        `SMB_EVC_H2D_FAIL: ev_fail++;
        `SMB_EVC_DRAM_WRITE_ERR: ev_dram++;
        `SMB_EVC_H2D_PI_ROLLBACK: begin
          ev_pi_rollback++;
          if ($test$plusargs("DEBUG")) $display("[%0t] check rollback %h", $time, ev_data);
        end
        `SMB_EVC_H2D_PI_FAIL: ev_pi_fail++;
        default: fail("unexpected event code");
      endcase
    end
  endtask

  // Raise deletion of a command's SQ some time after it starts
  // Stop commands by tag some time after they start, and now and then a tag with no command
  task automatic stop_step();
    bit sent = 0;

    // Note whether the stop seen now found the record inside the unit, which holds it
    if (stop_valid && by_tag.exists(int'(stop_tag))) begin
      Cmd s = by_tag[int'(stop_tag)];
      if (s.stop_sent && (s.stop_cycle == cycle - 1)) s.stop_in_unit = s.taken;
    end

    stop_valid <= 1'b0;
    foreach (cmds[i]) begin
      Cmd c = cmds[i];
      // Hold back the stop of a command behind a drain until that drain is held
      bit wait_hold = hold_drain && (c.after != null) && (drain_held != c.after);
      if (!sent && (c.mode == MODE_STOP) && !c.stop_sent && (c.tag >= 0) &&
          (c.walked || c.stop_early) && !wait_hold && (c.wbeats >= c.stop_beat)) begin
        if (c.del_delay == 0) begin
          stop_valid <= 1'b1;
          stop_tag <= c.tag;
          stop_status <= c.stop_code;
          c.stop_sent = 1;
          c.stop_walked = c.walked;
          c.stop_cycle = cycle;
          sent = 1;
          if (c.walked && (c.wbeats > 0) && (c.wbeats < (c.bytes + 63) / 64)) begin
            c.stopped_mid = 1;
            stops_mid++;
          end
          if ((c.after != null) && c.walked && (c.stream == c.after.stream) &&
              (c.after.done_cnt == 0) && (c.after.wbeats < (c.after.bytes + 63) / 64))
            stops_behind++;
          if ((c.after != null) && (drain_held == c.after)) drain_held = null;
        end else c.del_delay--;
      end
    end
    if (!sent && (free_tags.size() > 0) && ($urandom_range(0, 999) < stray_pct)) begin
      stop_valid <= 1'b1;
      stop_tag <= free_tags[$urandom_range(0, free_tags.size()-1)];
      stop_status <= `SMB_ST_ABORT_REQUESTED;
      stops_stray++;
    end
  endtask

  // Whether a stop reached the command in the unit before its data-done was offered
  function automatic bit stop_applied(Cmd c);
    return c.stop_sent && (c.stop_walked || c.stop_in_unit) &&
        !((c.dd_first >= 0) && (c.dd_first <= c.stop_cycle + 2));
  endfunction

  task automatic delete_step();
    foreach (cmds[i]) begin
      Cmd c = cmds[i];
      // Hold back the deletion behind a drain until that drain is held
      bit wait_hold = hold_drain && (c.after != null) && (c.delete_cycle < 0) &&
          (drain_held != c.after);
      if ((c.mode == MODE_DELETE) && c.walked && (c.done_cnt == 0) && !wait_hold) begin
        if (c.del_delay == 0) begin
          deleting_next[c.qid] = 1'b1;
          if (c.delete_cycle < 0) begin
            c.delete_cycle = cycle;
            if ((c.after != null) && (c.stream == c.after.stream) && (c.after.done_cnt == 0) &&
                (c.after.wbeats < blocks_of(c.after)) && (c.dd_first < 0))
              stops_behind++;
            if ((c.after != null) && (drain_held == c.after)) drain_held = null;
          end
        end else c.del_delay--;
      end
    end
  endtask

  // Gather the deleting flags of one cycle and drive them once. In Verilator a
  // nonblocking write to a bit picked by a class member inside the step tasks was
  // lost, so an SQ deletion never reached the unit.
  logic [`SMB_NQ-1:0] deleting_next;

  bit models_on = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (models_on && rst_n) begin
      deleting_next = sq_deleting;
      feed_step();
      walker_step();
      host_step();
      dram_step();
      backend_step();
      delete_step();
      stop_step();
      sq_deleting <= deleting_next;
    end
  end

  // Clear models around a reset or a quiesce
  task automatic models_clear();
    for (int i = 0; i < 32; i++) host_q[i].delete();
    host_cur = -1;
    aw_q.delete();
    b_q.delete();
    b_id_q.delete();
    w_beat = 0;
    w_err_pending = 0;
    rsv_q.delete();
    free_q.delete();
    feed_q.delete();
    for (int s = 0; s < `SMB_NSTREAM; s++) begin
      walk_busy[s] = 0;
      rewalk_taken[s] = 0;
      rewalk_wait[s] = -1;
    end
    rewalk_done <= '0;
    by_tag.delete();
    free_tags.delete();
    for (int t = 0; t < NTAGS; t++) free_tags.push_back(t * 21 % 1024);
    cmds.delete();
    h2dq_valid <= 1'b0;
    pg_valid <= 1'b0;
    r_valid <= 1'b0;
    m_dram_bvalid <= 1'b0;
    sq_deleting <= '0;
    stop_valid <= 1'b0;
    ev_rollback = 0;
    ev_fail = 0;
    ev_dram = 0;
    ev_pi_rollback = 0;
    ev_pi_fail = 0;
    crd_use_total = 0;
    dram_beats_counted = 0;
    meta_by_frame.delete();
    drain_held = null;
  endtask

  task automatic default_knobs();
    lat_min = 20;
    lat_max = 400;
    ar_ready_pct = 80;
    aw_ready_pct = 80;
    w_ready_pct = 80;
    b_lat_max = 40;
    rsv_ready_pct = 80;
    walk_ready_pct = 70;
    pg_pct = 60;
    dd_ready_pct = 70;
    feed_pct = 50;
    in_order_host = 0;
    hold_drain = 0;
  endtask

  // Queue pairs whose second command is stopped while the first drains and one of its pages is refetched
  task automatic add_stops_behind_drain(int mode, int delay_low, int delay_high);
    for (int i = 0; i < 8; i++) begin
      Cmd a;
      Cmd b;
      a = make_cmd(512 * $urandom_range(2, 6), 1, MODE_NONE, 0, 0);
      a.tag = -1;
      feed_q.push_back(a);
      b = make_cmd(512 * $urandom_range(8, 32), 0, mode, 0, 0);
      b.tag = -1;
      b.del_delay = $urandom_range(delay_low, delay_high);
      b.inj_page = 0;
      b.inj_beat = b.pg_addr[0] & ~64'd63;
      b.inj_slverr = 0;
      b.inj_left = 1;
      b.inj_sent = 1;
      b.after = a;
      feed_q.push_back(b);
    end
  endtask

  task automatic add_cmds(int n, int mode, int max_kib, bit aligned_only);
    for (int i = 0; i < n; i++) begin
      int bytes = 512 * $urandom_range(1, max_kib * 2);
      bit aligned = aligned_only || ($urandom_range(0, 1) == 0);
      Cmd c = make_cmd(bytes, aligned, mode, 0, 0);
      c.tag = -1;
      feed_q.push_back(c);
    end
  endtask

  task automatic add_pi_cmds(int n, int mode, bit lba4k, bit aligned_only);
    for (int i = 0; i < n; i++) begin
      int size = lba4k ? 4096 : 512;
      int bytes = size * $urandom_range(1, lba4k ? 8 : 48);
      bit aligned = aligned_only || ($urandom_range(0, 1) == 0);
      Cmd c = make_cmd(bytes, aligned, mode, 0, 0);
      c.pi = 1;
      c.lba4k = lba4k;
      c.pitype = $urandom_range(1, 3);
      pick_format(c, $urandom_range(0, 2));
      c.apptag = $urandom;
      c.tag = -1;
      feed_q.push_back(c);
    end
  endtask

  // Format, storage tag size and initial field of a protected command
  // STS is drawn within the range of the format, and STC only with a storage tag.
  function automatic void pick_format(Cmd c, int pif);
    int lo = (pif == 1) ? 16 : 0;
    int hi = (pif == 0) ? 32 : (pif == 1) ? 64 : 48;
    c.pif = pif;
    c.tuple16 = (pif != 0);
    case ($urandom_range(0, 3))
      0: c.sts = lo;
      1: c.sts = hi;
      default: c.sts = $urandom_range(lo, hi);
    endcase
    c.stc = (c.sts != 0) && $urandom_range(0, 1);
    c.srt = {$urandom, $urandom, $urandom};
    c.srt &= ref_mask_of(c) | st_mask_of(c);
    // Start some reference tags at the top of their width to cover the wrap
    if ($urandom_range(0, 3) == 0) c.srt |= ref_mask_of(c) & ~80'h1f;
  endfunction

  // Metadata buffer of a command, contiguous in host memory
  function automatic void place_meta(Cmd c, bit byte_aligned);
    int len = entry_size(c) * (c.bytes / (c.lba4k ? 4096 : 512));
    longint unsigned a = new_frame();
    longint unsigned f;
    c.meta_addr = a + (byte_aligned ? $urandom_range(0, 4095) : 4 * $urandom_range(0, 1023));
    for (f = c.meta_addr >> 12; f <= (c.meta_addr + len - 1) >> 12; f++) begin
      meta_by_frame[f] = c;
      by_frame[f] = c;
    end
    frame_next = frame_next + 2;
  endfunction

  // Command with host metadata, PRACT clear or PI type 0
  function automatic Cmd make_host_cmd(int bytes, bit lba4k, int pitype, int mode, int fault,
                                       bit once, bit byte_meta);
    Cmd c = make_cmd(bytes, $urandom_range(0, 1), mode, 0, 0);
    int size = lba4k ? 4096 : 512;
    c.host = 1;
    c.meta = 1;
    c.lba4k = lba4k;
    c.pitype = pitype;
    c.pract = (pitype == 0) ? $urandom_range(0, 1) : 0;
    c.prchk = $urandom_range(0, 7);
    if (pitype != 0) pick_format(c, $urandom_range(0, 2));
    else begin
      c.tuple16 = $urandom_range(0, 1);
      c.srt = {$urandom, $urandom, $urandom};
    end
    c.apptag = $urandom;
    c.appmask = ($urandom_range(0, 1) == 0) ? 16'hFFFF : 16'($urandom);
    c.tag = -1;
    place_meta(c, byte_meta);
    if (fault != FAULT_NONE) begin
      // Make the faulted field one that PRCHK looks at, most of the time
      if ($urandom_range(0, 3) != 0) begin
        case (fault)
          FAULT_GUARD, FAULT_ESC_APP, FAULT_ESC_BOTH, FAULT_ESC_REF:
          c.prchk[`SMB_PRCHK_GUARD] = 1'b1;
          FAULT_APP, FAULT_APP_UNMASKED: c.prchk[`SMB_PRCHK_APP] = 1'b1;
          FAULT_STORAGE: c.stc = (c.sts != 0);
          default: c.prchk[`SMB_PRCHK_REF] = 1'b1;
        endcase
      end
    end
    make_host_tuples(c, fault, once);
    // A failed check belongs to the page that holds the sector's last byte
    if (c.fault_sec >= 0) begin
      int last_byte = (c.fault_sec + 1) * size - 1;
      foreach (c.pg_off[p])
      if ((last_byte >= c.pg_off[p]) && (last_byte < c.pg_off[p] + c.pg_len[p])) c.inj_page = p;
      c.fault_read = c.meta_addr + entry_size(c) * (c.pg_off[c.inj_page] / size);
    end
    // Metadata read errors: a beat of the entries read ahead of one data page
    if ((mode == MODE_META_SINGLE) || (mode == MODE_META_DOUBLE)) begin
      int tries = 0;
      int first_sec;
      int end_sec;
      do begin
        c.inj_page = $urandom_range(0, c.pg_addr.size() - 1);
        first_sec = c.pg_off[c.inj_page] / size;
        end_sec = (c.pg_off[c.inj_page] + c.pg_len[c.inj_page]) / size;
        tries++;
      end while ((end_sec == first_sec) && (tries < 100));
      if (end_sec == first_sec) begin
        c.inj_page = c.pg_addr.size() - 1;
        first_sec = c.pg_off[c.inj_page] / size;
        end_sec = (c.pg_off[c.inj_page] + c.pg_len[c.inj_page]) / size;
      end
      c.inj_beat = ((c.meta_addr + entry_size(c) * ($urandom_range(0, 1) ? first_sec : end_sec - 1)) &
                    ~64'd63);
      c.inj_start_lo = c.meta_addr + entry_size(c) * first_sec;
      c.inj_start_hi = c.meta_addr + entry_size(c) * end_sec;
      c.inj_slverr = $urandom_range(0, 1);
      c.inj_decerr = c.inj_slverr && ($urandom_range(0, 1) == 0);
      c.inj_left = (mode == MODE_META_DOUBLE) ? 2 : 1;
      c.inj_sent = c.inj_left;
    end
    return c;
  endfunction

  task automatic add_host_cmds(int n, int mode, int fault, bit once, bit byte_meta);
    for (int i = 0; i < n; i++) begin
      bit lba4k = ($urandom_range(0, 2) == 0);
      int bytes = (lba4k ? 4096 : 512) * $urandom_range(1, lba4k ? 8 : 48);
      int pitype = (fault == FAULT_NONE) ? $urandom_range(0, 3) : $urandom_range(1, 3);
      feed_q.push_back(make_host_cmd(bytes, lba4k, pitype, mode, fault, once, byte_meta));
    end
  endtask

  // Wait for every command to end, then check it
  task automatic finish_phase(string name, int limit, ref int pass, ref int failed);
    int start_errors;
    int exp_rollback = 0;
    int exp_rollback_optional = 0;
    int exp_fail = 0;
    int exp_dram = 0;
    int exp_pi_rollback = 0;
    int exp_pi_fail = 0;
    longint unsigned t0 = cycle;
    bit all_done;
    do begin
      @(posedge clk);
      all_done = (feed_q.size() == 0);
      foreach (cmds[i]) if (cmds[i].done_cnt == 0) all_done = 0;
    end while (!all_done && (cycle - t0 < limit));
    repeat (50) @(posedge clk);
    start_errors = case_errors;
    if (!all_done) fail($sformatf("%s: commands did not finish in %0d cycles", name, limit));
    foreach (cmds[i]) begin
      Cmd c = cmds[i];
      int want = `SMB_ST_SUCCESS;
      bit full = 1;
      if (c.mode == MODE_SINGLE || c.mode == MODE_DOUBLE) exp_rollback++;
      if ((c.mode == MODE_DELETE) && (c.inj_left < c.inj_sent)) exp_rollback_optional++;
      if ((c.mode == MODE_STOP) && (c.inj_left < c.inj_sent)) begin
        if (stop_applied(c)) exp_rollback_optional++;
        else exp_rollback++;
      end
      if (c.mode == MODE_DOUBLE) exp_fail++;
      if ((c.mode == MODE_META_SINGLE) || (c.mode == MODE_META_DOUBLE)) exp_rollback++;
      if (c.mode == MODE_META_DOUBLE) exp_fail++;
      if ((c.mode == MODE_CHECK) && c.check_fails) begin
        exp_pi_rollback++;
        if (!c.fault_once) exp_pi_fail++;
      end
      if (c.mode == MODE_DRAM_ERR && c.dram_err_left == 0) exp_dram++;
      case (c.mode)
        MODE_DOUBLE: begin
          want = `SMB_ST_DATA_XFER_ERROR;
          full = 0;
        end
        MODE_PAGE_ERR: begin
          want = `SMB_ST_PRP_OFFSET;
          full = 0;
        end
        MODE_META_DOUBLE: begin
          want = `SMB_ST_DATA_XFER_ERROR;
          full = 0;
        end
        MODE_CHECK: begin
          if (c.check_fails && !c.fault_once) begin
            want = c.want_status;
            full = 0;
          end
        end
        MODE_DRAM_ERR: begin
          want = (c.dram_err_left == 0) ? `SMB_ST_DATA_XFER_ERROR : `SMB_ST_SUCCESS;
          full = (c.dram_err_left != 0);
        end
        MODE_STOP: begin
          want = stop_applied(c) ? c.stop_code : `SMB_ST_SUCCESS;
          full = !stop_applied(c);
        end
        MODE_DELETE: begin
          bit early = (c.delete_cycle < 0) || ((c.dd_first >= 0) && (c.dd_first < c.delete_cycle));
          bit late = !early && ((c.dd_first < 0) || (c.dd_first > c.delete_cycle + DELETE_BOUND));
          // Either status while the stop may still be on its way
          want = late ? `SMB_ST_ABORT_SQ_DELETE : early ? `SMB_ST_SUCCESS :
              (c.done_status == `SMB_ST_ABORT_SQ_DELETE) ? `SMB_ST_ABORT_SQ_DELETE : `SMB_ST_SUCCESS;
          full = (want == `SMB_ST_SUCCESS);
        end
        default: ;
      endcase
      if (c.done_cnt != 1)
        fail($sformatf("%s: tag %0d got %0d done events", name, c.tag, c.done_cnt));
      if (!c.move && c.dd_cnt != 1)
        fail($sformatf("%s: tag %0d got %0d data-done descriptors", name, c.tag, c.dd_cnt));
      if (c.done_status != want)
        fail($sformatf("%s: tag %0d status %h, expected %h", name, c.tag, c.done_status, want));
      if (!c.move && c.dd_status != c.done_status) fail("data-done and done status differ");
      if (c.done_move != c.move) fail("done_move wrong");
      if (full && (c.mblocks != meta_blocks_of(c)))
        fail($sformatf(
             "%s: tag %0d wrote %0d of %0d metadata blocks",
             name,
             c.tag,
             c.mblocks,
             meta_blocks_of(
                 c
             )
             ));
      if (full && (c.written.size() != blocks_of(c)))
        fail($sformatf(
             "%s: tag %0d wrote %0d of %0d beats", name, c.tag, c.written.size(), blocks_of(c)));
    end
    if ((ev_rollback < exp_rollback) || (ev_rollback > exp_rollback + exp_rollback_optional))
      fail($sformatf("%s: %0d rollback events, expected %0d", name, ev_rollback, exp_rollback));
    if (ev_fail != exp_fail)
      fail($sformatf("%s: %0d fail events, expected %0d", name, ev_fail, exp_fail));
    if (ev_pi_rollback != exp_pi_rollback)
      fail($sformatf(
           "%s: %0d check rollback events, expected %0d", name, ev_pi_rollback, exp_pi_rollback));
    if (ev_pi_fail != exp_pi_fail)
      fail($sformatf("%s: %0d check fail events, expected %0d", name, ev_pi_fail, exp_pi_fail));
    if (ev_dram != exp_dram)
      fail($sformatf("%s: %0d DRAM events, expected %0d", name, ev_dram, exp_dram));
    if (crd_use_total != dram_beats_counted)
      fail($sformatf("%s: %0d credit uses for %0d beats", name, crd_use_total, dram_beats_counted));
    if (free_q.size() != 0) fail("credit free missing");
    if (!idle) fail($sformatf("%s: unit not idle at the end", name));
    if (errors == start_errors) begin
      pass++;
      $display("[%0t] PASS %s: %0d commands in %0d cycles", $time, name, cmds.size(), cycle - t0);
    end else begin
      failed++;
      $display("[%0t] FAIL %s", $time, name);
    end
  endtask

  task automatic start_phase(string name);
    case_errors = errors;
    continue_phase(name);
  endtask

  task automatic continue_phase(string name);
    $display("[%0t] phase %s", $time, name);
    cmds.delete();
    ev_rollback = 0;
    ev_fail = 0;
    ev_dram = 0;
    ev_pi_rollback = 0;
    ev_pi_fail = 0;
    crd_use_total = 0;
    dram_beats_counted = 0;
  endtask

  // Reset for a number of cycles, returning at the edge that releases it
  task automatic do_reset(int cycles);
    models_on = 0;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    models_clear();
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  int pass = 0;
  int failed = 0;
  longint unsigned t_start;

  // Pages of one length, each at its own aligned host address
  function automatic void set_pages(Cmd c, int pages, int len);
    c.pg_addr.delete();
    c.pg_len.delete();
    c.pg_off.delete();
    c.bytes = pages * len;
    for (int p = 0; p < pages; p++) begin
      longint unsigned a = new_frame() + len * $urandom_range(0, 4096 / len - 1);
      add_page(c, a, len, len * p);
    end
  endfunction

  // Whole 4 KiB pages, each in a frame of its own
  function automatic void set_frames(Cmd c, int pages);
    c.pg_addr.delete();
    c.pg_len.delete();
    c.pg_off.delete();
    c.bytes = 4096 * pages;
    for (int p = 0; p < pages; p++) add_page(c, new_frame(), 4096, 4096 * p);
  endfunction

  // Open every port and feed at once, with a fixed host latency
  task automatic open_knobs(int latency, int b_latency);
    lat_min = latency;
    lat_max = latency;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_lat_max = b_latency;
    rsv_ready_pct = 100;
    walk_ready_pct = 100;
    pg_pct = 100;
    dd_ready_pct = 100;
    feed_pct = 100;
    in_order_host = 1;
  endtask

  // Take back the pass of a finished phase when a later check of it failed
  task automatic retract_pass(int errors_before);
    if ((errors != errors_before) && (pass > 0)) begin
      pass--;
      failed++;
    end
  endtask

  // Fail a finished phase whose case was never reached
  task automatic not_reached(string name);
    fail({name, ": the case was not reached"});
    pass--;
    failed++;
  endtask

  // Finish a throughput phase of 128 KiB Writes and fail it below 40 bytes per cycle
  task automatic finish_throughput(string name, string label, int commands);
    longint unsigned t_end;
    real rate;
    int pass_before;
    pass_before = pass;
    finish_phase(name, 400000, pass, failed);
    t_end = cycle - 50;
    rate  = real'(commands) * 131072.0 / real'(t_end - t_start);
    $display("[%0t] %s: %0.1f bytes per cycle over %0d cycles", $time, label, rate,
             t_end - t_start);
    if (rate < 40.0) begin
      errors++;
      $error("%s %0.1f bytes per cycle is below 40", label, rate);
      if (pass > pass_before) begin
        pass--;
        failed++;
      end
    end
  endtask

  // Poison one beat of a page, once or on the refetch as well
  function automatic void poison_beat(Cmd c, int page, int beat, bit twice);
    c.inj_page = page;
    c.inj_beat = c.pg_addr[page] + 64 * beat;
    c.inj_slverr = 0;
    c.inj_decerr = 0;
    c.inj_left = twice ? 2 : 1;
    c.inj_sent = c.inj_left;
  endfunction

  // Move the planted poison to the last beat of its page
  function automatic void poison_last_beat(Cmd c);
    c.inj_slverr = 0;
    c.inj_beat = (c.pg_addr[c.inj_page] + c.pg_len[c.inj_page] - 1) & ~64'd63;
  endfunction

  // 128 KiB Write whose fifth page fails by the given cause
  function automatic Cmd make_failing_write(int cause);
    Cmd c;
    case (cause)
      2: begin
        c = make_host_cmd(512, 0, 1, MODE_CHECK, FAULT_NONE, 0, 0);
        set_pages(c, 32, 4096);
        place_meta(c, 0);
        c.pitype = 1;
        c.pract = 0;
        c.prchk = 3'b111;
        make_host_tuples(c, FAULT_GUARD, 0, 32 + $urandom_range(0, 7));
        c.inj_page = 4;
        c.fault_read = c.meta_addr + entry_size(c) * (c.pg_off[4] / 512);
      end
      3, 4: c = make_cmd(4096, 1, MODE_STOP, 0, 0);
      5: c = make_cmd(4096, 1, MODE_DELETE, 0, 0);
      default: c = make_cmd(4096, 1, (cause == 0) ? MODE_SINGLE : MODE_DOUBLE, 0, 0);
    endcase
    if (cause != 2) set_pages(c, 32, 4096);
    if (cause <= 1) poison_beat(c, 4, $urandom_range(0, 63), cause == 1);
    if (cause >= 3) c.del_delay = 1 << 30;
    if (cause == 4) c.stop_code = `SMB_ST_INTERNAL_ERROR;
    c.tag = -1;
    return c;
  endfunction

  // A failed 128 KiB Write, then at once a Write that can only take the same stream
  // The other seven streams are held by commands whose walkers send no page until the
  // second Write has been taken.
  task automatic same_stream_after_failure(int cause);
    string names[6] = '{"poison_refetch", "second_failure", "tuple_twice", "abort", "timeout",
                        "sq_delete_sweep"};
    int want[6];
    string name = {"failed_write_then_same_stream_", names[cause]};
    Cmd a;
    Cmd b;
    Cmd fillers[$];
    longint unsigned t0;
    start_phase(name);
    feed_pct = 100;
    a = make_failing_write(cause);
    feed_q.push_back(a);
    for (int i = 0; i < `SMB_NSTREAM - 1; i++) begin
      Cmd f = make_cmd(8192, 1, MODE_NONE, 0, 0);
      f.hold = 1;
      f.tag  = -1;
      feed_q.push_back(f);
      fillers.push_back(f);
    end
    b = make_cmd(16384, 1, MODE_NONE, 0, 0);
    b.tag = -1;
    feed_q.push_back(b);

    // Stop the Write while its fifth page moves
    t0 = cycle;
    if (cause >= 3) begin
      while ((a.wbeats < 4 * 64) && (cycle - t0 < 50000)) @(posedge clk);
      a.del_delay = 0;
      $display("[%0t] %s: stop sent with %0d of 2048 beats in DRAM", $time, name, a.wbeats);
    end

    // Release the other streams once the second Write has a stream, or give up
    while (!b.walked && (cycle - t0 < 60000)) @(posedge clk);
    if (!b.walked) fail($sformatf("%s: the next Write found no stream in %0d cycles", name, cycle - t0));
    foreach (fillers[i]) fillers[i].hold = 0;
    finish_phase(name, 200000, pass, failed);

    want = '{`SMB_ST_SUCCESS, `SMB_ST_DATA_XFER_ERROR, a.want_status, `SMB_ST_ABORT_REQUESTED,
             `SMB_ST_INTERNAL_ERROR, `SMB_ST_ABORT_SQ_DELETE};
    $display("[%0t] %s: failed Write on stream %0d status %h, next Write on stream %0d status %h",
             $time, name, a.stream, a.done_status, b.stream, b.done_status);
    begin
      int errors_before = errors;
      if (a.done_status != want[cause])
        fail($sformatf("%s: failed Write status %h, expected %h", name, a.done_status, want[cause]));
      if ((cause == 2) && (want[cause] == `SMB_ST_SUCCESS)) fail($sformatf("%s: tuple fault does not fail", name));
      begin
        bit used[int];
        used[a.stream] = 1;
        foreach (fillers[i]) used[fillers[i].stream] = 1;
        if (used.size() != `SMB_NSTREAM)
          fail($sformatf("%s: the failed Write and the held commands took only %0d streams", name,
                         used.size()));
      end
      if (b.walked && (b.stream != a.stream))
        fail($sformatf("%s: next Write took stream %0d, not the failed Write's stream %0d", name,
                       b.stream, a.stream));
      if ((b.done_cnt != 1) || (b.done_status != `SMB_ST_SUCCESS))
        fail($sformatf("%s: next Write did not complete", name));
      if ((cause >= 1) && (a.written.size() >= 2048))
        fail($sformatf("%s: every beat of the failed Write reached DRAM", name));
      retract_pass(errors_before);
    end
    default_knobs();
  endtask

  // Poisoned beat of page 8 placed from one to five cycles after the last beat of page 7,
  // across the commit of page 7, on 512-byte pages
  task automatic commit_meets_poison(bit twice);
    string name = twice ? "commit_meets_second_failure" : "commit_meets_rollback";
    int hits[int];
    start_phase(name);
    open_knobs(16, 4);
    for (int beat = 0; beat < 2; beat++) begin
      for (int gap = 1; gap <= 4; gap++) begin
        Cmd c = make_cmd(4096, 1, twice ? MODE_DOUBLE : MODE_SINGLE, 0, 0);
        longint unsigned t0 = cycle;
        set_pages(c, 16, 512);
        poison_beat(c, 8, beat, twice);
        c.gap_page = 7;
        c.gap_cycles = gap;
        c.tag = -1;
        feed_q.push_back(c);
        while ((c.done_cnt == 0) && (cycle - t0 < 20000)) @(posedge clk);
        $display("[%0t] %s: poison in beat %0d of page 8, page 8 sent %0d cycles after page 7, poisoned beat %0d cycles after it",
                 $time, name, beat, gap, c.gap_seen);
        if (c.gap_seen >= 0) hits[c.gap_seen] = 1;
      end
    end
    finish_phase(name, 50000, pass, failed);
    begin
      int errors_before = errors;
      for (int g = 1; g <= 5; g++)
      if (!hits.exists(g))
        fail($sformatf("%s: no poisoned beat %0d cycles after the last beat of page 7", name, g));
      retract_pass(errors_before);
    end
    default_knobs();
  endtask

  // Place a command's metadata buffer at an offset into a fresh frame
  function automatic void place_meta_at(Cmd c, int offset);
    int len = entry_size(c) * (c.bytes / (c.lba4k ? 4096 : 512));
    c.meta_addr = new_frame() + offset;
    for (longint unsigned f = c.meta_addr >> 12; f <= (c.meta_addr + len - 1) >> 12; f++) begin
      meta_by_frame[f] = c;
      by_frame[f] = c;
    end
    frame_next = frame_next + 2;
  endfunction

  // Write of 512-byte sectors with host tuples checked in one format, pages from a first
  // page of the given length, and a bad guard in one sector
  function automatic Cmd make_guard_write(int pif, int pages, int first_len, int sec, bit once);
    Cmd c = make_host_cmd(512, 0, $urandom_range(1, 3), MODE_CHECK, FAULT_NONE, 0, 0);
    int size = 512;
    int left;
    pick_format(c, pif);
    c.pract = 0;
    c.prchk = 3'b111;
    c.pg_addr.delete();
    c.pg_len.delete();
    c.pg_off.delete();
    c.bytes = 4096 * pages;
    left = c.bytes;
    for (int p = 0; left > 0; p++) begin
      int len = (p == 0) ? first_len : (left < 4096 ? left : 4096);
      add_page(c, new_frame() + ((p == 0) ? 4096 - first_len : 0), len, c.bytes - left);
      left -= len;
    end
    place_meta(c, 0);
    make_host_tuples(c, FAULT_GUARD, once, sec);
    foreach (c.pg_off[p])
    if (((sec + 1) * size - 1 >= c.pg_off[p]) && ((sec + 1) * size - 1 < c.pg_off[p] + c.pg_len[p]))
      c.inj_page = p;
    c.fault_read = c.meta_addr + entry_size(c) * (c.pg_off[c.inj_page] / size);
    return c;
  endfunction

  // Bad guards where the page commit must wait for them, in every format
  // The last sector of a page ends in the page's last beat, whose commit lands two cycles
  // later. A sector that crosses a page is checked in the next page, after the running
  // guard of the committed part was restored.
  task automatic guard_commit_cases();
    string formats[3] = '{"16b", "32b", "64b"};
    for (int pif = 0; pif < 3; pif++) begin
      string name = {"guard_commit_", formats[pif]};
      Cmd cases[$];
      start_phase(name);
      for (int once = 0; once < 2; once++) begin
        int p = $urandom_range(0, 3);
        cases.push_back(make_guard_write(pif, 6, 4096, 8 * p + 7, once));
        cases.push_back(make_guard_write(pif, 6, 3840, 8 * p + 7, once));
      end
      foreach (cases[i]) begin
        cases[i].tag = -1;
        feed_q.push_back(cases[i]);
      end
      finish_phase(name, 200000, pass, failed);
      begin
        int errors_before = errors;
        foreach (cases[i]) begin
          Cmd c = cases[i];
          int cut = stop_offset(c);
          int limit = cut / 64 + ((cut / 512) * entry_size(c) + 63) / 64;
          int want = c.fault_once ? `SMB_ST_SUCCESS : `SMB_ST_GUARD_ERROR;
          $display("[%0t] %s: sector %0d ends in page %0d at offset %0d, %s, status %h, %0d blocks",
                   $time, name, c.fault_sec, c.inj_page, cut, c.fault_once ? "once" : "twice",
                   c.done_status, c.dd_blocks);
          if (c.done_status != want)
            fail($sformatf("%s: tag %0d status %h, expected %h", name, c.tag, c.done_status, want));
          if (!c.fault_once) begin
            foreach (c.written[b])
            if (64 * b + 64 > cut)
              fail($sformatf("%s: tag %0d beat at %0d of the failed page in DRAM", name, c.tag,
                             64 * b));
            if (c.dd_blocks > limit)
              fail($sformatf("%s: tag %0d consumed %0d blocks, at most %0d before the failed page",
                             name, c.tag, c.dd_blocks, limit));
          end
        end
        retract_pass(errors_before);
      end
    end
  endtask

  // 128 KiB Writes of 512-byte sectors with 16-byte host entries at awkward MPTR offsets
  // Dword offsets stand for a contiguous buffer and byte offsets for SGL metadata. Every
  // PRCHK value is used, and plain 16-byte metadata takes the same offsets.
  task automatic mptr_offset_cases();
    int offsets[5] = '{0, 'h03C, 'hFFC, 'h03D, 'hFFF};
    int n = 0;
    start_phase("mptr_offsets_16_byte");
    foreach (offsets[i]) begin
      for (int kind = 0; kind < 3; kind++) begin
        Cmd c = make_host_cmd(512, 0, (kind == 2) ? 0 : $urandom_range(1, 3), MODE_NONE,
                              FAULT_NONE, 0, 0);
        if (kind == 2) c.tuple16 = 1;
        else pick_format(c, kind + 1);
        c.prchk = n % 8;
        set_frames(c, 32);
        place_meta_at(c, offsets[i]);
        make_host_tuples(c, FAULT_NONE, 0);
        c.tag = -1;
        feed_q.push_back(c);
        n++;
      end
    end
    finish_phase("mptr_offsets_16_byte", 600000, pass, failed);
  endtask

  // Storage tag mismatches in every format, once and for good, and a reference tag
  // mismatch that wins over a storage tag mismatch of the same sector
  task automatic storage_tag_cases();
    Cmd cases[$];
    start_phase("storage_tag");
    for (int pif = 0; pif < 3; pif++) begin
      for (int kind = 0; kind < 3; kind++) begin
        Cmd c = make_host_cmd(512 * $urandom_range(8, 40), $urandom_range(0, 1), $urandom_range(1, 2),
                              MODE_CHECK, FAULT_NONE, 0, 0);
        pick_format(c, pif);
        while (c.sts == 0) pick_format(c, pif);
        if (field_width(pif) - c.sts == 0) c.sts = c.sts - 1;
        c.srt &= ref_mask_of(c) | st_mask_of(c);
        c.stc = 1;
        c.prchk = (kind == 2) ? 3'b001 : $urandom_range(0, 7);
        place_meta(c, kind == 1);
        make_host_tuples(c, (kind == 2) ? FAULT_REF_STORAGE : FAULT_STORAGE, kind == 0);
        if (c.fault_sec >= 0) begin
          int size = c.lba4k ? 4096 : 512;
          int last_byte = (c.fault_sec + 1) * size - 1;
          foreach (c.pg_off[p])
          if ((last_byte >= c.pg_off[p]) && (last_byte < c.pg_off[p] + c.pg_len[p])) c.inj_page = p;
          c.fault_read = c.meta_addr + entry_size(c) * (c.pg_off[c.inj_page] / size);
        end
        c.tag = -1;
        cases.push_back(c);
        feed_q.push_back(c);
      end
    end
    finish_phase("storage_tag", 400000, pass, failed);
    begin
      int errors_before = errors;
      foreach (cases[i]) begin
        int want = (cases[i].fault == FAULT_REF_STORAGE) ? `SMB_ST_REFTAG_ERROR : `SMB_ST_STORTAG_ERROR;
        $display("[%0t] storage_tag: format %0d STS %0d fault %0d once %0d status %h", $time,
                 cases[i].pif, cases[i].sts, cases[i].fault, cases[i].fault_once,
                 cases[i].done_status);
        if (cases[i].want_status != want)
          fail($sformatf("storage_tag: the model gives %h for fault %0d, expected %h",
                         cases[i].want_status, cases[i].fault, want));
      end
      retract_pass(errors_before);
    end
  endtask

  // Data blocks of 16 to 64 bytes, each in a frame of its own
  function automatic void set_blocks(Cmd c, int bytes);
    int left = bytes;
    c.pg_addr.delete();
    c.pg_len.delete();
    c.pg_off.delete();
    c.bytes = bytes;
    while (left > 0) begin
      int len = $urandom_range(16, 64);
      if (len > left) len = left;
      add_page(c, new_frame() + $urandom_range(0, 4096 - len), len, bytes - left);
      left -= len;
    end
  endfunction

  // Write whose sectors each span many data blocks, with a bad data byte in the first,
  // a middle or the last block of one sector, read bad once or on every read
  function automatic Cmd make_split_write(int pif, bit lba4k, int where, bit once);
    int size = lba4k ? 4096 : 512;
    Cmd c = make_host_cmd(size, lba4k, $urandom_range(1, 3), MODE_CHECK, FAULT_NONE, 0, 0);
    int first = -1;
    int last = -1;
    int pick;
    int lo;
    int hi;
    pick_format(c, pif);
    c.pract = 0;
    c.prchk = 3'b111;
    set_blocks(c, size * (lba4k ? 2 : 3));
    place_meta(c, $urandom_range(0, 1));
    make_host_tuples(c, FAULT_NONE, 0);
    c.fault_sec = $urandom_range(0, c.bytes / size - 1);
    c.fault_tuple = c.host_tuples[c.fault_sec];
    c.fault_once = once;
    c.check_fails = 1;
    c.want_status = `SMB_ST_GUARD_ERROR;
    foreach (c.pg_off[p]) begin
      if ((c.pg_off[p] + c.pg_len[p] > c.fault_sec * size) && (first < 0)) first = p;
      if (c.pg_off[p] < (c.fault_sec + 1) * size) last = p;
    end
    pick = (where == 0) ? first : (where == 2) ? last : (first + last) / 2;
    lo = (c.pg_off[pick] > c.fault_sec * size) ? c.pg_off[pick] : c.fault_sec * size;
    hi = c.pg_off[pick] + c.pg_len[pick];
    if (hi > (c.fault_sec + 1) * size) hi = (c.fault_sec + 1) * size;
    c.bad_addr = c.pg_addr[pick] + ($urandom_range(lo, hi - 1) - c.pg_off[pick]);
    c.bad_left = once ? 1 : 1000;
    c.inj_page = last;
    return c;
  endfunction

  // Sectors of 512 bytes and 4 KiB spread over many data blocks, each PI format, a bad
  // byte in the first, a middle or the last block of a sector, read bad once or twice
  task automatic split_sector_cases();
    string formats[3] = '{"16b", "32b", "64b"};
    string places[3] = '{"first", "middle", "last"};
    for (int pif = 0; pif < 3; pif++) begin
      string name = {"split_sector_", formats[pif]};
      Cmd cases[$];
      int rewalks_before;
      start_phase(name);
      rewalks_before = rewalks;
      for (int once = 0; once < 2; once++)
      for (int where = 0; where < 3; where++)
      for (int lba4k = 0; lba4k < 2; lba4k++)
      cases.push_back(make_split_write(pif, lba4k, where, once));
      cases.shuffle();
      foreach (cases[i]) begin
        cases[i].tag = -1;
        feed_q.push_back(cases[i]);
      end
      finish_phase(name, 400000, pass, failed);
      begin
        int errors_before = errors;
        foreach (cases[i]) begin
          Cmd c = cases[i];
          int size = c.lba4k ? 4096 : 512;
          int cut = c.fault_sec * size;
          int limit = cut / 64 + ((cut / size) * entry_size(c) + 63) / 64;
          int pieces = 0;
          foreach (c.pg_off[p])
          if ((c.pg_off[p] < cut + size) && (c.pg_off[p] + c.pg_len[p] > cut)) pieces++;
          $display("[%0t] %s: sector %0d of %0d bytes in %0d blocks, bad byte at %h, %s, status %h, %0d blocks",
                   $time, name, c.fault_sec, size, pieces, c.bad_addr, c.fault_once ? "once" : "twice",
                   c.done_status, c.dd_blocks);
          if (pieces <= 4) fail($sformatf("%s: tag %0d sector spans only %0d blocks", name, c.tag, pieces));
          if (c.bad_left == (c.fault_once ? 1 : 1000))
            fail($sformatf("%s: tag %0d never read its bad byte", name, c.tag));
          if (!c.fault_once) begin
            if (c.bad_left != 998)
              fail($sformatf("%s: tag %0d read its bad byte %0d times, expected 2", name, c.tag,
                             1000 - c.bad_left));
            foreach (c.written[b])
            if (64 * b + 64 > cut)
              fail($sformatf("%s: tag %0d beat at %0d of the failed sector in DRAM", name, c.tag,
                             64 * b));
            if (c.dd_blocks > limit)
              fail($sformatf("%s: tag %0d consumed %0d blocks, at most %0d before the failed sector",
                             name, c.tag, c.dd_blocks, limit));
          end
        end
        if (rewalks - rewalks_before != cases.size())
          fail($sformatf("%s: %0d walks restarted, expected %0d", name, rewalks - rewalks_before,
                         cases.size()));
        retract_pass(errors_before);
      end
    end
  endtask

  // Lay the pages out from PRP1 at a dword offset, then pick the poisoned beat again
  function automatic void set_dword_prp(Cmd c, int first_offset);
    longint unsigned a = new_frame() + first_offset;
    int left = c.bytes;
    int off = 0;
    c.pg_addr.delete();
    c.pg_len.delete();
    c.pg_off.delete();
    while (left > 0) begin
      int len = 4096 - int'(a % 4096);
      if (len > left) len = left;
      add_page(c, a, len, off);
      left -= len;
      off += len;
      a = new_frame();
    end
    c.inj_page = $urandom_range(0, c.pg_addr.size() - 1);
    if ((c.mode == MODE_SINGLE) || (c.mode == MODE_DOUBLE)) begin
      longint unsigned first = c.pg_addr[c.inj_page] & ~64'd63;
      longint unsigned last = (c.pg_addr[c.inj_page] + c.pg_len[c.inj_page] - 1) & ~64'd63;
      c.inj_beat = first + 64 * $urandom_range(0, int'((last - first) / 64));
    end
  endfunction

  // Set Zone Descriptor Extension data, ZDES 1, 2, 65 and 255, through PRPs with PRP1 at a
  // dword offset and through byte-granular SGL pages, good, poisoned once and poisoned twice
  task automatic zone_extension_cases();
    int lengths[4] = '{64, 128, 4096 + 64, 16320};
    int modes[3] = '{MODE_NONE, MODE_SINGLE, MODE_DOUBLE};
    int errors_before;
    start_phase("zone_extension");
    for (int layout = 0; layout < 2; layout++) begin
      sgl_pages = layout;
      foreach (lengths[l]) begin
        foreach (modes[m]) begin
          Cmd c;
          c = make_cmd(lengths[l], 0, modes[m], 0, 0);
          if (layout == 0) set_dword_prp(c, 4 * $urandom_range(1, 1023));
          c.tag = -1;
          feed_q.push_back(c);
        end
      end
    end
    sgl_pages = 0;
    feed_q.shuffle();
    finish_phase("zone_extension", 400000, pass, failed);

    // Check the credit of exactly ZDES blocks, reserved and reported
    errors_before = errors;
    foreach (cmds[i]) begin
      Cmd c = cmds[i];
      int zdes = c.bytes / 64;
      if (c.rsv_blocks != zdes)
        fail($sformatf("zone_extension: tag %0d reserved %0d blocks for ZDES %0d", c.tag,
                       c.rsv_blocks, zdes));
      if ((c.mode != MODE_DOUBLE) && (c.dd_blocks != zdes))
        fail($sformatf("zone_extension: tag %0d reported %0d blocks for ZDES %0d", c.tag,
                       c.dd_blocks, zdes));
      if ((c.mode == MODE_DOUBLE) && (c.dd_blocks >= zdes))
        fail($sformatf("zone_extension: failed tag %0d reported %0d blocks", c.tag, c.dd_blocks));
    end
    retract_pass(errors_before);
  endtask

  // Move laid out from PRP1 at a page offset, one host page after another
  function automatic Cmd make_laid_move(int prp_offset, int offset, int bytes, int mode);
    Cmd c = make_cmd(bytes, 1, mode, 1, 0);
    longint unsigned a = new_frame() + prp_offset;
    int left = bytes;
    c.offset = offset;
    c.pg_addr.delete();
    c.pg_len.delete();
    c.pg_off.delete();
    while (left > 0) begin
      int len = 4096 - int'(a % 4096);
      if (len > left) len = left;
      add_page(c, a, len, offset + bytes - left);
      left -= len;
      a = new_frame();
    end
    c.tag = -1;
    return c;
  endfunction

  // Moves whose last byte lies in the last host line of a page that spans 65 entries
  // The line straddles two slot lines and the move reaches into the second, so the
  // closing read lands in the entry one past a whole segment from the page start. Each
  // move must complete with its data in the slot, also when its last line is read again.
  task automatic move_last_line_cases();
    int layout[6][3] = '{
        '{800, 0, 7376},
        '{32, 0, 8144},
        '{0, 32, 4080},
        '{1000, 12, 3096 + 4096 - 20},
        '{32, 0, 4064 + 8192 - 4},
        '{2044, 4, 2052 + 4096 - 8}
    };
    start_phase("move_last_line");
    for (int i = 0; i < 6; i++) begin
      for (int retry = 0; retry < 2; retry++) begin
        Cmd c = make_laid_move(layout[i][0], layout[i][1], layout[i][2],
                               retry ? MODE_SINGLE : MODE_NONE);
        if (retry) begin
          c.inj_page = c.pg_addr.size() - 1;
          poison_last_beat(c);
          c.inj_left = 1;
          c.inj_sent = 1;
        end
        feed_q.push_back(c);
      end
    end
    finish_phase("move_last_line", 200000, pass, failed);
  endtask

  // Stop or delete Writes with generated or host tuples just after their first page has
  // reached the slot, while a tuple block of that page may be on its way. No metadata
  // burst may be presented after the stop, or later than the deletion bound.
  task automatic stop_meta_block_cases();
    open_knobs(300, 20);
    w_ready_pct = 50;
    start_phase("stop_meta_block");
    meta_after_stop = 0;
    for (int i = 0; i < 16; i++) begin
      Cmd c;
      bit deleting = (i >= 12);
      int mode = deleting ? MODE_DELETE : MODE_STOP;
      if (i % 2 == 0) begin
        c = make_cmd(61440, 1, mode, 0, 0);
        c.pi = 1;
        c.pitype = 1;
        pick_format(c, i % 3);
        c.apptag = $urandom;
        c.tag = -1;
      end else begin
        c = make_host_cmd(61440, 0, (i % 4 == 1) ? 1 : 0, mode, FAULT_NONE, 0, 0);
      end
      c.del_delay = deleting ? $urandom_range(300, 900) : 0;
      c.stop_beat = deleting ? 0 : 64 + $urandom_range(0, 8);
      feed_q.push_back(c);
    end
    finish_phase("stop_meta_block", 400000, pass, failed);
    $display("[%0t] stop_meta_block: %0d metadata bursts presented after a stop or deletion, within its bound",
             $time, meta_after_stop);
    default_knobs();
  endtask

  // Cases of the later design reviews, run alone under +REVIEW
  task automatic review_phases();
    for (int cause = 0; cause < 6; cause++) same_stream_after_failure(cause);
    commit_meets_poison(0);
    commit_meets_poison(1);
    guard_commit_cases();
    mptr_offset_cases();
  endtask

  // Watchdog
  initial begin
    #(2.5 * 3000000);
    $fatal(1, "watchdog expired");
  end

  initial begin
    rst_n <= 1'b0;
    qsc_stop <= 1'b0;
    qsc_clear <= 1'b0;
    urgent_active <= 1'b0;
    sq_deleting <= '0;
    stop_valid <= 1'b0;
    stop_tag <= '0;
    stop_status <= '0;
    h2dq_valid <= 1'b0;
    h2dq_xfer <= '0;
    walk_ready <= 1'b0;
    pg_valid <= 1'b0;
    pg_stream <= '0;
    pg_data <= '0;
    ar_ready <= 1'b0;
    r_valid <= 1'b0;
    r_id <= '0;
    r_data <= '0;
    r_last <= 1'b0;
    r_resp <= '0;
    r_poison <= 1'b0;
    m_dram_awready <= 1'b0;
    m_dram_wready <= 1'b0;
    m_dram_bvalid <= 1'b0;
    m_dram_bid <= '0;
    m_dram_bresp <= '0;
    crd_rsv_ready <= 1'b0;
    dd_ready <= 1'b0;
    models_clear();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    models_on = 1;

    if ($test$plusargs("REVIEW")) begin
      default_knobs();
      review_phases();
      $display("%0d passed, %0d failed", pass, failed);
      if (failed != 0) $error("h2d unit testbench failed");
      $finish;
    end

    start_phase("basic");
    default_knobs();
    add_cmds(16, MODE_NONE, 32, 0);
    finish_phase("basic", 200000, pass, failed);

    start_phase("rollback");
    add_cmds(12, MODE_SINGLE, 16, 0);
    add_cmds(4, MODE_NONE, 16, 0);
    feed_q.shuffle();
    finish_phase("rollback", 200000, pass, failed);

    start_phase("second_failure");
    add_cmds(8, MODE_DOUBLE, 16, 0);
    add_cmds(4, MODE_SINGLE, 16, 0);
    add_cmds(4, MODE_NONE, 16, 0);
    feed_q.shuffle();
    finish_phase("second_failure", 200000, pass, failed);

    start_phase("page_error");
    add_cmds(6, MODE_PAGE_ERR, 16, 0);
    add_cmds(4, MODE_NONE, 8, 0);
    feed_q.shuffle();
    finish_phase("page_error", 200000, pass, failed);

    start_phase("dram_error");
    add_cmds(6, MODE_DRAM_ERR, 16, 0);
    add_cmds(4, MODE_NONE, 8, 0);
    feed_q.shuffle();
    finish_phase("dram_error", 200000, pass, failed);

    start_phase("sq_delete");
    add_cmds(8, MODE_DELETE, 32, 0);
    add_cmds(4, MODE_NONE, 8, 0);
    feed_q.shuffle();
    finish_phase("sq_delete", 200000, pass, failed);

    start_phase("moves_urgent");
    urgent_active <= 1'b1;
    for (int i = 0; i < 12; i++) begin
      Cmd c;
      if (i % 3 == 0)
        c = make_cmd(64 * $urandom_range(1, 128), $urandom_range(0, 1), MODE_NONE, 1, 0);
      else c = make_cmd(512 * $urandom_range(1, 16), 0, MODE_NONE, 0, (i % 3 == 1));
      c.tag = -1;
      feed_q.push_back(c);
    end
    begin
      Cmd c;
      c = make_cmd(0, 1, MODE_NONE, 1, 0);
      c.tag = -1;
      feed_q.push_back(c);
    end
    finish_phase("moves_urgent", 200000, pass, failed);
    urgent_active <= 1'b0;

    // Moves of any dword offset and length, among Writes, some with a refetched page
    start_phase("moves_dword");
    move_dword = 1;
    for (int i = 0; i < 24; i++) begin
      Cmd c;
      int len;
      case (i % 4)
        0: len = 4 * $urandom_range(1, 15);
        1: len = 4 * $urandom_range(1, 2048);
        2: len = 4 * $urandom_range(16, 160);
        default: len = 0;
      endcase
      if (len == 0) c = make_cmd(512 * $urandom_range(1, 16), 0, MODE_NONE, 0, 0);
      else c = make_cmd(len, $urandom_range(0, 1), (i % 5 == 1) ? MODE_SINGLE : MODE_NONE, 1, 0);
      c.tag = -1;
      feed_q.push_back(c);
    end
    finish_phase("moves_dword", 200000, pass, failed);
    move_dword = 0;

    move_last_line_cases();
    stop_meta_block_cases();

    start_phase("protection");
    add_pi_cmds(6, MODE_NONE, 0, 0);
    add_pi_cmds(3, MODE_NONE, 1, 0);
    add_pi_cmds(4, MODE_SINGLE, 0, 0);
    add_pi_cmds(3, MODE_SINGLE, 1, 0);
    add_pi_cmds(2, MODE_DOUBLE, 0, 0);
    add_pi_cmds(2, MODE_DOUBLE, 1, 0);
    add_pi_cmds(2, MODE_DRAM_ERR, 0, 0);
    add_pi_cmds(2, MODE_PAGE_ERR, 1, 0);
    add_cmds(4, MODE_NONE, 16, 0);

    // Poison in the last beat of a protected 4 KiB page, once refetched and once failed
    for (int i = 0; i < 2; i++) begin
      Cmd c;
      c = make_cmd(4096 * $urandom_range(2, 8), 1, (i == 0) ? MODE_SINGLE : MODE_DOUBLE, 0, 0);
      c.pi = 1;
      c.lba4k = 1;
      c.pitype = 1;
      pick_format(c, $urandom_range(0, 2));
      c.apptag = $urandom;
      poison_last_beat(c);
      c.tag = -1;
      feed_q.push_back(c);
    end
    feed_q.shuffle();
    finish_phase("protection", 400000, pass, failed);

    // Host metadata moved as it is, or checked with PRACT clear, all tuples good
    start_phase("host_metadata");
    add_host_cmds(10, MODE_NONE, FAULT_NONE, 0, 0);
    add_host_cmds(4, MODE_NONE, FAULT_NONE, 0, 1);
    add_pi_cmds(3, MODE_NONE, 0, 0);
    add_cmds(3, MODE_NONE, 16, 0);
    // PI type 0 moves even a tuple that would fail every check
    for (int i = 0; i < 3; i++) begin
      Cmd c;
      c = make_host_cmd(512 * $urandom_range(1, 24), 0, 0, MODE_CHECK, FAULT_GUARD + i, 0, i[0]);
      c.prchk = 3'b111;
      feed_q.push_back(c);
    end
    feed_q.shuffle();
    finish_phase("host_metadata", 400000, pass, failed);

    // Each tuple fault against random PRCHK, masks and types, once and for good
    for (int fault = FAULT_GUARD; fault <= FAULT_REF_STORAGE; fault++) begin
      automatic string name = $sformatf("tuple_check_fault%0d", fault);
      automatic int fails;
      start_phase(name);
      add_host_cmds(6, MODE_CHECK, fault, 1, 0);
      add_host_cmds(6, MODE_CHECK, fault, 0, 1);
      add_cmds(2, MODE_NONE, 8, 0);
      fails = 0;
      foreach (feed_q[i]) if (feed_q[i].check_fails) fails++;
      feed_q.shuffle();
      finish_phase(name, 400000, pass, failed);
      $display("[%0t] %s: %0d of the faulted commands fail their check", $time, name, fails);
    end

    storage_tag_cases();

    // Poison, SLVERR and DECERR on metadata reads, once and twice
    start_phase("metadata_read_errors");
    add_host_cmds(8, MODE_META_SINGLE, FAULT_NONE, 0, 0);
    add_host_cmds(6, MODE_META_DOUBLE, FAULT_NONE, 0, 1);
    add_host_cmds(4, MODE_NONE, FAULT_NONE, 0, 0);
    feed_q.shuffle();
    finish_phase("metadata_read_errors", 400000, pass, failed);

    // Poison in the last beat of a protected 4 KiB page with PRACT clear
    start_phase("pract_clear_last_beat");
    for (int i = 0; i < 6; i++) begin
      Cmd c;
      c = make_host_cmd(
          4096 * $urandom_range(
              2, 8
          ),
          1,
          $urandom_range(
              1, 3
          ),
          (i % 2 == 0) ? MODE_SINGLE : MODE_DOUBLE,
          FAULT_NONE,
          0,
          0
      );
      poison_last_beat(c);
      feed_q.push_back(c);
    end
    finish_phase("pract_clear_last_beat", 400000, pass, failed);

    // Byte-granular pages, sectors spanning pages, with and without metadata
    start_phase("sgl_pages");
    sgl_pages = 1;
    add_cmds(6, MODE_NONE, 16, 0);
    add_cmds(4, MODE_SINGLE, 16, 0);
    add_cmds(2, MODE_DOUBLE, 16, 0);
    add_host_cmds(6, MODE_NONE, FAULT_NONE, 0, 1);
    add_host_cmds(4, MODE_CHECK, FAULT_GUARD, 1, 1);
    add_host_cmds(3, MODE_CHECK, FAULT_REF, 0, 1);
    add_host_cmds(3, MODE_META_SINGLE, FAULT_NONE, 0, 1);
    feed_q.shuffle();
    finish_phase("sgl_pages", 600000, pass, failed);

    // Many tiny pages, down to one byte, ahead of failures
    start_phase("tiny_pages");
    sgl_pages = 2;
    add_cmds(4, MODE_NONE, 2, 0);
    add_cmds(6, MODE_SINGLE, 2, 0);
    add_cmds(3, MODE_DOUBLE, 2, 0);
    add_host_cmds(3, MODE_CHECK, FAULT_APP, 1, 1);
    add_host_cmds(2, MODE_META_DOUBLE, FAULT_NONE, 0, 1);
    feed_q.shuffle();
    finish_phase("tiny_pages", 800000, pass, failed);
    sgl_pages = 0;

    // Descriptor extensions of a zone: whole 64-byte blocks, no metadata, any page layout
    zone_extension_cases();

    // Sectors over many data blocks, failing in their first, a middle or their last block
    split_sector_cases();

    // Host metadata commands under every other kind of failure
    start_phase("host_metadata_mixed");
    stray_pct = 0;
    add_host_cmds(3, MODE_SINGLE, FAULT_NONE, 0, 0);
    add_host_cmds(3, MODE_DOUBLE, FAULT_NONE, 0, 1);
    add_host_cmds(3, MODE_PAGE_ERR, FAULT_NONE, 0, 0);
    add_host_cmds(3, MODE_DRAM_ERR, FAULT_NONE, 0, 0);
    add_host_cmds(3, MODE_DELETE, FAULT_NONE, 0, 1);
    add_host_cmds(3, MODE_STOP, FAULT_NONE, 0, 0);
    add_host_cmds(3, MODE_CHECK, FAULT_GUARD, 0, 0);
    feed_q.shuffle();
    finish_phase("host_metadata_mixed", 400000, pass, failed);

    // Command timeouts stop a Write as Abort does
    start_phase("timeout_stop");
    add_cmds(8, MODE_STOP, 32, 0);
    add_host_cmds(4, MODE_NONE, FAULT_NONE, 0, 0);
    foreach (feed_q[i]) begin
      if (feed_q[i].mode == MODE_STOP) begin
        feed_q[i].stop_code = (i % 2 == 0) ? `SMB_ST_INTERNAL_ERROR : `SMB_ST_ABORT_REQUESTED;
        feed_q[i].del_delay = $urandom_range(20, 1500);
      end
    end
    feed_q.shuffle();
    finish_phase("timeout_stop", 400000, pass, failed);

    // Delete the SQ of the second command of a stream while the first drains and a page is
    // refetched. Each pair enters an empty unit, so both commands take the lowest stream, and
    // the drain is held from the first command's first beat until the deletion is raised.
    start_phase("stop_while_draining");
    stops_behind = 0;
    aw_ready_pct = 10;
    w_ready_pct = 60;
    feed_pct = 100;
    hold_drain = 1;
    add_stops_behind_drain(MODE_DELETE, 10, 400);
    foreach (feed_q[i]) feed_q[i].wait_done = (feed_q[i].after == null);
    finish_phase("stop_while_draining", 400000, pass, failed);
    begin
      int aborted;
      int pairs;
      aborted = 0;
      pairs = 0;
      foreach (cmds[i]) begin
        if (cmds[i].after == null) continue;
        pairs++;
        if (cmds[i].done_status == `SMB_ST_ABORT_SQ_DELETE) aborted++;
        else
          $display("[%0t] stop_while_draining: tag %0d status %h, expected %h", $time,
                   cmds[i].tag, cmds[i].done_status, `SMB_ST_ABORT_SQ_DELETE);
      end
      $display("[%0t] stop_while_draining: %0d of %0d deletions behind a draining command, %0d aborted",
               $time, stops_behind, pairs, aborted);
      if ((stops_behind != pairs) || (aborted != pairs)) begin
        not_reached("stop_while_draining");
      end
    end
    default_knobs();

    // Stop by tag in the middle of transfers, before some commands reach a stream, and on free tags
    start_phase("stop_mid_transfer");
    stops_mid   = 0;
    stops_stray = 0;
    stray_pct   = 20;
    add_cmds(10, MODE_STOP, 64, 0);
    add_cmds(4, MODE_NONE, 16, 0);
    foreach (feed_q[i]) begin
      if (feed_q[i].mode == MODE_STOP) begin
        feed_q[i].stop_early = ($urandom_range(0, 3) == 0);
        feed_q[i].del_delay = feed_q[i].stop_early ? $urandom_range(0, 40) :
            $urandom_range(20, 1500);
      end
    end

    // Stop a few long commands at a set beat in their first half, so their stops always land
    // with part of the data in DRAM even when other stops delay them by a cycle each
    for (int i = 0; i < 4; i++) begin
      Cmd c;
      c = make_cmd(512 * $urandom_range(8, 128), 0, MODE_STOP, 0, 0);
      c.tag = -1;
      c.del_delay = 0;
      c.stop_beat = $urandom_range(1, blocks_of(c) / 2);
      feed_q.push_back(c);
    end
    feed_q.shuffle();
    finish_phase("stop_mid_transfer", 400000, pass, failed);
    begin
      int stopped;
      int planted;
      int planted_mid;
      stopped = 0;
      planted = 0;
      planted_mid = 0;
      foreach (cmds[i]) begin
        if (stop_applied(cmds[i])) stopped++;
        if (cmds[i].stop_beat == 0) continue;
        planted++;
        if (cmds[i].stopped_mid && stop_applied(cmds[i])) planted_mid++;
      end
      $display(
          "[%0t] stop_mid_transfer: %0d stopped, %0d with part of their data in DRAM (%0d of %0d at a set beat), %0d stray stops",
          $time, stopped, stops_mid, planted_mid, planted, stops_stray);
      if ((planted_mid != planted) || (stops_stray == 0)) begin
        not_reached("stop_mid_transfer");
      end
    end
    stray_pct = 0;

    // Stop by tag the second command of a stream while the first drains and a page is refetched
    // Each pair enters an empty unit, so both commands take the lowest stream, and the drain
    // is held from the first command's first beat until the second command's stop is sent.
    start_phase("stop_tag_while_draining");
    stops_behind = 0;
    aw_ready_pct = 10;
    w_ready_pct = 60;
    feed_pct = 100;
    hold_drain = 1;
    add_stops_behind_drain(MODE_STOP, 0, 200);
    foreach (feed_q[i]) feed_q[i].wait_done = (feed_q[i].after == null);
    finish_phase("stop_tag_while_draining", 400000, pass, failed);
    begin
      int stopped;
      int pairs;
      stopped = 0;
      pairs = 0;
      foreach (cmds[i]) begin
        if (stop_applied(cmds[i])) stopped++;
        if (cmds[i].after != null) pairs++;
      end
      $display("[%0t] stop_tag_while_draining: %0d of %0d stops behind a draining command, %0d stopped",
               $time, stops_behind, pairs, stopped);
      if ((stops_behind != pairs) || (stopped != pairs)) begin
        not_reached("stop_tag_while_draining");
      end
    end
    default_knobs();

    // Reset in the middle of traffic, then offer a record in the first cycle after it
    start_phase("reset_mid_traffic");
    add_cmds(12, MODE_NONE, 32, 0);
    add_host_cmds(4, MODE_NONE, FAULT_NONE, 0, 0);
    feed_q.shuffle();
    repeat (4000) @(posedge clk);
    do_reset(3);
    continue_phase("reset_mid_traffic");
    begin
      Cmd c;
      c = make_cmd(4096, 1, MODE_NONE, 0, 0);
      c.tag = free_tags.pop_front();
      by_tag[c.tag] = c;
      h2dq_xfer  <= xfer_of(c);
      h2dq_valid <= 1'b1;
      feed_q.push_back(c);
      @(posedge clk);
      if (h2dq_ready) fail("intake open in the first cycle after reset");
      models_on = 1;
      @(posedge clk);
      if (!h2dq_ready) fail("record not accepted in the second cycle after reset");
    end
    add_cmds(6, MODE_SINGLE, 16, 0);
    finish_phase("reset_mid_traffic", 200000, pass, failed);

    // Quiesce in the middle of traffic
    start_phase("quiesce");
    add_cmds(12, MODE_NONE, 32, 0);
    add_host_cmds(4, MODE_NONE, FAULT_NONE, 0, 1);
    feed_q.shuffle();
    repeat (3000) @(posedge clk);
    qsc_stop <= 1'b1;
    begin
      longint unsigned t0;
      int ar_after;
      int aw_after;
      t0 = cycle;
      ar_after = 0;
      aw_after = 0;
      feed_q.delete();
      while (!idle && (cycle - t0 < 20000)) begin
        @(posedge clk);
        if (ar_valid && ar_ready && (cycle - t0 > 2)) ar_after++;
      end
      if (!idle) fail("quiesce: unit never idle");
      repeat (20) begin
        @(posedge clk);
        if ((ar_valid && ar_ready) || (m_dram_awvalid && m_dram_awready)) aw_after++;
      end
      if (aw_after != 0) fail("quiesce: bus transaction after idle");
      if (ar_after > 1) fail("quiesce: new reads after stop");
    end
    models_on = 0;
    @(posedge clk);
    qsc_clear <= 1'b1;
    @(posedge clk);
    qsc_clear <= 1'b0;
    qsc_stop  <= 1'b0;
    models_clear();
    models_on = 1;
    continue_phase("quiesce");
    add_cmds(8, MODE_NONE, 16, 0);
    add_host_cmds(3, MODE_CHECK, FAULT_GUARD, 1, 0);
    finish_phase("quiesce", 200000, pass, failed);

    // Mixed errors
    start_phase("mixed");
    add_cmds(6, MODE_NONE, 32, 0);
    add_cmds(6, MODE_SINGLE, 32, 0);
    add_cmds(3, MODE_DOUBLE, 32, 0);
    add_cmds(3, MODE_DRAM_ERR, 32, 0);
    add_cmds(3, MODE_DELETE, 32, 0);
    add_cmds(3, MODE_PAGE_ERR, 32, 0);
    feed_q.shuffle();
    finish_phase("mixed", 400000, pass, failed);

    // Throughput: 128 KiB writes at 320 cycles of host latency
    start_phase("throughput");
    open_knobs(320, 1);
    add_cmds(32, MODE_NONE, 1, 1);
    foreach (feed_q[i]) set_frames(feed_q[i], 32);
    t_start = cycle;
    finish_throughput("throughput", "throughput", 32);

    // Throughput of 128 KiB writes with host metadata checked, at the same host latency
    start_phase("throughput_metadata");
    for (int i = 0; i < 16; i++) begin
      Cmd c;
      c = make_host_cmd(512, 0, 1, MODE_NONE, FAULT_NONE, 0, 0);
      c.prchk = 3'b111;
      set_frames(c, 32);
      place_meta(c, 0);
      make_host_tuples(c, FAULT_NONE, 0);
      feed_q.push_back(c);
    end
    t_start = cycle;
    finish_throughput("throughput_metadata", "throughput with host metadata", 16);

    $display("%0d walks restarted", rewalks);
    $display("%0d passed, %0d failed", pass, failed);
    if (failed != 0) $error("h2d unit testbench failed");
    $finish;
  end

endmodule
