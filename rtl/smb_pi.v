// Protection information engine

`include "smb_defs.vh"

module smb_pi #(
    parameter USER_W     = 8,
    parameter WRITE_SIDE = 0
) (
    input wire clk,
    input wire rst_n,

    // Beat in
    input wire                   in_valid,
    input wire [`SMB_DATA_W-1:0] in_data,
    input wire                   in_first,
    input wire                   in_last,
    input wire [           15:0] in_guard,
    input wire                   in_check,
    input wire [           63:0] in_tuple,
    input wire [           31:0] in_reftag,
    input wire [           15:0] in_apptag,
    input wire [           15:0] in_appmask,
    input wire [            1:0] in_pitype,
    input wire [            2:0] in_prchk,
    input wire [     USER_W-1:0] in_user,

    // Beat out, one cycle later
    output wire                   out_valid,
    output wire [`SMB_DATA_W-1:0] out_data,
    output wire                   out_last,
    output wire [           15:0] out_guard,
    output wire [           63:0] out_tuple,
    output wire                   out_guard_err,
    output wire                   out_app_err,
    output wire                   out_ref_err,
    output wire [     USER_W-1:0] out_user
);

  localparam integer BEAT_BITS = `SMB_DATA_W;
  localparam integer GUARD_W = 16;
  localparam [GUARD_W-1:0] CRC_POLY = 16'h8BB7;
  localparam [1:0] PITYPE_NONE = 2'd0;
  localparam [1:0] PITYPE_1 = 2'd1;
  localparam [1:0] PITYPE_2 = 2'd2;

  // Fold each beat in as its own zero-seeded CRC XOR the incoming guard
  // advanced through 512 zero bits. The CRC is linear, so both matrices are
  // constants and the in_guard feedback path stays a 16-input XOR.

  // Run only at elaboration, so never counted by coverage
  /* verilator coverage_off */

  // Select the beat bits that feed guard bit
  function [BEAT_BITS-1:0] data_row;
    input [3:0] guard_bit;
    integer position;
    reg [GUARD_W-1:0] column;
    begin
      data_row = {BEAT_BITS{1'b0}};
      column   = CRC_POLY;
      for (position = BEAT_BITS - 1; position >= 0; position = position - 1) begin
        data_row[8*(position>>>3)+7-(position&7)] = column[guard_bit];
        column = {column[GUARD_W-2:0], 1'b0} ^ (column[GUARD_W-1] ? CRC_POLY : {GUARD_W{1'b0}});
      end
    end
  endfunction

  // Select the incoming guard bits that feed guard bit
  function [GUARD_W-1:0] guard_row;
    input [3:0] guard_bit;
    integer source_bit;
    integer step;
    reg [GUARD_W-1:0] column;
    begin
      guard_row = {GUARD_W{1'b0}};
      for (source_bit = 0; source_bit < GUARD_W; source_bit = source_bit + 1) begin
        column = {GUARD_W{1'b0}};
        column[source_bit] = 1'b1;
        for (step = 0; step < BEAT_BITS; step = step + 1) begin
          column = {column[GUARD_W-2:0], 1'b0} ^ (column[GUARD_W-1] ? CRC_POLY : {GUARD_W{1'b0}});
        end
        guard_row[source_bit] = column[guard_bit];
      end
    end
  endfunction

  /* verilator coverage_on */

  wire [GUARD_W-1:0] seed_guard = in_first ? {GUARD_W{1'b0}} : in_guard;
  wire [GUARD_W-1:0] beat_crc;
  wire [GUARD_W-1:0] guard_next;

  // Fold beat and seed into the guard
  genvar row;
  generate
    for (row = 0; row < GUARD_W; row = row + 1) begin : g_row
      localparam [BEAT_BITS-1:0] DATA_ROW = data_row(row);
      localparam [GUARD_W-1:0] GUARD_ROW = guard_row(row);
      assign beat_crc[row]   = ^(in_data & DATA_ROW);
      assign guard_next[row] = beat_crc[row] ^ (^(seed_guard & GUARD_ROW));
    end
  endgenerate

  // Unpack the stored tuple
  wire [GUARD_W-1:0] stored_guard = {in_tuple[7:0], in_tuple[15:8]};
  wire [15:0] stored_app = {in_tuple[23:16], in_tuple[31:24]};
  wire [31:0] stored_ref = {in_tuple[39:32], in_tuple[47:40], in_tuple[55:48], in_tuple[63:56]};

  // Decide which checks apply
  wire app_escape = (stored_app == 16'hFFFF);
  wire ref_escape = (stored_ref == 32'hFFFF_FFFF);
  wire type_12 = (in_pitype == PITYPE_1) || (in_pitype == PITYPE_2);
  wire escaped = type_12 ? app_escape : (app_escape && ref_escape);
  wire check_sector = in_valid && in_last && in_check && (in_pitype != PITYPE_NONE) && !escaped;

  wire app_mismatch = ((stored_app ^ in_apptag) & in_appmask) != 16'h0000;
  wire ref_mismatch = (stored_ref != in_reftag);
  wire guard_err_next = check_sector && in_prchk[`SMB_PRCHK_GUARD] && (guard_next != stored_guard);
  wire app_err_next = check_sector && in_prchk[`SMB_PRCHK_APP] && app_mismatch;
  wire ref_err_next = check_sector && in_prchk[`SMB_PRCHK_REF] && type_12 && ref_mismatch;

  // On the write side a checked tuple is the host's and is passed on unchanged
  wire keep_tuple = (WRITE_SIDE != 0) && in_check;

  // Register the outputs
  reg valid_reg;
  reg last_reg;
  reg guard_err_reg;
  reg app_err_reg;
  reg ref_err_reg;
  reg [GUARD_W-1:0] guard_reg;
  reg [`SMB_DATA_W-1:0] data_reg;
  reg [63:0] tuple_reg;
  reg [USER_W-1:0] user_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= 1'b0;
      last_reg      <= 1'b0;
      guard_err_reg <= 1'b0;
      app_err_reg   <= 1'b0;
      ref_err_reg   <= 1'b0;
      guard_reg     <= {GUARD_W{1'b0}};
    end else begin
      valid_reg     <= in_valid;
      last_reg      <= in_valid && in_last;
      guard_err_reg <= guard_err_next;
      app_err_reg   <= app_err_next;
      ref_err_reg   <= ref_err_next;
      if (in_valid) begin
        guard_reg <= guard_next;
      end
    end
  end

  // Register the datapath, not reset
  always @(posedge clk) begin
    if (in_valid) begin
      data_reg <= in_data;
      user_reg <= in_user;
    end
    if (in_valid && in_last && keep_tuple) begin
      tuple_reg <= in_tuple;
    end else if (in_valid && in_last) begin
      tuple_reg <= {
        in_reftag[7:0],
        in_reftag[15:8],
        in_reftag[23:16],
        in_reftag[31:24],
        in_apptag[7:0],
        in_apptag[15:8],
        guard_next[7:0],
        guard_next[15:8]
      };
    end
  end

  assign out_valid     = valid_reg;
  assign out_data      = data_reg;
  assign out_last      = last_reg;
  assign out_guard     = guard_reg;
  assign out_tuple     = tuple_reg;
  assign out_guard_err = guard_err_reg;
  assign out_app_err   = app_err_reg;
  assign out_ref_err   = ref_err_reg;
  assign out_user      = user_reg;

endmodule
