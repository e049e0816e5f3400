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

  // Second piece of a metadata page that crosses a host page
  reg                     split_valid_reg;
  reg  [`SMB_HADDR_W-1:0] split_addr_reg;
  reg  [`SMB_PGLEN_W-1:0] split_len_reg;
  reg  [`SMB_BYTES_W-1:0] split_offset_reg;

  wire                    fifo_in_ready;
  wire                    take = in_valid && in_ready;

  // Cut a metadata page at the host page boundary
  wire                    in_meta = in_page[`SMB_PG_META] && !in_page[`SMB_PG_ERR];
  wire [`SMB_HADDR_W-1:0] in_addr = in_page[`SMB_PG_ADDR];
  wire [`SMB_PGLEN_W-1:0] in_len = in_page[`SMB_PG_LEN];
  wire [`SMB_PGLEN_W-1:0] to_boundary = HOST_PAGE - {1'b0, in_addr[11:0]};
  wire                    in_cross = in_meta && (in_len > to_boundary);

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
      split_len_reg    <= in_len - to_boundary;
      split_offset_reg <= in_page[`SMB_PG_OFFSET] + {5'd0, to_boundary};
    end
  end

  assign in_ready = fifo_in_ready && !split_valid_reg;

  // Work out the burst fields on the way in
  wire [`SMB_HADDR_W-1:0] addr = split_valid_reg ? split_addr_reg : in_addr;
  wire [`SMB_PGLEN_W-1:0] len = split_valid_reg ? split_len_reg : (in_cross ? to_boundary : in_len);
  wire [`SMB_BYTES_W-1:0] offset = split_valid_reg ? split_offset_reg : in_page[`SMB_PG_OFFSET];
  wire page_last = !split_valid_reg && in_page[`SMB_PG_LAST];
  wire page_err = !split_valid_reg && in_page[`SMB_PG_ERR];
  wire page_bucket = !split_valid_reg && in_page[`SMB_PG_BUCKET];
  wire page_meta = split_valid_reg || in_page[`SMB_PG_META];

  wire [5:0] first_lane = addr[5:0];
  wire [5:0] cmd_lane = offset[5:0];
  wire [12:0] host_span = {7'd0, first_lane} + len - 13'd1;
  wire [12:0] cmd_span = {7'd0, cmd_lane} + len - 13'd1;
  wire [`SMB_BYTES_W:0] end_byte = {1'b0, offset} + {6'd0, len};
  wire [`SMB_BYTES_W:0] last_byte = end_byte - 19'd1;
  wire [5:0] end_lane = first_lane + len[5:0];
  wire [5:0] rotate = cmd_lane - first_lane;
  wire [ENTRY_W-1:0] entry = {
    addr[63:6],
    host_span[11:6],
    offset[17:6],
    last_byte[17:6],
    cmd_span[12:6],
    end_byte[17:6],
    first_lane,
    end_lane,
    (cmd_lane >= first_lane),
    rotate,
    page_last,
    page_err,
    in_page[`SMB_PG_STATUS],
    page_bucket,
    page_meta
  };

  wire [ENTRY_W-1:0] head;
  wire [2:0] count;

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

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the beat-level bits of the byte positions are kept
  wire unused_bits = &{1'b0, host_span[12], host_span[5:0], cmd_span[5:0], last_byte[18],
                       last_byte[5:0], end_byte[18], end_byte[5:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
