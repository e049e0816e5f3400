// Firmware move, completion and Abort requests

`include "smb_defs.vh"

module smb_regs_req (
    input wire clk,
    input wire rst_n,

    // Quiesce
    input wire qsc_start,
    input wire quiescing,
    input wire closed,

    // Firmware access
    input  wire                    write_done,
    input  wire                    read_done,
    input  wire                    setup_read,
    input  wire [`SMB_PADDR_W-1:0] apb_word,
    input  wire [            31:0] wdata,
    output wire                    move_cancel,
    output wire                    abort_cancel,
    output reg  [            31:0] read_value,

    // Firmware data moves
    output wire                     fwm_valid,
    input  wire [              1:0] fwm_ready,
    output wire [   `SMB_TAG_W-1:0] fwm_tag,
    output wire                     fwm_dir,
    output wire [ `SMB_BYTES_W-1:0] fwm_offset,
    output wire [ `SMB_BYTES_W-1:0] fwm_len,
    output wire [ `SMB_BYTES_W-1:0] fwm_buflen,
    input  wire                     mvd_valid,
    input  wire [   `SMB_TAG_W-1:0] mvd_tag,
    input  wire [`SMB_STATUS_W-1:0] mvd_status,

    // Firmware completions
    output wire                     fwc_valid,
    input  wire                     fwc_ready,
    output wire [   `SMB_TAG_W-1:0] fwc_tag,
    output wire [`SMB_STATUS_W-1:0] fwc_status,
    output wire [             31:0] fwc_dw0,

    // Abort requests and answers
    output wire                  abr_valid,
    input  wire                  abr_ready,
    output wire [`SMB_QID_W-1:0] abr_sqid,
    output wire [`SMB_CID_W-1:0] abr_cid,
    input  wire                  abs_valid,
    input  wire                  abs_found
);

  localparam MVD_W = `SMB_TAG_W + `SMB_STATUS_W;
  localparam MVD_DEPTH = 16;
  localparam MVD_PTR_W = 4;
  localparam SC_W = 8;
  localparam SCT_W = 3;
  localparam CPL_SC_LSB = 0;
  localparam CPL_SCT_LSB = 8;
  localparam ABORT_SQID_LSB = 0;
  localparam ABORT_CID_LSB = 16;
  localparam PENDING_BIT = 15;
  localparam MOVE_DIR_BIT = 0;
  localparam MOVE_OPEN_W = 6;

  reg fwm_valid_reg;
  reg fwc_valid_reg;
  reg abr_valid_reg;
  reg move_take_reg;
  reg answer_take_reg;

  // Start firmware data moves
  reg [`SMB_TAG_W-1:0] move_tag_reg;
  reg [`SMB_BYTES_W-1:0] move_offset_reg;
  reg [`SMB_BYTES_W-1:0] move_len_reg;
  reg [`SMB_BYTES_W-1:0] move_buflen_reg;
  reg [`SMB_BYTES_W-1:0] fwm_buflen_reg;
  reg [MOVE_OPEN_W-1:0] move_open_reg;
  reg fwm_dir_reg;
  reg [`SMB_TAG_W-1:0] fwm_tag_reg;
  reg [`SMB_BYTES_W-1:0] fwm_offset_reg;
  reg [`SMB_BYTES_W-1:0] fwm_len_reg;

  wire move_start = write_done && (apb_word == `SMB_APB_MOVE_CMD) && !closed;
  wire mvd_keep = mvd_valid && !quiescing;

  // Take the move on the ready of its own direction
  wire fwm_take = fwm_valid_reg && fwm_ready[fwm_dir_reg];

  assign move_cancel = qsc_start && (fwm_valid_reg || (move_open_reg != {MOVE_OPEN_W{1'b0}}));

  always @(posedge clk) begin
    if (!rst_n) begin
      move_tag_reg    <= {`SMB_TAG_W{1'b0}};
      move_offset_reg <= {`SMB_BYTES_W{1'b0}};
      move_len_reg    <= {`SMB_BYTES_W{1'b0}};
      move_buflen_reg <= {`SMB_BYTES_W{1'b0}};
      move_open_reg   <= {MOVE_OPEN_W{1'b0}};
      fwm_valid_reg   <= 1'b0;
      fwm_dir_reg     <= 1'b0;
    end else begin
      if (write_done && (apb_word == `SMB_APB_MOVE_BUFLEN)) begin
        move_buflen_reg <= wdata[`SMB_BYTES_W-1:0];
      end

      // Count moves taken and not yet reported
      if (qsc_start) begin
        move_open_reg <= {MOVE_OPEN_W{1'b0}};
      end else begin
        move_open_reg <= move_open_reg + {{(MOVE_OPEN_W - 1) {1'b0}}, fwm_take} -
            {{(MOVE_OPEN_W - 1) {1'b0}}, mvd_keep};
      end

      if (write_done && (apb_word == `SMB_APB_MOVE_TAG)) begin
        move_tag_reg <= wdata[`SMB_TAG_W-1:0];
      end
      if (write_done && (apb_word == `SMB_APB_MOVE_OFFSET)) begin
        move_offset_reg <= wdata[`SMB_BYTES_W-1:0];
      end
      if (write_done && (apb_word == `SMB_APB_MOVE_LEN)) begin
        move_len_reg <= wdata[`SMB_BYTES_W-1:0];
      end
      if (move_start) begin
        fwm_valid_reg <= 1'b1;
        fwm_dir_reg   <= wdata[MOVE_DIR_BIT];
      end else if (fwm_take || qsc_start) begin
        fwm_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (move_start) begin
      fwm_tag_reg    <= move_tag_reg;
      fwm_offset_reg <= move_offset_reg;
      fwm_len_reg    <= move_len_reg;
      fwm_buflen_reg <= move_buflen_reg;
    end
  end

  assign fwm_valid  = fwm_valid_reg;
  assign fwm_dir    = fwm_dir_reg;
  assign fwm_tag    = fwm_tag_reg;
  assign fwm_offset = fwm_offset_reg;
  assign fwm_len    = fwm_len_reg;
  assign fwm_buflen = fwm_buflen_reg;

  // Queue move results
  wire               mvd_out_valid;
  wire [  MVD_W-1:0] mvd_out_data;
  wire               mvd_pop = read_done && move_take_reg && !qsc_start;
  /* verilator lint_off UNUSEDSIGNAL */
  // The move-done FIFO has no backpressure, and only the bound checker reads its room flag
  wire               mvd_room;
  wire [MVD_PTR_W:0] mvd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  smb_fifo #(
      .WIDTH(MVD_W),
      .DEPTH(MVD_DEPTH),
      .PTR_W(MVD_PTR_W)
  ) u_move_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_start),
      .in_valid (mvd_keep),
      .in_ready (mvd_room),
      .in_data  ({mvd_status, mvd_tag}),
      .out_valid(mvd_out_valid),
      .out_ready(mvd_pop),
      .out_data (mvd_out_data),
      .count    (mvd_count)
  );

  // Submit firmware completions
  reg [`SMB_TAG_W-1:0] cpl_tag_reg;
  reg [31:0] cpl_dw0_reg;
  reg [7:0] cpl_sc_reg;
  reg [2:0] cpl_sct_reg;
  reg [`SMB_TAG_W-1:0] fwc_tag_reg;
  reg [31:0] fwc_dw0_reg;

  wire cpl_start = write_done && (apb_word == `SMB_APB_CPL_STATUS) && !closed;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_tag_reg   <= {`SMB_TAG_W{1'b0}};
      cpl_dw0_reg   <= 32'd0;
      cpl_sc_reg    <= 8'd0;
      cpl_sct_reg   <= 3'd0;
      fwc_valid_reg <= 1'b0;
    end else begin
      if (write_done && (apb_word == `SMB_APB_CPL_TAG)) begin
        cpl_tag_reg <= wdata[`SMB_TAG_W-1:0];
      end
      if (write_done && (apb_word == `SMB_APB_CPL_DW0)) begin
        cpl_dw0_reg <= wdata;
      end
      if (cpl_start) begin
        cpl_sc_reg    <= wdata[CPL_SC_LSB+:SC_W];
        cpl_sct_reg   <= wdata[CPL_SCT_LSB+:SCT_W];
        fwc_valid_reg <= 1'b1;
      end else if (fwc_ready || qsc_start) begin
        fwc_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cpl_start) begin
      fwc_tag_reg <= cpl_tag_reg;
      fwc_dw0_reg <= cpl_dw0_reg;
    end
  end

  assign fwc_valid  = fwc_valid_reg;
  assign fwc_tag    = fwc_tag_reg;
  assign fwc_dw0    = fwc_dw0_reg;
  assign fwc_status = {cpl_sct_reg, cpl_sc_reg};

  // Pass Abort requests and answers
  reg [`SMB_QID_W-1:0] abr_sqid_reg;
  reg [`SMB_CID_W-1:0] abr_cid_reg;
  reg answer_valid_reg;
  reg answer_found_reg;

  reg abort_open_reg;
  wire abort_start = write_done && (apb_word == `SMB_APB_ABORT_REQ) && !closed;
  wire answer_read = read_done && answer_take_reg;

  assign abort_cancel = qsc_start && (abr_valid_reg || abort_open_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      abr_valid_reg    <= 1'b0;
      abr_sqid_reg     <= {`SMB_QID_W{1'b0}};
      abr_cid_reg      <= {`SMB_CID_W{1'b0}};
      answer_valid_reg <= 1'b0;
      answer_found_reg <= 1'b0;
      abort_open_reg   <= 1'b0;
    end else begin
      if (abort_start) begin
        abr_valid_reg <= 1'b1;
        abr_sqid_reg  <= wdata[ABORT_SQID_LSB+:`SMB_QID_W];
        abr_cid_reg   <= wdata[ABORT_CID_LSB+:`SMB_CID_W];
      end else if (abr_ready || qsc_start) begin
        abr_valid_reg <= 1'b0;
      end

      // Remember a request taken and not yet answered
      if (qsc_start || abs_valid) begin
        abort_open_reg <= 1'b0;
      end else if (abr_valid_reg && abr_ready) begin
        abort_open_reg <= 1'b1;
      end

      if (abs_valid && !quiescing) begin
        answer_valid_reg <= 1'b1;
        answer_found_reg <= abs_found;
      end else if (answer_read) begin
        answer_valid_reg <= 1'b0;
      end
    end
  end

  assign abr_valid = abr_valid_reg;
  assign abr_sqid  = abr_sqid_reg;
  assign abr_cid   = abr_cid_reg;

  // Take a result only when its read was decoded in the setup cycle. A MOVE_DONE or
  // ABORT_ANS read removes only the entry it returned, and an answer arriving in the
  // setup cycle stays valid.
  always @(posedge clk) begin
    if (!rst_n) begin
      move_take_reg   <= 1'b0;
      answer_take_reg <= 1'b0;
    end else begin
      move_take_reg <= setup_read && (apb_word == `SMB_APB_MOVE_DONE) && mvd_out_valid;
      answer_take_reg <= setup_read && (apb_word == `SMB_APB_ABORT_ANS) && answer_valid_reg &&
                         !abs_valid;
    end
  end

  // Read back
  always @(*) begin
    read_value = 32'd0;
    case (apb_word)
      `SMB_APB_MOVE_TAG: read_value = {{(32 - `SMB_TAG_W) {1'b0}}, move_tag_reg};
      `SMB_APB_MOVE_OFFSET: read_value = {{(32 - `SMB_BYTES_W) {1'b0}}, move_offset_reg};
      `SMB_APB_MOVE_LEN: read_value = {{(32 - `SMB_BYTES_W) {1'b0}}, move_len_reg};
      `SMB_APB_MOVE_BUFLEN: read_value = {{(32 - `SMB_BYTES_W) {1'b0}}, move_buflen_reg};
      `SMB_APB_MOVE_CMD: begin
        read_value[MOVE_DIR_BIT] = fwm_dir_reg;
        read_value[PENDING_BIT]  = fwm_valid_reg;
      end
      `SMB_APB_MOVE_DONE:
      read_value = mvd_out_valid ? {1'b1, 4'd0, mvd_out_data[MVD_W-1:`SMB_TAG_W], 6'd0,
                                    mvd_out_data[`SMB_TAG_W-1:0]} : 32'd0;
      `SMB_APB_CPL_TAG: read_value = {{(32 - `SMB_TAG_W) {1'b0}}, cpl_tag_reg};
      `SMB_APB_CPL_DW0: read_value = cpl_dw0_reg;
      `SMB_APB_CPL_STATUS: begin
        read_value[CPL_SC_LSB+:SC_W]   = cpl_sc_reg;
        read_value[CPL_SCT_LSB+:SCT_W] = cpl_sct_reg;
        read_value[PENDING_BIT]        = fwc_valid_reg;
      end
      `SMB_APB_ABORT_REQ: begin
        read_value[ABORT_SQID_LSB+:`SMB_QID_W] = abr_sqid_reg;
        read_value[PENDING_BIT]                = abr_valid_reg;
        read_value[ABORT_CID_LSB+:`SMB_CID_W]  = abr_cid_reg;
      end
      `SMB_APB_ABORT_ANS: read_value = {answer_valid_reg, 30'd0, answer_found_reg};
      default: read_value = 32'd0;
    endcase
  end

endmodule
