// Staging beat alignment

module smb_h2d_rotate (
    input  wire [511:0] beat_data,
    input  wire [  5:0] shift,
    input  wire [511:0] carry_data,
    input  wire [  5:0] fill,
    output wire [511:0] rotated_data,
    output wire [511:0] merged_data
);

  reg     [511:0] stage     [0:6];
  reg     [511:0] keep_mask;
  integer         level;
  integer         lane;

  // Rotate left by whole bytes, one mux level per shift bit
  always @(*) begin
    stage[0] = beat_data;
    for (level = 0; level < 6; level = level + 1) begin
      if (shift[level]) begin
        stage[level+1] = (stage[level] << (8 << level)) | (stage[level] >> (512 - (8 << level)));
      end else begin
        stage[level+1] = stage[level];
      end
    end
  end

  // Keep carry lanes below the fill level
  always @(*) begin
    for (lane = 0; lane < 64; lane = lane + 1) begin
      keep_mask[lane*8+:8] = (lane[5:0] < fill) ? 8'hff : 8'h00;
    end
  end

  assign rotated_data = stage[6];
  assign merged_data  = (carry_data & keep_mask) | (stage[6] & ~keep_mask);

endmodule
