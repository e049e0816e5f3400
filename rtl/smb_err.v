// Recovery manager and error log

`include "smb_defs.vh"

module smb_err (
    input wire clk,
    input wire rst_n,

    // Controller state
    input  wire       cc_en,
    input  wire [1:0] cc_shn,
    output wire       csts_rdy,
    output wire       csts_cfs,
    output wire [1:0] csts_shst,

    // Quiesce control
    output wire                 admin_load,
    output wire                 qsc_stop,
    output wire                 qsc_clear,
    output wire                 qsc_desc_valid,
    input  wire                 qsc_desc_ready,
    input  wire                 qsc_cpl_valid,
    input  wire [`SMB_NSRC-1:0] unit_idle,

    // Events
    input wire [          `SMB_NSRC-1:0] ev_valid,
    input wire [`SMB_NSRC*`SMB_EV_W-1:0] ev_data,

    // Error log to firmware
    output wire                 elog_valid,
    input  wire                 elog_ready,
    output wire [`SMB_EV_W-1:0] elog_data,

    // Command timeouts
    input  wire                  cmd_issue_valid,
    input  wire [`SMB_TAG_W-1:0] cmd_issue_tag,
    input  wire                  tag_free_valid,
    input  wire [`SMB_TAG_W-1:0] tag_free_tag,
    input  wire [          31:0] cmd_timeout,
    input  wire [          15:0] sweep_interval,
    output wire                  abt_valid,
    input  wire                  abt_ready,
    output wire [`SMB_TAG_W-1:0] abt_tag
);

endmodule
