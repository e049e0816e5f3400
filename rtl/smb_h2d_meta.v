// Host-to-device protection information

`include "smb_defs.vh"

module smb_h2d_meta (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire [`SMB_DADDR_W-1:0] meta_base,

    // Stream setup at command start
    input wire                     start_valid,
    input wire [`SMB_STREAM_W-1:0] start_stream,
    input wire                     start_pi,
    input wire                     start_host,
    input wire                     start_lba4k,
    input wire [              1:0] start_pitype,
    input wire [              2:0] start_prchk,
    input wire                     start_tuple16,
    input wire [   `SMB_PIF_W-1:0] start_pif,
    input wire [   `SMB_STS_W-1:0] start_sts,
    input wire                     start_stc,
    input wire [   `SMB_SRT_W-1:0] start_srt,
    input wire [             15:0] start_apptag,
    input wire [             15:0] start_appmask,

    // Staging writes and boundary moves
    input wire                     write_valid,
    input wire [`SMB_STREAM_W-1:0] write_stream,
    input wire [  `SMB_DATA_W-1:0] write_data,
    input wire [ `SMB_NSTREAM-1:0] commit,
    input wire [ `SMB_NSTREAM-1:0] commit_sector,
    input wire [ `SMB_NSTREAM-1:0] discard,

    // Host metadata blocks, one per stream, and the beat that completes one
    input wire                                  load_valid,
    input wire [             `SMB_STREAM_W-1:0] load_stream,
    input wire [`SMB_NSTREAM*2*`SMB_DATA_W-1:0] host_block,

    // Check result of each stream's staging write two cycles back
    output wire [ `SMB_NSTREAM-1:0] check_fail,
    output wire [`SMB_STATUS_W-1:0] check_status,

    output wire [  `SMB_NSTREAM-1:0] tuple_room,
    output wire [`SMB_NSTREAM*6-1:0] tuple_boundary,

    // Command at the metadata head of each stream
    input wire [           `SMB_NSTREAM-1:0] head_valid,
    input wire [           `SMB_NSTREAM-1:0] head_failed,
    input wire [           `SMB_NSTREAM-1:0] head_closed,
    input wire [`SMB_NSTREAM*`SMB_TAG_W-1:0] head_tag,
    input wire [         `SMB_NSTREAM*9-1:0] head_rem,
    input wire [         `SMB_NSTREAM*6-1:0] head_block,
    input wire [           `SMB_NSTREAM-1:0] head_tuple16,
    input wire [         `SMB_NSTREAM*2-1:0] head_slot,
    input wire [         `SMB_NSTREAM*6-1:0] head_end,
    input wire [         `SMB_NSTREAM*4-1:0] slot_failed,

    output wire                     take_valid,
    output wire [`SMB_STREAM_W-1:0] take_stream,
    output wire                     take_skip,
    output wire [              3:0] take_count,

    // Assembled block for the drain
    output wire                    block_valid,
    output wire [             4:0] block_slot,
    output wire [`SMB_DADDR_W-1:0] block_addr,
    output wire [ `SMB_STRB_W-1:0] block_strb,
    output wire [ `SMB_DATA_W-1:0] block_data,
    input  wire                    block_take,
    input  wire                    block_pull,
    output wire                    drop_valid,
    output wire [             4:0] drop_slot
);

  // Take the staging write a cycle late so the guard has a whole cycle. Start, commit
  // and discard are delayed with it, which keeps their order.
  reg                     start_valid_reg;
  reg [`SMB_STREAM_W-1:0] start_stream_reg;
  reg                     start_pi_reg;
  reg                     start_host_reg;
  reg                     start_lba4k_reg;
  reg [              1:0] start_pitype_reg;
  reg [              2:0] start_prchk_reg;
  reg                     start_tuple16_reg;
  reg [   `SMB_PIF_W-1:0] start_pif_reg;
  reg [   `SMB_STS_W-1:0] start_sts_reg;
  reg                     start_stc_reg;
  reg [   `SMB_SRT_W-1:0] start_srt_reg;
  reg [             15:0] start_apptag_reg;
  reg [             15:0] start_appmask_reg;
  reg                     write_valid_reg;
  reg [`SMB_STREAM_W-1:0] write_stream_reg;
  reg [  `SMB_DATA_W-1:0] write_data_reg;
  reg [ `SMB_NSTREAM-1:0] commit_reg;
  reg [ `SMB_NSTREAM-1:0] commit_sector_reg;
  reg [ `SMB_NSTREAM-1:0] discard_reg;
  reg                     load_valid_reg;
  reg [`SMB_STREAM_W-1:0] load_stream_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      start_valid_reg   <= 1'b0;
      write_valid_reg   <= 1'b0;
      commit_reg        <= {`SMB_NSTREAM{1'b0}};
      commit_sector_reg <= {`SMB_NSTREAM{1'b0}};
      discard_reg       <= {`SMB_NSTREAM{1'b0}};
      load_valid_reg    <= 1'b0;
    end else begin
      start_valid_reg   <= start_valid;
      write_valid_reg   <= write_valid;
      commit_reg        <= commit;
      commit_sector_reg <= commit_sector;
      discard_reg       <= discard;
      load_valid_reg    <= load_valid;
    end
  end

  always @(posedge clk) begin
    start_stream_reg  <= start_stream;
    start_pi_reg      <= start_pi;
    start_host_reg    <= start_host;
    start_lba4k_reg   <= start_lba4k;
    start_pitype_reg  <= start_pitype;
    start_prchk_reg   <= start_prchk;
    start_tuple16_reg <= start_tuple16;
    start_pif_reg     <= start_pif;
    start_sts_reg     <= start_sts;
    start_stc_reg     <= start_stc;
    start_srt_reg     <= start_srt;
    start_apptag_reg  <= start_apptag;
    start_appmask_reg <= start_appmask;
    write_stream_reg  <= write_stream;
    load_stream_reg   <= load_stream;
    if (write_valid) begin
      write_data_reg <= write_data;
    end
  end

  localparam BLOCK_IDLE = 2'd0;
  localparam BLOCK_READ = 2'd1;
  localparam BLOCK_FULL = 2'd2;
  localparam BLOCK_SENT = 2'd3;

  // Stream protection state
  reg [`SMB_NSTREAM-1:0] pi_en_reg;
  reg [`SMB_NSTREAM-1:0] host_reg;
  reg [`SMB_NSTREAM-1:0] lba4k_reg;
  reg [`SMB_NSTREAM-1:0] tuple16_reg;
  reg [`SMB_NSTREAM-1:0] stc_reg;
  reg [1:0] pitype_reg[0:`SMB_NSTREAM-1];
  reg [2:0] prchk_reg[0:`SMB_NSTREAM-1];
  reg [`SMB_PIF_W-1:0] pif_reg[0:`SMB_NSTREAM-1];
  reg [`SMB_STS_W-1:0] sts_reg[0:`SMB_NSTREAM-1];
  reg [`SMB_SRT_W-1:0] srt_reg[0:`SMB_NSTREAM-1];
  reg [`SMB_SRT_W-1:0] srt_checkpoint_reg[0:`SMB_NSTREAM-1];
  reg [15:0] apptag_reg[0:`SMB_NSTREAM-1];
  reg [15:0] appmask_reg[0:`SMB_NSTREAM-1];
  reg [2:0] host_index_reg[0:`SMB_NSTREAM-1];
  reg [10:0] entry_reg[0:`SMB_NSTREAM-1];
  reg [10:0] entry_checkpoint_reg[0:`SMB_NSTREAM-1];
  reg [`SMB_GUARD_W-1:0] guard_reg[0:`SMB_NSTREAM-1];
  reg [`SMB_GUARD_W-1:0] guard_checkpoint_reg[0:`SMB_NSTREAM-1];
  reg [5:0] tuple_wr_reg[0:`SMB_NSTREAM-1];
  reg [5:0] tuple_boundary_reg[0:`SMB_NSTREAM-1];
  reg [5:0] tuple_rd_reg[0:`SMB_NSTREAM-1];

  // State at the last sector end not yet under the checkpoint
  reg [`SMB_NSTREAM-1:0] mark_new_reg;
  reg [10:0] mark_entry_reg[0:`SMB_NSTREAM-1];
  reg [`SMB_SRT_W-1:0] mark_srt_reg[0:`SMB_NSTREAM-1];
  reg [5:0] mark_tuple_reg[0:`SMB_NSTREAM-1];

  // State after each staging write, kept until the stream commits or drops that beat
  reg [`SMB_STREAM_W-1:0] snap1_stream_reg;
  reg snap1_close_reg;
  reg snap2_close_reg;
  reg [10:0] snap1_entry_reg;
  reg [`SMB_SRT_W-1:0] snap1_srt_reg;
  reg [10:0] snap2_entry_reg;
  reg [`SMB_SRT_W-1:0] snap2_srt_reg;
  reg [`SMB_GUARD_W-1:0] snap2_guard_reg;
  reg [5:0] snap2_tuple_reg;
  reg [`SMB_STREAM_W-1:0] snap2_stream_reg;

  // Guard engine input
  wire [2:0] stream_in = write_stream_reg;
  wire pi_write = write_valid_reg && pi_en_reg[stream_in];
  wire [5:0] sector_mask = lba4k_reg[stream_in] ? 6'd63 : 6'd7;
  wire [5:0] entry_in_sector = entry_reg[stream_in][5:0] & sector_mask;
  wire sector_end = entry_in_sector == sector_mask;

  // Step the expected field at each sector end, except for type 3
  wire [`SMB_SRT_W-1:0] srt_in = srt_reg[stream_in];
  wire [`SMB_SRT_W-1:0] srt_step;
  wire [`SMB_SRT_W-1:0] ref_mask;
  wire [`SMB_SRT_W-1:0] st_mask;
  wire srt_advance = pi_write && sector_end && (pitype_reg[stream_in] != 2'd3);
  wire [`SMB_SRT_W-1:0] srt_after = srt_advance ? srt_step : srt_in;

  smb_pi_field u_field (
      .pif     (pif_reg[stream_in]),
      .sts     (sts_reg[stream_in]),
      .srt     (srt_in),
      .ref_mask(ref_mask),
      .st_mask (st_mask),
      .srt_next(srt_step)
  );

  wire pi_out_valid;
  wire pi_out_last;
  wire [`SMB_GUARD_W-1:0] pi_out_guard;
  wire [`SMB_TUPLE_W-1:0] pi_out_tuple;
  wire [7:0] pi_out_user;
  wire [`SMB_DATA_W-1:0] pi_out_data;
  wire pi_guard_err;
  wire pi_app_err;
  wire pi_ref_err;
  wire pi_st_err;
  wire [2:0] stream_out = pi_out_user[2:0];

  // Forward the guard of a beat still in the engine
  wire [`SMB_GUARD_W-1:0] guard_in = (pi_out_valid && (stream_out == stream_in)) ? pi_out_guard :
      guard_reg[stream_in];

  // Host entry of the sector, from the stream's 128-byte block
  wire [2*`SMB_DATA_W-1:0] host_pair = host_block[{stream_in, 10'd0}+:2*`SMB_DATA_W];
  wire [2:0] host_index = host_index_reg[stream_in];
  wire [`SMB_TUPLE_W-1:0] host_tuple = tuple16_reg[stream_in] ?
      host_pair[{host_index, 7'd0}+:`SMB_TUPLE_W] : {64'd0, host_pair[{1'b0, host_index, 6'd0}+:64]};

  smb_pi #(
      .USER_W    (8),
      .WRITE_SIDE(1)
  ) u_pi (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (pi_write),
      .in_data      (write_data_reg),
      .in_first     (entry_in_sector == 6'd0),
      .in_last      (sector_end),
      .in_guard     (guard_in),
      .in_check     (host_reg[stream_in]),
      .in_tuple     (host_tuple),
      .in_srt       (srt_in),
      .in_apptag    (apptag_reg[stream_in]),
      .in_appmask   (appmask_reg[stream_in]),
      .in_pitype    (pitype_reg[stream_in]),
      .in_pif       (pif_reg[stream_in]),
      .in_sts       (sts_reg[stream_in]),
      .in_prchk     (prchk_reg[stream_in]),
      .in_stc       (stc_reg[stream_in]),
      .in_user      ({5'd0, stream_in}),
      .out_valid    (pi_out_valid),
      .out_data     (pi_out_data),
      .out_last     (pi_out_last),
      .out_guard    (pi_out_guard),
      .out_tuple    (pi_out_tuple),
      .out_guard_err(pi_guard_err),
      .out_app_err  (pi_app_err),
      .out_ref_err  (pi_ref_err),
      .out_st_err   (pi_st_err),
      .out_user     (pi_out_user)
  );

  // Failed checks, guard first and storage tag last
  wire check_any = pi_out_valid && (pi_guard_err || pi_app_err || pi_ref_err || pi_st_err);
  genvar f;
  generate
    for (f = 0; f < `SMB_NSTREAM; f = f + 1) begin : g_fail
      assign check_fail[f] = check_any && (stream_out == f);
    end
  endgenerate
  assign check_status = pi_guard_err ? `SMB_ST_GUARD_ERROR :
      pi_app_err ? `SMB_ST_APPTAG_ERROR : pi_ref_err ? `SMB_ST_REFTAG_ERROR : `SMB_ST_STORTAG_ERROR;

  // Tuples of finished sectors, 32 per stream
  wire                    tuple_write = pi_out_valid && pi_out_last;
  wire                    ram_rd_en;
  wire [             7:0] ram_rd_addr;
  wire [`SMB_TUPLE_W-1:0] ram_rd_data;

  smb_ram_1r1w #(
      .DEPTH (256),
      .WIDTH (`SMB_TUPLE_W),
      .ADDR_W(8)
  ) u_tuples (
      .clk    (clk),
      .wr_en  (tuple_write),
      .wr_addr({stream_out, tuple_wr_reg[stream_out][4:0]}),
      .wr_data(pi_out_tuple),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Block assembly
  reg     [             1:0] block_state_reg;
  reg     [             2:0] block_stream_reg;
  reg     [             4:0] block_slot_reg;
  reg                        block_tuple16_reg;
  reg     [             3:0] block_count_reg;
  reg     [             3:0] block_read_reg;
  reg     [             3:0] block_fill_reg;
  reg                        block_pending_reg;
  reg     [`SMB_DADDR_W-1:0] block_addr_reg;
  reg     [ `SMB_DATA_W-1:0] block_data_reg;

  reg     [`SMB_NSTREAM-1:0] meta_req;
  reg     [             3:0] need              [0:`SMB_NSTREAM-1];
  reg     [             5:0] avail;
  reg     [ `SMB_TAG_W+11:0] slot_addr         [0:`SMB_NSTREAM-1];
  integer                    s;

  always @(*) begin
    for (s = 0; s < `SMB_NSTREAM; s = s + 1) begin
      avail = tuple_boundary_reg[s] - tuple_rd_reg[s];
      if (head_tuple16[s]) begin
        need[s] = (head_rem[s*9+:9] < 9'd4) ? head_rem[s*9+:4] : 4'd4;
      end else begin
        need[s] = (head_rem[s*9+:9] < 9'd8) ? head_rem[s*9+:4] : 4'd8;
      end
      slot_addr[s] = {head_tag[s*`SMB_TAG_W+:`SMB_TAG_W], head_block[s*6+:6], 6'd0};
      meta_req[s] = head_valid[s] && (head_failed[s] ? head_closed[s] : ({2'd0, need[s]} <= avail));
    end
  end

  wire                    pick_valid;
  wire [`SMB_NSTREAM-1:0] pick_grant;
  wire [             2:0] pick_idx;
  wire                    block_idle = (block_state_reg == BLOCK_IDLE);

  smb_rr_pick #(
      .N    (`SMB_NSTREAM),
      .IDX_W(3)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (block_idle ? meta_req : {`SMB_NSTREAM{1'b0}}),
      .advance    (1'b1),
      .grant_valid(pick_valid),
      .grant      (pick_grant),
      .grant_idx  (pick_idx)
  );

  wire pick_skip = head_failed[pick_idx];

  assign take_valid  = pick_valid;
  assign take_stream = pick_idx;
  assign take_skip   = pick_skip;
  assign take_count  = need[pick_idx];

  assign ram_rd_en   = (block_state_reg == BLOCK_READ) && (block_read_reg != block_count_reg);
  assign ram_rd_addr = {block_stream_reg, tuple_rd_reg[block_stream_reg][4:0]};

  // Byte enables for the entries present, in quadwords
  reg     [`SMB_STRB_W-1:0] strb;
  reg     [            3:0] lane_entry;
  integer                   lane;
  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      lane_entry = block_tuple16_reg ? {2'd0, lane[2:1]} : {1'b0, lane[2:0]};
      strb[lane*8+:8] = (lane_entry < block_count_reg) ? 8'hff : 8'h00;
    end
  end

  // Drop a full block whose command has failed before the drain took it. The slot's
  // failed bit is the one that stops the data bursts, so both stop in the same cycle.
  wire block_full = (block_state_reg == BLOCK_FULL);
  wire block_stopped = slot_failed[block_slot_reg];
  assign block_valid = block_full && !block_stopped;
  assign drop_valid  = block_full && block_stopped;
  assign drop_slot   = block_slot_reg;
  assign block_slot  = block_slot_reg;
  assign block_addr  = block_addr_reg;
  assign block_strb  = strb;
  assign block_data  = block_data_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      block_state_reg   <= BLOCK_IDLE;
      block_stream_reg  <= 3'd0;
      block_slot_reg    <= 5'd0;
      block_tuple16_reg <= 1'b0;
      block_count_reg   <= 4'd0;
      block_read_reg    <= 4'd0;
      block_fill_reg    <= 4'd0;
      block_pending_reg <= 1'b0;
      block_addr_reg    <= {`SMB_DADDR_W{1'b0}};
    end else begin
      block_pending_reg <= ram_rd_en;
      case (block_state_reg)
        BLOCK_IDLE: begin
          if (pick_valid && !pick_skip) begin
            block_state_reg <= BLOCK_READ;
            block_stream_reg <= pick_idx;
            block_slot_reg <= {pick_idx, head_slot[pick_idx*2+:2]};
            block_tuple16_reg <= head_tuple16[pick_idx];
            block_count_reg <= need[pick_idx];
            block_read_reg <= 4'd0;
            block_fill_reg <= 4'd0;
            block_addr_reg <= meta_base + {{(`SMB_DADDR_W - `SMB_TAG_W - 12) {1'b0}}, slot_addr[pick_idx]};
          end
        end
        BLOCK_READ: begin
          if (ram_rd_en) begin
            block_read_reg <= block_read_reg + 4'd1;
          end
          if (block_pending_reg) begin
            block_fill_reg <= block_fill_reg + 4'd1;
            if (block_fill_reg + 4'd1 == block_count_reg) begin
              block_state_reg <= BLOCK_FULL;
            end
          end
        end
        BLOCK_FULL: begin
          if (block_take) begin
            block_state_reg <= BLOCK_SENT;
          end else if (block_stopped) begin
            block_state_reg <= BLOCK_IDLE;
          end
        end
        default: begin
          if (block_pull) begin
            block_state_reg <= BLOCK_IDLE;
          end
        end
      endcase
    end
  end

  // Place each entry in its lanes, not reset
  always @(posedge clk) begin
    if ((block_state_reg == BLOCK_READ) && block_pending_reg) begin
      if (block_tuple16_reg) begin
        block_data_reg[{block_fill_reg[1:0], 7'd0}+:`SMB_TUPLE_W] <= ram_rd_data;
      end else begin
        block_data_reg[{block_fill_reg[2:0], 6'd0}+:64] <= ram_rd_data[63:0];
      end
    end
  end

  // Values of this cycle, with the engine output folded in
  reg     [            10:0] entry_next  [0:`SMB_NSTREAM-1];
  reg     [`SMB_GUARD_W-1:0] guard_now   [0:`SMB_NSTREAM-1];
  reg     [             5:0] tuple_wr_now[0:`SMB_NSTREAM-1];
  integer                    n;

  always @(*) begin
    for (n = 0; n < `SMB_NSTREAM; n = n + 1) begin
      entry_next[n] = entry_reg[n] + {10'd0, pi_write && (stream_in == n[2:0])};
      guard_now[n] = (pi_out_valid && (stream_out == n[2:0])) ? pi_out_guard : guard_reg[n];
      tuple_wr_now[n] = tuple_wr_reg[n] + {5'd0, tuple_write && (stream_out == n[2:0])};
    end
  end

  // Checkpoint after this cycle's commit
  // A sector commit takes the state at the last sector end up to the committed beat,
  // and keeps the checkpoint when no sector has ended since.
  reg     [            10:0] entry_cp_now[0:`SMB_NSTREAM-1];
  reg     [  `SMB_SRT_W-1:0] srt_cp_now  [0:`SMB_NSTREAM-1];
  reg     [`SMB_GUARD_W-1:0] guard_cp_now[0:`SMB_NSTREAM-1];
  reg     [             5:0] tuple_cp_now[0:`SMB_NSTREAM-1];
  reg                        snap2_here;
  integer                    c;

  always @(*) begin
    for (c = 0; c < `SMB_NSTREAM; c = c + 1) begin
      snap2_here = (snap2_stream_reg == c[2:0]);
      entry_cp_now[c] = entry_checkpoint_reg[c];
      srt_cp_now[c] = srt_checkpoint_reg[c];
      guard_cp_now[c] = guard_checkpoint_reg[c];
      tuple_cp_now[c] = tuple_boundary_reg[c];
      if (commit_reg[c] && (!commit_sector_reg[c] || (snap2_here && snap2_close_reg))) begin
        entry_cp_now[c] = snap2_entry_reg;
        srt_cp_now[c]   = snap2_srt_reg;
        guard_cp_now[c] = snap2_guard_reg;
        tuple_cp_now[c] = snap2_tuple_reg;
      end else if (commit_reg[c] && mark_new_reg[c]) begin
        entry_cp_now[c] = mark_entry_reg[c];
        srt_cp_now[c]   = mark_srt_reg[c];
        tuple_cp_now[c] = mark_tuple_reg[c];
      end
    end
  end

  // Per-stream counters, guards and checkpoints
  integer k;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pi_en_reg        <= {`SMB_NSTREAM{1'b0}};
      host_reg         <= {`SMB_NSTREAM{1'b0}};
      lba4k_reg        <= {`SMB_NSTREAM{1'b0}};
      tuple16_reg      <= {`SMB_NSTREAM{1'b0}};
      stc_reg          <= {`SMB_NSTREAM{1'b0}};
      snap1_stream_reg <= 3'd0;
      snap1_close_reg  <= 1'b0;
      snap2_close_reg  <= 1'b0;
      mark_new_reg     <= {`SMB_NSTREAM{1'b0}};
      snap1_entry_reg  <= 11'd0;
      snap1_srt_reg    <= {`SMB_SRT_W{1'b0}};
      snap2_stream_reg <= 3'd0;
      snap2_entry_reg  <= 11'd0;
      snap2_srt_reg    <= {`SMB_SRT_W{1'b0}};
      snap2_guard_reg  <= {`SMB_GUARD_W{1'b0}};
      snap2_tuple_reg  <= 6'd0;
      for (k = 0; k < `SMB_NSTREAM; k = k + 1) begin
        pitype_reg[k]           <= 2'd0;
        prchk_reg[k]            <= 3'd0;
        pif_reg[k]              <= `SMB_PIF_16;
        sts_reg[k]              <= {`SMB_STS_W{1'b0}};
        srt_reg[k]              <= {`SMB_SRT_W{1'b0}};
        srt_checkpoint_reg[k]   <= {`SMB_SRT_W{1'b0}};
        apptag_reg[k]           <= 16'd0;
        appmask_reg[k]          <= 16'd0;
        host_index_reg[k]       <= 3'd0;
        entry_reg[k]            <= 11'd0;
        entry_checkpoint_reg[k] <= 11'd0;
        guard_reg[k]            <= {`SMB_GUARD_W{1'b0}};
        guard_checkpoint_reg[k] <= {`SMB_GUARD_W{1'b0}};
        tuple_wr_reg[k]         <= 6'd0;
        tuple_boundary_reg[k]   <= 6'd0;
        tuple_rd_reg[k]         <= 6'd0;
        mark_entry_reg[k]       <= 11'd0;
        mark_srt_reg[k]         <= {`SMB_SRT_W{1'b0}};
        mark_tuple_reg[k]       <= 6'd0;
      end
    end else begin
      // Snapshot the written stream as its guard and tuple settle. A commit of the stream
      // comes two cycles after its staging write, with the snapshot of that write.
      snap1_stream_reg <= stream_in;
      snap1_close_reg  <= pi_write && sector_end;
      snap2_close_reg  <= snap1_close_reg && !discard_reg[snap1_stream_reg];
      snap1_entry_reg  <= entry_next[stream_in];
      snap1_srt_reg    <= srt_after;
      snap2_stream_reg <= snap1_stream_reg;
      snap2_entry_reg  <= snap1_entry_reg;
      snap2_srt_reg    <= snap1_srt_reg;
      snap2_guard_reg  <= guard_now[snap1_stream_reg];
      snap2_tuple_reg  <= tuple_wr_now[snap1_stream_reg];

      for (k = 0; k < `SMB_NSTREAM; k = k + 1) begin
        entry_reg[k] <= entry_next[k];
        guard_reg[k] <= guard_now[k];
        tuple_wr_reg[k] <= tuple_wr_now[k];

        // Move the checkpoint with the boundary
        if (srt_advance && (stream_in == k[2:0])) begin
          srt_reg[k] <= srt_step;
        end
        entry_checkpoint_reg[k] <= entry_cp_now[k];
        srt_checkpoint_reg[k]   <= srt_cp_now[k];
        guard_checkpoint_reg[k] <= guard_cp_now[k];
        tuple_boundary_reg[k]   <= tuple_cp_now[k];

        // Mark each checked sector end until a commit covers it
        if (snap2_close_reg && (snap2_stream_reg == k[2:0])) begin
          mark_new_reg[k]   <= 1'b1;
          mark_entry_reg[k] <= snap2_entry_reg;
          mark_srt_reg[k]   <= snap2_srt_reg;
          mark_tuple_reg[k] <= snap2_tuple_reg;
        end
        if (commit_reg[k]) begin
          mark_new_reg[k] <= 1'b0;
        end

        // Restore on rollback or stop
        if (discard_reg[k]) begin
          entry_reg[k]    <= entry_cp_now[k];
          srt_reg[k]      <= srt_cp_now[k];
          guard_reg[k]    <= guard_cp_now[k];
          tuple_wr_reg[k] <= tuple_cp_now[k];
          mark_new_reg[k] <= 1'b0;
        end

        // Count host tuples of the block, from its first entry once it is loaded
        if (pi_write && sector_end && (stream_in == k[2:0])) begin
          host_index_reg[k] <= host_index_reg[k] + 3'd1;
        end
        if (load_valid_reg && (load_stream_reg == k[2:0])) begin
          host_index_reg[k] <= 3'd0;
        end

        // Read tuples into a block, or skip those of a failed command
        if (ram_rd_en && (block_stream_reg == k[2:0])) begin
          tuple_rd_reg[k] <= tuple_rd_reg[k] + 6'd1;
        end
        if (pick_valid && pick_skip && (pick_idx == k[2:0])) begin
          tuple_rd_reg[k] <= head_end[k*6+:6];
        end

        // Start a command
        if (start_valid_reg && (start_stream_reg == k[2:0])) begin
          pi_en_reg[k]            <= start_pi_reg || start_host_reg;
          host_reg[k]             <= start_host_reg;
          lba4k_reg[k]            <= start_lba4k_reg;
          tuple16_reg[k]          <= start_tuple16_reg;
          stc_reg[k]              <= start_stc_reg;
          pitype_reg[k]           <= start_pitype_reg;
          prchk_reg[k]            <= start_prchk_reg;
          pif_reg[k]              <= start_pif_reg;
          sts_reg[k]              <= start_sts_reg;
          srt_reg[k]              <= start_srt_reg;
          srt_checkpoint_reg[k]   <= start_srt_reg;
          apptag_reg[k]           <= start_apptag_reg;
          appmask_reg[k]          <= start_appmask_reg;
          entry_reg[k]            <= 11'd0;
          entry_checkpoint_reg[k] <= 11'd0;
          tuple_wr_reg[k]         <= tuple_boundary_reg[k];
          mark_new_reg[k]         <= 1'b0;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < `SMB_NSTREAM; g = g + 1) begin : g_room
      // New reads wait above 16 held tuples. Staging bounds the uncommitted ones to 9,
      // so a whole block is committed before the 32 entries can fill.
      wire [5:0] held = tuple_wr_reg[g] - tuple_rd_reg[g];
      assign tuple_room[g] = (held <= 6'd16);
      assign tuple_boundary[g*6+:6] = tuple_boundary_reg[g];
    end
  endgenerate

  wire unused_ok = &{1'b0, pi_out_data, pi_out_user[7:3], pick_grant, snap2_stream_reg, ref_mask, st_mask};

endmodule
