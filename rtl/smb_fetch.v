// SQE fetch and reassembly

`include "smb_defs.vh"

module smb_fetch (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Fetch requests
    input  wire                    fr_valid,
    input  wire [  `SMB_QID_W-1:0] fr_qid,
    input  wire [`SMB_HADDR_W-1:0] fr_addr,
    input  wire [ `SMB_FCNT_W-1:0] fr_count,
    input  wire [ `SMB_QPTR_W-1:0] fr_index,
    input  wire [  `SMB_QID_W-1:0] fr_cqid,
    input  wire                    fr_urgent,
    output wire                    slot_release_valid,
    output wire                    slot_release_urgent,

    // Host reads
    output wire                    ar_valid,
    input  wire                    ar_ready,
    output wire [  `SMB_MID_W-1:0] ar_id,
    output wire [`SMB_HADDR_W-1:0] ar_addr,
    output wire [  `SMB_LEN_W-1:0] ar_len,
    output wire                    ar_urgent,
    input  wire                    r_valid,
    input  wire [  `SMB_MID_W-1:0] r_id,
    input  wire [ `SMB_DATA_W-1:0] r_data,
    input  wire                    r_last,
    input  wire [             1:0] r_resp,
    input  wire                    r_poison,

    // Entries to admission, in queue order per queue
    output wire                   sqe_valid,
    input  wire                   sqe_ready,
    output wire [ `SMB_SQE_W-1:0] sqe_data,
    output wire [ `SMB_QID_W-1:0] sqe_qid,
    output wire [`SMB_QPTR_W-1:0] sqe_index,
    output wire [ `SMB_QID_W-1:0] sqe_cqid,
    output wire                   sqe_urgent,

    // Queue head and reservation returns
    output wire                   sqhd_valid,
    output wire [ `SMB_QID_W-1:0] sqhd_qid,
    output wire [`SMB_QPTR_W-1:0] sqhd_index,
    output wire                   fetch_drop_valid,
    output wire [ `SMB_QID_W-1:0] fetch_drop_qid,
    output wire [ `SMB_QID_W-1:0] fetch_drop_cqid,
    input  wire [    `SMB_NQ-1:0] sq_deleting,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

  localparam NSLOT = `SMB_NFSLOT;
  localparam SLOT_W = `SMB_FSLOT_W;
  localparam URGENT_SLOT = `SMB_FSLOT_URGENT;
  localparam BUF_ADDR_W = SLOT_W + 3;
  localparam BUF_DEPTH = NSLOT * 8;

  // Slot states
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_AR = 3'd1;
  localparam [2:0] ST_ARQ = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_READY = 3'd4;
  localparam [2:0] ST_DROP = 3'd5;

  // Per-slot state
  reg [2:0] state_reg[0:NSLOT-1];
  reg [`SMB_QID_W-1:0] qid_reg[0:NSLOT-1];
  reg [`SMB_QID_W-1:0] cqid_reg[0:NSLOT-1];
  reg [`SMB_QPTR_W-1:0] index_reg[0:NSLOT-1];
  reg [`SMB_HADDR_W-1:0] addr_reg[0:NSLOT-1];
  reg [`SMB_FCNT_W-1:0] count_reg[0:NSLOT-1];
  reg [`SMB_FCNT_W-1:0] rcv_reg[0:NSLOT-1];
  reg [`SMB_FCNT_W-1:0] done_reg[0:NSLOT-1];
  reg [NSLOT-1:0] urgent_reg;
  reg [NSLOT-1:0] error_reg;
  reg [NSLOT-1:0] retried_reg;
  reg [NSLOT-1:0] tail_reg;
  reg [NSLOT-1:0] pred_valid_reg;
  reg [SLOT_W-1:0] pred_reg[0:NSLOT-1];

  // Address and release output registers
  reg ar_valid_reg;
  reg [SLOT_W-1:0] ar_slot_reg;
  reg ar_urgent_reg;
  reg out_valid_reg;
  reg [`SMB_QID_W-1:0] out_qid_reg;
  reg [`SMB_QPTR_W-1:0] out_index_reg;
  reg [`SMB_QID_W-1:0] out_cqid_reg;
  reg out_urgent_reg;

  // Token returns and events
  reg return_urgent_reg;
  reg [3:0] return_normal_reg;
  reg ev_valid_reg;
  reg [`SMB_EV_W-1:0] ev_data_reg;

  integer i;

  // Register the deletion bit of each slot's SQ, so that a deletion reaches
  // the slots a cycle late. An SQE released in that cycle is admitted, which
  // a deletion allows.
  reg [NSLOT-1:0] deleting_reg;

  // Decode slot states
  reg [NSLOT-1:0] is_free;
  reg [NSLOT-1:0] is_ar;
  reg [NSLOT-1:0] is_ready;
  reg [NSLOT-1:0] is_drop;
  reg [NSLOT-1:0] deleting;
  reg [NSLOT-1:0] same_tail;

  // Pad the deletion vector, queue ids stop at 128
  wire [(1 << `SMB_QID_W)-1:0] deleting_pad = {{((1 << `SMB_QID_W) - `SMB_NQ) {1'b0}}, sq_deleting};

  always @(*) begin
    for (i = 0; i < NSLOT; i = i + 1) begin
      is_free[i]   = (state_reg[i] == ST_FREE);
      is_ar[i]     = (state_reg[i] == ST_AR);
      is_ready[i]  = (state_reg[i] == ST_READY);
      is_drop[i]   = (state_reg[i] == ST_DROP);
      deleting[i]  = deleting_reg[i];
      same_tail[i] = !is_free[i] && tail_reg[i] && (qid_reg[i] == fr_qid);
    end
  end

  // Choose a slot for a new request
  reg              alloc_found;
  reg [SLOT_W-1:0] alloc_slot;

  always @(*) begin
    alloc_found = 1'b0;
    alloc_slot  = URGENT_SLOT;
    if (fr_urgent && is_free[URGENT_SLOT]) begin
      alloc_found = 1'b1;
    end else begin
      for (i = NSLOT - 2; i >= 0; i = i - 1) begin
        if (is_free[i]) begin
          alloc_found = 1'b1;
          alloc_slot  = i[SLOT_W-1:0];
        end
      end
      if (!alloc_found && is_free[URGENT_SLOT]) begin
        alloc_found = 1'b1;
      end
    end
  end

  wire              alloc = fr_valid && alloc_found;

  // Find the newest slot of the same queue
  reg               tail_found;
  reg  [SLOT_W-1:0] tail_slot;

  always @(*) begin
    tail_found = 1'b0;
    tail_slot  = {SLOT_W{1'b0}};
    for (i = 0; i < NSLOT; i = i + 1) begin
      if (same_tail[i]) begin
        tail_found = 1'b1;
        tail_slot  = i[SLOT_W-1:0];
      end
    end
  end

  // Pick the next address request. A quiesce stops every request alike, so
  // it is applied after the pick, off the pick's path.
  wire [ NSLOT-1:0] ar_req = is_ar & ~deleting;
  wire              ar_load_ok = !ar_valid_reg || ar_ready;
  wire              ar_rr_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ NSLOT-1:0] ar_rr_grant;  // the index is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] ar_rr_idx;
  wire              ar_load = ar_load_ok && ar_rr_valid && !qsc_stop;
  reg               ar_urgent_found;
  reg  [SLOT_W-1:0] ar_urgent_idx;
  wire [SLOT_W-1:0] ar_pick = ar_urgent_found ? ar_urgent_idx : ar_rr_idx;

  // Send reads of urgent queues first, whatever slot they sit in
  always @(*) begin
    ar_urgent_found = 1'b0;
    ar_urgent_idx   = URGENT_SLOT;
    for (i = 0; i < NSLOT; i = i + 1) begin
      if (ar_req[i] && urgent_reg[i]) begin
        ar_urgent_found = 1'b1;
        ar_urgent_idx   = i[SLOT_W-1:0];
      end
    end
  end

  smb_rr_pick #(
      .N    (NSLOT),
      .IDX_W(SLOT_W)
  ) u_ar_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ar_req),
      .advance    (ar_load && !ar_urgent_found),
      .grant_valid(ar_rr_valid),
      .grant      (ar_rr_grant),
      .grant_idx  (ar_rr_idx)
  );

  // Pick the next entry to release
  reg [NSLOT-1:0] rel_req;
  reg [NSLOT-1:0] rel_req_urgent;

  always @(*) begin
    for (i = 0; i < NSLOT; i = i + 1) begin
      rel_req[i] = is_ready[i] && !pred_valid_reg[i] && !deleting[i];
      rel_req_urgent[i] = rel_req[i] && urgent_reg[i];
    end
  end

  wire              out_take = out_valid_reg && sqe_ready;
  wire              rel_room = !out_valid_reg || sqe_ready;
  wire              rel_rr_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ NSLOT-1:0] rel_rr_grant;  // the index is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] rel_rr_idx;
  wire              urg_rr_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ NSLOT-1:0] urg_rr_grant;  // the index is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] urg_rr_idx;
  wire              rel_issue = rel_room && rel_rr_valid && !qsc_stop;
  wire [SLOT_W-1:0] rel_slot = urg_rr_valid ? urg_rr_idx : rel_rr_idx;

  smb_rr_pick #(
      .N    (NSLOT),
      .IDX_W(SLOT_W)
  ) u_rel_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rel_req),
      .advance    (rel_issue && !urg_rr_valid),
      .grant_valid(rel_rr_valid),
      .grant      (rel_rr_grant),
      .grant_idx  (rel_rr_idx)
  );

  smb_rr_pick #(
      .N    (NSLOT),
      .IDX_W(SLOT_W)
  ) u_urg_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rel_req_urgent),
      .advance    (rel_issue),
      .grant_valid(urg_rr_valid),
      .grant      (urg_rr_grant),
      .grant_idx  (urg_rr_idx)
  );

  wire              rel_last = rel_issue && (done_reg[rel_slot] + 1'b1 == count_reg[rel_slot]);

  // Pick a slot to drop one entry from
  // Drops also wait for the predecessor, because a slot that frees early
  // would let its successor release ahead of older entries.
  reg               drop_found;
  reg  [SLOT_W-1:0] drop_slot;

  always @(*) begin
    drop_found = 1'b0;
    drop_slot  = {SLOT_W{1'b0}};
    for (i = NSLOT - 1; i >= 0; i = i - 1) begin
      if (is_drop[i] && !pred_valid_reg[i]) begin
        drop_found = 1'b1;
        drop_slot  = i[SLOT_W-1:0];
      end
    end
  end

  wire drop_last = drop_found && (done_reg[drop_slot] + 1'b1 == count_reg[drop_slot]);

  // Classify the returning beat
  // The port mux routes only IDs 0 to 7 here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`SMB_MID_W-1:0] r_id_unused = r_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] r_slot = r_id[SLOT_W-1:0];
  wire r_bad = (r_resp == `SMB_RESP_SLVERR) || (r_resp == `SMB_RESP_DECERR) || r_poison;
  wire r_err = r_bad || error_reg[r_slot];
  wire r_end = r_valid && r_last;
  wire r_discard = qsc_stop || deleting[r_slot];
  wire r_keep = r_valid && !r_discard;
  wire r_retry = r_end && !r_discard && r_err && !retried_reg[r_slot];
  wire r_fatal = r_end && !r_discard && r_err && retried_reg[r_slot];

  // Collect slots freed this cycle
  reg [NSLOT-1:0] freed;

  always @(*) begin
    freed = {NSLOT{1'b0}};
    if (rel_last) begin
      freed[rel_slot] = 1'b1;
    end
    if (drop_last) begin
      freed[drop_slot] = 1'b1;
    end
  end

  // Store beats in the reassembly buffer
  wire [BUF_ADDR_W-1:0] buf_wr_addr = {r_slot, rcv_reg[r_slot][2:0]};
  wire [BUF_ADDR_W-1:0] buf_rd_addr = {rel_slot, done_reg[rel_slot][2:0]};

  smb_ram_1r1w #(
      .DEPTH (BUF_DEPTH),
      .WIDTH (`SMB_SQE_W),
      .ADDR_W(BUF_ADDR_W)
  ) u_buf (
      .clk    (clk),
      .wr_en  (r_keep),
      .wr_addr(buf_wr_addr),
      .wr_data(r_data),
      .rd_en  (rel_issue),
      .rd_addr(buf_rd_addr),
      .rd_data(sqe_data)
  );

  // Update slot state
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      for (i = 0; i < NSLOT; i = i + 1) begin
        state_reg[i] <= ST_FREE;
        rcv_reg[i]   <= {`SMB_FCNT_W{1'b0}};
        done_reg[i]  <= {`SMB_FCNT_W{1'b0}};
        pred_reg[i]  <= {SLOT_W{1'b0}};
      end
      error_reg      <= {NSLOT{1'b0}};
      retried_reg    <= {NSLOT{1'b0}};
      tail_reg       <= {NSLOT{1'b0}};
      pred_valid_reg <= {NSLOT{1'b0}};
      urgent_reg     <= {NSLOT{1'b0}};
    end else begin
      // Stop waiting on freed predecessors
      for (i = 0; i < NSLOT; i = i + 1) begin
        if (pred_valid_reg[i] && freed[pred_reg[i]]) begin
          pred_valid_reg[i] <= 1'b0;
        end
        if (freed[i]) begin
          state_reg[i] <= ST_FREE;
          tail_reg[i]  <= 1'b0;
        end
      end

      // Drop unsent reads and unreleased entries on a quiesce or a deletion
      // A read already in the address register is sent and dropped on return
      // unless a quiesce withdraws it.
      for (i = 0; i < NSLOT; i = i + 1) begin
        if ((is_ar[i] || is_ready[i]) && (qsc_stop || deleting[i])) begin
          state_reg[i] <= ST_DROP;
        end
        if (state_reg[i] == ST_ARQ && qsc_stop) begin
          state_reg[i] <= ST_DROP;
        end
      end

      // Hand the read to the address register
      if (ar_load) begin
        state_reg[ar_pick] <= ST_ARQ;
      end
      if (ar_valid_reg && ar_ready && !qsc_stop) begin
        state_reg[ar_slot_reg] <= ST_WAIT;
      end

      // Collect returning beats
      if (r_valid) begin
        rcv_reg[r_slot] <= rcv_reg[r_slot] + 1'b1;
        if (r_bad) begin
          error_reg[r_slot] <= 1'b1;
        end
      end
      if (r_end) begin
        rcv_reg[r_slot]   <= {`SMB_FCNT_W{1'b0}};
        error_reg[r_slot] <= 1'b0;
        if (r_discard) begin
          state_reg[r_slot] <= ST_DROP;
        end else if (r_retry) begin
          state_reg[r_slot]   <= ST_AR;
          retried_reg[r_slot] <= 1'b1;
        end else if (r_fatal) begin
          state_reg[r_slot] <= ST_DROP;
        end else begin
          state_reg[r_slot] <= ST_READY;
        end
      end

      // Count released and dropped entries
      if (rel_issue) begin
        done_reg[rel_slot] <= rel_last ? {`SMB_FCNT_W{1'b0}} : done_reg[rel_slot] + 1'b1;
      end
      if (drop_found) begin
        done_reg[drop_slot] <= drop_last ? {`SMB_FCNT_W{1'b0}} : done_reg[drop_slot] + 1'b1;
      end

      // Take a new request
      if (alloc) begin
        state_reg[alloc_slot]      <= ST_AR;
        rcv_reg[alloc_slot]        <= {`SMB_FCNT_W{1'b0}};
        done_reg[alloc_slot]       <= {`SMB_FCNT_W{1'b0}};
        error_reg[alloc_slot]      <= 1'b0;
        retried_reg[alloc_slot]    <= 1'b0;
        urgent_reg[alloc_slot]     <= fr_urgent;
        tail_reg[alloc_slot]       <= 1'b1;
        pred_reg[alloc_slot]       <= tail_slot;
        pred_valid_reg[alloc_slot] <= tail_found && !freed[tail_slot];
        if (tail_found) begin
          tail_reg[tail_slot] <= 1'b0;
        end
      end
    end
  end

  // Follow the deletion bit of each slot's SQ, the new SQ on a request
  always @(posedge clk) begin
    if (!rst_n) begin
      deleting_reg <= {NSLOT{1'b0}};
    end else begin
      for (i = 0; i < NSLOT; i = i + 1) begin
        deleting_reg[i] <= (alloc && (alloc_slot == i[SLOT_W-1:0])) ? deleting_pad[fr_qid] :
            deleting_pad[qid_reg[i]];
      end
    end
  end

  // Keep request fields, not reset
  always @(posedge clk) begin
    if (alloc) begin
      qid_reg[alloc_slot]   <= fr_qid;
      cqid_reg[alloc_slot]  <= fr_cqid;
      index_reg[alloc_slot] <= fr_index;
      addr_reg[alloc_slot]  <= fr_addr;
      count_reg[alloc_slot] <= fr_count;
    end
  end

  // Load the address register
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      ar_valid_reg  <= 1'b0;
      ar_slot_reg   <= {SLOT_W{1'b0}};
      ar_urgent_reg <= 1'b0;
    end else if (qsc_stop) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_load_ok) begin
      ar_valid_reg <= ar_rr_valid;
      if (ar_rr_valid) begin
        ar_slot_reg   <= ar_pick;
        ar_urgent_reg <= urgent_reg[ar_pick];
      end
    end
  end

  assign ar_valid  = ar_valid_reg && !qsc_stop;
  assign ar_id     = {{(`SMB_MID_W - SLOT_W) {1'b0}}, ar_slot_reg};
  assign ar_addr   = addr_reg[ar_slot_reg];
  assign ar_len    = {{(`SMB_LEN_W - `SMB_FCNT_W) {1'b0}}, count_reg[ar_slot_reg] - 1'b1};
  assign ar_urgent = ar_urgent_reg;

  // Present the entry, held in the buffer read register
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      out_valid_reg <= 1'b0;
    end else if (rel_room) begin
      out_valid_reg <= rel_issue;
    end
  end

  always @(posedge clk) begin
    if (rel_issue) begin
      out_qid_reg <= qid_reg[rel_slot];
      out_index_reg  <= index_reg[rel_slot] + {{(`SMB_QPTR_W - `SMB_FCNT_W) {1'b0}}, done_reg[rel_slot]};
      out_cqid_reg <= cqid_reg[rel_slot];
      out_urgent_reg <= urgent_reg[rel_slot];
    end
  end

  assign sqe_valid  = out_valid_reg;
  assign sqe_qid    = out_qid_reg;
  assign sqe_index  = out_index_reg;
  assign sqe_cqid   = out_cqid_reg;
  assign sqe_urgent = out_urgent_reg;

  assign sqhd_valid = out_take;
  assign sqhd_qid   = out_qid_reg;
  assign sqhd_index = out_index_reg;

  // Return reservations of dropped entries
  assign fetch_drop_valid = drop_found;
  assign fetch_drop_qid   = qid_reg[drop_slot];
  assign fetch_drop_cqid  = cqid_reg[drop_slot];

  // Return tokens one per cycle, two slots can free together
  wire freed_urgent = freed[URGENT_SLOT];
  wire [1:0] freed_normal = {1'b0, rel_last && (rel_slot != URGENT_SLOT)} +
                            {1'b0, drop_last && (drop_slot != URGENT_SLOT)};
  wire send_urgent = return_urgent_reg;
  wire send_normal = !return_urgent_reg && (return_normal_reg != 4'd0);

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      return_urgent_reg <= 1'b0;
      return_normal_reg <= 4'd0;
    end else begin
      return_urgent_reg <= (return_urgent_reg && !send_urgent) || freed_urgent;
      return_normal_reg <= return_normal_reg + {2'b00, freed_normal} - {3'b000, send_normal};
    end
  end

  assign slot_release_valid  = send_urgent || send_normal;
  assign slot_release_urgent = send_urgent;

  // Report retries and fatal drops
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_reg <= 1'b0;
      ev_data_reg  <= {`SMB_EV_W{1'b0}};
    end else begin
      ev_valid_reg <= r_retry || r_fatal;
      if (r_retry || r_fatal) begin
        ev_data_reg <= {
          {(32 - `SMB_QPTR_W - SLOT_W) {1'b0}},
          r_slot,
          index_reg[r_slot],
          6'd0,
          {`SMB_TAG_W{1'b0}},
          qid_reg[r_slot],
          r_retry ? `SMB_EVC_SQE_RETRY : `SMB_EVC_SQE_FATAL
        };
      end
    end
  end

  assign ev_valid = ev_valid_reg;
  assign ev_data = ev_data_reg;

  // Report idle once every slot is free and nothing is handed on
  assign idle = (&is_free) && !out_valid_reg && !ar_valid_reg &&
                !return_urgent_reg && (return_normal_reg == 4'd0);

endmodule
