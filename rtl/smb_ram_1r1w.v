// Simple dual-port RAM wrapper

module smb_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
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
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);

  // Register-file macros: 32x46, 64x64 and 128x64
  localparam KIND_32X46 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND_128X64 = 2;

  function integer kind_depth(input integer kind);
    kind_depth = (kind == KIND_32X46) ? 32 : (kind == KIND_64X64) ? 64 : 128;
  endfunction

  function integer kind_width(input integer kind);
    kind_width = (kind == KIND_32X46) ? 46 : 64;
  endfunction

  // Macro area in thousandths of a square micron
  function integer kind_area(input integer kind);
    kind_area = (kind == KIND_32X46) ? 82413 : (kind == KIND_64X64) ? 229324 : 275188;
  endfunction

  // Narrow words are folded several to a macro line and written through the bit mask,
  // because a 1024x11 array would otherwise fill eight 128x64 macros instead of two.
  // Area of one tiling, or -1 where the folded words do not fit one macro line
  function integer tiling_area(input integer kind, input integer fold_log);
    integer fold;
    integer lines;
    integer rows;
    integer cols;
    begin
      fold = 1 << fold_log;
      if (fold > 1 && fold * WIDTH > kind_width(kind)) begin
        tiling_area = -1;
      end else begin
        lines = (DEPTH + fold - 1) / fold;
        rows = (lines + kind_depth(kind) - 1) / kind_depth(kind);
        cols = (fold > 1) ? 1 : (WIDTH + kind_width(kind) - 1) / kind_width(kind);
        tiling_area = rows * cols * kind_area(kind);
      end
    end
  endfunction

  // Pick the smallest tiling, returned as kind * 16 + fold_log
  function integer best_tiling(input integer max_fold_log);
    integer kind;
    integer fold_log;
    integer area;
    integer best_area;
    begin
      best_tiling = KIND_128X64 * 16;
      best_area   = -1;
      for (fold_log = 0; fold_log <= max_fold_log; fold_log = fold_log + 1) begin
        for (kind = 0; kind < 3; kind = kind + 1) begin
          area = tiling_area(kind, fold_log);
          if (area >= 0 && (best_area < 0 || area < best_area)) begin
            best_area   = area;
            best_tiling = kind * 16 + fold_log;
          end
        end
      end
    end
  endfunction

  localparam TILING = best_tiling(6);
  localparam TILE_KIND = TILING / 16;
  localparam FOLD_LOG = TILING % 16;
  localparam FOLD = 1 << FOLD_LOG;
  localparam TILE_DEPTH = kind_depth(TILE_KIND);
  localparam TILE_WIDTH = kind_width(TILE_KIND);
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam LINES = (DEPTH + FOLD - 1) / FOLD;
  localparam ROWS = (LINES + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLS = (FOLD > 1) ? 1 : (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam LINE_W = COLS * TILE_WIDTH;
  localparam USED_W = FOLD * WIDTH;
  localparam LOW_W = FOLD_LOG + TILE_ADDR_W;
  localparam ROW_W = (ROWS > 1) ? ADDR_W - LOW_W : 1;
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef SMB_ASAP7_MACROS
      wire [LINE_W-1:0] row_data[0:ROWS-1];
      wire [LINE_W-1:0] wr_line;
      wire [LINE_W-1:0] wr_mask;
      wire [TILE_ADDR_W-1:0] wr_tile_addr;
      wire [TILE_ADDR_W-1:0] rd_tile_addr;
      wire [LINE_W-1:0] rd_line;
      genvar row;
      genvar col;
      genvar lane;

      // Take the macro line from the address
      if (ADDR_W >= LOW_W) begin : g_addr
        assign wr_tile_addr = wr_addr[FOLD_LOG+:TILE_ADDR_W];
        assign rd_tile_addr = rd_addr[FOLD_LOG+:TILE_ADDR_W];
      end else begin : g_addr_short
        assign wr_tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      end

      // Place the word in every lane and write only the addressed lane
      if (FOLD > 1) begin : g_fold
        for (lane = 0; lane < FOLD; lane = lane + 1) begin : g_lane
          localparam [FOLD_LOG-1:0] LANE = lane;
          assign wr_line[lane*WIDTH+:WIDTH] = wr_data;
          assign wr_mask[lane*WIDTH+:WIDTH] = {WIDTH{wr_addr[FOLD_LOG-1:0] == LANE}};
        end
      end else begin : g_wide
        assign wr_line[WIDTH-1:0] = wr_data;
        assign wr_mask[WIDTH-1:0] = {WIDTH{1'b1}};
      end
      if (LINE_W > USED_W) begin : g_pad
        assign wr_line[LINE_W-1:USED_W] = {(LINE_W - USED_W) {1'b0}};
        assign wr_mask[LINE_W-1:USED_W] = {(LINE_W - USED_W) {1'b0}};
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wr;
        wire row_rd;

        // Decode the row
        if (ROWS > 1) begin : g_decode
          localparam [ROW_W-1:0] ROW_INDEX = row;
          assign row_wr = wr_en && (wr_addr[ADDR_W-1-:ROW_W] == ROW_INDEX);
          assign row_rd = rd_en && (rd_addr[ADDR_W-1-:ROW_W] == ROW_INDEX);
        end else begin : g_single
          assign row_wr = wr_en;
          assign row_rd = rd_en;
        end

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (TILE_KIND == KIND_32X46) begin : g_32x46
            fakeregfile_32x46 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd),
                .raddr_in (rd_tile_addr),
                .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wen_in   (row_wr),
                .waddr_in (wr_tile_addr),
                .wdata_in (wr_line[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (wr_mask[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (TILE_KIND == KIND_64X64) begin : g_64x64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd),
                .raddr_in (rd_tile_addr),
                .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wen_in   (row_wr),
                .waddr_in (wr_tile_addr),
                .wdata_in (wr_line[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (wr_mask[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd),
                .raddr_in (rd_tile_addr),
                .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wen_in   (row_wr),
                .waddr_in (wr_tile_addr),
                .wdata_in (wr_line[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (wr_mask[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end

      // Select the row read last
      if (ROWS > 1) begin : g_row_mux
        reg [ROW_W-1:0] rd_row_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_reg <= rd_addr[ADDR_W-1-:ROW_W];
          end
        end

        assign rd_line = row_data[rd_row_reg];
      end else begin : g_row_one
        assign rd_line = row_data[0];
      end

      // Select the word in the line
      if (FOLD > 1) begin : g_lane_mux
        reg [FOLD_LOG-1:0] rd_lane_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_lane_reg <= rd_addr[FOLD_LOG-1:0];
          end
        end

        wire [WIDTH-1:0] lane_data[0:FOLD-1];

        for (lane = 0; lane < FOLD; lane = lane + 1) begin : g_lane_data
          assign lane_data[lane] = rd_line[lane*WIDTH+:WIDTH];
        end

        assign rd_data = lane_data[rd_lane_reg];
      end else begin : g_lane_one
        assign rd_data = rd_line[WIDTH-1:0];
      end

      // Padding bits of the macros are never read
      if (LINE_W > USED_W) begin : g_unused
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_bits = &{1'b0, rd_line[LINE_W-1:USED_W]};
        /* verilator lint_on UNUSEDSIGNAL */
      end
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
