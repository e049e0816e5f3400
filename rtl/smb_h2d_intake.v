// Host-to-device command intake

`include "smb_defs.vh"

module smb_h2d_intake (
    input wire clk,
    input wire rst_n,
    input wire run,
    input wire qsc_stop,
    input wire qsc_clear,
    input wire urgent_active,

    // Stop of one command by tag
    input wire                     stop_valid,
    input wire [   `SMB_TAG_W-1:0] stop_tag,
    input wire [`SMB_STATUS_W-1:0] stop_status,

    // Write commands and firmware moves
    input  wire                 h2dq_valid,
    output wire                 h2dq_ready,
    input  wire [`SMB_XF_W-1:0] h2dq_xfer,

    // Stream room
    input wire [  `SMB_NSTREAM-1:0] stream_ready,
    input wire [`SMB_NSTREAM*3-1:0] alloc_ptr,
    input wire [`SMB_NSTREAM*3-1:0] done_ptr,

    // Credit and walk handshakes
    output wire                     crd_rsv_valid,
    input  wire                     crd_rsv_ready,
    output wire [   `SMB_BLK_W-1:0] crd_rsv_blocks,
    output wire                     walk_valid,
    input  wire [ `SMB_NSTREAM-1:0] walk_ready,
    output wire [`SMB_STREAM_W-1:0] walk_stream,
    output wire [    `SMB_XF_W-1:0] walk_xfer,

    // Held record at the walk handshake
    output wire                     start,
    output wire                     in_move,
    output wire [ `SMB_BYTES_W-1:0] in_offset,
    output wire [ `SMB_BYTES_W-1:0] in_bytes,
    output wire                     in_pi,
    output wire                     in_host,
    output wire                     in_tuples,
    output wire                     in_tuple16,
    output wire [              8:0] in_sectors,
    output wire [   `SMB_BLK_W-1:0] in_blocks,
    output wire [   `SMB_BLK_W-1:0] in_slot_blocks,
    output wire [              5:0] in_last_lane,
    output wire                     in_stopped,
    output wire [`SMB_STATUS_W-1:0] in_stopped_status
);

  localparam IN_EMPTY = 2'd0;
  localparam IN_HELD = 2'd1;
  localparam IN_RESERVE = 2'd2;
  localparam IN_WALK = 2'd3;

  reg [1:0] in_state_reg;
  reg [`SMB_XF_W-1:0] in_xfer_reg;
  reg [2:0] in_stream_reg;

  // Decode the held record
  assign in_move   = in_xfer_reg[`SMB_XF_MOVE];
  assign in_offset = in_xfer_reg[`SMB_XF_OFFSET];
  wire in_urgent = in_xfer_reg[`SMB_XF_URGENT];
  assign in_bytes = in_xfer_reg[`SMB_XF_BYTES];
  assign in_pi = in_xfer_reg[`SMB_XF_PRACT] && (in_xfer_reg[`SMB_XF_PITYPE] != 2'd0);
  wire in_meta = in_xfer_reg[`SMB_XF_META] || in_pi;
  assign in_host = in_xfer_reg[`SMB_XF_META] && !in_move &&
      (!in_xfer_reg[`SMB_XF_PRACT] || (in_xfer_reg[`SMB_XF_PITYPE] == 2'd0));
  assign in_tuples = (in_pi || in_host) && !in_move;
  assign in_sectors = in_xfer_reg[`SMB_XF_LBA4K] ? {3'd0, in_bytes[17:12]} : in_bytes[17:9];

  // Size the metadata entry from the PI format, or from the namespace without PI
  assign in_tuple16 = (in_xfer_reg[`SMB_XF_PITYPE] != 2'd0) ?
      (in_xfer_reg[`SMB_XF_PIF] != `SMB_PIF_16) : in_xfer_reg[`SMB_XF_TUPLE16];

  // Metadata blocks of eight or four entries
  wire in_eighth_part = (in_sectors[2:0] != 3'd0);
  wire in_quarter_part = (in_sectors[1:0] != 2'd0);
  wire [`SMB_BLK_W-1:0] in_tuple_blocks = in_tuple16 ?
      ({5'd0, in_sectors[8:2]} + {11'd0, in_quarter_part}) :
      ({6'd0, in_sectors[8:3]} + {11'd0, in_eighth_part});
  wire [`SMB_BLK_W-1:0] in_meta_blocks = in_meta ? in_tuple_blocks : {`SMB_BLK_W{1'b0}};
  wire [`SMB_BLK_W-1:0] in_data_blocks = in_bytes[17:6] + {11'd0, in_bytes[5:0] != 6'd0};

  // Slot blocks touched by a move at a dword offset
  wire [`SMB_BYTES_W-1:0] in_span = in_bytes + {12'd0, in_offset[5:0]} + 18'd63;
  wire [`SMB_BLK_W-1:0] in_move_blocks = in_span[17:6];
  assign in_slot_blocks = in_move ? in_move_blocks : in_data_blocks;
  assign in_last_lane = in_offset[5:0] + in_bytes[5:0] - 6'd1;
  assign in_blocks = in_data_blocks + in_meta_blocks;

  // Pick a stream with a free command slot
  reg [`SMB_NSTREAM-1:0] stream_free;
  reg [2:0] free_low;
  reg [2:0] free_high;
  reg free_any;
  integer f;

  always @(*) begin
    for (f = 0; f < `SMB_NSTREAM; f = f + 1) begin
      stream_free[f] = stream_ready[f] && ((alloc_ptr[f*3+:3] - done_ptr[f*3+:3]) != 3'd4);
    end
    if (!in_urgent && urgent_active) begin
      stream_free[`SMB_STREAM_URGENT] = 1'b0;
    end
    free_any  = |stream_free;
    free_low  = 3'd0;
    free_high = 3'd0;
    for (f = `SMB_NSTREAM - 1; f >= 0; f = f - 1) begin
      if (stream_free[f]) begin
        free_low = f[2:0];
      end
    end
    for (f = 0; f < `SMB_NSTREAM; f = f + 1) begin
      if (stream_free[f]) begin
        free_high = f[2:0];
      end
    end
  end

  wire walk_taken = walk_ready[in_stream_reg];
  assign start = (in_state_reg == IN_WALK) && walk_taken;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      in_state_reg  <= IN_EMPTY;
      in_stream_reg <= 3'd0;
    end else begin
      case (in_state_reg)
        IN_EMPTY: begin
          if (h2dq_valid && h2dq_ready) begin
            in_state_reg <= IN_HELD;
          end
        end
        IN_HELD: begin
          if (free_any && !qsc_stop) begin
            in_stream_reg <= in_urgent ? free_high : free_low;
            in_state_reg  <= in_move ? IN_WALK : IN_RESERVE;
          end
        end
        IN_RESERVE: begin
          if (crd_rsv_ready) begin
            in_state_reg <= IN_WALK;
          end
        end
        default: begin
          if (walk_taken) begin
            in_state_reg <= IN_EMPTY;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (h2dq_valid && h2dq_ready) begin
      in_xfer_reg <= h2dq_xfer;
    end
  end

  // Hold a stop that reaches a Write before it has a slot
  // Such a Write opens its slot failed, so it writes no data and its data-done carries
  // the stop status.
  reg in_stop_reg;
  reg [`SMB_STATUS_W-1:0] in_stop_status_reg;

  wire take_stop = stop_valid && (stop_tag == h2dq_xfer[`SMB_XF_TAG]) && !h2dq_xfer[`SMB_XF_MOVE];
  wire held_stop = stop_valid && (stop_tag == in_xfer_reg[`SMB_XF_TAG]) && !in_move &&
      (in_state_reg != IN_EMPTY);
  assign in_stopped = in_stop_reg || held_stop;
  assign in_stopped_status = held_stop ? stop_status : in_stop_status_reg;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      in_stop_reg <= 1'b0;
    end else if (h2dq_valid && h2dq_ready) begin
      in_stop_reg <= take_stop;
    end else if (held_stop) begin
      in_stop_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (h2dq_valid && h2dq_ready) begin
      in_stop_status_reg <= stop_status;
    end else if (held_stop) begin
      in_stop_status_reg <= stop_status;
    end
  end

  // Offer the intake from registers alone
  // The requester holds its valid low in a stop, so the stop is left out of the ready.
  assign h2dq_ready     = run && (in_state_reg == IN_EMPTY);
  assign crd_rsv_valid  = (in_state_reg == IN_RESERVE);
  assign crd_rsv_blocks = in_blocks;
  assign walk_valid     = (in_state_reg == IN_WALK);
  assign walk_stream    = in_stream_reg;
  assign walk_xfer      = in_xfer_reg;

  wire unused_ok = &{1'b0, in_span[5:0]};

endmodule
