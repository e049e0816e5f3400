// Tag pool, command context, admission and completion join

`include "smb_defs.vh"

module smb_ctag (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire [`SMB_NNS*`SMB_NS_W-1:0] ns_table,
    input wire [           `SMB_NQ-1:0] sq_deleting,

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

    // Transfer queues
    output wire                 h2dq_valid,
    input  wire                 h2dq_ready,
    output wire [`SMB_XF_W-1:0] h2dq_xfer,
    output wire                 d2hq_valid,
    input  wire                 d2hq_ready,
    output wire [`SMB_XF_W-1:0] d2hq_xfer,

    // Firmware moves and completions
    input  wire                     fwm_valid,
    output wire                     fwm_ready,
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
    input wire                     h2d_done_valid,
    input wire [   `SMB_TAG_W-1:0] h2d_done_tag,
    input wire [`SMB_STATUS_W-1:0] h2d_done_status,
    input wire                     h2d_done_move,
    input wire                     d2h_done_valid,
    input wire [   `SMB_TAG_W-1:0] d2h_done_tag,
    input wire [`SMB_STATUS_W-1:0] d2h_done_status,
    input wire                     d2h_done_move,

    // Completions to smb_cq
    output wire                     cpl_valid,
    input  wire                     cpl_ready,
    output wire [   `SMB_TAG_W-1:0] cpl_tag,
    output wire [   `SMB_QID_W-1:0] cpl_sqid,
    output wire [   `SMB_QID_W-1:0] cpl_cqid,
    output wire [   `SMB_CID_W-1:0] cpl_cid,
    output wire [`SMB_STATUS_W-1:0] cpl_status,
    output wire [             31:0] cpl_dw0,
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
  localparam DONE_W = `SMB_TAG_W + `SMB_STATUS_W;

  // Command kinds, shared with the join
  localparam [1:0] KIND_FLUSH = 2'd0;
  localparam [1:0] KIND_WRITE = 2'd1;
  localparam [1:0] KIND_READ = 2'd2;
  localparam [1:0] KIND_ADMIN = 2'd3;

  wire stop = qsc_stop;

  // Levels and readies not needed here
  wire [2:0] cmd_count;
  wire [CNT_W-1:0] h2d_urgent_count;
  wire [CNT_W-1:0] h2d_normal_count;
  wire [CNT_W-1:0] d2h_urgent_count;
  wire [CNT_W-1:0] d2h_normal_count;
  wire [2:0] h2d_move_count;
  wire [2:0] d2h_move_count;
  wire [3:0] h2d_mvd_count;
  wire [3:0] d2h_mvd_count;
  wire h2d_mvd_ready;
  wire d2h_mvd_ready;


  // Decode fields in stage 1
  reg s1_valid_reg;
  reg [`SMB_SQE_W-1:0] s1_sqe_reg;
  reg [QID_W-1:0] s1_qid_reg;
  reg [QID_W-1:0] s1_cqid_reg;
  reg s1_urgent_reg;

  wire [7:0] s1_opc = s1_sqe_reg[`SMB_SQE_OPC];
  wire s1_admin = (s1_qid_reg == {QID_W{1'b0}});
  wire s1_rw = (s1_opc == `SMB_OPC_READ) || (s1_opc == `SMB_OPC_WRITE);
  wire s1_opc_ok = s1_rw || (s1_opc == `SMB_OPC_FLUSH);
  wire [31:0] s1_nsid = s1_sqe_reg[`SMB_SQE_NSID];
  wire s1_nsid_in_range = (s1_nsid != 32'd0) && (s1_nsid <= `SMB_NNS);
  wire [`SMB_NSIDX_W-1:0] s1_nsidx = s1_nsid[`SMB_NSIDX_W-1:0] - 1'b1;
  wire [`SMB_NS_W-1:0] s1_ns = ns_table[s1_nsidx*`SMB_NS_W+:`SMB_NS_W];
  wire s1_ns_ok = s1_nsid_in_range && s1_ns[`SMB_NS_VALID];
  wire s1_lba4k = s1_ns[`SMB_NS_LBA4K];
  wire [1:0] s1_pitype = s1_ns[`SMB_NS_PITYPE];
  wire [16:0] s1_blocks = {1'b0, s1_sqe_reg[`SMB_SQE_NLB]} + 17'd1;
  wire [28:0] s1_bytes = s1_lba4k ? {s1_blocks, 12'd0} : {3'd0, s1_blocks, 9'd0};
  wire [64:0] s1_lba_end = {1'b0, s1_sqe_reg[`SMB_SQE_SLBA]} + {48'd0, s1_blocks};

  wire [1:0] s1_psdt = s1_sqe_reg[`SMB_SQE_PSDT];
  wire s1_mptr_dword_bad = (s1_psdt == `SMB_PSDT_PRP) && (s1_sqe_reg[129:128] != 2'd0);
  wire s1_mptr_qword_bad = (s1_psdt == `SMB_PSDT_SGL_MSGL) && (s1_sqe_reg[130:128] != 3'd0);

  reg [ST_W-1:0] s1_status;
  reg [1:0] s1_kind;

  // Run the checks that need no sums, first failure wins
  always @(*) begin
    s1_status = `SMB_ST_SUCCESS;
    if (!s1_admin) begin
      if (!s1_opc_ok) begin
        s1_status = `SMB_ST_INVALID_OPCODE;
      end else if (s1_sqe_reg[`SMB_SQE_FUSE] != 2'd0) begin
        s1_status = `SMB_ST_INVALID_FIELD;
      end else if (!s1_ns_ok) begin
        s1_status = `SMB_ST_INVALID_NS;
      end
    end
  end

  always @(*) begin
    if (s1_admin) begin
      s1_kind = KIND_ADMIN;
    end else if (s1_opc == `SMB_OPC_WRITE) begin
      s1_kind = KIND_WRITE;
    end else if (s1_opc == `SMB_OPC_READ) begin
      s1_kind = KIND_READ;
    end else begin
      s1_kind = KIND_FLUSH;
    end
  end

  // Register stage 2
  reg s2_valid_reg;
  reg [`SMB_SQE_W-1:0] s2_sqe_reg;
  reg [QID_W-1:0] s2_qid_reg;
  reg [QID_W-1:0] s2_cqid_reg;
  reg s2_urgent_reg;
  reg [1:0] s2_kind_reg;
  reg s2_rw_reg;
  reg [ST_W-1:0] s2_early_status_reg;
  reg s2_mdts_bad_reg;
  reg s2_psdt_bad_reg;
  reg s2_prp_reg;
  reg s2_prp1_bad_reg;
  reg s2_mptr_bad_reg;
  reg s2_ms8_reg;
  reg [64:0] s2_lba_end_reg;
  reg [63:0] s2_ns_size_reg;
  reg [`SMB_NSIDX_W-1:0] s2_nsidx_reg;
  reg s2_lba4k_reg;
  reg [1:0] s2_pitype_reg;
  reg [`SMB_BYTES_W-1:0] s2_bytes_reg;

  wire [`SMB_BYTES_W:0] s2_span = {7'd0, s2_sqe_reg[203:192]} + {1'b0, s2_bytes_reg};
  wire s2_prp2_needed = (s2_span > 19'd4096);
  wire s2_prp2_page = (s2_span <= 19'd8192);
  wire s2_prp2_bad = s2_prp_reg && s2_prp2_needed &&
      (s2_prp2_page ? (s2_sqe_reg[267:256] != 12'd0) : (s2_sqe_reg[257:256] != 2'd0));
  wire s2_lba_bad = (s2_lba_end_reg > {1'b0, s2_ns_size_reg});

  reg [ST_W-1:0] s2_status;

  // Check range, length and pointers
  always @(*) begin
    s2_status = s2_early_status_reg;
    if (s2_rw_reg && (s2_early_status_reg == `SMB_ST_SUCCESS)) begin
      if (s2_lba_bad) begin
        s2_status = `SMB_ST_LBA_RANGE;
      end else if (s2_mdts_bad_reg || s2_psdt_bad_reg) begin
        s2_status = `SMB_ST_INVALID_FIELD;
      end else if (s2_prp1_bad_reg || s2_prp2_bad) begin
        s2_status = `SMB_ST_PRP_OFFSET;
      end else if (s2_mptr_bad_reg) begin
        s2_status = `SMB_ST_INVALID_FIELD;
      end
    end
  end

  wire                 s2_error = (s2_status != `SMB_ST_SUCCESS);
  wire                 s2_admin = (s2_kind_reg == KIND_ADMIN);

  // Tag pool
  wire [`SMB_NTAG-1:0] aer_tags;
  wire                 detach_valid = mbx_pop_valid && aer_tags[mbx_pop_tag] && !stop;
  wire                 tag_ready;
  wire [    TAG_W-1:0] new_tag;

  // Advance the stages, a quiesce discards entries without a tag
  wire                 cmd_room;
  // Admission, the discard and the held outputs follow the quiesce a cycle late,
  // because the stop has a wide fan-out and no port may wait for it. A unit that takes
  // an output in the first cycle of a quiesce drops it, and the clear empties the rest.
  reg                  stop_seen_reg;
  wire                 s2_go = stop_seen_reg || (tag_ready && cmd_room);
  wire                 s2_load = !s2_valid_reg || s2_go;
  wire                 s1_load = !s1_valid_reg || s2_load;
  wire                 admit = s2_valid_reg && tag_ready && cmd_room && !stop_seen_reg;

  assign sqe_ready = rst_n && s1_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      stop_seen_reg <= 1'b0;
    end else begin
      stop_seen_reg <= stop;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      if (s1_load) begin
        s1_valid_reg <= sqe_valid;
      end
      if (s2_load) begin
        s2_valid_reg <= s1_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (s1_load && sqe_valid) begin
      s1_sqe_reg    <= sqe_data;
      s1_qid_reg    <= sqe_qid;
      s1_cqid_reg   <= sqe_cqid;
      s1_urgent_reg <= sqe_urgent;
    end
    if (s2_load && s1_valid_reg) begin
      s2_sqe_reg <= s1_sqe_reg;
      s2_qid_reg <= s1_qid_reg;
      s2_cqid_reg <= s1_cqid_reg;
      s2_urgent_reg <= s1_urgent_reg;
      s2_kind_reg <= s1_kind;
      s2_rw_reg <= s1_rw && !s1_admin;
      s2_early_status_reg <= s1_status;
      s2_mdts_bad_reg <= (s1_bytes > `SMB_MDTS_BYTES);
      s2_psdt_bad_reg <= (s1_psdt == 2'b11);
      s2_prp_reg <= (s1_psdt == `SMB_PSDT_PRP);
      s2_prp1_bad_reg <= (s1_psdt == `SMB_PSDT_PRP) && (s1_sqe_reg[193:192] != 2'd0);
      s2_mptr_bad_reg <= s1_ns[`SMB_NS_MS8] && (s1_mptr_dword_bad || s1_mptr_qword_bad);
      s2_ms8_reg <= s1_ns[`SMB_NS_MS8];
      s2_lba_end_reg <= s1_lba_end;
      s2_ns_size_reg <= s1_ns[`SMB_NS_SIZE];
      s2_nsidx_reg <= s1_nsidx;
      s2_lba4k_reg <= s1_lba4k;
      s2_pitype_reg <= s1_pitype;
      s2_bytes_reg <= s1_bytes[`SMB_BYTES_W-1:0];
    end
  end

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
      .alloc_qid       (s2_qid_reg),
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
    desc[`SMB_DESC_OPC] = s2_sqe_reg[`SMB_SQE_OPC];
    desc[`SMB_DESC_NSID] = s2_nsidx_reg;
    desc[`SMB_DESC_LBA4K] = s2_lba4k_reg;
    desc[`SMB_DESC_PITYPE] = s2_pitype_reg;
    desc[`SMB_DESC_URGENT] = s2_urgent_reg;
    if (s2_rw_reg) begin
      desc[`SMB_DESC_FUA]  = s2_sqe_reg[`SMB_SQE_FUA];
      desc[`SMB_DESC_SLBA] = s2_sqe_reg[`SMB_SQE_SLBA];
      desc[`SMB_DESC_NLB]  = s2_sqe_reg[`SMB_SQE_NLB];
    end
  end

  wire send_cmd = admit && !s2_admin && !s2_error;
  wire cmd_out_valid;

  smb_fifo #(
      .WIDTH(`SMB_DESC_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_cmd (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_clear),
      .in_valid (send_cmd),
      .in_ready (cmd_room),
      .in_data  (desc),
      .out_valid(cmd_out_valid),
      .out_ready(cmd_ready && !stop_seen_reg),
      .out_data (cmd_desc),
      .count    (cmd_count)
  );

  assign cmd_valid = cmd_out_valid && !stop_seen_reg;

  // Send admin entries to the mailbox
  assign mbx_valid = admit && s2_admin;
  assign mbx_tag   = new_tag;
  assign mbx_sqe   = s2_sqe_reg;

  // An Asynchronous Event Request gives back its admin CQ entry as it enters the mailbox,
  // and leaves the admin count when firmware pops it
  wire s2_aer = s2_admin && (s2_sqe_reg[`SMB_SQE_OPC] == `SMB_OPC_ADMIN_AER);

  assign aer_return_valid = admit && s2_aer;

  // Queue transfers, urgent lane ahead of the normal lane
  // A Write joins its queue only once the back end has taken the descriptor,
  // so its data-done can never reach the back end ahead of the command.
  wire             cmd_take = cmd_valid && cmd_ready;
  wire             push_write = cmd_take && (cmd_desc[`SMB_DESC_OPC] == `SMB_OPC_WRITE);
  wire             push_urgent = cmd_desc[`SMB_DESC_URGENT];
  wire [TAG_W-1:0] push_tag = cmd_desc[`SMB_DESC_TAG];
  wire             rdq_valid;
  wire [TAG_W-1:0] rdq_tag;
  wire             rdq_urgent;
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
      .push_valid(rdq_valid && rdq_urgent),
      .push_tag  (rdq_tag),
      .out_valid (d2h_urgent_valid),
      .out_ready (d2h_urgent_ready),
      .out_tag   (d2h_urgent_tag),
      .count     (d2h_urgent_count)
  );

  smb_ctag_tagq u_d2h_normal (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (qsc_clear),
      .push_valid(rdq_valid && !rdq_urgent),
      .push_tag  (rdq_tag),
      .out_valid (d2h_normal_valid),
      .out_ready (d2h_normal_ready),
      .out_tag   (d2h_normal_tag),
      .count     (d2h_normal_count)
  );

  // Queue firmware moves
  wire              h2d_move_in_ready;
  wire              d2h_move_in_ready;
  wire              h2d_move_valid;
  wire              h2d_move_ready;
  wire [MOVE_W-1:0] h2d_move;
  wire              d2h_move_valid;
  wire              d2h_move_ready;
  wire [MOVE_W-1:0] d2h_move;

  assign fwm_ready = fwm_dir ? h2d_move_in_ready : d2h_move_in_ready;

  // The whole buffer ends at the move's end unless firmware gives its length
  wire [`SMB_BYTES_W-1:0] fwm_total = (fwm_buflen == {`SMB_BYTES_W{1'b0}}) ?
      (fwm_offset + fwm_len) : fwm_buflen;

  smb_fifo #(
      .WIDTH(MOVE_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_h2d_move (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_clear),
      .in_valid (fwm_valid && fwm_dir),
      .in_ready (h2d_move_in_ready),
      .in_data  ({fwm_tag, fwm_offset, fwm_len, fwm_total}),
      .out_valid(h2d_move_valid),
      .out_ready(h2d_move_ready),
      .out_data (h2d_move),
      .count    (h2d_move_count)
  );

  smb_fifo #(
      .WIDTH(MOVE_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_d2h_move (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_clear),
      .in_valid (fwm_valid && !fwm_dir),
      .in_ready (d2h_move_in_ready),
      .in_data  ({fwm_tag, fwm_offset, fwm_len, fwm_total}),
      .out_valid(d2h_move_valid),
      .out_ready(d2h_move_ready),
      .out_data (d2h_move),
      .count    (d2h_move_count)
  );

  // Store the context and build transfer records
  wire             xfer_h2dq_valid;
  wire             xfer_h2dq_ready;
  wire             xfer_d2hq_valid;
  wire             xfer_d2hq_ready;
  wire             parity_error;
  wire [TAG_W-1:0] parity_tag;
  wire [QID_W-1:0] parity_qid;
  wire             xfer_busy;

  smb_ctag_xfer u_xfer (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (qsc_clear),
      .stop            (stop),
      .ctx_wr_en       (admit),
      .ctx_wr_tag      (new_tag),
      .ctx_wr_sqe      (s2_sqe_reg),
      .ctx_wr_sqid     (s2_qid_reg),
      .ctx_wr_cqid     (s2_cqid_reg),
      .ctx_wr_nsidx    (s2_nsidx_reg),
      .ctx_wr_urgent   (s2_urgent_reg),
      .ctx_wr_lba4k    (s2_lba4k_reg),
      .ctx_wr_ms8      (s2_ms8_reg),
      .ctx_wr_pitype   (s2_pitype_reg),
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
      .h2dq_valid      (xfer_h2dq_valid),
      .h2dq_ready      (xfer_h2dq_ready),
      .h2dq_xfer       (h2dq_xfer),
      .d2hq_valid      (xfer_d2hq_valid),
      .d2hq_ready      (xfer_d2hq_ready),
      .d2hq_xfer       (d2hq_xfer),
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
  wire tmo_ok;
  wire [`SMB_NTAG-1:0] stopped;
  wire abort_stop_valid;
  wire [TAG_W-1:0] abort_stop_tag;
  wire [`SMB_NTAG-1:0] halted;

  // Repeat the stop of a halted Write when its stream takes it
  // A Write still needs its data-done, so it is not skipped like a Read. The next Write
  // is held back until the repeated stop has gone out, so one held entry is enough.
  wire [TAG_W-1:0] h2dq_head_tag = h2dq_xfer[`SMB_XF_TAG];
  wire h2dq_head_halted = !h2dq_xfer[`SMB_XF_MOVE] && halted[h2dq_head_tag];
  reg h2d_restop_pend_reg;
  wire h2d_restop_take = h2dq_valid && h2dq_ready && h2dq_head_halted;

  assign h2dq_valid      = xfer_h2dq_valid && !h2d_restop_pend_reg;
  assign xfer_h2dq_ready = h2dq_ready && !h2d_restop_pend_reg;

  // Take a stopped Read off the device-to-host queue, because it must never enter a context
  // A record already offered stays offered. When it is taken after a stop, the stop is sent
  // again so that the context that took it drops it.
  wire [TAG_W-1:0] d2hq_head_tag = d2hq_xfer[`SMB_XF_TAG];
  wire d2hq_head_halted = !d2hq_xfer[`SMB_XF_MOVE] && halted[d2hq_head_tag];
  reg d2hq_offered_reg;
  wire skip_valid = xfer_d2hq_valid && d2hq_head_halted && !d2hq_offered_reg;
  wire restop_take = d2hq_valid && d2hq_ready && d2hq_head_halted;

  assign d2hq_valid      = xfer_d2hq_valid && !skip_valid;
  assign xfer_d2hq_ready = d2hq_ready || skip_valid;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      d2hq_offered_reg <= 1'b0;
    end else begin
      d2hq_offered_reg <= d2hq_valid && !d2hq_ready;
    end
  end

  // Join completion events
  wire join_busy;

  assign fwc_ready = rst_n;

  smb_ctag_join u_join (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (qsc_clear),
      .stop         (stop),
      .sq_deleting  (sq_deleting),
      .adm_valid    (admit),
      .adm_tag      (new_tag),
      .adm_kind     (s2_kind_reg),
      .adm_urgent   (s2_urgent_reg),
      .adm_error    (s2_error),
      .adm_status   (s2_status),
      .adm_sqid     (s2_qid_reg),
      .adm_cqid     (s2_cqid_reg),
      .adm_cid      (s2_sqe_reg[`SMB_SQE_CID]),
      .adm_stop     (adm_match),
      .adm_aer      (s2_aer),
      .mark_valid   (mark_valid),
      .mark_tag     (mark_tag),
      .mark_ok      (mark_ok),
      .tmo_valid    (tmo_valid && !stop),
      .tmo_tag      (tmo_tag),
      .tmo_ok       (tmo_ok),
      .skip_valid   (skip_valid),
      .skip_tag     (d2hq_head_tag),
      .halted       (halted),
      .stopped      (stopped),
      .aer          (aer_tags),
      .bec_valid    (bec_valid),
      .bec_tag      (bec_tag),
      .bec_status   (bec_status),
      .h2d_valid    (h2d_done_valid && !h2d_done_move),
      .h2d_tag      (h2d_done_tag),
      .h2d_status   (h2d_done_status),
      .d2h_valid    (d2h_done_valid && !d2h_done_move),
      .d2h_tag      (d2h_done_tag),
      .d2h_status   (d2h_done_status),
      .fwc_valid    (fwc_valid && fwc_ready),
      .fwc_tag      (fwc_tag),
      .fwc_status   (fwc_status),
      .fwc_dw0      (fwc_dw0),
      .rdq_valid    (rdq_valid),
      .rdq_tag      (rdq_tag),
      .rdq_urgent   (rdq_urgent),
      .cpl_valid    (cpl_valid),
      .cpl_ready    (cpl_ready),
      .cpl_tag      (cpl_tag),
      .cpl_sqid     (cpl_sqid),
      .cpl_cqid     (cpl_cqid),
      .cpl_cid      (cpl_cid),
      .cpl_status   (cpl_status),
      .cpl_dw0      (cpl_dw0),
      .aer_rsv_valid(aer_rsv_valid),
      .aer_rsv_grant(aer_rsv_grant),
      .busy         (join_busy)
  );

  // Forward move-done, both directions can finish together
  wire              h2d_mvd_valid;
  wire [DONE_W-1:0] h2d_mvd;
  wire              d2h_mvd_valid;
  wire [DONE_W-1:0] d2h_mvd;
  wire              take_h2d_mvd = h2d_mvd_valid;
  wire              take_d2h_mvd = d2h_mvd_valid && !h2d_mvd_valid;

  smb_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(8),
      .PTR_W(3)
  ) u_h2d_mvd (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_clear),
      .in_valid (h2d_done_valid && h2d_done_move),
      .in_ready (h2d_mvd_ready),
      .in_data  ({h2d_done_tag, h2d_done_status}),
      .out_valid(h2d_mvd_valid),
      .out_ready(take_h2d_mvd),
      .out_data (h2d_mvd),
      .count    (h2d_mvd_count)
  );

  smb_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(8),
      .PTR_W(3)
  ) u_d2h_mvd (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_clear),
      .in_valid (d2h_done_valid && d2h_done_move),
      .in_ready (d2h_mvd_ready),
      .in_data  ({d2h_done_tag, d2h_done_status}),
      .out_valid(d2h_mvd_valid),
      .out_ready(take_d2h_mvd),
      .out_data (d2h_mvd),
      .count    (d2h_mvd_count)
  );

  wire [DONE_W-1:0] mvd_word = h2d_mvd_valid ? h2d_mvd : d2h_mvd;

  assign mvd_valid  = h2d_mvd_valid || d2h_mvd_valid;
  assign mvd_tag    = mvd_word[DONE_W-1-:TAG_W];
  assign mvd_status = mvd_word[0+:ST_W];

  // Look up CIDs for Abort
  smb_ctag_cid u_cid (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (qsc_clear),
      .stop         (stop),
      .rsv_valid    (tag_rsv_valid),
      .rsv_qid      (tag_rsv_qid),
      .rsv_count    (tag_rsv_count),
      .drop_valid   (fetch_drop_valid),
      .drop_qid     (fetch_drop_qid),
      .adm_valid    (admit),
      .adm_index    (!s2_error),
      .adm_tag      (new_tag),
      .adm_sqid     (s2_qid_reg),
      .adm_cid      (s2_sqe_reg[`SMB_SQE_CID]),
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
      .mark_ok      (mark_ok)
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
      ev_valid_reg <= parity_error || (admit && s2_error) || adm_unindexed;
      if (parity_error) begin
        ev_data_reg <= {32'd0, 6'd0, parity_tag, parity_qid, EVC_PARITY};
      end else if (admit && s2_error) begin
        ev_data_reg <= {{(32 - ST_W) {1'b0}}, s2_status, 6'd0, new_tag, s2_qid_reg, EVC_ADMIT};
      end else if (adm_unindexed) begin
        ev_data_reg <= {
          {(32 - `SMB_CID_W) {1'b0}},
          s2_sqe_reg[`SMB_SQE_CID],
          6'd0,
          new_tag,
          s2_qid_reg,
          EVC_UNINDEXED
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
    cmd_count,
    h2d_urgent_count,
    h2d_normal_count,
    d2h_urgent_count,
    d2h_normal_count,
    h2d_move_count,
    d2h_move_count,
    h2d_mvd_count,
    d2h_mvd_count,
    h2d_mvd_ready,
    d2h_mvd_ready
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Merge stops: an Abort stop first, then a held timeout, then a repeated stop
  // Abort stops come at least five cycles apart, timeouts and repeats at least three, so one
  // held entry of each kind is enough.
  reg tmo_pend_reg;
  reg [TAG_W-1:0] tmo_pend_tag_reg;
  reg restop_pend_reg;
  reg [TAG_W-1:0] restop_tag_reg;
  reg [ST_W-1:0] restop_status_reg;
  reg [TAG_W-1:0] h2d_restop_tag_reg;
  reg [ST_W-1:0] h2d_restop_status_reg;

  wire tmo_take = tmo_valid && tmo_ok && !stop;
  wire tmo_out = tmo_pend_reg && !abort_stop_valid;
  wire restop_out = restop_pend_reg && !abort_stop_valid && !tmo_pend_reg;
  wire h2d_restop_out = h2d_restop_pend_reg && !abort_stop_valid && !tmo_pend_reg &&
      !restop_pend_reg;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear || stop) begin
      tmo_pend_reg        <= 1'b0;
      restop_pend_reg     <= 1'b0;
      h2d_restop_pend_reg <= 1'b0;
    end else begin
      tmo_pend_reg        <= (tmo_pend_reg && !tmo_out) || tmo_take;
      restop_pend_reg     <= (restop_pend_reg && !restop_out) || restop_take;
      h2d_restop_pend_reg <= (h2d_restop_pend_reg && !h2d_restop_out) || h2d_restop_take;
    end
  end

  always @(posedge clk) begin
    if (tmo_take) begin
      tmo_pend_tag_reg <= tmo_tag;
    end
    if (restop_take) begin
      restop_tag_reg <= d2hq_head_tag;
      restop_status_reg <= stopped[d2hq_head_tag] ? `SMB_ST_ABORT_REQUESTED :
          `SMB_ST_INTERNAL_ERROR;
    end
    if (h2d_restop_take) begin
      h2d_restop_tag_reg <= h2dq_head_tag;
      h2d_restop_status_reg <= stopped[h2dq_head_tag] ? `SMB_ST_ABORT_REQUESTED :
          `SMB_ST_INTERNAL_ERROR;
    end
  end

  reg [TAG_W-1:0] stop_tag_mux;
  reg [ ST_W-1:0] stop_status_mux;

  always @(*) begin
    if (abort_stop_valid) begin
      stop_tag_mux    = abort_stop_tag;
      stop_status_mux = `SMB_ST_ABORT_REQUESTED;
    end else if (tmo_pend_reg) begin
      stop_tag_mux    = tmo_pend_tag_reg;
      stop_status_mux = `SMB_ST_INTERNAL_ERROR;
    end else if (restop_pend_reg) begin
      stop_tag_mux    = restop_tag_reg;
      stop_status_mux = restop_status_reg;
    end else begin
      stop_tag_mux    = h2d_restop_tag_reg;
      stop_status_mux = h2d_restop_status_reg;
    end
  end

  assign stop_valid  = abort_stop_valid || tmo_out || restop_out || h2d_restop_out;
  assign stop_tag    = stop_tag_mux;
  assign stop_status = stop_status_mux;

  assign idle = !s1_valid_reg && !s2_valid_reg && !xfer_busy && !join_busy;

endmodule
