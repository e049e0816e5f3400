// Protection information engine

`include "smb_defs.vh"

module smb_pi #(
    parameter USER_W     = 8,
    parameter WRITE_SIDE = 0
) (
    input wire clk,
    input wire rst_n,

    // Beat in
    input wire                    in_valid,
    input wire [ `SMB_DATA_W-1:0] in_data,
    input wire                    in_first,
    input wire                    in_last,
    input wire [`SMB_GUARD_W-1:0] in_guard,
    input wire                    in_check,
    input wire [`SMB_TUPLE_W-1:0] in_tuple,
    input wire [  `SMB_SRT_W-1:0] in_srt,
    input wire [            15:0] in_apptag,
    input wire [            15:0] in_appmask,
    input wire [             1:0] in_pitype,
    input wire [  `SMB_PIF_W-1:0] in_pif,
    input wire [  `SMB_STS_W-1:0] in_sts,
    input wire [             2:0] in_prchk,
    input wire                    in_stc,
    input wire [      USER_W-1:0] in_user,

    // Beat out, one cycle later
    output wire                    out_valid,
    output wire [ `SMB_DATA_W-1:0] out_data,
    output wire                    out_last,
    output wire [`SMB_GUARD_W-1:0] out_guard,
    output wire [`SMB_TUPLE_W-1:0] out_tuple,
    output wire                    out_guard_err,
    output wire                    out_app_err,
    output wire                    out_ref_err,
    output wire                    out_st_err,
    output wire [      USER_W-1:0] out_user
);

  localparam integer BEAT_BITS = `SMB_DATA_W;
  localparam integer GUARD_W = `SMB_GUARD_W;
  localparam integer TUPLE_W = `SMB_TUPLE_W;
  localparam integer SRT_W = `SMB_SRT_W;
  localparam integer FORMATS = 3;
  localparam [1:0] PITYPE_NONE = 2'd0;
  localparam [1:0] PITYPE_1 = 2'd1;
  localparam [1:0] PITYPE_2 = 2'd2;

  // Describe each format by its PIF code
  /* verilator coverage_off */

  function integer guard_width;
    input integer format;
    begin
      case (format)
        0: guard_width = 16;
        1: guard_width = 32;
        default: guard_width = 64;
      endcase
    end
  endfunction

  // Order the polynomial as the register shifts, reversed for the reflected formats
  function [GUARD_W-1:0] shift_poly;
    input integer format;
    integer bit_index;
    reg [GUARD_W-1:0] poly;
    begin
      case (format)
        0: poly = 64'h0000_0000_0000_8BB7;
        1: poly = 64'h0000_0000_1EDC_6F41;
        default: poly = 64'hAD93_D235_94C9_3659;
      endcase
      if (format == 0) begin
        shift_poly = poly;
      end else begin
        shift_poly = {GUARD_W{1'b0}};
        for (bit_index = 0; bit_index < guard_width(format); bit_index = bit_index + 1) begin
          shift_poly[guard_width(format)-1-bit_index] = poly[bit_index];
        end
      end
    end
  endfunction

  // Select the beat bits that feed one state bit
  // The 16b Guard takes bit 7 of each byte first and shifts left, the reflected
  // formats take bit 0 first and shift right.
  function [BEAT_BITS-1:0] data_row;
    input [GUARD_W-1:0] poly;
    input integer width;
    input reflected;
    input [5:0] state_bit;
    integer step;
    reg [GUARD_W-1:0] column;
    begin
      data_row = {BEAT_BITS{1'b0}};
      column   = poly;
      for (step = BEAT_BITS - 1; step >= 0; step = step - 1) begin
        if (reflected) begin
          data_row[step] = column[state_bit];
          column = (column >> 1) ^ (column[0] ? poly : {GUARD_W{1'b0}});
        end else begin
          data_row[8*(step/8)+7-(step%8)] = column[state_bit];
          column = ((column << 1) & ({GUARD_W{1'b1}} >> (GUARD_W - width))) ^
              (column[width-1] ? poly : {GUARD_W{1'b0}});
        end
      end
    end
  endfunction

  // Select the running state bits that feed one state bit
  // A state bit enters the feedback together with one of the first beat bits, so
  // its row is the data row read at those bits.
  function [GUARD_W-1:0] state_row;
    input [BEAT_BITS-1:0] beat_row;
    input integer width;
    input reflected;
    integer source;
    integer step;
    begin
      state_row = {GUARD_W{1'b0}};
      for (source = 0; source < width; source = source + 1) begin
        if (reflected) begin
          state_row[source] = beat_row[source];
        end else begin
          step = width - 1 - source;
          state_row[source] = beat_row[8*(step/8)+7-(step%8)];
        end
      end
    end
  endfunction

  /* verilator coverage_on */

  // Decode the format
  wire is_16 = (in_pif == `SMB_PIF_16);
  wire is_32 = (in_pif == `SMB_PIF_32);

  // Fold the beat into each format's state
  // All three trees run every beat and the format picks one, so the format
  // select stays off the XOR trees.
  wire [GUARD_W*FORMATS-1:0] state_next;

  genvar format_index;
  genvar row_index;
  generate
    for (format_index = 0; format_index < FORMATS; format_index = format_index + 1) begin : g_format
      localparam integer WIDTH = guard_width(format_index);
      localparam REFLECTED = (format_index != 0);
      localparam [GUARD_W-1:0] POLY = shift_poly(format_index);
      localparam [WIDTH-1:0] INIT = REFLECTED ? {WIDTH{1'b1}} : {WIDTH{1'b0}};

      wire [WIDTH-1:0] seed = in_first ? INIT : in_guard[WIDTH-1:0];
      wire [WIDTH-1:0] next;

      for (row_index = 0; row_index < WIDTH; row_index = row_index + 1) begin : g_row
        localparam [BEAT_BITS-1:0] DATA_ROW = data_row(POLY, WIDTH, REFLECTED, row_index);
        localparam [GUARD_W-1:0] STATE_ROW = state_row(DATA_ROW, WIDTH, REFLECTED);
        assign next[row_index] = (^(in_data & DATA_ROW)) ^ (^(seed & STATE_ROW[WIDTH-1:0]));
      end

      if (WIDTH < GUARD_W) begin : g_pad
        assign state_next[GUARD_W*format_index+:GUARD_W] = {{(GUARD_W - WIDTH) {1'b0}}, next};
      end else begin : g_full
        assign state_next[GUARD_W*format_index+:GUARD_W] = next;
      end
    end
  endgenerate

  wire [GUARD_W-1:0] next_16 = state_next[0+:GUARD_W];
  wire [GUARD_W-1:0] next_32 = state_next[GUARD_W+:GUARD_W];
  wire [GUARD_W-1:0] next_64 = state_next[2*GUARD_W+:GUARD_W];

  wire [GUARD_W-1:0] guard_next = is_16 ? next_16 : (is_32 ? next_32 : next_64);

  // Unpack the stored tuple, each field big endian from byte 0
  wire [TUPLE_W-1:0] tuple_be;
  reg  [TUPLE_W-1:0] built_be;
  wire [TUPLE_W-1:0] built_tuple;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < TUPLE_W / 8; byte_index = byte_index + 1) begin : g_byte
      assign tuple_be[TUPLE_W-1-8*byte_index-:8] = in_tuple[8*byte_index+:8];
      assign built_tuple[8*byte_index+:8] = built_be[TUPLE_W-1-8*byte_index-:8];
    end
  endgenerate

  wire [15:0] stored_guard_16 = tuple_be[127:112];
  wire [15:0] stored_app_16 = tuple_be[111:96];
  wire [31:0] stored_field_16 = tuple_be[95:64];
  wire [31:0] stored_guard_32 = tuple_be[127:96];
  wire [15:0] stored_app_32 = tuple_be[95:80];
  wire [79:0] stored_field_32 = tuple_be[79:0];
  wire [63:0] stored_guard_64 = tuple_be[127:64];
  wire [15:0] stored_app_64 = tuple_be[63:48];
  wire [47:0] stored_field_64 = tuple_be[47:0];

  // Compare the guard in each format
  // The final XOR is undone on the stored guard, so it stays off the tree path.
  wire guard_diff_16 = (next_16[15:0] != stored_guard_16);
  wire guard_diff_32 = (next_32[31:0] != ~stored_guard_32);
  wire guard_diff_64 = (next_64 != ~stored_guard_64);
  wire guard_diff = is_16 ? guard_diff_16 : (is_32 ? guard_diff_32 : guard_diff_64);

  // Select the stored tags
  reg [15:0] stored_app;
  reg [SRT_W-1:0] stored_field;
  reg field_ones;

  always @(*) begin
    if (is_16) begin
      stored_app   = stored_app_16;
      stored_field = {{(SRT_W - 32) {1'b0}}, stored_field_16};
      field_ones   = &stored_field_16;
    end else if (is_32) begin
      stored_app   = stored_app_32;
      stored_field = stored_field_32;
      field_ones   = &stored_field_32;
    end else begin
      stored_app   = stored_app_64;
      stored_field = {{(SRT_W - 48) {1'b0}}, stored_field_64};
      field_ones   = &stored_field_64;
    end
  end

  // Split the field into storage and reference tags
  wire [SRT_W-1:0] ref_mask;
  wire [SRT_W-1:0] st_mask;
  wire [SRT_W-1:0] unused_srt_next;

  smb_pi_field u_field (
      .pif     (in_pif),
      .sts     (in_sts),
      .srt     (in_srt),
      .ref_mask(ref_mask),
      .st_mask (st_mask),
      .srt_next(unused_srt_next)
  );

  // Decide which checks apply
  wire type_12 = (in_pitype == PITYPE_1) || (in_pitype == PITYPE_2);
  wire app_escape = (stored_app == 16'hFFFF);
  wire escaped = type_12 ? app_escape : (app_escape && field_ones);
  wire check_sector = in_valid && in_last && in_check && (in_pitype != PITYPE_NONE) && !escaped;

  wire [SRT_W-1:0] field_diff = stored_field ^ in_srt;
  wire app_diff = ((stored_app ^ in_apptag) & in_appmask) != 16'h0000;
  wire ref_diff = |(field_diff & ref_mask);
  wire st_diff = |(field_diff & st_mask);

  wire guard_err_next = check_sector && in_prchk[`SMB_PRCHK_GUARD] && guard_diff;
  wire app_err_next = check_sector && in_prchk[`SMB_PRCHK_APP] && app_diff;
  wire ref_err_next = check_sector && in_prchk[`SMB_PRCHK_REF] && type_12 && ref_diff;
  wire st_err_next = check_sector && in_stc && (in_sts != {`SMB_STS_W{1'b0}}) && st_diff;

  // Build the tuple of the sector
  wire [15:0] final_16 = next_16[15:0];
  wire [31:0] final_32 = ~next_32[31:0];
  wire [63:0] final_64 = ~next_64;

  always @(*) begin
    if (is_16) begin
      built_be = {final_16, in_apptag, in_srt[31:0], 64'd0};
    end else if (is_32) begin
      built_be = {final_32, in_apptag, in_srt};
    end else begin
      built_be = {final_64, in_apptag, in_srt[47:0]};
    end
  end

  // On the write side a checked tuple is the host's and is stored unchanged
  // Plain metadata of PI type 0 passes whole, because its size is not known
  // here and may be 16 bytes whatever the format field holds.
  wire keep_tuple = (WRITE_SIDE != 0) && in_check;
  wire short_tuple = is_16 && (in_pitype != PITYPE_NONE);
  wire [TUPLE_W-1:0] kept_tuple = short_tuple ? {64'd0, in_tuple[63:0]} : in_tuple;
  wire [TUPLE_W-1:0] tuple_next = keep_tuple ? kept_tuple : built_tuple;

  // Register the outputs
  reg valid_reg;
  reg last_reg;
  reg guard_err_reg;
  reg app_err_reg;
  reg ref_err_reg;
  reg st_err_reg;
  reg [GUARD_W-1:0] guard_reg;
  reg [`SMB_DATA_W-1:0] data_reg;
  reg [TUPLE_W-1:0] tuple_reg;
  reg [USER_W-1:0] user_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= 1'b0;
      last_reg      <= 1'b0;
      guard_err_reg <= 1'b0;
      app_err_reg   <= 1'b0;
      ref_err_reg   <= 1'b0;
      st_err_reg    <= 1'b0;
      guard_reg     <= {GUARD_W{1'b0}};
    end else begin
      valid_reg     <= in_valid;
      last_reg      <= in_valid && in_last;
      guard_err_reg <= guard_err_next;
      app_err_reg   <= app_err_next;
      ref_err_reg   <= ref_err_next;
      st_err_reg    <= st_err_next;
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
    if (in_valid && in_last) begin
      tuple_reg <= tuple_next;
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
  assign out_st_err    = st_err_reg;
  assign out_user      = user_reg;

endmodule
