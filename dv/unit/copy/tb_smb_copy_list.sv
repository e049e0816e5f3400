// Copy list step testbench

`timescale 1ns / 1ps
`include "smb_defs.vh"

module tb_smb_copy_list;

  localparam int WatchdogCycles = 3_000_000;
  localparam int PifGuard16 = 0;
  localparam int PifGuard32 = 1;
  localparam int PifGuard64 = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Stop a hung run
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // Design under test
  logic start = 1'b0;
  logic [`SMB_XF_W-1:0] start_xfer = '0;
  logic [7:0] start_nr = '0;
  logic start_fmt1 = 1'b0;
  logic [1:0] start_pitype = '0;
  logic [1:0] start_pif = '0;
  logic [6:0] start_sts = '0;
  logic start_refchk = 1'b0;
  logic [15:0] start_mssrl = '0;
  logic [8:0] start_mcl = '0;
  logic [63:0] start_ns_size = '0;
  logic [63:0] start_sdlba = '0;
  logic stop = 1'b0;

  wire walk_valid;
  logic walk_ready = 1'b0;
  wire [`SMB_XF_W-1:0] walk_xfer;
  wire pg_room;
  logic pg_valid = 1'b0;
  wire pg_ready;
  logic [`SMB_PG_W-1:0] pg_data = '0;
  wire ar_valid;
  logic ar_ready = 1'b0;
  wire [4:0] ar_id;
  wire [63:0] ar_addr;
  wire [7:0] ar_len;
  logic r_valid = 1'b0;
  logic [511:0] r_data = '0;
  logic r_last = 1'b0;
  logic [1:0] r_resp = '0;
  logic r_poison = 1'b0;
  wire rg_wr_en;
  wire [7:0] rg_wr_idx;
  wire [`SMB_RG_W-1:0] rg_wr_data;
  wire done;
  wire [10:0] done_status;
  wire [8:0] done_total;
  wire ev_valid;
  wire [63:0] ev_data;
  wire quiet;

  smb_copy_list dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (1'b0),
      .start        (start),
      .start_xfer   (start_xfer),
      .start_nr     (start_nr),
      .start_fmt1   (start_fmt1),
      .start_pitype (start_pitype),
      .start_pif    (start_pif),
      .start_sts    (start_sts),
      .start_refchk (start_refchk),
      .start_mssrl  (start_mssrl),
      .start_mcl    (start_mcl),
      .start_ns_size(start_ns_size),
      .start_sdlba  (start_sdlba),
      .stop         (stop),
      .walk_valid   (walk_valid),
      .walk_ready   (walk_ready),
      .walk_xfer    (walk_xfer),
      .pg_room      (pg_room),
      .pg_valid     (pg_valid),
      .pg_ready     (pg_ready),
      .pg_data      (pg_data),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_id        (ar_id),
      .ar_addr      (ar_addr),
      .ar_len       (ar_len),
      .r_valid      (r_valid),
      .r_data       (r_data),
      .r_last       (r_last),
      .r_resp       (r_resp),
      .r_poison     (r_poison),
      .rg_wr_en     (rg_wr_en),
      .rg_wr_idx    (rg_wr_idx),
      .rg_wr_data   (rg_wr_data),
      .done         (done),
      .done_status  (done_status),
      .done_total   (done_total),
      .ev_valid     (ev_valid),
      .ev_data      (ev_data),
      .quiet        (quiet)
  );

  // Host memory and the pages of the list
  byte unsigned mem[longint unsigned];

  typedef struct {
    longint unsigned addr;
    int len;
  } piece_t;

  piece_t pieces[$];

  // Walker faults: the page index that fails and on how many passes, with its status
  int bad_page = -1;
  int bad_page_passes = 0;
  logic [10:0] bad_page_status = '0;

  // Read faults: the line that fails and on how many of its reads, poison or a response
  longint unsigned bad_line = '1;
  int bad_line_reads = 0;
  bit bad_poison = 0;
  longint unsigned failed_read_addrs[$];

  // Serve the walk, one page in flight, only after room was offered. With walk_early set,
  // ready is held while no walk is open, as a free walker holds it, so the walk is taken
  // in its first cycle.
  int walks = 0;
  bit walk_early = 0;
  always begin
    @(posedge clk);
    if (walk_valid && rst_n) begin
      if (!walk_ready) begin
        walk_ready <= 1'b1;
        @(posedge clk);
      end
      walk_ready <= 1'b0;
      walks++;
      for (int p = 0; p < pieces.size(); p++) begin
        logic [`SMB_PG_W-1:0] page;
        do @(posedge clk); while (!pg_room);
        repeat ($urandom_range(1, 3)) @(posedge clk);

        // Build the page, then drive it after the edge
        page = '0;
        if (p == bad_page && bad_page_passes > 0) begin
          bad_page_passes--;
          page[`SMB_PG_LAST] = 1'b1;
          page[`SMB_PG_ERR] = 1'b1;
          page[`SMB_PG_STATUS] = bad_page_status;
        end else begin
          page[`SMB_PG_ADDR] = pieces[p].addr;
          page[`SMB_PG_LEN]  = pieces[p].len;
          page[`SMB_PG_LAST] = (p == pieces.size() - 1);
        end
        pg_data  <= page;
        pg_valid <= 1'b1;
        do @(posedge clk); while (!pg_ready);
        pg_valid <= 1'b0;
        if (page[`SMB_PG_ERR]) break;
      end
    end else if (walk_early && rst_n) begin
      walk_ready <= 1'b1;
    end
  end

  // Answer reads in order, after a random delay, with bubbles between beats
  typedef struct {
    longint unsigned addr;
    int beats;
  } read_t;

  read_t reads[$];
  int reads_out = 0;

  always @(posedge clk) begin
    ar_ready <= ($urandom_range(0, 3) != 0);
    if (ar_valid && ar_ready) begin
      read_t rd;
      rd.addr  = ar_addr;
      rd.beats = int'(ar_len) + 1;
      reads.push_back(rd);
      reads_out++;
      check(ar_id == `SMB_ID_COPY, "read on the Copy ID");
      check(ar_addr[5:0] == 6'd0, "read starts on a line");
      check(int'(ar_addr[8:6]) + int'(ar_len) <= 7, "read stays inside 512 bytes");
    end
  end

  always begin
    @(posedge clk);
    if (reads.size() > 0) begin
      read_t rd;
      bit fail_it;
      bit bubble;
      rd = reads.pop_front();
      fail_it = 0;
      repeat ($urandom_range(0, 12)) @(posedge clk);
      for (int k = 0; k < rd.beats; k++) begin
        longint unsigned line;
        line = rd.addr + 64 * k;
        if (line == bad_line && bad_line_reads > 0 && !fail_it) begin
          fail_it = 1;
          bad_line_reads--;
          failed_read_addrs.push_back(rd.addr);
        end
        for (int j = 0; j < 64; j++) begin
          r_data[8*j+:8] <= mem.exists(line + j) ? mem[line+j] : 8'hA5;
        end
        r_valid <= 1'b1;
        r_last <= (k == rd.beats - 1);
        r_poison <= fail_it && bad_poison && (line == bad_line);
        r_resp   <= (fail_it && !bad_poison && (line == bad_line)) ? `SMB_RESP_SLVERR : `SMB_RESP_OKAY;
        @(posedge clk);

        // Clear valid only ahead of a bubble or after the last beat. Verilator keeps the first
        // of two nonblocking writes to a signal in one time step, so a clear followed by the
        // next beat's set would drop that beat.
        bubble = ($urandom_range(0, 4) == 0);
        if (bubble || k == rd.beats - 1) r_valid <= 1'b0;
        if (bubble) @(posedge clk);
      end
      reads_out--;
    end
  end

  // Keep the range RAM as the design writes it, and its events
  logic [`SMB_RG_W-1:0] ram[256];
  logic [63:0] events[$];

  always @(posedge clk) begin
    if (rg_wr_en) ram[rg_wr_idx] = rg_wr_data;
    if (ev_valid) events.push_back(ev_data);
  end

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // One range entry as the test writes it
  typedef struct {
    logic [63:0] slba;
    logic [15:0] nlb;
    logic [79:0] field;
    logic [15:0] apptag;
    logic [15:0] appmask;
  } entry_t;

  entry_t entries[$];

  // Settings of the current case
  int nr;
  bit fmt1;
  int pif;
  int sts;
  int pitype;
  bit prchk_ref;
  int mssrl;
  int mcl;
  longint unsigned ns_size;
  longint unsigned sdlba;

  function automatic int field_width(int pif_value);
    case (pif_value)
      PifGuard16: return 32;
      PifGuard32: return 80;
      default: return 48;
    endcase
  endfunction

  // Expected stored field, right aligned
  function automatic logic [79:0] stored_field(entry_t e);
    if (!fmt1) return {48'd0, e.field[31:0]};
    if (pif == PifGuard64) return {32'd0, e.field[47:0]};
    return e.field;
  endfunction

  // Expected status of the list step from the checks of Copy
  function automatic logic [10:0] expected_status(output int total);
    int w = field_width(fmt1 ? pif : PifGuard16) - sts;
    logic [79:0] mask = '0;
    logic [64:0] end_lba;
    total = 0;
    for (int i = 0; i < w && i < 80; i++) mask[i] = 1'b1;
    foreach (entries[i]) begin
      int count = int'(entries[i].nlb) + 1;
      logic [79:0] eilbrt = stored_field(entries[i]) & mask;
      logic [79:0] lba_low = {16'd0, entries[i].slba} & mask;
      if (count > mssrl) return `SMB_ST_CMD_SIZE_LIMIT;
      end_lba = {1'b0, entries[i].slba} + 65'(count);
      if (end_lba > {1'b0, ns_size}) return `SMB_ST_LBA_RANGE;
      if (pitype == 1 && prchk_ref && eilbrt != lba_low) return `SMB_ST_INVALID_PI;
      total += count;
      if (total > mcl) return `SMB_ST_CMD_SIZE_LIMIT;
    end
    end_lba = {1'b0, sdlba} + 65'(total);
    if (end_lba > {1'b0, ns_size}) return `SMB_ST_LBA_RANGE;
    return `SMB_ST_SUCCESS;
  endfunction

  // Lay the entries out as list bytes, with noise in the bytes that are ignored
  function automatic void build_list(ref byte unsigned list[$]);
    int size = fmt1 ? 40 : 32;
    list.delete();
    foreach (entries[i]) begin
      byte unsigned bytes[40];
      for (int j = 0; j < 40; j++) bytes[j] = $urandom;
      for (int j = 0; j < 8; j++) bytes[8+j] = entries[i].slba[8*j+:8];
      for (int j = 0; j < 2; j++) bytes[16+j] = entries[i].nlb[8*j+:8];
      if (!fmt1) begin
        for (int j = 0; j < 4; j++) bytes[24+j] = entries[i].field[8*j+:8];
        for (int j = 0; j < 2; j++) bytes[28+j] = entries[i].apptag[8*j+:8];
        for (int j = 0; j < 2; j++) bytes[30+j] = entries[i].appmask[8*j+:8];
      end else begin
        for (int j = 0; j < 10; j++) bytes[26+j] = entries[i].field[8*(9-j)+:8];
        for (int j = 0; j < 2; j++) bytes[36+j] = entries[i].apptag[8*j+:8];
        for (int j = 0; j < 2; j++) bytes[38+j] = entries[i].appmask[8*j+:8];
      end
      for (int j = 0; j < size; j++) list.push_back(bytes[j]);
    end
  endfunction

  // Place the list in host memory, as PRP pages or as byte-aligned SGL pieces
  longint unsigned next_page = 64'h0000_0012_3400_0000;

  function automatic void place_list(byte unsigned list[$], bit sgl);
    int pos = 0;
    mem.delete();
    pieces.delete();
    while (pos < list.size()) begin
      piece_t piece;
      int room;
      next_page += 64'h1000 * $urandom_range(1, 5);
      if (sgl) begin
        piece.addr = next_page + $urandom_range(0, 4095);
        room = 4096 - int'(piece.addr % 4096);
        piece.len = $urandom_range(1, 300);
      end else begin
        piece.addr = next_page + ((pos == 0) ? 4 * $urandom_range(0, 1023) : 0);
        room = 4096 - int'(piece.addr % 4096);
        piece.len = room;
      end
      if (piece.len > room) piece.len = room;
      if (piece.len > list.size() - pos) piece.len = list.size() - pos;
      for (int j = 0; j < piece.len; j++) mem[piece.addr+j] = list[pos+j];
      pieces.push_back(piece);
      pos += piece.len;
    end
  endfunction

  // Random entries that pass every check
  function automatic void good_entries(int count);
    int w = field_width(fmt1 ? pif : PifGuard16) - sts;
    entries.delete();
    for (int i = 0; i < count; i++) begin
      entry_t e;
      e.slba  = {$urandom, $urandom} % (ns_size - 64);
      e.nlb   = (count > 128) ? 16'd0 : 16'($urandom_range(0, 1));
      e.field = {$urandom, $urandom, $urandom};
      // Put SLBA mod 2^w into the reference tag bits of the field
      for (int b = 0; b < w && b < 64; b++) e.field[b] = e.slba[b];
      if (fmt1 && pif == PifGuard64) e.field[79:48] = '0;
      if (!fmt1) e.field[79:32] = '0;
      e.apptag  = $urandom;
      e.appmask = $urandom;
      entries.push_back(e);
    end
  endfunction

  // Run one list step and check what comes back
  int list_bytes = 0;

  // Build and place the list of the current entries
  task automatic lay_out(bit sgl);
    byte unsigned list[$];
    build_list(list);
    place_list(list, sgl);
    list_bytes = list.size();
  endtask

  task automatic run_case(string name, bit sgl, int stop_after = -1,
                          logic [10:0] want_override = 11'h7FF, int want_events = -1, bit keep = 0);
    int total;
    logic [10:0] want;
    int walks_before = walks;
    int start_cycle;
    logic [`SMB_XF_W-1:0] xfer;
    nr   = entries.size() - 1;
    want = expected_status(total);
    if (want_override != 11'h7FF) want = want_override;
    if (!keep) lay_out(sgl);
    events.delete();
    failed_read_addrs.delete();
    foreach (ram[i]) ram[i] = 'x;

    // Drive the command after the edge
    xfer = '0;
    xfer[`SMB_XF_TAG] = 10'h155;
    xfer[`SMB_XF_QID] = 8'h21;
    xfer[`SMB_XF_BYTES] = 18'(list_bytes);
    start_xfer <= xfer;
    start_nr <= 8'(nr);
    start_fmt1 <= fmt1;
    start_pitype <= 2'(pitype);
    start_pif <= 2'(pif);
    start_sts <= 7'(sts);
    start_refchk <= (pitype == 1) && prchk_ref;
    start_mssrl <= 16'(mssrl);
    start_mcl <= 9'(mcl);
    start_ns_size <= ns_size;
    start_sdlba <= sdlba;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    start_cycle = cycle;
    while (!done) begin
      @(posedge clk);
      if (stop_after >= 0 && cycle - start_cycle == stop_after) stop <= 1'b1;
    end
    begin
      int fails_before = failed;
      check(done_status == want, $sformatf("%s: status %03h, expected %03h", name, done_status, want
            ));
      check(reads.size() == 0 && reads_out == 0 && !r_valid && !ar_valid, $sformatf(
            "%s: reads outstanding at done", name));
      check(walk_xfer[`SMB_XF_BYTES] == list_bytes, $sformatf("%s: walk length", name));
      if (want == `SMB_ST_SUCCESS && stop_after < 0) begin
        check(done_total == 9'(total), $sformatf(
              "%s: total %0d, expected %0d", name, done_total, total));
        foreach (entries[i]) begin
          logic [`SMB_RG_W-1:0] expect_rg;
          expect_rg[`SMB_RG_SLBA] = entries[i].slba;
          expect_rg[`SMB_RG_NLB] = entries[i].nlb;
          expect_rg[`SMB_RG_SRT] = stored_field(entries[i]);
          expect_rg[`SMB_RG_APPTAG] = entries[i].apptag;
          expect_rg[`SMB_RG_APPMASK] = entries[i].appmask;
          check(ram[i] === expect_rg, $sformatf(
                "%s: range %0d is %h, expected %h", name, i, ram[i], expect_rg));
        end
      end
      if (want_events >= 0) begin
        repeat (4) @(posedge clk);
        check(events.size() == want_events, $sformatf(
              "%s: %0d events, expected %0d", name, events.size(), want_events));
        foreach (events[i]) begin
          logic [7:0] code = (i == 0) ? `SMB_EVC_COPY_LIST_RETRY : `SMB_EVC_COPY_LIST_FAIL;
          check(
              events[i][`SMB_EV_CODE] == code && events[i][`SMB_EV_TAG] == 10'h155 &&
                    events[i][`SMB_EV_QID] == 8'h21,
              $sformatf("%s: event %0d is %h", name, i, events[i]));
          if (i < failed_read_addrs.size()) begin
            check(events[i][`SMB_EV_INFO] == failed_read_addrs[i][31:0], $sformatf(
                  "%s: event %0d address", name, i));
          end
        end
      end
      if (stop_after < 0) begin
        check(walks - walks_before == ((want_events > 0) ? 2 : 1), $sformatf(
              "%s: %0d walks", name, walks - walks_before));
      end
      if (failed != fails_before) begin
        $display("  walks %0d, events %0d, failed reads %0d", walks - walks_before, events.size(),
                 failed_read_addrs.size());
        foreach (events[i]) $display("  event %h", events[i]);
      end
      if (failed == fails_before) passed++;
      $display("[%0t] %s: %0d ranges, status %03h, %0d passed, %0d failed so far", $time, name,
               entries.size(), done_status, passed, failed);
    end
    stop <= 1'b0;
    repeat (5) @(posedge clk);
  endtask

  // Default settings: PI type 1 with every limit wide open
  task automatic defaults(bit format1, int pif_value, int sts_value);
    fmt1 = format1;
    pif = pif_value;
    sts = sts_value;
    pitype = 1;
    prchk_ref = 1;
    mssrl = 65535;
    mcl = 256;
    ns_size = 64'h0000_0100_0000_0000;
    sdlba = 1000;
    bad_page = -1;
    bad_page_passes = 0;
    bad_line = '1;
    bad_line_reads = 0;
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Clean lists in both formats, PRP and SGL layouts
    defaults(0, PifGuard16, 0);
    good_entries(1);
    run_case("format 0, one range", 0);
    good_entries(100);
    run_case("format 0, 100 ranges, PRP", 0);
    defaults(0, PifGuard16, 12);
    good_entries(128);
    run_case("format 0, 128 ranges, SGL pieces", 1);
    defaults(1, PifGuard32, 16);
    good_entries(200);
    run_case("format 1, 32b Guard, SGL pieces", 1);
    defaults(1, PifGuard64, 8);
    good_entries(256);
    run_case("format 1, 64b Guard, 256 ranges", 0);
    defaults(1, PifGuard64, 0);
    good_entries(37);
    run_case("format 1, 64b Guard, SGL pieces", 1);

    // Each check of an entry, and the first failing one wins
    defaults(0, PifGuard16, 0);
    good_entries(20);
    mssrl = 2;
    entries[7].nlb = 2;
    run_case("NLB + 1 above MSSRL", 1);
    good_entries(20);
    entries[5].slba = ns_size - 1;
    entries[5].nlb = 1;
    entries[9].nlb = 16'hFFFF;
    mssrl = 65535;
    run_case("range past the namespace", 0);
    good_entries(20);
    entries[3].slba  = 64'hFFFF_FFFF_FFFF_FFFF;
    entries[3].field = 80'hFFFF_FFFF;
    run_case("range wrapping 64 bits", 0);
    good_entries(20);
    entries[11].field[0] = ~entries[11].field[0];
    run_case("reference tag of type 1", 1);
    prchk_ref = 0;
    run_case("reference tag not checked", 1);
    pitype = 2;
    prchk_ref = 1;
    run_case("reference tag with type 2", 1);
    defaults(1, PifGuard32, 40);
    good_entries(30);
    entries[4].field[39] = ~entries[4].field[39];
    entries[6].field[40] = ~entries[6].field[40];
    run_case("32b Guard, storage tag ignored, reference tag checked", 1);
    defaults(0, PifGuard16, 0);
    good_entries(40);
    mcl = 45;
    foreach (entries[i]) entries[i].nlb = 0;
    entries[20].nlb = 30;
    run_case("running total above MCL", 0);
    good_entries(10);
    foreach (entries[i]) entries[i].nlb = 3;
    mcl   = 256;
    sdlba = ns_size - 39;
    run_case("SDLBA plus total past the namespace", 0);
    sdlba = ns_size - 40;
    run_case("SDLBA plus total at the namespace end", 0);

    // Read errors restart the list once, a second one fails it
    defaults(0, PifGuard16, 0);
    good_entries(64);
    lay_out(1);
    bad_line = pieces[2].addr & ~64'h3F;
    bad_line_reads = 1;
    bad_poison = 1;
    run_case("poisoned line once", 1, -1, `SMB_ST_SUCCESS, 1, 1);
    bad_line = pieces[4].addr & ~64'h3F;
    bad_line_reads = 2;
    bad_poison = 0;
    run_case("SLVERR line twice", 1, -1, `SMB_ST_DATA_XFER_ERROR, 2, 1);
    bad_line = '1;

    // Pointer errors end the list, since the walker has already read a failed line again
    bad_page = 3;
    bad_page_passes = 1;
    bad_page_status = `SMB_ST_DATA_XFER_ERROR;
    run_case("pointer list line failed", 1, -1, `SMB_ST_DATA_XFER_ERROR, 0, 1);
    bad_page_passes = 1;
    bad_page_status = `SMB_ST_PRP_OFFSET;
    run_case("PRP offset error", 1, -1, `SMB_ST_PRP_OFFSET, 0, 1);

    // A check failure ahead of a pointer error wins
    entries[0].nlb = 16'd3;
    mssrl = 2;
    lay_out(1);
    bad_page = 3;
    bad_page_passes = 1;
    run_case("check failure before a pointer error", 1, -1, `SMB_ST_CMD_SIZE_LIMIT, 0, 1);
    bad_page = -1;

    // A stop ends the step once its reads are back
    defaults(1, PifGuard32, 16);
    good_entries(250);
    run_case("stopped early", 1, 30, `SMB_ST_SUCCESS);
    run_case("stopped late", 0, 120, `SMB_ST_SUCCESS);
    good_entries(5);
    run_case("after the stops", 0);

    // Take each walk in its first cycle, so that the checks run from the first cycle of
    // the pass, after a list whose total left MCL no room
    defaults(0, PifGuard16, 0);
    walk_early = 1;
    mcl = 200;
    good_entries(100);
    foreach (entries[i]) entries[i].nlb = 1;
    run_case("walk taken at once, total at MCL", 0);
    good_entries(20);
    run_case("walk taken at once, after a full list", 1);
    walk_early = 0;

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
