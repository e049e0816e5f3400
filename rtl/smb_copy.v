// Copy command unit

`include "smb_defs.vh"

module smb_copy (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire [       `SMB_DADDR_W-1:0] data_base,
    input wire [       `SMB_DADDR_W-1:0] meta_base,
    input wire [ `SMB_NNS*`SMB_NS_W-1:0] ns_table,
    input wire [`SMB_NNS*`SMB_CPT_W-1:0] copy_table,

    // Stops
    input wire [      `SMB_NQ-1:0] sq_deleting,
    input wire                     stop_valid,
    input wire [   `SMB_TAG_W-1:0] stop_tag,
    input wire [`SMB_STATUS_W-1:0] stop_status,

    // Copies from admission
    input  wire                 cpq_valid,
    output wire                 cpq_ready,
    input  wire [`SMB_XF_W-1:0] cpq_xfer,
    input  wire [`SMB_CP_W-1:0] cpq_copy,

    // List walker
    output wire                 walk_valid,
    input  wire                 walk_ready,
    output wire [`SMB_XF_W-1:0] walk_xfer,
    output wire                 pg_room,
    input  wire                 pg_valid,
    output wire                 pg_ready,
    input  wire [`SMB_PG_W-1:0] pg_data,

    // Range entry reads
    output wire                    ar_valid,
    input  wire                    ar_ready,
    output wire [  `SMB_MID_W-1:0] ar_id,
    output wire [`SMB_HADDR_W-1:0] ar_addr,
    output wire [  `SMB_LEN_W-1:0] ar_len,
    input  wire                    r_valid,
    input  wire [ `SMB_DATA_W-1:0] r_data,
    input  wire                    r_last,
    input  wire [             1:0] r_resp,
    input  wire                    r_poison,

    // Descriptors to the back end
    output wire                   desc_valid,
    input  wire                   desc_ready,
    output wire [`SMB_DESC_W-1:0] desc_data,
    output wire                   desc_cmd,

    // Back-end completions
    input wire                     bec_valid,
    input wire [   `SMB_TAG_W-1:0] bec_tag,
    input wire [`SMB_STATUS_W-1:0] bec_status,

    // Buffer DRAM
    output wire                    dram_arvalid,
    input  wire                    dram_arready,
    output wire [  `SMB_DID_W-1:0] dram_arid,
    output wire [`SMB_DADDR_W-1:0] dram_araddr,
    output wire [  `SMB_LEN_W-1:0] dram_arlen,
    input  wire                    dram_rvalid,
    input  wire [ `SMB_DATA_W-1:0] dram_rdata,
    input  wire [             1:0] dram_rresp,
    input  wire                    dram_rlast,
    output wire                    dram_awvalid,
    input  wire                    dram_awready,
    output wire [  `SMB_DID_W-1:0] dram_awid,
    output wire [`SMB_DADDR_W-1:0] dram_awaddr,
    output wire [  `SMB_LEN_W-1:0] dram_awlen,
    output wire                    dram_wvalid,
    input  wire                    dram_wready,
    output wire [ `SMB_DATA_W-1:0] dram_wdata,
    output wire [ `SMB_STRB_W-1:0] dram_wstrb,
    output wire                    dram_wlast,
    input  wire                    dram_bvalid,
    input  wire [             1:0] dram_bresp,

    // Completions to the join
    output wire                     done_valid,
    output wire [   `SMB_TAG_W-1:0] done_tag,
    output wire [`SMB_STATUS_W-1:0] done_status,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

  localparam NB = `SMB_CP_NBANK;
  localparam RG_WORD_W = `SMB_RG_W + 1;
  localparam IDX_W = `SMB_CP_IDX_W;

  // Bank steps
  localparam [3:0] ST_FREE = 4'd0;
  localparam [3:0] ST_WAIT = 4'd1;
  localparam [3:0] ST_LIST = 4'd2;
  localparam [3:0] ST_SRC = 4'd3;
  localparam [3:0] ST_SRC_BEC = 4'd4;
  localparam [3:0] ST_VER_WAIT = 4'd5;
  localparam [3:0] ST_VER = 4'd6;
  localparam [3:0] ST_DST = 4'd7;
  localparam [3:0] ST_DST_BEC = 4'd8;
  localparam [3:0] ST_DONE = 4'd9;

  integer                     b;

  // Bank context
  reg     [              3:0] state_reg       [0:NB-1];
  reg     [    `SMB_XF_W-1:0] xfer_reg        [0:NB-1];
  reg     [    `SMB_CP_W-1:0] copy_reg        [0:NB-1];
  reg     [             63:0] size_reg        [0:NB-1];
  reg     [             15:0] mssrl_reg       [0:NB-1];
  reg     [   `SMB_MCL_W-1:0] mcl_reg         [0:NB-1];
  reg     [   `SMB_MCL_W-1:0] total_reg       [0:NB-1];
  reg     [`SMB_STATUS_W-1:0] status_reg      [0:NB-1];
  reg     [`SMB_STATUS_W-1:0] stop_code_reg   [0:NB-1];
  reg     [           NB-1:0] stopped_reg;
  reg     [           NB-1:0] cmd_out_reg;
  reg     [           NB-1:0] parity_seen_reg;
  reg                         older_reg;

  reg     [           NB-1:0] held;
  reg     [           NB-1:0] pi;
  reg     [           NB-1:0] older;
  reg     [           NB-1:0] stop_abort;
  reg     [           NB-1:0] stop_hit;
  reg     [           NB-1:0] stop_now;
  reg     [           NB-1:0] bec_hit;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      held[b] = (state_reg[b] != ST_FREE);
      pi[b] = (xfer_reg[b][`SMB_XF_PITYPE] != 2'd0);
      older[b] = !held[1-b] || (older_reg == b[0]);
      stop_abort[b] = stop_valid && (stop_tag == xfer_reg[b][`SMB_XF_TAG]);
      stop_hit[b] = held[b] && !stopped_reg[b] &&
          (stop_abort[b] || sq_deleting[xfer_reg[b][`SMB_XF_QID]]);
      stop_now[b] = stopped_reg[b] || stop_hit[b];
      bec_hit[b] = bec_valid && cmd_out_reg[b] && (bec_tag == xfer_reg[b][`SMB_XF_TAG]);
    end
  end

  // Take a Copy into a free bank
  wire free_any = !held[0] || !held[1];
  wire free_bank = held[0];
  wire intake = cpq_valid && cpq_ready;
  wire [`SMB_NSIDX_W-1:0] in_nsidx = cpq_copy[`SMB_CP_NSIDX];
  wire [`SMB_NS_W-1:0] in_ns = ns_table[in_nsidx*`SMB_NS_W+:`SMB_NS_W];
  wire [`SMB_CPT_W-1:0] in_limits = copy_table[in_nsidx*`SMB_CPT_W+:`SMB_CPT_W];
  wire                         in_stop = (stop_valid && (stop_tag == cpq_xfer[`SMB_XF_TAG])) ||
      sq_deleting[cpq_xfer[`SMB_XF_QID]];

  // Open the intake from the first cycle after reset
  reg run_reg;

  always @(posedge clk) begin
    run_reg <= rst_n && !qsc_stop;
  end

  // Keep the ready off the stop input, so no port path runs through the unit. A Copy
  // taken in the first cycle of a quiesce is held until the quiesce clears it.
  assign cpq_ready = run_reg && free_any;

  // Hand the list engine to the oldest waiting bank
  reg                      list_busy_reg;
  reg                      list_start_reg;
  reg                      list_bank_reg;
  wire                     list_done;
  wire [`SMB_STATUS_W-1:0] list_status;
  wire [   `SMB_MCL_W-1:0] list_total;
  reg  [           NB-1:0] list_want;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      list_want[b] = (state_reg[b] == ST_WAIT) && !stop_now[b];
    end
  end

  wire                     list_go = !list_busy_reg && !qsc_stop && (|list_want);
  wire                     list_pick = list_want[1] && (!list_want[0] || older[1]);

  // Hand the verify engine over in admission order
  reg                      ver_busy_reg;
  reg                      ver_start_reg;
  reg                      ver_bank_reg;
  wire                     ver_done;
  wire [`SMB_STATUS_W-1:0] ver_status;
  reg  [           NB-1:0] ver_want;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      ver_want[b] = (state_reg[b] == ST_VER_WAIT) && !stop_now[b] &&
          !(held[1-b] && older[1-b] && !older[b] && pi[1-b] && !stopped_reg[1-b] &&
            (state_reg[1-b] <= ST_VER_WAIT));
    end
  end

  wire           ver_go = !ver_busy_reg && !qsc_stop && (|ver_want);
  wire           ver_pick = ver_want[1] && (!ver_want[0] || older[1]);

  // Pick the next descriptor job, oldest bank first
  reg            emit_busy_reg;
  reg            emit_bank_reg;
  reg            emit_dst_reg;
  reg  [IDX_W:0] emit_next_reg;
  reg            emit_cmd_reg;
  reg  [ NB-1:0] emit_want;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      emit_want[b] = (state_reg[b] == ST_SRC) || ((state_reg[b] == ST_DST) && !stop_now[b]);
    end
  end

  wire emit_go = !emit_busy_reg && !qsc_stop && (|emit_want);
  wire emit_pick = emit_want[1] && (!emit_want[0] || older[1]);

  // Issue one descriptor item a cycle through a two-place pipe
  reg p_valid_reg;
  reg p_cmd_reg;
  reg [IDX_W-1:0] p_idx_reg;
  wire desc_in_ready;
  wire [1:0] desc_count;
  wire [NB*RG_WORD_W-1:0] rg_rd_word;
  wire [`SMB_CP_IDX_W:0] emit_last = {1'b0, copy_reg[emit_bank_reg][`SMB_CP_NR]};
  wire emit_room = ({1'b0, desc_count} + {2'd0, p_valid_reg}) < 3'd2;
  wire emit_issue = emit_busy_reg && !emit_cmd_reg && emit_room && !qsc_stop;
  wire emit_range = emit_issue && !emit_dst_reg && (emit_next_reg <= emit_last);
  wire desc_take = desc_valid && desc_ready;
  wire emit_end = desc_take && desc_cmd;

  // Drop a destination descriptor from the pipe and the FIFO from the cycle after its
  // Copy's stop, because the stop sends the abort-tag at once and that would pass the
  // descriptor. A take in the stop's own cycle stands, and the bank then waits for its
  // completion. The stop is taken from stopped_reg to keep the stop ports off this path.
  wire emit_drop = emit_busy_reg && emit_dst_reg && stopped_reg[emit_bank_reg];

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      emit_busy_reg <= 1'b0;
      emit_bank_reg <= 1'b0;
      emit_dst_reg  <= 1'b0;
      emit_next_reg <= {(IDX_W + 1) {1'b0}};
      emit_cmd_reg  <= 1'b0;
      p_valid_reg   <= 1'b0;
      p_cmd_reg     <= 1'b0;
    end else begin
      if (emit_go) begin
        emit_busy_reg <= 1'b1;
        emit_bank_reg <= emit_pick;
        emit_dst_reg  <= (state_reg[emit_pick] == ST_DST);
        emit_next_reg <= {(IDX_W + 1) {1'b0}};
        emit_cmd_reg  <= 1'b0;
      end else begin
        if (emit_range) begin
          emit_next_reg <= emit_next_reg + 1'b1;
        end else if (emit_issue) begin
          emit_cmd_reg <= 1'b1;
        end
        if (emit_end || emit_drop) begin
          emit_busy_reg <= 1'b0;
        end
      end
      p_valid_reg <= emit_issue && !emit_drop;
      p_cmd_reg   <= emit_issue && !emit_range;
    end
  end

  always @(posedge clk) begin
    if (emit_range) begin
      p_idx_reg <= emit_next_reg[IDX_W-1:0];
    end
  end

  // Build the descriptor of the item
  wire [RG_WORD_W-1:0] p_word = emit_bank_reg ? rg_rd_word[RG_WORD_W+:RG_WORD_W] : rg_rd_word[RG_WORD_W-1:0];
  wire p_parity = p_valid_reg && !p_cmd_reg && (^p_word);
  // Each step takes only its own fields of the records
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`SMB_XF_W-1:0] e_xfer = xfer_reg[emit_bank_reg];
  wire [`SMB_CP_W-1:0] e_copy = copy_reg[emit_bank_reg];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`SMB_DESC_W-1:0] p_desc;

  always @(*) begin
    p_desc = {`SMB_DESC_W{1'b0}};
    p_desc[`SMB_DESC_TAG] = e_xfer[`SMB_XF_TAG];
    if (!p_cmd_reg) begin
      // Send a word with a parity error as it is. It only fills its slot, and the Copy
      // fails with 0/06h.
      p_desc[`SMB_DESC_TYPE] = `SMB_DT_RANGE;
      p_desc[`SMB_DESC_RANGE_IDX] = p_idx_reg;
      p_desc[`SMB_DESC_SLBA] = p_word[`SMB_RG_SLBA];
      p_desc[`SMB_DESC_NLB] = p_word[`SMB_RG_NLB];
    end else begin
      p_desc[`SMB_DESC_TYPE] = `SMB_DT_CMD;
      p_desc[`SMB_DESC_OPC] = `SMB_OPC_COPY;
      p_desc[`SMB_DESC_NSID] = e_copy[`SMB_CP_NSIDX];
      p_desc[`SMB_DESC_FUA] = emit_dst_reg && e_copy[`SMB_CP_FUA];
      p_desc[`SMB_DESC_LBA4K] = e_xfer[`SMB_XF_LBA4K];
      p_desc[`SMB_DESC_PITYPE] = e_xfer[`SMB_XF_PITYPE];
      p_desc[`SMB_DESC_URGENT] = e_xfer[`SMB_XF_URGENT];
      p_desc[`SMB_DESC_NLB] = {7'd0, total_reg[emit_bank_reg] - 1'b1};
      p_desc[`SMB_DESC_META] = e_xfer[`SMB_XF_META];
      p_desc[`SMB_DESC_TUPLE16] = e_xfer[`SMB_XF_TUPLE16];
      p_desc[`SMB_DESC_PIF] = e_xfer[`SMB_XF_PIF];
      p_desc[`SMB_DESC_STS] = e_xfer[`SMB_XF_STS];
      p_desc[`SMB_DESC_COPY_STEP] = emit_dst_reg;
      if (emit_dst_reg) begin
        p_desc[`SMB_DESC_SLBA] = e_copy[`SMB_CP_SDLBA];
      end else begin
        p_desc[`SMB_DESC_COPY_NR] = e_copy[`SMB_CP_NR];
      end
    end
  end

  wire [`SMB_DESC_W:0] desc_head;
  wire desc_head_valid;

  smb_fifo #(
      .WIDTH(`SMB_DESC_W + 1),
      .DEPTH(2),
      .PTR_W(1)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_clear || emit_drop),
      .in_valid (p_valid_reg),
      .in_ready (desc_in_ready),
      .in_data  ({p_cmd_reg, p_desc}),
      .out_valid(desc_head_valid),
      .out_ready(desc_ready),
      .out_data (desc_head),
      .count    (desc_count)
  );

  // Withdraw the offer of a dropped descriptor, which the back end allows before a take
  assign desc_valid = desc_head_valid && !emit_drop;
  assign desc_cmd   = desc_head[`SMB_DESC_W];
  assign desc_data  = desc_head[`SMB_DESC_W-1:0];

  // Range RAM per bank, with even parity
  wire                 list_rg_wr_en;
  wire [    IDX_W-1:0] list_rg_wr_idx;
  wire [`SMB_RG_W-1:0] list_rg_wr_data;
  wire                 ver_rg_rd_en;
  wire [    IDX_W-1:0] ver_rg_rd_idx;
  genvar g;

  generate
    for (g = 0; g < NB; g = g + 1) begin : g_bank
      wire emit_rd = emit_range && (emit_bank_reg == g);
      wire ver_rd = ver_rg_rd_en && ver_busy_reg && (ver_bank_reg == g);

      smb_ram_1r1w #(
          .DEPTH (`SMB_CP_MAX_RANGES),
          .WIDTH (RG_WORD_W),
          .ADDR_W(IDX_W)
      ) u_ranges (
          .clk    (clk),
          .wr_en  (list_rg_wr_en && (list_bank_reg == g)),
          .wr_addr(list_rg_wr_idx),
          .wr_data({^list_rg_wr_data, list_rg_wr_data}),
          .rd_en  (emit_rd || ver_rd),
          .rd_addr(emit_rd ? emit_next_reg[IDX_W-1:0] : ver_rg_rd_idx),
          .rd_data(rg_rd_word[g*RG_WORD_W+:RG_WORD_W])
      );
    end
  endgenerate

  wire [RG_WORD_W-1:0] ver_word = ver_bank_reg ? rg_rd_word[RG_WORD_W+:RG_WORD_W] : rg_rd_word[RG_WORD_W-1:0];

  // List step
  wire l_bank = list_bank_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`SMB_XF_W-1:0] l_xfer = xfer_reg[l_bank];
  wire [`SMB_CP_W-1:0] l_copy = copy_reg[l_bank];
  wire [3:0] l_prinfor = l_copy[`SMB_CP_PRINFOR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire list_ev_valid;
  wire [`SMB_EV_W-1:0] list_ev_data;
  wire list_quiet;

  smb_copy_list u_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (qsc_clear),
      .start        (list_start_reg),
      .start_xfer   (l_xfer),
      .start_nr     (l_copy[`SMB_CP_NR]),
      .start_fmt1   (l_copy[`SMB_CP_FMT1]),
      .start_pitype (l_xfer[`SMB_XF_PITYPE]),
      .start_pif    (l_xfer[`SMB_XF_PIF]),
      .start_sts    (l_xfer[`SMB_XF_STS]),
      .start_refchk ((l_xfer[`SMB_XF_PITYPE] == 2'd1) && l_prinfor[`SMB_PRCHK_REF]),
      .start_mssrl  (mssrl_reg[l_bank]),
      .start_mcl    (mcl_reg[l_bank]),
      .start_ns_size(size_reg[l_bank]),
      .start_sdlba  (l_copy[`SMB_CP_SDLBA]),
      .stop         (list_busy_reg && (stopped_reg[l_bank] || qsc_stop)),
      .walk_valid   (walk_valid),
      .walk_ready   (walk_ready),
      .walk_xfer    (walk_xfer),
      .pg_room      (pg_room),
      .pg_valid     (pg_valid),
      .pg_ready     (pg_ready),
      .pg_data      (pg_data),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_id        (ar_id),
      .ar_addr      (ar_addr),
      .ar_len       (ar_len),
      .r_valid      (r_valid),
      .r_data       (r_data),
      .r_last       (r_last),
      .r_resp       (r_resp),
      .r_poison     (r_poison),
      .rg_wr_en     (list_rg_wr_en),
      .rg_wr_idx    (list_rg_wr_idx),
      .rg_wr_data   (list_rg_wr_data),
      .done         (list_done),
      .done_status  (list_status),
      .done_total   (list_total),
      .ev_valid     (list_ev_valid),
      .ev_data      (list_ev_data),
      .quiet        (list_quiet)
  );

  // Verify step
  wire v_bank = ver_bank_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`SMB_XF_W-1:0] v_xfer = xfer_reg[v_bank];
  wire [`SMB_CP_W-1:0] v_copy = copy_reg[v_bank];
  wire [3:0] v_prinfor = v_copy[`SMB_CP_PRINFOR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire ver_ev_valid;
  wire [`SMB_EV_W-1:0] ver_ev_data;

  smb_copy_verify u_verify (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (qsc_clear),
      .data_base     (data_base),
      .meta_base     (meta_base),
      .start         (ver_start_reg),
      .start_tag     (v_xfer[`SMB_XF_TAG]),
      .start_qid     (v_xfer[`SMB_XF_QID]),
      .start_nr      (v_copy[`SMB_CP_NR]),
      .start_total   (total_reg[v_bank]),
      .start_lba4k   (v_xfer[`SMB_XF_LBA4K]),
      .start_tuple16 (v_xfer[`SMB_XF_TUPLE16]),
      .start_pitype  (v_xfer[`SMB_XF_PITYPE]),
      .start_pif     (v_xfer[`SMB_XF_PIF]),
      .start_sts     (v_xfer[`SMB_XF_STS]),
      .start_prchk_r (v_prinfor[2:0]),
      .start_stcr    (v_copy[`SMB_CP_STCR]),
      .start_prinfo_w({v_xfer[`SMB_XF_PRACT], v_xfer[`SMB_XF_PRCHK]}),
      .start_stcw    (v_xfer[`SMB_XF_STC]),
      .start_srt     (v_xfer[`SMB_XF_SRT]),
      .start_apptag  (v_xfer[`SMB_XF_APPTAG]),
      .start_appmask (v_xfer[`SMB_XF_APPMASK]),
      .stop          (ver_busy_reg && (stopped_reg[v_bank] || qsc_stop)),
      .rg_rd_en      (ver_rg_rd_en),
      .rg_rd_idx     (ver_rg_rd_idx),
      .rg_rd_data    (ver_word[`SMB_RG_W-1:0]),
      .rg_rd_err     (^ver_word),
      .dram_arvalid  (dram_arvalid),
      .dram_arready  (dram_arready),
      .dram_arid     (dram_arid),
      .dram_araddr   (dram_araddr),
      .dram_arlen    (dram_arlen),
      .dram_rvalid   (dram_rvalid),
      .dram_rdata    (dram_rdata),
      .dram_rresp    (dram_rresp),
      .dram_rlast    (dram_rlast),
      .dram_awvalid  (dram_awvalid),
      .dram_awready  (dram_awready),
      .dram_awid     (dram_awid),
      .dram_awaddr   (dram_awaddr),
      .dram_awlen    (dram_awlen),
      .dram_wvalid   (dram_wvalid),
      .dram_wready   (dram_wready),
      .dram_wdata    (dram_wdata),
      .dram_wstrb    (dram_wstrb),
      .dram_wlast    (dram_wlast),
      .dram_bvalid   (dram_bvalid),
      .dram_bresp    (dram_bresp),
      .done          (ver_done),
      .done_status   (ver_status),
      .ev_valid      (ver_ev_valid),
      .ev_data       (ver_ev_data)
  );

  // Send one completion a cycle, oldest bank first
  reg [NB-1:0] done_want;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      done_want[b] = (state_reg[b] == ST_DONE);
    end
  end

  wire done_go = !qsc_stop && (|done_want);
  wire done_pick = done_want[1] && (!done_want[0] || older[1]);
  reg done_valid_reg;
  reg [`SMB_TAG_W-1:0] done_tag_reg;
  reg [`SMB_STATUS_W-1:0] done_status_reg;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= done_go;
    end
  end

  always @(posedge clk) begin
    if (done_go) begin
      done_tag_reg <= xfer_reg[done_pick][`SMB_XF_TAG];
      done_status_reg <= (status_reg[done_pick] != `SMB_ST_SUCCESS) ? status_reg[done_pick] :
          stopped_reg[done_pick] ? stop_code_reg[done_pick] : `SMB_ST_SUCCESS;
    end
  end

  assign done_valid  = done_valid_reg;
  assign done_tag    = done_tag_reg;
  assign done_status = done_status_reg;

  // Merge the status of each bank, first error first
  reg [`SMB_STATUS_W-1:0] status_next[0:NB-1];
  reg [NB-1:0] list_end;
  reg [NB-1:0] ver_end;
  reg [NB-1:0] parity_hit;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      list_end[b] = list_done && list_busy_reg && (list_bank_reg == b[0]);
      ver_end[b] = ver_done && ver_busy_reg && (ver_bank_reg == b[0]);
      parity_hit[b] = p_parity && (emit_bank_reg == b[0]);
      status_next[b] = status_reg[b];
      if ((status_next[b] == `SMB_ST_SUCCESS) && list_end[b]) begin
        status_next[b] = list_status;
      end
      if ((status_next[b] == `SMB_ST_SUCCESS) && parity_hit[b]) begin
        status_next[b] = `SMB_ST_INTERNAL_ERROR;
      end
      if ((status_next[b] == `SMB_ST_SUCCESS) && bec_hit[b]) begin
        status_next[b] = bec_status;
      end
      if ((status_next[b] == `SMB_ST_SUCCESS) && ver_end[b]) begin
        status_next[b] = ver_status;
      end
    end
  end

  // Step each bank
  wire [NB-1:0] intake_hit = {intake && free_bank, intake && !free_bank};

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      for (b = 0; b < NB; b = b + 1) begin
        state_reg[b]  <= ST_FREE;
        status_reg[b] <= `SMB_ST_SUCCESS;
      end
      stopped_reg     <= {NB{1'b0}};
      cmd_out_reg     <= {NB{1'b0}};
      parity_seen_reg <= {NB{1'b0}};
      older_reg       <= 1'b0;
      list_busy_reg   <= 1'b0;
      list_start_reg  <= 1'b0;
      list_bank_reg   <= 1'b0;
      ver_busy_reg    <= 1'b0;
      ver_start_reg   <= 1'b0;
      ver_bank_reg    <= 1'b0;
    end else begin
      list_start_reg <= list_go;
      ver_start_reg  <= ver_go;
      if (list_go) begin
        list_busy_reg <= 1'b1;
        list_bank_reg <= list_pick;
      end else if (list_done) begin
        list_busy_reg <= 1'b0;
      end
      if (ver_go) begin
        ver_busy_reg <= 1'b1;
        ver_bank_reg <= ver_pick;
      end else if (ver_done) begin
        ver_busy_reg <= 1'b0;
      end
      if (intake) begin
        older_reg <= held[!free_bank] ? !free_bank : free_bank;
      end
      for (b = 0; b < NB; b = b + 1) begin
        status_reg[b] <= status_next[b];
        // Keep the stop apart from the errors, since a timeout leaves the first error
        if (stop_hit[b]) begin
          stopped_reg[b]   <= 1'b1;
          stop_code_reg[b] <= stop_abort[b] ? stop_status : `SMB_ST_ABORT_SQ_DELETE;
        end
        if (parity_hit[b]) begin
          parity_seen_reg[b] <= 1'b1;
        end
        if (bec_hit[b]) begin
          cmd_out_reg[b] <= 1'b0;
        end
        case (state_reg[b])
          ST_FREE: begin
            if (intake_hit[b]) begin
              state_reg[b] <= ST_WAIT;
              status_reg[b] <= `SMB_ST_SUCCESS;
              stop_code_reg[b] <= (stop_valid && (stop_tag == cpq_xfer[`SMB_XF_TAG])) ?
                  stop_status : `SMB_ST_ABORT_SQ_DELETE;
              stopped_reg[b] <= in_stop;
              cmd_out_reg[b] <= 1'b0;
              parity_seen_reg[b] <= 1'b0;
            end
          end
          ST_WAIT: begin
            if (stop_now[b]) begin
              state_reg[b] <= ST_DONE;
            end else if (list_go && (list_pick == b[0])) begin
              state_reg[b] <= ST_LIST;
            end
          end
          ST_LIST: begin
            if (list_end[b]) begin
              state_reg[b] <= (stop_now[b] || (status_next[b] != `SMB_ST_SUCCESS)) ? ST_DONE : ST_SRC;
            end
          end
          ST_SRC: begin
            if (emit_end && (emit_bank_reg == b[0])) begin
              state_reg[b]   <= ST_SRC_BEC;
              cmd_out_reg[b] <= 1'b1;
            end
          end
          ST_SRC_BEC: begin
            if (bec_hit[b]) begin
              state_reg[b] <= (stop_now[b] || (status_next[b] != `SMB_ST_SUCCESS)) ? ST_DONE :
                  pi[b] ? ST_VER_WAIT : ST_DST;
            end
          end
          ST_VER_WAIT: begin
            if (stop_now[b]) begin
              state_reg[b] <= ST_DONE;
            end else if (ver_go && (ver_pick == b[0])) begin
              state_reg[b] <= ST_VER;
            end
          end
          ST_VER: begin
            if (ver_end[b]) begin
              state_reg[b] <= (stop_now[b] || (status_next[b] != `SMB_ST_SUCCESS)) ? ST_DONE : ST_DST;
            end
          end
          ST_DST: begin
            if (emit_end && (emit_bank_reg == b[0])) begin
              state_reg[b]   <= ST_DST_BEC;
              cmd_out_reg[b] <= 1'b1;
            end else if (stop_now[b] && !(emit_busy_reg && (emit_bank_reg == b[0])) &&
                         !(emit_go && (emit_pick == b[0]))) begin
              state_reg[b] <= ST_DONE;
            end
          end
          ST_DST_BEC: begin
            if (bec_hit[b]) begin
              state_reg[b] <= ST_DONE;
            end
          end
          ST_DONE: begin
            if (done_go && (done_pick == b[0])) begin
              state_reg[b] <= ST_FREE;
            end
          end
          default: begin
            state_reg[b] <= ST_FREE;
          end
        endcase
      end
    end
  end

  // Keep the record of each Copy
  always @(posedge clk) begin
    for (b = 0; b < NB; b = b + 1) begin
      if (intake_hit[b]) begin
        xfer_reg[b]  <= cpq_xfer;
        copy_reg[b]  <= cpq_copy;
        size_reg[b]  <= in_ns[`SMB_NS_SIZE];
        mssrl_reg[b] <= in_limits[`SMB_CPT_MSSRL];
        mcl_reg[b]   <= in_limits[`SMB_CPT_MCL];
      end
      if (list_end[b]) begin
        total_reg[b] <= list_total;
      end
    end
  end

  // Merge events, one a cycle
  wire par_ev_valid = p_parity && !parity_seen_reg[emit_bank_reg];
  wire [`SMB_EV_W-1:0] par_ev_data = {
    32'd0, 6'd0, e_xfer[`SMB_XF_TAG], e_xfer[`SMB_XF_QID], `SMB_EVC_PARITY
  };
  wire [2:0] ev_in_valid = {par_ev_valid, ver_ev_valid, list_ev_valid};
  wire [3*`SMB_EV_W-1:0] ev_in_data = {par_ev_data, ver_ev_data, list_ev_data};
  reg [2:0] ev_hold_reg;
  reg [`SMB_EV_W-1:0] ev_hold_data_reg[0:2];
  reg ev_valid_reg;
  reg [`SMB_EV_W-1:0] ev_data_reg;
  wire [2:0] ev_grant = ev_hold_reg & (~ev_hold_reg + 3'd1);
  integer e;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      ev_hold_reg  <= 3'd0;
      ev_valid_reg <= 1'b0;
    end else begin
      ev_hold_reg  <= (ev_hold_reg & ~ev_grant) | ev_in_valid;
      ev_valid_reg <= |ev_hold_reg;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < 3; e = e + 1) begin
      if (ev_in_valid[e] && !(ev_hold_reg[e] && !ev_grant[e])) begin
        ev_hold_data_reg[e] <= ev_in_data[e*`SMB_EV_W+:`SMB_EV_W];
      end
      if (ev_grant[e]) begin
        ev_data_reg <= ev_hold_data_reg[e];
      end
    end
  end

  assign ev_valid = ev_valid_reg;
  assign ev_data  = ev_data_reg;

  // Report idle once nothing is held or, while quiescing, nothing is outstanding
  reg idle_reg;
  wire quiet_all = list_quiet && !ver_busy_reg && !desc_valid && !p_valid_reg &&
      !done_valid_reg && (ev_hold_reg == 3'd0) && !ev_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= quiet_all && (!(|held) || qsc_stop);
    end
  end

  assign idle = idle_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = &{1'b0, desc_in_ready, in_ns, in_limits};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
