// Data pointer walker unit testbench

`include "smb_defs.vh"

module tb_smb_dptr;

  localparam int NumStream = `SMB_NSTREAM;
  localparam int NumCtx = `SMB_NCTX;
  localparam int NumWalker = NumStream + NumCtx;
  localparam int PageBytes = 4096;
  localparam int WatchdogCycles = 3_000_000;
  localparam int StallCycles = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic qsc_stop = 1'b0;
  logic qsc_clear = 1'b0;

  logic h2d_walk_valid = 1'b0;
  wire h2d_walk_ready;
  logic [`SMB_STREAM_W-1:0] h2d_walk_stream = '0;
  logic [`SMB_XF_W-1:0] h2d_walk_xfer = '0;
  logic [NumStream-1:0] h2d_pg_room = '0;
  wire h2d_pg_valid;
  logic h2d_pg_ready = 1'b0;
  wire [`SMB_STREAM_W-1:0] h2d_pg_stream;
  wire [`SMB_PG_W-1:0] h2d_pg_data;

  logic d2h_walk_valid = 1'b0;
  wire d2h_walk_ready;
  logic [`SMB_CTX_W-1:0] d2h_walk_ctx = '0;
  logic [`SMB_XF_W-1:0] d2h_walk_xfer = '0;
  logic [NumCtx-1:0] d2h_pg_room = '0;
  wire d2h_pg_valid;
  logic d2h_pg_ready = 1'b0;
  wire [`SMB_CTX_W-1:0] d2h_pg_ctx;
  wire [`SMB_PG_W-1:0] d2h_pg_data;

  wire ar_valid;
  logic ar_ready = 1'b0;
  wire [`SMB_MID_W-1:0] ar_id;
  wire [`SMB_HADDR_W-1:0] ar_addr;
  wire [`SMB_LEN_W-1:0] ar_len;
  logic r_valid = 1'b0;
  logic [`SMB_DATA_W-1:0] r_data = '0;
  logic r_last = 1'b0;
  logic [1:0] r_resp = 2'b00;
  logic r_poison = 1'b0;

  wire ev_valid;
  wire [`SMB_EV_W-1:0] ev_data;
  wire idle;

  smb_dptr dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .qsc_stop       (qsc_stop),
      .qsc_clear      (qsc_clear),
      .h2d_walk_valid (h2d_walk_valid),
      .h2d_walk_ready (h2d_walk_ready),
      .h2d_walk_stream(h2d_walk_stream),
      .h2d_walk_xfer  (h2d_walk_xfer),
      .h2d_pg_room    (h2d_pg_room),
      .h2d_pg_valid   (h2d_pg_valid),
      .h2d_pg_ready   (h2d_pg_ready),
      .h2d_pg_stream  (h2d_pg_stream),
      .h2d_pg_data    (h2d_pg_data),
      .d2h_walk_valid (d2h_walk_valid),
      .d2h_walk_ready (d2h_walk_ready),
      .d2h_walk_ctx   (d2h_walk_ctx),
      .d2h_walk_xfer  (d2h_walk_xfer),
      .d2h_pg_room    (d2h_pg_room),
      .d2h_pg_valid   (d2h_pg_valid),
      .d2h_pg_ready   (d2h_pg_ready),
      .d2h_pg_ctx     (d2h_pg_ctx),
      .d2h_pg_data    (d2h_pg_data),
      .ar_valid       (ar_valid),
      .ar_ready       (ar_ready),
      .ar_id          (ar_id),
      .ar_addr        (ar_addr),
      .ar_len         (ar_len),
      .r_valid        (r_valid),
      .r_data         (r_data),
      .r_last         (r_last),
      .r_resp         (r_resp),
      .r_poison       (r_poison),
      .ev_valid       (ev_valid),
      .ev_data        (ev_data),
      .idle           (idle)
  );

  always #5 clk = ~clk;

  // Sparse host memory of 8-byte words, with failing lines
  logic [63:0] host_mem[logic [63:0]];
  int line_failures[logic [63:0]];

  function automatic logic [63:0] mem_read(logic [63:0] addr);
    if (host_mem.exists(addr)) return host_mem[addr];
    return {$urandom, $urandom};
  endfunction

  function automatic bit line_dead(logic [63:0] addr);
    logic [63:0] line = {addr[63:6], 6'b000000};
    return line_failures.exists(line) && line_failures[line] >= 2;
  endfunction

  // Expected page request
  typedef struct {
    logic [63:0] addr;
    int len;
    int offset;
    bit last;
    bit err;
    logic [10:0] status;
  } page_t;

  class transfer_t;
    int id;
    int walker;
    logic [63:0] prp1;
    logic [63:0] prp2;
    int bytes;
    int offset;
    logic [1:0] psdt;
    page_t expected[$];
    bit failed;
    int received;

    function logic [`SMB_XF_W-1:0] record();
      logic [`SMB_XF_W-1:0] value = '0;
      value[`SMB_XF_TAG] = 10'(id);
      value[`SMB_XF_QID] = 8'(walker);
      value[`SMB_XF_PSDT] = psdt;
      value[`SMB_XF_BYTES] = 18'(bytes);
      value[`SMB_XF_OFFSET] = 18'(offset);
      value[`SMB_XF_PRP1] = prp1;
      value[`SMB_XF_PRP2] = prp2;
      value[`SMB_XF_REFTAG] = $urandom;
      value[`SMB_XF_APPTAG] = 16'($urandom);
      return value;
    endfunction
  endclass

  // Reference model: PRP entries of a command, read as the host laid them out
  function automatic void model_pages(transfer_t t);
    int off1 = int'(t.prp1[11:0]);
    int total = t.offset + t.bytes;
    int pages = (off1 + total + PageBytes - 1) / PageBytes;
    int position = off1 + t.offset;
    int first_index = (position / PageBytes > 1) ? position / PageBytes : 1;
    int finish = off1 + total;
    logic [63:0] pointers[$];
    int stop_page = -1;
    logic [10:0] stop_status;
    logic [63:0] cursor;
    page_t page;

    // Collect the data page pointers up to the first fault
    pointers.push_back(t.prp1);
    if (t.psdt != 2'b00) begin
      stop_page   = 0;
      stop_status = `SMB_ST_INVALID_FIELD;
    end else if (pages == 2) begin
      pointers.push_back(t.prp2);
    end else if (pages > 2 && t.prp2[2:0] != 3'b000) begin
      stop_page   = 0;
      stop_status = `SMB_ST_PRP_OFFSET;
    end else if (pages > 2) begin
      cursor = t.prp2;
      for (int index = 1; index < pages; index++) begin
        if (cursor[11:0] == 12'hFF8 && index < pages - 1) begin
          if (line_dead(cursor)) begin
            stop_page   = index;
            stop_status = `SMB_ST_DATA_XFER_ERROR;
            break;
          end
          cursor = mem_read(cursor);
          if (cursor[11:0] != 12'h000) begin
            stop_page   = index;
            stop_status = `SMB_ST_PRP_OFFSET;
            break;
          end
        end
        if (index >= first_index && line_dead(cursor)) begin
          stop_page   = index;
          stop_status = `SMB_ST_DATA_XFER_ERROR;
          break;
        end
        pointers.push_back(mem_read(cursor));
        cursor += 8;
      end
    end

    // An empty walk still ends with one page
    if (t.bytes == 0) begin
      page.addr = {t.prp1[63:12], 12'(position)};
      page.len = 0;
      page.offset = t.offset;
      page.last = 1'b1;
      page.err = (t.psdt != 2'b00);
      page.status = page.err ? `SMB_ST_INVALID_FIELD : `SMB_ST_SUCCESS;
      t.expected.push_back(page);
      return;
    end

    // Cut the transfer into host pages
    while (position < finish) begin
      int index = position / PageBytes;
      int boundary = (index + 1) * PageBytes;
      int stop = (finish < boundary) ? finish : boundary;
      page.offset = position - off1;
      if ((stop_page >= 0 && index >= stop_page) || (index > 0 && pointers[index][11:0] != 12'h000)) begin
        page.addr = '0;
        page.len = 0;
        page.last = 1'b1;
        page.err = 1'b1;
        page.status = (stop_page >= 0 && index >= stop_page) ? stop_status : `SMB_ST_PRP_OFFSET;
        if (stop_page == 0) page.offset = t.offset;
        t.expected.push_back(page);
        return;
      end
      page.addr = {pointers[index][63:12], 12'(position)};
      page.len = stop - position;
      page.last = (stop == finish);
      page.err = 1'b0;
      page.status = `SMB_ST_SUCCESS;
      t.expected.push_back(page);
      position = stop;
    end
  endfunction

  // Lay out a random transfer and its PRP list in host memory
  int next_id = 0;
  int region = 0;

  function automatic logic [63:0] data_page();
    return {12'h0, 20'($urandom), $urandom & 32'hFFFF_F000};
  endfunction

  function automatic transfer_t build(int walker, int bytes, int prp1_offset, int list_slot,
                                      int move_offset, int fault);
    transfer_t t = new();
    int off1 = prp1_offset;
    int total;
    int pages;
    int entries;
    int slots;
    logic [63:0] list_page = 64'h0000_0040_0000_0000 + 64'(region) * 64'h4000;
    logic [63:0] next_list = list_page + 64'h2000;
    logic [63:0] cursor;
    region++;
    t.id = next_id % 1024;
    next_id++;
    t.walker = walker;
    t.bytes = bytes;
    t.offset = move_offset;
    t.psdt = 2'b00;
    t.prp1 = data_page() | 64'(off1);
    total = move_offset + bytes;
    pages = (off1 + total + PageBytes - 1) / PageBytes;
    entries = pages - 1;
    if (pages <= 1) begin
      t.prp2 = {$urandom, $urandom};
    end else if (pages == 2) begin
      t.prp2 = data_page();
    end else begin
      t.prp2 = list_page + 64'(8 * list_slot);
      slots  = 512 - list_slot;
      cursor = t.prp2;
      for (int index = 0; index < entries; index++) begin
        if (cursor[11:0] == 12'hFF8 && index < entries - 1) begin
          host_mem[cursor] = next_list;
          cursor = next_list;
        end
        host_mem[cursor] = data_page();
        cursor += 8;
      end
    end
    case (fault)
      1: t.psdt = 2'b01;
      2: if (pages == 2) t.prp2 |= 64'(1) << $urandom_range(2, 11);
      3: if (pages > 2) t.prp2 |= 64'h4;
      4: if (pages > 3) host_mem[t.prp2+8] |= 64'h800 >> $urandom_range(0, 9);
      5: if (pages > 2) line_failures[{t.prp2[63:6], 6'b0}] = 1;
      6: if (pages > 2) line_failures[{t.prp2[63:6], 6'b0}] = 2;
      7: if (entries > slots) host_mem[{t.prp2[63:12], 12'hFF8}] |= 64'(1) << $urandom_range(2, 11);
      8: if (entries > slots) line_failures[{next_list[63:6], 6'b0}] = 2;
      9: if (entries > slots) line_failures[{next_list[63:6], 6'b0}] = 1;
      10: if (pages > 3) host_mem[t.prp2+8] |= 64'h800;
      11: if (pages == 2) t.prp2 |= 64'h800;
      default: ;
    endcase
    model_pages(t);
    return t;
  endfunction

  // Host read agent: in-order returns with random latency and faults
  int lat_min = 2;
  int lat_max = 40;
  int ar_ready_pct = 80;
  typedef struct {
    logic [63:0] addr;
    longint due;
  } read_t;
  read_t reads[$];
  longint now = 0;
  longint last_due = 0;
  int outstanding = 0;
  int list_reads = 0;
  int bad_beats = 0;

  always @(posedge clk) begin
    now <= now + 1;
    r_valid <= 1'b0;
    if (!rst_n) begin
      reads.delete();
      outstanding = 0;
      ar_ready <= 1'b0;
    end else begin
      if (ar_valid && ar_ready) begin
        read_t item;
        if (ar_id !== `SMB_ID_LIST) $error("list read with ID %0d", ar_id);
        if (ar_len !== '0) $error("list read of %0d beats", ar_len + 1);
        if (ar_addr[5:0] !== 6'b0) $error("list read at unaligned %h", ar_addr);
        item.addr = ar_addr;
        item.due  = now + $urandom_range(lat_min, lat_max);
        if (item.due <= last_due) item.due = last_due + 1;
        last_due = item.due;
        reads.push_back(item);
        outstanding++;
        list_reads++;
      end
      if (reads.size() != 0 && reads[0].due <= now) begin
        automatic read_t item = reads.pop_front();
        automatic logic [511:0] beat;
        automatic bit fail = 1'b0;
        for (int k = 0; k < 8; k++) beat[64*k+:64] = mem_read(item.addr + 64'(8 * k));
        if (line_failures.exists(item.addr) && line_failures[item.addr] > 0) begin
          fail = 1'b1;
          if (line_failures[item.addr] == 1) line_failures[item.addr] = 0;
          bad_beats++;
        end
        r_valid  <= 1'b1;
        r_data   <= beat;
        r_last   <= 1'b1;
        r_resp   <= (fail && $urandom_range(0, 1)) ? `SMB_RESP_SLVERR : `SMB_RESP_OKAY;
        r_poison <= fail;
        outstanding--;
      end
      ar_ready <= ($urandom_range(0, 99) < ar_ready_pct);
    end
  end

  // Walkers, their queued transfers and page credits
  transfer_t queued[NumWalker][$];
  transfer_t current[NumWalker];
  int credit[NumWalker];
  int passed = 0;
  int failed = 0;
  int pg_ready_pct = 80;
  bit pages_held = 1'b0;
  int credit_pct = 50;
  longint last_progress = 0;

  function automatic void finish_transfer(transfer_t t);
    if (t.failed || t.expected.size() != 0) failed++;
    else passed++;
  endfunction

  function automatic void check_page(int walker, logic [`SMB_PG_W-1:0] data);
    transfer_t t = current[walker];
    page_t exp;
    last_progress = now;
    if (credit[walker] <= 0) begin
      $error("walker %0d sent a page without room", walker);
      failed++;
    end
    credit[walker]--;
    if (t == null) begin
      $error("walker %0d sent a page with no walk", walker);
      failed++;
      return;
    end
    if (t.expected.size() == 0) begin
      $error("walker %0d: page past the end of transfer %0d", walker, t.id);
      t.failed = 1'b1;
      return;
    end
    exp = t.expected.pop_front();
    if (data[`SMB_PG_ERR] !== exp.err || data[`SMB_PG_LAST] !== exp.last ||
        data[`SMB_PG_OFFSET] !== 18'(exp.offset) ||
        (!exp.err && (data[`SMB_PG_ADDR] !== exp.addr || data[`SMB_PG_LEN] !== 13'(exp.len))) ||
        (exp.err && data[`SMB_PG_STATUS] !== exp.status)) begin
      if (!t.failed)
        $error(
            "walker %0d transfer %0d: page addr %h len %0d off %0d last %b err %b st %h, expected %h %0d %0d %b %b %h",
            walker,
            t.id,
            data[`SMB_PG_ADDR],
            data[`SMB_PG_LEN],
            data[`SMB_PG_OFFSET],
            data[`SMB_PG_LAST],
            data[`SMB_PG_ERR],
            data[`SMB_PG_STATUS],
            exp.addr,
            exp.len,
            exp.offset,
            exp.last,
            exp.err,
            exp.status
        );
      t.failed = 1'b1;
    end
    if (data[`SMB_PG_LAST]) begin
      finish_transfer(t);
      current[walker] = null;
    end
  endfunction

  // Drive walks, credits and ready; check pages
  always @(posedge clk) begin
    if (!rst_n) begin
      h2d_walk_valid <= 1'b0;
      d2h_walk_valid <= 1'b0;
      h2d_pg_ready <= 1'b0;
      d2h_pg_ready <= 1'b0;
      h2d_pg_room <= '0;
      d2h_pg_room <= '0;
    end else begin
      int pick;
      // Take pages
      if (h2d_pg_valid && h2d_pg_ready) check_page(int'(h2d_pg_stream), h2d_pg_data);
      if (d2h_pg_valid && d2h_pg_ready) check_page(NumStream + int'(d2h_pg_ctx), d2h_pg_data);

      // Start walks
      if (h2d_walk_valid && h2d_walk_ready) begin
        current[h2d_walk_stream] = queued[h2d_walk_stream].pop_front();
      end
      if (d2h_walk_valid && d2h_walk_ready) begin
        current[NumStream+d2h_walk_ctx] = queued[NumStream+d2h_walk_ctx].pop_front();
      end
      if (!(h2d_walk_valid && !h2d_walk_ready)) begin
        h2d_walk_valid <= 1'b0;
        pick = $urandom_range(0, NumStream - 1);
        for (int k = 0; k < NumStream; k++) begin
          automatic int w = (pick + k) % NumStream;
          if (current[w] == null && queued[w].size() != 0 &&
              !(h2d_walk_valid && h2d_walk_ready && h2d_walk_stream == w)) begin
            h2d_walk_valid  <= 1'b1;
            h2d_walk_stream <= w[`SMB_STREAM_W-1:0];
            h2d_walk_xfer   <= queued[w][0].record();
            break;
          end
        end
      end
      if (!(d2h_walk_valid && !d2h_walk_ready)) begin
        d2h_walk_valid <= 1'b0;
        pick = $urandom_range(0, NumCtx - 1);
        for (int k = 0; k < NumCtx; k++) begin
          automatic int c = (pick + k) % NumCtx;
          if (current[NumStream+c] == null && queued[NumStream+c].size() != 0 &&
              !(d2h_walk_valid && d2h_walk_ready && d2h_walk_ctx == c)) begin
            d2h_walk_valid <= 1'b1;
            d2h_walk_ctx   <= c[`SMB_CTX_W-1:0];
            d2h_walk_xfer  <= queued[NumStream+c][0].record();
            break;
          end
        end
      end

      // Grant page credits, at most two per walker
      for (int w = 0; w < NumWalker; w++) begin
        if (credit[w] < 2 && $urandom_range(0, 99) < credit_pct) credit[w]++;
      end
      for (int w = 0; w < NumStream; w++) h2d_pg_room[w] <= (credit[w] > 0);
      for (int c = 0; c < NumCtx; c++) d2h_pg_room[c] <= (credit[NumStream+c] > 0);
      h2d_pg_ready <= !pages_held && ($urandom_range(0, 99) < pg_ready_pct);
      d2h_pg_ready <= !pages_held && ($urandom_range(0, 99) < pg_ready_pct);
    end
  end

  // Check reset, stop and idle rules
  logic rst_n_last = 1'b1;
  always @(posedge clk) begin
    rst_n_last <= rst_n;
    if (!rst_n) begin
      if (h2d_walk_ready || d2h_walk_ready) begin
        $error("walk taken during reset");
        failed++;
      end
      if (!rst_n_last && (h2d_pg_valid || d2h_pg_valid || ar_valid || ev_valid)) begin
        $error("output valid during reset");
        failed++;
      end
    end else begin
      if (outstanding > 0 && idle) begin
        $error("idle with %0d list reads outstanding", outstanding);
        failed++;
      end
      if (qsc_stop && $rose(ar_valid)) begin
        $error("list read started during stop");
        failed++;
      end
    end
  end

  // Count events by code
  int retry_events = 0;
  int fail_events = 0;
  always @(posedge clk) begin
    if (rst_n && ev_valid) begin
      if (ev_data[`SMB_EV_CODE] == `SMB_EVC_LIST_RETRY) retry_events++;
      else if (ev_data[`SMB_EV_CODE] == `SMB_EVC_LIST_FAIL) fail_events++;
      else $error("unexpected event code %h", ev_data[`SMB_EV_CODE]);
    end
  end

  // Stop a hung run
  always @(posedge clk) begin
    if (now > WatchdogCycles) $fatal(1, "watchdog: run longer than %0d cycles", WatchdogCycles);
    if (rst_n && !qsc_stop && now - last_progress > StallCycles)
      $fatal(1, "watchdog: no page for %0d cycles", StallCycles);
  end

  function automatic bit all_done();
    for (int w = 0; w < NumWalker; w++) begin
      if (current[w] != null || queued[w].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_done();
    last_progress = now;
    while (!all_done()) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  function automatic void enqueue(transfer_t t);
    queued[t.walker].push_back(t);
  endfunction

  // Draw a transfer of 512 bytes to 128 KiB
  function automatic transfer_t random_transfer(int walker, int fault_pct);
    int bytes = 512 * $urandom_range(1, 256);
    int off1 = ($urandom_range(0, 3) == 0) ? 0 : 4 * $urandom_range(0, 1023);
    int slot;
    int move_offset = 0;
    int fault = 0;
    int entries;
    if ($urandom_range(0, 9) == 0) begin
      move_offset = 512 * $urandom_range(0, 255);
      if (move_offset + bytes > `SMB_MDTS_BYTES) bytes = `SMB_MDTS_BYTES - move_offset;
    end
    entries = (off1 + move_offset + bytes + PageBytes - 1) / PageBytes - 1;
    case ($urandom_range(
        0, 3
    ))
      0: slot = 0;
      1: slot = $urandom_range(0, 511);
      default: slot = 512 - entries + $urandom_range(0, 3) - 1;
    endcase
    if (slot < 0) slot = 0;
    if (slot > 511) slot = 511;
    if ($urandom_range(0, 99) < fault_pct) fault = $urandom_range(1, 11);
    return build(walker, bytes, off1, slot, move_offset, fault);
  endfunction

  // Run directed corner cases
  task automatic directed();
    int start_passed = passed;
    int start_retry = retry_events;
    int start_fail = fail_events;
    // PRP1 only, PRP1 plus page, list, exact fit, chain with offset, chain-only first page
    enqueue(build(0, 512, 0, 0, 0, 0));
    enqueue(build(0, 4096, 0, 0, 0, 0));
    enqueue(build(0, 4096, 4, 0, 0, 0));
    enqueue(build(0, 8192, 0, 0, 0, 0));
    enqueue(build(0, 131072, 0, 0, 0, 0));
    enqueue(build(8, 131072, 512, 480, 0, 0));
    enqueue(build(8, 131072, 512, 481, 0, 0));
    enqueue(build(9, 131072, 3072, 510, 0, 0));
    enqueue(build(9, 131072, 3072, 511, 0, 0));
    enqueue(build(1, 65536, 4092, 511, 0, 0));
    enqueue(build(4, 0, 256, 0, 0, 0));
    enqueue(build(4, 0, 0, 0, 8192, 0));
    wait_done();
    $display("  directed layouts: %0d passed", passed - start_passed);

    // Moves that start mid-list, before and past the chain
    enqueue(build(2, 4096, 512, 490, 8192, 0));
    enqueue(build(2, 8192, 512, 490, 118784, 0));
    enqueue(build(2, 1024, 512, 490, 122880, 0));
    enqueue(build(10, 4096, 0, 511, 126976, 0));
    enqueue(build(10, 512, 2048, 500, 65536 + 512, 0));
    enqueue(build(11, 8192, 512, 490, 89600, 0));
    enqueue(build(11, 118784, 512, 490, 8192, 0));
    wait_done();
    $display("  directed moves: %0d passed", passed - start_passed);

    // Faults: SGL, bad offsets, list read retry and failure
    for (int fault = 1; fault <= 11; fault++) begin
      enqueue(build(
              (fault % 2 == 0) ? 3 : 11,
              (fault == 2 || fault == 11) ? 4096 : 131072,
              512,
              (fault >= 7) ? 490 : 16,
              0,
              fault
              ));
      wait_done();
      repeat (50) @(posedge clk);
    end
    $display("  directed faults: %0d passed, %0d retry and %0d fail events", passed - start_passed,
             retry_events - start_retry, fail_events - start_fail);
    // Faults 5 and 9 retry and recover, faults 6 and 8 retry then fail
    if (retry_events - start_retry != 4 || fail_events - start_fail != 2) begin
      $error("list events: %0d retry, %0d fail, expected 4 and 2", retry_events - start_retry,
             fail_events - start_fail);
      failed++;
    end else begin
      passed++;
    end
  endtask

  task automatic random_traffic(int count, int fault_pct);
    for (int n = 0; n < count; n++) begin
      int w = $urandom_range(0, NumWalker - 1);
      enqueue(random_transfer(w, fault_pct));
    end
    wait_done();
  endtask

  // Reset in the middle of walks, then walk at once
  task automatic reset_mid_walk();
    for (int n = 0; n < 24; n++) enqueue(random_transfer($urandom_range(0, NumWalker - 1), 5));
    repeat ($urandom_range(20, 600)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int w = 0; w < NumWalker; w++) begin
      current[w] = null;
      queued[w].delete();
      credit[w] = 0;
    end
    // Queue before release, so a walk is offered in the first cycle out of reset
    enqueue(build(0, 65536, 1024, 500, 0, 0));
    enqueue(build(8, 16384, 0, 0, 0, 0));
    #1;
    h2d_walk_valid = 1'b1;
    h2d_walk_stream = '0;
    h2d_walk_xfer = queued[0][0].record();
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (current[0] == null) begin
      $error("walk refused in the first cycle after reset");
      failed++;
    end
    wait_done();
  endtask

  // Stop with list reads in flight, wait for idle, clear, then walk again
  task automatic stop_and_clear();
    int saved_min = lat_min;
    int saved_max = lat_max;
    lat_min = 200;
    lat_max = 320;
    for (int w = 0; w < NumWalker; w++) enqueue(build(w, 131072, 0, 0, 0, 0));
    repeat (30) @(posedge clk);
    qsc_stop <= 1'b1;
    @(posedge clk);
    while (!idle) @(posedge clk);
    if (outstanding != 0) begin
      $error("idle with reads outstanding");
      failed++;
    end
    // Hold pages as a quiesced data unit would
    pages_held = 1'b1;
    repeat (2) @(posedge clk);
    qsc_clear <= 1'b1;
    @(posedge clk);
    qsc_clear <= 1'b0;
    for (int w = 0; w < NumWalker; w++) begin
      current[w] = null;
      queued[w].delete();
    end
    @(posedge clk);
    pages_held = 1'b0;
    qsc_stop <= 1'b0;
    lat_min = saved_min;
    lat_max = saved_max;
    for (int w = 0; w < NumWalker; w++) enqueue(build(w, 32768, 4 * w, 505, 0, 0));
    wait_done();
    passed++;
  endtask

  initial begin
    for (int w = 0; w < NumWalker; w++) credit[w] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("directed cases");
    directed();
    $display("  %0d passed, %0d failed", passed, failed);

    $display("random transfers, many walkers, short latency");
    random_traffic(300, 0);
    $display("  %0d passed, %0d failed", passed, failed);

    $display("random transfers with faults and host latency of 320 cycles");
    lat_min = 280;
    lat_max = 360;
    random_traffic(200, 20);
    $display("  %0d passed, %0d failed", passed, failed);

    $display("heavy backpressure");
    lat_min = 1;
    lat_max = 80;
    pg_ready_pct = 30;
    credit_pct = 10;
    ar_ready_pct = 30;
    random_traffic(150, 10);
    pg_ready_pct = 80;
    credit_pct   = 50;
    ar_ready_pct = 80;
    $display("  %0d passed, %0d failed", passed, failed);

    $display("reset in mid-walk");
    for (int n = 0; n < 4; n++) reset_mid_walk();
    $display("  %0d passed, %0d failed", passed, failed);

    $display("stop, idle and clear");
    stop_and_clear();
    $display("  %0d passed, %0d failed", passed, failed);

    $display("%0d list reads, %0d faulted beats", list_reads, bad_beats);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "smb_dptr unit test failed");
    $finish;
  end

endmodule
