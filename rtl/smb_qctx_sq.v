// SQ pointers

`include "smb_defs.vh"

module smb_qctx_sq (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire admin_load,
    input wire halt,

    // Picks and the pointers of a picked SQ
    input  wire                   pick_valid,
    input  wire [ `SMB_QID_W-1:0] pick_qid,
    input  wire [    `SMB_NQ-1:0] read_hot,
    output reg  [`SMB_QPTR_W-1:0] read_head,
    output reg  [`SMB_QPTR_W-1:0] read_tail,
    output reg  [ `SMB_QID_W-1:0] read_cqid,
    output reg                    read_written,

    // Write-back of a pick
    input wire                   wb_valid,
    input wire                   wb_go,
    input wire                   wb_block,
    input wire [`SMB_QPTR_W-1:0] wb_head,
    input wire [`SMB_FCNT_W-1:0] wb_count,
    input wire                   wb_wrap,
    input wire [ `SMB_QID_W-1:0] check_qid,
    input wire [ `SMB_QID_W-1:0] check_cqid,

    // CQ room
    input wire                  drop_valid,
    input wire [`SMB_QID_W-1:0] drop_cqid,
    input wire                  room_wake,
    input wire [`SMB_QID_W-1:0] room_cqid,
    input wire                  aer_return_valid,

    // Tail doorbell
    input wire                   db_sq_apply,
    input wire [ `SMB_QID_W-1:0] db2_qid,
    input wire [`SMB_QPTR_W-1:0] db2_value,

    // Queue operations
    input wire                    op_create_sq,
    input wire                    op_delete_sq,
    input wire                    op_free_sq,
    input wire [  `SMB_QID_W-1:0] op_qid,
    input wire [`SMB_QSIZE_W-1:0] op_size,
    input wire                    op_size_parity,
    input wire [  `SMB_QID_W-1:0] op_cqid,
    input wire [ `SMB_PRIO_W-1:0] op_prio,
    input wire [`SMB_QSIZE_W-1:0] admin_sq_size,

    // Fetch results and the head for CQEs
    input  wire                   sqhd_valid,
    input  wire [ `SMB_QID_W-1:0] sqhd_qid,
    input  wire [`SMB_QPTR_W-1:0] sqhd_index,
    input  wire                   sqhd_rd_en,
    input  wire [ `SMB_QID_W-1:0] sqhd_rd_qid,
    output wire [`SMB_QPTR_W-1:0] sqhd_rd_value,
    output wire                   sqhd_parity,
    output wire [ `SMB_QID_W-1:0] sqhd_parity_qid,

    // Arbiter
    input  wire [`SMB_TAGCNT_W-1:0] admin_inflight,
    input  wire                     aer_rsv_valid,
    output wire [      `SMB_NQ-1:0] sq_eligible,
    output wire [      `SMB_NQ-1:0] sq_urgent,
    output wire [      `SMB_NQ-1:0] sq_high,
    output wire [      `SMB_NQ-1:0] sq_medium,

    // Queue state
    output wire [           `SMB_NQ-1:0] sq_created,
    output wire [           `SMB_NQ-1:0] sq_deleting,
    output wire [           `SMB_NQ-1:0] sq_masked,
    output wire [         `SMB_NIOQ-1:0] sq_written,
    output reg  [`SMB_NQ*`SMB_QID_W-1:0] sq_cqid_flat
);

  localparam NQ = `SMB_NQ;
  localparam NIOQ = `SMB_NIOQ;
  localparam QW = `SMB_QID_W;
  localparam PW = `SMB_QPTR_W;
  localparam SW = `SMB_QSIZE_W;
  localparam CW = `SMB_FCNT_W;
  localparam SIZE_RAM_W = SW + 1;
  localparam [QW-1:0] LAST_QID = NQ - 1;
  localparam [`SMB_TAGCNT_W-1:0] MBX_DEPTH = `SMB_MBX_DEPTH;

  integer fq;
  integer wq;
  integer sq;
  integer hq;
  integer rq;

  // Map an I/O queue id to its RAM row
  function [6:0] io_index;
    /* verilator lint_off UNUSEDSIGNAL */
    // Ids above 128 are refused before their row is used
    input [QW-1:0] qid;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      io_index = qid[6:0];
    end
  endfunction

  // Per-queue state held in flops. The eligibility vector, the pick pipeline,
  // the doorbell checks and the CQ wake-up read these for any queue in every
  // cycle, which a RAM port cannot serve.
  reg [PW-1:0] sq_tail_reg[0:NQ-1];
  reg [PW-1:0] sq_fetch_head_reg[0:NQ-1];
  reg [PW-1:0] sq_cqe_head_reg[0:NQ-1];
  reg [QW-1:0] sq_cqid_reg[0:NQ-1];
  reg [NQ-1:0] sq_created_reg;
  reg [NQ-1:0] sq_deleting_reg;
  reg [NQ-1:0] sq_masked_reg;
  reg [NQ-1:0] sq_blocked_reg;
  reg [NQ-1:0] sq_urgent_reg;
  reg [NQ-1:0] sq_high_reg;
  reg [NQ-1:0] sq_medium_reg;
  reg [NIOQ-1:0] sq_written_reg;

  // Flatten the CQ bindings
  always @(*) begin
    for (fq = 0; fq < NQ; fq = fq + 1) begin
      sq_cqid_flat[fq*QW+:QW] = sq_cqid_reg[fq];
    end
  end

  // Read the pointers of a pick through one-hot rows
  always @(*) begin
    read_head    = {PW{1'b0}};
    read_tail    = {PW{1'b0}};
    read_cqid    = {QW{1'b0}};
    read_written = 1'b0;
    for (rq = 0; rq < NQ; rq = rq + 1) begin
      if (read_hot[rq]) begin
        read_head = read_head | sq_fetch_head_reg[rq];
        read_tail = read_tail | sq_tail_reg[rq];
        read_cqid = read_cqid | sq_cqid_reg[rq];
      end
    end
    for (rq = 1; rq < NQ; rq = rq + 1) begin
      if (read_hot[rq]) begin
        read_written = read_written | sq_written_reg[rq%NIOQ];
      end
    end
  end

  // Track the SQ head reported in CQEs
  reg                   hd1_valid_reg;
  reg  [        QW-1:0] hd1_qid_reg;
  reg  [        PW-1:0] hd1_index_reg;
  reg  [        PW-1:0] sqhd_rd_value_reg;
  wire [SIZE_RAM_W-1:0] sqhd_ram_rd_data;

  smb_ram_1r1w #(
      .DEPTH (NIOQ),
      .WIDTH (SIZE_RAM_W),
      .ADDR_W(7)
  ) u_sqhd_ram (
      .clk    (clk),
      .wr_en  (op_create_sq),
      .wr_addr(io_index(op_qid)),
      .wr_data({op_size_parity, op_size}),
      .rd_en  (sqhd_valid),
      .rd_addr(io_index(sqhd_qid)),
      .rd_data(sqhd_ram_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      hd1_valid_reg <= 1'b0;
    end else begin
      hd1_valid_reg <= sqhd_valid && (sqhd_qid <= LAST_QID);
    end
    if (sqhd_valid) begin
      hd1_qid_reg   <= sqhd_qid;
      hd1_index_reg <= sqhd_index;
    end
  end

  wire hd1_admin = (hd1_qid_reg == {QW{1'b0}});
  wire [SW-1:0] hd1_size = hd1_admin ? admin_sq_size : sqhd_ram_rd_data[SW-1:0];
  wire hd1_parity = hd1_valid_reg && !hd1_admin && sq_written_reg[io_index(
      hd1_qid_reg
  )] && (^sqhd_ram_rd_data);
  wire hd1_apply = hd1_valid_reg && !hd1_parity;
  wire [PW-1:0] hd1_next = (hd1_index_reg == hd1_size) ? {PW{1'b0}} : hd1_index_reg + 1'b1;

  // Read the head for a CQE
  always @(posedge clk) begin
    if (sqhd_rd_en) begin
      sqhd_rd_value_reg <= (sqhd_rd_qid <= LAST_QID) ? sq_cqe_head_reg[sqhd_rd_qid] : {PW{1'b0}};
    end
  end

  assign sqhd_rd_value = sqhd_rd_value_reg;

  // Wake the SQs of CQs that gain room
  reg [NQ-1:0] sq_wake;
  always @(*) begin
    for (wq = 0; wq < NQ; wq = wq + 1) begin
      sq_wake[wq] = (drop_valid && (sq_cqid_reg[wq] == drop_cqid)) ||
          (room_wake && (sq_cqid_reg[wq] == room_cqid));
    end
    sq_wake[0] = sq_wake[0] || aer_return_valid;
  end

  // Wake the SQ at write-back from its own CQ binding, which the pick
  // pipeline carries, rather than through a mux of the wake vector
  wire check_wake = (drop_valid && (drop_cqid == check_cqid)) ||
      (room_wake && (room_cqid == check_cqid)) ||
      (aer_return_valid && (check_cqid == {QW{1'b0}}));

  // Register the write-back. The fetch head, the mask and the block are
  // written together a cycle later, because each reaches every SQ, and the SQ
  // stays masked until then.
  reg wb1_valid_reg;
  reg wb1_go_reg;
  reg wb1_block_reg;
  reg [PW-1:0] wb1_head_reg;
  reg [CW-1:0] wb1_count_reg;
  reg wb1_wrap_reg;
  reg [QW-1:0] wb1_qid_reg;
  reg [QW-1:0] wb1_cqid_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wb1_valid_reg <= 1'b0;
    end else begin
      wb1_valid_reg <= wb_valid;
    end
    if (wb_valid) begin
      wb1_go_reg    <= wb_go;
      wb1_block_reg <= wb_block && !check_wake;
      wb1_head_reg  <= wb_head;
      wb1_count_reg <= wb_count;
      wb1_wrap_reg  <= wb_wrap;
      wb1_qid_reg   <= check_qid;
      wb1_cqid_reg  <= check_cqid;
    end
  end

  // Move the fetch head past the fetched entries, to 0 at the queue end
  wire [PW-1:0] wb1_head_next = wb1_wrap_reg ? {PW{1'b0}} :
      wb1_head_reg + {{(PW - CW) {1'b0}}, wb1_count_reg};

  wire wb1_wake = (drop_valid && (drop_cqid == wb1_cqid_reg)) ||
      (room_wake && (room_cqid == wb1_cqid_reg)) ||
      (aer_return_valid && (wb1_cqid_reg == {QW{1'b0}}));

  // Mask only picks of a queue in range
  wire pick_in_range = (pick_qid <= LAST_QID);

  // Update SQ pointers and flags
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sq_created_reg  <= {NQ{1'b0}};
      sq_deleting_reg <= {NQ{1'b0}};
      sq_masked_reg   <= {NQ{1'b0}};
      sq_blocked_reg  <= {NQ{1'b0}};
      sq_urgent_reg   <= {NQ{1'b0}};
      sq_high_reg     <= {NQ{1'b0}};
      sq_medium_reg   <= {NQ{1'b0}};
      sq_written_reg  <= {NIOQ{1'b0}};
      for (sq = 0; sq < NQ; sq = sq + 1) begin
        sq_tail_reg[sq]       <= {PW{1'b0}};
        sq_fetch_head_reg[sq] <= {PW{1'b0}};
        sq_cqe_head_reg[sq]   <= {PW{1'b0}};
        sq_cqid_reg[sq]       <= {QW{1'b0}};
      end
    end else begin
      sq_blocked_reg <= sq_blocked_reg & ~sq_wake;

      // Tail doorbell
      if (db_sq_apply) begin
        sq_tail_reg[db2_qid] <= db2_value;
      end

      // Head over entries delivered clean
      if (hd1_apply) begin
        sq_cqe_head_reg[hd1_qid_reg] <= hd1_next;
      end

      // Write back the fetch head and release the mask. A wake-up in either
      // cycle of the write-back wins over a new block.
      if (wb1_valid_reg) begin
        sq_masked_reg[wb1_qid_reg] <= 1'b0;
        if (wb1_go_reg) begin
          sq_fetch_head_reg[wb1_qid_reg] <= wb1_head_next;
        end
        if (wb1_block_reg && !wb1_wake) begin
          sq_blocked_reg[wb1_qid_reg] <= 1'b1;
        end
      end

      // Mask a new pick until its write-back
      if (pick_valid && pick_in_range) begin
        sq_masked_reg[pick_qid] <= 1'b1;
      end

      // Admin SQ
      if (admin_load) begin
        sq_created_reg[0]    <= 1'b1;
        sq_deleting_reg[0]   <= 1'b0;
        sq_blocked_reg[0]    <= 1'b0;
        sq_tail_reg[0]       <= {PW{1'b0}};
        sq_fetch_head_reg[0] <= {PW{1'b0}};
        sq_cqe_head_reg[0]   <= {PW{1'b0}};
        sq_cqid_reg[0]       <= {QW{1'b0}};
      end

      // Create, delete and free I/O SQs
      if (op_create_sq) begin
        sq_created_reg[op_qid]           <= 1'b1;
        sq_deleting_reg[op_qid]          <= 1'b0;
        sq_blocked_reg[op_qid]           <= 1'b0;
        sq_written_reg[io_index(op_qid)] <= 1'b1;
        sq_urgent_reg[op_qid]            <= (op_prio == `SMB_PRIO_URGENT);
        sq_high_reg[op_qid]              <= (op_prio == `SMB_PRIO_HIGH);
        sq_medium_reg[op_qid]            <= (op_prio == `SMB_PRIO_MEDIUM);
        sq_tail_reg[op_qid]              <= {PW{1'b0}};
        sq_fetch_head_reg[op_qid]        <= {PW{1'b0}};
        sq_cqe_head_reg[op_qid]          <= {PW{1'b0}};
        sq_cqid_reg[op_qid]              <= op_cqid;
      end
      if (op_delete_sq) begin
        sq_deleting_reg[op_qid] <= 1'b1;
      end
      if (op_free_sq) begin
        sq_created_reg[op_qid]  <= 1'b0;
        sq_deleting_reg[op_qid] <= 1'b0;
        sq_blocked_reg[op_qid]  <= 1'b0;
        sq_urgent_reg[op_qid]   <= 1'b0;
        sq_high_reg[op_qid]     <= 1'b0;
        sq_medium_reg[op_qid]   <= 1'b0;
      end
    end
  end

  // Compare tail and fetch head in every cycle. A doorbell and a write-back of
  // the same SQ in one cycle then both land before the next compare.
  reg [NQ-1:0] sq_has_work;
  always @(*) begin
    for (hq = 0; hq < NQ; hq = hq + 1) begin
      sq_has_work[hq] = (sq_tail_reg[hq] != sq_fetch_head_reg[hq]);
    end
  end

  // Offer eligible SQs to the arbiter. The mailbox room of the admin SQ is
  // registered, and the pick pipeline sizes the fetch against the count of
  // its own cycle.
  reg admin_room_ok_reg;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      admin_room_ok_reg <= 1'b0;
    end else begin
      admin_room_ok_reg <= (admin_inflight < MBX_DEPTH);
    end
  end

  // Hold the admin SQ back while an event request waits for its entry. The
  // request is registered first, so the admin SQ can still be picked in the
  // request's first cycle. That pick reaches its fetch request six cycles
  // later, ahead of the eighth cycle of the reservation's settle.
  reg aer_hold_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      aer_hold_reg <= 1'b0;
    end else begin
      aer_hold_reg <= aer_rsv_valid;
    end
  end

  wire [NQ-1:0] sq_ready = sq_created_reg & ~sq_deleting_reg & sq_has_work & ~sq_masked_reg &
      ~sq_blocked_reg & {NQ{!halt}};

  assign sq_eligible     = {sq_ready[NQ-1:1], sq_ready[0] && admin_room_ok_reg && !aer_hold_reg};
  assign sq_urgent       = sq_urgent_reg;
  assign sq_high         = sq_high_reg;
  assign sq_medium       = sq_medium_reg;
  assign sq_deleting     = sq_deleting_reg;
  assign sq_created      = sq_created_reg;
  assign sq_masked       = sq_masked_reg;
  assign sq_written      = sq_written_reg;
  assign sqhd_parity     = hd1_parity;
  assign sqhd_parity_qid = hd1_qid_reg;

endmodule
