// CQ context

`include "smb_defs.vh"

module smb_qctx_cq (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,
    input wire clear,
    input wire admin_load,

    // Admin CQ
    input wire [            11:0] aqa_acqs,
    input wire [            51:0] admin_cq_base,
    input wire [`SMB_QSIZE_W-1:0] admin_cq_size,

    // Queue operations
    input wire                    op_create_cq,
    input wire                    op_delete_cq,
    input wire [  `SMB_QID_W-1:0] op_qid,
    input wire [            51:0] op_base,
    input wire [`SMB_QSIZE_W-1:0] op_size,
    input wire [  `SMB_VEC_W-1:0] op_vector,
    input wire                    op_ien,
    input wire                    op_cq_parity,

    // Fetch requests and dropped SQEs
    input wire                   fr_valid,
    input wire [`SMB_FCNT_W-1:0] fr_count,
    input wire [ `SMB_QID_W-1:0] fr_cqid,
    input wire [    `SMB_NQ-1:0] fr_cq_hot,
    input wire                   fetch_drop_valid,
    input wire [ `SMB_QID_W-1:0] fetch_drop_cqid,

    // Head doorbell and posted CQEs
    input wire                    db_cq_apply,
    input wire                    db_cq_wake,
    input wire [  `SMB_QID_W-1:0] db2_qid,
    input wire [ `SMB_QPTR_W-1:0] db2_value,
    input wire [`SMB_QSIZE_W-1:0] db2_step,
    input wire [     `SMB_NQ-1:0] db2_row_hot,
    input wire [`SMB_QSIZE_W-1:0] db2_posted_next,
    input wire [     `SMB_NQ-1:0] post_hot,

    // Room returned, for the SQ wake-up
    output wire                  drop_valid,
    output wire [`SMB_QID_W-1:0] drop_cqid,
    output wire                  room_wake,
    output wire [`SMB_QID_W-1:0] room_cqid,

    // Admin CQ entries of Asynchronous Event Requests
    input  wire aer_return_valid,
    input  wire aer_rsv_valid,
    output wire aer_rsv_grant,

    // Context read port (one cycle)
    input  wire                    cqctx_rd_en,
    input  wire [  `SMB_QID_W-1:0] cqctx_rd_qid,
    output wire [`SMB_HADDR_W-1:0] cqctx_base,
    output wire [`SMB_QSIZE_W-1:0] cqctx_size,
    output wire [ `SMB_QPTR_W-1:0] cqctx_head,
    output wire [  `SMB_VEC_W-1:0] cqctx_vector,
    output wire                    cqctx_ien,
    output wire                    cqctx_parity,
    output wire [  `SMB_QID_W-1:0] cqctx_parity_qid,

    // Queue state
    output wire [             `SMB_NQ-1:0] cq_created,
    output wire [           `SMB_NIOQ-1:0] cq_written,
    output reg  [ `SMB_NQ*`SMB_QPTR_W-1:0] cq_head,
    output reg  [`SMB_NQ*`SMB_QSIZE_W-1:0] cq_posted,
    output reg  [`SMB_NQ*`SMB_QSIZE_W-1:0] cq_free
);

  localparam NQ = `SMB_NQ;
  localparam NIOQ = `SMB_NIOQ;
  localparam QW = `SMB_QID_W;
  localparam PW = `SMB_QPTR_W;
  localparam SW = `SMB_QSIZE_W;
  localparam CW = `SMB_FCNT_W;
  localparam VW = `SMB_VEC_W;
  localparam BASE_W = 52;
  localparam CQ_RAM_W = BASE_W + SW + VW + 1 + 1;
  localparam [QW-1:0] LAST_QID = NQ - 1;

  integer fq;
  integer wq;
  integer cq;

  // Per-queue counts held in flops, read for any queue in every cycle
  reg [PW-1:0] cq_head_reg[0:NQ-1];
  reg [SW-1:0] cq_posted_reg[0:NQ-1];
  reg [SW-1:0] cq_free_reg[0:NQ-1];
  reg [NQ-1:0] cq_created_reg;
  reg [NIOQ-1:0] cq_written_reg;

  // Flatten the counts
  always @(*) begin
    for (fq = 0; fq < NQ; fq = fq + 1) begin
      cq_head[fq*PW+:PW]   = cq_head_reg[fq];
      cq_posted[fq*SW+:SW] = cq_posted_reg[fq];
      cq_free[fq*SW+:SW]   = cq_free_reg[fq];
    end
  end

  // Read CQ contexts for smb_cq
  // The row is the low seven bits of the id, because an id above 128 is
  // refused before its row is used.
  reg                 rd1_valid_reg;
  reg                 rd1_admin_reg;
  reg                 rd1_written_reg;
  reg  [      QW-1:0] rd1_qid_reg;
  reg  [      PW-1:0] rd1_head_reg;
  wire [CQ_RAM_W-1:0] cq_ram_rd_data;

  smb_ram_1r1w #(
      .DEPTH (NIOQ),
      .WIDTH (CQ_RAM_W),
      .ADDR_W(7)
  ) u_cq_ram (
      .clk    (clk),
      .wr_en  (op_create_cq),
      .wr_addr(op_qid[6:0]),
      .wr_data({op_cq_parity, op_base, op_size, op_vector, op_ien}),
      .rd_en  (cqctx_rd_en),
      .rd_addr(cqctx_rd_qid[6:0]),
      .rd_data(cq_ram_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rd1_valid_reg <= 1'b0;
    end else begin
      rd1_valid_reg <= cqctx_rd_en;
    end
    if (cqctx_rd_en) begin
      rd1_qid_reg <= cqctx_rd_qid;
      rd1_admin_reg <= (cqctx_rd_qid == {QW{1'b0}});
      rd1_written_reg <= (cqctx_rd_qid != {QW{1'b0}}) && (cqctx_rd_qid <= LAST_QID) &&
          cq_written_reg[cqctx_rd_qid[6:0]];
      rd1_head_reg <= (cqctx_rd_qid <= LAST_QID) ? cq_head_reg[cqctx_rd_qid] : {PW{1'b0}};
    end
  end

  // Return zeros for a CQ that was never written
  wire rd1_parity = rd1_valid_reg && rd1_written_reg && (^cq_ram_rd_data);
  wire [CQ_RAM_W-2:0] rd1_word = rd1_written_reg ? cq_ram_rd_data[CQ_RAM_W-2:0] :
      {(CQ_RAM_W - 1) {1'b0}};

  assign cqctx_base = rd1_admin_reg ? {admin_cq_base, 12'd0} :
      {rd1_word[CQ_RAM_W-2-:BASE_W], 12'd0};
  assign cqctx_size = rd1_admin_reg ? admin_cq_size : rd1_word[VW+1+:SW];
  assign cqctx_head = rd1_head_reg;
  assign cqctx_vector = rd1_admin_reg ? {VW{1'b0}} : rd1_word[1+:VW];
  assign cqctx_ien = rd1_admin_reg ? 1'b1 : rd1_word[0];

  // Return CQ room a cycle late, from dropped SQEs and from head doorbells,
  // and wake the SQs of that CQ in the same cycle. The free count only stays
  // low for one more cycle, and neither the fetch unit's drop pick nor the
  // doorbell check reaches the counter adders.
  reg          drop_valid_reg;
  reg [QW-1:0] drop_cqid_reg;
  reg [NQ-1:0] drop_hot_reg;
  reg          room_wake_reg;
  reg [QW-1:0] room_cqid_reg;
  reg [NQ-1:0] room_hot_reg;
  reg [SW-1:0] room_step_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      drop_valid_reg <= 1'b0;
      drop_hot_reg   <= {NQ{1'b0}};
      room_wake_reg  <= 1'b0;
      room_hot_reg   <= {NQ{1'b0}};
    end else begin
      drop_valid_reg <= fetch_drop_valid;
      for (wq = 0; wq < NQ; wq = wq + 1) begin
        drop_hot_reg[wq] <= fetch_drop_valid && (fetch_drop_cqid == wq[QW-1:0]);
      end
      room_wake_reg <= db_cq_wake;
      room_hot_reg  <= db_cq_apply ? db2_row_hot : {NQ{1'b0}};
    end
    if (fetch_drop_valid) begin
      drop_cqid_reg <= fetch_drop_cqid;
    end
    if (db_cq_apply) begin
      room_cqid_reg <= db2_qid;
      room_step_reg <= db2_step;
    end
  end

  // Reserve an admin CQ entry for a completed Asynchronous Event Request
  // The admin SQ is held from the arbiter for eight cycles first, so that no pick
  // in flight can reserve the same entry. The entry is taken off the free count
  // at once, and the grant leaves from a register in the next cycle, while
  // smb_ctag still holds its request.
  localparam [3:0] AER_SETTLE = 4'd8;

  reg [3:0] aer_settle_reg;
  reg aer_grant_reg;
  wire aer_take = aer_rsv_valid && (aer_settle_reg == AER_SETTLE) && !qsc_stop &&
      (cq_free_reg[0] != {SW{1'b0}}) && !(fr_valid && (fr_cqid == {QW{1'b0}}));

  always @(posedge clk) begin
    if (!rst_n || qsc_clear || !aer_rsv_valid || aer_take) begin
      aer_settle_reg <= 4'd0;
    end else if (aer_settle_reg != AER_SETTLE) begin
      aer_settle_reg <= aer_settle_reg + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aer_grant_reg <= 1'b0;
    end else begin
      aer_grant_reg <= aer_take;
    end
  end

  assign aer_rsv_grant = aer_grant_reg;

  // Count CQ room and posted entries. The doorbell's CQ takes its posted count
  // from the doorbell pipeline, so the check only selects it.
  wire [NQ*SW-1:0] cq_free_next;
  wire [NQ*SW-1:0] cq_posted_next;

  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_cq_count
      wire fetch_hit = fr_valid && fr_cq_hot[gq];
      wire doorbell_hit = db_cq_apply && db2_row_hot[gq];
      wire [SW-1:0] free_room = (room_hot_reg[gq] ? room_step_reg : {SW{1'b0}}) +
          {{(SW - 1) {1'b0}}, drop_hot_reg[gq]};
      wire [SW-1:0] posted_base = cq_posted_reg[gq] + {{(SW - 1) {1'b0}}, post_hot[gq]};

      wire aer_return_hit = aer_return_valid && (gq == 0);
      wire aer_grant_hit = aer_take && (gq == 0);

      assign cq_free_next[gq*SW+:SW] = cq_free_reg[gq] + free_room -
          (fetch_hit ? {{(SW - CW) {1'b0}}, fr_count} : {SW{1'b0}}) +
          {{(SW - 1) {1'b0}}, aer_return_hit} - {{(SW - 1) {1'b0}}, aer_grant_hit};
      assign cq_posted_next[gq*SW+:SW] = doorbell_hit ? db2_posted_next : posted_base;
    end
  endgenerate

  // Count CQ entries
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cq_created_reg <= {NQ{1'b0}};
      cq_written_reg <= {NIOQ{1'b0}};
      for (cq = 0; cq < NQ; cq = cq + 1) begin
        cq_head_reg[cq]   <= {PW{1'b0}};
        cq_posted_reg[cq] <= {SW{1'b0}};
        cq_free_reg[cq]   <= {SW{1'b0}};
      end
    end else begin
      for (cq = 0; cq < NQ; cq = cq + 1) begin
        cq_free_reg[cq]   <= cq_free_next[cq*SW+:SW];
        cq_posted_reg[cq] <= cq_posted_next[cq*SW+:SW];
      end

      // Host head doorbell
      if (db_cq_apply) begin
        cq_head_reg[db2_qid] <= db2_value;
      end

      // Admin CQ
      if (admin_load) begin
        cq_created_reg[0] <= 1'b1;
        cq_head_reg[0]    <= {PW{1'b0}};
        cq_posted_reg[0]  <= {SW{1'b0}};
        cq_free_reg[0]    <= {2'b00, aqa_acqs};
      end

      // Create and delete I/O CQs
      if (op_create_cq) begin
        cq_created_reg[op_qid]      <= 1'b1;
        cq_written_reg[op_qid[6:0]] <= 1'b1;
        cq_head_reg[op_qid]         <= {PW{1'b0}};
        cq_posted_reg[op_qid]       <= {SW{1'b0}};
        cq_free_reg[op_qid]         <= op_size;
      end
      if (op_delete_cq) begin
        cq_created_reg[op_qid] <= 1'b0;
      end
    end
  end

  assign drop_valid       = drop_valid_reg;
  assign drop_cqid        = drop_cqid_reg;
  assign room_wake        = room_wake_reg;
  assign room_cqid        = room_cqid_reg;
  assign cqctx_parity     = rd1_parity;
  assign cqctx_parity_qid = rd1_qid_reg;
  assign cq_created       = cq_created_reg;
  assign cq_written       = cq_written_reg;

endmodule
