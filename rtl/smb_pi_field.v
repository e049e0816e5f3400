// Storage and reference field masks

`include "smb_defs.vh"

module smb_pi_field (
    input  wire [`SMB_PIF_W-1:0] pif,
    input  wire [`SMB_STS_W-1:0] sts,
    input  wire [`SMB_SRT_W-1:0] srt,
    output wire [`SMB_SRT_W-1:0] ref_mask,
    output wire [`SMB_SRT_W-1:0] st_mask,
    output wire [`SMB_SRT_W-1:0] srt_next
);

  localparam [`SMB_STS_W:0] FIELD_16 = 8'd32;
  localparam [`SMB_STS_W:0] FIELD_32 = 8'd80;
  localparam [`SMB_STS_W:0] FIELD_64 = 8'd48;
  localparam integer REF_MAX = 64;
  localparam integer PREFIX_LEVELS = 6;

  // Select the field width of the format
  reg [`SMB_STS_W:0] field_width;

  always @(*) begin
    case (pif)
      `SMB_PIF_16: field_width = FIELD_16;
      `SMB_PIF_32: field_width = FIELD_32;
      default:     field_width = FIELD_64;
    endcase
  end

  // Split the field at its width minus STS
  // An STS beyond the field width leaves no reference tag, so the masks stay
  // within the field even for a namespace that admission would refuse.
  wire sts_fits = ({1'b0, sts} <= field_width);
  wire [`SMB_STS_W:0] ref_width = sts_fits ? field_width - {1'b0, sts} : {(`SMB_STS_W + 1) {1'b0}};
  wire [`SMB_SRT_W-1:0] field_mask = ~({`SMB_SRT_W{1'b1}} << field_width);

  assign ref_mask = ~({`SMB_SRT_W{1'b1}} << ref_width);
  assign st_mask  = field_mask & ~ref_mask;

  // Step the reference tag
  // No format has a reference tag above bit 63, so the increment stops there.
  // The carries are written as a prefix AND tree of six levels, because
  // synthesis maps a plain increment to a ripple chain with little slack left.
  wire [REF_MAX*(PREFIX_LEVELS+1)-1:0] carry_tree;

  assign carry_tree[REF_MAX-1:0] = srt[REF_MAX-1:0];

  genvar level;
  genvar position;
  generate
    for (level = 0; level < PREFIX_LEVELS; level = level + 1) begin : g_level
      for (position = 0; position < REF_MAX; position = position + 1) begin : g_position
        if (position >= (1 << level)) begin : g_join
          assign carry_tree[REF_MAX*(level+1)+position] =
              carry_tree[REF_MAX*level+position] &
              carry_tree[REF_MAX*level+position-(1<<level)];
        end else begin : g_pass
          assign carry_tree[REF_MAX*(level+1)+position] = carry_tree[REF_MAX*level+position];
        end
      end
    end
  endgenerate

  // Bit i flips when every bit below it is set
  wire [REF_MAX-1:0] all_below = {carry_tree[REF_MAX*(PREFIX_LEVELS+1)-2-:REF_MAX-1], 1'b1};
  wire [REF_MAX-1:0] ref_plus_one = srt[REF_MAX-1:0] ^ all_below;
  wire [`SMB_SRT_W-1:0] ref_step = {{(`SMB_SRT_W - REF_MAX) {1'b0}}, ref_plus_one};

  assign srt_next = (srt & st_mask) | (ref_step & ref_mask);

endmodule
