// Copy queue port

`include "smb_defs.vh"

module smb_ctag_copy (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire stop_seen,

    // Stop state
    input wire [ `SMB_NTAG-1:0] halted,
    input wire [   `SMB_NQ-1:0] sq_deleting,
    input wire                  mark_valid,
    input wire [`SMB_TAG_W-1:0] mark_tag,
    input wire                  tmo_valid,
    input wire [`SMB_TAG_W-1:0] tmo_tag,

    // Records from the context store
    input  wire                 in_valid,
    input  wire [`SMB_XF_W-1:0] in_xfer,
    input  wire [`SMB_CP_W-1:0] in_copy,
    output wire                 room,

    // Copies to smb_copy
    output wire                 cpq_valid,
    input  wire                 cpq_ready,
    output wire [`SMB_XF_W-1:0] cpq_xfer,
    output wire [`SMB_CP_W-1:0] cpq_copy,

    // Stopped Copy taken off the queue
    output wire                  skip_valid,
    output wire [`SMB_TAG_W-1:0] skip_tag
);

  localparam TAG_W = `SMB_TAG_W;
  localparam NQ_ALL = 1 << `SMB_QID_W;

  reg valid_reg;
  reg offer_reg;
  reg [`SMB_XF_W-1:0] xfer_reg;
  reg [`SMB_CP_W-1:0] copy_reg;

  wire take = cpq_valid && cpq_ready;
  wire check = valid_reg && !offer_reg && !stop_seen;

  // Load every record unchecked, so that the context read reaches no check. The record
  // is looked up from the register in the next cycle.
  wire load = in_valid && !stop_seen;

  // Look up the held record
  wire [TAG_W-1:0] held_tag = xfer_reg[`SMB_XF_TAG];
  wire [`SMB_QID_W-1:0] held_qid = xfer_reg[`SMB_XF_QID];
  wire [NQ_ALL-1:0] deleting_all = {{(NQ_ALL - `SMB_NQ) {1'b0}}, sq_deleting};
  wire held_stopped = halted[held_tag] || deleting_all[held_qid];

  // Mark a tag that a stop or timeout may halt at the coming edge
  wire held_marked = (mark_valid && (mark_tag == held_tag)) || (tmo_valid && (tmo_tag == held_tag));

  // Complete a stopped Copy here, so smb_copy never takes one whose stop has gone out
  assign skip_valid = check && held_stopped;
  assign skip_tag   = held_tag;

  // Withdraw an offered Copy that a stop may halt at the coming edge. A Copy taken before
  // that edge sees its stop afterwards at smb_copy.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg <= 1'b0;
      offer_reg <= 1'b0;
    end else if (load) begin
      valid_reg <= 1'b1;
      offer_reg <= 1'b0;
    end else if (check) begin
      if (held_stopped) begin
        valid_reg <= 1'b0;
      end else if (!held_marked) begin
        offer_reg <= 1'b1;
      end
    end else if (take) begin
      valid_reg <= 1'b0;
    end else if (held_marked) begin
      offer_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      xfer_reg <= in_xfer;
      copy_reg <= in_copy;
    end
  end

  // Take a record only into a free register, which the context store checks before its
  // read
  assign room      = !valid_reg;
  assign cpq_valid = valid_reg && offer_reg && !stop_seen;
  assign cpq_xfer  = xfer_reg;
  assign cpq_copy  = copy_reg;

endmodule
