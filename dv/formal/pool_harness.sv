// Tag pool harness

`include "smb_defs.vh"

module pool_harness (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic                   rsv_req,
    input logic [ `SMB_QID_W-1:0] rsv_qid,
    input logic [`SMB_FCNT_W-1:0] rsv_count,
    input logic                   drop_req,
    input logic [ `SMB_QID_W-1:0] drop_qid,
    input logic                   alloc_req,
    input logic [ `SMB_QID_W-1:0] alloc_qid,
    input logic                   detach_req,
    input logic [ `SMB_TAG_W-1:0] detach_tag,
    input logic                   free_req,
    input logic [ `SMB_TAG_W-1:0] free_tag
);

  localparam NTAG = `SMB_NTAG;
  localparam NQ = `SMB_NQ;
  localparam CNT_W = `SMB_TAGCNT_W;

  logic                  alloc_ready;
  logic [`SMB_TAG_W-1:0] alloc_tag;
  logic [     CNT_W-1:0] tag_avail;
  logic [        NQ-1:0] sq_inflight_nz;
  logic [     CNT_W-1:0] admin_inflight;

  // Model of the callers
  logic [      NTAG-1:0] owned;
  logic [      NTAG-1:0] detached;
  logic [`SMB_QID_W-1:0] owner        [0:NTAG-1];
  logic [     CNT_W-1:0] rsv_q        [0:NQ-1];
  logic [     CNT_W-1:0] inflight_q   [0:NQ-1];
  logic [     CNT_W-1:0] rsv_total;
  logic [     CNT_W-1:0] owned_count;
  logic                  free_past;
  logic [`SMB_QID_W-1:0] free_qid_past;

  // Reserve only what tag_avail offers, take and drop only what is reserved, free only what is owned
  wire tag_rsv_valid = rsv_req && (rsv_count != 0) && ({{(CNT_W - `SMB_FCNT_W) {1'b0}}, rsv_count} <= tag_avail) &&
      (rsv_qid < NQ);
  wire alloc_valid = alloc_req && alloc_ready && (alloc_qid < NQ) && (rsv_q[alloc_qid] != 0);
  wire fetch_drop_valid = drop_req && (drop_qid < NQ) && (rsv_q[drop_qid] != 0) &&
      !(alloc_valid && (alloc_qid == drop_qid) && (rsv_q[drop_qid] == 1));
  wire tag_free_valid = free_req && owned[free_tag];

  // Detach only an admin tag in use, once, and never in the cycle of its free
  wire detach_valid = detach_req && owned[detach_tag] && (owner[detach_tag] == 0) &&
      !detached[detach_tag] && !(tag_free_valid && (free_tag == detach_tag));

  smb_ctag_pool u_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .tag_rsv_valid   (tag_rsv_valid),
      .tag_rsv_qid     (rsv_qid),
      .tag_rsv_count   (rsv_count),
      .fetch_drop_valid(fetch_drop_valid),
      .fetch_drop_qid  (drop_qid),
      .alloc_valid     (alloc_valid),
      .alloc_qid       (alloc_qid),
      .alloc_ready     (alloc_ready),
      .alloc_tag       (alloc_tag),
      .detach_valid    (detach_valid),
      .detach_tag      (detach_tag),
      .tag_free_valid  (tag_free_valid),
      .tag_free_tag    (free_tag),
      .tag_avail       (tag_avail),
      .sq_inflight_nz  (sq_inflight_nz),
      .admin_inflight  (admin_inflight)
  );

  // Update the model
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      owned         <= '0;
      detached      <= '0;
      rsv_total     <= '0;
      owned_count   <= '0;
      free_past     <= 1'b0;
      free_qid_past <= '0;
      for (int q = 0; q < NQ; q++) begin
        rsv_q[q]      <= '0;
        inflight_q[q] <= '0;
      end
    end else begin
      free_past     <= tag_free_valid && !detached[free_tag];
      free_qid_past <= owner[free_tag];
      rsv_total <= rsv_total + (tag_rsv_valid ? {{(CNT_W - `SMB_FCNT_W) {1'b0}}, rsv_count} : '0) -
          CNT_W'(fetch_drop_valid) - CNT_W'(alloc_valid);
      owned_count <= owned_count + CNT_W'(alloc_valid) - CNT_W'(tag_free_valid);
      if (detach_valid) begin
        detached[detach_tag] <= 1'b1;
      end
      if (alloc_valid) begin
        owned[alloc_tag]    <= 1'b1;
        owner[alloc_tag]    <= alloc_qid;
        detached[alloc_tag] <= 1'b0;
      end
      if (tag_free_valid) begin
        owned[free_tag] <= 1'b0;
      end
      for (int q = 0; q < NQ; q++) begin
        rsv_q[q] <= rsv_q[q] +
            ((tag_rsv_valid && (rsv_qid == q)) ? {{(CNT_W - `SMB_FCNT_W) {1'b0}}, rsv_count} : '0) -
            CNT_W'(fetch_drop_valid && (drop_qid == q)) - CNT_W'(alloc_valid && (alloc_qid == q));
        inflight_q[q] <= inflight_q[q] +
            ((tag_rsv_valid && (rsv_qid == q)) ? {{(CNT_W - `SMB_FCNT_W) {1'b0}}, rsv_count} : '0) -
            CNT_W'(fetch_drop_valid && (drop_qid == q)) - CNT_W'(detach_valid && (q == 0)) -
            CNT_W'(free_past && (free_qid_past == q));
      end
    end
  end

  // Count cycles a reservation waits for a tag
  logic [2:0] wait_count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wait_count <= 3'd0;
    end else if ((rsv_total != 0) && !alloc_ready) begin
      wait_count <= wait_count + 3'd1;
    end else begin
      wait_count <= 3'd0;
    end
  end

  wire [CNT_W-1:0] avail_model = CNT_W'(NTAG) - owned_count - rsv_total;
  logic [NQ-1:0] nz_model;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      nz_model[q] = (inflight_q[q] != 0);
    end
  end

`ifdef FORMAL
  logic init_done;

  formal_start u_start (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done)
  );

  always_ff @(posedge clk) begin
    if (init_done && rst_n) begin
      // A tag is never handed out while in use
      p_exclusive : assert (!alloc_valid || !owned[alloc_tag]);

      // tag_avail counts tags neither allocated nor reserved
      p_avail : assert (tag_avail == avail_model);

      // A reserved tag is ready within three cycles
      p_ready_bound : assert (wait_count < 3'd4);

      // Per-queue counts of reserved and allocated commands
      p_admin_count : assert (admin_inflight == inflight_q[0]);
      p_inflight_nz : assert (sq_inflight_nz == nz_model);
    end
  end

  // Reachability of the free list
  always_ff @(posedge clk) begin
    if (init_done && rst_n) begin
      c_all_owned : cover (owned_count == CNT_W'(NTAG));
      c_reuse : cover (alloc_valid && (owned_count == CNT_W'(NTAG - 1)) && (rsv_total == 1));
    end
  end
`endif

endmodule
