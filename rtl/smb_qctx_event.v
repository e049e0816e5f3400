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
    output wire [     `SMB_EV_W-1:0] ev_data,
    output wire [               2:0] ev_lost
);

  localparam EW = `SMB_EV_W;

  reg     [NSRC-1:0] pend_reg;
  reg     [  EW-1:0] pend_data_reg[0:NSRC-1];
  reg                ev_valid_reg;
  reg     [  EW-1:0] ev_data_reg;
  reg     [NSRC-1:0] grant;
  reg     [  EW-1:0] grant_data;
  reg     [     2:0] lost_reg;
  reg     [     2:0] lost_count;
  integer            gi;
  integer            di;
  integer            li;

  // Send the lowest pending source first
  always @(*) begin
    grant      = {NSRC{1'b0}};
    grant_data = pend_data_reg[0];
    for (gi = NSRC - 1; gi >= 0; gi = gi - 1) begin
      if (pend_reg[gi]) begin
        grant      = {NSRC{1'b0}};
        grant[gi]  = 1'b1;
        grant_data = pend_data_reg[gi];
      end
    end
  end

  // Count the events that find their source's place still taken
  always @(*) begin
    lost_count = 3'd0;
    for (li = 0; li < NSRC; li = li + 1) begin
      if (src_valid[li] && pend_reg[li] && !grant[li]) begin
        lost_count = lost_count + 3'd1;
      end
    end
  end

  // Hold one event per source. A second event from a source whose first is
  // still waiting is dropped and counted into the error log's lost-event record.
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg     <= {NSRC{1'b0}};
      ev_valid_reg <= 1'b0;
      lost_reg     <= 3'd0;
    end else begin
      pend_reg     <= (pend_reg & ~grant) | src_valid;
      ev_valid_reg <= |pend_reg;
      lost_reg     <= lost_count;
    end
    if (|pend_reg) begin
      ev_data_reg <= grant_data;
    end
    for (di = 0; di < NSRC; di = di + 1) begin
      if (src_valid[di] && !(pend_reg[di] && !grant[di])) begin
        pend_data_reg[di] <= src_data[di*EW+:EW];
      end
    end
  end

  assign ev_valid = ev_valid_reg;
  assign ev_data  = ev_data_reg;
  assign ev_lost  = lost_reg;

endmodule
