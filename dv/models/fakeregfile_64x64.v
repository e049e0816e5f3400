// Register-file macro model, 64 words of 64 bits

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem_reg[0:63];

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read a registered word; a word written in the same cycle reads as its old value
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_reg[raddr_in];
    end
  end

endmodule
