// Page request output stages

`include "smb_defs.vh"

module smb_dptr_page #(
    parameter IDX_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire qsc_clear,

    // Picked page
    input  wire                     in_valid,
    output wire                     in_ready,
    input  wire [        IDX_W-1:0] in_idx,
    input  wire [ `SMB_BYTES_W-1:0] in_pos,
    input  wire [             11:0] in_prp1_offset,
    input  wire [             12:0] in_len,
    input  wire                     in_last,
    input  wire                     in_err,
    input  wire [`SMB_STATUS_W-1:0] in_status,
    input  wire [              1:0] in_src,
    input  wire [             63:0] in_base,
    input  wire [              2:0] in_slot,
    input  wire                     in_direct,
    input  wire [    `SMB_PG_W-1:0] in_direct_page,

    // List line read in the cycle of the pick
    input wire [`SMB_DATA_W-1:0] line_data,

    // Pages inside the stages
    output wire             s1_valid,
    output wire [IDX_W-1:0] s1_idx,
    output wire             s1_stop,

    // Page requests
    output wire                 pg_valid,
    input  wire                 pg_ready,
    output wire [    IDX_W-1:0] pg_idx,
    output wire [`SMB_PG_W-1:0] pg_data
);

  localparam integer ENTRY_W = 64;

  // Page sources
  localparam [1:0] SRC_PRP1 = 2'd0;
  localparam [1:0] SRC_LIST = 2'd2;

  reg s1_valid_reg;
  reg [IDX_W-1:0] s1_idx_reg;
  reg out_valid_reg;
  reg [IDX_W-1:0] out_idx_reg;
  reg [`SMB_PG_W-1:0] out_data_reg;

  // Hold the picked page for one stage
  reg [`SMB_BYTES_W-1:0] s1_pos_reg;
  reg [11:0] s1_prp1_offset_reg;
  reg [12:0] s1_len_reg;
  reg s1_last_reg;
  reg s1_err_reg;
  reg [`SMB_STATUS_W-1:0] s1_status_reg;
  reg [1:0] s1_src_reg;
  reg [63:0] s1_base_reg;
  reg [2:0] s1_slot_reg;
  reg s1_direct_reg;
  reg [`SMB_PG_W-1:0] s1_direct_page_reg;

  // Resolve the page address
  wire [ENTRY_W-1:0] s1_entry = (s1_src_reg == SRC_LIST) ? line_data[{s1_slot_reg, 6'b000000}+:ENTRY_W] : s1_base_reg;
  wire s1_offset_err = !s1_direct_reg && !s1_err_reg && (s1_src_reg != SRC_PRP1) && (s1_entry[11:0] != 12'h000);
  wire out_load = s1_valid_reg && (!out_valid_reg || pg_ready);
  wire [`SMB_PG_W-1:0] s1_page;
  wire [`SMB_PG_W-1:0] s1_out = s1_direct_reg ? s1_direct_page_reg : s1_page;
  wire [`SMB_BYTES_W-1:0] s1_offset = s1_pos_reg - {{(`SMB_BYTES_W - 12) {1'b0}}, s1_prp1_offset_reg};

  assign in_ready = !s1_valid_reg || out_load;
  assign s1_valid = s1_valid_reg;
  assign s1_idx = s1_idx_reg;
  assign s1_stop = s1_valid_reg && s1_offset_err;

  assign s1_page[`SMB_PG_ADDR] = (s1_err_reg || s1_offset_err) ? 64'd0 : {s1_entry[63:12], s1_pos_reg[11:0]};
  assign s1_page[`SMB_PG_LEN] = (s1_err_reg || s1_offset_err) ? 13'd0 : s1_len_reg;
  assign s1_page[`SMB_PG_OFFSET] = s1_offset;
  assign s1_page[`SMB_PG_LAST] = s1_last_reg || s1_offset_err;
  assign s1_page[`SMB_PG_ERR] = s1_err_reg || s1_offset_err;
  assign s1_page[`SMB_PG_STATUS] = s1_offset_err ? `SMB_ST_PRP_OFFSET : s1_status_reg;
  assign s1_page[`SMB_PG_BUCKET] = 1'b0;
  assign s1_page[`SMB_PG_META] = 1'b0;

  // Advance the page pipeline
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      s1_valid_reg  <= 1'b0;
      s1_idx_reg    <= {IDX_W{1'b0}};
      out_valid_reg <= 1'b0;
      out_idx_reg   <= {IDX_W{1'b0}};
    end else begin
      if (in_ready) begin
        s1_valid_reg <= in_valid;
      end
      if (in_valid && in_ready) begin
        s1_idx_reg <= in_idx;
      end
      if (out_load) begin
        out_valid_reg <= 1'b1;
        out_idx_reg   <= s1_idx_reg;
      end else if (pg_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      s1_pos_reg         <= in_pos;
      s1_prp1_offset_reg <= in_prp1_offset;
      s1_len_reg         <= in_len;
      s1_last_reg        <= in_last;
      s1_err_reg         <= in_err;
      s1_status_reg      <= in_status;
      s1_src_reg         <= in_src;
      s1_base_reg        <= in_base;
      s1_slot_reg        <= in_slot;
      s1_direct_reg      <= in_direct;
      s1_direct_page_reg <= in_direct_page;
    end
    if (out_load) begin
      out_data_reg <= s1_out;
    end
  end

  assign pg_valid = out_valid_reg;
  assign pg_idx   = out_idx_reg;
  assign pg_data  = out_data_reg;

endmodule
