// Host-to-device streams and staging

`include "smb_defs.vh"

module smb_h2d (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire [`SMB_DADDR_W-1:0] data_base,
    input wire [`SMB_DADDR_W-1:0] meta_base,
    input wire                    urgent_active,
    input wire [     `SMB_NQ-1:0] sq_deleting,

    // Stop of one command by tag
    input wire                     stop_valid,
    input wire [   `SMB_TAG_W-1:0] stop_tag,
    input wire [`SMB_STATUS_W-1:0] stop_status,

    // Write commands and firmware moves
    input  wire                 h2dq_valid,
    output wire                 h2dq_ready,
    input  wire [`SMB_XF_W-1:0] h2dq_xfer,

    // Walkers
    output wire                     walk_valid,
    input  wire [ `SMB_NSTREAM-1:0] walk_ready,
    output wire [`SMB_STREAM_W-1:0] walk_stream,
    output wire [    `SMB_XF_W-1:0] walk_xfer,
    output wire [ `SMB_NSTREAM-1:0] pg_room,
    input  wire                     pg_valid,
    output wire [ `SMB_NSTREAM-1:0] pg_ready,
    input  wire [`SMB_STREAM_W-1:0] pg_stream,
    input  wire [    `SMB_PG_W-1:0] pg_data,

    // Host reads
    output wire                    ar_valid,
    input  wire                    ar_ready,
    output wire [  `SMB_MID_W-1:0] ar_id,
    output wire [`SMB_HADDR_W-1:0] ar_addr,
    output wire [  `SMB_LEN_W-1:0] ar_len,
    input  wire                    r_valid,
    input  wire [  `SMB_MID_W-1:0] r_id,
    input  wire [ `SMB_DATA_W-1:0] r_data,
    input  wire                    r_last,
    input  wire [             1:0] r_resp,
    input  wire                    r_poison,

    // Buffer DRAM writes
    output wire [  `SMB_DID_W-1:0] m_dram_awid,
    output wire [`SMB_DADDR_W-1:0] m_dram_awaddr,
    output wire [  `SMB_LEN_W-1:0] m_dram_awlen,
    output wire [             2:0] m_dram_awsize,
    output wire [             1:0] m_dram_awburst,
    output wire                    m_dram_awvalid,
    input  wire                    m_dram_awready,
    output wire [ `SMB_DATA_W-1:0] m_dram_wdata,
    output wire [ `SMB_STRB_W-1:0] m_dram_wstrb,
    output wire                    m_dram_wlast,
    output wire                    m_dram_wvalid,
    input  wire                    m_dram_wready,
    input  wire [  `SMB_DID_W-1:0] m_dram_bid,
    input  wire [             1:0] m_dram_bresp,
    input  wire                    m_dram_bvalid,
    output wire                    m_dram_bready,

    // Credit
    output wire                  crd_rsv_valid,
    input  wire                  crd_rsv_ready,
    output wire [`SMB_BLK_W-1:0] crd_rsv_blocks,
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
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

  localparam NSLOT = 32;
  localparam IN_EMPTY = 2'd0;
  localparam IN_HELD = 2'd1;
  localparam IN_RESERVE = 2'd2;
  localparam IN_WALK = 2'd3;

  integer k;

  // Copy the data base
  // The setting is static while the controller runs, so a copy a cycle late takes
  // the port delay off the drain address adders.
  reg [`SMB_DADDR_W-1:0] data_base_reg;

  always @(posedge clk) begin
    data_base_reg <= data_base;
  end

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
  reg [4:0] slot_meta_block_reg[0:NSLOT-1];
  reg [5:0] slot_meta_end_reg[0:NSLOT-1];

  reg [2:0] alloc_ptr_reg[0:`SMB_NSTREAM-1];
  reg [2:0] drain_ptr_reg[0:`SMB_NSTREAM-1];
  reg [2:0] done_ptr_reg[0:`SMB_NSTREAM-1];
  reg [2:0] meta_ptr_reg[0:`SMB_NSTREAM-1];

  // Intake
  reg [1:0] in_state_reg;
  reg [`SMB_XF_W-1:0] in_xfer_reg;
  reg [2:0] in_stream_reg;

  wire in_move = in_xfer_reg[`SMB_XF_MOVE];
  wire [`SMB_BYTES_W-1:0] in_offset = in_xfer_reg[`SMB_XF_OFFSET];
  wire in_urgent = in_xfer_reg[`SMB_XF_URGENT];
  wire [`SMB_BYTES_W-1:0] in_bytes = in_xfer_reg[`SMB_XF_BYTES];
  wire in_pi = in_xfer_reg[`SMB_XF_PRACT] && (in_xfer_reg[`SMB_XF_PITYPE] != 2'd0);
  wire in_ms8 = in_xfer_reg[`SMB_XF_MS8] || in_pi;
  wire in_host = in_xfer_reg[`SMB_XF_MS8] && !in_move &&
      (!in_xfer_reg[`SMB_XF_PRACT] || (in_xfer_reg[`SMB_XF_PITYPE] == 2'd0));
  wire in_tuples = (in_pi || in_host) && !in_move;
  wire [8:0] in_sectors = in_xfer_reg[`SMB_XF_LBA4K] ? {3'd0, in_bytes[17:12]} : in_bytes[17:9];
  wire in_sectors_part = (in_sectors[2:0] != 3'd0);
  wire [`SMB_BLK_W-1:0] in_tuple_blocks = {6'd0, in_sectors[8:3]} + {11'd0, in_sectors_part};
  wire [`SMB_BLK_W-1:0] in_meta_blocks = in_ms8 ? in_tuple_blocks : {`SMB_BLK_W{1'b0}};
  wire [`SMB_BLK_W-1:0] in_data_blocks = in_bytes[17:6] + {11'd0, in_bytes[5:0] != 6'd0};

  // Slot blocks touched by a move at a dword offset
  wire [`SMB_BYTES_W-1:0] in_span = in_bytes + {12'd0, in_offset[5:0]} + 18'd63;
  wire [`SMB_BLK_W-1:0] in_move_blocks = in_span[17:6];
  wire [`SMB_BLK_W-1:0] in_slot_blocks = in_move ? in_move_blocks : in_data_blocks;
  wire [5:0] in_last_lane = in_offset[5:0] + in_bytes[5:0] - 6'd1;
  wire [`SMB_BLK_W-1:0] in_blocks = in_data_blocks + in_meta_blocks;

  wire [`SMB_NSTREAM-1:0] stream_ready;
  reg [`SMB_NSTREAM-1:0] stream_free;
  reg [2:0] free_low;
  reg [2:0] free_high;
  reg free_any;
  integer f;

  always @(*) begin
    for (f = 0; f < `SMB_NSTREAM; f = f + 1) begin
      stream_free[f] = stream_ready[f] && ((alloc_ptr_reg[f] - done_ptr_reg[f]) != 3'd4);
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
  wire start = (in_state_reg == IN_WALK) && walk_taken;
  wire [4:0] start_slot = {in_stream_reg, alloc_ptr_reg[in_stream_reg][1:0]};

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      in_state_reg  <= IN_EMPTY;
      in_stream_reg <= 3'd0;
    end else begin
      case (in_state_reg)
        IN_EMPTY: begin
          if (h2dq_valid) begin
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
  wire in_stopped = in_stop_reg || held_stop;
  wire [`SMB_STATUS_W-1:0] in_stopped_status = held_stop ? stop_status : in_stop_status_reg;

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

  // Offer the intake from the state alone
  // The requester holds its valid low in a stop, so the stop is left out of the
  // ready to keep it off the port-to-port path.
  assign h2dq_ready     = rst_n && (in_state_reg == IN_EMPTY);
  assign crd_rsv_valid  = (in_state_reg == IN_RESERVE);
  assign crd_rsv_blocks = in_blocks;
  assign walk_valid     = (in_state_reg == IN_WALK);
  assign walk_stream    = in_stream_reg;
  assign walk_xfer      = in_xfer_reg;

  // Returning beats, registered once
  reg                   beat_valid_reg;
  reg [            2:0] beat_stream_reg;
  reg [`SMB_DATA_W-1:0] beat_data_reg;
  reg                   beat_last_reg;
  reg                   beat_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= r_valid && (r_id[4:3] == 2'b01);
    end
  end

  always @(posedge clk) begin
    beat_stream_reg <= r_id[2:0];
    beat_data_reg   <= r_data;
    beat_last_reg   <= r_last;
    beat_error_reg  <= r_poison || r_resp[1];
  end

  // Streams
  wire [              `SMB_NSTREAM-1:0] s_fail_valid;
  wire [`SMB_NSTREAM*`SMB_STATUS_W-1:0] s_fail_status;
  wire [              `SMB_NSTREAM-1:0] s_close_valid;
  wire [            `SMB_NSTREAM*7-1:0] s_close_end;
  wire [              `SMB_NSTREAM-1:0] s_request_valid;
  wire [ `SMB_NSTREAM*`SMB_HADDR_W-1:0] s_request_addr;
  wire [   `SMB_NSTREAM*`SMB_LEN_W-1:0] s_request_len;
  wire [              `SMB_NSTREAM-1:0] s_issue;
  wire [              `SMB_NSTREAM-1:0] s_accept;
  wire [              `SMB_NSTREAM-1:0] s_write;
  wire [            `SMB_NSTREAM*6-1:0] s_entry;
  wire [            `SMB_NSTREAM*6-1:0] s_lo;
  wire [            `SMB_NSTREAM*6-1:0] s_fill;
  wire [              `SMB_NSTREAM-1:0] s_complete;
  wire [              `SMB_NSTREAM-1:0] s_commit;
  wire [              `SMB_NSTREAM-1:0] s_rollback;
  wire [              `SMB_NSTREAM-1:0] s_meta;
  wire [              `SMB_NSTREAM-1:0] s_meta_accept;
  wire [              `SMB_NSTREAM-1:0] s_meta_load;
  wire [              `SMB_NSTREAM-1:0] check_fail;
  wire [             `SMB_STATUS_W-1:0] check_status;
  wire [              `SMB_NSTREAM-1:0] s_ev_valid;
  wire [            `SMB_NSTREAM*8-1:0] s_ev_code;
  wire [           `SMB_NSTREAM*32-1:0] s_ev_info;
  wire [            `SMB_NSTREAM*7-1:0] s_wr_ptr;
  wire [            `SMB_NSTREAM*7-1:0] s_boundary_ptr;
  wire [            `SMB_NSTREAM*7-1:0] s_rd_ptr;
  wire [              `SMB_NSTREAM-1:0] s_busy;
  wire [              `SMB_NSTREAM-1:0] s_open_failed;
  wire [              `SMB_NSTREAM-1:0] s_discard;
  wire [              `SMB_NSTREAM-1:0] tuple_room;
  wire [            `SMB_NSTREAM*6-1:0] tuple_boundary;

  assign pg_ready = {`SMB_NSTREAM{rst_n}} & pg_room;

  genvar g;
  generate
    for (g = 0; g < `SMB_NSTREAM; g = g + 1) begin : g_stream
      wire [4:0] open_slot = {g[2:0], alloc_ptr_reg[g][1:0] - 2'd1};
      assign s_open_failed[g] = slot_failed_reg[open_slot];

      smb_h2d_stream u_stream (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (qsc_clear),
          .stop         (qsc_stop),
          .start_valid  (start && (in_stream_reg == g)),
          .start_ready  (stream_ready[g]),
          .start_lane   (in_offset[5:0]),
          .start_bytes  (in_bytes),
          .start_host   (in_host),
          .start_lba4k  (in_xfer_reg[`SMB_XF_LBA4K]),
          .open_failed  (s_open_failed[g]),
          .fail_valid   (s_fail_valid[g]),
          .fail_status  (s_fail_status[g*`SMB_STATUS_W+:`SMB_STATUS_W]),
          .close_valid  (s_close_valid[g]),
          .close_end    (s_close_end[g*7+:7]),
          .pg_valid     (pg_valid && pg_ready[g] && (pg_stream == g)),
          .pg_data      (pg_data),
          .pg_room      (pg_room[g]),
          .cand_valid   (s_request_valid[g]),
          .cand_addr    (s_request_addr[g*`SMB_HADDR_W+:`SMB_HADDR_W]),
          .cand_len     (s_request_len[g*`SMB_LEN_W+:`SMB_LEN_W]),
          .issue        (s_issue[g]),
          .beat_valid   (beat_valid_reg && (beat_stream_reg == g)),
          .beat_error   (beat_error_reg),
          .beat_last    (beat_last_reg),
          .beat_accept  (s_accept[g]),
          .beat_write   (s_write[g]),
          .beat_entry   (s_entry[g*6+:6]),
          .beat_lo      (s_lo[g*6+:6]),
          .beat_fill    (s_fill[g*6+:6]),
          .beat_complete(s_complete[g]),
          .beat_meta    (s_meta[g]),
          .meta_accept  (s_meta_accept[g]),
          .meta_load    (s_meta_load[g]),
          .beat_commit  (s_commit[g]),
          .beat_rollback(s_rollback[g]),
          .discard      (s_discard[g]),
          .tuple_room   (tuple_room[g]),
          .check_fail   (check_fail[g]),
          .check_status (check_status),
          .ev_valid     (s_ev_valid[g]),
          .ev_code      (s_ev_code[g*8+:8]),
          .ev_info      (s_ev_info[g*32+:32]),
          .rd_ptr       (s_rd_ptr[g*7+:7]),
          .wr_ptr       (s_wr_ptr[g*7+:7]),
          .bnd_ptr      (s_boundary_ptr[g*7+:7]),
          .busy         (s_busy[g])
      );
    end
  endgenerate

  // Host read arbitration
  reg                     ar_valid_reg;
  reg  [  `SMB_MID_W-1:0] ar_id_reg;
  reg  [`SMB_HADDR_W-1:0] ar_addr_reg;
  reg  [  `SMB_LEN_W-1:0] ar_len_reg;
  wire                    ar_load = !ar_valid_reg || ar_ready;
  wire                    ar_pick_valid;
  wire [`SMB_NSTREAM-1:0] ar_pick_grant;
  wire [             2:0] ar_pick_idx;

  smb_rr_pick #(
      .N    (`SMB_NSTREAM),
      .IDX_W(3)
  ) u_ar_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (s_request_valid),
      .advance    (ar_load),
      .grant_valid(ar_pick_valid),
      .grant      (ar_pick_grant),
      .grant_idx  (ar_pick_idx)
  );

  assign s_issue = ar_load ? ar_pick_grant : {`SMB_NSTREAM{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      ar_valid_reg <= 1'b0;
      ar_id_reg    <= `SMB_ID_H2D0;
      ar_addr_reg  <= {`SMB_HADDR_W{1'b0}};
      ar_len_reg   <= {`SMB_LEN_W{1'b0}};
    end else if (ar_load) begin
      ar_valid_reg <= ar_pick_valid;
      if (ar_pick_valid) begin
        ar_id_reg   <= `SMB_ID_H2D0 | {2'b00, ar_pick_idx};
        ar_addr_reg <= s_request_addr[{ar_pick_idx, 6'd0}+:`SMB_HADDR_W];
        ar_len_reg  <= s_request_len[{ar_pick_idx, 3'd0}+:`SMB_LEN_W];
      end
    end
  end

  assign ar_valid = ar_valid_reg;
  assign ar_id    = ar_id_reg;
  assign ar_addr  = ar_addr_reg;
  assign ar_len   = ar_len_reg;

  // Align and stage the beat, or gather it into the stream's metadata block
  reg [`SMB_DATA_W-1:0] carry_reg[0:`SMB_NSTREAM-1];
  reg [`SMB_DATA_W-1:0] checkpoint_reg[0:`SMB_NSTREAM-1];
  reg [`SMB_DATA_W-1:0] host_block_reg[0:`SMB_NSTREAM-1];
  wire beat_accepted = s_accept[beat_stream_reg];
  wire beat_meta = s_meta[beat_stream_reg];
  wire [5:0] beat_fill_level = s_fill[beat_stream_reg*6+:6];
  wire [5:0] beat_shift = beat_fill_level - s_lo[beat_stream_reg*6+:6];
  wire [`SMB_DATA_W-1:0] rotated;
  wire [`SMB_DATA_W-1:0] merged;
  wire [`SMB_DATA_W-1:0] carry_next = s_complete[beat_stream_reg] ? rotated : merged;

  smb_h2d_rotate u_rotate (
      .beat_data   (beat_data_reg),
      .shift       (beat_shift),
      .carry_data  (beat_meta ? host_block_reg[beat_stream_reg] : carry_reg[beat_stream_reg]),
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
    carry1_stream_reg <= beat_stream_reg;
    carry1_data_reg   <= carry_next;
    carry2_stream_reg <= carry1_stream_reg;
    carry2_data_reg   <= carry1_data_reg;
  end

  always @(posedge clk) begin
    if (beat_valid_reg && beat_accepted) begin
      carry_reg[beat_stream_reg] <= carry_next;
    end
    if (beat_valid_reg && s_meta_accept[beat_stream_reg]) begin
      host_block_reg[beat_stream_reg] <= merged;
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
  reg [`SMB_NSTREAM*`SMB_DATA_W-1:0] host_blocks;
  reg [`SMB_STREAM_W-1:0] load_stream;
  integer b;

  always @(*) begin
    load_stream = 3'd0;
    for (b = 0; b < `SMB_NSTREAM; b = b + 1) begin
      host_blocks[b*`SMB_DATA_W+:`SMB_DATA_W] = host_block_reg[b];
      if (s_meta_load[b]) begin
        load_stream = b[2:0];
      end
    end
  end

  wire [      `SMB_DATA_W-1:0] ram_rd_data;
  wire                         ram_rd_en;
  wire [`SMB_STAGE_ADDR_W-1:0] ram_rd_addr;

  smb_ram_1r1w #(
      .DEPTH (`SMB_STAGE_DEPTH),
      .WIDTH (`SMB_DATA_W),
      .ADDR_W(`SMB_STAGE_ADDR_W)
  ) u_stage (
      .clk    (clk),
      .wr_en  (beat_valid_reg && s_write[beat_stream_reg]),
      .wr_addr({beat_stream_reg, s_entry[beat_stream_reg*6+:6]}),
      .wr_data(merged),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Metadata heads
  reg     [           `SMB_NSTREAM-1:0] meta_head_valid;
  reg     [           `SMB_NSTREAM-1:0] meta_head_failed;
  reg     [           `SMB_NSTREAM-1:0] meta_head_closed;
  reg     [`SMB_NSTREAM*`SMB_TAG_W-1:0] meta_head_tag;
  reg     [         `SMB_NSTREAM*9-1:0] meta_head_rem;
  reg     [         `SMB_NSTREAM*5-1:0] meta_head_block;
  reg     [         `SMB_NSTREAM*2-1:0] meta_head_slot;
  reg     [         `SMB_NSTREAM*6-1:0] meta_head_end;
  reg     [                        4:0] mk;
  integer                               m;

  always @(*) begin
    for (m = 0; m < `SMB_NSTREAM; m = m + 1) begin
      mk = {m[2:0], meta_ptr_reg[m][1:0]};
      meta_head_valid[m] = (meta_ptr_reg[m] != alloc_ptr_reg[m]) && !slot_meta_drained_reg[mk];
      meta_head_failed[m] = slot_failed_reg[mk];
      meta_head_closed[m] = slot_closed_reg[mk];
      meta_head_tag[m*`SMB_TAG_W+:`SMB_TAG_W] = slot_tag_reg[mk];
      meta_head_rem[m*9+:9] = slot_meta_rem_reg[mk];
      meta_head_block[m*5+:5] = slot_meta_block_reg[mk];
      meta_head_slot[m*2+:2] = meta_ptr_reg[m][1:0];
      meta_head_end[m*6+:6] = slot_meta_end_reg[mk];
    end
  end

  wire                    meta_take_valid;
  wire [             4:0] meta_take_slot;
  wire [             2:0] meta_take_stream;
  wire                    meta_take_skip;
  wire [             3:0] meta_take_count;
  wire                    block_valid;
  wire [             4:0] block_slot;
  wire [`SMB_DADDR_W-1:0] block_addr;
  wire [ `SMB_STRB_W-1:0] block_strb;
  wire [ `SMB_DATA_W-1:0] block_data;
  wire                    block_take;
  wire                    block_pull;

  assign meta_take_slot = {meta_take_stream, meta_ptr_reg[meta_take_stream][1:0]};

  smb_h2d_meta u_meta (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (qsc_clear),
      .meta_base     (meta_base),
      .start_valid   (start),
      .start_stream  (in_stream_reg),
      .start_pi      (in_pi && !in_move),
      .start_host    (in_host),
      .start_lba4k   (in_xfer_reg[`SMB_XF_LBA4K]),
      .start_pitype  (in_xfer_reg[`SMB_XF_PITYPE]),
      .start_prchk   (in_xfer_reg[`SMB_XF_PRCHK]),
      .start_reftag  (in_xfer_reg[`SMB_XF_REFTAG]),
      .start_apptag  (in_xfer_reg[`SMB_XF_APPTAG]),
      .start_appmask (in_xfer_reg[`SMB_XF_APPMASK]),
      .write_valid   (beat_valid_reg && s_write[beat_stream_reg]),
      .write_stream  (beat_stream_reg),
      .write_data    (merged),
      .commit        (s_commit),
      .discard       (s_discard),
      .load_valid    (|s_meta_load),
      .load_stream   (load_stream),
      .host_block    (host_blocks),
      .check_fail    (check_fail),
      .check_status  (check_status),
      .tuple_room    (tuple_room),
      .tuple_boundary(tuple_boundary),
      .head_valid    (meta_head_valid),
      .head_failed   (meta_head_failed),
      .head_closed   (meta_head_closed),
      .head_tag      (meta_head_tag),
      .head_rem      (meta_head_rem),
      .head_block    (meta_head_block),
      .head_slot     (meta_head_slot),
      .head_end      (meta_head_end),
      .take_valid    (meta_take_valid),
      .take_stream   (meta_take_stream),
      .take_skip     (meta_take_skip),
      .take_count    (meta_take_count),
      .block_valid   (block_valid),
      .block_slot    (block_slot),
      .block_addr    (block_addr),
      .block_strb    (block_strb),
      .block_data    (block_data),
      .block_take    (block_take),
      .block_pull    (block_pull)
  );

  // Drain heads
  reg     [           `SMB_NSTREAM-1:0] head_valid;
  reg     [           `SMB_NSTREAM-1:0] head_failed;
  reg     [           `SMB_NSTREAM-1:0] head_closed;
  reg     [         `SMB_NSTREAM*7-1:0] head_end;
  reg     [`SMB_NSTREAM*`SMB_TAG_W-1:0] head_tag;
  reg     [        `SMB_NSTREAM*17-1:0] head_off;
  reg     [        `SMB_NSTREAM*12-1:0] head_rem;
  reg     [         `SMB_NSTREAM*6-1:0] head_lo;
  reg     [         `SMB_NSTREAM*6-1:0] head_hi;
  reg     [         `SMB_NSTREAM*2-1:0] head_slot;
  reg     [                        4:0] hk;
  integer                               h;

  always @(*) begin
    for (h = 0; h < `SMB_NSTREAM; h = h + 1) begin
      hk = {h[2:0], drain_ptr_reg[h][1:0]};
      head_valid[h] = (drain_ptr_reg[h] != alloc_ptr_reg[h]) && !slot_drained_reg[hk];
      head_failed[h] = slot_failed_reg[hk];
      head_closed[h] = slot_closed_reg[hk];
      head_end[h*7+:7] = slot_end_reg[hk];
      head_tag[h*`SMB_TAG_W+:`SMB_TAG_W] = slot_tag_reg[hk];
      head_off[h*17+:17] = slot_off_reg[hk];
      head_rem[h*12+:12] = slot_rem_reg[hk];
      head_lo[h*6+:6] = slot_lo_reg[hk];
      head_hi[h*6+:6] = slot_hi_reg[hk];
      head_slot[h*2+:2] = drain_ptr_reg[h][1:0];
    end
  end

  wire       take_valid;
  wire [2:0] take_stream;
  wire       take_skip;
  wire [6:0] take_beats;
  wire       use_valid;
  wire [4:0] use_slot;
  wire       ret_valid;
  wire [4:0] ret_slot;
  wire       ret_err;
  wire       skip_valid;
  wire [4:0] skip_slot;
  wire       drain_idle;

  smb_h2d_drain u_drain (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (qsc_clear),
      .stop          (qsc_stop),
      .data_base     (data_base_reg),
      .head_valid    (head_valid),
      .head_failed   (head_failed),
      .head_closed   (head_closed),
      .head_end      (head_end),
      .head_tag      (head_tag),
      .head_off      (head_off),
      .head_rem      (head_rem),
      .head_lo       (head_lo),
      .head_hi       (head_hi),
      .head_slot     (head_slot),
      .boundary_ptr  (s_boundary_ptr),
      .rd_ptr        (s_rd_ptr),
      .take_valid    (take_valid),
      .take_stream   (take_stream),
      .take_skip     (take_skip),
      .take_beats    (take_beats),
      .use_valid     (use_valid),
      .use_slot      (use_slot),
      .ret_valid     (ret_valid),
      .ret_slot      (ret_slot),
      .ret_err       (ret_err),
      .skip_valid    (skip_valid),
      .skip_slot     (skip_slot),
      .block_valid   (block_valid),
      .block_slot    (block_slot),
      .block_addr    (block_addr),
      .block_strb    (block_strb),
      .block_data    (block_data),
      .block_take    (block_take),
      .block_pull    (block_pull),
      .ram_rd_en     (ram_rd_en),
      .ram_rd_addr   (ram_rd_addr),
      .ram_rd_data   (ram_rd_data),
      .m_dram_awid   (m_dram_awid),
      .m_dram_awaddr (m_dram_awaddr),
      .m_dram_awlen  (m_dram_awlen),
      .m_dram_awsize (m_dram_awsize),
      .m_dram_awburst(m_dram_awburst),
      .m_dram_awvalid(m_dram_awvalid),
      .m_dram_awready(m_dram_awready),
      .m_dram_wdata  (m_dram_wdata),
      .m_dram_wstrb  (m_dram_wstrb),
      .m_dram_wlast  (m_dram_wlast),
      .m_dram_wvalid (m_dram_wvalid),
      .m_dram_wready (m_dram_wready),
      .m_dram_bid    (m_dram_bid),
      .m_dram_bresp  (m_dram_bresp),
      .m_dram_bvalid (m_dram_bvalid),
      .m_dram_bready (m_dram_bready),
      .idle          (drain_idle)
  );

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

  // Deletion sweep, one slot per cycle
  reg [4:0] sweep_reg;
  wire [`SMB_QID_W-1:0] sweep_qid = slot_qid_reg[sweep_reg];
  wire [(1 << `SMB_QID_W)-1:0] deleting_all = {{((1 << `SMB_QID_W) - `SMB_NQ) {1'b0}}, sq_deleting};
  wire sweep_hit = slot_valid_reg[sweep_reg] && !slot_move_reg[sweep_reg] &&
      !slot_failed_reg[sweep_reg] && deleting_all[sweep_qid] &&
      !(finish_busy_reg && (finish_slot_reg == sweep_reg));

  // Stop by tag, compared with every slot at once
  reg [NSLOT-1:0] stop_hit;
  integer p;

  always @(*) begin
    for (p = 0; p < NSLOT; p = p + 1) begin
      stop_hit[p] = stop_valid && slot_valid_reg[p] && !slot_move_reg[p] && !slot_failed_reg[p] &&
          (slot_tag_reg[p] == stop_tag) && !(finish_busy_reg && (finish_slot_reg == p[4:0])) &&
          !(finish_load && (finish_slot == p[4:0]));
    end
  end

  // Slot bookkeeping
  reg [2:0] ev_stream;
  integer e;

  always @(*) begin
    ev_stream = 3'd0;
    for (e = 0; e < `SMB_NSTREAM; e = e + 1) begin
      if (s_ev_valid[e]) begin
        ev_stream = e[2:0];
      end
    end
  end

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
        slot_meta_block_reg[k] <= 5'd0;
      end
      slot_meta_drained_reg <= {NSLOT{1'b0}};
      for (k = 0; k < `SMB_NSTREAM; k = k + 1) begin
        alloc_ptr_reg[k] <= 3'd0;
        drain_ptr_reg[k] <= 3'd0;
        done_ptr_reg[k]  <= 3'd0;
        meta_ptr_reg[k]  <= 3'd0;
      end
      sweep_reg         <= 5'd0;
      crd_use_valid_reg <= 1'b0;
    end else begin
      sweep_reg         <= sweep_reg + 5'd1;
      crd_use_valid_reg <= use_valid && !slot_move_reg[use_slot];

      for (k = 0; k < NSLOT; k = k + 1) begin
        slot_pending_reg[k] <= slot_pending_reg[k] + {4'd0, take_valid && (take_slot == k[4:0])} +
            {4'd0, meta_take_valid && !meta_take_skip && (meta_take_slot == k[4:0])} -
            {4'd0, ret_valid && (ret_slot == k[4:0])} - {4'd0, skip_valid && (skip_slot == k[4:0])};
      end

      // Allocate at the walk handshake
      if (start) begin
        slot_valid_reg[start_slot]        <= 1'b1;
        slot_tag_reg[start_slot]          <= in_xfer_reg[`SMB_XF_TAG];
        slot_qid_reg[start_slot]          <= in_xfer_reg[`SMB_XF_QID];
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
        slot_meta_block_reg[start_slot]   <= 5'd0;
        slot_meta_drained_reg[start_slot] <= !in_tuples || (in_sectors == 9'd0);
        alloc_ptr_reg[in_stream_reg]      <= alloc_ptr_reg[in_stream_reg] + 3'd1;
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
          slot_meta_block_reg[meta_take_slot] <= slot_meta_block_reg[meta_take_slot] + 5'd1;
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
      if (sweep_hit) begin
        slot_failed_reg[sweep_reg] <= 1'b1;
        slot_status_reg[sweep_reg] <= `SMB_ST_ABORT_SQ_DELETE;
      end
      for (k = 0; k < NSLOT; k = k + 1) begin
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

  // Events, a write error waits behind a stream event
  reg                  dram_ev_reg;
  reg  [`SMB_EV_W-1:0] dram_ev_data_reg;
  reg                  ev_valid_reg;
  reg  [`SMB_EV_W-1:0] ev_data_reg;
  wire [          4:0] ev_slot = {ev_stream, alloc_ptr_reg[ev_stream][1:0] - 2'd1};
  wire                 stream_ev = |s_ev_valid;
  wire [          7:0] dram_code = `SMB_EVC_DRAM_WRITE_ERR;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      dram_ev_reg      <= 1'b0;
      dram_ev_data_reg <= {`SMB_EV_W{1'b0}};
      ev_valid_reg     <= 1'b0;
      ev_data_reg      <= {`SMB_EV_W{1'b0}};
    end else begin
      ev_valid_reg <= stream_ev || dram_ev_reg;
      if (stream_ev) begin
        ev_data_reg <= {
          s_ev_info[{ev_stream, 5'd0}+:32],
          6'd0,
          slot_tag_reg[ev_slot],
          slot_qid_reg[ev_slot],
          s_ev_code[{ev_stream, 3'd0}+:8]
        };
      end else begin
        ev_data_reg <= dram_ev_data_reg;
      end
      if (dram_ev_reg && !stream_ev) begin
        dram_ev_reg <= 1'b0;
      end
      if (ret_valid && ret_err && !(dram_ev_reg && stream_ev)) begin
        dram_ev_reg <= 1'b1;
        dram_ev_data_reg <= {
          32'd0, 6'd0, slot_tag_reg[ret_slot], slot_qid_reg[ret_slot], dram_code
        };
      end
    end
  end

  assign ev_valid = ev_valid_reg;
  assign ev_data = ev_data_reg;

  assign idle = (s_busy == {`SMB_NSTREAM{1'b0}}) && !ar_valid_reg && !beat_valid_reg && drain_idle;

  wire unused_ok = &{1'b0, ar_pick_grant, finish_pick_grant, s_wr_ptr, r_resp[0], in_offset[17], in_span[5:0]};

endmodule
