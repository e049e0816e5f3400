// Protection information engine

`include "smb_defs.vh"

module smb_pi #(
    parameter USER_W = 8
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

endmodule
