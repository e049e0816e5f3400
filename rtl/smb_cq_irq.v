// MSI-X messages and interrupt coalescing

`include "smb_defs.vh"

module smb_cq_irq #(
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

    // Posted entries
    input  wire                  post_fire,
    input  wire                  post_ien,
    input  wire [`SMB_VEC_W-1:0] post_vector,
    output wire                  post_room,

    // Message write
    output wire                  msg_wait,
    output wire                  msg_open,
    input  wire                  msg_fire,
    output wire [`SMB_VEC_W-1:0] msg_vec,
    output wire [          63:0] msg_addr,
    output wire [          31:0] msg_data,
    output wire                  send_idle,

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
    output wire [`SMB_VEC_W-1:0] pba_clr_vec
);

  localparam TICK_W = 16;
  localparam MQ_DEPTH = 8;
  localparam MQ_PTR_W = 3;

  localparam [1:0] SEND_IDLE = 2'd0;
  localparam [1:0] SEND_READ = 2'd1;
  localparam [1:0] SEND_WAIT = 2'd2;
  localparam [1:0] SEND_GAP = 2'd3;

  integer                  dq;
  integer                  aq;
  integer                  bq;
  integer                  mq;

  // Interrupts
  reg     [ `SMB_NVEC-1:0] irq_pending_reg;
  reg     [ `SMB_NVEC-1:0] irq_pending_next;
  reg     [ `SMB_NVEC-1:0] irq_due;
  wire                     sendable;
  wire    [ `SMB_NVEC-1:0] blocked;
  reg     [ `SMB_NVEC-1:0] eligible_reg;
  reg                      blocked_any;
  reg     [`SMB_VEC_W-1:0] blocked_vec;
  reg                      pba_set_valid_reg;
  reg     [`SMB_VEC_W-1:0] pba_set_vec_reg;
  reg                      pba_clr_valid_reg;
  reg     [`SMB_VEC_W-1:0] pba_clr_vec_reg;
  reg     [           1:0] send_state_reg;
  wire                     send_pick;
  wire                     send_grant_valid;
  wire    [ `SMB_NVEC-1:0] send_grant;
  wire    [`SMB_VEC_W-1:0] send_vec;
  reg     [`SMB_VEC_W-1:0] msg_vec_reg;
  reg     [          63:0] msg_addr_reg;
  reg     [          31:0] msg_data_reg;
  reg                      bitmap_turn_reg;
  reg     [ `SMB_NVEC-1:0] send_mask_reg;
  reg                      send_ok_reg;
  reg                      send_stop_reg;
  wire                     post_closed;
  wire                     post_park;
  wire                     mq_in_valid;
  wire                     mq_in_ready;
  wire                     mq_push;
  wire                     mq_out_valid;
  wire                     mq_out_ready;
  wire    [`SMB_VEC_W-1:0] mq_out_data;
  reg     [`SMB_VEC_W-1:0] mq_vec_reg        [ 0:MQ_DEPTH-1];
  reg     [  MQ_DEPTH-1:0] mq_covered_reg;
  reg     [  MQ_DEPTH-1:0] mq_closed_reg;
  reg     [  MQ_DEPTH-1:0] mq_seen_reg;
  wire                     head_seen;
  wire                     head_covered;
  wire                     head_closed;
  reg     [  MQ_PTR_W-1:0] mq_wr_ptr_reg;
  reg     [  MQ_PTR_W-1:0] mq_rd_ptr_reg;
  reg     [    MQ_PTR_W:0] mq_count_reg;
  wire                     head_live;
  wire                     head_drop;
  reg                      msg_covers_reg;
  reg                      cover_valid_reg;
  reg                      seen_valid_reg;
  reg                      msg_owed_reg;
  wire                     head_send;
  wire                     head_withdraw;
  wire                     take_bitmap;
  wire                     send_start;
  wire    [`SMB_VEC_W-1:0] start_vec;
  reg     [ `SMB_NVEC-1:0] msg_hot_reg;
  reg                      msg_open_reg;
  wire                     msg_withdraw;
  wire                     msg_busy;
  wire    [ `SMB_NVEC-1:0] fire_hot;

  // Coalescing
  reg     [    TICK_W-1:0] tick_count_reg;
  wire                     tick;
  reg     [           7:0] coal_count_reg    [0:`SMB_NVEC-1];
  reg     [           7:0] coal_age_reg      [0:`SMB_NVEC-1];
  reg     [ `SMB_NVEC-1:0] coal_armed_reg;
  wire                     cqe_irq;
  wire                     cqe_coalesced;
  wire    [           8:0] cqe_count_next;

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
  assign cqe_coalesced = (post_vector != {`SMB_VEC_W{1'b0}}) && !coal_disable[post_vector]
      && (coal_time != 8'd0);
  assign cqe_count_next = {1'b0, coal_count_reg[post_vector]} + 9'd1;
  assign cqe_irq = !cqe_coalesced || (cqe_count_next > {1'b0, coal_threshold});

  always @(*) begin
    irq_due = {`SMB_NVEC{1'b0}};
    for (dq = 0; dq < `SMB_NVEC; dq = dq + 1) begin
      if (tick && coal_armed_reg[dq] && (coal_age_reg[dq] + 8'd1 >= coal_time)) begin
        irq_due[dq] = 1'b1;
      end
    end
    if (post_fire && post_ien && cqe_coalesced && cqe_irq) begin
      irq_due[post_vector] = 1'b1;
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
      if (post_fire && post_ien && !cqe_irq) begin
        coal_armed_reg[post_vector] <= 1'b1;
        coal_count_reg[post_vector] <= cqe_count_next[7:0];
      end
    end
  end

  // Queue one message per entry on open vectors that do not coalesce
  // An entry of a closed vector sets its pending bit instead, which parks it in the PBA,
  // so all entries written while the vector is closed share one message.
  assign post_closed = msix_mask[post_vector] || !sendable;
  assign mq_in_valid = post_fire && post_ien && !cqe_coalesced && !post_closed;
  assign post_park = post_fire && post_ien && !cqe_coalesced && post_closed;

  assign mq_in_ready = rst_n && (mq_count_reg != MQ_DEPTH[MQ_PTR_W:0]);
  assign mq_push = mq_in_valid && mq_in_ready;
  assign mq_out_valid = (mq_count_reg != {(MQ_PTR_W + 1) {1'b0}});
  assign mq_out_data = mq_vec_reg[mq_rd_ptr_reg];

  always @(posedge clk) begin
    if (mq_push) begin
      mq_vec_reg[mq_wr_ptr_reg] <= post_vector;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      mq_wr_ptr_reg <= {MQ_PTR_W{1'b0}};
      mq_rd_ptr_reg <= {MQ_PTR_W{1'b0}};
      mq_count_reg  <= {(MQ_PTR_W + 1) {1'b0}};
    end else begin
      if (mq_push) begin
        mq_wr_ptr_reg <= mq_wr_ptr_reg + 1'b1;
      end
      if (mq_out_ready) begin
        mq_rd_ptr_reg <= mq_rd_ptr_reg + 1'b1;
      end
      case ({
        mq_push, mq_out_ready
      })
        2'b10:   mq_count_reg <= mq_count_reg + 1'b1;
        2'b01:   mq_count_reg <= mq_count_reg - 1'b1;
        default: mq_count_reg <= mq_count_reg;
      endcase
    end
  end

  // Mark queued entries behind each message of their vector
  // A message covers every entry of its vector written before it. Such an entry still
  // gets its own message while its vector stays open, but is dropped if the vector
  // closes. A message that stands for a PBA or pending bit, from the picker or a
  // per-entry message that clears one, covers the entries outright, so that the number
  // of messages does not depend on which source goes first. The marks land in the gap
  // cycle after the write, before the next pick, and an entry queued in that cycle is
  // not marked.
  always @(posedge clk) begin
    if (!rst_n) begin
      seen_valid_reg  <= 1'b0;
      cover_valid_reg <= 1'b0;
    end else begin
      seen_valid_reg  <= msg_fire;
      cover_valid_reg <= msg_fire && (msg_covers_reg || irq_pending_reg[msg_vec_reg]);
    end
  end

  // Update the marks and withdraw entries of closed vectors
  // An entry whose vector closes while it waits is withdrawn as a message under way
  // would be. At the head it sets its vector's pending bit, or is dropped if already
  // seen, so the vector's entries share one message however briefly it closed.
  always @(posedge clk) begin
    if (!rst_n) begin
      mq_seen_reg    <= {MQ_DEPTH{1'b0}};
      mq_covered_reg <= {MQ_DEPTH{1'b0}};
      mq_closed_reg  <= {MQ_DEPTH{1'b0}};
    end else begin
      for (mq = 0; mq < MQ_DEPTH; mq = mq + 1) begin
        if (mq_push && (mq_wr_ptr_reg == mq[MQ_PTR_W-1:0])) begin
          mq_seen_reg[mq]    <= 1'b0;
          mq_covered_reg[mq] <= 1'b0;
          mq_closed_reg[mq]  <= 1'b0;
        end else begin
          if (seen_valid_reg && (mq_vec_reg[mq] == msg_vec_reg)) begin
            mq_seen_reg[mq] <= 1'b1;
          end
          if (cover_valid_reg && (mq_vec_reg[mq] == msg_vec_reg)) begin
            mq_covered_reg[mq] <= 1'b1;
          end
          if (send_mask_reg[mq_vec_reg[mq]] || !send_ok_reg) begin
            mq_closed_reg[mq] <= 1'b1;
          end
        end
      end
    end
  end

  assign head_seen = mq_seen_reg[mq_rd_ptr_reg];
  assign head_covered = mq_covered_reg[mq_rd_ptr_reg];
  assign head_closed = mq_closed_reg[mq_rd_ptr_reg];
  assign head_drop = mq_out_valid && (head_covered || (head_closed && head_seen));
  assign head_live = mq_out_valid && !head_covered && !head_closed;

  // Park blocked interrupts in the PBA
  // A vector whose message is under way is parked only after a withdrawal, because a
  // message that still goes out covers its pending CQEs.
  assign sendable = cfg_msix_enable && !cfg_msix_func_mask;
  assign msg_busy = (send_state_reg == SEND_READ) || (send_state_reg == SEND_WAIT);
  assign blocked  = irq_pending_reg & (msix_mask | {`SMB_NVEC{!sendable}})
      & ~(msg_hot_reg & {`SMB_NVEC{msg_busy}});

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
  // read started in the first cycle of a quiesce is dropped in SEND_READ, and the
  // withdrawn marks of the queue follow the same samples.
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
      && (bitmap_turn_reg || !head_live);
  assign head_send = (send_state_reg == SEND_IDLE) && !send_stop_reg && head_live
      && !take_bitmap && send_ok_reg && !send_mask_reg[mq_out_data];
  assign head_withdraw = (send_state_reg == SEND_IDLE) && mq_out_valid && !head_covered
      && head_closed && !head_seen;
  assign mq_out_ready = head_send || head_withdraw || head_drop;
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

  // Withdraw a waiting message whose vector closed
  // The mask is sampled every cycle, so a message that the host port took in the cycle of
  // the table write response is still withdrawn in its confirmation cycle. A withdrawn
  // message goes back to its pending bit, which parks it in the PBA while the vector
  // stays closed, unless it is a per-entry message whose entry an earlier message
  // already covered.
  always @(posedge clk) begin
    if (!rst_n) begin
      msg_open_reg <= 1'b0;
    end else begin
      msg_open_reg <= sendable && !(|(msix_mask & msg_hot_reg));
    end
  end

  assign msg_open = msg_open_reg;
  assign msg_withdraw = (send_state_reg == SEND_WAIT) && !qsc_stop && !msg_open_reg;

  // Update pending interrupts
  // A coalescing time that runs out as a message of the vector is confirmed is covered
  // by that message.
  assign fire_hot = msg_hot_reg & {`SMB_NVEC{msg_fire}};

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
    if (msg_withdraw && msg_owed_reg) begin
      irq_pending_next[msg_vec_reg] = 1'b1;
    end
    if (post_park) begin
      irq_pending_next[post_vector] = 1'b1;
    end
    if (head_withdraw) begin
      irq_pending_next[mq_out_data] = 1'b1;
    end
    irq_pending_next = irq_pending_next | (irq_due & ~fire_hot);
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
      pba_set_valid_reg <= blocked_any;
      pba_clr_valid_reg <= send_start && !qsc_stop && msix_pba[start_vec];
    end
  end

  always @(posedge clk) begin
    pba_set_vec_reg <= blocked_vec;
    pba_clr_vec_reg <= start_vec;
  end

  // Drop a park made in the cycle its vector's message started
  // The message then covers the parked CQEs if it goes out, and returns them to the
  // pending bit if it is withdrawn.
  assign pba_set_valid = pba_set_valid_reg
      && !((send_state_reg == SEND_READ) && (pba_set_vec_reg == msg_vec_reg));
  assign pba_set_vec = pba_set_vec_reg;
  assign pba_clr_valid = pba_clr_valid_reg;
  assign pba_clr_vec = pba_clr_vec_reg;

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
          end else if (msg_fire || msg_withdraw) begin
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
      msg_covers_reg <= take_bitmap || msix_pba[mq_out_data] || irq_pending_reg[mq_out_data];
      msg_owed_reg <= take_bitmap || msix_pba[mq_out_data] || irq_pending_reg[mq_out_data]
          || !head_seen;
      msg_hot_reg <= take_bitmap ? send_grant : ({{(`SMB_NVEC - 1) {1'b0}}, 1'b1} << mq_out_data);
    end
    if (send_state_reg == SEND_READ) begin
      msg_addr_reg <= msix_rd_addr;
      msg_data_reg <= msix_rd_data;
    end
  end

  assign post_room = mq_in_ready;
  assign msg_wait  = (send_state_reg == SEND_WAIT);
  assign msg_vec   = msg_vec_reg;
  assign msg_addr  = msg_addr_reg;
  assign msg_data  = msg_data_reg;
  assign send_idle = (send_state_reg == SEND_IDLE);

endmodule
