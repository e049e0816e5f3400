// Round-robin picker

module smb_rr_pick #(
    parameter N = 8,
    parameter IDX_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [    N-1:0] req,
    input  wire             advance,
    output wire             grant_valid,
    output wire [    N-1:0] grant,
    output wire [IDX_W-1:0] grant_idx
);

  reg     [    N-1:0] last_reg;
  wire    [    N-1:0] mask;
  wire    [    N-1:0] req_masked;
  wire    [    N-1:0] grant_masked;
  wire    [    N-1:0] grant_plain;
  reg     [IDX_W-1:0] idx;
  integer             i;

  // Requests above the last grant win first
  assign mask = ~((last_reg - 1'b1) | last_reg);
  assign req_masked = req & mask;
  assign grant_masked = req_masked & (~req_masked + 1'b1);
  assign grant_plain = req & (~req + 1'b1);
  assign grant = (|req_masked) ? grant_masked : grant_plain;
  assign grant_valid = |req;

  // Encode the one-hot grant
  always @(*) begin
    idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        idx = idx | i[IDX_W-1:0];
      end
    end
  end

  assign grant_idx = idx;

  // Remember the last grant
  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg <= {{(N - 1) {1'b0}}, 1'b1};
    end else if (advance && grant_valid) begin
      last_reg <= grant;
    end
  end

endmodule
