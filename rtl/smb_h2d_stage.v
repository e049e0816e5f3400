// Host-to-device staging write side

`include "smb_defs.vh"

module smb_h2d_stage (
    input wire clk,

    // Registered beats
    input wire                     beat_valid,
    input wire [`SMB_STREAM_W-1:0] beat_stream,
    input wire [  `SMB_DATA_W-1:0] beat_data,

    // Beat handling per stream
    input wire [  `SMB_NSTREAM-1:0] s_accept,
    input wire [  `SMB_NSTREAM-1:0] s_write,
    input wire [`SMB_NSTREAM*6-1:0] s_entry,
    input wire [`SMB_NSTREAM*6-1:0] s_lo,
    input wire [`SMB_NSTREAM*6-1:0] s_fill,
    input wire [  `SMB_NSTREAM-1:0] s_complete,
    input wire [  `SMB_NSTREAM-1:0] s_meta,
    input wire [  `SMB_NSTREAM-1:0] s_meta_high,
    input wire [  `SMB_NSTREAM-1:0] s_meta_accept,
    input wire [  `SMB_NSTREAM-1:0] s_meta_load,
    input wire [  `SMB_NSTREAM-1:0] s_commit,
    input wire [  `SMB_NSTREAM-1:0] s_rollback,

    // Staging writes and host metadata blocks
    output wire                                  write_valid,
    output wire [               `SMB_DATA_W-1:0] merged,
    output wire [             `SMB_STREAM_W-1:0] commit_stream,
    output reg  [`SMB_NSTREAM*2*`SMB_DATA_W-1:0] host_blocks,
    output reg  [             `SMB_STREAM_W-1:0] load_stream,

    // Staging reads
    input  wire                         ram_rd_en,
    input  wire [`SMB_STAGE_ADDR_W-1:0] ram_rd_addr,
    output wire [      `SMB_DATA_W-1:0] ram_rd_data
);

  // Align and stage the beat, or gather it into the stream's metadata block
  reg [`SMB_DATA_W-1:0] carry_reg[0:`SMB_NSTREAM-1];
  reg [`SMB_DATA_W-1:0] checkpoint_reg[0:`SMB_NSTREAM-1];
  reg [`SMB_DATA_W-1:0] host_low_reg[0:`SMB_NSTREAM-1];
  reg [`SMB_DATA_W-1:0] host_high_reg[0:`SMB_NSTREAM-1];
  wire beat_accepted = s_accept[beat_stream];
  wire beat_meta = s_meta[beat_stream];
  wire beat_meta_high = s_meta_high[beat_stream];
  wire [`SMB_DATA_W-1:0] host_block = beat_meta_high ? host_high_reg[beat_stream] :
      host_low_reg[beat_stream];
  wire [5:0] beat_fill_level = s_fill[beat_stream*6+:6];
  wire [5:0] beat_shift = beat_fill_level - s_lo[beat_stream*6+:6];
  wire [`SMB_DATA_W-1:0] rotated;
  wire [`SMB_DATA_W-1:0] carry_next = s_complete[beat_stream] ? rotated : merged;

  smb_h2d_rotate u_rotate (
      .beat_data   (beat_data),
      .shift       (beat_shift),
      .carry_data  (beat_meta ? host_block : carry_reg[beat_stream]),
      .fill        (beat_fill_level),
      .rotated_data(rotated),
      .merged_data (merged)
  );

  // Carry after each beat, kept until the stream commits or drops it
  reg     [`SMB_STREAM_W-1:0] carry1_stream_reg;
  reg     [`SMB_STREAM_W-1:0] carry2_stream_reg;
  reg     [  `SMB_DATA_W-1:0] carry1_data_reg;
  reg     [  `SMB_DATA_W-1:0] carry2_data_reg;
  integer                     r;

  always @(posedge clk) begin
    carry1_stream_reg <= beat_stream;
    carry1_data_reg   <= carry_next;
    carry2_stream_reg <= carry1_stream_reg;
    carry2_data_reg   <= carry1_data_reg;
  end

  always @(posedge clk) begin
    if (beat_valid && beat_accepted) begin
      carry_reg[beat_stream] <= carry_next;
    end
    // Fill the 128-byte host block by its fill level
    // Below 64 the merge goes to the low half and the rotated beat to the high half, which
    // catches the bytes that wrap past lane 63. The high half's lanes above them are
    // written again by the next beat.
    if (beat_valid && s_meta_accept[beat_stream]) begin
      if (beat_meta_high) begin
        host_high_reg[beat_stream] <= merged;
      end else begin
        host_low_reg[beat_stream]  <= merged;
        host_high_reg[beat_stream] <= rotated;
      end
    end
    if (s_commit[carry2_stream_reg]) begin
      checkpoint_reg[carry2_stream_reg] <= carry2_data_reg;
    end
    for (r = 0; r < `SMB_NSTREAM; r = r + 1) begin
      if (s_rollback[r]) begin
        carry_reg[r] <= checkpoint_reg[r];
      end
    end
  end

  // Gather the blocks for the metadata unit
  integer b;

  always @(*) begin
    load_stream = 3'd0;
    for (b = 0; b < `SMB_NSTREAM; b = b + 1) begin
      host_blocks[b*2*`SMB_DATA_W+:2*`SMB_DATA_W] = {host_high_reg[b], host_low_reg[b]};
      if (s_meta_load[b]) begin
        load_stream = b[2:0];
      end
    end
  end

  // Write a staged beat
  assign write_valid   = beat_valid && s_write[beat_stream];
  assign commit_stream = carry2_stream_reg;

  smb_ram_1r1w #(
      .DEPTH (`SMB_STAGE_DEPTH),
      .WIDTH (`SMB_DATA_W),
      .ADDR_W(`SMB_STAGE_ADDR_W)
  ) u_stage (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr({beat_stream, s_entry[beat_stream*6+:6]}),
      .wr_data(merged),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

endmodule
