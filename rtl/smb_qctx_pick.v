// Pick pipeline

`include "smb_defs.vh"

module smb_qctx_pick (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Pick from the arbiter, and the pointers of its SQ a cycle later
    input  wire                   pick_valid,
    input  wire [ `SMB_QID_W-1:0] pick_qid,
    input  wire                   pick_urgent,
    input  wire [`SMB_FCNT_W-1:0] pick_max,
    output wire [    `SMB_NQ-1:0] read_hot,
    input  wire [`SMB_QPTR_W-1:0] read_head,
    input  wire [`SMB_QPTR_W-1:0] read_tail,
    input  wire [ `SMB_QID_W-1:0] read_cqid,
    input  wire                   read_written,

    // SQ context
    input wire [            51:0] admin_sq_base,
    input wire [`SMB_QSIZE_W-1:0] admin_sq_size,
    input wire                    ctx_wr_en,
    input wire [             6:0] ctx_wr_index,
    input wire [            51:0] ctx_wr_base,
    input wire [`SMB_QSIZE_W-1:0] ctx_wr_size,
    input wire                    ctx_wr_parity,

    // State at write-back
    output wire [  `SMB_QID_W-1:0] check_qid,
    output wire [  `SMB_QID_W-1:0] check_cqid,
    output wire [     `SMB_NQ-1:0] check_cq_hot,
    input  wire                    check_open,
    input  wire [`SMB_QSIZE_W-1:0] check_cq_free,

    // Tags
    input  wire [`SMB_TAGCNT_W-1:0] tag_avail,
    input  wire [`SMB_TAGCNT_W-1:0] admin_inflight,
    input  wire                     urgent_active,
    output wire                     tags_ok_normal,
    output wire                     tags_ok_urgent,

    // Write-back
    output wire                   wb_valid,
    output wire                   wb_go,
    output wire                   wb_block,
    output wire [`SMB_QPTR_W-1:0] wb_head,
    output wire [`SMB_FCNT_W-1:0] wb_count,
    output wire                   wb_wrap,
    output wire                   parity_error,

    // Results
    output wire                    pick_cancel_valid,
    output wire                    pick_cancel_urgent,
    output wire                    fr_valid,
    output wire [  `SMB_QID_W-1:0] fr_qid,
    output wire [`SMB_HADDR_W-1:0] fr_addr,
    output wire [ `SMB_FCNT_W-1:0] fr_count,
    output wire [ `SMB_QPTR_W-1:0] fr_index,
    output wire [  `SMB_QID_W-1:0] fr_cqid,
    output wire [     `SMB_NQ-1:0] fr_cq_hot,
    output wire                    fr_urgent
);

  localparam NQ = `SMB_NQ;

  integer hq;
  localparam QW = `SMB_QID_W;
  localparam PW = `SMB_QPTR_W;
  localparam SW = `SMB_QSIZE_W;
  localparam CW = `SMB_FCNT_W;
  localparam TW = `SMB_TAGCNT_W;
  localparam BASE_W = 52;
  localparam RAM_W = BASE_W + SW + 1;
  localparam [QW-1:0] LAST_QID = NQ - 1;
  localparam [TW-1:0] URGENT_HOLD = 8;
  localparam [TW-1:0] MBX_DEPTH = `SMB_MBX_DEPTH;
  localparam [CW-1:0] MAX_COUNT = 8;
  localparam PAGE_ENTRY_W = 6;
  localparam SQE_SHIFT = 6;
  localparam [PAGE_ENTRY_W:0] PAGE_ENTRIES = 64;
  localparam PAGE_LOW_W = PW - PAGE_ENTRY_W;
  localparam PAGE_HIGH_W = BASE_W - PAGE_LOW_W;

  // Limit a count to the largest fetch
  function [CW-1:0] cap8;
    input [15:0] value;
    begin
      cap8 = (value > {{(16 - CW) {1'b0}}, MAX_COUNT}) ? MAX_COUNT : value[CW-1:0];
    end
  endfunction

  // Classify a signed count
  localparam [1:0] ROOM_LOW = 2'b00;
  localparam [1:0] ROOM_NONE = 2'b01;
  localparam [1:0] ROOM_PLENTY = 2'b10;

  function [1:0] room_class;
    input [TW:0] value;
    begin
      if (value[TW]) begin
        room_class = ROOM_NONE;
      end else if (value[TW-1:4] != {(TW - 4) {1'b0}}) begin
        room_class = ROOM_PLENTY;
      end else begin
        room_class = ROOM_LOW;
      end
    end
  endfunction

  // Count what is left of a classified count after a take of up to 8
  function [CW-1:0] room_count;
    input [1:0] kind;
    input [3:0] low;
    input [CW-1:0] take;
    reg [CW:0] rest;
    begin
      rest = {1'b0, low} - {1'b0, take};
      if (kind[1]) begin
        room_count = MAX_COUNT;
      end else if (kind[0] || rest[CW]) begin
        room_count = {CW{1'b0}};
      end else begin
        room_count = (rest[CW-1:0] > MAX_COUNT) ? MAX_COUNT : rest[CW-1:0];
      end
    end
  endfunction

  // Take the smaller count
  function [CW-1:0] min_count;
    input [CW-1:0] a;
    input [CW-1:0] b;
    begin
      min_count = (a < b) ? a : b;
    end
  endfunction

  reg                    p1_valid_reg;
  reg  [         QW-1:0] p1_qid_reg;
  reg                    p1_urgent_reg;
  reg  [         CW-1:0] p1_max_reg;
  reg                    p1_admin_reg;
  reg  [         NQ-1:0] p1_hot_reg;
  reg  [         NQ-1:0] p2_cq_hot_reg;
  reg  [         NQ-1:0] fr_cq_hot_reg;
  reg                    p2_valid_reg;
  reg  [         QW-1:0] p2_qid_reg;
  reg                    p2_urgent_reg;
  reg  [         PW-1:0] p2_head_reg;
  reg  [         QW-1:0] p2_cqid_reg;
  reg  [         CW-1:0] p2_sq_count_reg;
  reg                    p2_end_near_reg;
  reg  [         CW-1:0] p2_end_count_reg;
  reg  [PAGE_HIGH_W-1:0] p2_page_high_reg;
  reg                    p2_page_carry_reg;
  reg  [ PAGE_LOW_W-1:0] p2_page_low_reg;
  reg                    p2_parity_reg;
  reg                    fr_valid_reg;
  reg  [         QW-1:0] fr_qid_reg;
  reg  [           63:0] fr_addr_reg;
  reg  [         CW-1:0] fr_count_reg;
  reg  [         PW-1:0] fr_index_reg;
  reg  [         QW-1:0] fr_cqid_reg;
  reg                    fr_urgent_reg;
  reg                    fr_admin_reg;
  reg                    cancel_valid_reg;
  reg                    cancel_urgent_reg;
  reg                    tags_ok_urgent_reg;
  reg                    tags_ok_normal_reg;
  wire [      RAM_W-1:0] ram_rd_data;

  wire                   pick_take = pick_valid && (pick_qid <= LAST_QID);
  wire [            6:0] pick_index = pick_qid[6:0];

  // Store base and size of the I/O SQs
  smb_ram_1r1w #(
      .DEPTH (`SMB_NIOQ),
      .WIDTH (RAM_W),
      .ADDR_W(7)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ctx_wr_en),
      .wr_addr(ctx_wr_index),
      .wr_data({ctx_wr_parity, ctx_wr_base, ctx_wr_size}),
      .rd_en  (pick_take),
      .rd_addr(pick_index),
      .rd_data(ram_rd_data)
  );

  // Register the pick and read its context
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= pick_take;
    end
    if (pick_take) begin
      p1_qid_reg    <= pick_qid;
      p1_urgent_reg <= pick_urgent;
      p1_max_reg    <= pick_max;
      p1_admin_reg  <= (pick_qid == {QW{1'b0}});
      for (hq = 0; hq < NQ; hq = hq + 1) begin
        p1_hot_reg[hq] <= (pick_qid == hq[QW-1:0]);
      end
    end
  end

  // Take the pointers of the SQ through the one-hot row a cycle after the
  // pick. The fetch head cannot move, because the SQ stays masked until its
  // write-back, and a tail that moved since the pick is only newer.
  wire [PW-1:0] p1_head = read_head;
  wire [PW-1:0] p1_tail = read_tail;
  wire [QW-1:0] p1_cqid = read_cqid;
  wire p1_written = read_written;

  // Count entries to the tail, the queue end and the 4 KiB boundary
  wire p1_admin = p1_admin_reg;
  wire [BASE_W-1:0] p1_base = p1_admin ? admin_sq_base : ram_rd_data[SW+:BASE_W];
  wire [SW-1:0] p1_size = p1_admin ? admin_sq_size : ram_rd_data[SW-1:0];
  wire p1_parity = !p1_admin && p1_written && (^ram_rd_data);
  wire [SW:0] p1_entries = {1'b0, p1_size} + 1'b1;
  wire [SW:0] p1_to_end = p1_entries - {1'b0, p1_head};
  wire [SW:0] p1_to_tail_direct = {1'b0, p1_tail} - {1'b0, p1_head};
  wire [SW:0] p1_to_tail = (p1_tail >= p1_head) ? p1_to_tail_direct : p1_to_end;
  wire [PAGE_ENTRY_W:0] p1_to_page = PAGE_ENTRIES - {1'b0, p1_head[PAGE_ENTRY_W-1:0]};
  wire [CW-1:0] p1_sq_count = min_count(
      min_count(
          p1_max_reg, cap8({1'b0, p1_to_tail})
      ),
      cap8(
          {{(15 - PAGE_ENTRY_W) {1'b0}}, p1_to_page})
  );

  // Add the page of the head to the base in two steps, the low bits here and
  // the carry into the high bits in the next stage
  wire [PAGE_LOW_W:0] p1_page_low = {1'b0, p1_base[PAGE_LOW_W-1:0]} +
      {1'b0, p1_head[PW-1:PAGE_ENTRY_W]};

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      p2_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg;
    end
    if (p1_valid_reg) begin
      p2_qid_reg    <= p1_qid_reg;
      p2_urgent_reg <= p1_urgent_reg;
      p2_head_reg   <= p1_head;
      p2_cqid_reg   <= p1_cqid;
      for (hq = 0; hq < NQ; hq = hq + 1) begin
        p2_cq_hot_reg[hq] <= (p1_cqid == hq[QW-1:0]);
      end
      p2_sq_count_reg  <= p1_sq_count;
      p2_end_near_reg  <= (p1_to_end <= {{(SW + 1 - CW) {1'b0}}, MAX_COUNT});
      p2_end_count_reg <= p1_to_end[CW-1:0];
      p2_page_high_reg  <= p1_base[BASE_W-1:PAGE_LOW_W];
      p2_page_carry_reg <= p1_page_low[PAGE_LOW_W];
      p2_page_low_reg   <= p1_page_low[PAGE_LOW_W-1:0];
      p2_parity_reg    <= p1_parity;
    end
  end

  // Finish the SQE address
  wire [PAGE_HIGH_W-1:0] p2_page_high = p2_page_high_reg +
      {{(PAGE_HIGH_W - 1) {1'b0}}, p2_page_carry_reg};
  wire [63:0] p2_addr = {
    p2_page_high, p2_page_low_reg, p2_head_reg[PAGE_ENTRY_W-1:0], {SQE_SHIFT{1'b0}}
  };

  // Limit by CQ room, reserve and write the head back. The reservation of the
  // previous pick reaches the CQ counter and smb_ctag only at the end of this
  // cycle, so it is taken off here.
  wire rsv_same_cq = fr_valid_reg && (fr_cqid_reg == p2_cqid_reg);
  wire [SW:0] cq_free = {1'b0, check_cq_free} -
      {{(SW + 1 - CW) {1'b0}}, (rsv_same_cq ? fr_count_reg : {CW{1'b0}})};
  wire [CW-1:0] cq_count = cq_free[SW] ? {CW{1'b0}} : cap8({1'b0, cq_free});

  wire [TW:0] hold_tags = {1'b0, (urgent_active ? URGENT_HOLD : {TW{1'b0}})};

  // Register the tag and mailbox counts, less the fetch request of this
  // cycle. The counts of smb_ctag lag the reservations by a cycle, so the
  // request of the next cycle is taken off in the next stage, and tags and
  // entries returned in the last cycle are seen a cycle late, which only sizes
  // a fetch smaller. The counts are kept coarse, as at least 16, below 0 or the
  // low four bits, so that the subtraction in the next stage is narrow.
  wire [TW:0] take_now = {{(TW + 1 - CW) {1'b0}}, (fr_valid_reg ? fr_count_reg : {CW{1'b0}})};
  wire [TW:0] urgent_base = {1'b0, tag_avail} - take_now;
  wire [TW:0] normal_base = urgent_base - hold_tags;
  wire [TW:0] admin_base = {1'b0, MBX_DEPTH} - {1'b0, admin_inflight} -
      (fr_admin_reg ? take_now : {(TW + 1) {1'b0}});
  reg [1:0] urgent_room_reg;
  reg [1:0] normal_room_reg;
  reg [1:0] admin_room_reg;
  reg [3:0] urgent_low_reg;
  reg [3:0] normal_low_reg;
  reg [3:0] admin_low_reg;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      urgent_room_reg <= ROOM_NONE;
      normal_room_reg <= ROOM_NONE;
      admin_room_reg  <= ROOM_NONE;
    end else begin
      urgent_room_reg <= room_class(urgent_base);
      normal_room_reg <= room_class(normal_base);
      admin_room_reg  <= room_class(admin_base);
    end
    urgent_low_reg <= urgent_base[3:0];
    normal_low_reg <= normal_base[3:0];
    admin_low_reg  <= admin_base[3:0];
  end

  // Take off the request of the last cycle
  wire [CW-1:0] last_take = fr_valid_reg ? fr_count_reg : {CW{1'b0}};
  wire [CW-1:0] tags_count_urgent = room_count(urgent_room_reg, urgent_low_reg, last_take);
  wire [CW-1:0] tags_count_normal = room_count(normal_room_reg, normal_low_reg, last_take);

  // Keep the admin commands within the mailbox
  wire [CW-1:0] admin_count = room_count(
      admin_room_reg, admin_low_reg, fr_admin_reg ? last_take : {CW{1'b0}}
  );

  // Size the fetch
  wire p2_admin = (p2_qid_reg == {QW{1'b0}});
  wire [CW-1:0] tag_count = p2_urgent_reg ? tags_count_urgent : tags_count_normal;
  wire [CW-1:0] count = min_count(
      min_count(p2_sq_count_reg, cq_count), min_count(tag_count, p2_admin ? admin_count : MAX_COUNT)
  );
  wire stopped = qsc_stop || !check_open || p2_parity_reg;
  wire go = p2_valid_reg && !stopped && (count != {CW{1'b0}});
  wire cancel = p2_valid_reg && !go;

  // Wrap the head when the fetch meets the queue end
  wire wrap = p2_end_near_reg && (count == p2_end_count_reg);

  // Issue the fetch request or cancel
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      fr_valid_reg      <= 1'b0;
      cancel_valid_reg  <= 1'b0;
      cancel_urgent_reg <= 1'b0;
    end else begin
      fr_valid_reg      <= go;
      cancel_valid_reg  <= cancel;
      cancel_urgent_reg <= p2_urgent_reg;
    end
  end

  // Keep the fields of every sized pick, so that their enable does not wait
  // for the count. They are read only with fr_valid.
  always @(posedge clk) begin
    if (p2_valid_reg) begin
      fr_cq_hot_reg <= p2_cq_hot_reg;
      fr_admin_reg  <= p2_admin;
      fr_qid_reg    <= p2_qid_reg;
      fr_addr_reg   <= p2_addr;
      fr_count_reg  <= count;
      fr_index_reg  <= p2_head_reg;
      fr_cqid_reg   <= p2_cqid_reg;
      fr_urgent_reg <= p2_urgent_reg;
    end
  end

  assign check_qid          = p2_qid_reg;
  assign check_cqid         = p2_cqid_reg;
  assign check_cq_hot       = p2_cq_hot_reg;
  assign read_hot           = p1_hot_reg;
  assign wb_valid           = p2_valid_reg;
  assign wb_go              = go;
  assign wb_block           = cancel && !stopped && (cq_count == {CW{1'b0}});
  assign wb_head            = p2_head_reg;
  assign wb_count           = count;
  assign wb_wrap            = wrap;
  assign parity_error       = p2_valid_reg && p2_parity_reg;
  assign pick_cancel_valid  = cancel_valid_reg;
  assign pick_cancel_urgent = cancel_urgent_reg;
  assign fr_valid           = fr_valid_reg;
  assign fr_qid             = fr_qid_reg;
  assign fr_addr            = fr_addr_reg;
  assign fr_count           = fr_count_reg;
  assign fr_index           = fr_index_reg;
  assign fr_cqid            = fr_cqid_reg;
  assign fr_cq_hot          = fr_cq_hot_reg;
  assign fr_urgent          = fr_urgent_reg;

  // Tell the arbiter whether tags are left, one cycle late. Picks still in
  // the pipeline are not counted, because a pick that finds no tags is
  // cancelled and returns its token.
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      tags_ok_urgent_reg <= 1'b0;
      tags_ok_normal_reg <= 1'b0;
    end else begin
      tags_ok_urgent_reg <= (tags_count_urgent != {CW{1'b0}});
      tags_ok_normal_reg <= (tags_count_normal != {CW{1'b0}});
    end
  end

  assign tags_ok_urgent = tags_ok_urgent_reg;
  assign tags_ok_normal = tags_ok_normal_reg;

endmodule
