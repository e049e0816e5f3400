// Simple dual-port RAM wrapper

module smb_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef SMB_ASAP7_MACROS
  // Tile arrays over 4,096 bits with 1R1W register-file macros
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
  localparam TILE_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam TILE_ADDR_W = (DEPTH <= 64) ? 6 : 7;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLS = (WIDTH + 63) / 64;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef SMB_ASAP7_MACROS
      wire [COLS*64-1:0] row_data[0:ROWS-1];
      wire [COLS*64-1:0] wr_data_wide = {{(COLS * 64 - WIDTH) {1'b0}}, wr_data};
      reg  [ROW_W-1:0] rd_row_reg;
      genvar row;
      genvar col;

      // Remember the row read for the output mux
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= (ROWS > 1) ? rd_addr[ADDR_W-1:TILE_ADDR_W] : {ROW_W{1'b0}};
        end
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wr = wr_en && ((ROWS == 1) || (wr_addr[ADDR_W-1:TILE_ADDR_W] == row));
        wire row_rd = rd_en && ((ROWS == 1) || (rd_addr[ADDR_W-1:TILE_ADDR_W] == row));
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 64) begin : g_64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd),
                .raddr_in (rd_addr[TILE_ADDR_W-1:0]),
                .rdata_out(row_data[row][col*64+:64]),
                .wen_in   (row_wr),
                .waddr_in (wr_addr[TILE_ADDR_W-1:0]),
                .wdata_in (wr_data_wide[col*64+:64]),
                .wmask_in ({64{1'b1}})
            );
          end else begin : g_128
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd),
                .raddr_in (rd_addr[TILE_ADDR_W-1:0]),
                .rdata_out(row_data[row][col*64+:64]),
                .wen_in   (row_wr),
                .waddr_in (wr_addr[TILE_ADDR_W-1:0]),
                .wdata_in (wr_data_wide[col*64+:64]),
                .wmask_in ({64{1'b1}})
            );
          end
        end
      end

      assign rd_data = row_data[rd_row_reg][WIDTH-1:0];
`endif
    end else begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Write port
      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      // Read port; a read of the word written in the same cycle returns the old word
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
