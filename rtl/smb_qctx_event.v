// Queue context event merge

`include "smb_defs.vh"

module smb_qctx_event #(
    parameter NSRC = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [          NSRC-1:0] src_valid,
    input  wire [NSRC*`SMB_EV_W-1:0] src_data,
    output wire                      ev_valid,
    output wire [     `SMB_EV_W-1:0] ev_data
);

  localparam EW = `SMB_EV_W;

  reg     [NSRC-1:0] pend_reg;
  reg     [  EW-1:0] pend_data_reg[0:NSRC-1];
  reg                ev_valid_reg;
  reg     [  EW-1:0] ev_data_reg;
  reg     [NSRC-1:0] grant;
  reg     [  EW-1:0] grant_data;
  integer            i;

  // Send the lowest pending source first
  always @(*) begin
    grant      = {NSRC{1'b0}};
    grant_data = pend_data_reg[0];
    for (i = NSRC - 1; i >= 0; i = i - 1) begin
      if (pend_reg[i]) begin
        grant      = {NSRC{1'b0}};
        grant[i]   = 1'b1;
        grant_data = pend_data_reg[i];
      end
    end
  end

  // Hold one event per source. A second event from a source whose first is
  // still waiting is dropped, as the error log would count an overflow.
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg     <= {NSRC{1'b0}};
      ev_valid_reg <= 1'b0;
    end else begin
      pend_reg     <= (pend_reg & ~grant) | src_valid;
      ev_valid_reg <= |pend_reg;
    end
    if (|pend_reg) begin
      ev_data_reg <= grant_data;
    end
    for (i = 0; i < NSRC; i = i + 1) begin
      if (src_valid[i] && !(pend_reg[i] && !grant[i])) begin
        pend_data_reg[i] <= src_data[i*EW+:EW];
      end
    end
  end

  assign ev_valid = ev_valid_reg;
  assign ev_data  = ev_data_reg;

endmodule
