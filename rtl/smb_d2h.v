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

  integer i;

  // ---------------------------------------------------------------------
  // Context state
  // ---------------------------------------------------------------------

  wire [NCTX-1:0] ctx_busy;
  wire [NCTX-1:0] ctx_move;
  wire [NCTX-1:0] ctx_check;
  wire [NCTX-1:0] ctx_meta;
  wire [NCTX-1:0] ctx_lba4k;
  wire [NCTX-1:0] ctx_tuple16;
  wire [NCTX-1:0] ctx_zfill;
  wire [NCTX*`SMB_BYTES_W-1:0] rlen_all;
  wire [NCTX-1:0] ctx_stop;
  wire [NCTX-1:0] ctx_pages_done;
  wire [NCTX-1:0] stop_hit;
  wire [3*NCTX-1:0] error_events_all;
  wire [NCTX*`SMB_TAG_W-1:0] retire_tag;
  wire [NCTX*`SMB_QID_W-1:0] retire_qid;
  wire [NCTX*`SMB_STATUS_W-1:0] retire_status;
  wire [NCTX*BCNT_W-1:0] retire_count;
  wire [NCTX*2-1:0] pitype_all;
  wire [NCTX*3-1:0] prchk_all;
  wire [NCTX*`SMB_PIF_W-1:0] pif_all;
  wire [NCTX*`SMB_STS_W-1:0] sts_all;
  wire [NCTX-1:0] stc_all;
  wire [NCTX*`SMB_SRT_W-1:0] srt_all;
  wire [NCTX*16-1:0] apptag_all;
  wire [NCTX*16-1:0] appmask_all;
  wire [NCTX*BEAT_W-1:0] rx_beat_all;
  wire [NCTX*BEAT_W-1:0] arr_beat_all;
  wire [NCTX*BEAT_W-1:0] rel_beat_all;
  wire [NCTX*7-1:0] meta_rx_all;
  wire [NCTX*BCNT_W-1:0] unsent_all;

  genvar g;

  // Hold the readies low until the first cycle after a reset
  reg run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Intake and context choice
  // ---------------------------------------------------------------------

  wire accept;
  wire [`SMB_CTX_W-1:0] pick_ctx;
  wire walk_held;
  wire [`SMB_TAG_W-1:0] in_tag;
  wire in_lba4k;
  wire in_check;
  wire in_host_meta;
  wire in_tuple16;
  wire [BEAT_W-1:0] in_start_beat;
  wire [BEAT_W-1:0] in_end_beat;
  wire [5:0] in_meta_last;

  smb_d2h_intake #(
      .BEAT_W(BEAT_W)
  ) u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run_reg),
      .qsc_stop     (qsc_stop),
      .qsc_clear    (qsc_clear),
      .urgent_active(urgent_active),
      .busy         (ctx_busy),
      .d2hq_valid   (d2hq_valid),
      .d2hq_ready   (d2hq_ready),
      .d2hq_xfer    (d2hq_xfer),
      .walk_valid   (walk_valid),
      .walk_ready   (walk_ready),
      .walk_ctx     (walk_ctx),
      .walk_xfer    (walk_xfer),
      .walk_held    (walk_held),
      .accept       (accept),
      .pick_ctx     (pick_ctx),
      .in_tag       (in_tag),
      .in_lba4k     (in_lba4k),
      .in_check     (in_check),
      .in_host_meta (in_host_meta),
      .in_tuple16   (in_tuple16),
      .in_start_beat(in_start_beat),
      .in_end_beat  (in_end_beat),
      .in_meta_last (in_meta_last)
  );

  // ---------------------------------------------------------------------
  // Buffer DRAM reads
  // ---------------------------------------------------------------------

  wire [NCTX-1:0] meta_done;
  wire [NCTX-1:0] meta_issued;
  wire [NCTX-1:0] ar_pending;
  wire [NCTX*BEAT_W-1:0] req_beat_all;
  wire [BEAT_W-1:0] req_beat[0:NCTX-1];

  // Slot addresses of a new record
  // The metadata base is taken as 4 KiB aligned, so no slot read can cross 4 KiB.
  localparam MSLOT_W = `SMB_TAG_W + `SMB_MSLOT_SHIFT;
  wire [`SMB_DADDR_W-1:0] in_data_addr =
      data_base + {{(`SMB_DADDR_W - 27) {1'b0}}, in_tag, in_start_beat[10:0], 6'd0};
  wire [`SMB_DADDR_W-1:0] in_meta_addr =
      {meta_base[`SMB_DADDR_W-1:`SMB_MSLOT_SHIFT], {`SMB_MSLOT_SHIFT{1'b0}}} +
      {{(`SMB_DADDR_W - MSLOT_W) {1'b0}}, in_tag, {`SMB_MSLOT_SHIFT{1'b0}}};

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_req_beat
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
      .busy           (ctx_busy),
      .stop           (ctx_stop),
      .meta_needed    (ctx_meta),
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
  // DRAM read data, protection check and beat buffers
  // ---------------------------------------------------------------------

  wire r_take;
  wire r_meta;
  wire [`SMB_CTX_W-1:0] r_ctx;
  wire r_err;
  wire pc_valid;
  wire [`SMB_CTX_W-1:0] pc_ctx;
  wire pc_guard_bad;
  wire pc_app_bad;
  wire pc_ref_bad;
  wire pc_st_bad;
  wire r_sector_end;
  wire [`SMB_STATUS_W-1:0] pc_pi_status;
  wire pb_valid;
  wire check_rd;
  wire wseq_rd_en;
  wire [8:0] wseq_rd_addr;
  wire wseq_rd_meta;
  wire [`SMB_DATA_W-1:0] wseq_rd_data;

  smb_d2h_rdata #(
      .BEAT_W(BEAT_W),
      .RING_W(RING_W)
  ) u_rdata (
      .clk          (clk),
      .rst_n        (rst_n),
      .qsc_clear    (qsc_clear),
      .lba4k        (ctx_lba4k),
      .tuple16      (ctx_tuple16),
      .check        (ctx_check),
      .zfill        (ctx_zfill),
      .rlen         (rlen_all),
      .pitype       (pitype_all),
      .prchk        (prchk_all),
      .pif          (pif_all),
      .sts          (sts_all),
      .stc          (stc_all),
      .srt          (srt_all),
      .apptag       (apptag_all),
      .appmask      (appmask_all),
      .rx_beat      (rx_beat_all),
      .meta_rx      (meta_rx_all),
      .m_dram_rid   (m_dram_rid),
      .m_dram_rdata (m_dram_rdata),
      .m_dram_rresp (m_dram_rresp),
      .m_dram_rlast (m_dram_rlast),
      .m_dram_rvalid(m_dram_rvalid),
      .r_take       (r_take),
      .r_meta       (r_meta),
      .r_ctx        (r_ctx),
      .r_err        (r_err),
      .r_sector_end (r_sector_end),
      .pc_valid     (pc_valid),
      .pc_ctx       (pc_ctx),
      .pc_guard_bad (pc_guard_bad),
      .pc_app_bad   (pc_app_bad),
      .pc_ref_bad   (pc_ref_bad),
      .pc_st_bad    (pc_st_bad),
      .pc_pi_status (pc_pi_status),
      .pb_valid     (pb_valid),
      .wseq_rd_en   (wseq_rd_en),
      .wseq_rd_addr (wseq_rd_addr),
      .wseq_rd_meta (wseq_rd_meta),
      .wseq_rd_data (wseq_rd_data),
      .check_rd     (check_rd)
  );

  // ---------------------------------------------------------------------
  // Page queues and host write bursts
  // ---------------------------------------------------------------------

  wire [NCTX-1:0] pf_pop;
  wire [NCTX-1:0] page_drop;
  wire [NCTX-1:0] bucket_pop;
  wire [NCTX-1:0] head_last;
  wire [NCTX-1:0] head_err;
  wire [NCTX*`SMB_STATUS_W-1:0] head_status;
  wire [NCTX*BEAT_W-1:0] head_release_all;
  wire aw_done;
  wire aw_held;
  wire [`SMB_CTX_W-1:0] aw_ctx;
  wire bq_out_valid;
  wire bq_out_ready;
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

  smb_d2h_burst #(
      .BEAT_W(BEAT_W),
      .RING_W(RING_W),
      .BCNT_W(BCNT_W)
  ) u_burst (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run_reg),
      .qsc_stop        (qsc_stop),
      .qsc_clear       (qsc_clear),
      .pg_room         (pg_room),
      .pg_valid        (pg_valid),
      .pg_ready        (pg_ready),
      .pg_ctx          (pg_ctx),
      .pg_data         (pg_data),
      .busy            (ctx_busy),
      .stop            (ctx_stop),
      .meta_done       (meta_done),
      .arr_beat        (arr_beat_all),
      .bcnt            (retire_count),
      .unsent          (unsent_all),
      .pf_pop          (pf_pop),
      .page_drop       (page_drop),
      .bucket_pop      (bucket_pop),
      .head_last       (head_last),
      .head_err        (head_err),
      .head_status     (head_status),
      .head_release_all(head_release_all),
      .aw_valid        (aw_valid),
      .aw_ready        (aw_ready),
      .aw_id           (aw_id),
      .aw_addr         (aw_addr),
      .aw_len          (aw_len),
      .aw_done         (aw_done),
      .aw_held         (aw_held),
      .aw_ctx          (aw_ctx),
      .bq_out_valid    (bq_out_valid),
      .bq_out_ready    (bq_out_ready),
      .bq_ctx          (bq_ctx),
      .bq_ring_start   (bq_ring_start),
      .bq_read_last    (bq_read_last),
      .bq_host_last    (bq_host_last),
      .bq_pull         (bq_pull),
      .bq_rotate       (bq_rotate),
      .bq_first_lane   (bq_first_lane),
      .bq_end_lane     (bq_end_lane),
      .bq_release      (bq_release),
      .bq_meta         (bq_meta)
  );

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
      .ram_rd_data     (wseq_rd_data),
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
  wire host_err_valid;
  wire [`SMB_TAG_W-1:0] host_err_tag;
  wire [`SMB_QID_W-1:0] host_err_qid;
  wire resp_busy;

  // Hand a command to the response tracker once the sequencer has read its last beat from the
  // ring and its DRAM reads are back, so the context can take the next record while the write
  // responses are still on their way. No command is handed over during a quiesce, so the only
  // completions left then are those already waiting for write responses, and the idle flag
  // can cover them all.
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_retire
      assign b_current[g] = b_valid && (b_ctx == g) && !pend_valid[g];
      assign retire_offer[g] = ctx_busy[g] && ctx_pages_done[g] && !b_current[g] && !stop_hit[g] &&
          !qsc_stop &&
          (unsent_all[g*BCNT_W+:BCNT_W] == {BCNT_W{1'b0}}) &&
          !(aw_held && (aw_ctx == g)) && !(walk_held && (walk_ctx == g)) &&
          !ar_pending[g] && (arr_beat_all[g*BEAT_W+:BEAT_W] == req_beat[g]) && (!meta_issued[g] || meta_done[g]);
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
      .push_move     (ctx_move),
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

  smb_d2h_ctx #(
      .BEAT_W(BEAT_W),
      .BCNT_W(BCNT_W)
  ) u_ctx (
      .clk             (clk),
      .rst_n           (rst_n),
      .qsc_stop        (qsc_stop),
      .qsc_clear       (qsc_clear),
      .sq_deleting     (sq_deleting),
      .stop_valid      (stop_valid),
      .stop_tag        (stop_tag),
      .stop_status     (stop_status),
      .accept          (accept),
      .pick_ctx        (pick_ctx),
      .d2hq_xfer       (d2hq_xfer),
      .in_tag          (in_tag),
      .in_lba4k        (in_lba4k),
      .in_check        (in_check),
      .in_host_meta    (in_host_meta),
      .in_tuple16      (in_tuple16),
      .in_start_beat   (in_start_beat),
      .retire          (retire),
      .r_take          (r_take),
      .r_meta          (r_meta),
      .r_ctx           (r_ctx),
      .r_err           (r_err),
      .r_sector_end    (r_sector_end),
      .pc_valid        (pc_valid),
      .pc_ctx          (pc_ctx),
      .pc_guard_bad    (pc_guard_bad),
      .pc_app_bad      (pc_app_bad),
      .pc_ref_bad      (pc_ref_bad),
      .pc_st_bad       (pc_st_bad),
      .pc_pi_status    (pc_pi_status),
      .release_valid   (release_valid),
      .release_meta    (release_meta),
      .release_ctx     (release_ctx),
      .release_beat    (release_beat),
      .pf_pop          (pf_pop),
      .page_drop       (page_drop),
      .bucket_pop      (bucket_pop),
      .head_last       (head_last),
      .head_err        (head_err),
      .head_status     (head_status),
      .head_release_all(head_release_all),
      .aw_done         (aw_done),
      .aw_ctx          (aw_ctx),
      .b_current       (b_current),
      .b_err           (b_err),
      .busy            (ctx_busy),
      .move            (ctx_move),
      .check           (ctx_check),
      .meta            (ctx_meta),
      .lba4k           (ctx_lba4k),
      .tuple16         (ctx_tuple16),
      .zfill           (ctx_zfill),
      .rlen            (rlen_all),
      .stop            (ctx_stop),
      .pages_done      (ctx_pages_done),
      .stop_hit_all    (stop_hit),
      .error_events_all(error_events_all),
      .tag             (retire_tag),
      .qid             (retire_qid),
      .status          (retire_status),
      .pitype          (pitype_all),
      .prchk           (prchk_all),
      .pif             (pif_all),
      .sts             (sts_all),
      .stc             (stc_all),
      .srt             (srt_all),
      .apptag          (apptag_all),
      .appmask         (appmask_all),
      .rx_beat         (rx_beat_all),
      .arr_beat        (arr_beat_all),
      .rel_beat        (rel_beat_all),
      .meta_rx         (meta_rx_all),
      .bcnt            (retire_count),
      .unsent          (unsent_all)
  );

  // ---------------------------------------------------------------------
  // Error log events
  // ---------------------------------------------------------------------

  wire [NCTX-1:0] load_ctx;

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_event
      assign load_ctx[g] = accept && (pick_ctx == g);
    end
  endgenerate

  wire event_busy;

  smb_d2h_event u_event (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (qsc_clear),
      .load          (load_ctx),
      .busy          (ctx_busy),
      .events        (error_events_all),
      .status        (retire_status),
      .tag           (retire_tag),
      .qid           (retire_qid),
      .host_err_valid(host_err_valid),
      .host_err_tag  (host_err_tag),
      .host_err_qid  (host_err_qid),
      .ev_valid      (ev_valid),
      .ev_data       (ev_data),
      .pending       (event_busy)
  );

  // ---------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------

  reg idle_reg;
  reg reads_quiet;
  reg writes_quiet;
  always @(*) begin
    reads_quiet  = !(|ar_pending) && !pb_valid && !pc_valid;
    writes_quiet = !bq_out_valid && !wseq_busy && !resp_busy;
    for (i = 0; i < NCTX; i = i + 1) begin
      if ((arr_beat_all[i*BEAT_W+:BEAT_W] != req_beat[i]) || (meta_issued[i] && !meta_done[i])) begin
        reads_quiet = 1'b0;
      end
      if (retire_count[i*BCNT_W+:BCNT_W] != {BCNT_W{1'b0}}) begin
        writes_quiet = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= reads_quiet && writes_quiet && !event_busy;
    end
  end

  assign idle = idle_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // Fixed ID bits and the offset bits of the metadata base are not needed here
  wire unused_bits = &{1'b0, b_resp[0], b_id[4:2], meta_base[`SMB_MSLOT_SHIFT-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
