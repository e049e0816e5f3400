// Device-to-host write response tracker

`include "smb_defs.vh"

module smb_d2h_resp #(
    parameter COUNT_W = 7
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Write responses of the data contexts
    input wire                  b_valid,
    input wire [`SMB_CTX_W-1:0] b_ctx,
    input wire                  b_err,

    // Commands ready to leave their context
    input  wire [              `SMB_NCTX-1:0] offer,
    output wire [              `SMB_NCTX-1:0] accept,
    input  wire [   `SMB_NCTX*`SMB_TAG_W-1:0] push_tag,
    input  wire [   `SMB_NCTX*`SMB_QID_W-1:0] push_qid,
    input  wire [              `SMB_NCTX-1:0] push_move,
    input  wire [`SMB_NCTX*`SMB_STATUS_W-1:0] push_status,
    input  wire [      `SMB_NCTX*COUNT_W-1:0] push_count,
    output wire [              `SMB_NCTX-1:0] pend_valid,

    // Join event
    output wire                     done_valid,
    output wire [   `SMB_TAG_W-1:0] done_tag,
    output wire [`SMB_STATUS_W-1:0] done_status,
    output wire                     done_move,

    // Write error of a command that already left its context
    output wire                  host_err_valid,
    output wire [`SMB_TAG_W-1:0] host_err_tag,
    output wire [`SMB_QID_W-1:0] host_err_qid,

    output wire busy
);

  localparam NCTX = `SMB_NCTX;
  localparam ENTRY_W = `SMB_TAG_W + `SMB_QID_W + 1 + `SMB_STATUS_W + COUNT_W;

  integer i;
  genvar g;

  wire [NCTX-1:0] pop;
  wire [NCTX-1:0] open_burst;
  wire [`SMB_TAG_W-1:0] offer_tag[0:NCTX-1];
  wire [`SMB_STATUS_W-1:0] offer_status[0:NCTX-1];
  wire [`SMB_TAG_W-1:0] head_tag[0:NCTX-1];
  wire [`SMB_QID_W-1:0] head_qid[0:NCTX-1];
  wire [NCTX-1:0] head_move;
  wire [`SMB_STATUS_W-1:0] head_status[0:NCTX-1];
  wire [COUNT_W-1:0] head_count[0:NCTX-1];
  wire [NCTX-1:0] in_ready;

  reg [COUNT_W-1:0] seen_reg[0:NCTX-1];
  reg [NCTX-1:0] err_reg;

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_pend
      wire [ENTRY_W-1:0] head;
      wire [3:0] count;

      smb_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(8),
          .PTR_W(3)
      ) u_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .clear(clear),
          .in_valid(accept[g] && open_burst[g]),
          .in_ready(in_ready[g]),
          .in_data({
            push_tag[g*`SMB_TAG_W+:`SMB_TAG_W],
            push_qid[g*`SMB_QID_W+:`SMB_QID_W],
            push_move[g],
            push_status[g*`SMB_STATUS_W+:`SMB_STATUS_W],
            push_count[g*COUNT_W+:COUNT_W]
          }),
          .out_valid(pend_valid[g]),
          .out_ready(pop[g]),
          .out_data(head),
          .count(count)
      );

      assign {head_tag[g], head_qid[g], head_move[g], head_status[g], head_count[g]} = head;

      /* verilator lint_off UNUSEDSIGNAL */
      // Room comes from the ready flag, so the count stays unread
      wire unused_count = &{1'b0, count};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // Responses arrive in burst order per context, so the oldest command owns each one
  wire b_old = b_valid && pend_valid[b_ctx];
  wire b_final = b_old && ((seen_reg[b_ctx] + 1'b1) == head_count[b_ctx]);

  // A command with no bursts open completes at once, unless a response completes one
  reg empty_any;
  reg [`SMB_CTX_W-1:0] empty_ctx;
  always @(*) begin
    empty_any = 1'b0;
    empty_ctx = {`SMB_CTX_W{1'b0}};
    for (i = NCTX - 1; i >= 0; i = i - 1) begin
      if (offer[i] && !open_burst[i]) begin
        empty_any = 1'b1;
        empty_ctx = i[`SMB_CTX_W-1:0];
      end
    end
  end

  wire empty_take = empty_any && !b_final;

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_accept
      assign open_burst[g] = (push_count[g*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}});
      assign offer_tag[g] = push_tag[g*`SMB_TAG_W+:`SMB_TAG_W];
      assign offer_status[g] = push_status[g*`SMB_STATUS_W+:`SMB_STATUS_W];
      assign accept[g] = offer[g] && (open_burst[g] ? in_ready[g] : (empty_take && (empty_ctx == g)));
      assign pop[g] = b_final && (b_ctx == g);
    end
  endgenerate

  // Count responses of the oldest command
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      err_reg <= {NCTX{1'b0}};
      for (i = 0; i < NCTX; i = i + 1) begin
        seen_reg[i] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NCTX; i = i + 1) begin
        if (b_old && (b_ctx == i[`SMB_CTX_W-1:0])) begin
          if (b_final) begin
            seen_reg[i] <= {COUNT_W{1'b0}};
            err_reg[i]  <= 1'b0;
          end else begin
            seen_reg[i] <= seen_reg[i] + 1'b1;
            err_reg[i]  <= err_reg[i] || b_err;
          end
        end
      end
    end
  end

  // Report the command, the earlier status first
  wire [`SMB_STATUS_W-1:0] b_status = (head_status[b_ctx] != `SMB_ST_SUCCESS) ? head_status[b_ctx] :
      ((err_reg[b_ctx] || b_err) ? `SMB_ST_DATA_XFER_ERROR : `SMB_ST_SUCCESS);

  reg done_valid_reg;
  reg [`SMB_TAG_W-1:0] done_tag_reg;
  reg [`SMB_STATUS_W-1:0] done_status_reg;
  reg done_move_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= b_final || empty_take;
    end
  end

  always @(posedge clk) begin
    if (b_final) begin
      done_tag_reg    <= head_tag[b_ctx];
      done_status_reg <= b_status;
      done_move_reg   <= head_move[b_ctx];
    end else if (empty_take) begin
      done_tag_reg    <= offer_tag[empty_ctx];
      done_status_reg <= offer_status[empty_ctx];
      done_move_reg   <= push_move[empty_ctx];
    end
  end

  assign done_valid = done_valid_reg;
  assign done_tag = done_tag_reg;
  assign done_status = done_status_reg;
  assign done_move = done_move_reg;

  assign host_err_valid = b_old && b_err;
  assign host_err_tag = head_tag[b_ctx];
  assign host_err_qid = head_qid[b_ctx];

  assign busy = |pend_valid || done_valid_reg;

endmodule
