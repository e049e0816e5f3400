// Host-to-device slot head of each stream

`include "smb_defs.vh"

module smb_h2d_head #(
    parameter FIELD_W = 1
) (
    // Stream pointers
    input wire [`SMB_NSTREAM*3-1:0] ptr,
    input wire [`SMB_NSTREAM*3-1:0] alloc_ptr,

    // Slot state, four slots per stream
    input wire [           `SMB_NSTREAM*4-1:0] slot_done,
    input wire [           `SMB_NSTREAM*4-1:0] slot_failed,
    input wire [           `SMB_NSTREAM*4-1:0] slot_closed,
    input wire [`SMB_NSTREAM*4*`SMB_TAG_W-1:0] slot_tag,
    input wire [   `SMB_NSTREAM*4*FIELD_W-1:0] slot_field,

    // Head slot of each stream
    output reg [           `SMB_NSTREAM-1:0] head_valid,
    output reg [           `SMB_NSTREAM-1:0] head_failed,
    output reg [           `SMB_NSTREAM-1:0] head_closed,
    output reg [`SMB_NSTREAM*`SMB_TAG_W-1:0] head_tag,
    output reg [   `SMB_NSTREAM*FIELD_W-1:0] head_field,
    output reg [         `SMB_NSTREAM*2-1:0] head_slot
);

  localparam NSLOT = `SMB_NSTREAM * 4;

  // Index the slot buses as arrays
  wire [`SMB_TAG_W-1:0] tag[0:NSLOT-1];
  wire [   FIELD_W-1:0] field[0:NSLOT-1];
  genvar n;

  generate
    for (n = 0; n < NSLOT; n = n + 1) begin : g_slot
      assign tag[n]   = slot_tag[n*`SMB_TAG_W+:`SMB_TAG_W];
      assign field[n] = slot_field[n*FIELD_W+:FIELD_W];
    end
  endgenerate

  reg     [4:0] hk;
  integer       h;

  // Select the slot at each stream's pointer
  always @(*) begin
    for (h = 0; h < `SMB_NSTREAM; h = h + 1) begin
      hk = {h[2:0], ptr[h*3+:2]};
      head_valid[h] = (ptr[h*3+:3] != alloc_ptr[h*3+:3]) && !slot_done[hk];
      head_failed[h] = slot_failed[hk];
      head_closed[h] = slot_closed[hk];
      head_tag[h*`SMB_TAG_W+:`SMB_TAG_W] = tag[hk];
      head_field[h*FIELD_W+:FIELD_W] = field[hk];
      head_slot[h*2+:2] = ptr[h*3+:2];
    end
  end

endmodule
