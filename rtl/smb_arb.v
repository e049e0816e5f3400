// SQ arbiter

`include "smb_defs.vh"

module smb_arb (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire [2:0] cc_ams,
    input wire [2:0] arb_burst,
    input wire [7:0] arb_lpw,
    input wire [7:0] arb_mpw,
    input wire [7:0] arb_hpw,

    // Eligibility
    input wire [`SMB_NQ-1:0] sq_eligible,
    input wire [`SMB_NQ-1:0] sq_urgent,
    input wire [`SMB_NQ-1:0] sq_high,
    input wire [`SMB_NQ-1:0] sq_medium,
    input wire               tags_ok_normal,
    input wire               tags_ok_urgent,

    // Picks
    output wire                   pick_valid,
    output wire [ `SMB_QID_W-1:0] pick_qid,
    output wire                   pick_urgent,
    output wire [`SMB_FCNT_W-1:0] pick_max,
    input  wire                   pick_cancel_valid,
    input  wire                   pick_cancel_urgent,

    // Fetch slot returns
    input wire slot_release_valid,
    input wire slot_release_urgent
);

endmodule
