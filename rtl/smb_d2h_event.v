// Device-to-host error log events

`include "smb_defs.vh"

module smb_d2h_event (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Errors of the commands in the contexts, host write, DRAM read and tuple check
    input wire [              `SMB_NCTX-1:0] load,
    input wire [              `SMB_NCTX-1:0] busy,
    input wire [            3*`SMB_NCTX-1:0] events,
    input wire [`SMB_NCTX*`SMB_STATUS_W-1:0] status,
    input wire [   `SMB_NCTX*`SMB_TAG_W-1:0] tag,
    input wire [   `SMB_NCTX*`SMB_QID_W-1:0] qid,

    // Write error of a command that already left its context
    input wire                  host_err_valid,
    input wire [`SMB_TAG_W-1:0] host_err_tag,
    input wire [`SMB_QID_W-1:0] host_err_qid,

    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 pending
);

  localparam NCTX = `SMB_NCTX;
  localparam EV_HOST = 0;
  localparam EV_DRAM = 1;
  localparam EV_PI = 2;

  integer i;
  genvar g;

  wire [`SMB_STATUS_W-1:0] status_of[0:NCTX-1];
  wire [`SMB_TAG_W-1:0] tag_of[0:NCTX-1];
  wire [`SMB_QID_W-1:0] qid_of[0:NCTX-1];

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_ctx
      assign status_of[g] = status[g*`SMB_STATUS_W+:`SMB_STATUS_W];
      assign tag_of[g] = tag[g*`SMB_TAG_W+:`SMB_TAG_W];
      assign qid_of[g] = qid[g*`SMB_QID_W+:`SMB_QID_W];
    end
  endgenerate

  reg  [3*NCTX-1:0] pend_reg;
  reg  [3*NCTX-1:0] logged_reg;

  // Pick one log entry a cycle
  wire [3*NCTX-1:0] first = pend_reg & (~pend_reg + 1'b1);
  wire [3*NCTX-1:0] take = host_err_valid ? {3 * NCTX{1'b0}} : first;

  // Log each error kind once per command
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pend_reg   <= {3 * NCTX{1'b0}};
      logged_reg <= {3 * NCTX{1'b0}};
    end else begin
      for (i = 0; i < NCTX; i = i + 1) begin
        if (load[i]) begin
          logged_reg[i*3+:3] <= 3'b000;
        end else if (busy[i]) begin
          logged_reg[i*3+:3] <= logged_reg[i*3+:3] | events[i*3+:3];
        end
        if (busy[i]) begin
          pend_reg[i*3+:3] <= (pend_reg[i*3+:3] | (events[i*3+:3] & ~logged_reg[i*3+:3])) &
              ~take[i*3+:3];
        end else begin
          pend_reg[i*3+:3] <= pend_reg[i*3+:3] & ~take[i*3+:3];
        end
      end
    end
  end

  reg ev_valid_reg;
  reg [`SMB_EV_W-1:0] ev_data_reg;
  reg [7:0] code;
  reg [`SMB_CTX_W-1:0] ctx;

  always @(*) begin
    code = `SMB_EVC_HOST_WRITE_ERR;
    ctx  = {`SMB_CTX_W{1'b0}};
    for (i = 0; i < NCTX; i = i + 1) begin
      if (take[i*3+EV_HOST]) begin
        code = `SMB_EVC_HOST_WRITE_ERR;
        ctx  = i[`SMB_CTX_W-1:0];
      end
      if (take[i*3+EV_DRAM]) begin
        code = `SMB_EVC_DRAM_READ_ERR;
        ctx  = i[`SMB_CTX_W-1:0];
      end
      if (take[i*3+EV_PI]) begin
        code = `SMB_EVC_PI_READ_ERR;
        ctx  = i[`SMB_CTX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ev_valid_reg <= 1'b0;
    end else begin
      ev_valid_reg <= host_err_valid || (|pend_reg);
    end
  end

  // Log a write error of a retired command ahead of the others, since it cannot wait
  always @(posedge clk) begin
    if (host_err_valid) begin
      ev_data_reg <= {
        21'd0, `SMB_ST_DATA_XFER_ERROR, 6'd0, host_err_tag, host_err_qid, `SMB_EVC_HOST_WRITE_ERR
      };
    end else if (|pend_reg) begin
      ev_data_reg <= {21'd0, status_of[ctx], 6'd0, tag_of[ctx], qid_of[ctx], code};
    end
  end

  assign ev_valid = ev_valid_reg;
  assign ev_data  = ev_data_reg;
  assign pending  = ev_valid_reg || (|pend_reg);

endmodule
