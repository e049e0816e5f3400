// Output register stage

module smb_ctag_stage #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg             valid_reg;
  reg [WIDTH-1:0] data_reg;

  // Refill in the cycle the held entry leaves, so one entry passes per cycle
  assign in_ready  = !valid_reg || out_ready;
  assign out_valid = valid_reg;
  assign out_data  = data_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg <= 1'b0;
    end else if (in_valid && in_ready) begin
      valid_reg <= 1'b1;
    end else if (out_ready) begin
      valid_reg <= 1'b0;
    end
  end

  // Hold data, not reset
  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      data_reg <= in_data;
    end
  end

endmodule
