// Queue operations

`include "smb_defs.vh"

module smb_qctx_qop (
    input wire clk,
    input wire rst_n,
    input wire run,
    input wire admin_load,

    // Firmware request
    input  wire                    qop_valid,
    output wire                    qop_ready,
    input  wire [  `SMB_QOP_W-1:0] qop_code,
    input  wire [  `SMB_QID_W-1:0] qop_qid,
    input  wire [            63:0] qop_base,
    input  wire [`SMB_QSIZE_W-1:0] qop_size,
    input  wire [  `SMB_QID_W-1:0] qop_cqid,
    input  wire [ `SMB_PRIO_W-1:0] qop_prio,
    input  wire [  `SMB_VEC_W-1:0] qop_vector,
    input  wire                    qop_ien,
    output wire                    qop_done_valid,
    output wire [  `SMB_QOP_W-1:0] qop_done_status,

    // SQ deletion
    output wire                  sqdel_valid,
    input  wire                  sqdel_ready,
    output wire [`SMB_QID_W-1:0] sqdel_qid,
    input  wire [   `SMB_NQ-1:0] sq_inflight_nz,
    input  wire [   `SMB_NQ-1:0] sq_masked,

    // Queue state
    input wire [           `SMB_NQ-1:0] sq_created,
    input wire [           `SMB_NQ-1:0] cq_created,
    input wire [`SMB_NQ*`SMB_QID_W-1:0] sq_cqid_flat,

    // Operation to apply
    output wire                    op_create_sq,
    output wire                    op_create_cq,
    output wire                    op_delete_sq,
    output wire                    op_delete_cq,
    output wire                    op_free_sq,
    output wire [  `SMB_QID_W-1:0] op_qid,
    output wire [            51:0] op_base,
    output wire [`SMB_QSIZE_W-1:0] op_size,
    output wire [  `SMB_QID_W-1:0] op_cqid,
    output wire [ `SMB_PRIO_W-1:0] op_prio,
    output wire [  `SMB_VEC_W-1:0] op_vector,
    output wire                    op_ien,
    output wire                    op_size_parity,
    output wire                    op_sq_parity,
    output wire                    op_cq_parity,
    output wire                    cq_create_valid,
    output wire [  `SMB_QID_W-1:0] cq_create_qid
);

  localparam NQ = `SMB_NQ;
  localparam QW = `SMB_QID_W;
  localparam SW = `SMB_QSIZE_W;
  localparam [QW-1:0] LAST_QID = NQ - 1;

  // Read the bit of one queue
  // Rows past the last queue fold onto it, so the index always stays inside the vector.
  function row_bit;
    input [NQ-1:0] bits;
    input [QW-1:0] row;
    begin
      row_bit = row[QW-1] ? bits[NQ-1] : bits[{1'b0, row[QW-2:0]}];
    end
  endfunction

  // The SQ stays marked deleting for a few cycles before the in-flight count is
  // trusted, so that picks already in the arbiter and reservations not yet
  // counted by smb_ctag have settled.
  localparam [2:0] DELETE_SETTLE = 3'd7;

  localparam [2:0] QOP_IDLE = 3'd0;
  localparam [2:0] QOP_CHECK = 3'd1;
  localparam [2:0] QOP_EXEC = 3'd2;
  localparam [2:0] QOP_DEL_REQ = 3'd3;
  localparam [2:0] QOP_DEL_WAIT = 3'd4;
  localparam [2:0] QOP_DONE = 3'd5;

  reg     [            2:0] state_reg;
  reg     [            2:0] settle_reg;
  reg     [ `SMB_QOP_W-1:0] code_reg;
  reg     [         QW-1:0] qid_reg;
  reg     [           51:0] base_reg;
  reg     [         SW-1:0] size_reg;
  reg     [         QW-1:0] cqid_reg;
  reg     [`SMB_PRIO_W-1:0] prio_reg;
  reg     [ `SMB_VEC_W-1:0] vector_reg;
  reg                       ien_reg;
  reg                       size_parity_reg;
  reg                       sq_parity_reg;
  reg                       cq_parity_reg;
  reg     [ `SMB_QOP_W-1:0] status_reg;
  reg                       done_reg;
  reg                       cq_create_reg;
  reg     [         QW-1:0] cq_create_qid_reg;
  reg                       cq_in_use;
  reg     [ `SMB_QOP_W-1:0] check_status;
  reg                       check_exec;
  integer                   q;

  // Queue bases are 4 KiB aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      unused_base = ^qop_base[11:0];
  /* verilator lint_on UNUSEDSIGNAL */

  wire                      io_qid = (qid_reg != {QW{1'b0}}) && (qid_reg <= LAST_QID);
  wire                      io_cqid = (cqid_reg != {QW{1'b0}}) && (cqid_reg <= LAST_QID);
  wire                      sq_exists = io_qid && row_bit(sq_created, qid_reg);
  wire                      cq_exists = io_qid && row_bit(cq_created, qid_reg);
  wire                      bound_cq_exists = io_cqid && row_bit(cq_created, cqid_reg);

  // Find an SQ still bound to the CQ
  always @(*) begin
    cq_in_use = 1'b0;
    for (q = 1; q < NQ; q = q + 1) begin
      if (sq_created[q] && (sq_cqid_flat[q*QW+:QW] == qid_reg)) begin
        cq_in_use = 1'b1;
      end
    end
  end

  // Check the operation
  always @(*) begin
    check_status = `SMB_QOPST_OK;
    check_exec   = 1'b0;
    case (code_reg)
      `SMB_QOP_CREATE_CQ: begin
        if (!io_qid || cq_exists) begin
          check_status = `SMB_QOPST_INVALID_QID;
        end else if (size_reg == {SW{1'b0}}) begin
          check_status = `SMB_QOPST_INVALID_SIZE;
        end else begin
          check_exec = 1'b1;
        end
      end
      `SMB_QOP_CREATE_SQ: begin
        if (!io_qid || sq_exists) begin
          check_status = `SMB_QOPST_INVALID_QID;
        end else if (!bound_cq_exists) begin
          check_status = `SMB_QOPST_INVALID_CQ;
        end else if (size_reg == {SW{1'b0}}) begin
          check_status = `SMB_QOPST_INVALID_SIZE;
        end else begin
          check_exec = 1'b1;
        end
      end
      `SMB_QOP_DELETE_SQ: begin
        if (!sq_exists) begin
          check_status = `SMB_QOPST_INVALID_QID;
        end else begin
          check_exec = 1'b1;
        end
      end
      `SMB_QOP_DELETE_CQ: begin
        if (!cq_exists) begin
          check_status = `SMB_QOPST_INVALID_QID;
        end else if (cq_in_use) begin
          check_status = `SMB_QOPST_CQ_IN_USE;
        end else begin
          check_exec = 1'b1;
        end
      end
      default: check_status = `SMB_QOPST_INVALID_QID;
    endcase
  end

  // Hold execution for a cycle when the admin queue loads, so that the two
  // never announce a CQ together
  wire exec = (state_reg == QOP_EXEC) && !admin_load;
  reg  drained_reg;
  wire free_sq = (state_reg == QOP_DEL_WAIT) && (settle_reg == 3'd0) && drained_reg;

  // Sample the drain once the SQ has settled, and free it in the next cycle.
  // Neither condition can return, because a deleting SQ is no longer picked.
  always @(posedge clk) begin
    if (!rst_n) begin
      drained_reg <= 1'b0;
    end else begin
      drained_reg <= (state_reg == QOP_DEL_WAIT) && (settle_reg == 3'd0) &&
          !row_bit(sq_inflight_nz, qid_reg) && !row_bit(sq_masked, qid_reg) && !drained_reg;
    end
  end

  // Step through the operation
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= QOP_IDLE;
      settle_reg        <= 3'd0;
      status_reg        <= `SMB_QOPST_OK;
      done_reg          <= 1'b0;
      cq_create_reg     <= 1'b0;
      cq_create_qid_reg <= {QW{1'b0}};
    end else begin
      done_reg      <= 1'b0;
      cq_create_reg <= 1'b0;
      case (state_reg)
        QOP_IDLE: begin
          if (qop_valid) begin
            state_reg <= QOP_CHECK;
          end
        end
        QOP_CHECK: begin
          status_reg <= check_status;
          state_reg  <= check_exec ? QOP_EXEC : QOP_DONE;
        end
        QOP_EXEC: begin
          if (exec) begin
            state_reg <= (code_reg == `SMB_QOP_DELETE_SQ) ? QOP_DEL_REQ : QOP_DONE;
          end
        end
        QOP_DEL_REQ: begin
          if (sqdel_ready) begin
            state_reg  <= QOP_DEL_WAIT;
            settle_reg <= DELETE_SETTLE;
          end
        end
        QOP_DEL_WAIT: begin
          if (settle_reg != 3'd0) begin
            settle_reg <= settle_reg - 3'd1;
          end else if (free_sq) begin
            state_reg <= QOP_DONE;
          end
        end
        default: begin
          done_reg  <= 1'b1;
          state_reg <= QOP_IDLE;
        end
      endcase

      // Announce CQ creation
      if (admin_load) begin
        cq_create_reg     <= 1'b1;
        cq_create_qid_reg <= {QW{1'b0}};
      end else if (op_create_cq) begin
        cq_create_reg     <= 1'b1;
        cq_create_qid_reg <= qid_reg;
      end
    end
  end

  // Latch the request
  always @(posedge clk) begin
    if (qop_valid && qop_ready) begin
      code_reg   <= qop_code;
      qid_reg    <= qop_qid;
      base_reg   <= qop_base[63:12];
      size_reg   <= qop_size;
      cqid_reg   <= qop_cqid;
      prio_reg   <= qop_prio;
      vector_reg <= qop_vector;
      ien_reg    <= qop_ien;
    end
  end

  // Work out the context parity with the request, ahead of the RAM writes
  always @(posedge clk) begin
    if (qop_valid && qop_ready) begin
      size_parity_reg <= ^qop_size;
      sq_parity_reg   <= ^{qop_base[63:12], qop_size};
      cq_parity_reg   <= ^{qop_base[63:12], qop_size, qop_vector, qop_ien};
    end
  end

  assign qop_ready       = run && (state_reg == QOP_IDLE);
  assign qop_done_valid  = done_reg;
  assign qop_done_status = status_reg;
  assign sqdel_valid     = (state_reg == QOP_DEL_REQ);
  assign sqdel_qid       = qid_reg;
  assign op_create_sq    = exec && (code_reg == `SMB_QOP_CREATE_SQ);
  assign op_create_cq    = exec && (code_reg == `SMB_QOP_CREATE_CQ);
  assign op_delete_sq    = exec && (code_reg == `SMB_QOP_DELETE_SQ);
  assign op_delete_cq    = exec && (code_reg == `SMB_QOP_DELETE_CQ);
  assign op_free_sq      = free_sq;
  assign op_qid          = qid_reg;
  assign op_base         = base_reg;
  assign op_size         = size_reg;
  assign op_cqid         = cqid_reg;
  assign op_prio         = prio_reg;
  assign op_vector       = vector_reg;
  assign op_ien          = ien_reg;
  assign op_size_parity  = size_parity_reg;
  assign op_sq_parity    = sq_parity_reg;
  assign op_cq_parity    = cq_parity_reg;
  assign cq_create_valid = cq_create_reg;
  assign cq_create_qid   = cq_create_qid_reg;

endmodule
