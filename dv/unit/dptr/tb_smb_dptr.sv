// Data pointer walker unit testbench

`include "smb_defs.vh"

module tb_smb_dptr;

  localparam int NumStream = `SMB_NSTREAM;
  localparam int NumCtx = `SMB_NCTX;
  localparam int NumWalker = NumStream + NumCtx;
  localparam int CopyWalker = NumWalker;
  localparam int NumAll = NumWalker + 1;
  localparam int PageBytes = 4096;
  localparam int WatchdogCycles = 3_000_000;
  localparam int StallCycles = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic qsc_stop = 1'b0;
  logic qsc_clear = 1'b0;

  logic h2d_walk_valid = 1'b0;
  wire [NumStream-1:0] h2d_walk_free;
  logic [`SMB_STREAM_W-1:0] h2d_walk_stream = '0;
  wire h2d_walk_ready = h2d_walk_free[h2d_walk_stream];
  logic [`SMB_XF_W-1:0] h2d_walk_xfer = '0;
  logic [NumStream-1:0] h2d_pg_room = '0;
  wire h2d_pg_valid;
  logic h2d_pg_ready = 1'b0;
  wire [`SMB_STREAM_W-1:0] h2d_pg_stream;
  wire [`SMB_PG_W-1:0] h2d_pg_data;
  logic [NumStream-1:0] h2d_rewalk_valid = '0;
  logic [`SMB_REWALK_W-1:0] h2d_rewalk_offset = '0;
  wire [NumStream-1:0] h2d_rewalk_done;

  logic d2h_walk_valid = 1'b0;
  wire [NumCtx-1:0] d2h_walk_free;
  logic [`SMB_CTX_W-1:0] d2h_walk_ctx = '0;
  wire d2h_walk_ready = d2h_walk_free[d2h_walk_ctx];
  logic [`SMB_XF_W-1:0] d2h_walk_xfer = '0;
  logic [NumCtx-1:0] d2h_pg_room = '0;
  wire d2h_pg_valid;
  logic d2h_pg_ready = 1'b0;
  wire [`SMB_CTX_W-1:0] d2h_pg_ctx;
  wire [`SMB_PG_W-1:0] d2h_pg_data;

  logic cp_walk_valid = 1'b0;
  wire cp_walk_ready;
  logic [`SMB_XF_W-1:0] cp_walk_xfer = '0;
  logic cp_pg_room = 1'b0;
  wire cp_pg_valid;
  logic cp_pg_ready = 1'b0;
  wire [`SMB_PG_W-1:0] cp_pg_data;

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
      .h2d_walk_ready (h2d_walk_free),
      .h2d_walk_stream(h2d_walk_stream),
      .h2d_walk_xfer  (h2d_walk_xfer),
      .h2d_pg_room    (h2d_pg_room),
      .h2d_pg_valid   (h2d_pg_valid),
      .h2d_pg_ready   ({NumStream{h2d_pg_ready}}),
      .h2d_pg_stream  (h2d_pg_stream),
      .h2d_pg_data    (h2d_pg_data),
      .h2d_rewalk_valid (h2d_rewalk_valid),
      .h2d_rewalk_offset(h2d_rewalk_offset),
      .h2d_rewalk_done  (h2d_rewalk_done),
      .d2h_walk_valid (d2h_walk_valid),
      .d2h_walk_ready (d2h_walk_free),
      .d2h_walk_ctx   (d2h_walk_ctx),
      .d2h_walk_xfer  (d2h_walk_xfer),
      .d2h_pg_room    (d2h_pg_room),
      .d2h_pg_valid   (d2h_pg_valid),
      .d2h_pg_ready   ({NumCtx{d2h_pg_ready}}),
      .d2h_pg_ctx     (d2h_pg_ctx),
      .d2h_pg_data    (d2h_pg_data),
      .cp_walk_valid  (cp_walk_valid),
      .cp_walk_ready  (cp_walk_ready),
      .cp_walk_xfer   (cp_walk_xfer),
      .cp_pg_room     (cp_pg_room),
      .cp_pg_valid    (cp_pg_valid),
      .cp_pg_ready    (cp_pg_ready),
      .cp_pg_data     (cp_pg_data),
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
    bit bucket;
    bit meta;
  } page_t;

  class transfer_t;
    int id;
    int walker;
    logic [63:0] prp1;
    logic [63:0] prp2;
    int bytes;
    int offset;
    logic [1:0] psdt;
    int total;
    bit move;
    bit meta;
    bit tuple16;
    logic [1:0] pitype;
    logic [1:0] pif;
    bit pract;
    bit lba4k;
    logic [63:0] mptr;
    page_t expected[$];
    bit failed;
    int received;
    transfer_t origin;
    int restart_count;

    function logic [`SMB_XF_W-1:0] record();
      logic [`SMB_XF_W-1:0] value = '0;
      value[`SMB_XF_TAG] = 10'(id);
      value[`SMB_XF_QID] = 8'(walker);
      value[`SMB_XF_PSDT] = psdt;
      value[`SMB_XF_BYTES] = 18'(bytes);
      value[`SMB_XF_OFFSET] = 18'(offset);
      value[`SMB_XF_PRP1] = prp1;
      value[`SMB_XF_PRP2] = prp2;
      value[`SMB_XF_MOVE] = move;
      value[`SMB_XF_TOTAL] = 18'(total);
      value[`SMB_XF_META] = meta;
      value[`SMB_XF_TUPLE16] = tuple16;
      value[`SMB_XF_PIF] = pif;
      value[`SMB_XF_PITYPE] = pitype;
      value[`SMB_XF_PRACT] = pract;
      value[`SMB_XF_LBA4K] = lba4k;
      value[`SMB_XF_MPTR] = mptr;
      value[`SMB_XF_SRT] = 80'({$urandom, $urandom, $urandom});
      value[`SMB_XF_APPTAG] = 16'($urandom);
      return value;
    endfunction
  endclass

  // Reference model: PRP entries of a command, read as the host laid them out
  function automatic void model_pages(transfer_t t);
    int off1 = int'(t.prp1[11:0]);
    int total = (t.total != 0) ? t.total : t.offset + t.bytes;
    int pages = (off1 + total + PageBytes - 1) / PageBytes;
    int needed = (off1 + t.offset + t.bytes + PageBytes - 1) / PageBytes;
    int position = off1 + t.offset;
    int first_index = (position / PageBytes > 1) ? position / PageBytes : 1;
    int finish = off1 + t.offset + t.bytes;
    logic [63:0] pointers[$];
    int stop_page = -1;
    logic [10:0] stop_status;
    logic [63:0] cursor;
    page_t page;

    // Metadata comes first
    void'(model_meta(t));

    // Collect the data page pointers up to the first fault
    pointers.push_back(t.prp1);
    if (pages == 2) begin
      pointers.push_back(t.prp2);
    end else if (pages > 2 && t.prp2[2:0] != 3'b000) begin
      stop_page   = 0;
      stop_status = `SMB_ST_PRP_OFFSET;
    end else if (pages > 2) begin
      cursor = t.prp2;
      for (int index = 1; index < needed; index++) begin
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
      page.err = 1'b0;
      page.status = `SMB_ST_SUCCESS;
      page.bucket = 1'b0;
      page.meta = 1'b0;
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
        page.bucket = 1'b0;
        page.meta = 1'b0;
        if (stop_page == 0) page.offset = t.offset;
        t.expected.push_back(page);
        return;
      end
      page.addr = {pointers[index][63:12], 12'(position)};
      page.len = stop - position;
      page.last = (stop == finish);
      page.err = 1'b0;
      page.status = `SMB_ST_SUCCESS;
      page.bucket = 1'b0;
      page.meta = 1'b0;
      t.expected.push_back(page);
      position = stop;
    end
  endfunction

  // Lay out a random transfer and its PRP list in host memory
  int next_id = 0;
  int region = 0;

  // Reference model: metadata and SGL rules of the interface specification
  int straddled = 0;
  int meta_straddled = 0;
  int one_byte_pieces = 0;
  int crossing_blocks = 0;
  int sgl_errors[logic [10:0]];
  logic [10:0] planned_errors[6] = '{
      `SMB_ST_SGL_TYPE,
      `SMB_ST_SGL_COUNT,
      `SMB_ST_SGL_OFFSET,
      `SMB_ST_SGL_DATA_LEN,
      `SMB_ST_SGL_META_LEN,
      `SMB_ST_DATA_XFER_ERROR
  };
  function automatic bit host_meta(transfer_t t);
    return !t.move && t.meta && (t.pitype == 2'd0 || !t.pract) && (t.walker != CopyWalker);
  endfunction

  function automatic int meta_bytes(transfer_t t);
    return (t.tuple16 ? 16 : 8) * (t.lba4k ? t.bytes / 4096 : t.bytes / 512);
  endfunction

  function automatic logic [127:0] desc_read(logic [63:0] addr);
    return {mem_read(addr + 8), mem_read(addr)};
  endfunction

  function automatic bit desc_dead(logic [63:0] addr);
    return line_dead(addr) || line_dead(addr + 8);
  endfunction

  function automatic void push_page(transfer_t t, logic [63:0] addr, int len, int offset, bit last,
                                    bit bucket, bit meta);
    page_t page;
    page.addr = addr;
    page.len = len;
    page.offset = offset;
    page.last = last;
    page.err = 1'b0;
    page.status = `SMB_ST_SUCCESS;
    page.bucket = bucket;
    page.meta = meta;
    t.expected.push_back(page);
  endfunction

  function automatic void push_error(transfer_t t, int offset, logic [10:0] status);
    page_t page;
    if (sgl_errors.exists(status)) sgl_errors[status]++;
    else sgl_errors[status] = 1;
    page.addr = '0;
    page.len = 0;
    page.offset = offset;
    page.last = 1'b1;
    page.err = 1'b1;
    page.status = status;
    page.bucket = 1'b0;
    page.meta = 1'b0;
    t.expected.push_back(page);
  endfunction

  // Draw the metadata entry size (0 for either) and a PI format that fits it
  function automatic void draw_format(transfer_t t, int entry);
    t.tuple16 = (entry == 16) || (entry == 0 && $urandom_range(0, 1) == 1);
    t.pitype = 2'($urandom_range(0, 3));
    t.pif = (t.pitype == 2'd0 || !t.tuple16) ? `SMB_PIF_16 : 2'($urandom_range(1, 2));
  endfunction

  // The metadata page, or an error page that ends the walk (returns 0)
  function automatic bit model_meta(transfer_t t);
    logic [127:0] desc;
    if (!host_meta(t)) return 1'b1;
    if (t.psdt != 2'b10) begin
      push_page(t, t.mptr, meta_bytes(t), 0, 1'b0, 1'b0, 1'b1);
      return 1'b1;
    end
    if (desc_dead(t.mptr)) begin
      push_error(t, t.offset, `SMB_ST_DATA_XFER_ERROR);
      return 1'b0;
    end
    desc = desc_read(t.mptr);
    if (t.mptr[5:3] == 3'd7) meta_straddled++;
    if (desc[127:124] != 4'h0 || desc[123:120] != 4'h0) begin
      push_error(t, t.offset, `SMB_ST_SGL_TYPE);
      return 1'b0;
    end
    if (longint'(desc[95:64]) < longint'(meta_bytes(t))) begin
      push_error(t, t.offset, `SMB_ST_SGL_META_LEN);
      return 1'b0;
    end
    push_page(t, desc[63:0], meta_bytes(t), 0, 1'b0, 1'b0, 1'b1);
    return 1'b1;
  endfunction

  // Walk the SGL as the host laid it out
  function automatic void model_sgl(transfer_t t);
    longint skip = t.offset;
    longint need = t.bytes;
    int position = t.offset;
    logic [127:0] desc = {t.prp2, t.prp1};
    logic [63:0] cursor = '0;
    longint left = 0;
    bit in_sgl1 = 1'b1;
    bit last_segment = 1'b1;
    bit write = (t.walker < NumStream) || (t.walker == CopyWalker);
    if (!model_meta(t)) return;
    if (t.bytes == 0) begin
      push_page(t, '0, 0, t.offset, 1'b1, 1'b0, 1'b0);
      return;
    end
    forever begin
      logic [3:0] kind = desc[127:124];
      logic [3:0] subtype = desc[123:120];
      longint len = longint'(desc[95:64]);
      logic [63:0] addr = desc[63:0];
      bit segment_place = in_sgl1 || (left == 0 && !last_segment);
      if (subtype != 4'h0 || kind > 4'h3 || (kind == 4'h1 && write) || (kind >= 4'h2 && !segment_place)) begin
        push_error(t, position, `SMB_ST_SGL_TYPE);
        return;
      end
      if (kind >= 4'h2) begin
        if (len == 0 || len % 16 != 0) begin
          push_error(t, position, `SMB_ST_SGL_COUNT);
          return;
        end
        if (addr[2:0] != 3'b000) begin
          push_error(t, position, `SMB_ST_SGL_OFFSET);
          return;
        end
        cursor = addr;
        left = len / 16;
        last_segment = (kind == 4'h3);
        in_sgl1 = 1'b0;
      end else begin
        if (len > skip) begin
          longint take = len - skip;
          logic [63:0] piece_addr = ((kind == 4'h1) ? 64'd0 : addr) + 64'(skip);
          skip = 0;
          if (take > need) take = need;
          if (take > PageBytes - int'(piece_addr[11:0]) && kind == 4'h0) crossing_blocks++;
          if (take == 1) one_byte_pieces++;
          while (take > 0) begin
            longint room = PageBytes - int'(piece_addr[11:0]);
            longint piece = (take < room) ? take : room;
            need -= piece;
            take -= piece;
            push_page(t, piece_addr, int'(piece), position, (need == 0), (kind == 4'h1), 1'b0);
            position += int'(piece);
            piece_addr += 64'(piece);
          end
          if (need == 0) return;
        end else begin
          skip -= len;
        end
        if (in_sgl1) begin
          push_error(t, position, `SMB_ST_SGL_DATA_LEN);
          return;
        end
      end
      if (left == 0) begin
        push_error(t, position, `SMB_ST_SGL_DATA_LEN);
        return;
      end
      if (desc_dead(cursor)) begin
        push_error(t, position, `SMB_ST_DATA_XFER_ERROR);
        return;
      end
      desc = desc_read(cursor);
      if (cursor[5:3] == 3'd7) straddled++;
      cursor += 16;
      left--;
    end
  endfunction

  // Lay out an SGL in host memory
  int sgl_region = 0;

  typedef struct {
    logic [63:0] addr;
    longint len;
    logic [3:0] kind;
  } block_t;

  function automatic void put_desc(logic [63:0] at, logic [63:0] addr, longint len,
                                   logic [3:0] kind);
    host_mem[at]   = addr;
    host_mem[at+8] = {kind, 4'h0, 24'h0, 32'(len)};
  endfunction

  // Styles: 0 one block, 1 one block per 4 KiB, 2 random blocks, 3 tiny blocks
  function automatic transfer_t build_sgl(
      int walker, int bytes, int move_offset, int total, int style, int fault, bit meta = 1'b0,
      logic [1:0] psdt = 2'b01, bit one_segment = 1'b0, int chain = 0, int entry = 0);
    transfer_t t = new();
    logic [63:0] base = 64'h0000_0080_0000_0000 + 64'(sgl_region) * 64'h1_0000;
    block_t blocks[$];
    int group_sizes[$];
    logic [63:0] seg_addr[$];
    logic [63:0] desc_addr[$];
    logic [63:0] link_addr[$];
    longint covered;
    longint sum = 0;
    int group_max;
    int group_min;
    int index;
    bit write = (walker < NumStream);
    sgl_region++;
    t.id = next_id % 1024;
    next_id++;
    t.walker = walker;
    t.bytes = bytes;
    t.offset = move_offset;
    t.total = total;
    t.move = (move_offset != 0 || total != 0);
    t.psdt = psdt;
    t.meta = meta;
    if (meta) draw_format(t, entry);
    t.pract = 1'b0;
    t.lba4k = meta && (bytes % 4096 == 0) && $urandom_range(0, 1);
    covered = t.move ? ((total != 0) ? total : move_offset + bytes) : bytes;

    // Data blocks that covered the buffer, sometimes with more behind
    while (sum < covered || (blocks.size() != 0 && sum == covered && $urandom_range(
        0, 3
    ) == 0 && style != 1)) begin
      block_t b;
      b.kind = 4'h0;
      case (style)
        0: begin
          b.len  = covered - sum + (($urandom_range(0, 3) == 0) ? $urandom_range(1, 5000) : 0);
          b.addr = {20'h0, $urandom, 12'($urandom)};
        end
        1: begin
          b.len  = PageBytes;
          b.addr = {20'h0, $urandom, 12'h000};
        end
        2: begin
          b.len  = $urandom_range(1, 9000);
          b.addr = {20'h0, $urandom, 12'($urandom)};
        end
        4: begin
          b.len  = 1;
          b.addr = {20'h0, $urandom, 12'($urandom)};
        end
        default: begin
          b.len  = $urandom_range(1, 64);
          b.addr = {20'h0, $urandom, 12'($urandom)};
          if ($urandom_range(0, 7) == 0) b.addr[11:0] = 12'hFFF - 12'($urandom_range(0, 8));
        end
      endcase
      if (style >= 2 && !write && $urandom_range(0, 5) == 0) b.kind = 4'h1;
      if (style >= 2 && $urandom_range(0, 9) == 0) b.len = 0;
      sum += b.len;
      blocks.push_back(b);
    end

    // Group the blocks into segments
    // Keep to 30 segments, which fit the region
    group_max = (style == 1) ? 32 : 6;
    group_min = 1;
    if (blocks.size() > 30) begin
      if (group_max < (blocks.size() + 13) / 14) group_max = (blocks.size() + 13) / 14;
      group_min = group_max / 2;
    end
    if (one_segment) group_max = blocks.size();
    if (one_segment) group_min = group_max;
    if (chain != 0) begin
      group_max = chain;
      group_min = chain;
    end
    index = 0;
    while (index < blocks.size()) begin
      int size = $urandom_range(group_min, group_max);
      if (size > blocks.size() - index) size = blocks.size() - index;
      group_sizes.push_back(size);
      index += size;
    end

    // SGL1 holds the only block, or points to the first segment
    for (int g = 0; g < group_sizes.size(); g++) begin
      seg_addr.push_back(base + 64'(g) * 64'h800 + 64'(8 * $urandom_range(0, 31)));
    end
    if (blocks.size() == 1 && !one_segment && $urandom_range(0, 1) == 0) begin
      t.prp1 = blocks[0].addr;
      t.prp2 = {blocks[0].kind, 4'h0, 24'h0, 32'(blocks[0].len)};
    end else begin
      logic [3:0] kind = (group_sizes.size() == 1 && (one_segment || $urandom_range(
          0, 4
      ) != 0)) ? 4'h3 : 4'h2;
      t.prp1 = seg_addr[0];
      t.prp2 = {kind, 4'h0, 24'h0, 32'(16 * (group_sizes[0] + ((group_sizes.size() > 1) ? 1 : 0)))};
      index = 0;
      for (int g = 0; g < group_sizes.size(); g++) begin
        logic [63:0] at = seg_addr[g];
        for (int k = 0; k < group_sizes[g]; k++) begin
          put_desc(at, blocks[index].addr, blocks[index].len, blocks[index].kind);
          desc_addr.push_back(at);
          at += 16;
          index++;
        end
        if (g + 1 < group_sizes.size()) begin
          int next_len = 16 * (group_sizes[g+1] + ((g + 2 < group_sizes.size()) ? 1 : 0));
          logic [3:0] link = (g + 2 == group_sizes.size() && $urandom_range(
              0, 4
          ) != 0) ? 4'h3 : 4'h2;
          put_desc(at, seg_addr[g+1], next_len, link);
          link_addr.push_back(at);
        end
      end
    end

    // Metadata buffer or its one-descriptor segment
    if (psdt == 2'b10) begin
      logic [63:0] meta_buffer = {20'h0, $urandom, 12'($urandom)};
      t.mptr = base + 64'hFF00 + 64'(8 * $urandom_range(0, 15));
      put_desc(t.mptr, meta_buffer, meta_bytes(t) + (($urandom_range(0, 1
               ) == 0) ? 0 : $urandom_range(1, 64)), 4'h0);
    end else begin
      t.mptr = {20'h0, $urandom, 12'($urandom)};
    end

    // Break one rule
    case (fault)
      1:
      if (desc_addr.size() != 0)
        host_mem[desc_addr[$urandom_range(
            0, desc_addr.size()-1
        )]+8][63:60] = 4'($urandom_range(
            4, 15
        ));
      2:
      if (desc_addr.size() != 0)
        host_mem[desc_addr[$urandom_range(
            0, desc_addr.size()-1
        )]+8][59:56] = 4'($urandom_range(
            1, 15
        ));
      3:
      if (desc_addr.size() != 0)
        host_mem[desc_addr[$urandom_range(
            0, desc_addr.size()-1
        )]+8][63:60] = 4'($urandom_range(
            2, 3
        ));
      4:
      if (desc_addr.size() != 0)
        host_mem[desc_addr[$urandom_range(0, desc_addr.size()-1)]+8][63:60] = 4'h1;
      5:
      if (link_addr.size() != 0) begin
        logic [63:0] at = link_addr[$urandom_range(0, link_addr.size()-1)] + 8;
        host_mem[at][31:0] = ($urandom_range(0, 1) == 0) ? 32'd0 :
            host_mem[at][31:0] | 32'(8 >> $urandom_range(0, 3));
      end else if (t.prp2[63:60] >= 4'h2) begin
        t.prp2[31:0] = 32'd0;
      end
      6:
      if (link_addr.size() != 0)
        host_mem[link_addr[$urandom_range(0, link_addr.size()-1)]][2:0] = 3'($urandom_range(1, 7));
      else if (t.prp2[63:60] >= 4'h2) t.prp1[2:0] = 3'($urandom_range(1, 7));
      7:
      if (desc_addr.size() != 0) begin
        logic [63:0] at = desc_addr[desc_addr.size()-1] + 8;
        longint last_len = blocks[blocks.size()-1].len;
        longint cut = sum - covered + 1;
        if (cut <= last_len)
          host_mem[at][31:0] = 32'(last_len - cut - $urandom_range(0, int'(last_len - cut)));
      end else begin
        t.prp2[31:0] = 32'($urandom_range(0, int'(covered) - 1));
      end
      8:
      if (desc_addr.size() != 0)
        line_failures[{desc_addr[$urandom_range(0, desc_addr.size()-1)][63:6], 6'b0}] = 1;
      9:
      if (desc_addr.size() != 0)
        line_failures[{desc_addr[$urandom_range(0, desc_addr.size()-1)][63:6], 6'b0}] = 2;
      10:
      if (desc_addr.size() != 0)
        line_failures[{desc_addr[desc_addr.size()-1][63:6]+58'd1, 6'b0}] = 2;
      11:
      if (psdt == 2'b10) host_mem[t.mptr+8][63:56] = ($urandom_range(0, 1) == 0) ? 8'h01 : 8'h20;
      12: if (psdt == 2'b10) host_mem[t.mptr+8][31:0] = 32'($urandom_range(0, meta_bytes(t) - 1));
      13:
      if (psdt == 2'b10)
        line_failures[{t.mptr[63:6]+58'(t.mptr[5:3]==3'd7&&$urandom_range(0, 1)), 6'b0}] = 2;
      14: if (psdt == 2'b10) line_failures[{t.mptr[63:6], 6'b0}] = 1;
      15: if (desc_addr.size() != 0) line_failures[{desc_addr[0][63:6], 6'b0}] = 1;
      16: if (desc_addr.size() != 0) line_failures[{desc_addr[0][63:6], 6'b0}] = 2;
      17:
      if (psdt == 2'b10)
        host_mem[t.mptr+8][31:0] = 32'(t.tuple16 ? meta_bytes(t) / 2 : meta_bytes(t) - 8);
      18: if (psdt == 2'b10) host_mem[t.mptr+8][31:0] = 32'(meta_bytes(t));
      default: ;
    endcase
    model_sgl(t);
    return t;
  endfunction

  function automatic logic [63:0] data_page();
    return {12'h0, 20'($urandom), $urandom & 32'hFFFF_F000};
  endfunction

  function automatic transfer_t build(int walker, int bytes, int prp1_offset, int list_slot,
                                      int move_offset, int fault, int buffer = 0, int entry = 0);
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
    t.total = buffer;
    t.move = (move_offset != 0 || buffer != 0);
    t.mptr = {20'h0, $urandom, 12'($urandom)} & ~64'h3;
    t.prp1 = data_page() | 64'(off1);
    total = (buffer != 0) ? buffer : move_offset + bytes;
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
      1:
      if (!t.move && bytes >= 512) begin
        t.meta = 1'b1;
        draw_format(t, entry);
        t.pract = (t.pitype != 0) && $urandom_range(0, 1);
        t.lba4k = (bytes % 4096 == 0) && $urandom_range(0, 1);
      end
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
  int fail_kinds[3] = '{0, 0, 0};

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
        automatic int fail_kind;
        for (int k = 0; k < 8; k++) beat[64*k+:64] = mem_read(item.addr + 64'(8 * k));
        if (line_failures.exists(item.addr) && line_failures[item.addr] > 0) begin
          fail = 1'b1;
          if (line_failures[item.addr] == 1) line_failures[item.addr] = 0;
          bad_beats++;
        end
        r_valid <= 1'b1;
        r_data  <= beat;
        r_last  <= 1'b1;
        // Fail a read by poison, SLVERR or DECERR
        fail_kind = fail ? $urandom_range(1, 3) : 0;
        r_resp <= (fail_kind == 2) ? `SMB_RESP_SLVERR : (fail_kind == 3) ? `SMB_RESP_DECERR : `SMB_RESP_OKAY;
        r_poison <= (fail_kind == 1);
        if (fail_kind != 0) fail_kinds[fail_kind-1]++;
        outstanding--;
      end
      ar_ready <= ($urandom_range(0, 99) < ar_ready_pct);
    end
  end

  // Walkers, their queued transfers and page credits
  transfer_t queued[NumAll][$];
  transfer_t current[NumAll];
  int credit[NumAll];
  int passed = 0;
  int failed = 0;
  int pg_ready_pct = 80;
  bit pages_held = 1'b0;
  bit release_walk = 1'b0;

  // Data movers that take 64 bytes per cycle, for the throughput cases
  localparam int MoverRate = 64;
  localparam int MoverDepth = 8192;
  bit paced = 1'b0;
  int mover[2] = '{0, 0};
  longint moved[2] = '{0, 0};
  int credit_pct = 50;
  longint last_progress = 0;

  // Walk restarts: the chance per cycle to ask, and the pages dropped while waiting
  int restart_pct = 0;
  int restart_at[NumStream];
  bit restarting[NumStream];
  int restarts = 0;
  int restart_drops = 0;

  // Reference model of a restart: the first walk of the transfer from a byte offset,
  // without its metadata page
  function automatic transfer_t restarted(transfer_t from, int skip);
    transfer_t t = (from.origin != null) ? from.origin : from;
    transfer_t r = new();
    r.origin = t;
    r.restart_count = from.restart_count + 1;
    r.id = t.id;
    r.walker = t.walker;
    r.prp1 = t.prp1;
    r.prp2 = t.prp2;
    r.psdt = t.psdt;
    r.offset = t.offset + skip;
    r.bytes = t.bytes - skip;
    r.total = (t.total != 0) ? t.total : t.offset + t.bytes;
    r.move = t.move;
    r.meta = 1'b0;
    r.mptr = t.mptr;
    if (t.psdt == 2'b00) model_pages(r);
    else model_sgl(r);
    return r;
  endfunction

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
        data[`SMB_PG_BUCKET] !== exp.bucket || data[`SMB_PG_META] !== exp.meta ||
        (!exp.err && !exp.bucket && data[`SMB_PG_ADDR] !== exp.addr) ||
        (!exp.err && data[`SMB_PG_LEN] !== 13'(exp.len)) ||
        (exp.err && data[`SMB_PG_STATUS] !== exp.status)) begin
      if (!t.failed)
        $error(
            "walker %0d transfer %0d: page addr %h len %0d off %0d last %b err %b st %h bucket %b meta %b, expected %h %0d %0d %b %b %h %b %b",
            walker,
            t.id,
            data[`SMB_PG_ADDR],
            data[`SMB_PG_LEN],
            data[`SMB_PG_OFFSET],
            data[`SMB_PG_LAST],
            data[`SMB_PG_ERR],
            data[`SMB_PG_STATUS],
            data[`SMB_PG_BUCKET],
            data[`SMB_PG_META],
            exp.addr,
            exp.len,
            exp.offset,
            exp.last,
            exp.err,
            exp.status,
            exp.bucket,
            exp.meta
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
      h2d_walk_valid <= release_walk;
      if (release_walk) begin
        h2d_walk_stream <= '0;
        h2d_walk_xfer   <= queued[0][0].record();
      end
      d2h_walk_valid <= 1'b0;
      cp_walk_valid <= 1'b0;
      h2d_pg_ready <= 1'b0;
      d2h_pg_ready <= 1'b0;
      cp_pg_ready <= 1'b0;
      h2d_pg_room <= '0;
      d2h_pg_room <= '0;
      cp_pg_room <= 1'b0;
    end else begin
      int pick;
      // Replace the walk of a restarted walker by its model from the offset
      for (int w = 0; w < NumStream; w++) begin
        if (h2d_rewalk_done[w]) begin
          if (!restarting[w]) begin
            $error("walker %0d confirmed a restart it was not asked for", w);
            failed++;
          end else begin
            current[w] = restarted(current[w], restart_at[w]);
            restarts++;
          end
          restarting[w] = 1'b0;
          h2d_rewalk_valid[w] <= 1'b0;
        end
      end

      // Take pages, dropping those of a walker that is asked to restart
      if (h2d_pg_valid && h2d_pg_ready) begin
        automatic int w = int'(h2d_pg_stream);
        if (restarting[w]) begin
          if (credit[w] <= 0) begin
            $error("walker %0d sent a page without room", w);
            failed++;
          end
          credit[w]--;
          restart_drops++;
          last_progress = now;
        end else begin
          check_page(w, h2d_pg_data);
        end
        mover[0] -= int'(h2d_pg_data[`SMB_PG_LEN]);
        moved[0] += int'(h2d_pg_data[`SMB_PG_LEN]);
      end

      // Ask a walker with a walk to restart at any byte of it, at a random time, with the
      // request low for at least a cycle after each confirmation
      for (int w = 0; w < NumStream; w++) begin
        if ((current[w] != null) && !restarting[w] && !h2d_rewalk_valid[w] &&
            (current[w].restart_count < 3) && ($urandom_range(0, 999) < restart_pct)) begin
          automatic transfer_t first = (current[w].origin != null) ? current[w].origin : current[w];
          if (first.bytes > 0) begin
            restart_at[w] = $urandom_range(0, first.bytes - 1);
            if ($urandom_range(0, 1) == 0) restart_at[w] = restart_at[w] / 512 * 512;
            restarting[w] = 1'b1;
            h2d_rewalk_valid[w] <= 1'b1;
            h2d_rewalk_offset[w*`SMB_BYTES_W+:`SMB_BYTES_W] <= 18'(restart_at[w]);
          end
        end
      end
      if (d2h_pg_valid && d2h_pg_ready) begin
        check_page(NumStream + int'(d2h_pg_ctx), d2h_pg_data);
        mover[1] -= int'(d2h_pg_data[`SMB_PG_LEN]);
        moved[1] += int'(d2h_pg_data[`SMB_PG_LEN]);
      end
      if (cp_pg_valid && cp_pg_ready) check_page(CopyWalker, cp_pg_data);
      for (int k = 0; k < 2; k++) begin
        if (mover[k] < MoverDepth) mover[k] += MoverRate;
      end

      // Start walks
      if (h2d_walk_valid && h2d_walk_ready) begin
        current[h2d_walk_stream] = queued[h2d_walk_stream].pop_front();
      end
      if (d2h_walk_valid && d2h_walk_ready) begin
        current[NumStream+d2h_walk_ctx] = queued[NumStream+d2h_walk_ctx].pop_front();
      end
      if (cp_walk_valid && cp_walk_ready) begin
        current[CopyWalker] = queued[CopyWalker].pop_front();
      end
      if (!(cp_walk_valid && !cp_walk_ready)) begin
        cp_walk_valid <= 1'b0;
        if (current[CopyWalker] == null && queued[CopyWalker].size() != 0 &&
            !(cp_walk_valid && cp_walk_ready)) begin
          cp_walk_valid <= 1'b1;
          cp_walk_xfer  <= queued[CopyWalker][0].record();
        end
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
      for (int w = 0; w < NumAll; w++) begin
        if (credit[w] < 2 && $urandom_range(0, 99) < credit_pct) credit[w]++;
      end
      cp_pg_room <= (credit[CopyWalker] > 0);
      cp_pg_ready <= !pages_held && ($urandom_range(0, 99) < pg_ready_pct);
      for (int w = 0; w < NumStream; w++) h2d_pg_room[w] <= (credit[w] > 0);
      for (int c = 0; c < NumCtx; c++) d2h_pg_room[c] <= (credit[NumStream+c] > 0);
      h2d_pg_ready <= !pages_held && ($urandom_range(
          0, 99
      ) < pg_ready_pct) && (!paced || mover[0] > 0);
      d2h_pg_ready <= !pages_held && ($urandom_range(
          0, 99
      ) < pg_ready_pct) && (!paced || mover[1] > 0);
    end
  end

  // Check reset, stop and idle rules
  logic rst_n_last = 1'b1;
  always @(posedge clk) begin
    rst_n_last <= rst_n;
    if (rst_n && ((h2d_walk_free & h2d_rewalk_valid) != '0)) begin
      $error("walker offered while it is asked to restart");
      failed++;
    end
    if (!rst_n_last && ((h2d_walk_free != '0) || (d2h_walk_free != '0) || cp_walk_ready)) begin
      $error("walker offered in the cycle after a reset edge");
      failed++;
    end
    if (!rst_n) begin
      if (!rst_n_last && (h2d_pg_valid || d2h_pg_valid || cp_pg_valid || ar_valid || ev_valid)) begin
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
    for (int w = 0; w < NumAll; w++) begin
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


  // Moves over PRPs at dword offsets, with the buffer length apart from the move
  task automatic prp_moves();
    int start_passed = passed;
    enqueue(build(0, 4, 0, 0, 4, 0, 8192));
    enqueue(build(1, 1020, 8, 0, 4092, 0, 16384));
    enqueue(build(2, 8192, 4, 300, 12, 0, 131072));
    enqueue(build(8, 4, 0, 0, 0, 0, 65536));
    enqueue(build(9, 65532, 2044, 509, 4, 0, 131072));
    enqueue(build(10, 4096, 512, 505, 122876, 0, 131072));
    enqueue(build(11, 12, 0, 511, 131060, 0, 131072));
    enqueue(build(3, 60, 0, 480, 65536, 0, 131072));
    enqueue(build(4, 4092, 4092, 0, 0, 0, 8192));
    enqueue(build(5, 2048, 0, 0, 1024, 3, 131072));
    wait_done();
    for (int n = 0; n < 60; n++) begin
      int buffer = 4 * $urandom_range(1, 32768);
      int offset = 4 * $urandom_range(0, buffer / 4 - 1);
      int bytes = 4 * $urandom_range(1, (buffer - offset) / 4);
      int off1 = 4 * $urandom_range(0, 1023);
      int entries = (off1 + buffer + PageBytes - 1) / PageBytes - 1;
      int slot = ($urandom_range(
          0, 1
      ) == 0) ? $urandom_range(
          0, 511
      ) : 512 - entries + $urandom_range(
          0, 3
      ) - 1;
      if (slot < 0) slot = 0;
      if (slot > 511) slot = 511;
      enqueue(build($urandom_range(0, NumWalker - 1), bytes, off1, slot, offset, 0, buffer));
    end
    wait_done();
    $display("  PRP moves: %0d passed", passed - start_passed);
  endtask

  // SGL layouts, every rule break and the metadata page
  task automatic directed_sgl();
    int start_passed = passed;
    int start_retry = retry_events;
    int start_fail = fail_events;
    for (int style = 0; style <= 4; style++) begin
      int bytes = (style >= 3) ? 512 : 131072;
      enqueue(build_sgl(2, bytes, 0, 0, style, 0));
      enqueue(build_sgl(9, bytes, 0, 0, style, 0));
      enqueue(build_sgl(5, bytes / 2, 0, 0, style, 0, 1'b0, 2'b10));
      enqueue(build_sgl(11, bytes / 2, 0, 0, style, 0, 1'b0, 2'b10));
    end
    enqueue(build_sgl(0, 32768, 0, 0, 1, 0, 1'b0, 2'b01, 1'b1));
    enqueue(build_sgl(8, 32768, 0, 0, 2, 0, 1'b0, 2'b01, 1'b1));
    enqueue(build_sgl(1, 1, 0, 0, 4, 0));
    enqueue(build_sgl(10, 3, 0, 0, 4, 0, 1'b0, 2'b10));
    enqueue(build_sgl(6, 0, 0, 0, 0, 0));
    wait_done();
    $display("  SGL layouts: %0d passed", passed - start_passed);

    // Metadata page with PSDT 00b, 01b and 10b
    enqueue(build(3, 65536, 512, 100, 0, 1));
    enqueue(build(10, 4096, 0, 0, 0, 1));
    enqueue(build_sgl(4, 65536, 0, 0, 2, 0, 1'b1, 2'b01));
    enqueue(build_sgl(9, 65536, 0, 0, 1, 0, 1'b1, 2'b01));
    enqueue(build_sgl(5, 131072, 0, 0, 1, 0, 1'b1, 2'b10));
    enqueue(build_sgl(11, 8192, 0, 0, 2, 0, 1'b1, 2'b10));
    enqueue(build_sgl(10, 1000, 0, 0, 2, 0, 1'b1, 2'b01));
    enqueue(build_sgl(1, 12800, 0, 0, 2, 0, 1'b1, 2'b10));
    wait_done();
    $display("  metadata: %0d passed", passed - start_passed);

    // 16-byte entries: a whole 4 KiB of tuples, contiguous and through a metadata SGL, and a
    // metadata Data Block that holds only 8 bytes per sector or exactly 16
    enqueue(build(3, 131072, 512, 100, 0, 1, 0, 16));
    enqueue(build(10, 131072, 0, 0, 0, 1, 0, 16));
    enqueue(build(2, 4096, 0, 0, 0, 1, 0, 16));
    enqueue(build(11, 65536, 4, 0, 0, 1, 0, 8));
    enqueue(build_sgl(4, 131072, 0, 0, 1, 0, 1'b1, 2'b01, 1'b0, 0, 16));
    enqueue(build_sgl(5, 131072, 0, 0, 1, 0, 1'b1, 2'b10, 1'b0, 0, 16));
    enqueue(build_sgl(9, 131072, 0, 0, 2, 0, 1'b1, 2'b10, 1'b0, 0, 16));
    enqueue(build_sgl(6, 131072, 0, 0, 1, 17, 1'b1, 2'b10, 1'b0, 0, 16));
    enqueue(build_sgl(8, 65536, 0, 0, 2, 17, 1'b1, 2'b10, 1'b0, 0, 16));
    enqueue(build_sgl(1, 8192, 0, 0, 1, 17, 1'b1, 2'b10, 1'b0, 0, 8));
    enqueue(build_sgl(7, 131072, 0, 0, 1, 18, 1'b1, 2'b10, 1'b0, 0, 16));
    enqueue(build_sgl(10, 4096, 0, 0, 0, 18, 1'b1, 2'b10, 1'b0, 0, 16));
    enqueue(build_sgl(11, 4096, 0, 0, 0, 12, 1'b1, 2'b10, 1'b0, 0, 16));
    wait_done();
    $display("  16-byte metadata: %0d passed", passed - start_passed);

    // Each rule break on both walker groups
    for (int fault = 1; fault <= 14; fault++) begin
      for (int side = 0; side < 2; side++) begin
        int walker = (side == 0) ? $urandom_range(
            0, NumStream - 1
        ) : NumStream + $urandom_range(
            0, NumCtx - 1
        );
        int style = (fault == 4) ? 2 : $urandom_range(1, 2);
        enqueue(build_sgl(
                walker,
                16384 * $urandom_range(
                    1, 4
                ),
                0,
                0,
                style,
                fault,
                fault >= 11,
                (fault >= 11 || side == 1) ? 2'b10 : 2'b01
                ));
        wait_done();
      end
    end
    $display("  SGL faults: %0d passed", passed - start_passed);

    // Segment reads that fail once and twice
    start_retry = retry_events;
    start_fail  = fail_events;
    enqueue(build_sgl(3, 131072, 0, 0, 1, 15, 1'b0, 2'b01, 1'b1));
    wait_done();
    enqueue(build_sgl(10, 131072, 0, 0, 1, 16, 1'b0, 2'b01, 1'b1));
    wait_done();
    repeat (400) @(posedge clk);
    if (retry_events - start_retry != 2 || fail_events - start_fail != 1) begin
      $error("segment read events: %0d retry, %0d fail, expected 2 and 1",
             retry_events - start_retry, fail_events - start_fail);
      failed++;
    end else begin
      passed++;
    end

    // Moves over SGLs
    enqueue(build_sgl(1, 4, 4, 8192, 2, 0));
    enqueue(build_sgl(9, 4092, 8, 131072, 3, 0));
    enqueue(build_sgl(2, 65536, 65536, 0, 1, 0));
    enqueue(build_sgl(10, 1024, 4096, 16384, 0, 0, 1'b0, 2'b10));
    enqueue(build_sgl(4, 128, 124, 0, 4, 0));
    wait_done();
    $display("  SGL moves: %0d passed", passed - start_passed);
  endtask

  // Random SGL commands and moves
  function automatic transfer_t random_sgl(int walker, int fault_pct);
    int style = $urandom_range(0, 3);
    bit meta = $urandom_range(0, 2) == 0;
    logic [1:0] psdt = ($urandom_range(0, 1) == 0) ? 2'b01 : 2'b10;
    int bytes = (style == 3) ? $urandom_range(1, 2048) : 512 * $urandom_range(1, 256);
    int offset = 0;
    int buffer = 0;
    int fault = 0;
    if (meta && bytes % 512 != 0) bytes = 512;
    if ($urandom_range(0, 5) == 0) begin
      meta   = 1'b0;
      buffer = 4 * $urandom_range(1, (style == 3) ? 512 : 32768);
      offset = 4 * $urandom_range(0, buffer / 4 - 1);
      bytes  = 4 * $urandom_range(1, (buffer - offset) / 4);
      if ($urandom_range(0, 1) == 0) buffer = 0;
    end
    if ($urandom_range(0, 99) < fault_pct) fault = $urandom_range(1, 14);
    return build_sgl(walker, bytes, offset, buffer, style, fault, meta, psdt);
  endfunction

  task automatic random_sgl_traffic(int count, int fault_pct);
    for (int n = 0; n < count; n++)
      enqueue(random_sgl($urandom_range(0, NumWalker - 1), fault_pct));
    wait_done();
  endtask

  // Page throughput of 128 KiB commands behind 320-cycle segment reads
  task automatic sgl_throughput(int style, int chain);
    longint start;
    longint cycles;
    longint bytes[2];
    int saved_min = lat_min;
    int saved_max = lat_max;
    lat_min = 320;
    lat_max = 320;
    credit_pct = 100;
    pg_ready_pct = 100;
    ar_ready_pct = 100;
    paced = 1'b1;
    mover[0] = 0;
    mover[1] = 0;
    moved[0] = 0;
    moved[1] = 0;
    start = now;
    for (int n = 0; n < 32; n++) begin
      enqueue(build_sgl(n % NumStream, 131072, 0, 0, style, 0, 1'b0, 2'b01, chain == 0, chain));
      enqueue(build_sgl(
              NumStream + n % NumCtx, 131072, 0, 0, style, 0, 1'b0, 2'b01, chain == 0, chain));
    end
    wait_done();
    cycles = now - start;
    bytes[0] = moved[0];
    bytes[1] = moved[1];
    paced = 1'b0;
    lat_min = saved_min;
    lat_max = saved_max;
    credit_pct = 50;
    pg_ready_pct = 80;
    ar_ready_pct = 80;
    $display("  style %0d, %s: %0.1f bytes per cycle to streams, %0.1f to contexts", style,
             (chain == 0) ? "one segment" : "one block per segment",
             real'(bytes[0]) / real'(cycles), real'(bytes[1]) / real'(cycles));
    if (real'(bytes[0]) / real'(cycles) < 40.0 || real'(bytes[1]) / real'(cycles) < 40.0) begin
      $error("SGL page throughput below 40 bytes per cycle");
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

  // Reset in the middle of walks, then walk as soon as a walker is offered
  task automatic reset_mid_walk();
    for (int n = 0; n < 24; n++) begin
      int w = $urandom_range(0, NumWalker - 1);
      enqueue(($urandom_range(0, 1) == 0) ? random_transfer(w, 5) : random_sgl(w, 5));
    end
    enqueue(random_copy(5));
    repeat ($urandom_range(20, 600)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    for (int w = 0; w < NumAll; w++) begin
      current[w] = null;
      queued[w].delete();
      credit[w] = 0;
    end

    // Present a walk in the first cycle out of reset, where it must wait one cycle
    enqueue(build(0, 65536, 1024, 500, 0, 0));
    enqueue(build(8, 16384, 0, 0, 0, 0));
    release_walk = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;

    // Look between the edges, once the driver has seen each one
    @(negedge clk);
    release_walk = 1'b0;
    @(negedge clk);
    if (current[0] != null) begin
      $error("walk taken in the first cycle after reset");
      failed++;
    end
    @(negedge clk);
    if (current[0] == null) begin
      $error("walk refused in the second cycle after reset");
      failed++;
    end
    wait_done();
  endtask

  // Restart walks from a byte offset after a random number of pages, PRP and SGL alike
  task automatic restart_walks(int count, int rate);
    int start_passed = passed;
    int start_restarts = restarts;
    for (int n = 0; n < count; n++) begin
      automatic int w = $urandom_range(0, NumStream - 1);
      automatic transfer_t t = ($urandom_range(0, 1) == 0) ? random_transfer(w, 0) : random_sgl(w, 0);
      enqueue(t);
    end
    restart_pct = rate;
    while (!all_done()) @(posedge clk);
    restart_pct = 0;
    repeat (4) @(posedge clk);
    $display("  %0d walks restarted, %0d pages dropped, %0d passed by cycle %0d",
             restarts - start_restarts, restart_drops, passed - start_passed, now);
    if (restarts - start_restarts < count / 4) begin
      $error("only %0d of %0d walks were restarted", restarts - start_restarts, count);
      failed++;
    end
  endtask

  // Stop with list reads in flight, wait for idle, clear, then walk again
  task automatic stop_and_clear();
    int saved_min = lat_min;
    int saved_max = lat_max;
    lat_min = 200;
    lat_max = 320;
    for (int w = 0; w < NumWalker; w++) begin
      if (w % 2 == 0) enqueue(build(w, 131072, 0, 0, 0, 0));
      else enqueue(build_sgl(w, 131072, 0, 0, 2, 0, 1'b1, 2'b10));
    end
    enqueue(copy_prp(10240, 4092, 511, 0));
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
    for (int w = 0; w < NumAll; w++) begin
      current[w] = null;
      queued[w].delete();
    end
    @(posedge clk);
    pages_held = 1'b0;
    qsc_stop <= 1'b0;
    lat_min = saved_min;
    lat_max = saved_max;
    for (int w = 0; w < NumWalker; w++) enqueue(build(w, 32768, 4 * w, 505, 0, 0));
    for (int w = 0; w < NumWalker; w++) enqueue(build_sgl(w, 32768, 0, 0, 1, 0, 1'b1, 2'b01));
    enqueue(copy_sgl(10240, 2, 0));
    wait_done();
    passed++;
  endtask

  // Watch the line fetcher of each group: both kinds asking at once, and who wins
  int contended[2] = '{0, 0};
  int turn_errors = 0;
  bit last_seg[2] = '{1'b1, 1'b1};

  task automatic watch_turns(int group, bit list_any, bit seg_any, bit seg_wins, bit ready);
    if (list_any && seg_any && ready) begin
      contended[group]++;
      if (seg_wins == last_seg[group]) begin
        $error("group %0d: the %s reads won twice in a row while both kinds waited", group,
               seg_wins ? "segment" : "list");
        turn_errors++;
      end
    end
    if ((list_any || seg_any) && ready) last_seg[group] = seg_wins;
  endtask

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      last_seg = '{1'b1, 1'b1};
    end else begin
      watch_turns(0, dut.u_h2d.u_line.list_any, dut.u_h2d.u_line.seg_any,
                  dut.u_h2d.u_line.seg_wins, dut.u_h2d.u_line.fr_ready);
      watch_turns(1, dut.u_d2h.u_line.list_any, dut.u_d2h.u_line.seg_any,
                  dut.u_d2h.u_line.seg_wins, dut.u_d2h.u_line.fr_ready);
    end
  end

  // Log list events for the fetcher cases
  typedef struct {
    logic [7:0]  code;
    logic [7:0]  qid;
    logic [9:0]  tag;
    logic [31:0] info;
  } list_event_t;
  list_event_t event_log[$];

  always @(posedge clk) begin
    if (rst_n && ev_valid) begin
      list_event_t item;
      item.code = ev_data[`SMB_EV_CODE];
      item.qid  = ev_data[`SMB_EV_QID];
      item.tag  = ev_data[`SMB_EV_TAG];
      item.info = ev_data[`SMB_EV_INFO];
      event_log.push_back(item);
    end
  end

  // Count the logged events of one code for the failing line of a transfer
  function automatic int events_for(transfer_t t, logic [63:0] line, logic [7:0] code);
    int count = 0;
    foreach (event_log[k]) begin
      if (event_log[k].code == code && event_log[k].info == line[31:0] &&
          event_log[k].qid == 8'(t.walker) && event_log[k].tag == 10'(t.id))
        count++;
    end
    return count;
  endfunction

  // PRP list walks and SGL walks of one group waiting on lines together
  task automatic shared_fetch();
    int saved_min = lat_min;
    int saved_max = lat_max;
    int start_passed = passed;
    transfer_t faulted[$];
    logic [63:0] lines[$];
    int retries[$];
    int fails[$];

    // Queue both kinds on every walker of each group behind a slow read port
    lat_min = 100;
    lat_max = 200;
    ar_ready_pct = 30;
    for (int round = 0; round < 2; round++) begin
      for (int w = 0; w < NumWalker; w++) begin
        bit sgl = (w < NumStream) ? (w >= NumStream / 2) : (w >= NumStream + NumCtx / 2);
        if (sgl) enqueue(build_sgl(w, 65536, 0, 0, 1, 0, 1'b0, 2'b01, 1'b1));
        else enqueue(build(w, 65536, 512, 200 + 40 * round, 0, 0));
      end
    end
    wait_done();
    $display("  both kinds waiting: %0d passed, %0d and %0d contended cycles", passed - start_passed,
             contended[0], contended[1]);

    // Fail one line of each kind in each group once, then twice
    event_log.delete();
    for (int fault = 0; fault < 2; fault++) begin
      for (int w = 0; w < NumWalker; w++) begin
        bit sgl = (w < NumStream) ? (w >= NumStream / 2) : (w >= NumStream + NumCtx / 2);
        bit hit = (w == 0) || (w == NumStream / 2) || (w == NumStream) || (w == NumStream + NumCtx / 2);
        transfer_t t;
        if (sgl) t = build_sgl(w, 65536, 0, 0, 1, hit ? 15 + fault : 0, 1'b0, 2'b01, 1'b1);
        else t = build(w, 65536, 512, 200, 0, hit ? 5 + fault : 0);
        if (hit) begin
          faulted.push_back(t);
          lines.push_back(sgl ? {t.prp1[63:6], 6'b0} : {t.prp2[63:6], 6'b0});
          retries.push_back(1);
          fails.push_back(fault);
        end
        enqueue(t);
      end
      wait_done();
    end
    repeat (400) @(posedge clk);
    lat_min = saved_min;
    lat_max = saved_max;
    ar_ready_pct = 80;

    // Each failing line gives one retry event, and a second failure one fail event
    foreach (faulted[k]) begin
      int retry_seen = events_for(faulted[k], lines[k], `SMB_EVC_LIST_RETRY);
      int fail_seen = events_for(faulted[k], lines[k], `SMB_EVC_LIST_FAIL);
      if (retry_seen != retries[k] || fail_seen != fails[k]) begin
        $error("%s walk on walker %0d, line %h: %0d retry and %0d fail events, expected %0d and %0d",
               (faulted[k].psdt == 2'b00) ? "PRP" : "SGL", faulted[k].walker, lines[k], retry_seen,
               fail_seen, retries[k], fails[k]);
        failed++;
      end else begin
        passed++;
      end
    end
    if (event_log.size() != 12) begin
      $error("%0d list events in the fault rounds, expected 12", event_log.size());
      failed++;
    end
    if (contended[0] == 0 || contended[1] == 0 || turn_errors != 0) begin
      $error("fetcher turns: %0d and %0d contended cycles, %0d turn errors", contended[0],
             contended[1], turn_errors);
      failed++;
    end else begin
      passed++;
    end
    $display("  fetcher faults: %0d passed, %0d events", passed - start_passed, event_log.size());
  endtask

  // Copy range lists, walked from offset 0 as a Read walks its data. The namespace's
  // metadata flag rides along in the record and must not bring a metadata page.
  function automatic transfer_t copy_prp(int bytes, int off1, int slot, int fault);
    transfer_t t = build(CopyWalker, bytes, off1, slot, 0, fault);
    t.meta  = $urandom_range(0, 1);
    t.total = t.bytes;
    return t;
  endfunction

  function automatic transfer_t copy_sgl(int bytes, int style, int fault);
    bit meta = (fault >= 11) || ($urandom_range(0, 1) == 0);
    logic [1:0] psdt = ((fault >= 11) || ($urandom_range(0, 1) == 0)) ? 2'b10 : 2'b01;
    transfer_t t = build_sgl(CopyWalker, bytes, 0, 0, style, fault, meta, psdt);
    t.total = t.bytes;
    return t;
  endfunction

  function automatic int copy_bytes();
    return $urandom_range(1, 256) * (($urandom_range(0, 1) == 0) ? 32 : 40);
  endfunction

  function automatic transfer_t random_copy(int fault_pct);
    int bytes = copy_bytes();
    int off1 = ($urandom_range(0, 3) == 0) ? 0 : 4 * $urandom_range(0, 1023);
    int entries = (off1 + bytes + PageBytes - 1) / PageBytes - 1;
    int slot = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 511) : 512 - entries;
    bit fault = ($urandom_range(0, 99) < fault_pct);
    if (slot < 0) slot = 0;
    if ($urandom_range(0, 1) == 0) return copy_prp(bytes, off1, slot, fault ? $urandom_range(2, 11) : 0);
    return copy_sgl(bytes, $urandom_range(0, 3), fault ? $urandom_range(1, 14) : 0);
  endfunction

  task automatic copy_walks();
    int start_passed = passed;
    int start_retry = retry_events;
    int start_fail = fail_events;

    // Run PRP layouts: one page, two pages, a list, and a list that chains at once
    enqueue(copy_prp(32, 0, 0, 0));
    enqueue(copy_prp(40, 4088, 0, 0));
    enqueue(copy_prp(8192, 0, 0, 0));
    enqueue(copy_prp(10240, 0, 100, 0));
    enqueue(copy_prp(10240, 4092, 511, 0));
    enqueue(copy_prp(10240, 2048, 510, 0));
    wait_done();
    $display("  Copy PRP layouts: %0d passed", passed - start_passed);

    // Break each PRP rule, with list reads that fail once and twice
    for (int fault = 1; fault <= 11; fault++) begin
      bit two_pages = (fault == 2 || fault == 11);
      enqueue(copy_prp(two_pages ? 4096 : 10240, two_pages ? 512 : 4092,
                       (fault >= 7) ? 511 : 16, fault));
      wait_done();
      repeat (50) @(posedge clk);
    end
    $display("  Copy PRP faults: %0d passed, %0d retry and %0d fail events",
             passed - start_passed, retry_events - start_retry, fail_events - start_fail);
    if (retry_events - start_retry != 4 || fail_events - start_fail != 2) begin
      $error("Copy list events: %0d retry, %0d fail, expected 4 and 2", retry_events - start_retry,
             fail_events - start_fail);
      failed++;
    end else begin
      passed++;
    end

    // Run SGL layouts, Bit Buckets included, then break each SGL rule
    for (int style = 0; style <= 4; style++) begin
      enqueue(copy_sgl((style >= 3) ? 320 : 10240, style, 0));
      enqueue(copy_sgl(copy_bytes(), style, 0));
      wait_done();
    end
    for (int fault = 1; fault <= 14; fault++) begin
      enqueue(copy_sgl(copy_bytes(), (fault == 4) ? 2 : $urandom_range(1, 3), fault));
      wait_done();
    end
    $display("  Copy SGL layouts and faults: %0d passed", passed - start_passed);

    // Walk Copies beside busy walkers of both groups
    for (int n = 0; n < 120; n++) begin
      enqueue(random_copy(15));
      if (n % 2 == 0) enqueue(random_transfer($urandom_range(0, NumWalker - 1), 5));
      else enqueue(random_sgl($urandom_range(0, NumWalker - 1), 5));
    end
    wait_done();
    $display("  Copy walks beside other walks: %0d passed", passed - start_passed);
  endtask

  initial begin
    for (int w = 0; w < NumAll; w++) credit[w] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("directed cases");
    directed();
    $display("  %0d passed, %0d failed", passed, failed);

    $display("PRP moves with a buffer length");
    prp_moves();
    $display("  %0d passed, %0d failed", passed, failed);

    $display("SGL cases");
    directed_sgl();
    $display("  %0d passed, %0d failed", passed, failed);

    $display("random transfers, many walkers, short latency");
    random_traffic(300, 0);
    $display("  %0d passed, %0d failed", passed, failed);

    $display("random transfers with faults and host latency of 320 cycles");
    lat_min = 280;
    lat_max = 360;
    random_traffic(200, 20);
    $display("  %0d passed, %0d failed", passed, failed);

    $display("random SGL commands and moves");
    random_sgl_traffic(300, 0);
    lat_min = 280;
    lat_max = 360;
    random_sgl_traffic(200, 25);
    lat_min = 2;
    lat_max = 40;
    $display("  %0d passed, %0d failed", passed, failed);

    $display("SGL page throughput");
    sgl_throughput(0, 0);
    sgl_throughput(1, 0);
    sgl_throughput(1, 1);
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

    $display("walk restarts");
    restart_walks(200, 20);
    lat_min = 280;
    lat_max = 360;
    restart_walks(40, 2);
    lat_min = 2;
    lat_max = 40;
    $display("  %0d passed, %0d failed", passed, failed);

    $display("stop, idle and clear");
    stop_and_clear();
    $display("  %0d passed, %0d failed", passed, failed);

    $display("list and segment reads through the shared fetcher");
    shared_fetch();
    $display("  %0d passed, %0d failed", passed, failed);

    $display("Copy list walks");
    copy_walks();
    $display("  %0d passed, %0d failed", passed, failed);

    $display("%0d list reads, %0d faulted beats (%0d poison, %0d SLVERR, %0d DECERR)", list_reads,
             bad_beats, fail_kinds[0], fail_kinds[1], fail_kinds[2]);
    $display("model: %0d straddling descriptors, %0d straddling metadata descriptors", straddled,
             meta_straddled);
    $display("model: %0d one-byte pieces, %0d blocks crossing 4 KiB", one_byte_pieces,
             crossing_blocks);
    foreach (sgl_errors[status]) begin
      $display("model: %0d SGL walks end with status %h", sgl_errors[status], status);
    end
    foreach (planned_errors[k]) begin
      if (!sgl_errors.exists(planned_errors[k])) begin
        $error("SGL error status %h was never drawn", planned_errors[k]);
        failed++;
      end
    end
    if (straddled == 0 || meta_straddled == 0 || one_byte_pieces == 0 || crossing_blocks == 0) begin
      $error("a planned SGL case was never drawn");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "smb_dptr unit test failed");
    $finish;
  end

endmodule
