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

  // Error-log sources
  localparam EV_DB = 0;
  localparam EV_PICK = 1;
  localparam EV_SQHD = 2;
  localparam EV_CQCTX = 3;
  localparam NEV = 4;

  integer rq;

  // Read the bit of one queue
  // Rows past the last queue fold onto it, so the index always stays inside the vector.
  function row_bit;
    input [NQ-1:0] bits;
    input [QW-1:0] row;
    begin
      row_bit = row[QW-1] ? bits[NQ-1] : bits[{1'b0, row[QW-2:0]}];
    end
  endfunction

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

  // Ignore the aligned base bits and the drop SQ
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   unused_inputs = ^{asq_base[11:0], acq_base[11:0], fetch_drop_qid};
  /* verilator lint_on UNUSEDSIGNAL */

  // Admin pair and flags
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
  wire [      NQ*QW-1:0] sq_cqid_flat;

  // Queue state
  wire [         NQ-1:0] sq_created;
  wire [         NQ-1:0] sq_masked;
  wire [       NIOQ-1:0] sq_written;
  wire [         NQ-1:0] cq_created;
  wire [       NIOQ-1:0] cq_written;
  wire [      NQ*PW-1:0] cq_head;
  wire [      NQ*SW-1:0] cq_posted;
  wire [      NQ*SW-1:0] cq_free;

  // Checked doorbell
  wire                   db_sq_apply;
  wire                   db_cq_apply;
  wire                   db_cq_wake;
  wire [         QW-1:0] db2_qid;
  wire [         PW-1:0] db2_value;
  wire [         SW-1:0] db2_step;
  wire [         NQ-1:0] db2_row_hot;
  wire [         SW-1:0] db2_posted_next;
  wire [         NQ-1:0] post_hot;
  wire                   db_event;
  wire [            7:0] db_event_code;
  wire [         QW-1:0] db2_event_qid;
  wire [           15:0] db2_event_value;
  wire                   db2_found;
  wire                   db2_parity;

  // Returned CQ room
  wire                   drop_valid;
  wire [         QW-1:0] drop_cqid;
  wire                   room_wake;
  wire [         QW-1:0] room_cqid;

  // Context parity
  wire                   sqhd_parity;
  wire [         QW-1:0] sqhd_parity_qid;
  wire                   cqctx_parity;
  wire [         QW-1:0] cqctx_parity_qid;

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

  // Hold the readies low from the second cycle of a reset through the first cycle after it
  reg run_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  smb_qctx_qop u_qop (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run_reg),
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
      .sq_masked      (sq_masked),
      .sq_created     (sq_created),
      .cq_created     (cq_created),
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
  wire [PW-1:0] read_head;
  wire [PW-1:0] read_tail;
  wire [QW-1:0] read_cqid;
  wire          read_written;
  reg  [SW-1:0] check_cq_free;

  // Read the free count of the picked SQ's CQ through a one-hot row
  always @(*) begin
    check_cq_free = {SW{1'b0}};
    for (rq = 0; rq < NQ; rq = rq + 1) begin
      if (check_cq_hot[rq]) begin
        check_cq_free = check_cq_free | cq_free[rq*SW+:SW];
      end
    end
  end

  wire check_open = row_bit(sq_created, check_qid) && !row_bit(sq_deleting, check_qid) && !halt_reg;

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
      .ctx_wr_index      (op_qid[6:0]),
      .ctx_wr_base       (op_base),
      .ctx_wr_size       (op_size),
      .ctx_wr_parity     (op_sq_parity),
      .check_qid         (check_qid),
      .check_cqid        (check_cqid),
      .check_cq_hot      (check_cq_hot),
      .check_open        (check_open),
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
  smb_qctx_doorbell u_doorbell (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear_reg),
      .admin_load     (load_reg),
      .db_valid       (db_valid),
      .db_cq          (db_cq),
      .db_qid         (db_qid),
      .db_value       (db_value),
      .op_create_sq   (op_create_sq),
      .op_create_cq   (op_create_cq),
      .op_qid         (op_qid),
      .op_size        (op_size),
      .op_size_parity (op_size_parity),
      .cq_post_valid  (cq_post_valid),
      .cq_post_qid    (cq_post_qid),
      .post_hot       (post_hot),
      .sq_created     (sq_created),
      .cq_created     (cq_created),
      .sq_written     (sq_written),
      .cq_written     (cq_written),
      .admin_sq_size  (admin_sq_size_reg),
      .admin_cq_size  (admin_cq_size_reg),
      .cq_head        (cq_head),
      .cq_posted      (cq_posted),
      .db_sq_apply    (db_sq_apply),
      .db_cq_apply    (db_cq_apply),
      .db_cq_wake     (db_cq_wake),
      .db2_qid        (db2_qid),
      .db2_value      (db2_value),
      .db2_step       (db2_step),
      .db2_row_hot    (db2_row_hot),
      .db2_posted_next(db2_posted_next),
      .db_event       (db_event),
      .db_event_code  (db_event_code),
      .db2_event_qid  (db2_event_qid),
      .db2_event_value(db2_event_value),
      .db2_found      (db2_found),
      .db2_parity     (db2_parity)
  );

  // Hold the SQ pointers and flags
  smb_qctx_sq u_sq (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear_reg),
      .admin_load      (load_reg),
      .halt            (halt_reg),
      .pick_valid      (pick_valid),
      .pick_qid        (pick_qid),
      .read_hot        (read_hot),
      .read_head       (read_head),
      .read_tail       (read_tail),
      .read_cqid       (read_cqid),
      .read_written    (read_written),
      .wb_valid        (wb_valid),
      .wb_go           (wb_go),
      .wb_block        (wb_block),
      .wb_head         (wb_head),
      .wb_count        (wb_count),
      .wb_wrap         (wb_wrap),
      .check_qid       (check_qid),
      .check_cqid      (check_cqid),
      .drop_valid      (drop_valid),
      .drop_cqid       (drop_cqid),
      .room_wake       (room_wake),
      .room_cqid       (room_cqid),
      .aer_return_valid(aer_return_valid),
      .db_sq_apply     (db_sq_apply),
      .db2_qid         (db2_qid),
      .db2_value       (db2_value),
      .op_create_sq    (op_create_sq),
      .op_delete_sq    (op_delete_sq),
      .op_free_sq      (op_free_sq),
      .op_qid          (op_qid),
      .op_size         (op_size),
      .op_size_parity  (op_size_parity),
      .op_cqid         (op_cqid),
      .op_prio         (op_prio),
      .admin_sq_size   (admin_sq_size_reg),
      .sqhd_valid      (sqhd_valid),
      .sqhd_qid        (sqhd_qid),
      .sqhd_index      (sqhd_index),
      .sqhd_rd_en      (sqhd_rd_en),
      .sqhd_rd_qid     (sqhd_rd_qid),
      .sqhd_rd_value   (sqhd_rd_value),
      .sqhd_parity     (sqhd_parity),
      .sqhd_parity_qid (sqhd_parity_qid),
      .admin_inflight  (admin_inflight),
      .aer_rsv_valid   (aer_rsv_valid),
      .sq_eligible     (sq_eligible),
      .sq_urgent       (sq_urgent),
      .sq_high         (sq_high),
      .sq_medium       (sq_medium),
      .sq_created      (sq_created),
      .sq_deleting     (sq_deleting),
      .sq_masked       (sq_masked),
      .sq_written      (sq_written),
      .sq_cqid_flat    (sq_cqid_flat)
  );

  // Hold the CQ contexts and counts
  smb_qctx_cq u_cq (
      .clk             (clk),
      .rst_n           (rst_n),
      .qsc_stop        (qsc_stop),
      .qsc_clear       (qsc_clear),
      .clear           (clear_reg),
      .admin_load      (load_reg),
      .aqa_acqs        (aqa_acqs),
      .admin_cq_base   (admin_cq_base_reg),
      .admin_cq_size   (admin_cq_size_reg),
      .op_create_cq    (op_create_cq),
      .op_delete_cq    (op_delete_cq),
      .op_qid          (op_qid),
      .op_base         (op_base),
      .op_size         (op_size),
      .op_vector       (op_vector),
      .op_ien          (op_ien),
      .op_cq_parity    (op_cq_parity),
      .fr_valid        (fr_valid),
      .fr_count        (fr_count),
      .fr_cqid         (fr_cqid),
      .fr_cq_hot       (fr_cq_hot),
      .fetch_drop_valid(fetch_drop_valid),
      .fetch_drop_cqid (fetch_drop_cqid),
      .db_cq_apply     (db_cq_apply),
      .db_cq_wake      (db_cq_wake),
      .db2_qid         (db2_qid),
      .db2_value       (db2_value),
      .db2_step        (db2_step),
      .db2_row_hot     (db2_row_hot),
      .db2_posted_next (db2_posted_next),
      .post_hot        (post_hot),
      .drop_valid      (drop_valid),
      .drop_cqid       (drop_cqid),
      .room_wake       (room_wake),
      .room_cqid       (room_cqid),
      .aer_return_valid(aer_return_valid),
      .aer_rsv_valid   (aer_rsv_valid),
      .aer_rsv_grant   (aer_rsv_grant),
      .cqctx_rd_en     (cqctx_rd_en),
      .cqctx_rd_qid    (cqctx_rd_qid),
      .cqctx_base      (cqctx_base),
      .cqctx_size      (cqctx_size),
      .cqctx_head      (cqctx_head),
      .cqctx_vector    (cqctx_vector),
      .cqctx_ien       (cqctx_ien),
      .cqctx_parity    (cqctx_parity),
      .cqctx_parity_qid(cqctx_parity_qid),
      .cq_created      (cq_created),
      .cq_written      (cq_written),
      .cq_head         (cq_head),
      .cq_posted       (cq_posted),
      .cq_free         (cq_free)
  );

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
      urgent_active_reg <= (cc_ams == `SMB_AMS_WRR) && |(sq_created & sq_urgent);
    end
  end

  assign urgent_active = urgent_active_reg;

  // Report doorbell and parity errors
  wire [   NEV-1:0] ev_src_valid;
  wire [NEV*EW-1:0] ev_src_data;

  assign ev_src_valid[EV_DB] = db_event;
  assign ev_src_data[EV_DB*EW+:EW] = event_record(
      db_event_code, db2_event_qid, {16'd0, db2_event_value}
  );
  assign ev_src_valid[EV_PICK] = pick_parity;
  assign ev_src_data[EV_PICK*EW+:EW] = event_record(`SMB_EVC_PARITY, check_qid, EV_PICK);
  assign ev_src_valid[EV_SQHD] = sqhd_parity;
  assign ev_src_data[EV_SQHD*EW+:EW] = event_record(`SMB_EVC_PARITY, sqhd_parity_qid, EV_SQHD);
  assign ev_src_valid[EV_CQCTX] = cqctx_parity;
  assign ev_src_data[EV_CQCTX*EW+:EW] = event_record(`SMB_EVC_PARITY, cqctx_parity_qid, EV_CQCTX);

  // Stop fetching after a context parity error until the queues are cleared
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      halt_reg <= 1'b0;
    end else if (|ev_src_valid[EV_CQCTX:EV_PICK] || (db_event && db2_found && db2_parity)) begin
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

