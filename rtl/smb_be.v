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

    // Completions to the join
    output wire                     bec_valid,
    output wire [   `SMB_TAG_W-1:0] bec_tag,
    output wire [`SMB_STATUS_W-1:0] bec_status,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

  wire                     rsv_fire;
  wire                     take_qsc;
  wire                     take_sqdel;
  wire                     take_abt;
  wire                     take_dd;
  wire                     take_cmd;
  wire                     load;

  reg                      desc_valid_reg;
  reg  [  `SMB_DESC_W-1:0] desc_data_reg;
  reg  [  `SMB_DESC_W-1:0] desc_next;

  reg                      bec_valid_reg;
  reg  [   `SMB_TAG_W-1:0] bec_tag_reg;
  reg  [`SMB_STATUS_W-1:0] bec_status_reg;
  reg                      qsc_cpl_reg;

  reg  [`SMB_CREDIT_W-1:0] limit_reg;
  reg  [`SMB_CREDIT_W-1:0] consumed_reg;
  reg  [`SMB_CREDIT_W-1:0] charged_reg;
  reg  [`SMB_CREDIT_W-1:0] charged_next;
  reg  [`SMB_CREDIT_W-1:0] headroom_reg;
  reg                      rsv_fire_reg;

  // Load the descriptor register when it is free
  assign load = rst_n && (!desc_valid_reg || m_desc_ready);

  // Pick one source in priority order
  assign take_qsc = load && qsc_desc_valid;
  assign take_sqdel = load && !qsc_stop && !qsc_desc_valid && sqdel_valid;
  assign take_abt = load && !qsc_stop && !qsc_desc_valid && !sqdel_valid && abt_valid;
  assign take_dd = load && !qsc_stop && !qsc_desc_valid && !sqdel_valid && !abt_valid && dd_valid;
  assign take_cmd = load && !qsc_stop && !qsc_desc_valid && !sqdel_valid && !abt_valid && !dd_valid
      && cmd_valid;

  // While stopping, every source but the quiesce request is taken and dropped, because the
  // quiesce descriptor already tells the back end that every tag is dead.
  assign qsc_desc_ready = take_qsc;
  assign sqdel_ready = take_sqdel || (rst_n && qsc_stop);
  assign abt_ready = take_abt || (rst_n && qsc_stop);
  assign dd_ready = take_dd || (rst_n && qsc_stop);
  assign cmd_ready = take_cmd || (rst_n && qsc_stop);

  // Build the chosen descriptor
  always @(*) begin
    desc_next = {`SMB_DESC_W{1'b0}};
    if (qsc_desc_valid) begin
      desc_next[`SMB_DESC_TYPE] = `SMB_DT_QUIESCE;
      desc_next[`SMB_DESC_CONSUMED] = consumed_reg;
    end else if (sqdel_valid) begin
      desc_next[`SMB_DESC_TYPE] = `SMB_DT_ABORT_SQ;
      desc_next[`SMB_DESC_SQID] = sqdel_qid;
    end else if (abt_valid) begin
      desc_next[`SMB_DESC_TYPE] = `SMB_DT_ABORT_TAG;
      desc_next[`SMB_DESC_TAG]  = abt_tag;
    end else if (dd_valid) begin
      desc_next[`SMB_DESC_TYPE]   = `SMB_DT_DATA_DONE;
      desc_next[`SMB_DESC_TAG]    = dd_tag;
      desc_next[`SMB_DESC_BLOCKS] = dd_blocks;
      desc_next[`SMB_DESC_STATUS] = dd_status;
    end else begin
      desc_next = cmd_desc;
    end
  end

  // Register the descriptor
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_valid_reg <= 1'b0;
    end else if (load) begin
      desc_valid_reg <= take_qsc || take_sqdel || take_abt || take_dd || take_cmd;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      desc_data_reg <= desc_next;
    end
  end

  assign m_desc_valid = desc_valid_reg;
  assign m_desc_data  = desc_data_reg;

  // Accept completions in every cycle outside reset
  assign s_cpl_ready  = rst_n;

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
  end

  assign bec_valid     = bec_valid_reg;
  assign bec_tag       = bec_tag_reg;
  assign bec_status    = bec_status_reg;
  assign qsc_cpl_valid = qsc_cpl_reg;

  // Count credit
  // The charged count is consumed plus reserved. A use moves one block from reserved to
  // consumed, so it leaves the charged count alone and keeps its update to one add.
  assign rsv_fire      = crd_rsv_valid && crd_rsv_ready;

  always @(*) begin
    charged_next = charged_reg;
    if (rsv_fire) begin
      charged_next = charged_next + {{(`SMB_CREDIT_W - `SMB_BLK_W) {1'b0}}, crd_rsv_blocks};
    end
    if (crd_free_valid) begin
      charged_next = charged_next - {{(`SMB_CREDIT_W - `SMB_BLK_W) {1'b0}}, crd_free_blocks};
    end
    if (qsc_clear) begin
      charged_next = consumed_reg + {{(`SMB_CREDIT_W - 1) {1'b0}}, crd_use_valid};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      limit_reg    <= {`SMB_CREDIT_W{1'b0}};
      consumed_reg <= {`SMB_CREDIT_W{1'b0}};
      charged_reg  <= {`SMB_CREDIT_W{1'b0}};
      headroom_reg <= {`SMB_CREDIT_W{1'b0}};
      rsv_fire_reg <= 1'b0;
    end else begin
      limit_reg    <= be_credit_limit;
      consumed_reg <= consumed_reg + {{(`SMB_CREDIT_W - 1) {1'b0}}, crd_use_valid};
      charged_reg  <= charged_next;
      headroom_reg <= limit_reg - charged_reg;
      rsv_fire_reg <= rsv_fire;
    end
  end

  // Grant a reservation
  // The headroom register lags the charged count by one cycle, so a reservation is refused in
  // the cycle after another one. Frees and limit updates only ever widen the true headroom.
  assign crd_rsv_ready = rst_n && !rsv_fire_reg && !headroom_reg[`SMB_CREDIT_W-1]
      && (headroom_reg >= {{(`SMB_CREDIT_W - `SMB_BLK_W) {1'b0}}, crd_rsv_blocks});

  // Report status
  assign ev_valid = 1'b0;
  assign ev_data = {`SMB_EV_W{1'b0}};
  assign idle = !desc_valid_reg;

endmodule
