// Firmware queue operation registers

`include "smb_defs.vh"

module smb_regs_qop (
    input wire clk,
    input wire rst_n,

    // Quiesce
    input wire qsc_start,
    input wire quiesce_held,
    input wire closed,

    // Firmware access
    input  wire                    write_done,
    input  wire [`SMB_PADDR_W-1:0] apb_word,
    input  wire [            31:0] wdata,
    input  wire                    done_flag,
    output wire                    cancel,
    output wire                    accept,
    output reg  [            31:0] read_value,

    // Queue context
    output wire                    qop_valid,
    input  wire                    qop_ready,
    output wire [  `SMB_QOP_W-1:0] qop_code,
    output wire [  `SMB_QID_W-1:0] qop_qid,
    output wire [            63:0] qop_base,
    output wire [`SMB_QSIZE_W-1:0] qop_size,
    output wire [  `SMB_QID_W-1:0] qop_cqid,
    output wire [ `SMB_PRIO_W-1:0] qop_prio,
    output wire [  `SMB_VEC_W-1:0] qop_vector,
    output wire                    qop_ien,
    input  wire                    qop_done_valid,
    input  wire [  `SMB_QOP_W-1:0] qop_done_status
);

  localparam ATTR_CQID_LSB = 0;
  localparam ATTR_PRIO_LSB = 8;
  localparam ATTR_VECTOR_LSB = 16;
  localparam ATTR_IEN_BIT = 24;
  localparam CMD_CODE_LSB = 0;
  localparam CMD_QID_LSB = 8;

  // Queue operation state, cancelled by a quiesce
  // A cancelled operation that the queue context had taken still ends with a done pulse,
  // which is swallowed.
  reg qop_valid_reg;
  reg qop_wait_reg;
  reg qop_orphan_reg;
  wire qop_busy = qop_valid_reg || qop_wait_reg;
  wire qop_start = write_done && (apb_word == `SMB_APB_QOP_CMD) && !qop_busy && !closed &&
       !qop_orphan_reg;
  wire qop_cancel = qsc_start && qop_busy && !qop_done_valid;
  wire qop_accept = qop_done_valid && !qop_orphan_reg && !quiesce_held;

  // Stage queue operations
  reg [63:0] qop_base_reg;
  reg [`SMB_QSIZE_W-1:0] qop_size_reg;
  reg [`SMB_QID_W-1:0] qop_cqid_reg;
  reg [`SMB_PRIO_W-1:0] qop_prio_reg;
  reg [`SMB_VEC_W-1:0] qop_vector_reg;
  reg qop_ien_reg;
  reg [`SMB_QOP_W-1:0] qop_code_reg;
  reg [`SMB_QID_W-1:0] qop_qid_reg;
  reg [63:0] req_base_reg;
  reg [`SMB_QSIZE_W-1:0] req_size_reg;
  reg [`SMB_QID_W-1:0] req_cqid_reg;
  reg [`SMB_PRIO_W-1:0] req_prio_reg;
  reg [`SMB_VEC_W-1:0] req_vector_reg;
  reg req_ien_reg;
  reg [`SMB_QOP_W-1:0] qop_status_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      qop_base_reg   <= 64'd0;
      qop_size_reg   <= {`SMB_QSIZE_W{1'b0}};
      qop_cqid_reg   <= {`SMB_QID_W{1'b0}};
      qop_prio_reg   <= {`SMB_PRIO_W{1'b0}};
      qop_vector_reg <= {`SMB_VEC_W{1'b0}};
      qop_ien_reg    <= 1'b0;
      qop_code_reg   <= {`SMB_QOP_W{1'b0}};
      qop_qid_reg    <= {`SMB_QID_W{1'b0}};
    end else if (write_done) begin
      case (apb_word)
        `SMB_APB_QOP_BASE_LO: qop_base_reg[31:0] <= wdata;
        `SMB_APB_QOP_BASE_HI: qop_base_reg[63:32] <= wdata;
        `SMB_APB_QOP_SIZE:    qop_size_reg <= wdata[`SMB_QSIZE_W-1:0];
        `SMB_APB_QOP_ATTR: begin
          qop_cqid_reg   <= wdata[ATTR_CQID_LSB+:`SMB_QID_W];
          qop_prio_reg   <= wdata[ATTR_PRIO_LSB+:`SMB_PRIO_W];
          qop_vector_reg <= wdata[ATTR_VECTOR_LSB+:`SMB_VEC_W];
          qop_ien_reg    <= wdata[ATTR_IEN_BIT];
        end
        `SMB_APB_QOP_CMD: begin
          if (qop_start) begin
            qop_code_reg <= wdata[CMD_CODE_LSB+:`SMB_QOP_W];
            qop_qid_reg  <= wdata[CMD_QID_LSB+:`SMB_QID_W];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Copy the staging registers when the operation starts
  always @(posedge clk) begin
    if (qop_start) begin
      req_base_reg   <= qop_base_reg;
      req_size_reg   <= qop_size_reg;
      req_cqid_reg   <= qop_cqid_reg;
      req_prio_reg   <= qop_prio_reg;
      req_vector_reg <= qop_vector_reg;
      req_ien_reg    <= qop_ien_reg;
    end
  end

  // Hand the operation over and wait for its done pulse
  always @(posedge clk) begin
    if (!rst_n) begin
      qop_valid_reg  <= 1'b0;
      qop_wait_reg   <= 1'b0;
      qop_status_reg <= `SMB_QOPST_OK;
      qop_orphan_reg <= 1'b0;
    end else begin
      if (qop_start) begin
        qop_valid_reg <= 1'b1;
      end else if (qop_ready || qsc_start) begin
        qop_valid_reg <= 1'b0;
      end
      qop_wait_reg <= (qop_wait_reg || (qop_valid_reg && qop_ready)) && !qop_done_valid &&
          !qsc_start;
      if (qop_cancel) begin
        qop_orphan_reg <= qop_wait_reg || qop_ready;
      end else if (qop_done_valid) begin
        qop_orphan_reg <= 1'b0;
      end
      if (qop_cancel) begin
        qop_status_reg <= `SMB_QOPST_CANCELLED;
      end else if (qop_accept) begin
        qop_status_reg <= qop_done_status;
      end
    end
  end
  assign cancel     = qop_cancel;
  assign accept     = qop_accept;
  assign qop_valid  = qop_valid_reg;
  assign qop_code   = qop_code_reg;
  assign qop_qid    = qop_qid_reg;
  assign qop_base   = req_base_reg;
  assign qop_size   = req_size_reg;
  assign qop_cqid   = req_cqid_reg;
  assign qop_prio   = req_prio_reg;
  assign qop_vector = req_vector_reg;
  assign qop_ien    = req_ien_reg;

  // Read back
  always @(*) begin
    read_value = 32'd0;
    case (apb_word)
      `SMB_APB_QOP_BASE_LO: read_value = qop_base_reg[31:0];
      `SMB_APB_QOP_BASE_HI: read_value = qop_base_reg[63:32];
      `SMB_APB_QOP_SIZE:    read_value = {{(32 - `SMB_QSIZE_W) {1'b0}}, qop_size_reg};
      `SMB_APB_QOP_ATTR: begin
        read_value[ATTR_CQID_LSB+:`SMB_QID_W]   = qop_cqid_reg;
        read_value[ATTR_PRIO_LSB+:`SMB_PRIO_W]  = qop_prio_reg;
        read_value[ATTR_VECTOR_LSB+:`SMB_VEC_W] = qop_vector_reg;
        read_value[ATTR_IEN_BIT]                = qop_ien_reg;
      end
      `SMB_APB_QOP_CMD: begin
        read_value[CMD_CODE_LSB+:`SMB_QOP_W] = qop_code_reg;
        read_value[CMD_QID_LSB+:`SMB_QID_W]  = qop_qid_reg;
      end
      `SMB_APB_QOP_STATUS:  read_value = {25'd0, qop_status_reg, 2'd0, done_flag, qop_busy};
      default:              read_value = 32'd0;
    endcase
  end

endmodule
