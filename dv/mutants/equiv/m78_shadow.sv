// Shadow of the verify step's sector count

`include "smb_defs.vh"

// Counts sectors by the unmutated design's rule beside the mutated copy. With every range
// of a Copy holding at least one sector and the ranges summing to the Copy's total, the
// range walk ends on the last range, so the count compare never decides the next state
// in either copy.
module m78_shadow (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic rg_rd_err,
    input logic [`SMB_RG_W-1:0] rg_rd_data
);

  localparam int SectorWidth = `SMB_MCL_W;
  localparam logic [1:0] GenIdle = 2'd0;
  localparam logic [1:0] GenLoad = 2'd2;
  localparam logic [1:0] GenRun = 2'd3;

  logic [SectorWidth-1:0] shadow_count;
  logic seen_reset = 1'b0;

  wire [1:0] state = smb_copy_verify.gen_state_reg;
  wire step = !smb_copy_verify.begin_copy && !smb_copy_verify.halt && (state == GenRun) &&
      smb_copy_verify.info_push;
  wire last_range = smb_copy_verify.gen_range_reg == smb_copy_verify.nr_reg;
  wire [31:0] total = 32'(smb_copy_verify.total_reg);
  wire [31:0] shadow_wide = 32'(shadow_count);
  wire [31:0] left_wide = 32'(smb_copy_verify.gen_left_reg);
  wire [31:0] nlb_wide = 32'(rg_rd_data[`SMB_RG_NLB]);

  // Count as the unmutated design does
  always_ff @(posedge clk) begin
    if (!rst_n) seen_reset <= 1'b1;
    if (!rst_n || clear || smb_copy_verify.begin_copy) begin
      shadow_count <= '0;
    end else if (step) begin
      shadow_count <= shadow_count + 1'b1;
    end
  end

  // Ranges hold at least one sector each and sum to the total
  always_comb begin
    if (seen_reset && rst_n && (state == GenLoad) && !rg_rd_err) begin
      if (last_range) begin
        range_last : assume (shadow_wide + nlb_wide + 1 == total);
      end else begin
        range_inner : assume (shadow_wide + nlb_wide + 1 < total);
      end
    end
  end

  // Relate the counts and bound the walk
  always_comb begin
    if (seen_reset && rst_n && (state != GenIdle)) begin
      count_offset : assert (smb_copy_verify.gen_count_reg + 1'b1 == shadow_count);
    end
    if (seen_reset && rst_n && (state == GenRun) && !smb_copy_verify.gen_err_reg) begin
      range_bound : assert (shadow_wide + left_wide + 1 <= total);
      if (!last_range) begin
        inner_bound : assert (shadow_wide + left_wide + 1 < total);
      end
    end
  end

  // Check that neither count compare decides a step
  always_comb begin
    if (seen_reset && rst_n && step && !smb_copy_verify.gen_err_reg &&
        !(smb_copy_verify.gen_range_end && last_range)) begin
      mutant_last : assert (!smb_copy_verify.gen_last);
      design_last : assert (shadow_count + 1'b1 != smb_copy_verify.total_reg);
    end
  end

endmodule

bind smb_copy_verify m78_shadow u_shadow (.*);
