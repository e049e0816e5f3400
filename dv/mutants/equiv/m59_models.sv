// Shared stand-ins for the engine and tuple store of the metadata unit

`include "smb_defs.vh"

// Both copies of the unit read the same free values from these stand-ins. The miter
// checks that the two copies drive them with the same inputs whenever the real blocks
// would take them, so the real blocks would answer both copies alike.
module smb_pi #(
    parameter USER_W     = 8,
    parameter WRITE_SIDE = 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic [ `SMB_DATA_W-1:0] in_data,
    input  logic                    in_first,
    input  logic                    in_last,
    input  logic [`SMB_GUARD_W-1:0] in_guard,
    input  logic                    in_check,
    input  logic [`SMB_TUPLE_W-1:0] in_tuple,
    input  logic [  `SMB_SRT_W-1:0] in_srt,
    input  logic [            15:0] in_apptag,
    input  logic [            15:0] in_appmask,
    input  logic [             1:0] in_pitype,
    input  logic [  `SMB_PIF_W-1:0] in_pif,
    input  logic [  `SMB_STS_W-1:0] in_sts,
    input  logic [             2:0] in_prchk,
    input  logic                    in_stc,
    input  logic [      USER_W-1:0] in_user,
    output logic                    out_valid,
    output logic [ `SMB_DATA_W-1:0] out_data,
    output logic                    out_last,
    output logic [`SMB_GUARD_W-1:0] out_guard,
    output logic [`SMB_TUPLE_W-1:0] out_tuple,
    output logic                    out_guard_err,
    output logic                    out_app_err,
    output logic                    out_ref_err,
    output logic                    out_st_err,
    output logic [      USER_W-1:0] out_user
);

  logic valid_reg;
  logic last_reg;
  logic [USER_W-1:0] user_reg;

  // Keep the real beat timing and stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      last_reg  <= 1'b0;
    end else begin
      valid_reg <= in_valid;
      last_reg  <= in_valid && in_last;
    end
    if (in_valid) begin
      user_reg <= in_user;
    end
  end

  // Take the results from the miter
  assign out_valid     = valid_reg;
  assign out_last      = last_reg;
  assign out_user      = user_reg;
  assign out_data      = m59_miter.engine_data;
  assign out_guard     = m59_miter.engine_guard;
  assign out_tuple     = m59_miter.engine_tuple;
  assign out_guard_err = m59_miter.engine_errors[0];
  assign out_app_err   = m59_miter.engine_errors[1];
  assign out_ref_err   = m59_miter.engine_errors[2];
  assign out_st_err    = m59_miter.engine_errors[3];

endmodule

module smb_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  assign rd_data = m59_miter.tuple_read;

endmodule
