// Page queues and host write addresses

`include "smb_defs.vh"

module smb_d2h_burst #(
    parameter BEAT_W = 12,
    parameter RING_W = 7,
    parameter BCNT_W = 7
) (
    input wire clk,
    input wire rst_n,
    input wire run,
    input wire qsc_stop,
    input wire qsc_clear,

    // Page requests
    output wire [ `SMB_NCTX-1:0] pg_room,
    input  wire                  pg_valid,
    output wire [ `SMB_NCTX-1:0] pg_ready,
    input  wire [`SMB_CTX_W-1:0] pg_ctx,
    input  wire [ `SMB_PG_W-1:0] pg_data,

    // Context state
    input wire [       `SMB_NCTX-1:0] busy,
    input wire [       `SMB_NCTX-1:0] stop,
    input wire [       `SMB_NCTX-1:0] meta_done,
    input wire [`SMB_NCTX*BEAT_W-1:0] arr_beat,
    input wire [`SMB_NCTX*BCNT_W-1:0] bcnt,
    input wire [`SMB_NCTX*BCNT_W-1:0] unsent,

    // Head pages as the context sees them
    output wire [              `SMB_NCTX-1:0] pf_pop,
    output wire [              `SMB_NCTX-1:0] page_drop,
    output wire [              `SMB_NCTX-1:0] bucket_pop,
    output wire [              `SMB_NCTX-1:0] head_last,
    output wire [              `SMB_NCTX-1:0] head_err,
    output wire [`SMB_NCTX*`SMB_STATUS_W-1:0] head_status,
    output wire [       `SMB_NCTX*BEAT_W-1:0] head_release_all,

    // Host write addresses
    output wire                    aw_valid,
    input  wire                    aw_ready,
    output wire [  `SMB_MID_W-1:0] aw_id,
    output wire [`SMB_HADDR_W-1:0] aw_addr,
    output wire [  `SMB_LEN_W-1:0] aw_len,
    output wire                    aw_done,
    output wire                    aw_held,
    output wire [  `SMB_CTX_W-1:0] aw_ctx,

    // Bursts for the write sequencer
    output wire                  bq_out_valid,
    input  wire                  bq_out_ready,
    output wire [`SMB_CTX_W-1:0] bq_ctx,
    output wire [    RING_W-1:0] bq_ring_start,
    output wire [           6:0] bq_read_last,
    output wire [           5:0] bq_host_last,
    output wire                  bq_pull,
    output wire [           5:0] bq_rotate,
    output wire [           5:0] bq_first_lane,
    output wire [           5:0] bq_end_lane,
    output wire [    BEAT_W-1:0] bq_release,
    output wire                  bq_meta
);

  localparam NCTX = `SMB_NCTX;
  localparam BURST_W = `SMB_CTX_W + RING_W + 7 + 6 + 1 + 6 + 6 + 6 + BEAT_W + 1;

  genvar g;

  // Unpack the context counts
  wire [BEAT_W-1:0] arr_beat_ctx[0:NCTX-1];
  wire [BCNT_W-1:0] bcnt_ctx[0:NCTX-1];
  wire [BCNT_W-1:0] unsent_ctx[0:NCTX-1];

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_count
      assign arr_beat_ctx[g] = arr_beat[g*BEAT_W+:BEAT_W];
      assign bcnt_ctx[g] = bcnt[g*BCNT_W+:BCNT_W];
      assign unsent_ctx[g] = unsent[g*BCNT_W+:BCNT_W];
    end
  endgenerate

  // Page queues
  wire [NCTX-1:0] pf_in_ready;
  wire [NCTX-1:0] pf_out_valid;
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
  wire [NCTX-1:0] head_bucket;
  wire [NCTX-1:0] head_meta;

  // Offer the page queues from registers, and only once out of reset
  assign pg_ready = {NCTX{run}} & pf_in_ready;

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_page
      smb_d2h_page u_page (
          .clk            (clk),
          .rst_n          (rst_n),
          .clear          (qsc_clear),
          .in_valid       (run && pg_valid && (pg_ctx == g)),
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
          .head_status    (head_status[g*`SMB_STATUS_W+:`SMB_STATUS_W]),
          .head_bucket    (head_bucket[g]),
          .head_meta      (head_meta[g])
      );

      assign head_release_all[g*BEAT_W+:BEAT_W] = head_release[g];
    end
  endgenerate

  reg                     aw_valid_reg;
  reg  [  `SMB_CTX_W-1:0] aw_ctx_reg;
  reg  [`SMB_HADDR_W-1:0] aw_addr_reg;
  reg  [  `SMB_LEN_W-1:0] aw_len_reg;

  wire                    bq_in_ready;
  wire [     BURST_W-1:0] bq_out_data;
  wire [             2:0] bq_count;

  wire [        NCTX-1:0] aw_cand;

  // Start a burst only once its whole page is in the ring, or for a metadata page once the
  // whole metadata is in its buffer. Its W beats then never stall the write channel that the
  // other contexts and the completions share.
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_aw_cand
      wire held = aw_valid_reg && (aw_ctx_reg == g);
      wire live = busy[g] && pf_out_valid[g] && !head_err[g] && !stop[g];
      wire data_in = arr_beat_ctx[g] > head_last_beat[g];
      assign aw_cand[g] = live && !head_bucket[g] && (head_meta[g] ? meta_done[g] : data_in) &&
          (bcnt_ctx[g] != {BCNT_W{1'b1}});

      // Free the ring past a Bit Bucket page once every earlier burst has read its beats, so
      // the releases stay in command order
      assign bucket_pop[g] = live && head_bucket[g] && data_in && !held &&
          (unsent_ctx[g] == {BCNT_W{1'b0}});

      assign page_drop[g] = pf_out_valid[g] && !held && (head_err[g] || stop[g]);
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
    end else if ((aw_valid && aw_ready) || stop[aw_ctx_reg]) begin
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

  // Withdraw an unsent address once its Read is stopped, since its burst has not started.
  // A quiesce leaves the address up, because the host port takes none while it lasts.
  assign aw_valid = aw_valid_reg && !stop[aw_ctx_reg];
  assign aw_id = `SMB_ID_D2H0 + {3'b000, aw_ctx_reg};
  assign aw_addr = aw_addr_reg;
  assign aw_len = aw_len_reg;
  assign aw_held = aw_valid_reg;
  assign aw_ctx = aw_ctx_reg;

  assign aw_done = aw_valid && aw_ready;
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

  assign {bq_ctx, bq_ring_start, bq_read_last, bq_host_last, bq_pull, bq_rotate, bq_first_lane,
          bq_end_lane, bq_release, bq_meta} = bq_out_data;

  /* verilator lint_off UNUSEDSIGNAL */
  // One-hot grants and the FIFO level are not needed here
  wire unused_bits = &{1'b0, aw_pick, bq_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
