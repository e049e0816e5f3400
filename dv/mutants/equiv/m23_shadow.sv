// Shadow of the Abort lookup's live flag

`include "smb_defs.vh"

// Follows ab_live_reg by the design's own rule, alongside the mutated copy, and checks
// that the two agree whenever the lookup reads the flag, which it does only with
// ab_found_reg set.
module m23_shadow (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stop,
    input logic free_valid,
    input logic [`SMB_TAG_W-1:0] free_tag,
    input logic abr_valid,
    input logic adm_match
);

  localparam [2:0] AB_IDLE = 3'd0;
  localparam [2:0] AB_WAIT = 3'd2;

  logic shadow_live;
  logic seen_reset = 1'b0;

  // Update the flag as the unmutated design does
  always_ff @(posedge clk) begin
    if (!rst_n) seen_reset <= 1'b1;
    if (!rst_n || clear || stop) begin
      shadow_live <= 1'b0;
    end else begin
      if (free_valid && (free_tag == smb_ctag_cid.ab_tag_reg)) shadow_live <= 1'b0;
      case (smb_ctag_cid.ab_state_reg)
        AB_IDLE: if (abr_valid && smb_ctag_cid.abr_ready) shadow_live <= 1'b0;
        AB_WAIT: if ((smb_ctag_cid.ab_wait_reg != '0) && adm_match) shadow_live <= 1'b1;
        default: ;
      endcase
    end
  end

  // Check the flag wherever it is read
  always_comb begin
    if (seen_reset && rst_n && smb_ctag_cid.ab_found_reg) begin
      live_read : assert (smb_ctag_cid.ab_live_reg == shadow_live);
    end
  end

endmodule

bind smb_ctag_cid m23_shadow u_shadow (.*);
