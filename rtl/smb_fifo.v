// Register FIFO

module smb_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [  PTR_W:0] count
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W:0] count_reg;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready  = rst_n && (count_reg != DEPTH[PTR_W:0]);
  assign out_valid = (count_reg != {(PTR_W + 1) {1'b0}});
  assign count     = count_reg;

  // Read the head entry
  generate
    if (DEPTH == (1 << PTR_W)) begin : g_full_range
      assign out_data = mem_reg[rd_ptr_reg];
    end else begin : g_short_range
      // The pointer never passes DEPTH-1, but its spare codes still read the last entry,
      // because a plain index past the array reads x, which synthesis fills at will.
      reg [WIDTH-1:0] head_data;
      integer entry;

      always @(*) begin
        head_data = mem_reg[DEPTH-1];
        for (entry = 0; entry < DEPTH - 1; entry = entry + 1) begin
          if (rd_ptr_reg == entry[PTR_W-1:0]) begin
            head_data = mem_reg[entry];
          end
        end
      end

      assign out_data = head_data;
    end
  endgenerate

  // Write entries, not reset
  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= in_data;
    end
  end

  // Move pointers and count
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      case ({
        push, pop
      })
        2'b10:   count_reg <= count_reg + 1'b1;
        2'b01:   count_reg <= count_reg - 1'b1;
        default: count_reg <= count_reg;
      endcase
    end
  end

endmodule
