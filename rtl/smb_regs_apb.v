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
    output wire [ `SMB_NNS*`SMB_NS_W-1:0] ns_table,
    output wire [       `SMB_DADDR_W-1:0] data_base,
    output wire [       `SMB_DADDR_W-1:0] meta_base,
    output wire [                   15:0] pace_depth,
    output wire [                   31:0] cmd_timeout,
    output wire [                   15:0] sweep_interval,
    output wire [        `SMB_ZASL_W-1:0] zasl,
    output wire [                    7:0] coal_threshold,
    output wire [                    7:0] coal_time,
    output wire [          `SMB_NVEC-1:0] coal_disable,
    output wire [                    2:0] arb_burst,
    output wire [                    7:0] arb_lpw,
    output wire [                    7:0] arb_mpw,
    output wire [                    7:0] arb_hpw,
    output wire [                    2:0] copy_ctrl,
    output wire [`SMB_NNS*`SMB_CPT_W-1:0] copy_table,

    // Admin mailbox
    input  wire                  mbx_valid,
    input  wire [`SMB_TAG_W-1:0] mbx_tag,
    input  wire [`SMB_SQE_W-1:0] mbx_sqe,
    output wire                  mbx_pop_valid,
    output wire [`SMB_TAG_W-1:0] mbx_pop_tag,

    // Firmware data moves
    output wire                     fwm_valid,
    input  wire [              1:0] fwm_ready,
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

  localparam QOP_DONE_BIT = 1;
  localparam DROP_MBX_LSB = 0;
  localparam DROP_QOP_BIT = 8;
  localparam DROP_MOVE_BIT = 9;
  localparam DROP_ABORT_BIT = 10;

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

  // Take requests only while the controller is enabled and ready and no shutdown is
  // asked for. At other times every command is dead or about to be, so a request then
  // would act on state that the next enable has cleared.
  wire req_closed = !cc_en || (cc_shn != 2'b00) || !csts_rdy || qsc_stop;

  // Decode the transfer
  wire [`SMB_PADDR_W-1:0] apb_word = {s_apb_paddr[15:2], 2'b00};
  wire access = s_apb_psel && s_apb_penable;
  wire setup = s_apb_psel && !s_apb_penable;
  wire setup_read = setup && !s_apb_pwrite;
  wire setup_write = setup && s_apb_pwrite;

  // Hold a request write while the previous request of its kind is pending. The wait
  // is registered from the request state of the next cycle, so pready depends on no
  // port. The address and direction are held through the transfer, so the wait seen
  // in the access phase is the same as one decoded there.
  reg stall_reg;
  wire fwm_held = fwm_valid && !fwm_ready[fwm_dir] && !qsc_start;
  wire fwc_held = fwc_valid && !fwc_ready && !qsc_start;
  wire abr_held = abr_valid && !abr_ready && !qsc_start;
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

  // Admin mailbox
  wire mbx_live;
  wire [`SMB_MBX_CNT_W-1:0] mbx_count;
  wire [`SMB_MBX_CNT_W-1:0] mbx_drop_count;
  wire [`SMB_TAG_W-1:0] mbx_head_tag;
  wire [31:0] mbx_head_word;

  smb_regs_mbx u_mbx (
      .clk          (clk),
      .rst_n        (rst_n),
      .qsc_start    (qsc_start),
      .quiescing    (quiescing),
      .mbx_valid    (mbx_valid),
      .mbx_tag      (mbx_tag),
      .mbx_sqe      (mbx_sqe),
      .pop_write    (write_done && (apb_word == `SMB_APB_MBX_POP)),
      .word_select  (s_apb_paddr[5:2]),
      .live         (mbx_live),
      .count        (mbx_count),
      .drop_count   (mbx_drop_count),
      .head_tag     (mbx_head_tag),
      .head_word    (mbx_head_word),
      .mbx_pop_valid(mbx_pop_valid),
      .mbx_pop_tag  (mbx_pop_tag)
  );

  // Queue operations
  reg irq_qop_reg;
  wire qop_cancel;
  wire qop_accept;
  wire [31:0] qop_read_value;

  smb_regs_qop u_qop (
      .clk            (clk),
      .rst_n          (rst_n),
      .qsc_start      (qsc_start),
      .quiesce_held   (quiescing_reg),
      .closed         (req_closed),
      .write_done     (write_done),
      .apb_word       (apb_word),
      .wdata          (wdata),
      .done_flag      (irq_qop_reg),
      .cancel         (qop_cancel),
      .accept         (qop_accept),
      .read_value     (qop_read_value),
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
      .qop_done_status(qop_done_status)
  );

  // Settings and namespace table
  wire [31:0] cfg_read_value;

  smb_regs_cfg u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_done    (write_done),
      .apb_word      (apb_word),
      .wdata         (wdata),
      .read_value    (cfg_read_value),
      .ns_table      (ns_table),
      .data_base     (data_base),
      .meta_base     (meta_base),
      .pace_depth    (pace_depth),
      .cmd_timeout   (cmd_timeout),
      .sweep_interval(sweep_interval),
      .zasl          (zasl),
      .coal_threshold(coal_threshold),
      .coal_time     (coal_time),
      .coal_disable  (coal_disable),
      .arb_burst     (arb_burst),
      .arb_lpw       (arb_lpw),
      .arb_mpw       (arb_mpw),
      .arb_hpw       (arb_hpw)
  );

  // Copy control and limits
  wire [31:0] copy_read_value;

  smb_regs_copy u_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_done(write_done),
      .apb_word  (apb_word),
      .wdata     (wdata),
      .read_value(copy_read_value),
      .ns_table  (ns_table),
      .copy_ctrl (copy_ctrl),
      .copy_table(copy_table)
  );

  // Moves, completions and Abort requests
  wire move_cancel;
  wire abort_cancel;
  wire [31:0] req_read_value;

  smb_regs_req u_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .qsc_start   (qsc_start),
      .quiescing   (quiescing),
      .closed      (req_closed),
      .write_done  (write_done),
      .read_done   (read_done),
      .setup_read  (setup_read),
      .apb_word    (apb_word),
      .wdata       (wdata),
      .move_cancel (move_cancel),
      .abort_cancel(abort_cancel),
      .read_value  (req_read_value),
      .fwm_valid   (fwm_valid),
      .fwm_ready   (fwm_ready),
      .fwm_tag     (fwm_tag),
      .fwm_dir     (fwm_dir),
      .fwm_offset  (fwm_offset),
      .fwm_len     (fwm_len),
      .fwm_buflen  (fwm_buflen),
      .mvd_valid   (mvd_valid),
      .mvd_tag     (mvd_tag),
      .mvd_status  (mvd_status),
      .fwc_valid   (fwc_valid),
      .fwc_ready   (fwc_ready),
      .fwc_tag     (fwc_tag),
      .fwc_status  (fwc_status),
      .fwc_dw0     (fwc_dw0),
      .abr_valid   (abr_valid),
      .abr_ready   (abr_ready),
      .abr_sqid    (abr_sqid),
      .abr_cid     (abr_cid),
      .abs_valid   (abs_valid),
      .abs_found   (abs_found)
  );

  // Interrupt causes
  reg irq_move_reg;
  reg irq_abort_reg;
  reg irq_cc_reg;
  reg [`SMB_IRQ_W-1:0] irq_enable_reg;
  reg fw_irq_reg;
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

  wire irq_clear = write_done && (apb_word == `SMB_APB_IRQ_STATUS);
  wire qop_clear = write_done && (apb_word == `SMB_APB_QOP_STATUS) && wdata[QOP_DONE_BIT];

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
      if (write_done && (apb_word == `SMB_APB_IRQ_ENABLE)) begin
        irq_enable_reg <= wdata[`SMB_IRQ_W-1:0];
      end
      fw_irq_reg <= |(irq_status & irq_enable_reg);
    end
  end

  assign fw_irq = fw_irq_reg;

  // Record what the last quiesce dropped
  reg [31:0] qsc_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      qsc_drop_reg <= 32'd0;
    end else if (qsc_start) begin
      qsc_drop_reg <= 32'd0;
      qsc_drop_reg[DROP_MBX_LSB+:`SMB_MBX_CNT_W] <= mbx_drop_count;
      qsc_drop_reg[DROP_QOP_BIT] <= qop_cancel;
      qsc_drop_reg[DROP_MOVE_BIT] <= move_cancel;
      qsc_drop_reg[DROP_ABORT_BIT] <= abort_cancel;
    end else if (quiescing_reg && mbx_valid) begin
      qsc_drop_reg[DROP_MBX_LSB+:`SMB_MBX_CNT_W] <=
          qsc_drop_reg[DROP_MBX_LSB+:`SMB_MBX_CNT_W] + 1'b1;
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
  wire mbx_sqe_hit = ({apb_word[15:6], 6'd0} == `SMB_APB_MBX_SQE);
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (mbx_sqe_hit) begin
      read_value = mbx_head_word;
    end else begin
      case (apb_word)
        `SMB_APB_ID: read_value = `SMB_APB_ID_VALUE;
        `SMB_APB_IRQ_STATUS: read_value = {{(32 - `SMB_IRQ_W) {1'b0}}, irq_status};
        `SMB_APB_IRQ_ENABLE: read_value = {{(32 - `SMB_IRQ_W) {1'b0}}, irq_enable_reg};
        `SMB_APB_CTRL_STATUS:
        read_value = {22'd0, cc_shn, 2'd0, csts_shst, 1'b0, csts_cfs, csts_rdy, cc_en};
        `SMB_APB_QSC_DROP: read_value = qsc_drop_reg;
        `SMB_APB_MBX_STATUS: read_value = {{(32 - `SMB_MBX_CNT_W) {1'b0}}, mbx_count};
        `SMB_APB_MBX_TAG: read_value = {{(32 - `SMB_TAG_W) {1'b0}}, mbx_head_tag};
        `SMB_APB_ELOG_STATUS: read_value = {31'd0, elog_valid};
        `SMB_APB_ELOG_DATA0: read_value = elog_valid ? elog_data[31:0] : 32'd0;
        `SMB_APB_ELOG_DATA1: read_value = elog_valid ? elog_data[63:32] : 32'd0;
        default: read_value = 32'd0;
      endcase
    end
  end

  // Register the read data in the setup cycle to keep the address off the prdata path
  reg [31:0] read_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_data_reg <= 32'd0;
    end else if (setup_read) begin
      read_data_reg <= read_value | qop_read_value | cfg_read_value | req_read_value |
          copy_read_value;
    end
  end

  assign s_apb_prdata = read_data_reg;

endmodule
