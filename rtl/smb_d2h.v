// Device-to-host transfers

`include "smb_defs.vh"

module smb_d2h (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire [`SMB_DADDR_W-1:0] data_base,
    input wire [`SMB_DADDR_W-1:0] meta_base,
    input wire                    urgent_active,
    input wire [     `SMB_NQ-1:0] sq_deleting,

    // Abort and timeout stops
    input wire                     stop_valid,
    input wire [   `SMB_TAG_W-1:0] stop_tag,
    input wire [`SMB_STATUS_W-1:0] stop_status,

    // Read commands and firmware moves
    input  wire                 d2hq_valid,
    output wire                 d2hq_ready,
    input  wire [`SMB_XF_W-1:0] d2hq_xfer,

    // Walkers
    output wire                  walk_valid,
    input  wire [ `SMB_NCTX-1:0] walk_ready,
    output wire [`SMB_CTX_W-1:0] walk_ctx,
    output wire [ `SMB_XF_W-1:0] walk_xfer,
    output wire [ `SMB_NCTX-1:0] pg_room,
    input  wire                  pg_valid,
    output wire [ `SMB_NCTX-1:0] pg_ready,
    input  wire [`SMB_CTX_W-1:0] pg_ctx,
    input  wire [ `SMB_PG_W-1:0] pg_data,

    // Buffer DRAM reads
    output wire [  `SMB_DID_W-1:0] m_dram_arid,
    output wire [`SMB_DADDR_W-1:0] m_dram_araddr,
    output wire [  `SMB_LEN_W-1:0] m_dram_arlen,
    output wire [             2:0] m_dram_arsize,
    output wire [             1:0] m_dram_arburst,
    output wire                    m_dram_arvalid,
    input  wire                    m_dram_arready,
    input  wire [  `SMB_DID_W-1:0] m_dram_rid,
    input  wire [ `SMB_DATA_W-1:0] m_dram_rdata,
    input  wire [             1:0] m_dram_rresp,
    input  wire                    m_dram_rlast,
    input  wire                    m_dram_rvalid,
    output wire                    m_dram_rready,

    // Host writes
    output wire                    aw_valid,
    input  wire                    aw_ready,
    output wire [  `SMB_MID_W-1:0] aw_id,
    output wire [`SMB_HADDR_W-1:0] aw_addr,
    output wire [  `SMB_LEN_W-1:0] aw_len,
    output wire                    w_valid,
    input  wire                    w_ready,
    output wire [ `SMB_DATA_W-1:0] w_data,
    output wire [ `SMB_STRB_W-1:0] w_strb,
    output wire                    w_last,
    input  wire                    b_valid,
    input  wire [  `SMB_MID_W-1:0] b_id,
    input  wire [             1:0] b_resp,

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

  localparam NCTX = `SMB_NCTX;
  localparam BEAT_W = 12;
  localparam RING_W = 7;
  localparam BCNT_W = 7;
  localparam BURST_W = `SMB_CTX_W + RING_W + 7 + 6 + 1 + 6 + 6 + 6 + BEAT_W + 1;

  integer i;

  // ---------------------------------------------------------------------
  // Context state
  // ---------------------------------------------------------------------

  reg [NCTX-1:0] busy_reg;
  reg [NCTX-1:0] move_reg;
  reg [NCTX-1:0] check_reg;
  reg [NCTX-1:0] meta_reg;
  reg [NCTX-1:0] lba4k_reg;
  reg [NCTX-1:0] stop_reg;
  reg [NCTX-1:0] pages_done_reg;
  reg [NCTX-1:0] deleting_reg;
  reg [`SMB_TAG_W-1:0] tag_reg[0:NCTX-1];
  reg [`SMB_QID_W-1:0] qid_reg[0:NCTX-1];
  reg [1:0] pitype_reg[0:NCTX-1];
  reg [2:0] prchk_reg[0:NCTX-1];
  reg [31:0] reftag_reg[0:NCTX-1];
  reg [15:0] apptag_reg[0:NCTX-1];
  reg [15:0] appmask_reg[0:NCTX-1];
  reg [`SMB_STATUS_W-1:0] status_reg[0:NCTX-1];
  reg [BEAT_W-1:0] rx_beat_reg[0:NCTX-1];
  reg [BEAT_W-1:0] arr_beat_reg[0:NCTX-1];
  reg [BEAT_W-1:0] rel_beat_reg[0:NCTX-1];
  reg [5:0] meta_rx_reg[0:NCTX-1];
  reg [BCNT_W-1:0] bcnt_reg[0:NCTX-1];
  reg [BCNT_W-1:0] unsent_reg[0:NCTX-1];

  // Pad the deletion flags to the index range
  wire [255:0] deleting_wide = {{(256 - `SMB_NQ) {1'b0}}, sq_deleting};

  // Match a stop against the Reads in the contexts
  wire [NCTX-1:0] stop_hit;
  genvar g;
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_stop
      assign stop_hit[g] = stop_valid && !qsc_stop && busy_reg[g] && !move_reg[g] &&
          (tag_reg[g] == stop_tag);
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Intake and context choice
  // ---------------------------------------------------------------------

  reg walk_valid_reg;
  reg [`SMB_CTX_W-1:0] walk_ctx_reg;
  reg [`SMB_XF_W-1:0] walk_xfer_reg;

  wire in_urgent = d2hq_xfer[`SMB_XF_URGENT];
  wire [NCTX-1:0] free_ctx = ~busy_reg;

  // Copy the urgent setting
  // The setting changes only when a queue is created or deleted, so a copy a cycle
  // late keeps the port delay off the intake ready.
  reg urgent_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      urgent_active_reg <= 1'b0;
    end else begin
      urgent_active_reg <= urgent_active;
    end
  end

  // Keep the last context for urgent work while an urgent queue exists
  wire [NCTX-1:0] normal_ok = urgent_active_reg ? {1'b0, free_ctx[2:0]} : free_ctx;
  reg [`SMB_CTX_W-1:0] pick_ctx;
  always @(*) begin
    pick_ctx = 2'd0;
    if (in_urgent && free_ctx[`SMB_CTX_URGENT]) begin
      pick_ctx = `SMB_CTX_URGENT;
    end else begin
      for (i = NCTX - 1; i >= 0; i = i - 1) begin
        if (in_urgent ? free_ctx[i] : normal_ok[i]) begin
          pick_ctx = i[`SMB_CTX_W-1:0];
        end
      end
    end
  end

  // Offer the intake from registers and the urgent bit alone
  // The requester holds its valid low in a stop, so the stop is left out of the
  // ready to keep it off the port-to-port path.
  wire normal_room = |normal_ok;
  wire urgent_room = free_ctx[`SMB_CTX_URGENT];
  assign d2hq_ready = rst_n && !walk_valid_reg && (normal_room || (in_urgent && urgent_room));
  wire accept = d2hq_valid && d2hq_ready;

  wire [`SMB_BYTES_W-1:0] in_bytes = d2hq_xfer[`SMB_XF_BYTES];
  wire [`SMB_BYTES_W-1:0] in_offset = d2hq_xfer[`SMB_XF_OFFSET];
  wire [`SMB_BYTES_W:0] in_end_byte = {1'b0, in_offset} + {1'b0, in_bytes} + 19'd63;
  wire [BEAT_W-1:0] in_start_beat = in_offset[`SMB_BYTES_W-1:6];
  wire [BEAT_W-1:0] in_end_beat = in_end_byte[6+BEAT_W-1:6];
  wire [`SMB_TAG_W-1:0] in_tag = d2hq_xfer[`SMB_XF_TAG];
  wire in_lba4k = d2hq_xfer[`SMB_XF_LBA4K];
  wire in_move = d2hq_xfer[`SMB_XF_MOVE];
  wire in_check = (d2hq_xfer[`SMB_XF_PITYPE] != 2'd0) && !in_move;

  // Host metadata leaves with the data unless PRACT strips it
  wire in_host_meta = d2hq_xfer[`SMB_XF_MS8] && !in_move &&
      ((d2hq_xfer[`SMB_XF_PITYPE] == 2'd0) || !d2hq_xfer[`SMB_XF_PRACT]);

  // One tuple per sector, eight tuples per metadata beat
  wire [8:0] in_sectors_m1 = in_lba4k ? {3'b000, in_bytes[17:12]} - 9'd1 : in_bytes[17:9] - 9'd1;
  wire [4:0] in_meta_last = in_sectors_m1[7:3];

  // Send the record to the walker
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      walk_valid_reg <= 1'b0;
    end else if (accept) begin
      walk_valid_reg <= 1'b1;
    end else if (walk_valid && walk_ready[walk_ctx_reg]) begin
      walk_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      walk_ctx_reg  <= pick_ctx;
      walk_xfer_reg <= d2hq_xfer;
    end
  end

  assign walk_valid = rst_n && walk_valid_reg && !qsc_stop;
  assign walk_ctx   = walk_ctx_reg;
  assign walk_xfer  = walk_xfer_reg;

  // ---------------------------------------------------------------------
  // Page requests
  // ---------------------------------------------------------------------

  wire [NCTX-1:0] pf_in_ready;
  wire [NCTX-1:0] pf_out_valid;
  wire [NCTX-1:0] pf_pop;
  wire [57:0] head_line[0:NCTX-1];
  wire [5:0] head_host_last[0:NCTX-1];
  wire [BEAT_W-1:0] head_first_beat[0:NCTX-1];
  wire [BEAT_W-1:0] head_last_beat[0:NCTX-1];
  wire [6:0] head_read_last[0:NCTX-1];
  wire [BEAT_W-1:0] head_release[0:NCTX-1];
  wire [5:0] head_first_lane[0:NCTX-1];
  wire [5:0] head_end_lane[0:NCTX-1];
  wire [NCTX-1:0] head_pull;
  wire [5:0] head_rotate[0:NCTX-1];
  wire [NCTX-1:0] head_last;
  wire [NCTX-1:0] head_err;
  wire [`SMB_STATUS_W-1:0] head_status[0:NCTX-1];
  wire [NCTX-1:0] head_bucket;
  wire [NCTX-1:0] head_meta;

  assign pg_ready = {NCTX{rst_n}} & pf_in_ready;

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_page
      smb_d2h_page u_page (
          .clk            (clk),
          .rst_n          (rst_n),
          .clear          (qsc_clear),
          .in_valid       (pg_valid && (pg_ctx == g)),
          .in_ready       (pf_in_ready[g]),
          .in_page        (pg_data),
          .room           (pg_room[g]),
          .pop            (pf_pop[g]),
          .head_valid     (pf_out_valid[g]),
          .head_line      (head_line[g]),
          .head_host_last (head_host_last[g]),
          .head_first_beat(head_first_beat[g]),
          .head_last_beat (head_last_beat[g]),
          .head_read_last (head_read_last[g]),
          .head_release   (head_release[g]),
          .head_first_lane(head_first_lane[g]),
          .head_end_lane  (head_end_lane[g]),
          .head_pull      (head_pull[g]),
          .head_rotate    (head_rotate[g]),
          .head_last      (head_last[g]),
          .head_err       (head_err[g]),
          .head_status    (head_status[g]),
          .head_bucket    (head_bucket[g]),
          .head_meta      (head_meta[g])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Buffer DRAM reads
  // ---------------------------------------------------------------------

  wire [NCTX-1:0] meta_done;
  wire [NCTX-1:0] meta_issued;
  wire [NCTX-1:0] ar_pending;
  wire [NCTX*BEAT_W-1:0] req_beat_all;
  wire [NCTX*BEAT_W-1:0] rel_beat_all;
  wire [NCTX*6-1:0] meta_rx_all;
  wire [BEAT_W-1:0] req_beat[0:NCTX-1];

  // Slot addresses of a new record
  wire [`SMB_DADDR_W-1:0] in_data_addr =
      data_base + {{(`SMB_DADDR_W - 27) {1'b0}}, in_tag, in_start_beat[10:0], 6'd0};
  wire [`SMB_DADDR_W-1:0] in_meta_addr = meta_base + {{(`SMB_DADDR_W - 21) {1'b0}}, in_tag, 11'd0};

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_dram_state
      assign rel_beat_all[g*BEAT_W+:BEAT_W] = rel_beat_reg[g];
      assign meta_rx_all[g*6+:6] = meta_rx_reg[g];
      assign req_beat[g] = req_beat_all[g*BEAT_W+:BEAT_W];
    end
  endgenerate

  smb_d2h_dram #(
      .BEAT_W(BEAT_W)
  ) u_dram (
      .clk            (clk),
      .rst_n          (rst_n),
      .qsc_stop       (qsc_stop),
      .qsc_clear      (qsc_clear),
      .load_valid     (accept),
      .load_ctx       (pick_ctx),
      .load_start_beat(in_start_beat),
      .load_end_beat  (in_end_beat),
      .load_data_addr (in_data_addr),
      .load_meta_addr (in_meta_addr),
      .load_meta_last (in_meta_last),
      .busy           (busy_reg),
      .stop           (stop_reg),
      .meta_needed    (meta_reg),
      .meta_rx        (meta_rx_all),
      .rel_beat       (rel_beat_all),
      .req_beat       (req_beat_all),
      .meta_issued    (meta_issued),
      .meta_done      (meta_done),
      .ar_pending     (ar_pending),
      .m_dram_arid    (m_dram_arid),
      .m_dram_araddr  (m_dram_araddr),
      .m_dram_arlen   (m_dram_arlen),
      .m_dram_arsize  (m_dram_arsize),
      .m_dram_arburst (m_dram_arburst),
      .m_dram_arvalid (m_dram_arvalid),
      .m_dram_arready (m_dram_arready)
  );

  // ---------------------------------------------------------------------
  // DRAM read data and protection check
  // ---------------------------------------------------------------------

  assign m_dram_rready = rst_n;

  wire r_take = m_dram_rvalid && m_dram_rready;
  wire r_meta = m_dram_rid[2];
  wire [`SMB_CTX_W-1:0] r_ctx = m_dram_rid[`SMB_CTX_W-1:0];
  wire r_err = m_dram_rresp[1];
  wire [BEAT_W-1:0] r_beat = rx_beat_reg[r_ctx];
  wire [4:0] r_meta_beat = lba4k_reg[r_ctx] ? {2'b00, r_beat[11:9]} : r_beat[10:6];
  wire r_lba4k = lba4k_reg[r_ctx];
  wire r_sector_first = r_lba4k ? (r_beat[5:0] == 6'd0) : (r_beat[2:0] == 3'd0);
  wire r_sector_last = r_lba4k ? (r_beat[5:0] == 6'd63) : (r_beat[2:0] == 3'd7);

  // Share the metadata buffer port between the tuple check and metadata bursts. The check
  // reads only at the last beat of a sector and never waits, so a metadata burst steps
  // around it.
  wire check_rd = r_take && !r_meta && check_reg[r_ctx] && r_sector_last;
  wire wseq_rd_en;
  wire [8:0] wseq_rd_addr;
  wire wseq_rd_meta;
  wire meta_burst_rd = wseq_rd_en && wseq_rd_meta;
  reg wseq_rd_meta_reg;

  always @(posedge clk) begin
    if (wseq_rd_en) begin
      wseq_rd_meta_reg <= wseq_rd_meta;
    end
  end

  wire [`SMB_DATA_W-1:0] meta_rd_data;
  smb_ram_1r1w #(
      .DEPTH (NCTX * 32),
      .WIDTH (`SMB_DATA_W),
      .ADDR_W(`SMB_CTX_W + 5)
  ) u_meta_ram (
      .clk    (clk),
      .wr_en  (r_take && r_meta),
      .wr_addr({r_ctx, meta_rx_reg[r_ctx][4:0]}),
      .wr_data(m_dram_rdata),
      .rd_en  (check_rd || meta_burst_rd),
      .rd_addr(check_rd ? {r_ctx, r_meta_beat} : {wseq_rd_addr[8:7], wseq_rd_addr[4:0]}),
      .rd_data(meta_rd_data)
  );

  // Look up the sector fields as the beat arrives
  wire [BEAT_W-1:0] r_sector = r_lba4k ? {6'd0, r_beat[11:6]} : {3'd0, r_beat[11:3]};
  wire [31:0] r_reftag = (pitype_reg[r_ctx] == 2'd3) ? reftag_reg[r_ctx] :
      reftag_reg[r_ctx] + {20'd0, r_sector};

  wire pc_valid;
  wire [`SMB_CTX_W-1:0] pc_ctx;
  wire [BEAT_W-1:0] pc_beat;
  wire [`SMB_DATA_W-1:0] pc_data;
  wire pc_guard_bad;
  wire pc_app_bad;
  wire pc_ref_bad;

  smb_d2h_check u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (qsc_clear),
      .in_valid     (r_take && !r_meta),
      .in_ctx       (r_ctx),
      .in_beat      (r_beat),
      .in_data      (m_dram_rdata),
      .in_pi        (check_reg[r_ctx]),
      .in_first     (r_sector_first),
      .in_last      (r_sector_last),
      .in_lane      (r_sector[2:0]),
      .in_reftag    (r_reftag),
      .in_apptag    (apptag_reg[r_ctx]),
      .in_appmask   (appmask_reg[r_ctx]),
      .in_pitype    (pitype_reg[r_ctx]),
      .in_prchk     (prchk_reg[r_ctx]),
      .meta_data    (meta_rd_data),
      .out_valid    (pc_valid),
      .out_ctx      (pc_ctx),
      .out_beat     (pc_beat),
      .out_data     (pc_data),
      .out_guard_bad(pc_guard_bad),
      .out_app_bad  (pc_app_bad),
      .out_ref_bad  (pc_ref_bad)
  );

  wire [`SMB_STATUS_W-1:0] pc_pi_status = pc_guard_bad ? `SMB_ST_GUARD_ERROR :
      (pc_app_bad ? `SMB_ST_APPTAG_ERROR : `SMB_ST_REFTAG_ERROR);

  // Beats in the check pipeline
  reg pb_valid_reg;
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      pb_valid_reg <= 1'b0;
    end else begin
      pb_valid_reg <= r_take && !r_meta;
    end
  end

  // ---------------------------------------------------------------------
  // Ring buffer, 128 beats per context
  // ---------------------------------------------------------------------

  wire [`SMB_DATA_W-1:0] ring_rd_data;

  smb_ram_1r1w #(
      .DEPTH (NCTX * 128),
      .WIDTH (`SMB_DATA_W),
      .ADDR_W(`SMB_CTX_W + RING_W)
  ) u_ring_ram (
      .clk    (clk),
      .wr_en  (pc_valid),
      .wr_addr({pc_ctx, pc_beat[RING_W-1:0]}),
      .wr_data(pc_data),
      .rd_en  (wseq_rd_en && !wseq_rd_meta),
      .rd_addr(wseq_rd_addr),
      .rd_data(ring_rd_data)
  );

  // ---------------------------------------------------------------------
  // Host write bursts
  // ---------------------------------------------------------------------

  reg                     aw_valid_reg;
  reg  [  `SMB_CTX_W-1:0] aw_ctx_reg;
  reg  [`SMB_HADDR_W-1:0] aw_addr_reg;
  reg  [  `SMB_LEN_W-1:0] aw_len_reg;

  wire                    bq_in_ready;
  wire                    bq_out_valid;
  wire                    bq_out_ready;
  wire [     BURST_W-1:0] bq_out_data;
  wire [             2:0] bq_count;

  wire [        NCTX-1:0] aw_cand;
  wire [        NCTX-1:0] page_drop;
  wire [        NCTX-1:0] bucket_pop;

  // Start a burst only once its whole page is in the ring, or for a metadata page once the
  // whole metadata is in its buffer. Its W beats then never stall the write channel that the
  // other contexts and the completions share.
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_aw_cand
      wire held = aw_valid_reg && (aw_ctx_reg == g);
      wire live = busy_reg[g] && pf_out_valid[g] && !head_err[g] && !stop_reg[g];
      wire data_in = arr_beat_reg[g] > head_last_beat[g];
      assign aw_cand[g] = live && !head_bucket[g] && (head_meta[g] ? meta_done[g] : data_in) &&
          (bcnt_reg[g] != {BCNT_W{1'b1}});

      // Free the ring past a Bit Bucket page once every earlier burst has read its beats, so
      // the releases stay in command order
      assign bucket_pop[g] = live && head_bucket[g] && data_in && !held &&
          (unsent_reg[g] == {BCNT_W{1'b0}});

      assign page_drop[g] = pf_out_valid[g] && !held && (head_err[g] || stop_reg[g]);
    end
  endgenerate

  wire aw_open = rst_n && !qsc_stop && !qsc_clear && !aw_valid_reg && bq_in_ready;
  wire aw_pick_valid;
  wire [NCTX-1:0] aw_pick;
  wire [`SMB_CTX_W-1:0] aw_pick_idx;
  wire aw_take = aw_open && aw_pick_valid;

  smb_rr_pick #(
      .N    (NCTX),
      .IDX_W(`SMB_CTX_W)
  ) u_aw_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (aw_cand),
      .advance    (aw_take),
      .grant_valid(aw_pick_valid),
      .grant      (aw_pick),
      .grant_idx  (aw_pick_idx)
  );

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      aw_valid_reg <= 1'b0;
    end else if (aw_take) begin
      aw_valid_reg <= 1'b1;
    end else if ((aw_valid && aw_ready) || stop_reg[aw_ctx_reg]) begin
      aw_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_ctx_reg  <= aw_pick_idx;
      aw_addr_reg <= {head_line[aw_pick_idx], 6'd0};
      aw_len_reg  <= {2'b00, head_host_last[aw_pick_idx]};
    end
  end

  // Withdraw an unsent address while quiescing or once its Read is stopped, since its burst
  // has not started
  assign aw_valid = rst_n && aw_valid_reg && !qsc_stop && !stop_reg[aw_ctx_reg];
  assign aw_id = `SMB_ID_D2H0 + {3'b000, aw_ctx_reg};
  assign aw_addr = aw_addr_reg;
  assign aw_len = aw_len_reg;

  wire aw_done = aw_valid && aw_ready;
  wire [BURST_W-1:0] bq_in_data = {
    aw_ctx_reg,
    head_first_beat[aw_ctx_reg][RING_W-1:0],
    head_read_last[aw_ctx_reg],
    head_host_last[aw_ctx_reg],
    head_pull[aw_ctx_reg],
    head_rotate[aw_ctx_reg],
    head_first_lane[aw_ctx_reg],
    head_end_lane[aw_ctx_reg],
    head_release[aw_ctx_reg],
    head_meta[aw_ctx_reg]
  };

  smb_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_clear),
      .in_valid (aw_done),
      .in_ready (bq_in_ready),
      .in_data  (bq_in_data),
      .out_valid(bq_out_valid),
      .out_ready(bq_out_ready),
      .out_data (bq_out_data),
      .count    (bq_count)
  );

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_pop
      assign pf_pop[g] = (aw_done && (aw_ctx_reg == g)) || page_drop[g] || bucket_pop[g];
    end
  endgenerate

  wire [`SMB_CTX_W-1:0] bq_ctx;
  wire [RING_W-1:0] bq_ring_start;
  wire [6:0] bq_read_last;
  wire [5:0] bq_host_last;
  wire bq_pull;
  wire [5:0] bq_rotate;
  wire [5:0] bq_first_lane;
  wire [5:0] bq_end_lane;
  wire [BEAT_W-1:0] bq_release;
  wire bq_meta;
  assign {bq_ctx, bq_ring_start, bq_read_last, bq_host_last, bq_pull, bq_rotate, bq_first_lane,
          bq_end_lane, bq_release, bq_meta} = bq_out_data;

  wire release_valid;
  wire [`SMB_CTX_W-1:0] release_ctx;
  wire [BEAT_W-1:0] release_beat;
  wire release_meta;
  wire wseq_busy;

  smb_d2h_wseq u_wseq (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (qsc_clear),
      .burst_valid     (bq_out_valid),
      .burst_ready     (bq_out_ready),
      .burst_ctx       (bq_ctx),
      .burst_ring_start(bq_ring_start),
      .burst_read_last (bq_read_last),
      .burst_host_last (bq_host_last),
      .burst_pull      (bq_pull),
      .burst_rotate    (bq_rotate),
      .burst_first_lane(bq_first_lane),
      .burst_end_lane  (bq_end_lane),
      .burst_release   (bq_release),
      .burst_meta      (bq_meta),
      .release_valid   (release_valid),
      .release_ctx     (release_ctx),
      .release_beat    (release_beat),
      .release_meta    (release_meta),
      .ram_rd_en       (wseq_rd_en),
      .ram_rd_addr     (wseq_rd_addr),
      .ram_rd_meta     (wseq_rd_meta),
      .ram_meta_busy   (check_rd),
      .ram_rd_data     (wseq_rd_meta_reg ? meta_rd_data : ring_rd_data),
      .w_valid         (w_valid),
      .w_ready         (w_ready),
      .w_data          (w_data),
      .w_strb          (w_strb),
      .w_last          (w_last),
      .busy            (wseq_busy)
  );

  // ---------------------------------------------------------------------
  // Write responses and completion
  // ---------------------------------------------------------------------

  wire [`SMB_CTX_W-1:0] b_ctx = b_id[`SMB_CTX_W-1:0];
  wire b_err = b_resp[1];

  wire [NCTX-1:0] pend_valid;
  wire [NCTX-1:0] retire_offer;
  wire [NCTX-1:0] retire;
  wire [NCTX-1:0] b_current;
  wire [NCTX*`SMB_TAG_W-1:0] retire_tag;
  wire [NCTX*`SMB_QID_W-1:0] retire_qid;
  wire [NCTX*`SMB_STATUS_W-1:0] retire_status;
  wire [NCTX*BCNT_W-1:0] retire_count;
  wire host_err_valid;
  wire [`SMB_TAG_W-1:0] host_err_tag;
  wire [`SMB_QID_W-1:0] host_err_qid;
  wire resp_busy;

  // Hand a command to the response tracker once the sequencer has read its last beat from the
  // ring and its DRAM reads are back, so the context can take the next record while the write
  // responses are still on their way
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_retire
      assign b_current[g] = b_valid && (b_ctx == g) && !pend_valid[g];
      assign retire_offer[g] = busy_reg[g] && pages_done_reg[g] && !b_current[g] && !stop_hit[g] &&
          (unsent_reg[g] == {BCNT_W{1'b0}}) &&
          !(aw_valid_reg && (aw_ctx_reg == g)) && !(walk_valid_reg && (walk_ctx_reg == g)) &&
          !ar_pending[g] && (arr_beat_reg[g] == req_beat[g]) && (!meta_issued[g] || meta_done[g]);
      assign retire_tag[g*`SMB_TAG_W+:`SMB_TAG_W] = tag_reg[g];
      assign retire_qid[g*`SMB_QID_W+:`SMB_QID_W] = qid_reg[g];
      assign retire_status[g*`SMB_STATUS_W+:`SMB_STATUS_W] = status_reg[g];
      assign retire_count[g*BCNT_W+:BCNT_W] = bcnt_reg[g];
    end
  endgenerate

  smb_d2h_resp #(
      .COUNT_W(BCNT_W)
  ) u_resp (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (qsc_clear),
      .b_valid       (b_valid),
      .b_ctx         (b_ctx),
      .b_err         (b_err),
      .offer         (retire_offer),
      .accept        (retire),
      .push_tag      (retire_tag),
      .push_qid      (retire_qid),
      .push_move     (move_reg),
      .push_status   (retire_status),
      .push_count    (retire_count),
      .pend_valid    (pend_valid),
      .done_valid    (done_valid),
      .done_tag      (done_tag),
      .done_status   (done_status),
      .done_move     (done_move),
      .host_err_valid(host_err_valid),
      .host_err_tag  (host_err_tag),
      .host_err_qid  (host_err_qid),
      .busy          (resp_busy)
  );

  // ---------------------------------------------------------------------
  // Context updates
  // ---------------------------------------------------------------------

  wire [`SMB_STATUS_W-1:0] error_status[0:NCTX-1];
  wire [NCTX-1:0] error_hit;
  wire [2:0] error_events[0:NCTX-1];

  // Collect errors in a fixed order
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_error
      wire host_bad = b_current[g] && b_err;
      wire dram_bad = r_take && (r_ctx == g) && r_err;
      wire pi_bad = pc_valid && (pc_ctx == g) && (pc_guard_bad || pc_app_bad || pc_ref_bad);
      wire page_bad = page_drop[g] && head_err[g] && !stop_reg[g];
      wire delete_stop = busy_reg[g] && deleting_reg[g] && !move_reg[g] && !stop_reg[g];
      assign error_hit[g] = host_bad || dram_bad || pi_bad || page_bad || delete_stop;
      assign error_status[g] = (host_bad || dram_bad) ? `SMB_ST_DATA_XFER_ERROR :
          (pi_bad ? pc_pi_status : (page_bad ? head_status[g] : `SMB_ST_ABORT_SQ_DELETE));
      assign error_events[g] = {pi_bad, dram_bad, host_bad};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      busy_reg <= {NCTX{1'b0}};
      stop_reg <= {NCTX{1'b0}};
      pages_done_reg <= {NCTX{1'b0}};
      deleting_reg <= {NCTX{1'b0}};
      for (i = 0; i < NCTX; i = i + 1) begin
        bcnt_reg[i]     <= {BCNT_W{1'b0}};
        unsent_reg[i]   <= {BCNT_W{1'b0}};
        meta_rx_reg[i]  <= 6'd0;
        rx_beat_reg[i]  <= {BEAT_W{1'b0}};
        arr_beat_reg[i] <= {BEAT_W{1'b0}};
        rel_beat_reg[i] <= {BEAT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NCTX; i = i + 1) begin
        deleting_reg[i] <= busy_reg[i] && deleting_wide[qid_reg[i]];

        // Load a new record
        if (accept && (pick_ctx == i[`SMB_CTX_W-1:0])) begin
          busy_reg[i] <= 1'b1;
          stop_reg[i] <= 1'b0;
          pages_done_reg[i] <= 1'b0;
          meta_rx_reg[i] <= 6'd0;
          tag_reg[i] <= in_tag;
          qid_reg[i] <= d2hq_xfer[`SMB_XF_QID];
          move_reg[i] <= d2hq_xfer[`SMB_XF_MOVE];
          check_reg[i] <= in_check;
          meta_reg[i] <= in_check || in_host_meta;
          lba4k_reg[i] <= in_lba4k;
          pitype_reg[i] <= d2hq_xfer[`SMB_XF_PITYPE];
          prchk_reg[i] <= d2hq_xfer[`SMB_XF_PRCHK];
          reftag_reg[i] <= d2hq_xfer[`SMB_XF_REFTAG];
          apptag_reg[i] <= d2hq_xfer[`SMB_XF_APPTAG];
          appmask_reg[i] <= d2hq_xfer[`SMB_XF_APPMASK];
          status_reg[i] <= `SMB_ST_SUCCESS;
          rx_beat_reg[i] <= in_start_beat;
          arr_beat_reg[i] <= in_start_beat;
          rel_beat_reg[i] <= in_start_beat;
        end

        if (retire[i]) begin
          busy_reg[i] <= 1'b0;
        end

        // DRAM data
        if (r_take && (r_ctx == i[`SMB_CTX_W-1:0])) begin
          if (r_meta) begin
            meta_rx_reg[i] <= meta_rx_reg[i] + 6'd1;
          end else begin
            rx_beat_reg[i] <= rx_beat_reg[i] + 12'd1;
          end
        end
        if (pc_valid && (pc_ctx == i[`SMB_CTX_W-1:0])) begin
          arr_beat_reg[i] <= arr_beat_reg[i] + 12'd1;
        end

        // Ring entries freed by the sequencer or passed over by a Bit Bucket page
        if (release_valid && !release_meta && (release_ctx == i[`SMB_CTX_W-1:0])) begin
          rel_beat_reg[i] <= release_beat;
        end
        if (bucket_pop[i]) begin
          rel_beat_reg[i] <= head_release[i];
        end

        // Bursts accepted but not yet read out of the ring
        case ({
          aw_done && (aw_ctx_reg == i[`SMB_CTX_W-1:0]),
          release_valid && (release_ctx == i[`SMB_CTX_W-1:0])
        })
          2'b10:   unsent_reg[i] <= unsent_reg[i] + 1'b1;
          2'b01:   unsent_reg[i] <= unsent_reg[i] - 1'b1;
          default: unsent_reg[i] <= unsent_reg[i];
        endcase

        // Bursts of the command in the context still waiting for a response
        if (retire[i]) begin
          bcnt_reg[i] <= {BCNT_W{1'b0}};
        end else begin
          case ({
            aw_done && (aw_ctx_reg == i[`SMB_CTX_W-1:0]), b_current[i]
          })
            2'b10:   bcnt_reg[i] <= bcnt_reg[i] + 1'b1;
            2'b01:   bcnt_reg[i] <= bcnt_reg[i] - 1'b1;
            default: bcnt_reg[i] <= bcnt_reg[i];
          endcase
        end

        // Last page taken or dropped
        if (pf_pop[i] && (head_last[i] || head_err[i])) begin
          pages_done_reg[i] <= 1'b1;
        end

        // The first error or stop sets the status
        if (busy_reg[i] && (status_reg[i] == `SMB_ST_SUCCESS)) begin
          if (error_hit[i]) begin
            status_reg[i] <= error_status[i];
          end else if (stop_hit[i]) begin
            status_reg[i] <= stop_status;
          end
        end

        // A failed page, a deleted queue or a stop ends the transfer
        if ((page_drop[i] && head_err[i]) || (busy_reg[i] && deleting_reg[i] && !move_reg[i]) ||
            stop_hit[i]) begin
          stop_reg[i] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Error log events
  // ---------------------------------------------------------------------

  wire [3*NCTX-1:0] error_events_all;
  wire [  NCTX-1:0] load_ctx;

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_event
      assign error_events_all[g*3+:3] = error_events[g];
      assign load_ctx[g] = accept && (pick_ctx == g);
    end
  endgenerate

  smb_d2h_event u_event (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (qsc_clear),
      .load          (load_ctx),
      .busy          (busy_reg),
      .events        (error_events_all),
      .status        (retire_status),
      .tag           (retire_tag),
      .qid           (retire_qid),
      .host_err_valid(host_err_valid),
      .host_err_tag  (host_err_tag),
      .host_err_qid  (host_err_qid),
      .ev_valid      (ev_valid),
      .ev_data       (ev_data)
  );

  // ---------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------

  reg idle_reg;
  reg reads_quiet;
  reg writes_quiet;
  always @(*) begin
    reads_quiet  = !(|ar_pending) && !pb_valid_reg && !pc_valid;
    writes_quiet = !bq_out_valid && !wseq_busy && !resp_busy;
    for (i = 0; i < NCTX; i = i + 1) begin
      if ((arr_beat_reg[i] != req_beat[i]) || (meta_issued[i] && !meta_done[i])) begin
        reads_quiet = 1'b0;
      end
      if (bcnt_reg[i] != {BCNT_W{1'b0}}) begin
        writes_quiet = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= reads_quiet && writes_quiet;
    end
  end

  assign idle = idle_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // One-hot grants, fixed ID bits and byte-level address bits are not needed here
  wire unused_bits = &{1'b0, aw_pick, bq_count, pc_beat[BEAT_W-1:RING_W], b_resp[0],
                       m_dram_rlast, m_dram_rresp[0], m_dram_rid[`SMB_DID_W-1:3], b_id[4:2],
                       in_end_byte[18], in_end_byte[5:0], in_sectors_m1[8], in_sectors_m1[2:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
