// SGL descriptor walkers

`include "smb_defs.vh"

module smb_dptr_sgl #(
    parameter N         = 8,
    parameter IDX_W     = 3,
    parameter BUCKET_OK = 1
) (
    input wire clk,
    input wire rst_n,
    input wire qsc_clear,

    // Walk start
    input wire                    start_valid,
    input wire [       IDX_W-1:0] start_idx,
    input wire                    start_meta,
    input wire [            63:3] start_mptr,
    input wire [`SMB_BYTES_W-1:0] start_offset,
    input wire [`SMB_BYTES_W-1:0] start_bytes,
    input wire [            12:0] start_meta_len,
    input wire [           N-1:0] live,

    // SGL1 of the walker being decoded
    output wire [     IDX_W-1:0] sgl1_idx,
    input  wire [`SMB_SGL_W-1:0] sgl1_desc,

    // Queue heads
    output wire [N-1:0] head_valid,
    output wire [N-1:0] busy,

    // Piece of the picked walker
    input  wire [        IDX_W-1:0] pick_idx,
    input  wire                     pick_fire,
    output wire [             63:0] pick_addr,
    output wire [             12:0] pick_len,
    output wire                     pick_last,
    output wire                     pick_err,
    output wire [`SMB_STATUS_W-1:0] pick_status,
    output wire                     pick_bucket,
    output wire                     pick_meta,

    // Segment line fetch
    output wire [           N-1:0] fetch_want,
    input  wire [       IDX_W-1:0] fetch_idx,
    output wire [`SMB_HADDR_W-7:0] fetch_next_addr,
    input  wire                    fetch_issue,

    // Segment line states
    input  wire [2*N-1:0] line_valid,
    input  wire [2*N-1:0] line_bad,
    output wire [2*N-1:0] line_free,
    output wire [  N-1:0] line_clear,

    // Segment line return
    input wire                   rw_good,
    input wire                   rw_fail,
    input wire [        IDX_W:0] rw_line,
    input wire [`SMB_DATA_W-1:0] rw_data
);

  localparam integer LINES = 2 * N;
  localparam integer LADDR_W = `SMB_HADDR_W - 6;
  localparam integer QADDR_W = `SMB_HADDR_W - 3;
  localparam integer SEG_W = 28;
  localparam integer FREM_W = 27;
  localparam integer BYTES_W = `SMB_BYTES_W;
  localparam integer SPAN_W = `SMB_BYTES_W + 1;
  localparam integer QWORD_W = 64;

  // Queue entry kinds
  localparam [1:0] KIND_DATA = 2'd0;
  localparam [1:0] KIND_BUCKET = 2'd1;
  localparam [1:0] KIND_META = 2'd2;
  localparam [1:0] KIND_ERR = 2'd3;

  integer                     bw;
  integer                     fw;
  integer                     cw;
  integer                     qw;
  integer                     sl;
  integer                     dl;

  // Walker state
  reg     [            N-1:0] open_reg;
  reg     [            N-1:0] sgl1_reg;
  reg     [            N-1:0] meta_reg;
  reg     [            N-1:0] last_seg_reg;
  reg     [            N-1:0] failed_reg;
  reg     [            N-1:0] head_reg;
  reg     [            N-1:0] fetch_open_reg;
  reg     [      LADDR_W-1:0] fetch_addr_reg [    0:N-1];
  reg     [       FREM_W-1:0] fetch_rem_reg  [    0:N-1];
  reg     [      QADDR_W-1:0] qptr_reg       [    0:N-1];
  reg     [        SEG_W-1:0] seg_left_reg   [    0:N-1];
  reg     [      BYTES_W-1:0] skip_reg       [    0:N-1];
  reg     [      BYTES_W-1:0] need_reg       [    0:N-1];
  reg     [       SPAN_W-1:0] span_reg       [    0:N-1];
  reg     [             12:0] meta_len_reg   [    0:N-1];

  // Queue of two pieces per walker, entry 0 at the head
  reg     [            N-1:0] q0_valid_reg;
  reg     [            N-1:0] q1_valid_reg;
  reg     [              1:0] q0_kind_reg    [    0:N-1];
  reg     [             63:0] q0_addr_reg    [    0:N-1];
  reg     [      BYTES_W-1:0] q0_len_reg     [    0:N-1];
  reg     [            N-1:0] q0_last_reg;
  reg     [`SMB_STATUS_W-1:0] q0_status_reg  [    0:N-1];
  reg     [              1:0] q1_kind_reg    [    0:N-1];
  reg     [             63:0] q1_addr_reg    [    0:N-1];
  reg     [      BYTES_W-1:0] q1_len_reg     [    0:N-1];
  reg     [            N-1:0] q1_last_reg;
  reg     [`SMB_STATUS_W-1:0] q1_status_reg  [    0:N-1];

  // First qword of each line
  reg     [      QWORD_W-1:0] line_qw0_reg   [0:LINES-1];

  // Decode pipeline
  reg                         d1_valid_reg;
  reg     [        IDX_W-1:0] d1_idx_reg;
  reg                         d1_sgl1_reg;
  reg                         d1_end_reg;
  reg                         d1_bad_reg;
  reg     [              2:0] d1_qword_reg;
  reg     [      QWORD_W-1:0] d1_next_reg;
  reg                         d2_valid_reg;
  reg     [        IDX_W-1:0] d2_idx_reg;
  reg                         d2_sgl1_reg;
  reg                         d2_end_reg;
  reg                         d2_bad_reg;
  reg     [              2:1] d2_qword_reg;
  reg     [              7:0] d2_id_reg;
  reg     [             95:0] d2_desc_reg;

  // Find walkers that are decoding
  reg     [            N-1:0] dec_busy;

  always @(*) begin
    for (bw = 0; bw < N; bw = bw + 1) begin
      dec_busy[bw] = (d1_valid_reg && (d1_idx_reg == bw[IDX_W-1:0])) ||
          (d2_valid_reg && (d2_idx_reg == bw[IDX_W-1:0]));
    end
  end

  assign busy = dec_busy;
  assign head_valid = q0_valid_reg;

  // Restart the pickers on a clear as on reset
  wire pick_rst_n = rst_n && !qsc_clear;

  // Pick a walker whose next descriptor can be decoded
  reg [N-1:0] dec_req;
  reg [N-1:0] lines_ready;

  always @(*) begin
    for (cw = 0; cw < N; cw = cw + 1) begin
      lines_ready[cw] = line_bad[{cw[IDX_W-1:0], head_reg[cw]}] ||
          (line_valid[{cw[IDX_W-1:0], head_reg[cw]}] && ((qptr_reg[cw][2:0] != 3'd7) ||
          line_valid[{cw[IDX_W-1:0], ~head_reg[cw]}] || line_bad[{cw[IDX_W-1:0], ~head_reg[cw]}]));
      dec_req[cw] = open_reg[cw] && live[cw] && !dec_busy[cw] && !q1_valid_reg[cw] &&
          (sgl1_reg[cw] || (seg_left_reg[cw] == {SEG_W{1'b0}}) || lines_ready[cw]);
    end
  end

  wire             dec_any;
  wire [    N-1:0] dec_grant;
  wire [IDX_W-1:0] dec_idx;

  smb_rr_pick #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_dec_pick (
      .clk        (clk),
      .rst_n      (pick_rst_n),
      .req        (dec_req),
      .advance    (dec_any),
      .grant_valid(dec_any),
      .grant      (dec_grant),
      .grant_idx  (dec_idx)
  );

  wire dec_head = head_reg[dec_idx];
  wire [IDX_W:0] dec_line = {dec_idx, dec_head};
  wire [IDX_W:0] dec_other = {dec_idx, ~dec_head};
  wire [2:0] dec_qword = qptr_reg[dec_idx][2:0];
  wire dec_end = !sgl1_reg[dec_idx] && (seg_left_reg[dec_idx] == {SEG_W{1'b0}});
  wire dec_bad = line_bad[dec_line] || ((dec_qword == 3'd7) && line_bad[dec_other]);

  // Read the head line of the picked walker
  wire [`SMB_DATA_W-1:0] seg_data;

  smb_ram_1r1w #(
      .DEPTH (LINES),
      .WIDTH (`SMB_DATA_W),
      .ADDR_W(IDX_W + 1)
  ) u_seg (
      .clk    (clk),
      .wr_en  (rw_good),
      .wr_addr(rw_line),
      .wr_data(rw_data),
      .rd_en  (dec_any),
      .rd_addr(dec_line),
      .rd_data(seg_data)
  );

  // Assemble the descriptor, which may straddle two lines
  wire [2:0] d1_qword_next = d1_qword_reg + 1'b1;
  wire [QWORD_W-1:0] d1_low = seg_data[{d1_qword_reg, 6'b000000}+:QWORD_W];
  wire [ QWORD_W-1:0] d1_high = (d1_qword_reg == 3'd7) ? d1_next_reg : seg_data[{d1_qword_next, 6'b000000}+:QWORD_W];
  /* verilator lint_off UNUSEDSIGNAL */
  // Bytes 12 to 14 of a descriptor are reserved
  wire [`SMB_SGL_W-1:0] d1_desc = d1_sgl1_reg ? sgl1_desc : {d1_high, d1_low};
  /* verilator lint_on UNUSEDSIGNAL */

  assign sgl1_idx = d1_idx_reg;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      d1_valid_reg <= 1'b0;
      d2_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= dec_any;
      d2_valid_reg <= d1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (dec_any) begin
      d1_idx_reg   <= dec_idx;
      d1_sgl1_reg  <= sgl1_reg[dec_idx];
      d1_end_reg   <= dec_end;
      d1_bad_reg   <= dec_bad;
      d1_qword_reg <= dec_qword;
      d1_next_reg  <= line_qw0_reg[dec_other];
    end
    if (d1_valid_reg) begin
      d2_idx_reg   <= d1_idx_reg;
      d2_sgl1_reg  <= d1_sgl1_reg;
      d2_end_reg   <= d1_end_reg;
      d2_bad_reg   <= d1_bad_reg;
      d2_qword_reg <= d1_qword_reg[2:1];
      d2_id_reg    <= d1_desc[`SMB_SGL_W-1:`SMB_SGL_W-8];
      d2_desc_reg  <= d1_desc[95:0];
    end
  end

  // Decode the descriptor against the walker state
  wire [3:0] d2_type = d2_id_reg[7:4];
  wire [3:0] d2_subtype = d2_id_reg[3:0];
  wire [31:0] d2_len = d2_desc_reg[`SMB_SGL_LEN];
  wire [63:0] d2_addr = d2_desc_reg[`SMB_SGL_ADDR];
  wire [BYTES_W-1:0] d2_skip = skip_reg[d2_idx_reg];
  wire [BYTES_W-1:0] d2_need = need_reg[d2_idx_reg];
  wire [SPAN_W-1:0] d2_span = span_reg[d2_idx_reg];
  wire [SEG_W-1:0] d2_seg_left = seg_left_reg[d2_idx_reg];
  wire d2_meta = meta_reg[d2_idx_reg];
  wire [12:0] d2_meta_len = meta_len_reg[d2_idx_reg];
  wire d2_is_data = (d2_type == `SMB_SGLT_DATA);
  wire d2_is_bucket = (d2_type == `SMB_SGLT_BUCKET);
  wire d2_is_seg = (d2_type == `SMB_SGLT_SEGMENT) || (d2_type == `SMB_SGLT_LAST);
  wire                d2_seg_place = d2_sgl1_reg ||
      ((d2_seg_left == {{(SEG_W - 1) {1'b0}}, 1'b1}) && !last_seg_reg[d2_idx_reg]);
  wire                d2_type_bad = (d2_subtype != `SMB_SGLS_ADDRESS) || !(d2_is_data || d2_is_bucket || d2_is_seg) ||
      (d2_is_bucket && (BUCKET_OK == 0)) || (d2_is_seg && !d2_seg_place);
  wire d2_count_bad = (d2_len == 32'd0) || (d2_len[3:0] != 4'h0);
  wire d2_offset_bad = (d2_addr[2:0] != 3'b000);
  wire d2_meta_type_bad = !d2_is_data || (d2_subtype != `SMB_SGLS_ADDRESS);
  wire d2_meta_short = (d2_len < {19'd0, d2_meta_len});

  // Place the block against the bytes still to skip and to cover
  wire d2_len_small = (d2_len[31:SPAN_W] == {(32 - SPAN_W) {1'b0}});
  wire d2_in_skip = d2_len_small && (d2_len[SPAN_W-1:0] <= {1'b0, d2_skip});
  wire d2_covers = !d2_len_small || (d2_len[SPAN_W-1:0] >= d2_span);
  wire [BYTES_W-1:0] d2_take = d2_covers ? d2_need : d2_len[BYTES_W-1:0] - d2_skip;
  wire [SPAN_W-1:0] d2_span_left = d2_span - d2_len[SPAN_W-1:0];
  wire [63:0] d2_block_addr = (d2_is_bucket ? 64'd0 : d2_addr) + {{(64 - BYTES_W) {1'b0}}, d2_skip};

  // Lines spanned by a new segment, past its first
  wire [32:0] d2_seg_last_byte = {27'd0, d2_addr[5:0]} + {1'b0, d2_len} - 33'd1;
  wire [FREM_W-1:0] d2_seg_lines = d2_seg_last_byte[32:6];
  wire unused_ok = &{1'b0, d2_seg_last_byte[5:0], dec_grant};

  reg d2_push;
  reg [1:0] d2_kind;
  reg [63:0] d2_entry_addr;
  reg [BYTES_W-1:0] d2_entry_len;
  reg d2_entry_last;
  reg [`SMB_STATUS_W-1:0] d2_status;
  reg d2_step;
  reg d2_switch;
  reg d2_to_sgl1;

  always @(*) begin
    d2_push       = 1'b0;
    d2_kind       = KIND_ERR;
    d2_entry_addr = 64'd0;
    d2_entry_len  = {BYTES_W{1'b0}};
    d2_entry_last = 1'b1;
    d2_status     = `SMB_ST_SUCCESS;
    d2_step       = 1'b0;
    d2_switch     = 1'b0;
    d2_to_sgl1    = 1'b0;
    if (d2_bad_reg) begin
      d2_push   = 1'b1;
      d2_status = `SMB_ST_DATA_XFER_ERROR;
    end else if (d2_end_reg) begin
      d2_push   = 1'b1;
      d2_status = `SMB_ST_SGL_DATA_LEN;
    end else if (d2_meta) begin
      d2_push = 1'b1;
      if (d2_meta_type_bad) begin
        d2_status = `SMB_ST_SGL_TYPE;
      end else if (d2_meta_short) begin
        d2_status = `SMB_ST_SGL_META_LEN;
      end else begin
        d2_kind       = KIND_META;
        d2_entry_addr = d2_addr;
        d2_entry_len  = {{(BYTES_W - 13) {1'b0}}, d2_meta_len};
        d2_entry_last = 1'b0;
        d2_to_sgl1    = 1'b1;
      end
    end else if (d2_type_bad) begin
      d2_push   = 1'b1;
      d2_status = `SMB_ST_SGL_TYPE;
    end else if (d2_is_seg) begin
      if (d2_count_bad) begin
        d2_push   = 1'b1;
        d2_status = `SMB_ST_SGL_COUNT;
      end else if (d2_offset_bad) begin
        d2_push   = 1'b1;
        d2_status = `SMB_ST_SGL_OFFSET;
      end else begin
        d2_switch = 1'b1;
      end
    end else begin
      d2_step = 1'b1;
      if (!d2_in_skip) begin
        d2_push       = 1'b1;
        d2_kind       = d2_is_bucket ? KIND_BUCKET : KIND_DATA;
        d2_entry_addr = d2_block_addr;
        d2_entry_len  = d2_take;
        d2_entry_last = d2_covers;
      end
    end
  end

  wire               d2_fire = d2_valid_reg;
  wire               d2_free_line = d2_fire && d2_step && !d2_sgl1_reg && (d2_qword_reg == 2'b11);

  // Cut the head piece of the picked walker at the next 4 KiB boundary
  wire [        1:0] pick_kind = q0_kind_reg[pick_idx];
  wire [       63:0] pick_base = q0_addr_reg[pick_idx];
  wire [BYTES_W-1:0] pick_left = q0_len_reg[pick_idx];
  wire [       12:0] pick_room = 13'd4096 - {1'b0, pick_base[11:0]};
  wire               pick_block = (pick_kind == KIND_DATA) || (pick_kind == KIND_BUCKET);
  wire               pick_fits = (pick_left <= {{(BYTES_W - 13) {1'b0}}, pick_room});
  wire               pick_done = !pick_block || pick_fits;
  wire [       63:0] pick_next = {pick_base[63:12] + 1'b1, 12'h000};

  assign pick_addr = pick_base;
  assign pick_len = (pick_kind == KIND_ERR) ? 13'd0 : (pick_done ? pick_left[12:0] : pick_room);
  assign pick_last = pick_done && q0_last_reg[pick_idx];
  assign pick_err = (pick_kind == KIND_ERR);
  assign pick_status = q0_status_reg[pick_idx];
  assign pick_bucket = (pick_kind == KIND_BUCKET);
  assign pick_meta = (pick_kind == KIND_META);

  // Ask for the next segment line
  reg [N-1:0] want;

  always @(*) begin
    for (fw = 0; fw < N; fw = fw + 1) begin
      want[fw] = open_reg[fw] && live[fw] && fetch_open_reg[fw] && !failed_reg[fw];
    end
  end

  assign fetch_want = want;
  assign fetch_next_addr = fetch_addr_reg[fetch_idx];

  wire [IDX_W-1:0] rw_idx = rw_line[IDX_W:1];

  // Update walker control state
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      open_reg       <= {N{1'b0}};
      sgl1_reg       <= {N{1'b0}};
      meta_reg       <= {N{1'b0}};
      last_seg_reg   <= {N{1'b0}};
      failed_reg     <= {N{1'b0}};
      head_reg       <= {N{1'b0}};
      fetch_open_reg <= {N{1'b0}};
      q0_valid_reg   <= {N{1'b0}};
      q1_valid_reg   <= {N{1'b0}};
    end else begin
      for (qw = 0; qw < N; qw = qw + 1) begin
        // Take a new walk
        if (start_valid && (start_idx == qw[IDX_W-1:0])) begin
          open_reg[qw]       <= (start_bytes != {BYTES_W{1'b0}});
          sgl1_reg[qw]       <= !start_meta;
          meta_reg[qw]       <= start_meta;
          last_seg_reg[qw]   <= 1'b1;
          failed_reg[qw]     <= 1'b0;
          head_reg[qw]       <= 1'b0;
          fetch_open_reg[qw] <= start_meta;
          q0_valid_reg[qw]   <= (start_bytes == {BYTES_W{1'b0}});
          q1_valid_reg[qw]   <= 1'b0;
        end

        // Issue a new line
        if (fetch_issue && (fetch_idx == qw[IDX_W-1:0]) && (fetch_rem_reg[qw] == {FREM_W{1'b0}})) begin
          fetch_open_reg[qw] <= 1'b0;
        end

        // Stop fetching after a line failed twice
        if (rw_fail && (rw_idx == qw[IDX_W-1:0])) begin
          failed_reg[qw] <= 1'b1;
        end

        // Apply a decoded descriptor
        if (d2_fire && (d2_idx_reg == qw[IDX_W-1:0])) begin
          if (d2_free_line) begin
            head_reg[qw] <= ~head_reg[qw];
          end
          if (d2_sgl1_reg && d2_step) begin
            sgl1_reg[qw] <= 1'b0;
          end
          if (d2_to_sgl1) begin
            sgl1_reg[qw]       <= 1'b1;
            meta_reg[qw]       <= 1'b0;
            head_reg[qw]       <= 1'b0;
            fetch_open_reg[qw] <= 1'b0;
          end
          if (d2_switch) begin
            sgl1_reg[qw]       <= 1'b0;
            last_seg_reg[qw]   <= (d2_type == `SMB_SGLT_LAST);
            head_reg[qw]       <= 1'b0;
            fetch_open_reg[qw] <= 1'b1;
          end
          if (d2_push && d2_entry_last) begin
            open_reg[qw] <= 1'b0;
          end
        end

        // Advance the queue
        if (pick_fire && (pick_idx == qw[IDX_W-1:0]) && pick_done) begin
          q0_valid_reg[qw] <= q1_valid_reg[qw];
          q1_valid_reg[qw] <= 1'b0;
          // A push finds entry 1 empty, because a decode starts only then
          if (d2_fire && d2_push && (d2_idx_reg == qw[IDX_W-1:0])) begin
            q0_valid_reg[qw] <= 1'b1;
          end
        end else if (d2_fire && d2_push && (d2_idx_reg == qw[IDX_W-1:0])) begin
          if (q0_valid_reg[qw]) begin
            q1_valid_reg[qw] <= 1'b1;
          end else begin
            q0_valid_reg[qw] <= 1'b1;
          end
        end
      end
    end
  end

  // Load walker fields, not reset
  always @(posedge clk) begin
    for (dl = 0; dl < N; dl = dl + 1) begin
      if (start_valid && (start_idx == dl[IDX_W-1:0])) begin
        fetch_addr_reg[dl] <= start_mptr[63:6];
        fetch_rem_reg[dl]  <= {{(FREM_W - 1) {1'b0}}, (start_mptr[5:3] == 3'd7)};
        qptr_reg[dl]       <= start_mptr;
        seg_left_reg[dl]   <= {{(SEG_W - 1) {1'b0}}, 1'b1};
        skip_reg[dl]       <= start_offset;
        need_reg[dl]       <= start_bytes;
        span_reg[dl]       <= {1'b0, start_offset} + {1'b0, start_bytes};
        meta_len_reg[dl]   <= start_meta_len;
        q0_kind_reg[dl]    <= KIND_DATA;
        q0_addr_reg[dl]    <= 64'd0;
        q0_len_reg[dl]     <= {BYTES_W{1'b0}};
        q0_last_reg[dl]    <= 1'b1;
        q0_status_reg[dl]  <= `SMB_ST_SUCCESS;
      end

      if (fetch_issue && (fetch_idx == dl[IDX_W-1:0])) begin
        fetch_addr_reg[dl] <= fetch_next_addr + 1'b1;
        fetch_rem_reg[dl]  <= fetch_rem_reg[dl] - 1'b1;
      end

      if (d2_fire && (d2_idx_reg == dl[IDX_W-1:0])) begin
        if (d2_step && !d2_sgl1_reg) begin
          qptr_reg[dl]     <= qptr_reg[dl] + {{(QADDR_W - 2) {1'b0}}, 2'd2};
          seg_left_reg[dl] <= d2_seg_left - 1'b1;
        end
        if (d2_step && d2_sgl1_reg) begin
          seg_left_reg[dl] <= {SEG_W{1'b0}};
        end
        if (d2_step) begin
          if (d2_in_skip) begin
            skip_reg[dl] <= d2_skip - d2_len[BYTES_W-1:0];
            span_reg[dl] <= d2_span_left;
          end else begin
            skip_reg[dl] <= {BYTES_W{1'b0}};
            need_reg[dl] <= d2_covers ? {BYTES_W{1'b0}} : d2_span_left[BYTES_W-1:0];
            span_reg[dl] <= d2_covers ? {SPAN_W{1'b0}} : d2_span_left;
          end
        end
        if (d2_switch) begin
          qptr_reg[dl]       <= d2_addr[63:3];
          seg_left_reg[dl]   <= d2_len[31:4];
          fetch_addr_reg[dl] <= d2_addr[63:6];
          fetch_rem_reg[dl]  <= d2_seg_lines;
        end
      end

      // Fill the queue behind the head
      if (pick_fire && (pick_idx == dl[IDX_W-1:0])) begin
        if (pick_done) begin
          q0_kind_reg[dl]   <= q1_kind_reg[dl];
          q0_addr_reg[dl]   <= q1_addr_reg[dl];
          q0_len_reg[dl]    <= q1_len_reg[dl];
          q0_last_reg[dl]   <= q1_last_reg[dl];
          q0_status_reg[dl] <= q1_status_reg[dl];
        end else begin
          q0_addr_reg[dl] <= pick_next;
          q0_len_reg[dl]  <= pick_left - {{(BYTES_W - 13) {1'b0}}, pick_room};
        end
      end
      if (d2_fire && d2_push && (d2_idx_reg == dl[IDX_W-1:0])) begin
        if (q0_valid_reg[dl] && !(pick_fire && (pick_idx == dl[IDX_W-1:0]) && pick_done)) begin
          q1_kind_reg[dl]   <= d2_kind;
          q1_addr_reg[dl]   <= d2_entry_addr;
          q1_len_reg[dl]    <= d2_entry_len;
          q1_last_reg[dl]   <= d2_entry_last;
          q1_status_reg[dl] <= d2_status;
        end else begin
          q0_kind_reg[dl]   <= d2_kind;
          q0_addr_reg[dl]   <= d2_entry_addr;
          q0_len_reg[dl]    <= d2_entry_len;
          q0_last_reg[dl]   <= d2_entry_last;
          q0_status_reg[dl] <= d2_status;
        end
      end
    end
  end

  // Drop the lines of a finished segment, and free a line once decoded
  reg [LINES-1:0] free;
  reg [    N-1:0] clear;

  always @(*) begin
    for (sl = 0; sl < LINES; sl = sl + 1) begin
      free[sl] = d2_free_line && ({d2_idx_reg, head_reg[d2_idx_reg]} == sl[IDX_W:0]);
    end
    for (bw = 0; bw < N; bw = bw + 1) begin
      clear[bw] = d2_fire && (d2_idx_reg == bw[IDX_W-1:0]) && (d2_switch || d2_to_sgl1);
    end
  end

  assign line_free  = free;
  assign line_clear = clear;

  // Keep the first qword of each line, not reset
  always @(posedge clk) begin
    for (sl = 0; sl < LINES; sl = sl + 1) begin
      if (rw_good && (rw_line == sl[IDX_W:0])) begin
        line_qw0_reg[sl] <= rw_data[QWORD_W-1:0];
      end
    end
  end

endmodule
