// Copy range list reader

`include "smb_defs.vh"

module smb_copy_list (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Start of a list step
    input wire                     start,
    input wire [    `SMB_XF_W-1:0] start_xfer,
    input wire [`SMB_CP_IDX_W-1:0] start_nr,
    input wire                     start_fmt1,
    input wire [              1:0] start_pitype,
    input wire [   `SMB_PIF_W-1:0] start_pif,
    input wire [   `SMB_STS_W-1:0] start_sts,
    input wire                     start_refchk,
    input wire [             15:0] start_mssrl,
    input wire [   `SMB_MCL_W-1:0] start_mcl,
    input wire [             63:0] start_ns_size,
    input wire [             63:0] start_sdlba,
    input wire                     stop,

    // List walker
    output wire                 walk_valid,
    input  wire                 walk_ready,
    output wire [`SMB_XF_W-1:0] walk_xfer,
    output wire                 pg_room,
    input  wire                 pg_valid,
    output wire                 pg_ready,
    input  wire [`SMB_PG_W-1:0] pg_data,

    // Entry reads
    output wire                    ar_valid,
    input  wire                    ar_ready,
    output wire [  `SMB_MID_W-1:0] ar_id,
    output wire [`SMB_HADDR_W-1:0] ar_addr,
    output wire [  `SMB_LEN_W-1:0] ar_len,
    input  wire                    r_valid,
    input  wire [ `SMB_DATA_W-1:0] r_data,
    input  wire                    r_last,
    input  wire [             1:0] r_resp,
    input  wire                    r_poison,

    // Range RAM writes
    output wire                     rg_wr_en,
    output wire [`SMB_CP_IDX_W-1:0] rg_wr_idx,
    output wire [    `SMB_RG_W-1:0] rg_wr_data,

    // Result
    output wire                     done,
    output wire [`SMB_STATUS_W-1:0] done_status,
    output wire [   `SMB_MCL_W-1:0] done_total,
    output wire                     ev_valid,
    output wire [    `SMB_EV_W-1:0] ev_data,
    output wire                     quiet
);

  localparam LAND_DEPTH = 32;
  localparam LAND_PTR_W = 5;
  localparam LAND_W = `SMB_DATA_W + 13;
  localparam TRACK_W = 44;
  localparam BEAT_W = `SMB_DATA_W + 8;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WALK = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_SETTLE = 3'd3;

  reg [2:0] state_reg;
  reg [`SMB_XF_W-1:0] xfer_reg;
  reg walk_valid_reg;
  reg retried_reg;
  reg stop_seen_reg;
  reg walk_end_reg;
  reg pg_err_reg;
  reg [`SMB_STATUS_W-1:0] pg_status_reg;
  reg rd_err_reg;
  reg [31:0] rd_err_addr_reg;
  reg done_reg;
  reg [`SMB_STATUS_W-1:0] done_status_reg;
  reg ev_valid_reg;
  reg [`SMB_EV_W-1:0] ev_data_reg;
  reg [1:0] settle_reg;

  wire parse_fail;
  wire [`SMB_STATUS_W-1:0] parse_fail_status;
  wire parse_ok;
  wire parse_hit_err;
  wire parse_idle;
  wire pass_start;
  wire flush;
  wire settled;
  wire again;

  // Stop the issue at the first error seen in any order
  wire running = (state_reg == ST_RUN) || (state_reg == ST_SETTLE);
  wire halt = stop || stop_seen_reg || rd_err_reg || pg_err_reg || parse_fail;

  // Request the walk at the start of each pass
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      walk_valid_reg <= 1'b0;
    end else if (walk_valid_reg) begin
      walk_valid_reg <= !walk_ready;
    end else begin
      walk_valid_reg <= pass_start;
    end
  end

  always @(posedge clk) begin
    if (start && (state_reg == ST_IDLE)) begin
      xfer_reg <= start_xfer;
    end
  end

  assign walk_valid = walk_valid_reg;
  assign walk_xfer  = xfer_reg;

  // Queue pages, with room for the one the walker may have under way
  wire                 page_in_ready;
  wire                 page_valid;
  wire                 page_pop;
  wire [`SMB_PG_W-1:0] page;
  wire [          1:0] page_count;

  // Take the room from the count, whose FIFO ready carries the reset input
  assign pg_ready = (page_count != 2'd2) && running && !walk_end_reg;
  assign pg_room  = running && !walk_end_reg && (page_count == 2'd0);

  smb_fifo #(
      .WIDTH(`SMB_PG_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_pages (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (pg_valid && pg_ready),
      .in_ready (page_in_ready),
      .in_data  (pg_data),
      .out_valid(page_valid),
      .out_ready(page_pop),
      .out_data (page),
      .count    (page_count)
  );

  wire        page_taken = pg_valid && pg_ready;

  // Current page, as positions within its 4 KiB host page
  reg         cur_valid_reg;
  reg  [51:0] cur_base_reg;
  reg  [12:0] cur_pos_reg;
  reg  [12:0] cur_end_reg;

  wire        page_bad = page[`SMB_PG_ERR];
  assign page_pop = page_valid && (!cur_valid_reg || halt);

  // Cut a read at the page end or the next 512-byte block
  wire [            12:0] block_end = {cur_pos_reg[12:9] + 4'd1, 9'd0};
  wire [            12:0] read_end = (cur_end_reg < block_end) ? cur_end_reg : block_end;
  wire [            12:0] read_last = read_end - 13'd1;
  wire [             3:0] read_beats = {1'b0, read_last[8:6]} - {1'b0, cur_pos_reg[8:6]} + 4'd1;

  // Reserve landing room for every beat in flight
  reg  [             5:0] reserved_reg;
  wire                    track_in_ready;
  wire                    track_valid;
  wire [     TRACK_W-1:0] track_head;
  wire [             3:0] track_count;
  reg                     ar_valid_reg;
  reg  [`SMB_HADDR_W-1:0] ar_addr_reg;
  reg  [  `SMB_LEN_W-1:0] ar_len_reg;
  wire                    ar_load = !ar_valid_reg || ar_ready;
  wire                    room_ok = ({1'b0, reserved_reg} + {3'd0, read_beats}) <= LAND_DEPTH[6:0];
  wire                    issue = ar_load && cur_valid_reg && !halt && room_ok && track_in_ready;
  wire                    land_rd;
  wire [`SMB_HADDR_W-1:0] issue_addr = {cur_base_reg, cur_pos_reg[11:6], 6'd0};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_valid_reg <= 1'b0;
      ar_valid_reg  <= 1'b0;
      reserved_reg  <= 6'd0;
    end else begin
      if (halt) begin
        cur_valid_reg <= 1'b0;
      end else if (page_pop) begin
        cur_valid_reg <= !page_bad;
      end else if (issue && (read_end == cur_end_reg)) begin
        cur_valid_reg <= 1'b0;
      end
      if (ar_load) begin
        ar_valid_reg <= issue;
      end
      reserved_reg <= reserved_reg + (issue ? {2'd0, read_beats} : 6'd0) - {5'd0, land_rd};
    end
  end

  always @(posedge clk) begin
    if (page_pop) begin
      cur_base_reg <= page[63:12];
      cur_pos_reg  <= {1'b0, page[11:0]};
      cur_end_reg  <= {1'b0, page[11:0]} + page[`SMB_PG_LEN];
    end else if (issue) begin
      cur_pos_reg <= read_end;
    end
    if (issue) begin
      ar_addr_reg <= issue_addr;
      ar_len_reg  <= {5'd0, read_beats[2:0] - 3'd1};
    end
  end

  assign ar_valid = ar_valid_reg;
  assign ar_id    = `SMB_ID_COPY;
  assign ar_addr  = ar_addr_reg;
  assign ar_len   = ar_len_reg;

  // Keep the lanes and the address of each read in flight
  wire track_pop = r_valid && r_last && track_valid;

  smb_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(8),
      .PTR_W(3)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (issue),
      .in_ready (track_in_ready),
      .in_data  ({issue_addr[31:0], cur_pos_reg[5:0], read_last[5:0]}),
      .out_valid(track_valid),
      .out_ready(track_pop),
      .out_data (track_head),
      .count    (track_count)
  );

  // Register each returning beat with its lanes
  reg beat_first_reg;
  reg arrive_valid_reg;
  reg [LAND_W-1:0] arrive_reg;
  wire beat_err = r_poison || r_resp[1];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      beat_first_reg   <= 1'b1;
      arrive_valid_reg <= 1'b0;
    end else begin
      if (r_valid) begin
        beat_first_reg <= r_last;
      end
      arrive_valid_reg <= r_valid && track_valid;
    end
  end

  always @(posedge clk) begin
    if (r_valid) begin
      arrive_reg <= {
        beat_err, beat_first_reg ? track_head[11:6] : 6'd0, r_last ? track_head[5:0] : 6'd63, r_data
      };
    end
  end

  // Note the first failing read of this pass
  always @(posedge clk) begin
    if (!rst_n || clear || pass_start) begin
      rd_err_reg <= 1'b0;
    end else if (r_valid && track_valid && beat_err) begin
      rd_err_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (r_valid && track_valid && beat_err && !rd_err_reg) begin
      rd_err_addr_reg <= track_head[43:12];
    end
  end

  // Land beats in the RAM
  reg [LAND_PTR_W-1:0] land_wr_reg;
  reg [LAND_PTR_W-1:0] land_rd_reg;
  reg [LAND_PTR_W:0] land_count_reg;
  reg land_out_reg;
  wire [LAND_W-1:0] land_word;
  wire compact_in_ready;
  wire [1:0] compact_count;

  assign land_rd = (land_count_reg != {(LAND_PTR_W + 1) {1'b0}}) &&
      (({1'b0, compact_count} + {2'd0, land_out_reg}) < 3'd2);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      land_wr_reg    <= {LAND_PTR_W{1'b0}};
      land_rd_reg    <= {LAND_PTR_W{1'b0}};
      land_count_reg <= {(LAND_PTR_W + 1) {1'b0}};
      land_out_reg   <= 1'b0;
    end else begin
      if (arrive_valid_reg) begin
        land_wr_reg <= land_wr_reg + 1'b1;
      end
      if (land_rd) begin
        land_rd_reg <= land_rd_reg + 1'b1;
      end
      land_count_reg <= land_count_reg + {{LAND_PTR_W{1'b0}}, arrive_valid_reg} -
          {{LAND_PTR_W{1'b0}}, land_rd};
      land_out_reg <= land_rd;
    end
  end

  smb_ram_1r1w #(
      .DEPTH (LAND_DEPTH),
      .WIDTH (LAND_W),
      .ADDR_W(LAND_PTR_W)
  ) u_land (
      .clk    (clk),
      .wr_en  (arrive_valid_reg),
      .wr_addr(land_wr_reg),
      .wr_data(arrive_reg),
      .rd_en  (land_rd),
      .rd_addr(land_rd_reg),
      .rd_data(land_word)
  );

  // Move the kept bytes of a beat to lane 0
  wire [5:0] land_lo = land_word[`SMB_DATA_W+6+:6];
  wire [5:0] land_hi = land_word[`SMB_DATA_W+:6];
  reg [`SMB_DATA_W-1:0] land_kept;
  integer kb;

  always @(*) begin
    for (kb = 0; kb < `SMB_STRB_W; kb = kb + 1) begin
      land_kept[kb*8+:8] = (kb[5:0] <= land_hi) ? land_word[kb*8+:8] : 8'd0;
    end
  end

  wire [`SMB_DATA_W-1:0] land_packed = land_kept >> {land_lo, 3'd0};
  wire [6:0] land_bytes = {1'b0, land_hi} - {1'b0, land_lo} + 7'd1;
  wire beat_valid;
  wire beat_take;
  wire [BEAT_W-1:0] beat;

  smb_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_compact (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (land_out_reg),
      .in_ready (compact_in_ready),
      .in_data  ({land_word[LAND_W-1], land_bytes, land_packed}),
      .out_valid(beat_valid),
      .out_ready(beat_take),
      .out_data (beat),
      .count    (compact_count)
  );

  // Parse and check the entries
  wire decide = (state_reg == ST_SETTLE) && settled && (settle_reg == 2'd0);
  assign pass_start = ((state_reg == ST_IDLE) && start) || (decide && again);
  assign flush = stop || stop_seen_reg || ((state_reg != ST_RUN) && (state_reg != ST_SETTLE));

  smb_copy_parse u_parse (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear || pass_start),
      .flush      (flush),
      .cfg_load   (start && (state_reg == ST_IDLE)),
      .nr         (start_nr),
      .fmt1       (start_fmt1),
      .pif        (start_pif),
      .sts        (start_sts),
      .refchk     (start_refchk),
      .mssrl      (start_mssrl),
      .mcl        (start_mcl),
      .ns_size    (start_ns_size),
      .sdlba      (start_sdlba),
      .beat_valid (beat_valid),
      .beat_ready (beat_take),
      .beat_err   (beat[BEAT_W-1]),
      .beat_bytes (beat[`SMB_DATA_W+:7]),
      .beat_data  (beat[`SMB_DATA_W-1:0]),
      .rg_wr_en   (rg_wr_en),
      .rg_wr_idx  (rg_wr_idx),
      .rg_wr_data (rg_wr_data),
      .fail       (parse_fail),
      .fail_status(parse_fail_status),
      .ok         (parse_ok),
      .hit_err    (parse_hit_err),
      .total      (done_total),
      .idle       (parse_idle)
  );

  // Track walker pages and pointer errors of this pass
  always @(posedge clk) begin
    if (!rst_n || clear || pass_start) begin
      walk_end_reg  <= 1'b0;
      pg_err_reg    <= 1'b0;
      pg_status_reg <= `SMB_ST_SUCCESS;
    end else begin
      if (page_taken && pg_data[`SMB_PG_LAST]) begin
        walk_end_reg <= 1'b1;
      end
      if (page_pop && page_bad && !halt) begin
        pg_err_reg    <= 1'b1;
        pg_status_reg <= page[`SMB_PG_STATUS];
      end
    end
  end

  // Wait until the walk, the reads and the parser are drained
  wire io_quiet = walk_end_reg && !page_valid && !cur_valid_reg && !ar_valid_reg && !track_valid;
  wire land_quiet = (land_count_reg == {(LAND_PTR_W + 1) {1'b0}}) && !land_out_reg && !beat_valid &&
      !arrive_valid_reg;
  assign settled = io_quiet && land_quiet && parse_idle;
  // The walker retries its own list lines, so only an entry read restarts the list
  wire data_fault = parse_hit_err;
  wire [`SMB_STATUS_W-1:0] end_status = stop_seen_reg ?
      (parse_fail ? parse_fail_status : `SMB_ST_SUCCESS) :
      parse_fail ? parse_fail_status :
      data_fault ? `SMB_ST_DATA_XFER_ERROR :
      pg_err_reg ? pg_status_reg :
      parse_ok ? `SMB_ST_SUCCESS : `SMB_ST_INTERNAL_ERROR;
  assign again = !stop_seen_reg && !parse_fail && data_fault && !retried_reg;

  // Step the list
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg       <= ST_IDLE;
      retried_reg     <= 1'b0;
      stop_seen_reg   <= 1'b0;
      done_reg        <= 1'b0;
      done_status_reg <= `SMB_ST_SUCCESS;
      ev_valid_reg    <= 1'b0;
      settle_reg      <= 2'd0;
    end else begin
      done_reg     <= 1'b0;
      ev_valid_reg <= 1'b0;
      if (stop && (state_reg != ST_IDLE)) begin
        stop_seen_reg <= 1'b1;
      end
      if (settle_reg != 2'd0) begin
        settle_reg <= settle_reg - 2'd1;
      end
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            retried_reg   <= 1'b0;
            stop_seen_reg <= stop;
            settle_reg    <= 2'd0;
            state_reg     <= ST_WALK;
          end
        end
        ST_WALK: begin
          if (walk_valid_reg && walk_ready) begin
            state_reg <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (settled) begin
            settle_reg <= 2'd2;
            state_reg  <= ST_SETTLE;
          end
        end
        ST_SETTLE: begin
          if (!settled) begin
            state_reg <= ST_RUN;
          end else if (settle_reg == 2'd0) begin
            ev_valid_reg <= data_fault && !stop_seen_reg && !parse_fail;
            if (again) begin
              retried_reg <= 1'b1;
              state_reg   <= ST_WALK;
            end else begin
              done_reg        <= 1'b1;
              done_status_reg <= end_status;
              state_reg       <= ST_IDLE;
            end
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Log a failed pass with the address of its failing read
  always @(posedge clk) begin
    if (decide) begin
      ev_data_reg <= {
        parse_hit_err ? rd_err_addr_reg : 32'd0,
        6'd0,
        xfer_reg[`SMB_XF_TAG],
        xfer_reg[`SMB_XF_QID],
        retried_reg ? `SMB_EVC_COPY_LIST_FAIL : `SMB_EVC_COPY_LIST_RETRY
      };
    end
  end

  assign done        = done_reg;
  assign done_status = done_status_reg;
  assign ev_valid    = ev_valid_reg;
  assign ev_data     = ev_data_reg;
  assign quiet       = !walk_valid_reg && !ar_valid_reg && !track_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // The walker sends no metadata or bucket page and its offsets are not needed, the compact FIFO
  // always has room by the read count, and the reference check comes in as one bit
  wire unused_bits = &{
    1'b0, page_in_ready, r_resp[0], page[`SMB_PG_META], page[`SMB_PG_BUCKET], page[`SMB_PG_OFFSET], page[`SMB_PG_LAST], read_last[12:9], compact_in_ready,
    track_count, start_pitype
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
