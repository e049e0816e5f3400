// Tag pool, command context, admission and completion join

`include "smb_defs.vh"

module smb_ctag (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire [ `SMB_NNS*`SMB_NS_W-1:0] ns_table,
    input wire                           zoned_set,
    input wire [        `SMB_ZASL_W-1:0] zasl,
    input wire [            `SMB_NQ-1:0] sq_deleting,
    input wire [                    2:0] copy_ctrl,
    input wire [`SMB_NNS*`SMB_CPT_W-1:0] copy_table,

    // Tag reservation
    output wire [`SMB_TAGCNT_W-1:0] tag_avail,
    input  wire                     tag_rsv_valid,
    input  wire [   `SMB_QID_W-1:0] tag_rsv_qid,
    input  wire [  `SMB_FCNT_W-1:0] tag_rsv_count,
    input  wire                     fetch_drop_valid,
    input  wire [   `SMB_QID_W-1:0] fetch_drop_qid,
    output wire [      `SMB_NQ-1:0] sq_inflight_nz,
    output wire [`SMB_TAGCNT_W-1:0] admin_inflight,

    // Entries from fetch
    input  wire                   sqe_valid,
    output wire                   sqe_ready,
    input  wire [ `SMB_SQE_W-1:0] sqe_data,
    input  wire [ `SMB_QID_W-1:0] sqe_qid,
    input  wire [`SMB_QPTR_W-1:0] sqe_index,
    input  wire [ `SMB_QID_W-1:0] sqe_cqid,
    input  wire                   sqe_urgent,

    // Admin mailbox
    output wire                  mbx_valid,
    output wire [`SMB_TAG_W-1:0] mbx_tag,
    output wire [`SMB_SQE_W-1:0] mbx_sqe,
    input  wire                  mbx_pop_valid,
    input  wire [`SMB_TAG_W-1:0] mbx_pop_tag,

    // Admin CQ entries of Asynchronous Event Requests
    output wire aer_return_valid,
    output wire aer_rsv_valid,
    input  wire aer_rsv_grant,

    // Command descriptors
    output wire                   cmd_valid,
    input  wire                   cmd_ready,
    output wire [`SMB_DESC_W-1:0] cmd_desc,
    output wire                   cmd_write,

    // Descriptors taken or shown on the back-end stream
    input wire                     sent_valid,
    input wire [   `SMB_TAG_W-1:0] sent_tag,
    input wire                     sent_write,
    input wire                     sent_urgent,
    input wire                     dd_shown_valid,
    input wire [   `SMB_TAG_W-1:0] dd_shown_tag,
    input wire [`SMB_STATUS_W-1:0] dd_shown_status,

    // Transfer queues
    output wire                 h2dq_valid,
    input  wire                 h2dq_ready,
    output wire [`SMB_XF_W-1:0] h2dq_xfer,
    output wire                 d2hq_valid,
    input  wire                 d2hq_ready,
    output wire [`SMB_XF_W-1:0] d2hq_xfer,

    // Copies
    output wire                 cpq_valid,
    input  wire                 cpq_ready,
    output wire [`SMB_XF_W-1:0] cpq_xfer,
    output wire [`SMB_CP_W-1:0] cpq_copy,

    // Firmware moves and completions
    input  wire                     fwm_valid,
    output wire [              1:0] fwm_ready,
    input  wire [   `SMB_TAG_W-1:0] fwm_tag,
    input  wire                     fwm_dir,
    input  wire [ `SMB_BYTES_W-1:0] fwm_offset,
    input  wire [ `SMB_BYTES_W-1:0] fwm_len,
    input  wire [ `SMB_BYTES_W-1:0] fwm_buflen,
    output wire                     mvd_valid,
    output wire [   `SMB_TAG_W-1:0] mvd_tag,
    output wire [`SMB_STATUS_W-1:0] mvd_status,
    input  wire                     fwc_valid,
    output wire                     fwc_ready,
    input  wire [   `SMB_TAG_W-1:0] fwc_tag,
    input  wire [`SMB_STATUS_W-1:0] fwc_status,
    input  wire [             31:0] fwc_dw0,

    // Abort
    input  wire                  abr_valid,
    output wire                  abr_ready,
    input  wire [`SMB_QID_W-1:0] abr_sqid,
    input  wire [`SMB_CID_W-1:0] abr_cid,
    output wire                  abs_valid,
    output wire                  abs_found,

    // Command timeouts
    input wire                  tmo_valid,
    input wire [`SMB_TAG_W-1:0] tmo_tag,

    // Stop of a found or timed-out command
    output wire                     stop_valid,
    output wire [   `SMB_TAG_W-1:0] stop_tag,
    output wire [`SMB_STATUS_W-1:0] stop_status,

    // Join events
    input wire                     bec_valid,
    input wire [   `SMB_TAG_W-1:0] bec_tag,
    input wire [`SMB_STATUS_W-1:0] bec_status,
    input wire [             63:0] bec_lba,
    input wire                     h2d_done_valid,
    input wire [   `SMB_TAG_W-1:0] h2d_done_tag,
    input wire [`SMB_STATUS_W-1:0] h2d_done_status,
    input wire                     h2d_done_move,
    input wire                     d2h_done_valid,
    input wire [   `SMB_TAG_W-1:0] d2h_done_tag,
    input wire [`SMB_STATUS_W-1:0] d2h_done_status,
    input wire                     d2h_done_move,
    input wire                     cpe_valid,
    input wire [   `SMB_TAG_W-1:0] cpe_tag,
    input wire [`SMB_STATUS_W-1:0] cpe_status,

    // Completions to smb_cq
    output wire                     cpl_valid,
    input  wire                     cpl_ready,
    output wire [   `SMB_TAG_W-1:0] cpl_tag,
    output wire [   `SMB_QID_W-1:0] cpl_sqid,
    output wire [   `SMB_QID_W-1:0] cpl_cqid,
    output wire [   `SMB_CID_W-1:0] cpl_cid,
    output wire [`SMB_STATUS_W-1:0] cpl_status,
    output wire [             31:0] cpl_dw0,
    output wire                     cpl_lba,
    input  wire                     tag_free_valid,
    input  wire [   `SMB_TAG_W-1:0] tag_free_tag,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);


  localparam TAG_W = `SMB_TAG_W;
  localparam CNT_W = `SMB_TAGCNT_W;
  localparam QID_W = `SMB_QID_W;
  localparam ST_W = `SMB_STATUS_W;
  localparam MOVE_W = `SMB_TAG_W + 3 * `SMB_BYTES_W;

  wire stop = qsc_stop;

  // Levels not needed here
  wire [CNT_W-1:0] h2d_urgent_count;
  wire [CNT_W-1:0] h2d_normal_count;
  wire [CNT_W-1:0] d2h_urgent_count;
  wire [CNT_W-1:0] d2h_normal_count;

  // Admission, the discard, the completion pick, the Abort ready and the held outputs
  // follow the quiesce a cycle late, because the stop has a wide fan-out and no port may
  // wait for it. A unit that takes an output in the first cycle of a quiesce drops it,
  // and the clear empties the rest. This is the only registered copy of the stop.
  reg stop_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stop_seen_reg <= 1'b0;
    end else begin
      stop_seen_reg <= stop;
    end
  end

  // Hold every ready low from the second cycle of a reset through the first cycle after
  // it, so that no output depends on rst_n
  reg run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  // Register the join's reset apart from run_reg, so that its large tree stays off the
  // readies and valids gated by run_reg. The clear is folded in only so that synthesis
  // does not merge the two flops. It repeats a reset the clear has already made.
  reg join_rst_n_reg;

  always @(posedge clk) begin
    join_rst_n_reg <= rst_n && !qsc_clear;
  end

  // Decode and check entries
  wire                    tag_ready;
  wire                    cmd_room;
  wire                    admit;
  wire [  `SMB_SQE_W-1:0] adm_sqe;
  wire [       QID_W-1:0] adm_qid;
  wire [       QID_W-1:0] adm_cqid;
  wire                    adm_urgent;
  wire [             1:0] adm_kind;
  wire                    adm_rw;
  wire                    adm_append;
  wire                    adm_place;
  wire                    adm_zone;
  wire                    adm_copy;
  wire [            14:0] adm_zdw;
  wire [`SMB_BYTES_W-1:0] adm_bytes;
  wire                    adm_piremap;
  wire                    adm_admin;
  wire                    adm_aer;
  wire                    adm_error;
  wire [        ST_W-1:0] adm_status;
  wire                    adm_meta;
  wire                    adm_tuple16;
  wire [`SMB_NSIDX_W-1:0] adm_nsidx;
  wire                    adm_lba4k;
  wire [             1:0] adm_pitype;
  wire [  `SMB_PIF_W-1:0] adm_pif;
  wire [  `SMB_STS_W-1:0] adm_sts;
  wire                    adm_stc;
  wire [  `SMB_SRT_W-1:0] adm_srt;
  wire                    admit_busy;

  smb_ctag_admit u_admit (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (qsc_clear),
      .run        (run_reg),
      .stop_seen  (stop_seen_reg),
      .ns_table   (ns_table),
      .zoned_set  (zoned_set),
      .zasl       (zasl),
      .copy_ctrl  (copy_ctrl),
      .copy_table (copy_table),
      .sqe_valid  (sqe_valid),
      .sqe_ready  (sqe_ready),
      .sqe_data   (sqe_data),
      .sqe_qid    (sqe_qid),
      .sqe_cqid   (sqe_cqid),
      .sqe_urgent (sqe_urgent),
      .tag_ready  (tag_ready),
      .cmd_room   (cmd_room),
      .admit      (admit),
      .adm_sqe    (adm_sqe),
      .adm_qid    (adm_qid),
      .adm_cqid   (adm_cqid),
      .adm_urgent (adm_urgent),
      .adm_kind   (adm_kind),
      .adm_rw     (adm_rw),
      .adm_append (adm_append),
      .adm_place  (adm_place),
      .adm_zone   (adm_zone),
      .adm_copy   (adm_copy),
      .adm_zdw    (adm_zdw),
      .adm_bytes  (adm_bytes),
      .adm_piremap(adm_piremap),
      .adm_admin  (adm_admin),
      .adm_aer    (adm_aer),
      .adm_error  (adm_error),
      .adm_status (adm_status),
      .adm_meta   (adm_meta),
      .adm_tuple16(adm_tuple16),
      .adm_nsidx  (adm_nsidx),
      .adm_lba4k  (adm_lba4k),
      .adm_pitype (adm_pitype),
      .adm_pif    (adm_pif),
      .adm_sts    (adm_sts),
      .adm_stc    (adm_stc),
      .adm_srt    (adm_srt),
      .busy       (admit_busy)
  );

  // Mark a Receive for the zero fill of its record
  wire                 adm_receive = adm_zone && (adm_kind == `SMB_KIND_READ);

  // Tag pool
  wire [`SMB_NTAG-1:0] aer_tags;
  wire                 detach_valid = mbx_pop_valid && aer_tags[mbx_pop_tag] && !stop;
  wire [    TAG_W-1:0] new_tag;

  smb_ctag_pool u_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (qsc_clear),
      .tag_rsv_valid   (tag_rsv_valid),
      .tag_rsv_qid     (tag_rsv_qid),
      .tag_rsv_count   (tag_rsv_count),
      .fetch_drop_valid(fetch_drop_valid),
      .fetch_drop_qid  (fetch_drop_qid),
      .alloc_valid     (admit),
      .alloc_qid       (adm_qid),
      .alloc_ready     (tag_ready),
      .alloc_tag       (new_tag),
      .detach_valid    (detach_valid),
      .detach_tag      (mbx_pop_tag),
      .tag_free_valid  (tag_free_valid),
      .tag_free_tag    (tag_free_tag),
      .tag_avail       (tag_avail),
      .sq_inflight_nz  (sq_inflight_nz),
      .admin_inflight  (admin_inflight)
  );

  // Build the command descriptor
  reg [`SMB_DESC_W-1:0] desc;

  always @(*) begin
    desc = {`SMB_DESC_W{1'b0}};
    desc[`SMB_DESC_TYPE] = `SMB_DT_CMD;
    desc[`SMB_DESC_TAG] = new_tag;
    desc[`SMB_DESC_OPC] = adm_sqe[`SMB_SQE_OPC];
    desc[`SMB_DESC_NSID] = adm_nsidx;
    desc[`SMB_DESC_LBA4K] = adm_lba4k;
    desc[`SMB_DESC_PITYPE] = adm_pitype;
    desc[`SMB_DESC_URGENT] = adm_urgent;
    desc[`SMB_DESC_META] = adm_meta;
    desc[`SMB_DESC_TUPLE16] = adm_tuple16;
    desc[`SMB_DESC_PIF] = adm_pif;
    desc[`SMB_DESC_STS] = adm_sts;
    desc[`SMB_DESC_PIREMAP] = adm_piremap;
    if (adm_rw) begin
      desc[`SMB_DESC_FUA]  = adm_sqe[`SMB_SQE_FUA];
      desc[`SMB_DESC_SLBA] = adm_sqe[`SMB_SQE_SLBA];
      desc[`SMB_DESC_NLB]  = adm_sqe[`SMB_SQE_NLB];
    end
    // Put the dword count and CDW13 of Zone Management over NLB and the format fields
    if (adm_zone) begin
      desc[`SMB_DESC_SLBA]   = adm_sqe[`SMB_SQE_SLBA];
      desc[`SMB_DESC_ZDW]    = adm_zdw;
      desc[`SMB_DESC_ZCDW13] = adm_sqe[`SMB_SQE_ZCDW13];
    end
  end

  // Count room from the FIFO level, because its own ready also carries rst_n. Three places
  // and the output register hold four descriptors. The Write
  // kind travels beside the descriptor, so that the host-to-device push follows the kind
  // and not the opcode value.
  wire send_cmd = admit && !adm_admin && !adm_error && !adm_copy;
  wire cmd_fifo_valid;
  wire cmd_fifo_ready;
  wire [`SMB_DESC_W:0] cmd_fifo_data;
  wire cmd_in_ready;
  wire [2:0] cmd_count;
  wire cmd_stage_valid;
  wire cmd_out_write;

  assign cmd_room = (cmd_count != 3'd3);

  smb_fifo #(
      .WIDTH(`SMB_DESC_W + 1),
      .DEPTH(3),
      .PTR_W(2)
  ) u_cmd (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_clear),
      .in_valid (send_cmd),
      .in_ready (cmd_in_ready),
      .in_data  ({adm_kind == `SMB_KIND_WRITE, desc}),
      .out_valid(cmd_fifo_valid),
      .out_ready(cmd_fifo_ready),
      .out_data (cmd_fifo_data),
      .count    (cmd_count)
  );

  // Offer descriptors from a register, so the port sees no FIFO read multiplexer
  smb_ctag_stage #(
      .WIDTH(`SMB_DESC_W + 1)
  ) u_cmd_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_clear),
      .in_valid (cmd_fifo_valid),
      .in_ready (cmd_fifo_ready),
      .in_data  (cmd_fifo_data),
      .out_valid(cmd_stage_valid),
      .out_ready(cmd_ready && !stop_seen_reg),
      .out_data ({cmd_out_write, cmd_desc})
  );

  assign cmd_valid = cmd_stage_valid && !stop_seen_reg;
  assign cmd_write = cmd_out_write;

  // Send admin entries to the mailbox
  assign mbx_valid = admit && adm_admin;
  assign mbx_tag = new_tag;
  assign mbx_sqe = adm_sqe;

  // An Asynchronous Event Request gives back its admin CQ entry as it enters the mailbox,
  // and leaves the admin count when firmware pops it
  assign aer_return_valid = admit && adm_aer;

  // Queue transfers, urgent lane ahead of the normal lane
  // A Write joins its queue only once the back end has taken its descriptor on m_desc, as
  // smb_be reports it, so no data moves and no data-done leaves ahead of the command.
  wire             push_write = sent_valid && sent_write;
  wire             push_urgent = sent_urgent;
  wire [TAG_W-1:0] push_tag = sent_tag;
  wire             rdq_valid;
  wire [TAG_W-1:0] rdq_tag;
  wire             rdq_urgent;
  reg              rdq_valid_reg;
  reg  [TAG_W-1:0] rdq_tag_reg;
  reg              rdq_urgent_reg;
  wire             h2d_urgent_valid;
  wire             h2d_urgent_ready;
  wire [TAG_W-1:0] h2d_urgent_tag;
  wire             h2d_normal_valid;
  wire             h2d_normal_ready;
  wire [TAG_W-1:0] h2d_normal_tag;
  wire             d2h_urgent_valid;
  wire             d2h_urgent_ready;
  wire [TAG_W-1:0] d2h_urgent_tag;
  wire             d2h_normal_valid;
  wire             d2h_normal_ready;
  wire [TAG_W-1:0] d2h_normal_tag;

  smb_ctag_tagq u_h2d_urgent (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (qsc_clear),
      .push_valid(push_write && push_urgent),
      .push_tag  (push_tag),
      .out_valid (h2d_urgent_valid),
      .out_ready (h2d_urgent_ready),
      .out_tag   (h2d_urgent_tag),
      .count     (h2d_urgent_count)
  );

  smb_ctag_tagq u_h2d_normal (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (qsc_clear),
      .push_valid(push_write && !push_urgent),
      .push_tag  (push_tag),
      .out_valid (h2d_normal_valid),
      .out_ready (h2d_normal_ready),
      .out_tag   (h2d_normal_tag),
      .count     (h2d_normal_count)
  );

  smb_ctag_tagq u_d2h_urgent (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (qsc_clear),
      .push_valid(rdq_valid_reg && rdq_urgent_reg),
      .push_tag  (rdq_tag_reg),
      .out_valid (d2h_urgent_valid),
      .out_ready (d2h_urgent_ready),
      .out_tag   (d2h_urgent_tag),
      .count     (d2h_urgent_count)
  );

  smb_ctag_tagq u_d2h_normal (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (qsc_clear),
      .push_valid(rdq_valid_reg && !rdq_urgent_reg),
      .push_tag  (rdq_tag_reg),
      .out_valid (d2h_normal_valid),
      .out_ready (d2h_normal_ready),
      .out_tag   (d2h_normal_tag),
      .count     (d2h_normal_count)
  );

  // Queue Copies in admission order. A Copy sends no descriptor, so its tag goes on the
  // queue at admission.
  wire [CNT_W-1:0] copy_count;
  wire             copy_head_valid;
  wire             copy_head_ready;
  wire [TAG_W-1:0] copy_head_tag;

  smb_ctag_tagq u_copy_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (qsc_clear),
      .push_valid(admit && adm_copy && !adm_error),
      .push_tag  (new_tag),
      .out_valid (copy_head_valid),
      .out_ready (copy_head_ready),
      .out_tag   (copy_head_tag),
      .count     (copy_count)
  );

  // Register Reads passed on by the join before they enter their lane
  // The join decides from bec_tag, so the lane's RAM and count stay off that port path.
  // A stop mark in the cycle between is caught when the record reaches the port.
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      rdq_valid_reg <= 1'b0;
    end else begin
      rdq_valid_reg <= rdq_valid;
    end
  end

  always @(posedge clk) begin
    if (rdq_valid) begin
      rdq_tag_reg    <= rdq_tag;
      rdq_urgent_reg <= rdq_urgent;
    end
  end

  // Queue firmware moves and forward their move-done
  wire              h2d_move_valid;
  wire              h2d_move_ready;
  wire [MOVE_W-1:0] h2d_move;
  wire              d2h_move_valid;
  wire              d2h_move_ready;
  wire [MOVE_W-1:0] d2h_move;

  smb_ctag_move u_move (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (qsc_clear),
      .run            (run_reg),
      .fwm_valid      (fwm_valid),
      .fwm_ready      (fwm_ready),
      .fwm_tag        (fwm_tag),
      .fwm_dir        (fwm_dir),
      .fwm_offset     (fwm_offset),
      .fwm_len        (fwm_len),
      .fwm_buflen     (fwm_buflen),
      .h2d_move_valid (h2d_move_valid),
      .h2d_move_ready (h2d_move_ready),
      .h2d_move       (h2d_move),
      .d2h_move_valid (d2h_move_valid),
      .d2h_move_ready (d2h_move_ready),
      .d2h_move       (d2h_move),
      .h2d_done_valid (h2d_done_valid),
      .h2d_done_tag   (h2d_done_tag),
      .h2d_done_status(h2d_done_status),
      .h2d_done_move  (h2d_done_move),
      .d2h_done_valid (d2h_done_valid),
      .d2h_done_tag   (d2h_done_tag),
      .d2h_done_status(d2h_done_status),
      .d2h_done_move  (d2h_done_move),
      .mvd_valid      (mvd_valid),
      .mvd_tag        (mvd_tag),
      .mvd_status     (mvd_status)
  );

  // Store the context and build transfer records
  wire                 xfer_h2dq_valid;
  wire                 xfer_h2dq_ready;
  wire [`SMB_XF_W-1:0] xfer_h2dq_xfer;
  wire                 xfer_d2hq_valid;
  wire                 xfer_d2hq_ready;
  wire [`SMB_XF_W-1:0] xfer_d2hq_xfer;
  wire                 parity_error;
  wire [    TAG_W-1:0] parity_tag;
  wire [    QID_W-1:0] parity_qid;
  wire                 xfer_busy;
  wire                 copy_room;
  wire                 copy_record_valid;
  wire [`SMB_XF_W-1:0] copy_record_xfer;
  wire [`SMB_CP_W-1:0] copy_record_copy;

  smb_ctag_xfer u_xfer (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (qsc_clear),
      .stop            (stop),
      .stop_seen       (stop_seen_reg),
      .ctx_wr_en       (admit),
      .ctx_wr_tag      (new_tag),
      .ctx_wr_sqe      (adm_sqe),
      .ctx_wr_sqid     (adm_qid),
      .ctx_wr_urgent   (adm_urgent),
      .ctx_wr_lba4k    (adm_lba4k),
      .ctx_wr_meta     (adm_meta),
      .ctx_wr_tuple16  (adm_tuple16),
      .ctx_wr_pitype   (adm_pitype),
      .ctx_wr_pif      (adm_pif),
      .ctx_wr_sts      (adm_sts),
      .ctx_wr_stc      (adm_stc),
      .ctx_wr_srt      (adm_srt),
      .ctx_wr_zone     (adm_zone),
      .ctx_wr_zfill    (adm_receive),
      .ctx_wr_bytes    (adm_bytes),
      .ctx_wr_copy     (adm_copy),
      .ctx_wr_nsidx    (adm_nsidx),
      .bec_valid       (bec_valid),
      .bec_tag         (bec_tag),
      .bec_lba         (bec_lba),
      .h2d_urgent_valid(h2d_urgent_valid),
      .h2d_urgent_ready(h2d_urgent_ready),
      .h2d_urgent_tag  (h2d_urgent_tag),
      .h2d_move_valid  (h2d_move_valid),
      .h2d_move_ready  (h2d_move_ready),
      .h2d_move_tag    (h2d_move[MOVE_W-1-:TAG_W]),
      .h2d_move_offset (h2d_move[2*`SMB_BYTES_W+:`SMB_BYTES_W]),
      .h2d_move_len    (h2d_move[`SMB_BYTES_W+:`SMB_BYTES_W]),
      .h2d_move_total  (h2d_move[0+:`SMB_BYTES_W]),
      .h2d_normal_valid(h2d_normal_valid),
      .h2d_normal_ready(h2d_normal_ready),
      .h2d_normal_tag  (h2d_normal_tag),
      .d2h_urgent_valid(d2h_urgent_valid),
      .d2h_urgent_ready(d2h_urgent_ready),
      .d2h_urgent_tag  (d2h_urgent_tag),
      .d2h_move_valid  (d2h_move_valid),
      .d2h_move_ready  (d2h_move_ready),
      .d2h_move_tag    (d2h_move[MOVE_W-1-:TAG_W]),
      .d2h_move_offset (d2h_move[2*`SMB_BYTES_W+:`SMB_BYTES_W]),
      .d2h_move_len    (d2h_move[`SMB_BYTES_W+:`SMB_BYTES_W]),
      .d2h_move_total  (d2h_move[0+:`SMB_BYTES_W]),
      .d2h_normal_valid(d2h_normal_valid),
      .d2h_normal_ready(d2h_normal_ready),
      .d2h_normal_tag  (d2h_normal_tag),
      .cp_head_valid   (copy_head_valid),
      .cp_head_ready   (copy_head_ready),
      .cp_head_tag     (copy_head_tag),
      .cp_room         (copy_room),
      .h2dq_valid      (xfer_h2dq_valid),
      .h2dq_ready      (xfer_h2dq_ready),
      .h2dq_xfer       (xfer_h2dq_xfer),
      .d2hq_valid      (xfer_d2hq_valid),
      .d2hq_ready      (xfer_d2hq_ready),
      .d2hq_xfer       (xfer_d2hq_xfer),
      .cpr_valid       (copy_record_valid),
      .cpr_xfer        (copy_record_xfer),
      .cpr_copy        (copy_record_copy),
      .parity_error    (parity_error),
      .parity_tag      (parity_tag),
      .parity_qid      (parity_qid),
      .busy            (xfer_busy)
  );

  // Abort lookup and stop marks
  wire adm_match;
  wire adm_unindexed;
  wire mark_valid;
  wire [TAG_W-1:0] mark_tag;
  wire mark_ok;
  wire mark_place;
  wire [TAG_W-1:0] hold_tag;
  wire hold_done;
  wire hold_placed;
  wire tmo_ok;
  wire [`SMB_NTAG-1:0] stopped;
  wire abort_stop_valid;
  wire [TAG_W-1:0] abort_stop_tag;
  wire [`SMB_NTAG-1:0] halted;

  // Repeat stops and merge them with Abort and timeout stops
  wire skip_valid;
  wire [TAG_W-1:0] skip_tag;

  smb_ctag_stop u_stop (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (qsc_clear),
      .stop            (stop),
      .stop_seen       (stop_seen_reg),
      .halted          (halted),
      .stopped         (stopped),
      .xfer_h2dq_valid (xfer_h2dq_valid),
      .xfer_h2dq_ready (xfer_h2dq_ready),
      .xfer_h2dq_xfer  (xfer_h2dq_xfer),
      .xfer_d2hq_valid (xfer_d2hq_valid),
      .xfer_d2hq_ready (xfer_d2hq_ready),
      .xfer_d2hq_xfer  (xfer_d2hq_xfer),
      .h2dq_valid      (h2dq_valid),
      .h2dq_ready      (h2dq_ready),
      .h2dq_xfer       (h2dq_xfer),
      .d2hq_valid      (d2hq_valid),
      .d2hq_ready      (d2hq_ready),
      .d2hq_xfer       (d2hq_xfer),
      .mark_valid      (mark_valid),
      .mark_tag        (mark_tag),
      .skip_valid      (skip_valid),
      .skip_tag        (skip_tag),
      .abort_stop_valid(abort_stop_valid),
      .abort_stop_tag  (abort_stop_tag),
      .tmo_valid       (tmo_valid),
      .tmo_tag         (tmo_tag),
      .tmo_ok          (tmo_ok),
      .stop_valid      (stop_valid),
      .stop_tag        (stop_tag),
      .stop_status     (stop_status)
  );

  // Offer Copies to smb_copy, and complete here those stopped while queued
  wire             copy_skip_valid;
  wire [TAG_W-1:0] copy_skip_tag;

  smb_ctag_copy u_copy (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (qsc_clear),
      .stop_seen  (stop_seen_reg),
      .halted     (halted),
      .sq_deleting(sq_deleting),
      .mark_valid (mark_valid),
      .mark_tag   (mark_tag),
      .tmo_valid  (tmo_valid),
      .tmo_tag    (tmo_tag),
      .in_valid   (copy_record_valid),
      .in_xfer    (copy_record_xfer),
      .in_copy    (copy_record_copy),
      .room       (copy_room),
      .cpq_valid  (cpq_valid),
      .cpq_ready  (cpq_ready),
      .cpq_xfer   (cpq_xfer),
      .cpq_copy   (cpq_copy),
      .skip_valid (copy_skip_valid),
      .skip_tag   (copy_skip_tag)
  );

  // Register Read data-done events before the join decodes their tag
  // A Read's data-done comes after its back-end completion and is its last event, so one
  // cycle of delay only moves its completion. Write data-done is not delayed, because its
  // order against the back-end completion picks the status. Move-done goes straight to the
  // move unit's own FIFO.
  reg              d2h_done_valid_reg;
  reg  [TAG_W-1:0] d2h_done_tag_reg;
  reg  [ ST_W-1:0] d2h_done_status_reg;
  wire             d2h_done_cmd = d2h_done_valid && !d2h_done_move;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      d2h_done_valid_reg <= 1'b0;
    end else begin
      d2h_done_valid_reg <= d2h_done_cmd;
    end
  end

  always @(posedge clk) begin
    if (d2h_done_cmd) begin
      d2h_done_tag_reg    <= d2h_done_tag;
      d2h_done_status_reg <= d2h_done_status;
    end
  end

  // Register Copy completions, which write the join's status memory
  // A Copy's completion is its last event, so one cycle of delay only moves its CQE, and
  // the register keeps the port off the memory's write pins.
  reg             cpe_valid_reg;
  reg [TAG_W-1:0] cpe_tag_reg;
  reg [ ST_W-1:0] cpe_status_reg;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      cpe_valid_reg <= 1'b0;
    end else begin
      cpe_valid_reg <= cpe_valid;
    end
  end

  always @(posedge clk) begin
    if (cpe_valid) begin
      cpe_tag_reg    <= cpe_tag;
      cpe_status_reg <= cpe_status;
    end
  end

  // Join completion events
  // The join is reset from a register, so rst_n reaches none of its flops. Its valids are
  // held low while run is low, because its reset comes a cycle late.
  wire join_busy;
  wire join_cpl_valid;
  wire join_aer_rsv_valid;

  assign cpl_valid     = join_cpl_valid && run_reg;
  assign aer_rsv_valid = join_aer_rsv_valid && run_reg;

  assign fwc_ready     = run_reg;

  smb_ctag_join u_join (
      .clk            (clk),
      .rst_n          (join_rst_n_reg),
      .clear          (qsc_clear),
      .stop_seen      (stop_seen_reg),
      .sq_deleting    (sq_deleting),
      .adm_valid      (admit),
      .adm_tag        (new_tag),
      .adm_kind       (adm_kind),
      .adm_append     (adm_append),
      .adm_place      (adm_place),
      .adm_copy       (adm_copy),
      .adm_urgent     (adm_urgent),
      .adm_error      (adm_error),
      .adm_status     (adm_status),
      .adm_sqid       (adm_qid),
      .adm_cqid       (adm_cqid),
      .adm_cid        (adm_sqe[`SMB_SQE_CID]),
      .adm_stop       (adm_match),
      .adm_aer        (adm_aer),
      .mark_valid     (mark_valid),
      .mark_tag       (mark_tag),
      .mark_ok        (mark_ok),
      .mark_place     (mark_place),
      .hold_tag       (hold_tag),
      .hold_done      (hold_done),
      .hold_placed    (hold_placed),
      .tmo_valid      (tmo_valid && !stop),
      .tmo_tag        (tmo_tag),
      .tmo_ok         (tmo_ok),
      .skip_valid     (skip_valid),
      .skip_tag       (skip_tag),
      .copy_skip_valid(copy_skip_valid),
      .copy_skip_tag  (copy_skip_tag),
      .halted         (halted),
      .stopped        (stopped),
      .aer            (aer_tags),
      .bec_valid      (bec_valid),
      .bec_tag        (bec_tag),
      .bec_status     (bec_status),
      .h2d_valid      (dd_shown_valid),
      .h2d_tag        (dd_shown_tag),
      .h2d_status     (dd_shown_status),
      .d2h_valid      (d2h_done_valid_reg),
      .d2h_tag        (d2h_done_tag_reg),
      .d2h_status     (d2h_done_status_reg),
      .fwc_valid      (fwc_valid && fwc_ready),
      .fwc_tag        (fwc_tag),
      .fwc_status     (fwc_status),
      .fwc_dw0        (fwc_dw0),
      .cpe_valid      (cpe_valid_reg),
      .cpe_tag        (cpe_tag_reg),
      .cpe_status     (cpe_status_reg),
      .rdq_valid      (rdq_valid),
      .rdq_tag        (rdq_tag),
      .rdq_urgent     (rdq_urgent),
      .cpl_valid      (join_cpl_valid),
      .cpl_ready      (cpl_ready && run_reg),
      .cpl_tag        (cpl_tag),
      .cpl_sqid       (cpl_sqid),
      .cpl_cqid       (cpl_cqid),
      .cpl_cid        (cpl_cid),
      .cpl_status     (cpl_status),
      .cpl_dw0        (cpl_dw0),
      .cpl_lba        (cpl_lba),
      .aer_rsv_valid  (join_aer_rsv_valid),
      .aer_rsv_grant  (aer_rsv_grant),
      .busy           (join_busy)
  );

  // Look up CIDs for Abort
  smb_ctag_cid u_cid (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (qsc_clear),
      .stop         (stop),
      .stop_seen    (stop_seen_reg),
      .run          (run_reg),
      .rsv_valid    (tag_rsv_valid),
      .rsv_qid      (tag_rsv_qid),
      .rsv_count    (tag_rsv_count),
      .drop_valid   (fetch_drop_valid),
      .drop_qid     (fetch_drop_qid),
      .adm_valid    (admit),
      .adm_index    (!adm_error),
      .adm_tag      (new_tag),
      .adm_sqid     (adm_qid),
      .adm_cid      (adm_sqe[`SMB_SQE_CID]),
      .adm_match    (adm_match),
      .adm_unindexed(adm_unindexed),
      .free_valid   (tag_free_valid),
      .free_tag     (tag_free_tag),
      .abr_valid    (abr_valid),
      .abr_ready    (abr_ready),
      .abr_sqid     (abr_sqid),
      .abr_cid      (abr_cid),
      .abs_valid    (abs_valid),
      .abs_found    (abs_found),
      .stop_valid   (abort_stop_valid),
      .stop_tag     (abort_stop_tag),
      .mark_valid   (mark_valid),
      .mark_tag     (mark_tag),
      .mark_ok      (mark_ok),
      .mark_place   (mark_place),
      .hold_tag     (hold_tag),
      .hold_done    (hold_done),
      .hold_placed  (hold_placed)
  );

  // Report events, a parity error takes the slot from an admission event
  localparam [7:0] EVC_PARITY = `SMB_EVC_PARITY;
  localparam [7:0] EVC_ADMIT = `SMB_EVC_ADMIT_ERROR;
  localparam [7:0] EVC_UNINDEXED = `SMB_EVC_CID_UNINDEXED;

  reg                 ev_valid_reg;
  reg [`SMB_EV_W-1:0] ev_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_reg <= 1'b0;
      ev_data_reg  <= {`SMB_EV_W{1'b0}};
    end else begin
      ev_valid_reg <= parity_error || (admit && adm_error) || adm_unindexed;
      if (parity_error) begin
        ev_data_reg <= {32'd0, 6'd0, parity_tag, parity_qid, EVC_PARITY};
      end else if (admit && adm_error) begin
        ev_data_reg <= {{(32 - ST_W) {1'b0}}, adm_status, 6'd0, new_tag, adm_qid, EVC_ADMIT};
      end else if (adm_unindexed) begin
        ev_data_reg <= {
          {(32 - `SMB_CID_W) {1'b0}}, adm_sqe[`SMB_SQE_CID], 6'd0, new_tag, adm_qid, EVC_UNINDEXED
        };
      end
    end
  end

  assign ev_valid = ev_valid_reg;
  assign ev_data  = ev_data_reg;

  // Inputs and levels not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{
    sqe_index,
    cmd_in_ready,
    h2d_urgent_count,
    h2d_normal_count,
    d2h_urgent_count,
    d2h_normal_count,
    copy_count
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Count every event taken and not yet acted on, Copy completions and move results included
  assign idle = !admit_busy && !xfer_busy && !join_busy && !d2h_done_valid_reg && !rdq_valid_reg &&
      !cpe_valid_reg && !mvd_valid;

endmodule
