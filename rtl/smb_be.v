// Back-end descriptors, completions and credit

`include "smb_defs.vh"

module smb_be (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Descriptor sources
    input  wire                     cmd_valid,
    output wire                     cmd_ready,
    input  wire [  `SMB_DESC_W-1:0] cmd_desc,
    input  wire                     cmd_write,
    input  wire                     dd_valid,
    output wire                     dd_ready,
    input  wire [   `SMB_TAG_W-1:0] dd_tag,
    input  wire [   `SMB_BLK_W-1:0] dd_blocks,
    input  wire [`SMB_STATUS_W-1:0] dd_status,
    input  wire                     sqdel_valid,
    output wire                     sqdel_ready,
    input  wire [   `SMB_QID_W-1:0] sqdel_qid,
    input  wire                     abt_valid,
    output wire                     abt_ready,
    input  wire [   `SMB_TAG_W-1:0] abt_tag,
    input  wire                     qsc_desc_valid,
    output wire                     qsc_desc_ready,
    output wire                     qsc_cpl_valid,
    input  wire                     cp_desc_valid,
    output wire                     cp_desc_ready,
    input  wire [  `SMB_DESC_W-1:0] cp_desc_data,

    // Back-end streams
    output wire                   m_desc_valid,
    input  wire                   m_desc_ready,
    output wire [`SMB_DESC_W-1:0] m_desc_data,
    input  wire                   s_cpl_valid,
    output wire                   s_cpl_ready,
    input  wire [ `SMB_CPL_W-1:0] s_cpl_data,

    // Credit
    input  wire [`SMB_CREDIT_W-1:0] be_credit_limit,
    input  wire                     crd_rsv_valid,
    output wire                     crd_rsv_ready,
    input  wire [   `SMB_BLK_W-1:0] crd_rsv_blocks,
    input  wire                     crd_use_valid,
    input  wire                     crd_free_valid,
    input  wire [   `SMB_BLK_W-1:0] crd_free_blocks,

    // Handshakes on the back-end stream
    output wire                     sent_valid,
    output wire [   `SMB_TAG_W-1:0] sent_tag,
    output wire                     sent_write,
    output wire                     sent_urgent,
    output wire                     dd_shown_valid,
    output wire [   `SMB_TAG_W-1:0] dd_shown_tag,
    output wire [`SMB_STATUS_W-1:0] dd_shown_status,

    // Completions to the join
    output wire                     bec_valid,
    output wire [   `SMB_TAG_W-1:0] bec_tag,
    output wire [`SMB_STATUS_W-1:0] bec_status,
    output wire [             63:0] bec_lba,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

  localparam SRC_QSC = 0;
  localparam SRC_SQDEL = 1;
  localparam SRC_ABT = 2;
  localparam SRC_DD = 3;
  localparam SRC_CMD = 4;
  localparam SRC_COPY = 5;
  localparam NSRC = 6;

  wire rsv_fire;

  reg desc_valid_reg;
  reg [`SMB_DESC_W-1:0] desc_data_reg;
  reg skid_valid_reg;
  reg skid_quiesce_reg;
  reg [`SMB_DESC_W-1:0] skid_data_reg;
  reg [NSRC-1:0] offer_reg;
  reg [`SMB_DESC_W-1:0] desc_next;
  reg desc_write_reg;
  reg desc_fresh_reg;
  reg skid_write_reg;

  reg bec_valid_reg;
  reg [`SMB_TAG_W-1:0] bec_tag_reg;
  reg [`SMB_STATUS_W-1:0] bec_status_reg;
  reg [63:0] bec_lba_reg;
  reg qsc_cpl_reg;

  reg [`SMB_CREDIT_W-1:0] limit_reg;
  reg [`SMB_CREDIT_W-1:0] consumed_reg;
  reg [`SMB_CREDIT_W-1:0] charged_reg;
  reg [`SMB_CREDIT_W-1:0] headroom_reg;

  // Offer the ready to one source per cycle, chosen in the cycle before from
  // the sources then waiting, so that no ready follows a valid in the same
  // cycle. A source other than the quiesce taken while stopping is dropped.
  wire [NSRC-1:0] src_valid = {
    cp_desc_valid, cmd_valid, dd_valid, abt_valid, sqdel_valid, qsc_desc_valid
  };
  wire [NSRC-1:0] taken = src_valid & offer_reg;
  wire take_any = |taken;
  wire push = taken[SRC_QSC] || (take_any && !qsc_stop);
  wire write_next = offer_reg[SRC_CMD] && cmd_write;

  // Build the descriptor of the source taken
  always @(*) begin
    desc_next = {`SMB_DESC_W{1'b0}};
    if (offer_reg[SRC_QSC]) begin
      desc_next[`SMB_DESC_TYPE] = `SMB_DT_QUIESCE;
      desc_next[`SMB_DESC_CONSUMED] = consumed_reg;
    end else if (offer_reg[SRC_SQDEL]) begin
      desc_next[`SMB_DESC_TYPE] = `SMB_DT_ABORT_SQ;
      desc_next[`SMB_DESC_SQID] = sqdel_qid;
    end else if (offer_reg[SRC_ABT]) begin
      desc_next[`SMB_DESC_TYPE] = `SMB_DT_ABORT_TAG;
      desc_next[`SMB_DESC_TAG]  = abt_tag;
    end else if (offer_reg[SRC_DD]) begin
      desc_next[`SMB_DESC_TYPE]   = `SMB_DT_DATA_DONE;
      desc_next[`SMB_DESC_TAG]    = dd_tag;
      desc_next[`SMB_DESC_BLOCKS] = dd_blocks;
      desc_next[`SMB_DESC_STATUS] = dd_status;
    end else if (offer_reg[SRC_COPY]) begin
      desc_next = cp_desc_data;
    end else begin
      desc_next = cmd_desc;
    end
  end

  // Move descriptors through the skid and output registers. A descriptor in
  // the skid register other than the quiesce is dropped once stopping, so
  // nothing but the quiesce starts on the back-end stream after the stop.
  wire out_free = !desc_valid_reg || m_desc_ready;
  wire skid_keep = skid_valid_reg && (skid_quiesce_reg || !qsc_stop);
  wire skid_next = out_free ? (skid_keep && push) : (skid_keep || push);

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_valid_reg   <= 1'b0;
      desc_fresh_reg   <= 1'b0;
      skid_valid_reg   <= 1'b0;
      skid_quiesce_reg <= 1'b0;
    end else begin
      if (out_free) begin
        desc_valid_reg <= skid_keep || push;
      end
      desc_fresh_reg <= out_free && (skid_keep || push);
      skid_valid_reg <= skid_next;
      if (push && (!out_free || skid_keep)) begin
        skid_quiesce_reg <= taken[SRC_QSC];
      end
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      desc_data_reg  <= skid_keep ? skid_data_reg : desc_next;
      desc_write_reg <= skid_keep ? skid_write_reg : write_next;
    end
    if (push && (!out_free || skid_keep)) begin
      skid_data_reg  <= desc_next;
      skid_write_reg <= write_next;
    end
  end

  // Offer nothing in the first cycle of a reset
  assign m_desc_valid = rst_n && desc_valid_reg;
  assign m_desc_data  = desc_data_reg;

  // Report command descriptors as they are taken, and data-done descriptors in their first
  // cycle on the stream
  // A data-done counts in its first cycle offered, whenever the back end takes it, so its
  // report lines up with a completion taken at the end of that cycle.
  reg                      sent_valid_reg;
  reg  [   `SMB_TAG_W-1:0] shown_tag_reg;
  reg                      sent_write_reg;
  reg                      sent_urgent_reg;
  reg                      dd_shown_valid_reg;
  reg  [`SMB_STATUS_W-1:0] dd_shown_status_reg;

  wire [              3:0] desc_type = desc_data_reg[`SMB_DESC_TYPE];

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_valid_reg     <= 1'b0;
      dd_shown_valid_reg <= 1'b0;
    end else begin
      sent_valid_reg     <= desc_valid_reg && m_desc_ready && (desc_type == `SMB_DT_CMD);
      dd_shown_valid_reg <= desc_valid_reg && desc_fresh_reg && (desc_type == `SMB_DT_DATA_DONE);
    end
  end

  always @(posedge clk) begin
    shown_tag_reg       <= desc_data_reg[`SMB_DESC_TAG];
    sent_write_reg      <= desc_write_reg;
    sent_urgent_reg     <= desc_data_reg[`SMB_DESC_URGENT];
    dd_shown_status_reg <= desc_data_reg[`SMB_DESC_STATUS];
  end

  assign sent_valid      = sent_valid_reg;
  assign sent_tag        = shown_tag_reg;
  assign sent_write      = sent_write_reg;
  assign sent_urgent     = sent_urgent_reg;
  assign dd_shown_valid  = dd_shown_valid_reg;
  assign dd_shown_tag    = shown_tag_reg;
  assign dd_shown_status = dd_shown_status_reg;

  // Alternate the command level between smb_ctag and smb_copy
  // The turn counts the take of this cycle, so a source taken now yields to the other.
  reg copy_last_reg;
  wire copy_last = taken[SRC_COPY] || (copy_last_reg && !taken[SRC_CMD]);
  wire cmd_turn = cmd_valid && (!cp_desc_valid || copy_last);

  // Choose the next offer in priority order, while the skid register will be empty
  reg [NSRC-1:0] offer_next;
  integer k;
  always @(*) begin
    offer_next = {NSRC{1'b0}};
    if (cp_desc_valid && !cmd_turn) begin
      offer_next[SRC_COPY] = 1'b1;
    end
    if (cmd_turn) begin
      offer_next[SRC_CMD] = 1'b1;
    end
    for (k = SRC_DD; k >= 0; k = k - 1) begin
      if (src_valid[k]) begin
        offer_next = {{(NSRC - 1) {1'b0}}, 1'b1} << k;
      end
    end
    if (skid_next) begin
      offer_next = {NSRC{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_reg     <= {NSRC{1'b0}};
      copy_last_reg <= 1'b0;
    end else begin
      offer_reg     <= offer_next;
      copy_last_reg <= copy_last;
    end
  end

  assign qsc_desc_ready = rst_n && offer_reg[SRC_QSC];
  assign sqdel_ready    = rst_n && offer_reg[SRC_SQDEL];
  assign abt_ready      = rst_n && offer_reg[SRC_ABT];
  assign dd_ready       = rst_n && offer_reg[SRC_DD];
  assign cmd_ready      = rst_n && offer_reg[SRC_CMD];
  assign cp_desc_ready  = rst_n && offer_reg[SRC_COPY];

  // Accept completions in every cycle outside reset
  assign s_cpl_ready    = rst_n;

  // Ignore the spare completion bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`SMB_CPL_W-1:0] cpl_spare = s_cpl_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Route completions to the join or the quiesce
  always @(posedge clk) begin
    if (!rst_n) begin
      bec_valid_reg <= 1'b0;
      qsc_cpl_reg   <= 1'b0;
    end else begin
      bec_valid_reg <= s_cpl_valid && !s_cpl_data[`SMB_CPL_QUIESCE] && !qsc_stop;
      qsc_cpl_reg   <= s_cpl_valid && s_cpl_data[`SMB_CPL_QUIESCE] && qsc_stop;
    end
  end

  always @(posedge clk) begin
    bec_tag_reg    <= s_cpl_data[`SMB_CPL_TAG];
    bec_status_reg <= s_cpl_data[`SMB_CPL_STATUS];
    bec_lba_reg    <= s_cpl_data[`SMB_CPL_LBA];
  end

  assign bec_valid     = bec_valid_reg;
  assign bec_tag       = bec_tag_reg;
  assign bec_status    = bec_status_reg;
  assign bec_lba       = bec_lba_reg;
  assign qsc_cpl_valid = qsc_cpl_reg;

  // Count credit
  // The charged count is consumed plus reserved. A use moves one block from reserved to
  // consumed, so it leaves the charged count alone. A reservation and a free reach the
  // charged count one cycle late, as one registered difference, so that the count takes a
  // single add from registers.
  reg                rsv_ok_reg;
  reg                rsv_fire_reg;
  reg                rsv_fire_d2_reg;
  reg [`SMB_BLK_W:0] charge_delta_reg;

  assign rsv_fire = crd_rsv_valid && crd_rsv_ready;

  wire [`SMB_BLK_W:0] rsv_blocks = rsv_fire ? {1'b0, crd_rsv_blocks} : {(`SMB_BLK_W + 1) {1'b0}};
  wire [`SMB_BLK_W:0] free_blocks = crd_free_valid ? {1'b0, crd_free_blocks} :
      {(`SMB_BLK_W + 1) {1'b0}};
  wire [`SMB_CREDIT_W-1:0] consumed_next = consumed_reg +
      {{(`SMB_CREDIT_W - 1) {1'b0}}, crd_use_valid};
  wire [`SMB_CREDIT_W-1:0] charged_next = charged_reg +
      {{(`SMB_CREDIT_W - `SMB_BLK_W - 1) {charge_delta_reg[`SMB_BLK_W]}}, charge_delta_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      limit_reg        <= {`SMB_CREDIT_W{1'b0}};
      consumed_reg     <= {`SMB_CREDIT_W{1'b0}};
      charged_reg      <= {`SMB_CREDIT_W{1'b0}};
      headroom_reg     <= {`SMB_CREDIT_W{1'b0}};
      charge_delta_reg <= {(`SMB_BLK_W + 1) {1'b0}};
    end else begin
      limit_reg        <= be_credit_limit;
      consumed_reg     <= consumed_next;
      charged_reg      <= qsc_clear ? consumed_next : charged_next;
      headroom_reg     <= limit_reg - charged_reg;
      charge_delta_reg <= qsc_clear ? {(`SMB_BLK_W + 1) {1'b0}} : rsv_blocks - free_blocks;
    end
  end

  // Grant a reservation
  // The grant is worked out in the cycle before from the request, which holds until it is
  // taken. The headroom register then lags the charged count by three cycles, so no grant
  // is offered in the three cycles after another one. Frees and limit updates only ever
  // widen the true headroom.
  always @(posedge clk) begin
    if (!rst_n) begin
      rsv_ok_reg      <= 1'b0;
      rsv_fire_reg    <= 1'b0;
      rsv_fire_d2_reg <= 1'b0;
    end else begin
      rsv_ok_reg <= crd_rsv_valid && !rsv_fire && !rsv_fire_reg && !rsv_fire_d2_reg &&
          !qsc_clear && !headroom_reg[`SMB_CREDIT_W-1] &&
          (headroom_reg >= {{(`SMB_CREDIT_W - `SMB_BLK_W) {1'b0}}, crd_rsv_blocks});
      rsv_fire_reg <= rsv_fire;
      rsv_fire_d2_reg <= rsv_fire_reg;
    end
  end

  assign crd_rsv_ready = rst_n && rsv_ok_reg;

  // Report status
  assign ev_valid = 1'b0;
  assign ev_data = {`SMB_EV_W{1'b0}};
  assign idle = !desc_valid_reg && !skid_valid_reg && !sent_valid_reg && !dd_shown_valid_reg;

endmodule
