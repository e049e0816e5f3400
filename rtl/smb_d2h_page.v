// Device-to-host page queue

`include "smb_defs.vh"

module smb_d2h_page (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Page requests of one context
    input  wire                 in_valid,
    output wire                 in_ready,
    input  wire [`SMB_PG_W-1:0] in_page,
    output wire                 room,

    // Head page, split into burst fields
    input  wire                     pop,
    output wire                     head_valid,
    output wire [             57:0] head_line,
    output wire [              5:0] head_host_last,
    output wire [             11:0] head_first_beat,
    output wire [             11:0] head_last_beat,
    output wire [              6:0] head_read_last,
    output wire [             11:0] head_release,
    output wire [              5:0] head_first_lane,
    output wire [              5:0] head_end_lane,
    output wire                     head_pull,
    output wire [              5:0] head_rotate,
    output wire                     head_last,
    output wire                     head_err,
    output wire [`SMB_STATUS_W-1:0] head_status,
    output wire                     head_bucket,
    output wire                     head_meta
);

  localparam ENTRY_W = 58 + 6 + 12 + 12 + 7 + 12 + 6 + 6 + 1 + 6 + 1 + 1 + `SMB_STATUS_W + 1 + 1;
  localparam HOST_PAGE = 13'd4096;

  // Burst fields of a page piece, from its length minus one. Only the beat-level bits of the
  // byte positions are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  function [ENTRY_W-1:0] page_entry;
    input [`SMB_HADDR_W-1:0] addr;
    input [`SMB_PGLEN_W-1:0] len_m1;
    input [`SMB_BYTES_W-1:0] offset;
    input [1:0] kind;
    input [`SMB_STATUS_W+1:0] tail;
    reg [12:0] host_span;
    reg [12:0] cmd_span;
    reg [`SMB_BYTES_W:0] last_byte;
    reg [`SMB_BYTES_W:0] end_byte;
    begin
      host_span = {7'd0, addr[5:0]} + len_m1;
      cmd_span = {7'd0, offset[5:0]} + len_m1;
      last_byte = {1'b0, offset} + {6'd0, len_m1};
      end_byte = {1'b0, offset} + {6'd0, len_m1} + 19'd1;
      page_entry = {
        addr[63:6],
        host_span[11:6],
        offset[17:6],
        last_byte[17:6],
        cmd_span[12:6],
        end_byte[17:6],
        addr[5:0],
        addr[5:0] + len_m1[5:0] + 6'd1,
        (offset[5:0] >= addr[5:0]),
        offset[5:0] - addr[5:0],
        tail,
        kind
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Second piece of a metadata page that crosses a host page
  reg                     split_valid_reg;
  reg  [`SMB_HADDR_W-1:0] split_addr_reg;
  reg  [`SMB_PGLEN_W-1:0] split_len_m1_reg;
  reg  [`SMB_BYTES_W-1:0] split_offset_reg;

  wire                    fifo_in_ready;
  wire [             2:0] count;
  wire                    take = in_valid && in_ready;

  // Cut a metadata page at the host page boundary
  wire                    in_meta = in_page[`SMB_PG_META] && !in_page[`SMB_PG_ERR];
  wire [`SMB_HADDR_W-1:0] in_addr = in_page[`SMB_PG_ADDR];
  wire [`SMB_PGLEN_W-1:0] in_len = in_page[`SMB_PG_LEN];
  wire [`SMB_BYTES_W-1:0] in_offset = in_page[`SMB_PG_OFFSET];
  wire [`SMB_PGLEN_W-1:0] to_boundary = HOST_PAGE - {1'b0, in_addr[11:0]};
  wire [  `SMB_PGLEN_W:0] in_end = {2'b00, in_addr[11:0]} + {1'b0, in_len};
  wire                    in_cross = in_meta && (in_end > {1'b0, HOST_PAGE});

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      split_valid_reg <= 1'b0;
    end else if (take && in_cross) begin
      split_valid_reg <= 1'b1;
    end else if (fifo_in_ready) begin
      split_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take && in_cross) begin
      split_addr_reg   <= {in_addr[63:12] + 52'd1, 12'd0};
      split_len_m1_reg <= in_len - to_boundary - 13'd1;
      split_offset_reg <= in_offset + {5'd0, to_boundary};
    end
  end

  // Find room from the count, to keep the reset off the ready
  assign in_ready = (count != 3'd4) && !split_valid_reg;

  // Work out the fields of the whole page, of its piece up to the host page boundary and of
  // a waiting second piece side by side, so the cut decision only selects among them. The
  // length of the first piece minus one is the complement of the address within its page.
  wire [1:0] in_kind = {in_page[`SMB_PG_BUCKET], in_page[`SMB_PG_META]};
  wire [`SMB_STATUS_W+1:0] in_tail = {
    in_page[`SMB_PG_LAST], in_page[`SMB_PG_ERR], in_page[`SMB_PG_STATUS]
  };
  wire [ENTRY_W-1:0] whole_entry = page_entry(in_addr, in_len - 13'd1, in_offset, in_kind, in_tail);
  wire [ENTRY_W-1:0] cut_entry = page_entry(
      in_addr, {1'b0, ~in_addr[11:0]}, in_offset, 2'b01, in_tail
  );
  wire [ENTRY_W-1:0] split_entry = page_entry(
      split_addr_reg, split_len_m1_reg, split_offset_reg, 2'b01, {(`SMB_STATUS_W + 2) {1'b0}}
  );
  wire [ENTRY_W-1:0] entry = split_valid_reg ? split_entry : (in_cross ? cut_entry : whole_entry);

  wire [ENTRY_W-1:0] head;

  smb_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (take || split_valid_reg),
      .in_ready (fifo_in_ready),
      .in_data  (entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (count)
  );

  // Leave room for two requests already under way in the walker
  assign room = (count < 3'd2) && !split_valid_reg;

  assign {head_line, head_host_last, head_first_beat, head_last_beat, head_read_last, head_release,
          head_first_lane, head_end_lane, head_pull, head_rotate, head_last, head_err,
          head_status, head_bucket, head_meta} = head;

endmodule
