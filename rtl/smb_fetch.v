// SQE fetch and reassembly

`include "smb_defs.vh"

module smb_fetch (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Fetch requests
    input  wire                    fr_valid,
    input  wire [  `SMB_QID_W-1:0] fr_qid,
    input  wire [`SMB_HADDR_W-1:0] fr_addr,
    input  wire [ `SMB_FCNT_W-1:0] fr_count,
    input  wire [ `SMB_QPTR_W-1:0] fr_index,
    input  wire [  `SMB_QID_W-1:0] fr_cqid,
    input  wire                    fr_urgent,
    output wire                    slot_release_valid,
    output wire                    slot_release_urgent,

    // Host reads
    output wire                    ar_valid,
    input  wire                    ar_ready,
    output wire [  `SMB_MID_W-1:0] ar_id,
    output wire [`SMB_HADDR_W-1:0] ar_addr,
    output wire [  `SMB_LEN_W-1:0] ar_len,
    output wire                    ar_urgent,
    input  wire                    r_valid,
    input  wire [  `SMB_MID_W-1:0] r_id,
    input  wire [ `SMB_DATA_W-1:0] r_data,
    input  wire                    r_last,
    input  wire [             1:0] r_resp,
    input  wire                    r_poison,

    // Entries to admission, in queue order per queue
    output wire                   sqe_valid,
    input  wire                   sqe_ready,
    output wire [ `SMB_SQE_W-1:0] sqe_data,
    output wire [ `SMB_QID_W-1:0] sqe_qid,
    output wire [`SMB_QPTR_W-1:0] sqe_index,
    output wire [ `SMB_QID_W-1:0] sqe_cqid,
    output wire                   sqe_urgent,

    // Queue head and reservation returns
    output wire                   sqhd_valid,
    output wire [ `SMB_QID_W-1:0] sqhd_qid,
    output wire [`SMB_QPTR_W-1:0] sqhd_index,
    output wire                   fetch_drop_valid,
    output wire [ `SMB_QID_W-1:0] fetch_drop_qid,
    output wire [ `SMB_QID_W-1:0] fetch_drop_cqid,
    input  wire [    `SMB_NQ-1:0] sq_deleting,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

endmodule
