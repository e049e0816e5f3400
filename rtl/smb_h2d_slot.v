// Host-to-device command slots

`include "smb_defs.vh"

module smb_h2d_slot (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Deletion and stop by tag
    input  wire [       `SMB_NQ-1:0] sq_deleting,
    input  wire                      stop_valid,
    input  wire [    `SMB_TAG_W-1:0] stop_tag,
    input  wire [ `SMB_STATUS_W-1:0] stop_status,
    output reg  [`SMB_NSTREAM*4-1:0] stop_hit,

    // Command start
    input wire                     start,
    input wire [`SMB_STREAM_W-1:0] in_stream,
    input wire [   `SMB_TAG_W-1:0] in_tag,
    input wire [   `SMB_QID_W-1:0] in_qid,
    input wire                     in_move,
    input wire [ `SMB_BYTES_W-1:0] in_offset,
    input wire [ `SMB_BYTES_W-1:0] in_bytes,
    input wire                     in_tuples,
    input wire                     in_tuple16,
    input wire [              8:0] in_sectors,
    input wire [   `SMB_BLK_W-1:0] in_blocks,
    input wire [   `SMB_BLK_W-1:0] in_slot_blocks,
    input wire [              5:0] in_last_lane,
    input wire                     in_stopped,
    input wire [`SMB_STATUS_W-1:0] in_stopped_status,

    // Slot pointers
    output wire [`SMB_NSTREAM*3-1:0] alloc_ptr,
    output wire [`SMB_NSTREAM*3-1:0] done_ptr,

    // Streams
    output wire [              `SMB_NSTREAM-1:0] s_open_failed,
    input  wire [              `SMB_NSTREAM-1:0] s_fail_valid,
    input  wire [`SMB_NSTREAM*`SMB_STATUS_W-1:0] s_fail_status,
    input  wire [              `SMB_NSTREAM-1:0] s_close_valid,
    input  wire [            `SMB_NSTREAM*7-1:0] s_close_end,
    input  wire [            `SMB_NSTREAM*6-1:0] tuple_boundary,
    input  wire [              `SMB_NSTREAM-1:0] s_ev_valid,
    input  wire [            `SMB_NSTREAM*8-1:0] s_ev_code,
    input  wire [           `SMB_NSTREAM*32-1:0] s_ev_info,

    // Metadata heads and progress
    output wire [           `SMB_NSTREAM-1:0] meta_head_valid,
    output wire [           `SMB_NSTREAM-1:0] meta_head_failed,
    output wire [           `SMB_NSTREAM-1:0] meta_head_closed,
    output wire [`SMB_NSTREAM*`SMB_TAG_W-1:0] meta_head_tag,
    output wire [         `SMB_NSTREAM*9-1:0] meta_head_rem,
    output wire [         `SMB_NSTREAM*6-1:0] meta_head_block,
    output wire [           `SMB_NSTREAM-1:0] meta_head_tuple16,
    output wire [         `SMB_NSTREAM*2-1:0] meta_head_slot,
    output wire [         `SMB_NSTREAM*6-1:0] meta_head_end,
    input  wire                               meta_take_valid,
    input  wire [          `SMB_STREAM_W-1:0] meta_take_stream,
    input  wire                               meta_take_skip,
    input  wire [                        3:0] meta_take_count,
    input  wire                               meta_drop_valid,
    input  wire [                        4:0] meta_drop_slot,
    output wire [         `SMB_NSTREAM*4-1:0] slot_failed,
    output wire                               close_busy,

    // Drain heads and progress
    output wire [           `SMB_NSTREAM-1:0] head_valid,
    output wire [           `SMB_NSTREAM-1:0] head_failed,
    output wire [           `SMB_NSTREAM-1:0] head_closed,
    output wire [         `SMB_NSTREAM*7-1:0] head_end,
    output wire [`SMB_NSTREAM*`SMB_TAG_W-1:0] head_tag,
    output wire [        `SMB_NSTREAM*17-1:0] head_off,
    output wire [        `SMB_NSTREAM*12-1:0] head_rem,
    output wire [         `SMB_NSTREAM*6-1:0] head_lo,
    output wire [         `SMB_NSTREAM*6-1:0] head_hi,
    output wire [         `SMB_NSTREAM*2-1:0] head_slot,
    input  wire                               take_valid,
    input  wire [          `SMB_STREAM_W-1:0] take_stream,
    input  wire                               take_skip,
    input  wire [                        6:0] take_beats,
    input  wire                               use_valid,
    input  wire [                        4:0] use_slot,
    input  wire                               ret_valid,
    input  wire [                        4:0] ret_slot,
    input  wire                               ret_err,
    input  wire                               skip_valid,
    input  wire [                        4:0] skip_slot,

    // Credit
    output wire                  crd_use_valid,
    output wire                  crd_free_valid,
    output wire [`SMB_BLK_W-1:0] crd_free_blocks,

    // Data-done descriptors
    output wire                     dd_valid,
    input  wire                     dd_ready,
    output wire [   `SMB_TAG_W-1:0] dd_tag,
    output wire [   `SMB_BLK_W-1:0] dd_blocks,
    output wire [`SMB_STATUS_W-1:0] dd_status,

    // Join event
    output wire                     done_valid,
    output wire [   `SMB_TAG_W-1:0] done_tag,
    output wire [`SMB_STATUS_W-1:0] done_status,
    output wire                     done_move,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data
);

  localparam NSLOT = 32;

  integer k;

  // Command slots, four per stream in order
  reg [NSLOT-1:0] slot_valid_reg;
  reg [`SMB_TAG_W-1:0] slot_tag_reg[0:NSLOT-1];
  reg [`SMB_QID_W-1:0] slot_qid_reg[0:NSLOT-1];
  reg [NSLOT-1:0] slot_move_reg;
  reg [`SMB_BLK_W-1:0] slot_rsv_reg[0:NSLOT-1];
  reg [NSLOT-1:0] slot_closed_reg;
  reg [6:0] slot_end_reg[0:NSLOT-1];
  reg [NSLOT-1:0] slot_failed_reg;
  reg [`SMB_STATUS_W-1:0] slot_status_reg[0:NSLOT-1];
  reg [16:0] slot_off_reg[0:NSLOT-1];
  reg [11:0] slot_rem_reg[0:NSLOT-1];
  reg [5:0] slot_lo_reg[0:NSLOT-1];
  reg [5:0] slot_hi_reg[0:NSLOT-1];
  reg [NSLOT-1:0] slot_drained_reg;
  reg [4:0] slot_pending_reg[0:NSLOT-1];
  reg [`SMB_BLK_W-1:0] slot_used_reg[0:NSLOT-1];
  reg [NSLOT-1:0] slot_meta_drained_reg;
  reg [8:0] slot_meta_rem_reg[0:NSLOT-1];
  reg [5:0] slot_meta_block_reg[0:NSLOT-1];
  reg [NSLOT-1:0] slot_tuple16_reg;
  reg [5:0] slot_meta_end_reg[0:NSLOT-1];

  reg [2:0] alloc_ptr_reg[0:`SMB_NSTREAM-1];
  reg [2:0] drain_ptr_reg[0:`SMB_NSTREAM-1];
  reg [2:0] done_ptr_reg[0:`SMB_NSTREAM-1];
  reg [2:0] meta_ptr_reg[0:`SMB_NSTREAM-1];

  assign slot_failed = slot_failed_reg;

  // Export the pointers and the failed bit of each open slot
  genvar g;
  generate
    for (g = 0; g < `SMB_NSTREAM; g = g + 1) begin : g_stream
      wire [4:0] open_slot = {g[2:0], alloc_ptr_reg[g][1:0] - 2'd1};
      assign s_open_failed[g]  = slot_failed_reg[open_slot];
      assign alloc_ptr[g*3+:3] = alloc_ptr_reg[g];
      assign done_ptr[g*3+:3]  = done_ptr_reg[g];
    end
  endgenerate

  wire [4:0] start_slot = {in_stream, alloc_ptr_reg[in_stream][1:0]};

  // Flatten the slot fields that the heads read
  localparam DRAIN_FIELD_W = 48;
  localparam META_FIELD_W = 22;

  wire [   NSLOT*`SMB_TAG_W-1:0] slot_tags;
  wire [NSLOT*DRAIN_FIELD_W-1:0] slot_drain_fields;
  wire [ NSLOT*META_FIELD_W-1:0] slot_meta_fields;
  wire [     `SMB_NSTREAM*3-1:0] drain_ptr;
  wire [     `SMB_NSTREAM*3-1:0] meta_ptr;
  genvar n;

  generate
    for (n = 0; n < NSLOT; n = n + 1) begin : g_slot
      assign slot_tags[n*`SMB_TAG_W+:`SMB_TAG_W] = slot_tag_reg[n];
      assign slot_drain_fields[n*DRAIN_FIELD_W+:DRAIN_FIELD_W] = {
        slot_end_reg[n], slot_off_reg[n], slot_rem_reg[n], slot_lo_reg[n], slot_hi_reg[n]
      };
      assign slot_meta_fields[n*META_FIELD_W+:META_FIELD_W] = {
        slot_meta_rem_reg[n], slot_meta_block_reg[n], slot_meta_end_reg[n], slot_tuple16_reg[n]
      };
    end
    for (n = 0; n < `SMB_NSTREAM; n = n + 1) begin : g_ptr
      assign drain_ptr[n*3+:3] = drain_ptr_reg[n];
      assign meta_ptr[n*3+:3]  = meta_ptr_reg[n];
    end
  endgenerate

  // Metadata heads
  wire [`SMB_NSTREAM*META_FIELD_W-1:0] meta_head_fields;

  smb_h2d_head #(
      .FIELD_W(META_FIELD_W)
  ) u_meta_head (
      .ptr        (meta_ptr),
      .alloc_ptr  (alloc_ptr),
      .slot_done  (slot_meta_drained_reg),
      .slot_failed(slot_failed_reg),
      .slot_closed(slot_closed_reg),
      .slot_tag   (slot_tags),
      .slot_field (slot_meta_fields),
      .head_valid (meta_head_valid),
      .head_failed(meta_head_failed),
      .head_closed(meta_head_closed),
      .head_tag   (meta_head_tag),
      .head_field (meta_head_fields),
      .head_slot  (meta_head_slot)
  );

  wire [4:0] meta_take_slot = {meta_take_stream, meta_ptr_reg[meta_take_stream][1:0]};

  // Drain heads
  wire [`SMB_NSTREAM*DRAIN_FIELD_W-1:0] head_fields;

  smb_h2d_head #(
      .FIELD_W(DRAIN_FIELD_W)
  ) u_drain_head (
      .ptr        (drain_ptr),
      .alloc_ptr  (alloc_ptr),
      .slot_done  (slot_drained_reg),
      .slot_failed(slot_failed_reg),
      .slot_closed(slot_closed_reg),
      .slot_tag   (slot_tags),
      .slot_field (slot_drain_fields),
      .head_valid (head_valid),
      .head_failed(head_failed),
      .head_closed(head_closed),
      .head_tag   (head_tag),
      .head_field (head_fields),
      .head_slot  (head_slot)
  );

  // Split the head fields
  generate
    for (n = 0; n < `SMB_NSTREAM; n = n + 1) begin : g_head
      assign {
        meta_head_rem[n*9+:9], meta_head_block[n*6+:6], meta_head_end[n*6+:6], meta_head_tuple16[n]
      } = meta_head_fields[n*META_FIELD_W+:META_FIELD_W];
      assign {
        head_end[n*7+:7], head_off[n*17+:17], head_rem[n*12+:12], head_lo[n*6+:6], head_hi[n*6+:6]
      } = head_fields[n*DRAIN_FIELD_W+:DRAIN_FIELD_W];
    end
  endgenerate

  // Commands ready to finish
  reg     [`SMB_NSTREAM-1:0] finish_req;
  reg     [             4:0] fk;
  integer                    c;

  always @(*) begin
    for (c = 0; c < `SMB_NSTREAM; c = c + 1) begin
      fk = {c[2:0], done_ptr_reg[c][1:0]};
      finish_req[c] = (done_ptr_reg[c] != alloc_ptr_reg[c]) && slot_closed_reg[fk] &&
          slot_drained_reg[fk] && slot_meta_drained_reg[fk] && (slot_pending_reg[fk] == 5'd0);
    end
  end

  reg                      finish_busy_reg;
  reg  [              4:0] finish_slot_reg;
  reg                      finish_move_reg;
  reg  [   `SMB_TAG_W-1:0] finish_tag_reg;
  reg  [   `SMB_BLK_W-1:0] finish_used_reg;
  reg  [   `SMB_BLK_W-1:0] finish_free_reg;
  reg  [`SMB_STATUS_W-1:0] finish_status_reg;
  reg                      done_valid_reg;
  reg                      crd_free_valid_reg;
  reg                      crd_use_valid_reg;

  wire                     finish_pick_valid;
  wire [ `SMB_NSTREAM-1:0] finish_pick_grant;
  wire [              2:0] finish_pick_idx;
  wire                     finish_load = !finish_busy_reg && !qsc_stop && finish_pick_valid;
  wire [              4:0] finish_slot = {finish_pick_idx, done_ptr_reg[finish_pick_idx][1:0]};
  wire                     finish_end = finish_busy_reg && (finish_move_reg || dd_ready);

  smb_rr_pick #(
      .N    (`SMB_NSTREAM),
      .IDX_W(3)
  ) u_finish_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (finish_req),
      .advance    (finish_load),
      .grant_valid(finish_pick_valid),
      .grant      (finish_pick_grant),
      .grant_idx  (finish_pick_idx)
  );

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      finish_busy_reg    <= 1'b0;
      finish_slot_reg    <= 5'd0;
      finish_move_reg    <= 1'b0;
      finish_tag_reg     <= {`SMB_TAG_W{1'b0}};
      finish_used_reg    <= {`SMB_BLK_W{1'b0}};
      finish_free_reg    <= {`SMB_BLK_W{1'b0}};
      finish_status_reg  <= `SMB_ST_SUCCESS;
      done_valid_reg     <= 1'b0;
      crd_free_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= finish_end;
      crd_free_valid_reg <= finish_end && !finish_move_reg && (finish_free_reg != {`SMB_BLK_W{1'b0}});
      if (finish_load) begin
        finish_busy_reg   <= 1'b1;
        finish_slot_reg   <= finish_slot;
        finish_move_reg   <= slot_move_reg[finish_slot];
        finish_tag_reg    <= slot_tag_reg[finish_slot];
        finish_used_reg   <= slot_used_reg[finish_slot];
        finish_free_reg   <= slot_rsv_reg[finish_slot] - slot_used_reg[finish_slot];
        finish_status_reg <= slot_status_reg[finish_slot];
      end else if (finish_end) begin
        finish_busy_reg <= 1'b0;
      end
    end
  end

  assign dd_valid        = finish_busy_reg && !finish_move_reg;
  assign dd_tag          = finish_tag_reg;
  assign dd_blocks       = finish_used_reg;
  assign dd_status       = finish_status_reg;
  assign done_valid      = done_valid_reg;
  assign done_tag        = finish_tag_reg;
  assign done_status     = finish_status_reg;
  assign done_move       = finish_move_reg;
  assign crd_free_valid  = crd_free_valid_reg;
  assign crd_free_blocks = finish_free_reg;
  assign crd_use_valid   = crd_use_valid_reg;

  // Match the deleted queues against every slot
  // The flag of each slot is registered from its queue ID, and cleared in the cycle the slot
  // is allocated, so a new command never takes the flag of the slot's previous one.
  wire [(1 << `SMB_QID_W)-1:0] deleting_all = {{((1 << `SMB_QID_W) - `SMB_NQ) {1'b0}}, sq_deleting};
  reg [NSLOT-1:0] slot_deleting_reg;
  reg [NSLOT-1:0] delete_hit;
  integer d;

  always @(posedge clk) begin
    for (d = 0; d < NSLOT; d = d + 1) begin
      slot_deleting_reg[d] <= deleting_all[slot_qid_reg[d]] && !(start && (start_slot == d[4:0]));
    end
  end

  always @(*) begin
    for (d = 0; d < NSLOT; d = d + 1) begin
      delete_hit[d] = slot_deleting_reg[d] && slot_valid_reg[d] && !slot_move_reg[d] &&
          !slot_failed_reg[d] && !(finish_busy_reg && (finish_slot_reg == d[4:0]));
    end
  end

  // Stop by tag, compared with every slot at once
  integer p;

  always @(*) begin
    for (p = 0; p < NSLOT; p = p + 1) begin
      stop_hit[p] = stop_valid && slot_valid_reg[p] && !slot_move_reg[p] && !slot_failed_reg[p] &&
          (slot_tag_reg[p] == stop_tag) && !(finish_busy_reg && (finish_slot_reg == p[4:0])) &&
          !(finish_load && (finish_slot == p[4:0]));
    end
  end

  // Slot bookkeeping
  wire [4:0] take_slot = {take_stream, drain_ptr_reg[take_stream][1:0]};

  // Close three cycles late, once the tuple boundary has settled
  reg [`SMB_NSTREAM-1:0] close_d1_reg;
  reg [`SMB_NSTREAM-1:0] close_d2_reg;
  reg [`SMB_NSTREAM-1:0] close_d3_reg;
  reg [1:0] close_d1_slot_reg[0:`SMB_NSTREAM-1];
  reg [1:0] close_d2_slot_reg[0:`SMB_NSTREAM-1];
  reg [1:0] close_d3_slot_reg[0:`SMB_NSTREAM-1];
  reg [6:0] close_d1_end_reg[0:`SMB_NSTREAM-1];
  reg [6:0] close_d2_end_reg[0:`SMB_NSTREAM-1];
  reg [6:0] close_d3_end_reg[0:`SMB_NSTREAM-1];
  integer q;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      close_d1_reg <= {`SMB_NSTREAM{1'b0}};
      close_d2_reg <= {`SMB_NSTREAM{1'b0}};
      close_d3_reg <= {`SMB_NSTREAM{1'b0}};
    end else begin
      close_d1_reg <= s_close_valid;
      close_d2_reg <= close_d1_reg;
      close_d3_reg <= close_d2_reg;
    end
  end

  assign close_busy = |{close_d1_reg, close_d2_reg, close_d3_reg};

  always @(posedge clk) begin
    for (q = 0; q < `SMB_NSTREAM; q = q + 1) begin
      close_d1_slot_reg[q] <= alloc_ptr_reg[q][1:0] - 2'd1;
      close_d1_end_reg[q]  <= s_close_end[q*7+:7];
      close_d2_slot_reg[q] <= close_d1_slot_reg[q];
      close_d2_end_reg[q]  <= close_d1_end_reg[q];
      close_d3_slot_reg[q] <= close_d2_slot_reg[q];
      close_d3_end_reg[q]  <= close_d2_end_reg[q];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      slot_valid_reg   <= {NSLOT{1'b0}};
      slot_move_reg    <= {NSLOT{1'b0}};
      slot_tuple16_reg <= {NSLOT{1'b0}};
      slot_closed_reg  <= {NSLOT{1'b0}};
      slot_failed_reg  <= {NSLOT{1'b0}};
      slot_drained_reg <= {NSLOT{1'b0}};
      for (k = 0; k < NSLOT; k = k + 1) begin
        slot_pending_reg[k]    <= 5'd0;
        slot_used_reg[k]       <= {`SMB_BLK_W{1'b0}};
        slot_status_reg[k]     <= `SMB_ST_SUCCESS;
        slot_rem_reg[k]        <= 12'd0;
        slot_lo_reg[k]         <= 6'd0;
        slot_hi_reg[k]         <= 6'd0;
        slot_meta_rem_reg[k]   <= 9'd0;
        slot_meta_block_reg[k] <= 6'd0;
      end
      slot_meta_drained_reg <= {NSLOT{1'b0}};
      for (k = 0; k < `SMB_NSTREAM; k = k + 1) begin
        alloc_ptr_reg[k] <= 3'd0;
        drain_ptr_reg[k] <= 3'd0;
        done_ptr_reg[k]  <= 3'd0;
        meta_ptr_reg[k]  <= 3'd0;
      end
      crd_use_valid_reg <= 1'b0;
    end else begin
      crd_use_valid_reg <= use_valid && !slot_move_reg[use_slot];

      for (k = 0; k < NSLOT; k = k + 1) begin
        slot_pending_reg[k] <= slot_pending_reg[k] + {4'd0, take_valid && (take_slot == k[4:0])} +
            {4'd0, meta_take_valid && !meta_take_skip && (meta_take_slot == k[4:0])} -
            {4'd0, ret_valid && (ret_slot == k[4:0])} - {4'd0, skip_valid && (skip_slot == k[4:0])} -
            {4'd0, meta_drop_valid && (meta_drop_slot == k[4:0])};
      end

      // Allocate at the walk handshake
      if (start) begin
        slot_valid_reg[start_slot]        <= 1'b1;
        slot_tag_reg[start_slot]          <= in_tag;
        slot_qid_reg[start_slot]          <= in_qid;
        slot_move_reg[start_slot]         <= in_move;
        slot_rsv_reg[start_slot]          <= in_move ? {`SMB_BLK_W{1'b0}} : in_blocks;
        slot_closed_reg[start_slot]       <= 1'b0;
        slot_failed_reg[start_slot]       <= in_stopped;
        slot_status_reg[start_slot]       <= in_stopped ? in_stopped_status : `SMB_ST_SUCCESS;
        slot_off_reg[start_slot]          <= in_offset[16:0] & 17'h1ffc0;
        slot_rem_reg[start_slot]          <= in_slot_blocks;
        slot_lo_reg[start_slot]           <= in_offset[5:0];
        slot_hi_reg[start_slot]           <= in_last_lane;
        slot_drained_reg[start_slot]      <= (in_bytes == {`SMB_BYTES_W{1'b0}});
        slot_used_reg[start_slot]         <= {`SMB_BLK_W{1'b0}};
        slot_meta_rem_reg[start_slot]     <= in_tuples ? in_sectors : 9'd0;
        slot_meta_block_reg[start_slot]   <= 6'd0;
        slot_tuple16_reg[start_slot]      <= in_tuple16;
        slot_meta_drained_reg[start_slot] <= !in_tuples || (in_sectors == 9'd0);
        alloc_ptr_reg[in_stream]          <= alloc_ptr_reg[in_stream] + 3'd1;
      end

      // Close and stop from the streams
      for (k = 0; k < `SMB_NSTREAM; k = k + 1) begin
        if (close_d3_reg[k]) begin
          slot_closed_reg[{k[2:0], close_d3_slot_reg[k]}]   <= 1'b1;
          slot_end_reg[{k[2:0], close_d3_slot_reg[k]}]      <= close_d3_end_reg[k];
          slot_meta_end_reg[{k[2:0], close_d3_slot_reg[k]}] <= tuple_boundary[k*6+:6];
        end
        if (s_fail_valid[k] && !slot_failed_reg[{k[2:0], alloc_ptr_reg[k][1:0]-2'd1}]) begin
          slot_failed_reg[{k[2:0], alloc_ptr_reg[k][1:0]-2'd1}] <= 1'b1;
          slot_status_reg[{
            k[2:0], alloc_ptr_reg[k][1:0]-2'd1
          }] <= s_fail_status[k*`SMB_STATUS_W+:`SMB_STATUS_W];
        end
        if ((drain_ptr_reg[k] != alloc_ptr_reg[k]) &&
            slot_drained_reg[{k[2:0], drain_ptr_reg[k][1:0]}]) begin
          drain_ptr_reg[k] <= drain_ptr_reg[k] + 3'd1;
        end
        if ((meta_ptr_reg[k] != alloc_ptr_reg[k]) &&
            slot_meta_drained_reg[{k[2:0], meta_ptr_reg[k][1:0]}]) begin
          meta_ptr_reg[k] <= meta_ptr_reg[k] + 3'd1;
        end
      end

      // Drain progress
      if (take_valid) begin
        if (take_skip) begin
          slot_drained_reg[take_slot] <= 1'b1;
        end else begin
          slot_off_reg[take_slot] <= slot_off_reg[take_slot] + {4'd0, take_beats, 6'd0};
          slot_lo_reg[take_slot]  <= 6'd0;
          slot_rem_reg[take_slot] <= slot_rem_reg[take_slot] - {5'd0, take_beats};
          if (slot_rem_reg[take_slot] == {5'd0, take_beats}) begin
            slot_drained_reg[take_slot] <= 1'b1;
          end
        end
      end
      if (meta_take_valid) begin
        if (meta_take_skip) begin
          slot_meta_drained_reg[meta_take_slot] <= 1'b1;
        end else begin
          slot_meta_rem_reg[meta_take_slot]   <= slot_meta_rem_reg[meta_take_slot] - {5'd0, meta_take_count};
          slot_meta_block_reg[meta_take_slot] <= slot_meta_block_reg[meta_take_slot] + 6'd1;
          if (slot_meta_rem_reg[meta_take_slot] == {5'd0, meta_take_count}) begin
            slot_meta_drained_reg[meta_take_slot] <= 1'b1;
          end
        end
      end
      if (use_valid && !slot_move_reg[use_slot]) begin
        slot_used_reg[use_slot] <= slot_used_reg[use_slot] + {{(`SMB_BLK_W - 1) {1'b0}}, 1'b1};
      end

      // Write errors and deletion
      if (ret_valid && ret_err && !slot_failed_reg[ret_slot]) begin
        slot_failed_reg[ret_slot] <= 1'b1;
        slot_status_reg[ret_slot] <= `SMB_ST_DATA_XFER_ERROR;
      end
      for (k = 0; k < NSLOT; k = k + 1) begin
        if (delete_hit[k]) begin
          slot_failed_reg[k] <= 1'b1;
          slot_status_reg[k] <= `SMB_ST_ABORT_SQ_DELETE;
        end
        if (stop_hit[k]) begin
          slot_failed_reg[k] <= 1'b1;
          slot_status_reg[k] <= stop_status;
        end
      end

      // Free at the end
      if (finish_end) begin
        slot_valid_reg[finish_slot_reg] <= 1'b0;
        done_ptr_reg[finish_slot_reg[4:2]] <= done_ptr_reg[finish_slot_reg[4:2]] + 3'd1;
      end
    end
  end

  // Events, one a cycle, the write errors behind the streams
  // A stream event that is not taken in its cycle is held with its command, because
  // several streams can fail in one cycle and a slot moves on at its stream's next start.
  reg                     dram_ev_reg;
  reg  [   `SMB_EV_W-1:0] dram_ev_data_reg;
  reg  [`SMB_NSTREAM-1:0] ev_pend_reg;
  reg  [   `SMB_EV_W-1:0] ev_pend_data_reg                    [0:`SMB_NSTREAM-1];
  reg                     ev_valid_reg;
  reg  [   `SMB_EV_W-1:0] ev_data_reg;
  wire [             7:0] dram_code = `SMB_EVC_DRAM_WRITE_ERR;
  wire [`SMB_NSTREAM-1:0] ev_cand = ev_pend_reg | s_ev_valid;
  wire                    ev_any = |ev_cand;

  // Tag the new event of each stream with its current slot
  wire [   `SMB_EV_W-1:0] ev_new                              [0:`SMB_NSTREAM-1];
  genvar es;

  generate
    for (es = 0; es < `SMB_NSTREAM; es = es + 1) begin : g_ev_new
      localparam [2:0] STREAM = es;
      wire [4:0] ev_slot = {STREAM, alloc_ptr_reg[es][1:0] - 2'd1};
      assign ev_new[es] = {
        s_ev_info[es*32+:32], 6'd0, slot_tag_reg[ev_slot], slot_qid_reg[ev_slot], s_ev_code[es*8+:8]
      };
    end
  endgenerate

  // Pick the lowest stream with an event
  reg [2:0] ev_pick;
  integer e;

  always @(*) begin
    ev_pick = 3'd0;
    for (e = `SMB_NSTREAM - 1; e >= 0; e = e - 1) begin
      if (ev_cand[e]) begin
        ev_pick = e[2:0];
      end
    end
  end

  wire [`SMB_EV_W-1:0] ev_pick_data = ev_pend_reg[ev_pick] ? ev_pend_data_reg[ev_pick] :
      ev_new[ev_pick];

  // Hold the events that are not taken
  integer w;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      ev_pend_reg <= {`SMB_NSTREAM{1'b0}};
    end else begin
      for (w = 0; w < `SMB_NSTREAM; w = w + 1) begin
        if (ev_any && (ev_pick == w[2:0])) begin
          ev_pend_reg[w] <= ev_pend_reg[w] && s_ev_valid[w];
        end else begin
          ev_pend_reg[w] <= ev_cand[w];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (w = 0; w < `SMB_NSTREAM; w = w + 1) begin
      if (s_ev_valid[w]) begin
        ev_pend_data_reg[w] <= ev_new[w];
      end
    end
  end

  // Offer a held stream event, or else a write error
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      dram_ev_reg      <= 1'b0;
      dram_ev_data_reg <= {`SMB_EV_W{1'b0}};
      ev_valid_reg     <= 1'b0;
      ev_data_reg      <= {`SMB_EV_W{1'b0}};
    end else begin
      ev_valid_reg <= ev_any || dram_ev_reg;
      ev_data_reg  <= ev_any ? ev_pick_data : dram_ev_data_reg;
      if (dram_ev_reg && !ev_any) begin
        dram_ev_reg <= 1'b0;
      end
      if (ret_valid && ret_err && !(dram_ev_reg && ev_any)) begin
        dram_ev_reg <= 1'b1;
        dram_ev_data_reg <= {
          32'd0, 6'd0, slot_tag_reg[ret_slot], slot_qid_reg[ret_slot], dram_code
        };
      end
    end
  end

  assign ev_valid = ev_valid_reg;
  assign ev_data  = ev_data_reg;

  wire unused_ok = &{1'b0, finish_pick_grant, in_offset[17]};

endmodule
