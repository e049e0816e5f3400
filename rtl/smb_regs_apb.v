// Firmware register port

`include "smb_defs.vh"

module smb_regs_apb (
    input wire clk,
    input wire rst_n,

    // Firmware
    input  wire                    s_apb_psel,
    input  wire                    s_apb_penable,
    input  wire                    s_apb_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // Registers are word aligned, so address bits 1:0 are not decoded
    input  wire [`SMB_PADDR_W-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`SMB_PDATA_W-1:0] s_apb_pwdata,
    output wire [`SMB_PDATA_W-1:0] s_apb_prdata,
    output wire                    s_apb_pready,
    output wire                    s_apb_pslverr,
    output wire                    fw_irq,

    // Controller state
    input wire       cc_en,
    input wire [1:0] cc_shn,
    input wire       cc_change,
    input wire       csts_rdy,
    input wire       csts_cfs,
    input wire [1:0] csts_shst,
    input wire       qsc_stop,
    input wire       qsc_clear,

    // Queue operations
    output wire                    qop_valid,
    input  wire                    qop_ready,
    output wire [  `SMB_QOP_W-1:0] qop_code,
    output wire [  `SMB_QID_W-1:0] qop_qid,
    output wire [            63:0] qop_base,
    output wire [`SMB_QSIZE_W-1:0] qop_size,
    output wire [  `SMB_QID_W-1:0] qop_cqid,
    output wire [ `SMB_PRIO_W-1:0] qop_prio,
    output wire [  `SMB_VEC_W-1:0] qop_vector,
    output wire                    qop_ien,
    input  wire                    qop_done_valid,
    input  wire [  `SMB_QOP_W-1:0] qop_done_status,

    // Settings
    output wire [`SMB_NNS*`SMB_NS_W-1:0] ns_table,
    output wire [      `SMB_DADDR_W-1:0] data_base,
    output wire [      `SMB_DADDR_W-1:0] meta_base,
    output wire [                  15:0] pace_depth,
    output wire [                  31:0] cmd_timeout,
    output wire [                  15:0] sweep_interval,
    output wire [                   7:0] coal_threshold,
    output wire [                   7:0] coal_time,
    output wire [         `SMB_NVEC-1:0] coal_disable,
    output wire [                   2:0] arb_burst,
    output wire [                   7:0] arb_lpw,
    output wire [                   7:0] arb_mpw,
    output wire [                   7:0] arb_hpw,

    // Admin mailbox
    input  wire                  mbx_valid,
    input  wire [`SMB_TAG_W-1:0] mbx_tag,
    input  wire [`SMB_SQE_W-1:0] mbx_sqe,
    output wire                  mbx_pop_valid,
    output wire [`SMB_TAG_W-1:0] mbx_pop_tag,

    // Firmware data moves
    output wire                     fwm_valid,
    input  wire                     fwm_ready,
    output wire [   `SMB_TAG_W-1:0] fwm_tag,
    output wire                     fwm_dir,
    output wire [ `SMB_BYTES_W-1:0] fwm_offset,
    output wire [ `SMB_BYTES_W-1:0] fwm_len,
    output wire [ `SMB_BYTES_W-1:0] fwm_buflen,
    input  wire                     mvd_valid,
    input  wire [   `SMB_TAG_W-1:0] mvd_tag,
    input  wire [`SMB_STATUS_W-1:0] mvd_status,

    // Firmware completions
    output wire                     fwc_valid,
    input  wire                     fwc_ready,
    output wire [   `SMB_TAG_W-1:0] fwc_tag,
    output wire [`SMB_STATUS_W-1:0] fwc_status,
    output wire [             31:0] fwc_dw0,

    // Abort requests and answers
    output wire                  abr_valid,
    input  wire                  abr_ready,
    output wire [`SMB_QID_W-1:0] abr_sqid,
    output wire [`SMB_CID_W-1:0] abr_cid,
    input  wire                  abs_valid,
    input  wire                  abs_found,

    // Error log
    input  wire                 elog_valid,
    output wire                 elog_ready,
    input  wire [`SMB_EV_W-1:0] elog_data
);

  localparam MBX_W = `SMB_TAG_W + `SMB_SQE_W;
  localparam MBX_PTR_W = 4;
  localparam MVD_W = `SMB_TAG_W + `SMB_STATUS_W;
  localparam MVD_DEPTH = 16;
  localparam MVD_PTR_W = 4;
  localparam QOP_DONE_BIT = 1;
  localparam ATTR_CQID_LSB = 0;
  localparam ATTR_PRIO_LSB = 8;
  localparam ATTR_VECTOR_LSB = 16;
  localparam ATTR_IEN_BIT = 24;
  localparam CMD_CODE_LSB = 0;
  localparam CMD_QID_LSB = 8;
  localparam COAL_FIELD_W = 8;
  localparam COAL_THRESHOLD_LSB = 0;
  localparam COAL_TIME_LSB = 8;
  localparam ARB_BURST_W = 3;
  localparam ARB_WEIGHT_W = 8;
  localparam ARB_BURST_LSB = 0;
  localparam ARB_LPW_LSB = 8;
  localparam ARB_MPW_LSB = 16;
  localparam ARB_HPW_LSB = 24;
  localparam SC_W = 8;
  localparam SCT_W = 3;
  localparam CPL_SC_LSB = 0;
  localparam CPL_SCT_LSB = 8;
  localparam ABORT_SQID_LSB = 0;
  localparam ABORT_CID_LSB = 16;
  localparam PENDING_BIT = 15;
  localparam MOVE_DIR_BIT = 0;
  localparam SWEEP_INTERVAL_RESET = 16'd1024;
  localparam DROP_MBX_LSB = 0;
  localparam DROP_QOP_BIT = 8;
  localparam DROP_MOVE_BIT = 9;
  localparam DROP_ABORT_BIT = 10;
  localparam MOVE_OPEN_W = 6;

  // Track the quiesce. Firmware state tied to commands is dropped when it starts, and
  // requests written until the queues are cleared are ignored.
  reg  qsc_stop_d_reg;
  reg  quiescing_reg;
  wire qsc_start = qsc_stop && !qsc_stop_d_reg;
  wire quiescing = qsc_start || quiescing_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      qsc_stop_d_reg <= 1'b0;
      quiescing_reg  <= 1'b0;
    end else begin
      qsc_stop_d_reg <= qsc_stop;
      if (qsc_start) begin
        quiescing_reg <= 1'b1;
      end else if (qsc_clear) begin
        quiescing_reg <= 1'b0;
      end
    end
  end

  // Decode the transfer
  wire [`SMB_PADDR_W-1:0] apb_word = {s_apb_paddr[15:2], 2'b00};
  wire access = s_apb_psel && s_apb_penable;
  wire setup = s_apb_psel && !s_apb_penable;
  wire setup_read = setup && !s_apb_pwrite;
  wire setup_write = setup && s_apb_pwrite;

  reg fwm_valid_reg;
  reg fwc_valid_reg;
  reg abr_valid_reg;

  // Registered read data
  reg [31:0] read_data_reg;
  reg move_take_reg;
  reg answer_take_reg;

  // Hold a request write while the previous request of its kind is pending. The wait
  // is registered from the request state of the next cycle, so pready depends on no
  // port. The address and direction are held through the transfer, so the wait seen
  // in the access phase is the same as one decoded there.
  reg stall_reg;
  wire fwm_held = fwm_valid_reg && !fwm_ready && !qsc_start;
  wire fwc_held = fwc_valid_reg && !fwc_ready && !qsc_start;
  wire abr_held = abr_valid_reg && !abr_ready && !qsc_start;
  wire stall_next = s_apb_psel && s_apb_pwrite &&
       (((apb_word == `SMB_APB_MOVE_CMD) && fwm_held) ||
        ((apb_word == `SMB_APB_CPL_STATUS) && fwc_held) ||
        ((apb_word == `SMB_APB_ABORT_REQ) && abr_held));

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_reg <= 1'b0;
    end else begin
      stall_reg <= stall_next;
    end
  end

  assign s_apb_pready  = rst_n && !stall_reg;
  assign s_apb_pslverr = 1'b0;

  wire write_done = access && s_apb_pwrite && s_apb_pready;
  wire read_done = access && !s_apb_pwrite && s_apb_pready;
  wire [31:0] wdata = s_apb_pwdata;

  wire ns_hit = ({apb_word[15:8], 8'd0} == `SMB_APB_NS_BASE);
  wire [`SMB_NSIDX_W-1:0] ns_index = s_apb_paddr[7:4];
  wire mbx_sqe_hit = ({apb_word[15:6], 6'd0} == `SMB_APB_MBX_SQE);
  wire coal_disable_hit = ({apb_word[15:4], 4'd0} == `SMB_APB_COAL_DISABLE);

  // Match a completed access to one register
  function access_to;
    input [`SMB_PADDR_W-1:0] word;
    input [`SMB_PADDR_W-1:0] offset;
    input done;
    begin
      access_to = done && (word == offset);
    end
  endfunction

  // Queue operation state, cancelled by a quiesce
  // A cancelled operation that the queue context had taken still ends with a done pulse,
  // which is swallowed.
  reg qop_valid_reg;
  reg qop_wait_reg;
  reg qop_orphan_reg;
  wire qop_busy = qop_valid_reg || qop_wait_reg;
  wire qop_start = access_to(
      apb_word, `SMB_APB_QOP_CMD, write_done
  ) && !qop_busy && !quiescing && !qop_orphan_reg;
  wire qop_cancel = qsc_start && qop_busy && !qop_done_valid;
  wire qop_accept = qop_done_valid && !qop_orphan_reg && !quiescing_reg;

  // Interrupt causes
  reg irq_move_reg;
  reg irq_abort_reg;
  reg irq_qop_reg;
  reg irq_cc_reg;
  reg [`SMB_IRQ_W-1:0] irq_enable_reg;
  reg fw_irq_reg;

  reg [MBX_PTR_W:0] mbx_count_reg;
  wire mbx_live = (mbx_count_reg != {(MBX_PTR_W + 1) {1'b0}});
  reg [`SMB_IRQ_W-1:0] irq_status;

  always @(*) begin
    irq_status                     = {`SMB_IRQ_W{1'b0}};
    irq_status[`SMB_IRQ_MBX]       = mbx_live;
    irq_status[`SMB_IRQ_MOVE_DONE] = irq_move_reg;
    irq_status[`SMB_IRQ_ABORT_ANS] = irq_abort_reg;
    irq_status[`SMB_IRQ_ELOG]      = elog_valid;
    irq_status[`SMB_IRQ_QOP_DONE]  = irq_qop_reg;
    irq_status[`SMB_IRQ_CC_CHANGE] = irq_cc_reg;
  end

  wire irq_clear = access_to(apb_word, `SMB_APB_IRQ_STATUS, write_done);
  wire qop_clear = access_to(apb_word, `SMB_APB_QOP_STATUS, write_done) && wdata[QOP_DONE_BIT];

  // Set wins over a clear in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_move_reg   <= 1'b0;
      irq_abort_reg  <= 1'b0;
      irq_qop_reg    <= 1'b0;
      irq_cc_reg     <= 1'b0;
      irq_enable_reg <= {`SMB_IRQ_W{1'b0}};
      fw_irq_reg     <= 1'b0;
    end else begin
      irq_move_reg <= (mvd_valid && !quiescing) ||
                      (irq_move_reg && !(irq_clear && wdata[`SMB_IRQ_MOVE_DONE]) && !qsc_start);
      irq_abort_reg <= (abs_valid && !quiescing) ||
                       (irq_abort_reg && !(irq_clear && wdata[`SMB_IRQ_ABORT_ANS]));
      irq_qop_reg   <= qop_accept || qop_cancel ||
                       (irq_qop_reg && !(irq_clear && wdata[`SMB_IRQ_QOP_DONE]) && !qop_clear);
      irq_cc_reg <= cc_change || (irq_cc_reg && !(irq_clear && wdata[`SMB_IRQ_CC_CHANGE]));
      if (access_to(apb_word, `SMB_APB_IRQ_ENABLE, write_done)) begin
        irq_enable_reg <= wdata[`SMB_IRQ_W-1:0];
      end
      fw_irq_reg <= |(irq_status & irq_enable_reg);
    end
  end

  assign fw_irq = fw_irq_reg;

  // Queue admin commands for firmware. An entry is counted one cycle after its
  // RAM write, so the head read has caught up.
  reg [MBX_PTR_W-1:0] mbx_wr_ptr_reg;
  reg [MBX_PTR_W-1:0] mbx_rd_ptr_reg;
  reg mbx_push_reg;
  wire mbx_push = rst_n && mbx_valid;
  wire mbx_pop = access_to(apb_word, `SMB_APB_MBX_POP, write_done) && mbx_live && !quiescing;
  wire [MBX_PTR_W-1:0] mbx_rd_ptr_next = mbx_rd_ptr_reg + {{(MBX_PTR_W - 1) {1'b0}}, mbx_pop};
  wire [MBX_W-1:0] mbx_head;

  smb_ram_1r1w #(
      .DEPTH (`SMB_MBX_DEPTH),
      .WIDTH (MBX_W),
      .ADDR_W(MBX_PTR_W)
  ) u_mailbox (
      .clk    (clk),
      .wr_en  (mbx_push),
      .wr_addr(mbx_wr_ptr_reg),
      .wr_data({mbx_tag, mbx_sqe}),
      .rd_en  (1'b1),
      .rd_addr(mbx_rd_ptr_next),
      .rd_data(mbx_head)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      mbx_wr_ptr_reg <= {MBX_PTR_W{1'b0}};
      mbx_rd_ptr_reg <= {MBX_PTR_W{1'b0}};
      mbx_count_reg  <= {(MBX_PTR_W + 1) {1'b0}};
      mbx_push_reg   <= 1'b0;
    end else if (qsc_start) begin
      // Empty the mailbox, admission takes no entry during a quiesce
      mbx_push_reg   <= 1'b0;
      mbx_rd_ptr_reg <= mbx_wr_ptr_reg;
      mbx_count_reg  <= {(MBX_PTR_W + 1) {1'b0}};
    end else begin
      mbx_push_reg   <= mbx_push;
      mbx_rd_ptr_reg <= mbx_rd_ptr_next;
      if (mbx_push) begin
        mbx_wr_ptr_reg <= mbx_wr_ptr_reg + 1'b1;
      end
      mbx_count_reg <= mbx_count_reg + {{MBX_PTR_W{1'b0}}, mbx_push_reg} -
                       {{MBX_PTR_W{1'b0}}, mbx_pop};
    end
  end

  wire [`SMB_TAG_W-1:0] mbx_head_tag = mbx_live ? mbx_head[MBX_W-1:`SMB_SQE_W] : {`SMB_TAG_W{1'b0}};

  // Report the pop a cycle late, from registers
  reg mbx_pop_valid_reg;
  reg [`SMB_TAG_W-1:0] mbx_pop_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mbx_pop_valid_reg <= 1'b0;
      mbx_pop_tag_reg   <= {`SMB_TAG_W{1'b0}};
    end else begin
      mbx_pop_valid_reg <= mbx_pop;
      if (mbx_pop) begin
        mbx_pop_tag_reg <= mbx_head_tag;
      end
    end
  end

  assign mbx_pop_valid = mbx_pop_valid_reg;
  assign mbx_pop_tag   = mbx_pop_tag_reg;
  wire [31:0] mbx_head_word = mbx_live ? mbx_head[{1'b0, s_apb_paddr[5:2], 5'd0}+:32] : 32'd0;

  // Stage queue operations
  reg [63:0] qop_base_reg;
  reg [`SMB_QSIZE_W-1:0] qop_size_reg;
  reg [`SMB_QID_W-1:0] qop_cqid_reg;
  reg [`SMB_PRIO_W-1:0] qop_prio_reg;
  reg [`SMB_VEC_W-1:0] qop_vector_reg;
  reg qop_ien_reg;
  reg [`SMB_QOP_W-1:0] qop_code_reg;
  reg [`SMB_QID_W-1:0] qop_qid_reg;
  reg [63:0] req_base_reg;
  reg [`SMB_QSIZE_W-1:0] req_size_reg;
  reg [`SMB_QID_W-1:0] req_cqid_reg;
  reg [`SMB_PRIO_W-1:0] req_prio_reg;
  reg [`SMB_VEC_W-1:0] req_vector_reg;
  reg req_ien_reg;
  reg [`SMB_QOP_W-1:0] qop_status_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      qop_base_reg   <= 64'd0;
      qop_size_reg   <= {`SMB_QSIZE_W{1'b0}};
      qop_cqid_reg   <= {`SMB_QID_W{1'b0}};
      qop_prio_reg   <= {`SMB_PRIO_W{1'b0}};
      qop_vector_reg <= {`SMB_VEC_W{1'b0}};
      qop_ien_reg    <= 1'b0;
      qop_code_reg   <= {`SMB_QOP_W{1'b0}};
      qop_qid_reg    <= {`SMB_QID_W{1'b0}};
    end else if (write_done) begin
      case (apb_word)
        `SMB_APB_QOP_BASE_LO: qop_base_reg[31:0] <= wdata;
        `SMB_APB_QOP_BASE_HI: qop_base_reg[63:32] <= wdata;
        `SMB_APB_QOP_SIZE:    qop_size_reg <= wdata[`SMB_QSIZE_W-1:0];
        `SMB_APB_QOP_ATTR: begin
          qop_cqid_reg   <= wdata[ATTR_CQID_LSB+:`SMB_QID_W];
          qop_prio_reg   <= wdata[ATTR_PRIO_LSB+:`SMB_PRIO_W];
          qop_vector_reg <= wdata[ATTR_VECTOR_LSB+:`SMB_VEC_W];
          qop_ien_reg    <= wdata[ATTR_IEN_BIT];
        end
        `SMB_APB_QOP_CMD: begin
          if (qop_start) begin
            qop_code_reg <= wdata[CMD_CODE_LSB+:`SMB_QOP_W];
            qop_qid_reg  <= wdata[CMD_QID_LSB+:`SMB_QID_W];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Copy the staging registers when the operation starts
  always @(posedge clk) begin
    if (qop_start) begin
      req_base_reg   <= qop_base_reg;
      req_size_reg   <= qop_size_reg;
      req_cqid_reg   <= qop_cqid_reg;
      req_prio_reg   <= qop_prio_reg;
      req_vector_reg <= qop_vector_reg;
      req_ien_reg    <= qop_ien_reg;
    end
  end

  // Hand the operation over and wait for its done pulse
  always @(posedge clk) begin
    if (!rst_n) begin
      qop_valid_reg  <= 1'b0;
      qop_wait_reg   <= 1'b0;
      qop_status_reg <= `SMB_QOPST_OK;
      qop_orphan_reg <= 1'b0;
    end else begin
      if (qop_start) begin
        qop_valid_reg <= 1'b1;
      end else if (qop_ready || qsc_start) begin
        qop_valid_reg <= 1'b0;
      end
      qop_wait_reg <= (qop_wait_reg || (qop_valid_reg && qop_ready)) && !qop_done_valid &&
          !qsc_start;
      if (qop_cancel) begin
        qop_orphan_reg <= qop_wait_reg || qop_ready;
      end else if (qop_done_valid) begin
        qop_orphan_reg <= 1'b0;
      end
      if (qop_cancel) begin
        qop_status_reg <= `SMB_QOPST_CANCELLED;
      end else if (qop_accept) begin
        qop_status_reg <= qop_done_status;
      end
    end
  end

  assign qop_valid  = qop_valid_reg;
  assign qop_code   = qop_code_reg;
  assign qop_qid    = qop_qid_reg;
  assign qop_base   = req_base_reg;
  assign qop_size   = req_size_reg;
  assign qop_cqid   = req_cqid_reg;
  assign qop_prio   = req_prio_reg;
  assign qop_vector = req_vector_reg;
  assign qop_ien    = req_ien_reg;

  // Hold the namespace table
  reg [63:0] ns_size_reg[0:`SMB_NNS-1];
  reg [4:0] ns_format_reg[0:`SMB_NNS-1];
  integer n;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < `SMB_NNS; n = n + 1) begin
        ns_size_reg[n]   <= 64'd0;
        ns_format_reg[n] <= 5'd0;
      end
    end else if (write_done && ns_hit) begin
      case (s_apb_paddr[3:2])
        2'd0: ns_size_reg[ns_index][31:0] <= wdata;
        2'd1: ns_size_reg[ns_index][63:32] <= wdata;
        2'd2: ns_format_reg[ns_index] <= {wdata[5:4], wdata[2:0]};
        default: begin
        end
      endcase
    end
  end

  // Flatten the namespace table
  genvar g;
  generate
    for (g = 0; g < `SMB_NNS; g = g + 1) begin : g_ns
      assign ns_table[g*`SMB_NS_W+:`SMB_NS_W] = {ns_format_reg[g], ns_size_reg[g]};
    end
  endgenerate

  // Hold firmware settings
  reg [`SMB_DADDR_W-1:`SMB_SLOT_SHIFT] data_base_reg;
  reg [`SMB_DADDR_W-1:`SMB_MSLOT_SHIFT] meta_base_reg;
  reg [15:0] pace_depth_reg;
  reg [31:0] cmd_timeout_reg;
  reg [15:0] sweep_interval_reg;
  reg [7:0] coal_threshold_reg;
  reg [7:0] coal_time_reg;
  reg [`SMB_NVEC-1:0] coal_disable_reg;
  reg [2:0] arb_burst_reg;
  reg [7:0] arb_lpw_reg;
  reg [7:0] arb_mpw_reg;
  reg [7:0] arb_hpw_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_base_reg      <= {(`SMB_DADDR_W - `SMB_SLOT_SHIFT) {1'b0}};
      meta_base_reg      <= {(`SMB_DADDR_W - `SMB_MSLOT_SHIFT) {1'b0}};
      pace_depth_reg     <= `SMB_PACE_DEPTH_RESET;
      cmd_timeout_reg    <= 32'd0;
      sweep_interval_reg <= SWEEP_INTERVAL_RESET;
      coal_threshold_reg <= 8'd0;
      coal_time_reg      <= 8'd0;
      coal_disable_reg   <= {`SMB_NVEC{1'b0}};
      arb_burst_reg      <= 3'd0;
      arb_lpw_reg        <= 8'd0;
      arb_mpw_reg        <= 8'd0;
      arb_hpw_reg        <= 8'd0;
    end else if (write_done) begin
      if (coal_disable_hit) begin
        case (s_apb_paddr[3:2])
          2'd0:    coal_disable_reg[31:0] <= wdata;
          2'd1:    coal_disable_reg[63:32] <= wdata;
          2'd2:    coal_disable_reg[95:64] <= wdata;
          default: coal_disable_reg[127:96] <= wdata;
        endcase
      end
      case (apb_word)
        `SMB_APB_DATA_BASE_LO: data_base_reg[31:`SMB_SLOT_SHIFT] <= wdata[31:`SMB_SLOT_SHIFT];
        `SMB_APB_DATA_BASE_HI: data_base_reg[`SMB_DADDR_W-1:32] <= wdata[`SMB_DADDR_W-33:0];
        `SMB_APB_META_BASE_LO: meta_base_reg[31:`SMB_MSLOT_SHIFT] <= wdata[31:`SMB_MSLOT_SHIFT];
        `SMB_APB_META_BASE_HI: meta_base_reg[`SMB_DADDR_W-1:32] <= wdata[`SMB_DADDR_W-33:0];
        `SMB_APB_PACE_DEPTH: pace_depth_reg <= wdata[15:0];
        `SMB_APB_CMD_TIMEOUT: cmd_timeout_reg <= wdata;
        `SMB_APB_SWEEP_INTERVAL: sweep_interval_reg <= wdata[15:0];
        `SMB_APB_COAL: begin
          coal_threshold_reg <= wdata[COAL_THRESHOLD_LSB+:COAL_FIELD_W];
          coal_time_reg      <= wdata[COAL_TIME_LSB+:COAL_FIELD_W];
        end
        `SMB_APB_ARB: begin
          arb_burst_reg <= wdata[ARB_BURST_LSB+:ARB_BURST_W];
          arb_lpw_reg   <= wdata[ARB_LPW_LSB+:ARB_WEIGHT_W];
          arb_mpw_reg   <= wdata[ARB_MPW_LSB+:ARB_WEIGHT_W];
          arb_hpw_reg   <= wdata[ARB_HPW_LSB+:ARB_WEIGHT_W];
        end
        default: begin
        end
      endcase
    end
  end

  assign data_base      = {data_base_reg, {`SMB_SLOT_SHIFT{1'b0}}};
  assign meta_base      = {meta_base_reg, {`SMB_MSLOT_SHIFT{1'b0}}};
  assign pace_depth     = pace_depth_reg;
  assign cmd_timeout    = cmd_timeout_reg;
  assign sweep_interval = sweep_interval_reg;
  assign coal_threshold = coal_threshold_reg;
  assign coal_time      = coal_time_reg;
  assign coal_disable   = coal_disable_reg;
  assign arb_burst      = arb_burst_reg;
  assign arb_lpw        = arb_lpw_reg;
  assign arb_mpw        = arb_mpw_reg;
  assign arb_hpw        = arb_hpw_reg;

  // Start firmware data moves
  reg [`SMB_TAG_W-1:0] move_tag_reg;
  reg [`SMB_BYTES_W-1:0] move_offset_reg;
  reg [`SMB_BYTES_W-1:0] move_len_reg;
  reg [`SMB_BYTES_W-1:0] move_buflen_reg;
  reg [`SMB_BYTES_W-1:0] fwm_buflen_reg;
  reg [MOVE_OPEN_W-1:0] move_open_reg;
  reg fwm_dir_reg;
  reg [`SMB_TAG_W-1:0] fwm_tag_reg;
  reg [`SMB_BYTES_W-1:0] fwm_offset_reg;
  reg [`SMB_BYTES_W-1:0] fwm_len_reg;

  wire move_start = access_to(apb_word, `SMB_APB_MOVE_CMD, write_done) && !quiescing;
  wire move_cancel = qsc_start && (fwm_valid_reg || (move_open_reg != {MOVE_OPEN_W{1'b0}}));
  wire mvd_keep = mvd_valid && !quiescing;

  always @(posedge clk) begin
    if (!rst_n) begin
      move_tag_reg    <= {`SMB_TAG_W{1'b0}};
      move_offset_reg <= {`SMB_BYTES_W{1'b0}};
      move_len_reg    <= {`SMB_BYTES_W{1'b0}};
      move_buflen_reg <= {`SMB_BYTES_W{1'b0}};
      move_open_reg   <= {MOVE_OPEN_W{1'b0}};
      fwm_valid_reg   <= 1'b0;
      fwm_dir_reg     <= 1'b0;
    end else begin
      if (access_to(apb_word, `SMB_APB_MOVE_BUFLEN, write_done)) begin
        move_buflen_reg <= wdata[`SMB_BYTES_W-1:0];
      end

      // Count moves taken and not yet reported
      if (qsc_start) begin
        move_open_reg <= {MOVE_OPEN_W{1'b0}};
      end else begin
        move_open_reg <= move_open_reg + {{(MOVE_OPEN_W - 1) {1'b0}}, fwm_valid_reg && fwm_ready} -
            {{(MOVE_OPEN_W - 1) {1'b0}}, mvd_keep};
      end

      if (access_to(apb_word, `SMB_APB_MOVE_TAG, write_done)) begin
        move_tag_reg <= wdata[`SMB_TAG_W-1:0];
      end
      if (access_to(apb_word, `SMB_APB_MOVE_OFFSET, write_done)) begin
        move_offset_reg <= wdata[`SMB_BYTES_W-1:0];
      end
      if (access_to(apb_word, `SMB_APB_MOVE_LEN, write_done)) begin
        move_len_reg <= wdata[`SMB_BYTES_W-1:0];
      end
      if (move_start) begin
        fwm_valid_reg <= 1'b1;
        fwm_dir_reg   <= wdata[MOVE_DIR_BIT];
      end else if (fwm_ready || qsc_start) begin
        fwm_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (move_start) begin
      fwm_tag_reg    <= move_tag_reg;
      fwm_offset_reg <= move_offset_reg;
      fwm_len_reg    <= move_len_reg;
      fwm_buflen_reg <= move_buflen_reg;
    end
  end

  assign fwm_valid  = fwm_valid_reg;
  assign fwm_dir    = fwm_dir_reg;
  assign fwm_tag    = fwm_tag_reg;
  assign fwm_offset = fwm_offset_reg;
  assign fwm_len    = fwm_len_reg;
  assign fwm_buflen = fwm_buflen_reg;

  // Queue move results
  wire               mvd_out_valid;
  wire [  MVD_W-1:0] mvd_out_data;
  wire               mvd_pop = read_done && move_take_reg && !qsc_start;
  /* verilator lint_off UNUSEDSIGNAL */
  // The move-done FIFO has no backpressure, and only the bound checker reads its room flag
  wire               mvd_room;
  wire [MVD_PTR_W:0] mvd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  smb_fifo #(
      .WIDTH(MVD_W),
      .DEPTH(MVD_DEPTH),
      .PTR_W(MVD_PTR_W)
  ) u_move_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_start),
      .in_valid (mvd_keep),
      .in_ready (mvd_room),
      .in_data  ({mvd_status, mvd_tag}),
      .out_valid(mvd_out_valid),
      .out_ready(mvd_pop),
      .out_data (mvd_out_data),
      .count    (mvd_count)
  );

  // Submit firmware completions
  reg [`SMB_TAG_W-1:0] cpl_tag_reg;
  reg [31:0] cpl_dw0_reg;
  reg [7:0] cpl_sc_reg;
  reg [2:0] cpl_sct_reg;
  reg [`SMB_TAG_W-1:0] fwc_tag_reg;
  reg [31:0] fwc_dw0_reg;

  wire cpl_start = access_to(apb_word, `SMB_APB_CPL_STATUS, write_done) && !quiescing;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_tag_reg   <= {`SMB_TAG_W{1'b0}};
      cpl_dw0_reg   <= 32'd0;
      cpl_sc_reg    <= 8'd0;
      cpl_sct_reg   <= 3'd0;
      fwc_valid_reg <= 1'b0;
    end else begin
      if (access_to(apb_word, `SMB_APB_CPL_TAG, write_done)) begin
        cpl_tag_reg <= wdata[`SMB_TAG_W-1:0];
      end
      if (access_to(apb_word, `SMB_APB_CPL_DW0, write_done)) begin
        cpl_dw0_reg <= wdata;
      end
      if (cpl_start) begin
        cpl_sc_reg    <= wdata[CPL_SC_LSB+:SC_W];
        cpl_sct_reg   <= wdata[CPL_SCT_LSB+:SCT_W];
        fwc_valid_reg <= 1'b1;
      end else if (fwc_ready || qsc_start) begin
        fwc_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cpl_start) begin
      fwc_tag_reg <= cpl_tag_reg;
      fwc_dw0_reg <= cpl_dw0_reg;
    end
  end

  assign fwc_valid  = fwc_valid_reg;
  assign fwc_tag    = fwc_tag_reg;
  assign fwc_dw0    = fwc_dw0_reg;
  assign fwc_status = {cpl_sct_reg, cpl_sc_reg};

  // Pass Abort requests and answers
  reg [`SMB_QID_W-1:0] abr_sqid_reg;
  reg [`SMB_CID_W-1:0] abr_cid_reg;
  reg answer_valid_reg;
  reg answer_found_reg;

  reg abort_open_reg;
  wire abort_start = access_to(apb_word, `SMB_APB_ABORT_REQ, write_done) && !quiescing;
  wire abort_cancel = qsc_start && (abr_valid_reg || abort_open_reg);
  wire answer_read = read_done && answer_take_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      abr_valid_reg    <= 1'b0;
      abr_sqid_reg     <= {`SMB_QID_W{1'b0}};
      abr_cid_reg      <= {`SMB_CID_W{1'b0}};
      answer_valid_reg <= 1'b0;
      answer_found_reg <= 1'b0;
      abort_open_reg   <= 1'b0;
    end else begin
      if (abort_start) begin
        abr_valid_reg <= 1'b1;
        abr_sqid_reg  <= wdata[ABORT_SQID_LSB+:`SMB_QID_W];
        abr_cid_reg   <= wdata[ABORT_CID_LSB+:`SMB_CID_W];
      end else if (abr_ready || qsc_start) begin
        abr_valid_reg <= 1'b0;
      end

      // Remember a request taken and not yet answered
      if (qsc_start || abs_valid) begin
        abort_open_reg <= 1'b0;
      end else if (abr_valid_reg && abr_ready) begin
        abort_open_reg <= 1'b1;
      end

      if (abs_valid && !quiescing) begin
        answer_valid_reg <= 1'b1;
        answer_found_reg <= abs_found;
      end else if (answer_read) begin
        answer_valid_reg <= 1'b0;
      end
    end
  end

  assign abr_valid = abr_valid_reg;
  assign abr_sqid  = abr_sqid_reg;
  assign abr_cid   = abr_cid_reg;

  // Record what the last quiesce dropped
  reg [31:0] qsc_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      qsc_drop_reg <= 32'd0;
    end else if (qsc_start) begin
      qsc_drop_reg <= 32'd0;
      qsc_drop_reg[DROP_MBX_LSB+:MBX_PTR_W+1] <= mbx_count_reg + {{MBX_PTR_W{1'b0}}, mbx_push_reg};
      qsc_drop_reg[DROP_QOP_BIT] <= qop_cancel;
      qsc_drop_reg[DROP_MOVE_BIT] <= move_cancel;
      qsc_drop_reg[DROP_ABORT_BIT] <= abort_cancel;
    end
  end

  // Pop the error log in the access cycle of the write, as decoded in its setup cycle,
  // so that the next read sees the next entry. Only an entry present in the setup cycle
  // is popped, and an event arriving later is kept.
  reg elog_pop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      elog_pop_reg <= 1'b0;
    end else begin
      elog_pop_reg <= setup_write && (apb_word == `SMB_APB_ELOG_POP) && elog_valid;
    end
  end

  assign elog_ready = rst_n && elog_pop_reg;

  // Select read data
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (ns_hit) begin
      case (s_apb_paddr[3:2])
        2'd0: read_value = ns_size_reg[ns_index][31:0];
        2'd1: read_value = ns_size_reg[ns_index][63:32];
        2'd2:
        read_value = {26'd0, ns_format_reg[ns_index][4:3], 1'b0, ns_format_reg[ns_index][2:0]};
        default: read_value = 32'd0;
      endcase
    end else if (mbx_sqe_hit) begin
      read_value = mbx_head_word;
    end else if (coal_disable_hit) begin
      case (s_apb_paddr[3:2])
        2'd0:    read_value = coal_disable_reg[31:0];
        2'd1:    read_value = coal_disable_reg[63:32];
        2'd2:    read_value = coal_disable_reg[95:64];
        default: read_value = coal_disable_reg[127:96];
      endcase
    end else begin
      case (apb_word)
        `SMB_APB_ID: read_value = `SMB_APB_ID_VALUE;
        `SMB_APB_IRQ_STATUS: read_value = {{(32 - `SMB_IRQ_W) {1'b0}}, irq_status};
        `SMB_APB_IRQ_ENABLE: read_value = {{(32 - `SMB_IRQ_W) {1'b0}}, irq_enable_reg};
        `SMB_APB_CTRL_STATUS:
        read_value = {22'd0, cc_shn, 2'd0, csts_shst, 1'b0, csts_cfs, csts_rdy, cc_en};
        `SMB_APB_QSC_DROP: read_value = qsc_drop_reg;
        `SMB_APB_MBX_STATUS: read_value = {{(31 - MBX_PTR_W) {1'b0}}, mbx_count_reg};
        `SMB_APB_MBX_TAG: read_value = {{(32 - `SMB_TAG_W) {1'b0}}, mbx_head_tag};
        `SMB_APB_QOP_BASE_LO: read_value = qop_base_reg[31:0];
        `SMB_APB_QOP_BASE_HI: read_value = qop_base_reg[63:32];
        `SMB_APB_QOP_SIZE: read_value = {{(32 - `SMB_QSIZE_W) {1'b0}}, qop_size_reg};
        `SMB_APB_QOP_ATTR: begin
          read_value[ATTR_CQID_LSB+:`SMB_QID_W]   = qop_cqid_reg;
          read_value[ATTR_PRIO_LSB+:`SMB_PRIO_W]  = qop_prio_reg;
          read_value[ATTR_VECTOR_LSB+:`SMB_VEC_W] = qop_vector_reg;
          read_value[ATTR_IEN_BIT]                = qop_ien_reg;
        end
        `SMB_APB_QOP_CMD: begin
          read_value[CMD_CODE_LSB+:`SMB_QOP_W] = qop_code_reg;
          read_value[CMD_QID_LSB+:`SMB_QID_W]  = qop_qid_reg;
        end
        `SMB_APB_QOP_STATUS: read_value = {25'd0, qop_status_reg, 2'd0, irq_qop_reg, qop_busy};
        `SMB_APB_DATA_BASE_LO:
        read_value = {data_base_reg[31:`SMB_SLOT_SHIFT], {`SMB_SLOT_SHIFT{1'b0}}};
        `SMB_APB_DATA_BASE_HI: read_value = {24'd0, data_base_reg[`SMB_DADDR_W-1:32]};
        `SMB_APB_META_BASE_LO:
        read_value = {meta_base_reg[31:`SMB_MSLOT_SHIFT], {`SMB_MSLOT_SHIFT{1'b0}}};
        `SMB_APB_META_BASE_HI: read_value = {24'd0, meta_base_reg[`SMB_DADDR_W-1:32]};
        `SMB_APB_PACE_DEPTH: read_value = {16'd0, pace_depth_reg};
        `SMB_APB_CMD_TIMEOUT: read_value = cmd_timeout_reg;
        `SMB_APB_SWEEP_INTERVAL: read_value = {16'd0, sweep_interval_reg};
        `SMB_APB_COAL: begin
          read_value[COAL_THRESHOLD_LSB+:COAL_FIELD_W] = coal_threshold_reg;
          read_value[COAL_TIME_LSB+:COAL_FIELD_W]      = coal_time_reg;
        end
        `SMB_APB_ARB: begin
          read_value[ARB_BURST_LSB+:ARB_BURST_W] = arb_burst_reg;
          read_value[ARB_LPW_LSB+:ARB_WEIGHT_W]  = arb_lpw_reg;
          read_value[ARB_MPW_LSB+:ARB_WEIGHT_W]  = arb_mpw_reg;
          read_value[ARB_HPW_LSB+:ARB_WEIGHT_W]  = arb_hpw_reg;
        end
        `SMB_APB_MOVE_TAG: read_value = {{(32 - `SMB_TAG_W) {1'b0}}, move_tag_reg};
        `SMB_APB_MOVE_OFFSET: read_value = {{(32 - `SMB_BYTES_W) {1'b0}}, move_offset_reg};
        `SMB_APB_MOVE_LEN: read_value = {{(32 - `SMB_BYTES_W) {1'b0}}, move_len_reg};
        `SMB_APB_MOVE_BUFLEN: read_value = {{(32 - `SMB_BYTES_W) {1'b0}}, move_buflen_reg};
        `SMB_APB_MOVE_CMD: begin
          read_value[MOVE_DIR_BIT] = fwm_dir_reg;
          read_value[PENDING_BIT]  = fwm_valid_reg;
        end
        `SMB_APB_MOVE_DONE:
        read_value = mvd_out_valid ? {1'b1, 4'd0, mvd_out_data[MVD_W-1:`SMB_TAG_W], 6'd0,
                                      mvd_out_data[`SMB_TAG_W-1:0]} : 32'd0;
        `SMB_APB_CPL_TAG: read_value = {{(32 - `SMB_TAG_W) {1'b0}}, cpl_tag_reg};
        `SMB_APB_CPL_DW0: read_value = cpl_dw0_reg;
        `SMB_APB_CPL_STATUS: begin
          read_value[CPL_SC_LSB+:SC_W]   = cpl_sc_reg;
          read_value[CPL_SCT_LSB+:SCT_W] = cpl_sct_reg;
          read_value[PENDING_BIT]        = fwc_valid_reg;
        end
        `SMB_APB_ABORT_REQ: begin
          read_value[ABORT_SQID_LSB+:`SMB_QID_W] = abr_sqid_reg;
          read_value[PENDING_BIT]                = abr_valid_reg;
          read_value[ABORT_CID_LSB+:`SMB_CID_W]  = abr_cid_reg;
        end
        `SMB_APB_ABORT_ANS: read_value = {answer_valid_reg, 30'd0, answer_found_reg};
        `SMB_APB_ELOG_STATUS: read_value = {31'd0, elog_valid};
        `SMB_APB_ELOG_DATA0: read_value = elog_valid ? elog_data[31:0] : 32'd0;
        `SMB_APB_ELOG_DATA1: read_value = elog_valid ? elog_data[63:32] : 32'd0;
        default: read_value = 32'd0;
      endcase
    end
  end

  // Register the read data in the setup cycle to keep the address off the prdata path.
  // A MOVE_DONE or ABORT_ANS read removes only the entry it returned, and an answer
  // arriving in the setup cycle stays valid.
  always @(posedge clk) begin
    if (!rst_n) begin
      read_data_reg <= 32'd0;
    end else if (setup_read) begin
      read_data_reg <= read_value;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      move_take_reg   <= 1'b0;
      answer_take_reg <= 1'b0;
    end else begin
      move_take_reg <= setup_read && (apb_word == `SMB_APB_MOVE_DONE) && mvd_out_valid;
      answer_take_reg <= setup_read && (apb_word == `SMB_APB_ABORT_ANS) && answer_valid_reg &&
                         !abs_valid;
    end
  end

  assign s_apb_prdata = read_data_reg;

endmodule
