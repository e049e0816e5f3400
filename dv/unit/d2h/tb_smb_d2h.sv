// Read unit testbench

`timescale 1ns / 1ps

`include "smb_defs.vh"

module tb_smb_d2h;

  localparam logic [`SMB_DADDR_W-1:0] DATA_BASE = 40'h20_0000_0000;
  localparam logic [`SMB_DADDR_W-1:0] META_BASE = 40'h30_0000_0000;
  localparam int PAGE_BYTES = 4096;
  localparam int SLOT_BYTES = 131072;
  localparam int MAX_LIVE = 6;
  localparam int RANDOM_CMDS = 220;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int STALL_CYCLES = 40_000;
  localparam logic [1:0] PSDT_PRP = 2'b00;
  localparam logic [1:0] PSDT_SGL = 2'b01;
  localparam int EDGE_LENGTHS[14] = '{
      4,
      8,
      60,
      64,
      68,
      508,
      512,
      516,
      4092,
      4096,
      4100,
      8188,
      131068,
      131072
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // Record port
  logic                     d2hq_valid = 1'b0;
  wire                      d2hq_ready;
  logic [    `SMB_XF_W-1:0] d2hq_xfer = '0;

  // Walker links
  wire                      walk_valid;
  wire  [    `SMB_NCTX-1:0] walk_ready;
  wire  [   `SMB_CTX_W-1:0] walk_ctx;
  wire  [    `SMB_XF_W-1:0] walk_xfer;
  wire  [    `SMB_NCTX-1:0] pg_room;
  wire                      pg_valid;
  wire  [    `SMB_NCTX-1:0] pg_ready;
  wire  [   `SMB_CTX_W-1:0] pg_ctx;
  wire  [    `SMB_PG_W-1:0] pg_data;

  // Buffer DRAM
  wire  [   `SMB_DID_W-1:0] dram_arid;
  wire  [ `SMB_DADDR_W-1:0] dram_araddr;
  wire  [   `SMB_LEN_W-1:0] dram_arlen;
  wire  [              2:0] dram_arsize;
  wire  [              1:0] dram_arburst;
  wire                      dram_arvalid;
  logic                     dram_arready = 1'b0;
  logic [   `SMB_DID_W-1:0] dram_rid = '0;
  logic [  `SMB_DATA_W-1:0] dram_rdata = '0;
  logic [              1:0] dram_rresp = '0;
  logic                     dram_rlast = 1'b0;
  logic                     dram_rvalid = 1'b0;

  // Host writes
  wire                      aw_valid;
  logic                     aw_ready = 1'b0;
  wire  [   `SMB_MID_W-1:0] aw_id;
  wire  [ `SMB_HADDR_W-1:0] aw_addr;
  wire  [   `SMB_LEN_W-1:0] aw_len;
  wire                      w_valid;
  logic                     w_ready = 1'b0;
  wire  [  `SMB_DATA_W-1:0] w_data;
  wire  [  `SMB_STRB_W-1:0] w_strb;
  wire                      w_last;
  logic                     b_valid = 1'b0;
  logic [   `SMB_MID_W-1:0] b_id = '0;
  logic [              1:0] b_resp = '0;

  // List reads
  wire                      list_ar_valid;
  logic                     list_ar_ready = 1'b0;
  wire  [   `SMB_MID_W-1:0] list_ar_id;
  wire  [ `SMB_HADDR_W-1:0] list_ar_addr;
  wire  [   `SMB_LEN_W-1:0] list_ar_len;
  logic                     list_r_valid = 1'b0;
  logic [  `SMB_DATA_W-1:0] list_r_data = '0;
  logic                     list_r_last = 1'b0;

  // Results
  wire                      done_valid;
  wire  [   `SMB_TAG_W-1:0] done_tag;
  wire  [`SMB_STATUS_W-1:0] done_status;
  wire                      done_move;
  wire                      d2h_ev_valid;
  wire  [    `SMB_EV_W-1:0] d2h_ev_data;
  wire                      d2h_idle;
  wire                      dptr_ev_valid;
  wire  [    `SMB_EV_W-1:0] dptr_ev_data;
  wire                      dptr_idle;

  wire  [ `SMB_NSTREAM-1:0] h2d_walk_ready;
  wire                      h2d_pg_valid;
  wire  [`SMB_STREAM_W-1:0] h2d_pg_stream;
  wire  [    `SMB_PG_W-1:0] h2d_pg_data;
  wire  [ `SMB_NSTREAM-1:0] h2d_rewalk_done;

  smb_d2h dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .qsc_stop      (1'b0),
      .qsc_clear     (1'b0),
      .data_base     (DATA_BASE),
      .meta_base     (META_BASE),
      .urgent_active (1'b0),
      .sq_deleting   ('0),
      .stop_valid    (1'b0),
      .stop_tag      ('0),
      .stop_status   ('0),
      .d2hq_valid    (d2hq_valid),
      .d2hq_ready    (d2hq_ready),
      .d2hq_xfer     (d2hq_xfer),
      .walk_valid    (walk_valid),
      .walk_ready    (walk_ready),
      .walk_ctx      (walk_ctx),
      .walk_xfer     (walk_xfer),
      .pg_room       (pg_room),
      .pg_valid      (pg_valid),
      .pg_ready      (pg_ready),
      .pg_ctx        (pg_ctx),
      .pg_data       (pg_data),
      .m_dram_arid   (dram_arid),
      .m_dram_araddr (dram_araddr),
      .m_dram_arlen  (dram_arlen),
      .m_dram_arsize (dram_arsize),
      .m_dram_arburst(dram_arburst),
      .m_dram_arvalid(dram_arvalid),
      .m_dram_arready(dram_arready),
      .m_dram_rid    (dram_rid),
      .m_dram_rdata  (dram_rdata),
      .m_dram_rresp  (dram_rresp),
      .m_dram_rlast  (dram_rlast),
      .m_dram_rvalid (dram_rvalid),
      .aw_valid      (aw_valid),
      .aw_ready      (aw_ready),
      .aw_id         (aw_id),
      .aw_addr       (aw_addr),
      .aw_len        (aw_len),
      .w_valid       (w_valid),
      .w_ready       (w_ready),
      .w_data        (w_data),
      .w_strb        (w_strb),
      .w_last        (w_last),
      .b_valid       (b_valid),
      .b_id          (b_id),
      .b_resp        (b_resp),
      .done_valid    (done_valid),
      .done_tag      (done_tag),
      .done_status   (done_status),
      .done_move     (done_move),
      .ev_valid      (d2h_ev_valid),
      .ev_data       (d2h_ev_data),
      .idle          (d2h_idle)
  );

  smb_dptr u_dptr (
      .clk              (clk),
      .rst_n            (rst_n),
      .qsc_stop         (1'b0),
      .qsc_clear        (1'b0),
      .h2d_walk_valid   (1'b0),
      .h2d_walk_ready   (h2d_walk_ready),
      .h2d_walk_stream  ('0),
      .h2d_walk_xfer    ('0),
      .h2d_pg_room      ('0),
      .h2d_pg_valid     (h2d_pg_valid),
      .h2d_pg_ready     ('0),
      .h2d_pg_stream    (h2d_pg_stream),
      .h2d_pg_data      (h2d_pg_data),
      .h2d_rewalk_valid ('0),
      .h2d_rewalk_offset('0),
      .h2d_rewalk_done  (h2d_rewalk_done),
      .d2h_walk_valid   (walk_valid),
      .d2h_walk_ready   (walk_ready),
      .d2h_walk_ctx     (walk_ctx),
      .d2h_walk_xfer    (walk_xfer),
      .d2h_pg_room      (pg_room),
      .d2h_pg_valid     (pg_valid),
      .d2h_pg_ready     (pg_ready),
      .d2h_pg_ctx       (pg_ctx),
      .d2h_pg_data      (pg_data),
      .cp_walk_valid    (1'b0),
      .cp_walk_ready    (),
      .cp_walk_xfer     ('0),
      .cp_pg_room       (1'b0),
      .cp_pg_valid      (),
      .cp_pg_ready      (1'b0),
      .cp_pg_data       (),
      .ar_valid         (list_ar_valid),
      .ar_ready         (list_ar_ready),
      .ar_id            (list_ar_id),
      .ar_addr          (list_ar_addr),
      .ar_len           (list_ar_len),
      .r_valid          (list_r_valid),
      .r_data           (list_r_data),
      .r_last           (list_r_last),
      .r_resp           (`SMB_RESP_OKAY),
      .r_poison         (1'b0),
      .ev_valid         (dptr_ev_valid),
      .ev_data          (dptr_ev_data),
      .idle             (dptr_idle)
  );

  int passed = 0;
  int failed = 0;
  longint now = 0;

  always @(posedge clk) now <= now + 1;

  function automatic void fail(string msg);
    failed++;
    if (failed <= 20) $display("[%0t] ERROR %s", $time, msg);
  endfunction

  // Slot contents, a fixed function of the DRAM address that is never zero
  function automatic logic [7:0] dram_byte(longint unsigned a);
    logic [7:0] v = 8'(a ^ (a >> 7) ^ (a >> 13) ^ (a >> 21)) ^ 8'h5A;
    return (v == 8'd0) ? 8'hC3 : v;
  endfunction

  // Host memory: list words by 8-byte address, data by byte
  logic [63:0] list_mem[longint unsigned];
  logic [7:0] host_mem[longint unsigned];
  logic [7:0] expect_mem[longint unsigned];
  int owner_of[longint unsigned];

  // Commands
  class cmd_t;
    int tag;
    int bytes;
    bit zfill;
    int rlen;
    logic [1:0] psdt;
    int layout;
    logic [63:0] prp1;
    logic [63:0] prp2;
    longint unsigned piece_addr[$];
    int piece_len[$];
    string kind;
    int err_offset = -1;
    logic [1:0] err_resp = `SMB_RESP_OKAY;
  endclass

  cmd_t live[int];
  int open_bursts[int];
  cmd_t pending[$];
  longint unsigned next_region = 64'h0000_0040_0000_0000;
  int done_count = 0;
  int zero_bytes_checked = 0;
  int slot_bytes_checked = 0;
  int error_beats = 0;
  int error_events = 0;

  // Give each command host pages of its own
  function automatic longint unsigned new_page();
    longint unsigned a = next_region;
    next_region += 64'(PAGE_BYTES) * 64'($urandom_range(1, 3));
    return a;
  endfunction

  function automatic logic [7:0] expected_byte(cmd_t c, int offset);
    if (c.zfill && offset >= c.rlen) return 8'd0;
    return dram_byte(longint'(DATA_BASE) + longint'(c.tag) * SLOT_BYTES + offset);
  endfunction

  // Place the buffer bytes that the command must write
  function automatic void claim(cmd_t c, longint unsigned addr, int len, int offset);
    c.piece_addr.push_back(addr);
    c.piece_len.push_back(len);
    for (int k = 0; k < len; k++) begin
      if (owner_of.exists(addr + k)) fail($sformatf("bench placed two buffers at %h", addr + k));
      owner_of[addr+k]   = c.tag;
      expect_mem[addr+k] = expected_byte(c, offset + k);
    end
  endfunction

  // PRP1 at a dword offset, PRP2 a page or a list
  function automatic void build_prp(cmd_t c, int first_offset);
    longint unsigned pages[$];
    int span = first_offset + c.bytes;
    int count = (span + PAGE_BYTES - 1) / PAGE_BYTES;
    int offset = 0;
    c.psdt = PSDT_PRP;
    for (int p = 0; p < count; p++) pages.push_back(new_page());
    c.prp1 = pages[0] + 64'(first_offset);
    c.prp2 = 64'd0;
    if (count == 2) begin
      c.prp2 = pages[1];
    end else if (count > 2) begin
      longint unsigned list = new_page() + 64'(8 * $urandom_range(0, 512 - count));
      c.prp2 = list;
      for (int p = 1; p < count; p++) list_mem[list+8*(p-1)] = pages[p];
    end
    for (int p = 0; p < count; p++) begin
      int start = (p == 0) ? first_offset : 0;
      int len = PAGE_BYTES - start;
      if (len > c.bytes - offset) len = c.bytes - offset;
      claim(c, pages[p] + 64'(start), len, offset);
      offset += len;
    end
  endfunction

  // One data block in SGL1, or a last segment of several blocks
  function automatic void build_sgl(cmd_t c, int style);
    int offset = 0;
    c.psdt = PSDT_SGL;
    if (style == 0) begin
      longint unsigned a = new_page() + 64'(4 * $urandom_range(0, 1023));
      c.prp1 = a;
      c.prp2 = {4'h0, 4'h0, 24'h0, 32'(c.bytes)};
      for (int k = 0; k * PAGE_BYTES < c.bytes + PAGE_BYTES; k++) void'(new_page());
      claim(c, a, c.bytes, 0);
    end else begin
      longint unsigned segment = new_page() + 64'(16 * $urandom_range(0, 100));
      int blocks = 0;
      while (offset < c.bytes && blocks < 60) begin
        int len = (style == 1) ? 4 * $urandom_range(1, 2048) : $urandom_range(1, 9000);
        longint unsigned a;
        if (blocks == 59 || len > c.bytes - offset) len = c.bytes - offset;
        a = new_page() + 64'((style == 1) ? 4 * $urandom_range(0, 1023) : $urandom_range(0, 4095));
        for (int k = 0; k * PAGE_BYTES < len + PAGE_BYTES; k++) void'(new_page());
        list_mem[segment+16*blocks]   = a;
        list_mem[segment+16*blocks+8] = {4'h0, 4'h0, 24'h0, 32'(len)};
        claim(c, a, len, offset);
        offset += len;
        blocks++;
      end
      c.prp1 = segment;
      c.prp2 = {4'h3, 4'h0, 24'h0, 32'(16 * blocks)};
    end
  endfunction

  int tag_cursor = 0;

  function automatic int free_tag();
    int t;
    do begin
      tag_cursor = (tag_cursor + 1 + $urandom_range(0, 40)) % 1024;
      t = tag_cursor;
    end while (live.exists(
        t
    ));
    return t;
  endfunction

  function automatic cmd_t make_cmd(string kind, int bytes, bit zfill, int rlen, bit sgl,
                                    int style);
    cmd_t c = new();
    c.kind = kind;
    c.bytes = bytes;
    c.zfill = zfill;
    c.rlen = rlen;
    c.tag = -1;
    c.psdt = sgl ? PSDT_SGL : PSDT_PRP;
    c.layout = style;
    return c;
  endfunction

  // Lay the buffer out once the tag is known, from the PRP1 offset or the SGL style
  function automatic void place(cmd_t c);
    if (c.psdt == PSDT_SGL) build_sgl(c, c.layout);
    else build_prp(c, c.layout);
  endfunction

  function automatic logic [`SMB_XF_W-1:0] record_of(cmd_t c);
    logic [`SMB_XF_W-1:0] r = '0;
    r[`SMB_XF_TAG] = 10'(c.tag);
    r[`SMB_XF_QID] = 8'($urandom_range(1, 128));
    r[`SMB_XF_PSDT] = c.psdt;
    r[`SMB_XF_BYTES] = 18'(c.bytes);
    r[`SMB_XF_PRP1] = c.prp1;
    r[`SMB_XF_PRP2] = c.prp2;
    r[`SMB_XF_MPTR] = {$urandom, $urandom};
    r[`SMB_XF_SRT] = 80'({$urandom, $urandom, $urandom});
    r[`SMB_XF_APPTAG] = 16'($urandom);
    r[`SMB_XF_APPMASK] = 16'($urandom);
    r[`SMB_XF_ZFILL] = c.zfill;
    r[`SMB_XF_RLEN] = 18'(c.rlen);
    return r;
  endfunction

  // Offer records while fewer than MAX_LIVE commands are open
  int feed_gap = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      d2hq_valid <= 1'b0;
    end else begin
      if (d2hq_valid && d2hq_ready) begin
        d2hq_valid <= 1'b0;
        feed_gap = $urandom_range(0, 6);
      end else if (!d2hq_valid && pending.size() != 0 && live.size() < MAX_LIVE) begin
        if (feed_gap > 0) begin
          feed_gap--;
        end else begin
          automatic cmd_t c = pending.pop_front();
          c.tag = free_tag();
          place(c);
          live[c.tag] = c;
          d2hq_xfer  <= record_of(c);
          d2hq_valid <= 1'b1;
        end
      end
    end
  end

  // List reads, one beat after a short delay
  typedef struct {
    longint unsigned addr;
    longint due;
  } list_read_t;
  list_read_t list_q[$];

  always @(posedge clk) begin
    list_r_valid <= 1'b0;
    if (!rst_n) begin
      list_q.delete();
      list_ar_ready <= 1'b0;
    end else begin
      if (list_ar_valid && list_ar_ready) begin
        list_read_t item;
        if (list_ar_len != 0) fail("list read longer than one beat");
        item.addr = list_ar_addr;
        item.due  = now + $urandom_range(4, 30);
        list_q.push_back(item);
      end
      if (list_q.size() != 0 && list_q[0].due <= now) begin
        automatic list_read_t item = list_q.pop_front();
        logic [511:0] beat;
        for (int k = 0; k < 8; k++) begin
          automatic longint unsigned a = item.addr + 64'(8 * k);
          beat[64*k+:64] = list_mem.exists(a) ? list_mem[a] : {$urandom, $urandom};
        end
        list_r_valid <= 1'b1;
        list_r_data  <= beat;
        list_r_last  <= 1'b1;
      end
      list_ar_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // Buffer DRAM, bursts returned in order with gaps
  typedef struct {
    logic [`SMB_DID_W-1:0] id;
    longint unsigned addr;
    int beats;
    longint due;
  } dram_read_t;
  dram_read_t dram_q[$];
  int dram_beat = 0;

  always @(posedge clk) begin
    dram_rvalid <= 1'b0;
    if (!rst_n) begin
      dram_q.delete();
      dram_beat = 0;
      dram_arready <= 1'b0;
    end else begin
      if (dram_arvalid && dram_arready) begin
        dram_read_t item;
        if (dram_arid[2]) fail("metadata read for a command without metadata");
        item.id = dram_arid;
        item.addr = longint'(dram_araddr);
        item.beats = int'(dram_arlen) + 1;
        item.due = now + $urandom_range(2, 20);
        dram_q.push_back(item);
      end
      if (dram_q.size() != 0 && dram_q[0].due <= now && $urandom_range(0, 4) != 0) begin
        logic [511:0] beat;
        automatic longint unsigned base = dram_q[0].addr + 64'(64 * dram_beat);
        for (int k = 0; k < 64; k++) beat[8*k+:8] = dram_byte(base + 64'(k));
        dram_rvalid <= 1'b1;
        dram_rid <= dram_q[0].id;
        dram_rdata <= beat;
        dram_rresp <= `SMB_RESP_OKAY;

        // Fail the beat that holds a command's chosen slot offset
        if (!dram_q[0].id[2] && base >= longint'(DATA_BASE)) begin
          automatic int t = int'((base - longint'(DATA_BASE)) / SLOT_BYTES);
          automatic int o = int'((base - longint'(DATA_BASE)) % SLOT_BYTES);
          if (live.exists(t) && live[t].err_offset >= 0 && o == (live[t].err_offset & ~63)) begin
            dram_rresp <= live[t].err_resp;
            error_beats++;
          end
        end
        dram_rlast <= (dram_beat + 1 == dram_q[0].beats);
        if (dram_beat + 1 == dram_q[0].beats) begin
          void'(dram_q.pop_front());
          dram_beat = 0;
        end else begin
          dram_beat++;
        end
      end
      dram_arready <= ($urandom_range(0, 3) != 0);
    end
  end

  // Host write port: addresses, beats into host memory, responses after a delay
  typedef struct {
    logic [`SMB_MID_W-1:0] id;
    longint unsigned addr;
    int beats;
  } burst_t;
  typedef struct {
    logic [`SMB_MID_W-1:0] id;
    longint due;
  } resp_t;
  burst_t burst_q[$];
  resp_t resp_q[$];
  int w_beat = 0;
  int stray_bytes = 0;

  always @(posedge clk) begin
    b_valid <= 1'b0;
    if (!rst_n) begin
      burst_q.delete();
      resp_q.delete();
      w_beat = 0;
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
    end else begin
      if (aw_valid && aw_ready) begin
        burst_t item;
        item.id = aw_id;
        item.addr = aw_addr;
        item.beats = int'(aw_len) + 1;
        burst_q.push_back(item);
      end
      if (w_valid && w_ready) begin
        if (burst_q.size() == 0) begin
          fail("write beat with no address");
        end else begin
          automatic longint unsigned base = burst_q[0].addr + 64'(64 * w_beat);
          for (int k = 0; k < 64; k++) begin
            if (w_strb[k]) begin
              automatic longint unsigned a = base + 64'(k);
              if (!expect_mem.exists(a)) begin
                stray_bytes++;
                fail($sformatf("write outside every buffer at %h", a));
              end
              host_mem[a] = w_data[8*k+:8];
            end
          end
          if (w_last != (w_beat + 1 == burst_q[0].beats)) fail("WLAST out of place");
          if (w_beat + 1 == burst_q[0].beats) begin
            resp_t r;
            r.id  = burst_q[0].id;
            r.due = now + $urandom_range(3, 40);
            if (resp_q.size() != 0 && r.due <= resp_q[$].due) r.due = resp_q[$].due + 1;
            resp_q.push_back(r);
            void'(burst_q.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      if (resp_q.size() != 0 && resp_q[0].due <= now) begin
        automatic resp_t r = resp_q.pop_front();
        b_valid <= 1'b1;
        b_id <= r.id;
        b_resp <= `SMB_RESP_OKAY;
      end
      aw_ready <= ($urandom_range(0, 3) != 0);
      w_ready  <= ($urandom_range(0, 5) != 0);
    end
  end

  // Compare the buffer of each finished command
  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      automatic int t = int'(done_tag);
      if (!live.exists(t)) begin
        fail($sformatf("done for tag %0d, which is not open", t));
      end else begin
        automatic cmd_t c = live[t];
        automatic int bad = 0;
        automatic int offset = 0;
        automatic
        logic [`SMB_STATUS_W-1:0]
        want = (c.err_offset >= 0) ? `SMB_ST_DATA_XFER_ERROR : `SMB_ST_SUCCESS;
        automatic bit after_error = 1'b0;
        live.delete(t);
        done_count++;
        if (done_status !== want) begin
          fail($sformatf(
               "%s tag %0d finished with status %h, expected %h", c.kind, t, done_status, want));
        end
        if (done_move) fail("done reported a move");
        if (open_bursts.exists(t) && open_bursts[t] != 0) begin
          fail($sformatf(
               "%s tag %0d done with %0d write responses still out", c.kind, t, open_bursts[t]));
        end
        open_bursts.delete(t);
        for (int p = 0; p < c.piece_addr.size(); p++) begin
          for (int k = 0; k < c.piece_len[p]; k++) begin
            automatic longint unsigned a = c.piece_addr[p] + 64'(k);

            // A page that reads the failed beat, and every later page, sends nothing
            if (c.err_offset >= 0 && (k == 0 || a % PAGE_BYTES == 0)) begin
              automatic int page_len = PAGE_BYTES - int'(a % PAGE_BYTES);
              if (page_len > c.piece_len[p] - k) page_len = c.piece_len[p] - k;
              if (offset + page_len > (c.err_offset & ~63)) after_error = 1'b1;
            end
            if (after_error) begin
              if (host_mem.exists(a)) begin
                bad++;
                if (bad <= 4)
                  fail($sformatf(
                       "%s tag %0d: byte %0d written after the DRAM read error at %0d",
                       c.kind,
                       t,
                       offset,
                       c.err_offset
                       ));
              end
            end else if (c.err_offset >= 0 && !host_mem.exists(a)) begin
              // A page before the failed one may be dropped with the rest
            end else if (!host_mem.exists(a)) begin
              bad++;
              if (bad <= 4)
                fail($sformatf("%s tag %0d: byte %0d never written", c.kind, t, offset));
            end else if (host_mem[a] !== expect_mem[a]) begin
              bad++;
              if (bad <= 4)
                fail($sformatf(
                     "%s tag %0d: byte %0d is %h, expected %h (report length %0d of %0d)",
                     c.kind,
                     t,
                     offset,
                     host_mem[a],
                     expect_mem[a],
                     c.rlen,
                     c.bytes
                     ));
            end
            if (c.zfill && offset >= c.rlen) zero_bytes_checked++;
            else slot_bytes_checked++;
            host_mem.delete(a);
            expect_mem.delete(a);
            owner_of.delete(a);
            offset++;
          end
        end
        if (offset != c.bytes) fail($sformatf("bench laid out %0d of %0d bytes", offset, c.bytes));
        if (bad == 0) passed++;
      end
    end
  end

  // Count DRAM read error events
  always @(posedge clk) begin
    if (rst_n && d2h_ev_valid && (d2h_ev_data[`SMB_EV_CODE] == `SMB_EVC_DRAM_READ_ERR)) begin
      error_events++;
    end
  end

  // Count the responses still owed to each command, tracking bursts by context
  int b_count = 0;
  int aw_count = 0;
  int ctx_tag[`SMB_NCTX];
  int burst_tag_q[`SMB_NCTX][$];

  always @(posedge clk) begin
    if (rst_n && walk_valid && walk_ready[walk_ctx]) begin
      ctx_tag[walk_ctx] = int'(walk_xfer[`SMB_XF_TAG]);
    end
    if (rst_n && aw_valid && aw_ready) begin
      automatic int t = ctx_tag[aw_id[1:0]];
      aw_count++;
      burst_tag_q[aw_id[1:0]].push_back(t);
      open_bursts[t] = open_bursts.exists(t) ? open_bursts[t] + 1 : 1;
    end
    if (rst_n && b_valid) begin
      b_count++;
      if (burst_tag_q[b_id[1:0]].size() == 0) begin
        fail("write response with no burst");
      end else begin
        automatic int t = burst_tag_q[b_id[1:0]].pop_front();
        open_bursts[t]--;
      end
    end
  end

  // Pick a report length: empty, whole, inside, at or next to a beat edge
  function automatic int pick_rlen(int bytes);
    int beat_edge;
    case ($urandom_range(
        0, 7
    ))
      0: return 0;
      1: return bytes;
      2: return 4 * $urandom_range(0, bytes / 4);
      3: return $urandom_range(0, bytes);
      4: begin
        beat_edge = 64 * $urandom_range(0, bytes / 64);
        beat_edge += $urandom_range(0, 2) - 1;
        if (beat_edge < 0) beat_edge = 0;
        if (beat_edge > bytes) beat_edge = bytes;
        return beat_edge;
      end
      5: return (bytes > 4) ? bytes - 4 : 0;
      6: return (bytes > 1) ? bytes - 1 : 0;
      default: return 4 * $urandom_range(0, bytes / 4);
    endcase
  endfunction

  function automatic int pick_length();
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: return 4 * $urandom_range(1, 128);
      3, 4, 5, 6: return 4 * $urandom_range(1, 4096);
      default: return 4 * $urandom_range(1, 32768);
    endcase
  endfunction

  function automatic void add(string kind, int bytes, bit zfill, int rlen, bit sgl, int style);
    pending.push_back(make_cmd(kind, bytes, zfill, rlen, sgl, style));
  endfunction

  // Run until every queued command has finished
  task automatic drain(string name, int start_done, int count);
    longint last_progress = now;
    int last_done = done_count;
    while (pending.size() != 0 || live.size() != 0) begin
      @(posedge clk);
      if (done_count != last_done) begin
        last_done = done_count;
        last_progress = now;
      end
      if (now - last_progress > STALL_CYCLES) begin
        fail($sformatf("%s stalled with %0d commands open", name, live.size()));
        foreach (live[t]) $display("  open: %s tag %0d, %0d bytes", live[t].kind, t, live[t].bytes);
        live.delete();
        pending.delete();
        return;
      end
    end
    repeat (50) @(posedge clk);
    $display("[%0t] %s: %0d commands finished", $time, name, done_count - start_done);
    if (done_count - start_done != count) begin
      fail($sformatf("%s finished %0d of %0d commands", name, done_count - start_done, count));
    end
  endtask

  int start;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: the bench did not finish");
  end

  initial begin
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);

    // Edge lengths, each with PRP and with SGL
    $display("[%0t] edge lengths", $time);
    start = done_count;
    foreach (EDGE_LENGTHS[i]) begin
      automatic int bytes = EDGE_LENGTHS[i];
      add("edge PRP", bytes, 1'b1, (bytes / 2) & ~3, 1'b0, 4 * $urandom_range(0, 1023));
      add("edge PRP page", bytes, 1'b1, 0, 1'b0, 0);
      add("edge SGL", bytes, 1'b1, bytes - 1, 1'b1, 0);
      add("edge SGL list", bytes, 1'b1, bytes, 1'b1, 1);
    end
    drain("edge lengths", start, 56);

    // Report lengths at beat edges of one large command per context
    $display("[%0t] report lengths at beat edges", $time);
    start = done_count;
    for (int k = 0; k < 24; k++) begin
      automatic int bytes = 4 * $urandom_range(1024, 32768);
      automatic int rlen = 64 * $urandom_range(0, bytes / 64) + $urandom_range(0, 2) - 1;
      if (rlen < 0) rlen = 0;
      if (rlen > bytes) rlen = bytes;
      add("beat edge", bytes, 1'b1, rlen, k % 2 == 1, (k % 2 == 1) ? k % 3 : 4 * $urandom_range(
          0, 1023));
    end
    drain("report lengths at beat edges", start, 24);

    // Plain Reads beside reports, so the contexts switch between the two
    $display("[%0t] reads and reports mixed", $time);
    start = done_count;
    for (int k = 0; k < 40; k++) begin
      if (k % 2 == 0) begin
        automatic int bytes = 512 * $urandom_range(1, 256);
        // Style 8 is a free SGL or a PRP1 at dword offset 8, since PRP1 must be dword aligned
        add("read", bytes, 1'b0, 0, $urandom_range(0, 1), $urandom_range(0, 1) ? 0 : 8);
      end else begin
        automatic int bytes = pick_length();
        add("mixed report", bytes, 1'b1, pick_rlen(bytes), $urandom_range(0, 1), $urandom_range(0, 1
            ) ? 4 * $urandom_range(0, 1023) : 8);
      end
    end
    drain("reads and reports mixed", start, 40);

    // Random reports, PRP with dword offsets and SGL of every style
    $display("[%0t] random reports, %0d commands", $time, RANDOM_CMDS);
    start = done_count;
    for (int k = 0; k < RANDOM_CMDS; k++) begin
      automatic int bytes = pick_length();
      automatic bit sgl = $urandom_range(0, 1);
      automatic bit zfill = ($urandom_range(0, 7) != 0);
      add("random report", bytes, zfill, zfill ? pick_rlen(bytes) : 0, sgl, sgl ? $urandom_range(
          0, 2) : 4 * $urandom_range(0, 1023));
    end
    drain("random reports", start, RANDOM_CMDS);

    // DRAM read errors: the failed page and every later page send nothing, the command
    // finishes with Data Transfer Error after the responses of what was sent
    $display("[%0t] DRAM read errors", $time);
    start = done_count;
    for (int k = 0; k < 24; k++) begin
      automatic cmd_t c;
      automatic bit   report = (k % 4 == 3);
      automatic int   bytes = (k < 4) ? 32768 : 4 * $urandom_range(2, 32768);
      add(report ? "failed report" : "failed read", bytes, report, report ? pick_rlen(bytes) : 0,
          (k % 3 == 2), (k < 4) ? 0 : ((k % 3 == 2) ? k % 3 : 4 * $urandom_range(0, 1023)));
      c = pending[$];
      c.err_offset = (k < 4) ? 'h3500 : 4 * $urandom_range(0, bytes / 4 - 1);
      c.err_resp = (k % 2 == 0) ? `SMB_RESP_SLVERR : `SMB_RESP_DECERR;
      if (k % 6 == 5)
        add("read beside a failed one", 512 * $urandom_range(1, 64), 1'b0, 0, 1'b0, 0);
    end
    drain("DRAM read errors", start, 28);
    if (error_beats == 0 || error_events == 0) begin
      fail($sformatf("%0d failed beats gave %0d error events", error_beats, error_events));
    end

    repeat (100) @(posedge clk);
    if (aw_count != b_count) fail($sformatf("%0d bursts, %0d responses", aw_count, b_count));
    if (!d2h_idle) fail("the unit is not idle at the end");
    if (zero_bytes_checked == 0 || slot_bytes_checked == 0) fail("no zero fill was checked");
    $display("[%0t] %0d slot bytes and %0d zero-filled bytes compared", $time, slot_bytes_checked,
             zero_bytes_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("read unit bench failed");
    $finish;
  end

endmodule
