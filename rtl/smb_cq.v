// Completion queues and MSI-X messages

`include "smb_defs.vh"

module smb_cq #(
    parameter COAL_TICK = 40000
) (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire                 cfg_msix_enable,
    input wire                 cfg_msix_func_mask,
    input wire [          7:0] coal_threshold,
    input wire [          7:0] coal_time,
    input wire [`SMB_NVEC-1:0] coal_disable,

    // Completions from smb_ctag
    input  wire                     cpl_valid,
    output wire                     cpl_ready,
    input  wire [   `SMB_TAG_W-1:0] cpl_tag,
    input  wire [   `SMB_QID_W-1:0] cpl_sqid,
    input  wire [   `SMB_QID_W-1:0] cpl_cqid,
    input  wire [   `SMB_CID_W-1:0] cpl_cid,
    input  wire [`SMB_STATUS_W-1:0] cpl_status,
    input  wire [             31:0] cpl_dw0,
    output wire                     tag_free_valid,
    output wire [   `SMB_TAG_W-1:0] tag_free_tag,

    // Queue context
    output wire                    cqctx_rd_en,
    output wire [  `SMB_QID_W-1:0] cqctx_rd_qid,
    input  wire [`SMB_HADDR_W-1:0] cqctx_base,
    input  wire [`SMB_QSIZE_W-1:0] cqctx_size,
    input  wire [ `SMB_QPTR_W-1:0] cqctx_head,
    input  wire [  `SMB_VEC_W-1:0] cqctx_vector,
    input  wire                    cqctx_ien,
    input  wire                    cq_create_valid,
    input  wire [  `SMB_QID_W-1:0] cq_create_qid,
    output wire                    cq_post_valid,
    output wire [  `SMB_QID_W-1:0] cq_post_qid,
    output wire                    sqhd_rd_en,
    output wire [  `SMB_QID_W-1:0] sqhd_rd_qid,
    input  wire [ `SMB_QPTR_W-1:0] sqhd_rd_value,

    // MSI-X table
    output wire                  msix_rd_en,
    output wire [`SMB_VEC_W-1:0] msix_rd_vec,
    input  wire [          63:0] msix_rd_addr,
    input  wire [          31:0] msix_rd_data,
    input  wire [ `SMB_NVEC-1:0] msix_mask,
    input  wire [ `SMB_NVEC-1:0] msix_pba,
    output wire                  pba_set_valid,
    output wire [`SMB_VEC_W-1:0] pba_set_vec,
    output wire                  pba_clr_valid,
    output wire [`SMB_VEC_W-1:0] pba_clr_vec,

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
    input  wire [             1:0] b_resp,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

  localparam NCQ = `SMB_NQ;
  localparam TICK_W = 16;
  localparam WF_W = `SMB_CQE_W + `SMB_STRB_W;
  localparam BF_W = 1 + `SMB_QID_W + `SMB_TAG_W;
  localparam BF_DEPTH = 16;
  localparam BF_PTR_W = 4;

  localparam [1:0] SEND_IDLE = 2'd0;
  localparam [1:0] SEND_READ = 2'd1;
  localparam [1:0] SEND_WAIT = 2'd2;
  localparam [1:0] SEND_GAP = 2'd3;

  integer                     tq;
  integer                     rq;
  integer                     dq;
  integer                     aq;
  integer                     bq;

  // Intake and context stage
  reg                         s1_valid_reg;
  reg     [   `SMB_TAG_W-1:0] s1_tag_reg;
  reg     [   `SMB_QID_W-1:0] s1_sqid_reg;
  reg     [   `SMB_QID_W-1:0] s1_cqid_reg;
  reg     [   `SMB_CID_W-1:0] s1_cid_reg;
  reg     [`SMB_STATUS_W-1:0] s1_status_reg;
  reg     [             31:0] s1_dw0_reg;
  wire                        cpl_fire;
  wire                        s1_advance;
  wire                        s1_full;
  reg     [  `SMB_QPTR_W-1:0] tail_cur;
  reg                         phase_cur;
  wire    [  `SMB_QPTR_W-1:0] tail_inc;
  wire    [ `SMB_HADDR_W-1:0] entry_addr;
  reg     [   `SMB_CQE_W-1:0] cqe;

  // Tail and phase per CQ
  reg     [  `SMB_QPTR_W-1:0] tail_reg           [      0:NCQ-1];
  reg     [          NCQ-1:0] phase_reg;

  // Write stage
  reg                         s2_valid_reg;
  reg                         s2_drop_reg;
  reg     [ `SMB_HADDR_W-1:0] s2_addr_reg;
  reg     [              1:0] s2_lane_reg;
  reg     [   `SMB_CQE_W-1:0] s2_cqe_reg;
  reg     [   `SMB_TAG_W-1:0] s2_tag_reg;
  reg     [   `SMB_QID_W-1:0] s2_cqid_reg;
  reg                         s2_ien_reg;
  reg     [   `SMB_VEC_W-1:0] s2_vector_reg;
  wire                        s2_drop_now;
  wire                        s2_fire;

  // AW selection
  wire                        sel_msg;
  reg                         aw_pending_reg;
  reg                         aw_sel_msg_reg;
  wire                        aw_fire;
  wire                        msg_fire;
  wire                        wf_in_ready;
  wire    [         WF_W-1:0] wf_in_data;
  wire                        wf_out_valid;
  wire    [         WF_W-1:0] wf_out_data;
  wire    [              2:0] wf_count;
  wire                        bf_in_ready;
  wire    [         BF_W-1:0] bf_in_data;
  wire                        bf_out_valid;
  wire    [         BF_W-1:0] bf_out_data;
  wire    [       BF_PTR_W:0] bf_count;

  // Retirement
  reg                         tag_free_valid_reg;
  reg     [   `SMB_TAG_W-1:0] tag_free_tag_reg;
  reg                         cq_post_valid_reg;
  reg     [   `SMB_QID_W-1:0] cq_post_qid_reg;
  reg                         ev_valid_reg;
  reg     [    `SMB_EV_W-1:0] ev_data_reg;

  // Interrupts
  reg     [    `SMB_NVEC-1:0] irq_pending_reg;
  reg     [    `SMB_NVEC-1:0] irq_pending_next;
  reg     [    `SMB_NVEC-1:0] irq_due;
  wire                        sendable;
  wire    [    `SMB_NVEC-1:0] blocked;
  reg     [    `SMB_NVEC-1:0] eligible_reg;
  reg                         blocked_any;
  reg     [   `SMB_VEC_W-1:0] blocked_vec;
  reg                         pba_set_valid_reg;
  reg     [   `SMB_VEC_W-1:0] pba_set_vec_reg;
  reg                         pba_clr_valid_reg;
  reg     [   `SMB_VEC_W-1:0] pba_clr_vec_reg;
  reg     [              1:0] send_state_reg;
  wire                        send_pick;
  wire                        send_grant_valid;
  wire    [    `SMB_NVEC-1:0] send_grant;
  wire    [   `SMB_VEC_W-1:0] send_vec;
  reg     [   `SMB_VEC_W-1:0] msg_vec_reg;
  reg     [             63:0] msg_addr_reg;
  reg     [             31:0] msg_data_reg;
  reg                         bitmap_turn_reg;
  reg     [    `SMB_NVEC-1:0] send_mask_reg;
  reg                         send_ok_reg;
  reg                         send_stop_reg;
  wire                        mq_in_valid;
  wire                        mq_in_ready;
  wire                        mq_out_valid;
  wire                        mq_out_ready;
  wire    [   `SMB_VEC_W-1:0] mq_out_data;
  wire    [              3:0] mq_count;
  wire                        head_send;
  wire                        head_park;
  wire                        take_bitmap;
  wire                        send_start;
  wire    [   `SMB_VEC_W-1:0] start_vec;

  // Coalescing
  reg     [       TICK_W-1:0] tick_count_reg;
  wire                        tick;
  reg     [              7:0] coal_count_reg     [0:`SMB_NVEC-1];
  reg     [              7:0] coal_age_reg       [0:`SMB_NVEC-1];
  reg     [    `SMB_NVEC-1:0] coal_armed_reg;
  wire                        cqe_irq;
  wire                        cqe_coalesced;
  wire    [              8:0] cqe_count_next;

  // Accept one completion while the context stage is empty
  assign cpl_fire  = cpl_valid && cpl_ready;
  assign cpl_ready = rst_n && !s1_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (cpl_fire) begin
      s1_valid_reg <= 1'b1;
    end else if (s1_advance) begin
      s1_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cpl_fire) begin
      s1_tag_reg    <= cpl_tag;
      s1_sqid_reg   <= cpl_sqid;
      s1_cqid_reg   <= cpl_cqid;
      s1_cid_reg    <= cpl_cid;
      s1_status_reg <= cpl_status;
      s1_dw0_reg    <= cpl_dw0;
    end
  end

  // Read the contexts
  // A held completion reads its CQ context again every cycle, so the full check always sees a
  // head at most one cycle old.
  assign cqctx_rd_en  = cpl_fire || s1_valid_reg;
  assign cqctx_rd_qid = s1_valid_reg ? s1_cqid_reg : cpl_cqid;
  assign sqhd_rd_en   = cpl_fire || s1_valid_reg;
  assign sqhd_rd_qid  = s1_valid_reg ? s1_sqid_reg : cpl_sqid;

  // Look up tail and phase and check for room
  always @(*) begin
    tail_cur  = {`SMB_QPTR_W{1'b0}};
    phase_cur = 1'b1;
    for (tq = 0; tq < NCQ; tq = tq + 1) begin
      if (s1_cqid_reg == tq[`SMB_QID_W-1:0]) begin
        tail_cur  = tail_reg[tq];
        phase_cur = phase_reg[tq];
      end
    end
  end
  assign tail_inc = (tail_cur == cqctx_size) ? {`SMB_QPTR_W{1'b0}} : tail_cur + 1'b1;
  assign s1_full = (tail_inc == cqctx_head);
  assign s1_advance = s1_valid_reg && !s2_valid_reg && (qsc_stop || !s1_full);

  // Build the entry
  always @(*) begin
    cqe                 = {`SMB_CQE_W{1'b0}};
    cqe[`SMB_CQE_DW0]   = s1_dw0_reg;
    cqe[`SMB_CQE_SQHD]  = {{(16 - `SMB_QPTR_W) {1'b0}}, sqhd_rd_value};
    cqe[`SMB_CQE_SQID]  = {{(16 - `SMB_QID_W) {1'b0}}, s1_sqid_reg};
    cqe[`SMB_CQE_CID]   = s1_cid_reg;
    cqe[`SMB_CQE_PHASE] = phase_cur;
    cqe[`SMB_CQE_SCT]   = s1_status_reg[10:8];
    cqe[`SMB_CQE_SC]    = s1_status_reg[7:0];
  end

  assign entry_addr = cqctx_base + {{(`SMB_HADDR_W - `SMB_QPTR_W - 4) {1'b0}}, tail_cur, 4'b0000};

  // Advance tail and phase
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      for (rq = 0; rq < NCQ; rq = rq + 1) begin
        tail_reg[rq] <= {`SMB_QPTR_W{1'b0}};
      end
      phase_reg <= {NCQ{1'b1}};
    end else begin
      if (s1_advance && !qsc_stop) begin
        tail_reg[s1_cqid_reg] <= tail_inc;
        if (tail_inc == {`SMB_QPTR_W{1'b0}}) begin
          phase_reg[s1_cqid_reg] <= !phase_cur;
        end
      end
      if (cq_create_valid) begin
        tail_reg[cq_create_qid]  <= {`SMB_QPTR_W{1'b0}};
        phase_reg[cq_create_qid] <= 1'b1;
      end
    end
  end

  // Hold the entry until its AW is taken
  assign s2_drop_now = s2_valid_reg && (s2_drop_reg || qsc_stop);
  assign s2_fire = aw_fire && !sel_msg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else if (s1_advance) begin
      s2_valid_reg <= 1'b1;
    end else if (s2_fire || s2_drop_now) begin
      s2_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s1_advance) begin
      s2_drop_reg   <= qsc_stop;
      s2_addr_reg   <= {entry_addr[`SMB_HADDR_W-1:6], 6'b000000};
      s2_lane_reg   <= entry_addr[5:4];
      s2_cqe_reg    <= cqe;
      s2_tag_reg    <= s1_tag_reg;
      s2_cqid_reg   <= s1_cqid_reg;
      s2_ien_reg    <= cqctx_ien;
      s2_vector_reg <= cqctx_vector;
    end
  end

  // Choose the next AW
  // A request that was offered and not taken keeps its place, so the address never changes
  // under a raised valid. Only a rising qsc_stop withdraws it.
  assign sel_msg = aw_pending_reg ? aw_sel_msg_reg : (send_state_reg == SEND_WAIT);
  assign aw_valid = rst_n && !qsc_stop && wf_in_ready && bf_in_ready
      && (sel_msg || (s2_valid_reg && !s2_drop_reg && mq_in_ready));
  assign aw_fire = aw_valid && aw_ready;
  assign msg_fire = aw_fire && sel_msg;
  assign aw_id = `SMB_ID_CQ;
  assign aw_addr = sel_msg ? {msg_addr_reg[63:6], 6'b000000} : s2_addr_reg;
  assign aw_len = {`SMB_LEN_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_pending_reg <= 1'b0;
      aw_sel_msg_reg <= 1'b0;
    end else begin
      aw_pending_reg <= aw_valid && !aw_ready;
      aw_sel_msg_reg <= sel_msg;
    end
  end

  // Queue the W beat of every accepted AW
  assign wf_in_data = sel_msg ? {{4{msg_data_reg}}, {{(`SMB_STRB_W - 4) {1'b0}}, 4'hF} << {msg_addr_reg[5:2], 2'b00}}
      : {s2_cqe_reg, {{(`SMB_STRB_W - 16) {1'b0}}, 16'hFFFF} << {s2_lane_reg, 4'b0000}};

  smb_fifo #(
      .WIDTH(WF_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_wbeat (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aw_fire),
      .in_ready (wf_in_ready),
      .in_data  (wf_in_data),
      .out_valid(wf_out_valid),
      .out_ready(w_ready),
      .out_data (wf_out_data),
      .count    (wf_count)
  );

  assign w_valid = wf_out_valid;
  assign w_data = {4{wf_out_data[WF_W-1:`SMB_STRB_W]}};
  assign w_strb = wf_out_data[`SMB_STRB_W-1:0];
  assign w_last = 1'b1;

  // Match B responses in issue order
  assign bf_in_data = sel_msg ? {1'b1, {(`SMB_QID_W - `SMB_VEC_W) {1'b0}}, msg_vec_reg, {`SMB_TAG_W{1'b0}}}
      : {1'b0, s2_cqid_reg, s2_tag_reg};

  smb_fifo #(
      .WIDTH(BF_W),
      .DEPTH(BF_DEPTH),
      .PTR_W(BF_PTR_W)
  ) u_bmatch (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aw_fire),
      .in_ready (bf_in_ready),
      .in_data  (bf_in_data),
      .out_valid(bf_out_valid),
      .out_ready(b_valid),
      .out_data (bf_out_data),
      .count    (bf_count)
  );

  // Report write errors
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_reg <= 1'b0;
    end else begin
      ev_valid_reg <= b_valid && bf_out_valid && b_resp[1];
    end
  end

  always @(posedge clk) begin
    ev_data_reg <= {`SMB_EV_W{1'b0}};
    ev_data_reg[`SMB_EV_CODE] <= bf_out_data[BF_W-1] ? `SMB_EVC_MSIX_WRITE_ERR : `SMB_EVC_CQE_WRITE_ERR;
    ev_data_reg[`SMB_EV_QID] <= bf_out_data[`SMB_TAG_W+:`SMB_QID_W];
    ev_data_reg[`SMB_EV_TAG] <= bf_out_data[`SMB_TAG_W-1:0];
    ev_data_reg[`SMB_EV_INFO] <= {30'd0, b_resp};
  end

  assign ev_valid = ev_valid_reg;
  assign ev_data  = ev_data_reg;

  // Post and free after the AW is issued
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_free_valid_reg <= 1'b0;
      cq_post_valid_reg  <= 1'b0;
    end else begin
      tag_free_valid_reg <= s2_fire || s2_drop_now;
      cq_post_valid_reg  <= s2_fire;
    end
  end

  always @(posedge clk) begin
    tag_free_tag_reg <= s2_tag_reg;
    cq_post_qid_reg  <= s2_cqid_reg;
  end

  assign tag_free_valid = tag_free_valid_reg;
  assign tag_free_tag   = tag_free_tag_reg;
  assign cq_post_valid  = cq_post_valid_reg;
  assign cq_post_qid    = cq_post_qid_reg;

  // Count coalescing ticks
  assign tick = (tick_count_reg == COAL_TICK[TICK_W-1:0] - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || tick) begin
      tick_count_reg <= {TICK_W{1'b0}};
    end else begin
      tick_count_reg <= tick_count_reg + 1'b1;
    end
  end

  // Decide on an interrupt for each posted entry
  // The admin vector and vectors with coalescing disabled signal every entry. An aggregation
  // time of zero means no delay, so it also signals every entry.
  assign cqe_coalesced = (s2_vector_reg != {`SMB_VEC_W{1'b0}}) && !coal_disable[s2_vector_reg]
      && (coal_time != 8'd0);
  assign cqe_count_next = {1'b0, coal_count_reg[s2_vector_reg]} + 9'd1;
  assign cqe_irq = !cqe_coalesced || (cqe_count_next > {1'b0, coal_threshold});

  always @(*) begin
    irq_due = {`SMB_NVEC{1'b0}};
    for (dq = 0; dq < `SMB_NVEC; dq = dq + 1) begin
      if (tick && coal_armed_reg[dq] && (coal_age_reg[dq] + 8'd1 >= coal_time)) begin
        irq_due[dq] = 1'b1;
      end
    end
    if (s2_fire && s2_ien_reg && cqe_coalesced && cqe_irq) begin
      irq_due[s2_vector_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      coal_armed_reg <= {`SMB_NVEC{1'b0}};
      for (aq = 0; aq < `SMB_NVEC; aq = aq + 1) begin
        coal_count_reg[aq] <= 8'd0;
        coal_age_reg[aq]   <= 8'd0;
      end
    end else begin
      for (aq = 0; aq < `SMB_NVEC; aq = aq + 1) begin
        if (irq_due[aq] || (msg_fire && (msg_vec_reg == aq[`SMB_VEC_W-1:0]))) begin
          coal_armed_reg[aq] <= 1'b0;
          coal_count_reg[aq] <= 8'd0;
          coal_age_reg[aq]   <= 8'd0;
        end else if (tick && coal_armed_reg[aq]) begin
          coal_age_reg[aq] <= coal_age_reg[aq] + 8'd1;
        end
      end
      if (s2_fire && s2_ien_reg && !cqe_irq) begin
        coal_armed_reg[s2_vector_reg] <= 1'b1;
        coal_count_reg[s2_vector_reg] <= cqe_count_next[7:0];
      end
    end
  end

  // Queue one message per entry on vectors that do not coalesce
  assign mq_in_valid = s2_fire && s2_ien_reg && !cqe_coalesced;

  smb_fifo #(
      .WIDTH(`SMB_VEC_W),
      .DEPTH(8),
      .PTR_W(3)
  ) u_msgq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_clear),
      .in_valid (mq_in_valid),
      .in_ready (mq_in_ready),
      .in_data  (s2_vector_reg),
      .out_valid(mq_out_valid),
      .out_ready(mq_out_ready),
      .out_data (mq_out_data),
      .count    (mq_count)
  );

  // Park blocked interrupts in the PBA
  assign sendable = cfg_msix_enable && !cfg_msix_func_mask;
  assign blocked  = irq_pending_reg & (msix_mask | {`SMB_NVEC{!sendable}});

  always @(*) begin
    blocked_any = 1'b0;
    blocked_vec = {`SMB_VEC_W{1'b0}};
    for (bq = `SMB_NVEC - 1; bq >= 0; bq = bq - 1) begin
      if (blocked[bq]) begin
        blocked_any = 1'b1;
        blocked_vec = bq[`SMB_VEC_W-1:0];
      end
    end
  end

  // Pick pending, coalesced and unmasked vectors
  // A message covers every entry whose AW went before it, so the vector's pending bit and
  // coalescing state are cleared again when the message AW is taken. The eligible set is
  // registered for timing, and the gap state lets it catch up before the next pick.
  always @(posedge clk) begin
    if (!rst_n || qsc_stop) begin
      eligible_reg <= {`SMB_NVEC{1'b0}};
    end else begin
      eligible_reg <= (irq_pending_reg | msix_pba) & ~msix_mask & {`SMB_NVEC{sendable}};
    end
  end

  smb_rr_pick #(
      .N    (`SMB_NVEC),
      .IDX_W(`SMB_VEC_W)
  ) u_vec_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible_reg),
      .advance    (send_pick),
      .grant_valid(send_grant_valid),
      .grant      (send_grant),
      .grant_idx  (send_vec)
  );

  // Sample the mask, MSI-X state and quiesce for the send decision
  // The message read starts from registers alone, so it sees these one cycle late. A
  // read started in the first cycle of a quiesce is dropped in SEND_READ, and a vector
  // that changed its mask in the last cycle is neither sent nor parked until they agree.
  always @(posedge clk) begin
    if (!rst_n) begin
      send_mask_reg <= {`SMB_NVEC{1'b1}};
      send_ok_reg   <= 1'b0;
      send_stop_reg <= 1'b0;
    end else begin
      send_mask_reg <= msix_mask;
      send_ok_reg   <= sendable;
      send_stop_reg <= qsc_stop;
    end
  end

  // Choose the next message
  // Queued per-entry messages and the picked vectors take turns, so a steady stream of
  // entries cannot hold back a PBA or coalescing message.
  assign take_bitmap = (send_state_reg == SEND_IDLE) && !send_stop_reg && send_grant_valid
      && (bitmap_turn_reg || !mq_out_valid);
  assign head_send = (send_state_reg == SEND_IDLE) && !send_stop_reg && mq_out_valid
      && !take_bitmap && send_ok_reg && !send_mask_reg[mq_out_data];
  assign head_park = (send_state_reg == SEND_IDLE) && !qsc_stop && mq_out_valid && !take_bitmap
      && !head_send && !blocked_any && (msix_mask[mq_out_data] || !sendable);
  assign mq_out_ready = head_send || head_park;
  assign send_pick = take_bitmap;
  assign send_start = take_bitmap || head_send;
  assign start_vec = take_bitmap ? send_vec : mq_out_data;

  assign msix_rd_en = send_start;
  assign msix_rd_vec = start_vec;

  always @(posedge clk) begin
    if (!rst_n) begin
      bitmap_turn_reg <= 1'b0;
    end else if (take_bitmap) begin
      bitmap_turn_reg <= 1'b0;
    end else if (head_send) begin
      bitmap_turn_reg <= 1'b1;
    end
  end

  // Update pending interrupts
  always @(*) begin
    irq_pending_next = irq_pending_reg;
    if (blocked_any) begin
      irq_pending_next[blocked_vec] = 1'b0;
    end
    if (send_pick) begin
      irq_pending_next = irq_pending_next & ~send_grant;
    end
    if (msg_fire) begin
      irq_pending_next[msg_vec_reg] = 1'b0;
    end
    irq_pending_next = irq_pending_next | irq_due;
  end

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      irq_pending_reg <= {`SMB_NVEC{1'b0}};
    end else begin
      irq_pending_reg <= irq_pending_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pba_set_valid_reg <= 1'b0;
      pba_clr_valid_reg <= 1'b0;
    end else begin
      pba_set_valid_reg <= blocked_any || head_park;
      pba_clr_valid_reg <= send_start && !qsc_stop && msix_pba[start_vec];
    end
  end

  always @(posedge clk) begin
    pba_set_vec_reg <= blocked_any ? blocked_vec : mq_out_data;
    pba_clr_vec_reg <= start_vec;
  end

  assign pba_set_valid = pba_set_valid_reg;
  assign pba_set_vec   = pba_set_vec_reg;
  assign pba_clr_valid = pba_clr_valid_reg;
  assign pba_clr_vec   = pba_clr_vec_reg;

  // Send the message
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      send_state_reg <= SEND_IDLE;
    end else begin
      case (send_state_reg)
        SEND_IDLE: begin
          if (send_start) begin
            send_state_reg <= SEND_READ;
          end
        end
        SEND_READ: begin
          send_state_reg <= qsc_stop ? SEND_IDLE : SEND_WAIT;
        end
        SEND_WAIT: begin
          if (qsc_stop) begin
            send_state_reg <= SEND_IDLE;
          end else if (msg_fire) begin
            send_state_reg <= SEND_GAP;
          end
        end
        SEND_GAP: begin
          send_state_reg <= SEND_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (send_start) begin
      msg_vec_reg <= start_vec;
    end
    if (send_state_reg == SEND_READ) begin
      msg_addr_reg <= msix_rd_addr;
      msg_data_reg <= msix_rd_data;
    end
  end

  // Ignore fill levels and zero address bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = &{wf_count, bf_count, mq_count, entry_addr[3:0], msg_addr_reg[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Report idle once nothing is held or outstanding
  assign idle = !s1_valid_reg && !s2_valid_reg && (send_state_reg == SEND_IDLE) && !wf_out_valid
      && !bf_out_valid;

endmodule
