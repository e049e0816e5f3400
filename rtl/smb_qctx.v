// Queue context

`include "smb_defs.vh"

module smb_qctx (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Admin queue load on enable
    input wire        admin_load,
    input wire [11:0] aqa_asqs,
    input wire [11:0] aqa_acqs,
    input wire [63:0] asq_base,
    input wire [63:0] acq_base,
    input wire [ 2:0] cc_ams,

    // Doorbells
    input wire                  db_valid,
    input wire                  db_cq,
    input wire [`SMB_QID_W-1:0] db_qid,
    input wire [          15:0] db_value,

    // Queue operations
    input  wire                    qop_valid,
    output wire                    qop_ready,
    input  wire [  `SMB_QOP_W-1:0] qop_code,
    input  wire [  `SMB_QID_W-1:0] qop_qid,
    input  wire [            63:0] qop_base,
    input  wire [`SMB_QSIZE_W-1:0] qop_size,
    input  wire [  `SMB_QID_W-1:0] qop_cqid,
    input  wire [ `SMB_PRIO_W-1:0] qop_prio,
    input  wire [  `SMB_VEC_W-1:0] qop_vector,
    input  wire                    qop_ien,
    output wire                    qop_done_valid,
    output wire [  `SMB_QOP_W-1:0] qop_done_status,
    input  wire [     `SMB_NQ-1:0] sq_inflight_nz,
    output wire                    sqdel_valid,
    input  wire                    sqdel_ready,
    output wire [  `SMB_QID_W-1:0] sqdel_qid,
    output wire [     `SMB_NQ-1:0] sq_deleting,
    output wire                    urgent_active,

    // Arbiter
    output wire [    `SMB_NQ-1:0] sq_eligible,
    output wire [    `SMB_NQ-1:0] sq_urgent,
    output wire [    `SMB_NQ-1:0] sq_high,
    output wire [    `SMB_NQ-1:0] sq_medium,
    output wire                   tags_ok_normal,
    output wire                   tags_ok_urgent,
    input  wire                   pick_valid,
    input  wire [ `SMB_QID_W-1:0] pick_qid,
    input  wire                   pick_urgent,
    input  wire [`SMB_FCNT_W-1:0] pick_max,
    output wire                   pick_cancel_valid,
    output wire                   pick_cancel_urgent,

    // Tag reservation
    input  wire [`SMB_TAGCNT_W-1:0] tag_avail,
    input  wire [`SMB_TAGCNT_W-1:0] admin_inflight,
    output wire                     tag_rsv_valid,
    output wire [   `SMB_QID_W-1:0] tag_rsv_qid,
    output wire [  `SMB_FCNT_W-1:0] tag_rsv_count,

    // Fetch requests
    output wire                    fr_valid,
    output wire [  `SMB_QID_W-1:0] fr_qid,
    output wire [`SMB_HADDR_W-1:0] fr_addr,
    output wire [ `SMB_FCNT_W-1:0] fr_count,
    output wire [ `SMB_QPTR_W-1:0] fr_index,
    output wire [  `SMB_QID_W-1:0] fr_cqid,
    output wire                    fr_urgent,

    // Fetch results
    input wire                   sqhd_valid,
    input wire [ `SMB_QID_W-1:0] sqhd_qid,
    input wire [`SMB_QPTR_W-1:0] sqhd_index,
    input wire                   fetch_drop_valid,
    input wire [ `SMB_QID_W-1:0] fetch_drop_qid,
    input wire [ `SMB_QID_W-1:0] fetch_drop_cqid,

    // Completion queue context read port (one cycle)
    input  wire                    cqctx_rd_en,
    input  wire [  `SMB_QID_W-1:0] cqctx_rd_qid,
    output wire [`SMB_HADDR_W-1:0] cqctx_base,
    output wire [`SMB_QSIZE_W-1:0] cqctx_size,
    output wire [ `SMB_QPTR_W-1:0] cqctx_head,
    output wire [  `SMB_VEC_W-1:0] cqctx_vector,
    output wire                    cqctx_ien,
    output wire                    cq_create_valid,
    output wire [  `SMB_QID_W-1:0] cq_create_qid,
    input  wire                    cq_post_valid,
    input  wire [  `SMB_QID_W-1:0] cq_post_qid,

    // SQ head for CQEs (one cycle)
    input  wire                   sqhd_rd_en,
    input  wire [ `SMB_QID_W-1:0] sqhd_rd_qid,
    output wire [`SMB_QPTR_W-1:0] sqhd_rd_value,

    // Admin CQ entries of Asynchronous Event Requests
    input  wire aer_return_valid,
    input  wire aer_rsv_valid,
    output wire aer_rsv_grant,

    // Error log
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire [          2:0] ev_lost
);

  localparam NQ = `SMB_NQ;
  localparam NIOQ = `SMB_NIOQ;
  localparam QW = `SMB_QID_W;
  localparam PW = `SMB_QPTR_W;
  localparam SW = `SMB_QSIZE_W;
  localparam CW = `SMB_FCNT_W;
  localparam VW = `SMB_VEC_W;
  localparam EW = `SMB_EV_W;
  localparam BASE_W = 52;
  localparam CQ_RAM_W = BASE_W + SW + VW + 1 + 1;
  localparam SIZE_RAM_W = SW + 1;
  localparam [QW-1:0] LAST_QID = NQ - 1;
  localparam [`SMB_TAGCNT_W-1:0] MBX_DEPTH = `SMB_MBX_DEPTH;

  // Error-log sources
  localparam EV_DB = 0;
  localparam EV_PICK = 1;
  localparam EV_SQHD = 2;
  localparam EV_CQCTX = 3;
  localparam NEV = 4;

  integer fq;
  integer wq;
  integer sq;
  integer cq;
  integer hq;
  integer dq;
  integer rq;

  // Pack an error-log record
  function [EW-1:0] event_record;
    input [7:0] code;
    input [QW-1:0] qid;
    input [31:0] info;
    begin
      event_record = {EW{1'b0}};
      event_record[`SMB_EV_CODE] = code;
      event_record[`SMB_EV_QID] = qid;
      event_record[`SMB_EV_INFO] = info;
    end
  endfunction

  // Map an I/O queue id to its RAM row
  function [6:0] io_index;
    /* verilator lint_off UNUSEDSIGNAL */
    // Ids above 128 are refused before their row is used
    input [QW-1:0] qid;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      io_index = qid[6:0];
    end
  endfunction

  // Ignore the aligned base bits and the drop SQ
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   unused_inputs = ^{asq_base[11:0], acq_base[11:0], fetch_drop_qid};
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-queue state held in flops. The eligibility vector, the pick pipeline,
  // the doorbell checks and the CQ wake-up read these for any queue in every
  // cycle, which a RAM port cannot serve.
  reg  [         PW-1:0] sq_tail_reg                                                       [0:NQ-1];
  reg  [         PW-1:0] sq_fetch_head_reg                                                 [0:NQ-1];
  reg  [         PW-1:0] sq_cqe_head_reg                                                   [0:NQ-1];
  reg  [         QW-1:0] sq_cqid_reg                                                       [0:NQ-1];
  reg  [         PW-1:0] cq_head_reg                                                       [0:NQ-1];
  reg  [         SW-1:0] cq_posted_reg                                                     [0:NQ-1];
  reg  [         SW-1:0] cq_free_reg                                                       [0:NQ-1];
  reg  [         NQ-1:0] sq_created_reg;
  reg  [         NQ-1:0] sq_deleting_reg;
  reg  [         NQ-1:0] sq_masked_reg;
  reg  [         NQ-1:0] sq_blocked_reg;
  reg  [         NQ-1:0] sq_urgent_reg;
  reg  [         NQ-1:0] sq_high_reg;
  reg  [         NQ-1:0] sq_medium_reg;
  reg  [         NQ-1:0] cq_created_reg;
  reg  [       NIOQ-1:0] sq_written_reg;
  reg  [       NIOQ-1:0] cq_written_reg;

  reg  [     BASE_W-1:0] admin_sq_base_reg;
  reg  [         SW-1:0] admin_sq_size_reg;
  reg  [     BASE_W-1:0] admin_cq_base_reg;
  reg  [         SW-1:0] admin_cq_size_reg;
  reg                    urgent_active_reg;
  reg                    halt_reg;

  // Run queue operations
  wire                   op_create_sq;
  wire                   op_create_cq;
  wire                   op_delete_sq;
  wire                   op_delete_cq;
  wire                   op_free_sq;
  wire [         QW-1:0] op_qid;
  wire [     BASE_W-1:0] op_base;
  wire [         SW-1:0] op_size;
  wire [         QW-1:0] op_cqid;
  wire [`SMB_PRIO_W-1:0] op_prio;
  wire [         VW-1:0] op_vector;
  wire                   op_ien;
  wire                   op_size_parity;
  wire                   op_sq_parity;
  wire                   op_cq_parity;
  reg  [      NQ*QW-1:0] sq_cqid_flat;

  // Clear the queue state one cycle after the quiesce clear. The clear reaches
  // about 20,000 flops, and the buffer tree would not fit behind a port.
  // Nothing moves here between the two, because fetching stays stopped.
  reg                    clear_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b0;
    end else begin
      clear_reg <= qsc_clear;
    end
  end

  // Load the admin pair one cycle after the request, for the same reason.
  // The registers it loads from are static while the controller is enabled.
  reg load_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      load_reg <= 1'b0;
    end else begin
      load_reg <= admin_load;
    end
  end

  // Flatten the CQ bindings
  always @(*) begin
    for (fq = 0; fq < NQ; fq = fq + 1) begin
      sq_cqid_flat[fq*QW+:QW] = sq_cqid_reg[fq];
    end
  end

  smb_qctx_qop u_qop (
      .clk            (clk),
      .rst_n          (rst_n),
      .admin_load     (load_reg),
      .qop_valid      (qop_valid),
      .qop_ready      (qop_ready),
      .qop_code       (qop_code),
      .qop_qid        (qop_qid),
      .qop_base       (qop_base),
      .qop_size       (qop_size),
      .qop_cqid       (qop_cqid),
      .qop_prio       (qop_prio),
      .qop_vector     (qop_vector),
      .qop_ien        (qop_ien),
      .qop_done_valid (qop_done_valid),
      .qop_done_status(qop_done_status),
      .sqdel_valid    (sqdel_valid),
      .sqdel_ready    (sqdel_ready),
      .sqdel_qid      (sqdel_qid),
      .sq_inflight_nz (sq_inflight_nz),
      .sq_masked      (sq_masked_reg),
      .sq_created     (sq_created_reg),
      .cq_created     (cq_created_reg),
      .sq_cqid_flat   (sq_cqid_flat),
      .op_create_sq   (op_create_sq),
      .op_create_cq   (op_create_cq),
      .op_delete_sq   (op_delete_sq),
      .op_delete_cq   (op_delete_cq),
      .op_free_sq     (op_free_sq),
      .op_qid         (op_qid),
      .op_base        (op_base),
      .op_size        (op_size),
      .op_cqid        (op_cqid),
      .op_prio        (op_prio),
      .op_vector      (op_vector),
      .op_ien         (op_ien),
      .op_size_parity (op_size_parity),
      .op_sq_parity   (op_sq_parity),
      .op_cq_parity   (op_cq_parity),
      .cq_create_valid(cq_create_valid),
      .cq_create_qid  (cq_create_qid)
  );

  // Size each pick
  wire          pick_in_range = (pick_qid <= LAST_QID);
  wire [QW-1:0] check_qid;
  wire [QW-1:0] check_cqid;
  wire          wb_valid;
  wire          wb_go;
  wire          wb_block;
  wire [PW-1:0] wb_head;
  wire [CW-1:0] wb_count;
  wire          wb_wrap;
  wire          pick_parity;
  wire [NQ-1:0] read_hot;
  wire [NQ-1:0] check_cq_hot;
  wire [NQ-1:0] fr_cq_hot;
  reg  [PW-1:0] read_head;
  reg  [PW-1:0] read_tail;
  reg  [QW-1:0] read_cqid;
  reg           read_written;
  reg  [SW-1:0] check_cq_free;

  // Read the pointers of a pick and the free count of its CQ through one-hot rows
  always @(*) begin
    read_head     = {PW{1'b0}};
    read_tail     = {PW{1'b0}};
    read_cqid     = {QW{1'b0}};
    read_written  = 1'b0;
    check_cq_free = {SW{1'b0}};
    for (rq = 0; rq < NQ; rq = rq + 1) begin
      if (read_hot[rq]) begin
        read_head = read_head | sq_fetch_head_reg[rq];
        read_tail = read_tail | sq_tail_reg[rq];
        read_cqid = read_cqid | sq_cqid_reg[rq];
      end
      if (check_cq_hot[rq]) begin
        check_cq_free = check_cq_free | cq_free_reg[rq];
      end
    end
    for (rq = 1; rq < NQ; rq = rq + 1) begin
      if (read_hot[rq]) begin
        read_written = read_written | sq_written_reg[rq%NIOQ];
      end
    end
  end

  smb_qctx_pick u_pick (
      .clk               (clk),
      .rst_n             (rst_n),
      .qsc_stop          (qsc_stop),
      .qsc_clear         (clear_reg),
      .pick_valid        (pick_valid),
      .pick_qid          (pick_qid),
      .pick_urgent       (pick_urgent),
      .pick_max          (pick_max),
      .read_hot          (read_hot),
      .read_head         (read_head),
      .read_tail         (read_tail),
      .read_cqid         (read_cqid),
      .read_written      (read_written),
      .admin_sq_base     (admin_sq_base_reg),
      .admin_sq_size     (admin_sq_size_reg),
      .ctx_wr_en         (op_create_sq),
      .ctx_wr_index      (io_index(op_qid)),
      .ctx_wr_base       (op_base),
      .ctx_wr_size       (op_size),
      .ctx_wr_parity     (op_sq_parity),
      .check_qid         (check_qid),
      .check_cqid        (check_cqid),
      .check_cq_hot      (check_cq_hot),
      .check_open        (sq_created_reg[check_qid] && !sq_deleting_reg[check_qid] && !halt_reg),
      .check_cq_free     (check_cq_free),
      .tag_avail         (tag_avail),
      .admin_inflight    (admin_inflight),
      .urgent_active     (urgent_active_reg),
      .tags_ok_normal    (tags_ok_normal),
      .tags_ok_urgent    (tags_ok_urgent),
      .wb_valid          (wb_valid),
      .wb_go             (wb_go),
      .wb_block          (wb_block),
      .wb_head           (wb_head),
      .wb_count          (wb_count),
      .wb_wrap           (wb_wrap),
      .parity_error      (pick_parity),
      .pick_cancel_valid (pick_cancel_valid),
      .pick_cancel_urgent(pick_cancel_urgent),
      .fr_valid          (fr_valid),
      .fr_qid            (fr_qid),
      .fr_addr           (fr_addr),
      .fr_count          (fr_count),
      .fr_index          (fr_index),
      .fr_cqid           (fr_cqid),
      .fr_cq_hot         (fr_cq_hot),
      .fr_urgent         (fr_urgent)
  );

  // Reserve tags with every fetch request
  assign tag_rsv_valid = fr_valid;
  assign tag_rsv_qid   = fr_qid;
  assign tag_rsv_count = fr_count;

  // Check doorbells
  reg                   db1_valid_reg;
  reg                   db1_cq_reg;
  reg  [        QW-1:0] db1_qid_reg;
  reg  [          15:0] db1_value_reg;
  reg                   db2_valid_reg;
  reg                   db2_cq_reg;
  reg  [        QW-1:0] db2_qid_reg;
  reg  [        PW-1:0] db2_value_reg;
  reg                   db2_qid_ok_reg;
  reg                   db2_created_reg;
  reg                   db2_in_range_reg;
  reg                   db2_parity_reg;
  reg  [        QW-1:0] db2_event_qid_reg;
  reg  [        SW-1:0] db2_step_reg;
  reg  [        SW-1:0] db2_step_bypass_reg;
  reg  [        SW-1:0] db2_posted_reg;
  reg  [        SW-1:0] db2_posted_bypass_reg;
  reg  [        SW-1:0] db2_posted_plus_reg;
  reg  [        SW-1:0] db2_posted_plus_bypass_reg;
  reg                   post_valid_reg;
  reg  [        QW-1:0] post_qid_reg;
  reg  [        NQ-1:0] post_hot_reg;
  reg                   db2_bypass_reg;
  reg                   db_last_accept_reg;
  reg  [        QW-1:0] db1_row_reg;
  reg  [        NQ-1:0] db1_row_hot_reg;
  reg  [        NQ-1:0] db2_row_hot_reg;
  wire [SIZE_RAM_W-1:0] size_ram_rd_data;

  // Register the doorbell before the size read
  reg                   db0_valid_reg;
  reg                   db0_cq_reg;
  reg  [        QW-1:0] db0_qid_reg;
  reg  [          15:0] db0_value_reg;
  reg  [        PW-1:0] db1_head_reg;
  wire                  db_cq_apply;

  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      db0_valid_reg <= 1'b0;
    end else begin
      db0_valid_reg <= db_valid;
    end
    if (db_valid) begin
      db0_cq_reg    <= db_cq;
      db0_qid_reg   <= db_qid;
      db0_value_reg <= db_value;
    end
  end

  // Store queue sizes, SQs in the lower half and CQs in the upper half
  smb_ram_1r1w #(
      .DEPTH (2 * NIOQ),
      .WIDTH (SIZE_RAM_W),
      .ADDR_W(8)
  ) u_size_ram (
      .clk    (clk),
      .wr_en  (op_create_sq || op_create_cq),
      .wr_addr({op_create_cq, io_index(op_qid)}),
      .wr_data({op_size_parity, op_size}),
      .rd_en  (db0_valid_reg),
      .rd_addr({db0_cq_reg, io_index(db0_qid_reg)}),
      .rd_data(size_ram_rd_data)
  );

  // Count a posted CQE a cycle after its report. The host sees the entry
  // long after that, so no head doorbell can depend on the cycle.
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      post_valid_reg <= 1'b0;
      post_hot_reg   <= {NQ{1'b0}};
    end else begin
      post_valid_reg <= cq_post_valid;
      for (dq = 0; dq < NQ; dq = dq + 1) begin
        post_hot_reg[dq] <= cq_post_valid && (cq_post_qid == dq[QW-1:0]);
      end
    end
    if (cq_post_valid) begin
      post_qid_reg <= cq_post_qid;
    end
  end

  // Register the write and read its queue size
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      db1_valid_reg <= 1'b0;
    end else begin
      db1_valid_reg <= db0_valid_reg;
    end
    if (db0_valid_reg) begin
      db1_cq_reg    <= db0_cq_reg;
      db1_qid_reg   <= db0_qid_reg;
      db1_value_reg <= db0_value_reg;
    end
  end

  // Decode the row for the CQ head and posted count, row 0 for an id out of range
  always @(posedge clk) begin
    if (db0_valid_reg) begin
      db1_row_reg <= (db0_qid_reg <= LAST_QID) ? db0_qid_reg : {QW{1'b0}};
      for (dq = 0; dq < NQ; dq = dq + 1) begin
        db1_row_hot_reg[dq] <= (db0_qid_reg <= LAST_QID) ? (db0_qid_reg == dq[QW-1:0]) : (dq == 0);
      end
    end
  end

  // Read the CQ head a stage early, with the head that the doorbell two
  // ahead writes in this cycle
  wire [QW-1:0] db0_row = (db0_qid_reg <= LAST_QID) ? db0_qid_reg : {QW{1'b0}};
  wire db0_head_clear = (op_create_cq && (op_qid == db0_row)) ||
      (load_reg && (db0_row == {QW{1'b0}}));
  wire db0_head_ahead = db_cq_apply && (db2_qid_reg == db0_row);

  always @(posedge clk) begin
    if (db0_valid_reg) begin
      db1_head_reg <= db0_head_clear ? {PW{1'b0}} : db0_head_ahead ? db2_value_reg :
          cq_head_reg[db0_row];
    end
  end

  // Select the posted count of the row
  wire [PW-1:0] db1_head = db1_head_reg;
  reg  [SW-1:0] db1_posted_now;
  always @(*) begin
    db1_posted_now = {SW{1'b0}};
    for (dq = 0; dq < NQ; dq = dq + 1) begin
      if (db1_row_hot_reg[dq]) begin
        db1_posted_now = db1_posted_now | cq_posted_reg[dq];
      end
    end
  end

  wire db1_qid_ok = (db1_qid_reg <= LAST_QID);
  wire db1_admin = (db1_qid_reg == {QW{1'b0}});
  wire [QW-1:0] db1_row = db1_row_reg;
  wire db1_written = db1_cq_reg ? cq_written_reg[io_index(
      db1_row
  )] : sq_written_reg[io_index(
      db1_row
  )];
  wire [SW-1:0] db1_size = db1_admin ? (db1_cq_reg ? admin_cq_size_reg : admin_sq_size_reg) :
      size_ram_rd_data[SW-1:0];
  wire db1_parity = db1_qid_ok && !db1_admin && db1_written && (^size_ram_rd_data);
  wire db1_created = db1_qid_ok && (db1_cq_reg ? cq_created_reg[db1_row] : sq_created_reg[db1_row]);
  wire db1_in_range = (db1_value_reg[15:SW] == 2'b00) && (db1_value_reg[SW-1:0] <= db1_size);
  wire [SW-1:0] db1_entries = db1_size + 1'b1;
  wire [SW-1:0] db1_value = db1_value_reg[PW-1:0];

  // Compute the head advance against the flop and against the doorbell ahead.
  // The second form is used when the doorbell ahead, on the same CQ, is
  // accepted in the cycle that this one spends here. Both results lie below
  // 2^14, so the sums are taken modulo 2^14.
  wire [SW-1:0] db1_step_direct = db1_value - db1_head;
  wire [SW-1:0] db1_step_wrap = db1_value + db1_entries - db1_head;
  wire [SW-1:0] db1_step_bypass_direct = db1_value - db2_value_reg;
  wire [SW-1:0] db1_step_bypass_wrap = db1_value + db1_entries - db2_value_reg;
  wire db1_bypass = db2_valid_reg && db2_cq_reg && (db2_qid_reg == db1_qid_reg);

  // Take the step of the doorbell ahead from its bypass form when the one
  // before it was accepted
  wire db2_ahead = db2_bypass_reg && db_last_accept_reg;
  wire [SW-1:0] db2_step = db2_ahead ? db2_step_bypass_reg : db2_step_reg;

  // Read the posted count a cycle early, with this cycle's update, so that
  // the check in the next stage compares two registers. The doorbell ahead
  // is taken off in the bypass form, as for the head advance.
  wire db1_posted_clear = (op_create_cq && (op_qid == db1_row)) ||
      (load_reg && (db1_row == {QW{1'b0}}));
  wire db1_posted_add = post_valid_reg && (post_qid_reg == db1_row);
  wire db1_posted_more = cq_post_valid && (cq_post_qid == db1_row);
  wire [SW-1:0] db1_posted = db1_posted_clear ? {SW{1'b0}} :
      db1_posted_now + {{(SW - 1) {1'b0}}, db1_posted_add};

  // Add the next cycle's post too, for the doorbell's update
  wire [SW-1:0] db1_posted_bypass = db1_posted - db2_step;
  wire [SW-1:0] db1_posted_plus = db1_posted + {{(SW - 1) {1'b0}}, db1_posted_more};
  wire [SW-1:0] db1_posted_plus_bypass = db1_posted_bypass + {{(SW - 1) {1'b0}}, db1_posted_more};

  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      db2_valid_reg <= 1'b0;
    end else begin
      db2_valid_reg <= db1_valid_reg;
    end
    if (db1_valid_reg) begin
      db2_cq_reg <= db1_cq_reg;
      db2_qid_reg <= db1_row;
      db2_event_qid_reg <= db1_qid_reg;
      db2_value_reg <= db1_value;
      db2_qid_ok_reg <= db1_qid_ok;
      db2_created_reg <= db1_created;
      db2_in_range_reg <= db1_in_range;
      db2_parity_reg <= db1_parity;
      db2_bypass_reg <= db1_bypass;
      db2_step_reg <= (db1_value >= db1_head) ? db1_step_direct : db1_step_wrap;
      db2_step_bypass_reg <= (db1_value >= db2_value_reg) ? db1_step_bypass_direct :
          db1_step_bypass_wrap;
      db2_row_hot_reg <= db1_row_hot_reg;
      db2_posted_reg <= db1_posted;
      db2_posted_bypass_reg <= db1_posted_bypass;
      db2_posted_plus_reg <= db1_posted_plus;
      db2_posted_plus_bypass_reg <= db1_posted_plus_bypass;
    end
  end

  // Check and apply the doorbell
  wire [SW-1:0] db2_posted = db2_ahead ? db2_posted_bypass_reg : db2_posted_reg;
  wire db2_found = db2_qid_ok_reg && db2_created_reg;
  wire db2_value_ok = db2_in_range_reg && (!db2_cq_reg || (db2_step <= db2_posted));

  // Form the posted count of the doorbell's CQ after the step, from both forms
  // of the count and the step
  wire [SW-1:0] db2_posted_left = db2_posted_plus_reg - db2_step_reg;
  wire [SW-1:0] db2_posted_bypass_left = db2_posted_plus_bypass_reg - db2_step_bypass_reg;
  wire [SW-1:0] db2_posted_next = db2_ahead ? db2_posted_bypass_left : db2_posted_left;
  wire db2_accept = db2_valid_reg && db2_found && !db2_parity_reg && db2_value_ok;
  wire db_sq_apply = db2_accept && !db2_cq_reg;
  assign db_cq_apply = db2_accept && db2_cq_reg;
  wire db_cq_wake = db_cq_apply && (db2_step != {SW{1'b0}});
  wire db_event = db2_valid_reg && !db2_accept;
  wire [7:0] db_event_code = !db2_found ? `SMB_EVC_DB_INVALID_REG :
      db2_parity_reg ? `SMB_EVC_PARITY : `SMB_EVC_DB_INVALID_VALUE;

  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      db_last_accept_reg <= 1'b0;
    end else begin
      db_last_accept_reg <= db_cq_apply;
    end
  end

  // Track the SQ head reported in CQEs
  reg                   hd1_valid_reg;
  reg  [        QW-1:0] hd1_qid_reg;
  reg  [        PW-1:0] hd1_index_reg;
  reg  [        PW-1:0] sqhd_rd_value_reg;
  wire [SIZE_RAM_W-1:0] sqhd_ram_rd_data;

  smb_ram_1r1w #(
      .DEPTH (NIOQ),
      .WIDTH (SIZE_RAM_W),
      .ADDR_W(7)
  ) u_sqhd_ram (
      .clk    (clk),
      .wr_en  (op_create_sq),
      .wr_addr(io_index(op_qid)),
      .wr_data({op_size_parity, op_size}),
      .rd_en  (sqhd_valid),
      .rd_addr(io_index(sqhd_qid)),
      .rd_data(sqhd_ram_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      hd1_valid_reg <= 1'b0;
    end else begin
      hd1_valid_reg <= sqhd_valid && (sqhd_qid <= LAST_QID);
    end
    if (sqhd_valid) begin
      hd1_qid_reg   <= sqhd_qid;
      hd1_index_reg <= sqhd_index;
    end
  end

  wire hd1_admin = (hd1_qid_reg == {QW{1'b0}});
  wire [SW-1:0] hd1_size = hd1_admin ? admin_sq_size_reg : sqhd_ram_rd_data[SW-1:0];
  wire hd1_parity = hd1_valid_reg && !hd1_admin && sq_written_reg[io_index(
      hd1_qid_reg
  )] && (^sqhd_ram_rd_data);
  wire hd1_apply = hd1_valid_reg && !hd1_parity;
  wire [PW-1:0] hd1_next = (hd1_index_reg == hd1_size) ? {PW{1'b0}} : hd1_index_reg + 1'b1;

  // Read the head for a CQE
  always @(posedge clk) begin
    if (sqhd_rd_en) begin
      sqhd_rd_value_reg <= (sqhd_rd_qid <= LAST_QID) ? sq_cqe_head_reg[sqhd_rd_qid] : {PW{1'b0}};
    end
  end

  assign sqhd_rd_value = sqhd_rd_value_reg;

  // Read CQ contexts for smb_cq
  reg                 rd1_valid_reg;
  reg                 rd1_admin_reg;
  reg                 rd1_written_reg;
  reg  [      QW-1:0] rd1_qid_reg;
  reg  [      PW-1:0] rd1_head_reg;
  wire [CQ_RAM_W-1:0] cq_ram_rd_data;

  smb_ram_1r1w #(
      .DEPTH (NIOQ),
      .WIDTH (CQ_RAM_W),
      .ADDR_W(7)
  ) u_cq_ram (
      .clk    (clk),
      .wr_en  (op_create_cq),
      .wr_addr(io_index(op_qid)),
      .wr_data({op_cq_parity, op_base, op_size, op_vector, op_ien}),
      .rd_en  (cqctx_rd_en),
      .rd_addr(io_index(cqctx_rd_qid)),
      .rd_data(cq_ram_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rd1_valid_reg <= 1'b0;
    end else begin
      rd1_valid_reg <= cqctx_rd_en;
    end
    if (cqctx_rd_en) begin
      rd1_qid_reg <= cqctx_rd_qid;
      rd1_admin_reg <= (cqctx_rd_qid == {QW{1'b0}});
      rd1_written_reg <= (cqctx_rd_qid != {QW{1'b0}}) && (cqctx_rd_qid <= LAST_QID) &&
          cq_written_reg[io_index(
          cqctx_rd_qid
      )];
      rd1_head_reg <= (cqctx_rd_qid <= LAST_QID) ? cq_head_reg[cqctx_rd_qid] : {PW{1'b0}};
    end
  end

  // Return zeros for a CQ that was never written
  wire rd1_parity = rd1_valid_reg && rd1_written_reg && (^cq_ram_rd_data);
  wire [CQ_RAM_W-2:0] rd1_word = rd1_written_reg ? cq_ram_rd_data[CQ_RAM_W-2:0] :
      {(CQ_RAM_W - 1) {1'b0}};

  assign cqctx_base = rd1_admin_reg ? {admin_cq_base_reg, 12'd0} :
      {rd1_word[CQ_RAM_W-2-:BASE_W], 12'd0};
  assign cqctx_size = rd1_admin_reg ? admin_cq_size_reg : rd1_word[VW+1+:SW];
  assign cqctx_head = rd1_head_reg;
  assign cqctx_vector = rd1_admin_reg ? {VW{1'b0}} : rd1_word[1+:VW];
  assign cqctx_ien = rd1_admin_reg ? 1'b1 : rd1_word[0];

  // Return CQ room a cycle late, from dropped SQEs and from head doorbells,
  // and wake the SQs of that CQ in the same cycle. The free count only stays
  // low for one more cycle, and neither the fetch unit's drop pick nor the
  // doorbell check reaches the counter adders.
  reg          drop_valid_reg;
  reg [QW-1:0] drop_cqid_reg;
  reg [NQ-1:0] drop_hot_reg;
  reg          room_wake_reg;
  reg [QW-1:0] room_cqid_reg;
  reg [NQ-1:0] room_hot_reg;
  reg [SW-1:0] room_step_reg;

  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      drop_valid_reg <= 1'b0;
      drop_hot_reg   <= {NQ{1'b0}};
      room_wake_reg  <= 1'b0;
      room_hot_reg   <= {NQ{1'b0}};
    end else begin
      drop_valid_reg <= fetch_drop_valid;
      for (wq = 0; wq < NQ; wq = wq + 1) begin
        drop_hot_reg[wq] <= fetch_drop_valid && (fetch_drop_cqid == wq[QW-1:0]);
      end
      room_wake_reg <= db_cq_wake;
      room_hot_reg  <= db_cq_apply ? db2_row_hot_reg : {NQ{1'b0}};
    end
    if (fetch_drop_valid) begin
      drop_cqid_reg <= fetch_drop_cqid;
    end
    if (db_cq_apply) begin
      room_cqid_reg <= db2_qid_reg;
      room_step_reg <= db2_step;
    end
  end

  // Wake the SQs of CQs that gain room
  reg [NQ-1:0] sq_wake;
  always @(*) begin
    for (wq = 0; wq < NQ; wq = wq + 1) begin
      sq_wake[wq] = (drop_valid_reg && (sq_cqid_reg[wq] == drop_cqid_reg)) ||
          (room_wake_reg && (sq_cqid_reg[wq] == room_cqid_reg));
    end
    sq_wake[0] = sq_wake[0] || aer_return_valid;
  end

  // Reserve an admin CQ entry for a completed Asynchronous Event Request
  // The admin SQ is held from the arbiter for eight cycles first, so that no pick
  // in flight can reserve the same entry.
  localparam [3:0] AER_SETTLE = 4'd8;

  reg [3:0] aer_settle_reg;
  wire aer_grant = aer_rsv_valid && (aer_settle_reg == AER_SETTLE) && !qsc_stop &&
      (cq_free_reg[0] != {SW{1'b0}}) && !(fr_valid && (fr_cqid == {QW{1'b0}}));

  always @(posedge clk) begin
    if (!rst_n || qsc_clear || !aer_rsv_valid || aer_grant) begin
      aer_settle_reg <= 4'd0;
    end else if (aer_settle_reg != AER_SETTLE) begin
      aer_settle_reg <= aer_settle_reg + 4'd1;
    end
  end

  assign aer_rsv_grant = aer_grant;

  // Wake the SQ at write-back from its own CQ binding, which the pick
  // pipeline carries, rather than through a mux of the wake vector
  wire check_wake = (drop_valid_reg && (drop_cqid_reg == check_cqid)) ||
      (room_wake_reg && (room_cqid_reg == check_cqid)) ||
      (aer_return_valid && (check_cqid == {QW{1'b0}}));

  // Register the write-back. The fetch head, the mask and the block are
  // written together a cycle later, because each reaches every SQ, and the SQ
  // stays masked until then.
  reg wb1_valid_reg;
  reg wb1_go_reg;
  reg wb1_block_reg;
  reg [PW-1:0] wb1_head_reg;
  reg [CW-1:0] wb1_count_reg;
  reg wb1_wrap_reg;
  reg [QW-1:0] wb1_qid_reg;
  reg [QW-1:0] wb1_cqid_reg;

  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      wb1_valid_reg <= 1'b0;
    end else begin
      wb1_valid_reg <= wb_valid;
    end
    if (wb_valid) begin
      wb1_go_reg    <= wb_go;
      wb1_block_reg <= wb_block && !check_wake;
      wb1_head_reg  <= wb_head;
      wb1_count_reg <= wb_count;
      wb1_wrap_reg  <= wb_wrap;
      wb1_qid_reg   <= check_qid;
      wb1_cqid_reg  <= check_cqid;
    end
  end

  // Move the fetch head past the fetched entries, to 0 at the queue end
  wire [PW-1:0] wb1_head_next = wb1_wrap_reg ? {PW{1'b0}} :
      wb1_head_reg + {{(PW - CW) {1'b0}}, wb1_count_reg};

  wire wb1_wake = (drop_valid_reg && (drop_cqid_reg == wb1_cqid_reg)) ||
      (room_wake_reg && (room_cqid_reg == wb1_cqid_reg)) ||
      (aer_return_valid && (wb1_cqid_reg == {QW{1'b0}}));

  // Update SQ pointers and flags
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      sq_created_reg  <= {NQ{1'b0}};
      sq_deleting_reg <= {NQ{1'b0}};
      sq_masked_reg   <= {NQ{1'b0}};
      sq_blocked_reg  <= {NQ{1'b0}};
      sq_urgent_reg   <= {NQ{1'b0}};
      sq_high_reg     <= {NQ{1'b0}};
      sq_medium_reg   <= {NQ{1'b0}};
      sq_written_reg  <= {NIOQ{1'b0}};
      for (sq = 0; sq < NQ; sq = sq + 1) begin
        sq_tail_reg[sq]       <= {PW{1'b0}};
        sq_fetch_head_reg[sq] <= {PW{1'b0}};
        sq_cqe_head_reg[sq]   <= {PW{1'b0}};
        sq_cqid_reg[sq]       <= {QW{1'b0}};
      end
    end else begin
      sq_blocked_reg <= sq_blocked_reg & ~sq_wake;

      // Tail doorbell
      if (db_sq_apply) begin
        sq_tail_reg[db2_qid_reg] <= db2_value_reg;
      end

      // Head over entries delivered clean
      if (hd1_apply) begin
        sq_cqe_head_reg[hd1_qid_reg] <= hd1_next;
      end

      // Write back the fetch head and release the mask. A wake-up in either
      // cycle of the write-back wins over a new block.
      if (wb1_valid_reg) begin
        sq_masked_reg[wb1_qid_reg] <= 1'b0;
        if (wb1_go_reg) begin
          sq_fetch_head_reg[wb1_qid_reg] <= wb1_head_next;
        end
        if (wb1_block_reg && !wb1_wake) begin
          sq_blocked_reg[wb1_qid_reg] <= 1'b1;
        end
      end

      // Mask a new pick until its write-back
      if (pick_valid && pick_in_range) begin
        sq_masked_reg[pick_qid] <= 1'b1;
      end

      // Admin SQ
      if (load_reg) begin
        sq_created_reg[0]    <= 1'b1;
        sq_deleting_reg[0]   <= 1'b0;
        sq_blocked_reg[0]    <= 1'b0;
        sq_tail_reg[0]       <= {PW{1'b0}};
        sq_fetch_head_reg[0] <= {PW{1'b0}};
        sq_cqe_head_reg[0]   <= {PW{1'b0}};
        sq_cqid_reg[0]       <= {QW{1'b0}};
      end

      // Create, delete and free I/O SQs
      if (op_create_sq) begin
        sq_created_reg[op_qid]           <= 1'b1;
        sq_deleting_reg[op_qid]          <= 1'b0;
        sq_blocked_reg[op_qid]           <= 1'b0;
        sq_written_reg[io_index(op_qid)] <= 1'b1;
        sq_urgent_reg[op_qid]            <= (op_prio == `SMB_PRIO_URGENT);
        sq_high_reg[op_qid]              <= (op_prio == `SMB_PRIO_HIGH);
        sq_medium_reg[op_qid]            <= (op_prio == `SMB_PRIO_MEDIUM);
        sq_tail_reg[op_qid]              <= {PW{1'b0}};
        sq_fetch_head_reg[op_qid]        <= {PW{1'b0}};
        sq_cqe_head_reg[op_qid]          <= {PW{1'b0}};
        sq_cqid_reg[op_qid]              <= op_cqid;
      end
      if (op_delete_sq) begin
        sq_deleting_reg[op_qid] <= 1'b1;
      end
      if (op_free_sq) begin
        sq_created_reg[op_qid]  <= 1'b0;
        sq_deleting_reg[op_qid] <= 1'b0;
        sq_blocked_reg[op_qid]  <= 1'b0;
        sq_urgent_reg[op_qid]   <= 1'b0;
        sq_high_reg[op_qid]     <= 1'b0;
        sq_medium_reg[op_qid]   <= 1'b0;
      end
    end
  end

  // Count CQ room and posted entries. The doorbell's CQ takes its posted count
  // from the doorbell pipeline, so the check only selects it.
  wire [NQ*SW-1:0] cq_free_next;
  wire [NQ*SW-1:0] cq_posted_next;

  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_cq_count
      wire fetch_hit = fr_valid && fr_cq_hot[gq];
      wire doorbell_hit = db_cq_apply && db2_row_hot_reg[gq];
      wire [SW-1:0] free_room = (room_hot_reg[gq] ? room_step_reg : {SW{1'b0}}) +
          {{(SW - 1) {1'b0}}, drop_hot_reg[gq]};
      wire [SW-1:0] posted_base = cq_posted_reg[gq] + {{(SW - 1) {1'b0}}, post_hot_reg[gq]};

      wire aer_return_hit = aer_return_valid && (gq == 0);
      wire aer_grant_hit = aer_grant && (gq == 0);

      assign cq_free_next[gq*SW+:SW] = cq_free_reg[gq] + free_room -
          (fetch_hit ? {{(SW - CW) {1'b0}}, fr_count} : {SW{1'b0}}) +
          {{(SW - 1) {1'b0}}, aer_return_hit} - {{(SW - 1) {1'b0}}, aer_grant_hit};
      assign cq_posted_next[gq*SW+:SW] = doorbell_hit ? db2_posted_next : posted_base;
    end
  endgenerate

  // Count CQ entries
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      cq_created_reg <= {NQ{1'b0}};
      cq_written_reg <= {NIOQ{1'b0}};
      for (cq = 0; cq < NQ; cq = cq + 1) begin
        cq_head_reg[cq]   <= {PW{1'b0}};
        cq_posted_reg[cq] <= {SW{1'b0}};
        cq_free_reg[cq]   <= {SW{1'b0}};
      end
    end else begin
      for (cq = 0; cq < NQ; cq = cq + 1) begin
        cq_free_reg[cq]   <= cq_free_next[cq*SW+:SW];
        cq_posted_reg[cq] <= cq_posted_next[cq*SW+:SW];
      end

      // Host head doorbell
      if (db_cq_apply) begin
        cq_head_reg[db2_qid_reg] <= db2_value_reg;
      end

      // Admin CQ
      if (load_reg) begin
        cq_created_reg[0] <= 1'b1;
        cq_head_reg[0]    <= {PW{1'b0}};
        cq_posted_reg[0]  <= {SW{1'b0}};
        cq_free_reg[0]    <= {2'b00, aqa_acqs};
      end

      // Create and delete I/O CQs
      if (op_create_cq) begin
        cq_created_reg[op_qid]           <= 1'b1;
        cq_written_reg[io_index(op_qid)] <= 1'b1;
        cq_head_reg[op_qid]              <= {PW{1'b0}};
        cq_posted_reg[op_qid]            <= {SW{1'b0}};
        cq_free_reg[op_qid]              <= op_size;
      end
      if (op_delete_cq) begin
        cq_created_reg[op_qid] <= 1'b0;
      end
    end
  end

  // Load the admin pair and track the urgent class
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      admin_sq_base_reg <= {BASE_W{1'b0}};
      admin_sq_size_reg <= {SW{1'b0}};
      admin_cq_base_reg <= {BASE_W{1'b0}};
      admin_cq_size_reg <= {SW{1'b0}};
      urgent_active_reg <= 1'b0;
    end else begin
      if (load_reg) begin
        admin_sq_base_reg <= asq_base[63:12];
        admin_sq_size_reg <= {2'b00, aqa_asqs};
        admin_cq_base_reg <= acq_base[63:12];
        admin_cq_size_reg <= {2'b00, aqa_acqs};
      end
      urgent_active_reg <= (cc_ams == `SMB_AMS_WRR) && |(sq_created_reg & sq_urgent_reg);
    end
  end

  // Compare tail and fetch head in every cycle. A doorbell and a write-back of
  // the same SQ in one cycle then both land before the next compare.
  reg [NQ-1:0] sq_has_work;
  always @(*) begin
    for (hq = 0; hq < NQ; hq = hq + 1) begin
      sq_has_work[hq] = (sq_tail_reg[hq] != sq_fetch_head_reg[hq]);
    end
  end

  // Offer eligible SQs to the arbiter. The mailbox room of the admin SQ is
  // registered, and the pick pipeline sizes the fetch against the count of
  // its own cycle.
  reg admin_room_ok_reg;
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      admin_room_ok_reg <= 1'b0;
    end else begin
      admin_room_ok_reg <= (admin_inflight < MBX_DEPTH);
    end
  end

  wire [NQ-1:0] sq_ready = sq_created_reg & ~sq_deleting_reg & sq_has_work & ~sq_masked_reg &
      ~sq_blocked_reg & {NQ{!halt_reg}};

  assign sq_eligible   = {sq_ready[NQ-1:1], sq_ready[0] && admin_room_ok_reg && !aer_rsv_valid};
  assign sq_urgent     = sq_urgent_reg;
  assign sq_high       = sq_high_reg;
  assign sq_medium     = sq_medium_reg;
  assign sq_deleting   = sq_deleting_reg;
  assign urgent_active = urgent_active_reg;

  // Report doorbell and parity errors
  wire [   NEV-1:0] ev_src_valid;
  wire [NEV*EW-1:0] ev_src_data;

  assign ev_src_valid[EV_DB] = db_event;
  assign ev_src_data[EV_DB*EW+:EW] = event_record(
      db_event_code, db2_event_qid_reg, {18'd0, db2_value_reg}
  );
  assign ev_src_valid[EV_PICK] = pick_parity;
  assign ev_src_data[EV_PICK*EW+:EW] = event_record(`SMB_EVC_PARITY, check_qid, EV_PICK);
  assign ev_src_valid[EV_SQHD] = hd1_parity;
  assign ev_src_data[EV_SQHD*EW+:EW] = event_record(`SMB_EVC_PARITY, hd1_qid_reg, EV_SQHD);
  assign ev_src_valid[EV_CQCTX] = rd1_parity;
  assign ev_src_data[EV_CQCTX*EW+:EW] = event_record(`SMB_EVC_PARITY, rd1_qid_reg, EV_CQCTX);

  // Stop fetching after a context parity error until the queues are cleared
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      halt_reg <= 1'b0;
    end else if (|ev_src_valid[EV_CQCTX:EV_PICK] || (db_event && db2_found && db2_parity_reg)) begin
      halt_reg <= 1'b1;
    end
  end

  smb_qctx_event #(
      .NSRC(NEV)
  ) u_event (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(ev_src_valid),
      .src_data (ev_src_data),
      .ev_valid (ev_valid),
      .ev_data  (ev_data),
      .ev_lost  (ev_lost)
  );

endmodule
