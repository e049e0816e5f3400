// Tag FIFO in RAM

`include "smb_defs.vh"

module smb_ctag_tagq (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire                     push_valid,
    input  wire [   `SMB_TAG_W-1:0] push_tag,
    output wire                     out_valid,
    input  wire                     out_ready,
    output wire [   `SMB_TAG_W-1:0] out_tag,
    output wire [`SMB_TAGCNT_W-1:0] count
);

  localparam TAG_W = `SMB_TAG_W;
  localparam CNT_W = `SMB_TAGCNT_W;

  reg  [TAG_W-1:0] wr_ptr_reg;
  reg  [TAG_W-1:0] rd_ptr_reg;
  reg  [CNT_W-1:0] ram_count_reg;
  reg  [CNT_W-1:0] count_reg;
  reg              rd_pending_reg;

  wire [      2:0] head_count;
  wire [TAG_W-1:0] ram_rd_data;

  // Bypass the RAM while it holds nothing, so order is kept
  wire             ram_empty = (ram_count_reg == {CNT_W{1'b0}});
  wire             direct = push_valid && ram_empty && !rd_pending_reg && (head_count != 3'd4);
  wire             ram_push = push_valid && !direct;
  wire             ram_pop = !ram_empty && ({1'b0, head_count} + {3'b000, rd_pending_reg} < 4'd3);

  smb_ram_1r1w #(
      .DEPTH (`SMB_NTAG),
      .WIDTH (TAG_W),
      .ADDR_W(TAG_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_push),
      .wr_addr(wr_ptr_reg),
      .wr_data(push_tag),
      .rd_en  (ram_pop),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  // Keep head entries in flops, room is counted before each read
  wire head_in_ready;

  smb_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (direct || rd_pending_reg),
      .in_ready (head_in_ready),
      .in_data  (rd_pending_reg ? ram_rd_data : push_tag),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_tag),
      .count    (head_count)
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_reg     <= {TAG_W{1'b0}};
      rd_ptr_reg     <= {TAG_W{1'b0}};
      ram_count_reg  <= {CNT_W{1'b0}};
      count_reg      <= {CNT_W{1'b0}};
      rd_pending_reg <= 1'b0;
    end else begin
      rd_pending_reg <= ram_pop;
      if (ram_push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (ram_pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      ram_count_reg <= ram_count_reg + {{(CNT_W - 1) {1'b0}}, ram_push} -
                       {{(CNT_W - 1) {1'b0}}, ram_pop};
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, push_valid} -
                   {{(CNT_W - 1) {1'b0}}, out_valid && out_ready};
    end
  end

  assign count = count_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = head_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
