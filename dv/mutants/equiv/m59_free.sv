// Free stand-in for the protection information engine

`include "smb_defs.vh"

// The outputs are left undriven, so the proof takes any value for them in every cycle.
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

endmodule
