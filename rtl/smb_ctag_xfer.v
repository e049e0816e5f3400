// Command context and transfer records

`include "smb_defs.vh"

module smb_ctag_xfer (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire stop,
    input wire stop_seen,

    // Context write at admission
    input wire                    ctx_wr_en,
    input wire [  `SMB_TAG_W-1:0] ctx_wr_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `SMB_SQE_W-1:0] ctx_wr_sqe,      // command fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  `SMB_QID_W-1:0] ctx_wr_sqid,
    input wire                    ctx_wr_urgent,
    input wire                    ctx_wr_lba4k,
    input wire                    ctx_wr_meta,
    input wire                    ctx_wr_tuple16,
    input wire [             1:0] ctx_wr_pitype,
    input wire [  `SMB_PIF_W-1:0] ctx_wr_pif,
    input wire [  `SMB_STS_W-1:0] ctx_wr_sts,
    input wire                    ctx_wr_stc,
    input wire [  `SMB_SRT_W-1:0] ctx_wr_srt,
    input wire                    ctx_wr_zone,
    input wire                    ctx_wr_zfill,
    input wire [`SMB_BYTES_W-1:0] ctx_wr_bytes,
    input wire                    ctx_wr_copy,
    input wire [`SMB_NSIDX_W-1:0] ctx_wr_nsidx,

    // Report length of a Receive from its back-end completion
    input wire                  bec_valid,
    input wire [`SMB_TAG_W-1:0] bec_tag,
    input wire [          63:0] bec_lba,

    // Host-to-device sources
    input  wire                    h2d_urgent_valid,
    output wire                    h2d_urgent_ready,
    input  wire [  `SMB_TAG_W-1:0] h2d_urgent_tag,
    input  wire                    h2d_move_valid,
    output wire                    h2d_move_ready,
    input  wire [  `SMB_TAG_W-1:0] h2d_move_tag,
    input  wire [`SMB_BYTES_W-1:0] h2d_move_offset,
    input  wire [`SMB_BYTES_W-1:0] h2d_move_len,
    input  wire [`SMB_BYTES_W-1:0] h2d_move_total,
    input  wire                    h2d_normal_valid,
    output wire                    h2d_normal_ready,
    input  wire [  `SMB_TAG_W-1:0] h2d_normal_tag,

    // Device-to-host sources
    input  wire                    d2h_urgent_valid,
    output wire                    d2h_urgent_ready,
    input  wire [  `SMB_TAG_W-1:0] d2h_urgent_tag,
    input  wire                    d2h_move_valid,
    output wire                    d2h_move_ready,
    input  wire [  `SMB_TAG_W-1:0] d2h_move_tag,
    input  wire [`SMB_BYTES_W-1:0] d2h_move_offset,
    input  wire [`SMB_BYTES_W-1:0] d2h_move_len,
    input  wire [`SMB_BYTES_W-1:0] d2h_move_total,
    input  wire                    d2h_normal_valid,
    output wire                    d2h_normal_ready,
    input  wire [  `SMB_TAG_W-1:0] d2h_normal_tag,

    // Copies
    input  wire                  cp_head_valid,
    output wire                  cp_head_ready,
    input  wire [`SMB_TAG_W-1:0] cp_head_tag,
    input  wire                  cp_room,

    // Records out
    output wire                 h2dq_valid,
    input  wire                 h2dq_ready,
    output wire [`SMB_XF_W-1:0] h2dq_xfer,
    output wire                 d2hq_valid,
    input  wire                 d2hq_ready,
    output wire [`SMB_XF_W-1:0] d2hq_xfer,
    output wire                 cpr_valid,
    output wire [`SMB_XF_W-1:0] cpr_xfer,
    output wire [`SMB_CP_W-1:0] cpr_copy,

    // Parity
    output wire                  parity_error,
    output wire [`SMB_TAG_W-1:0] parity_tag,
    output wire [`SMB_QID_W-1:0] parity_qid,
    output wire                  busy
);

  // Context word fields, packed below from the top down
  localparam C_PRP1_LO = 0;
  localparam C_PRP2_LO = 64;
  localparam C_MPTR_LO = 128;
  localparam C_BYTES_LO = 192;
  localparam C_SRT_LO = 210;
  localparam C_LBAT_LO = 290;
  localparam C_LBATM_LO = 306;
  localparam C_PRINFO_LO = 322;
  localparam C_SQID_LO = 326;
  localparam C_URGENT = 334;
  localparam C_LBA4K = 335;
  localparam C_PITYPE_LO = 336;
  localparam C_PSDT_LO = 338;
  localparam C_META = 340;
  localparam C_TUPLE16 = 341;
  localparam C_STC = 342;
  localparam C_PIF_LO = 343;
  localparam C_STS_LO = 345;
  localparam C_ZFILL = 352;
  localparam C_NR_LO = 353;
  localparam C_NSIDX_LO = 361;
  localparam C_PRINFOR_LO = 365;
  localparam C_STCR = 369;
  localparam C_FMT1 = 370;
  localparam C_FUA = 371;
  localparam CTX_W = 373;
  localparam BYTES_W = `SMB_BYTES_W;
  localparam SRT_W = `SMB_SRT_W;
  localparam MOVE_W = 3 * `SMB_BYTES_W;
  localparam [3:0] OUT_DEPTH = 4'd3;

  // Clear the format fields of Zone Management, which moves plain dwords
  wire wr_format = !ctx_wr_zone;

  // Keep SDLBA in place of MPTR, which a Copy does not use. Its STC field is STCW, and
  // STCR goes with the Copy fields.
  wire [63:0] wr_mptr = ctx_wr_copy ? ctx_wr_sqe[`SMB_SQE_SDLBA] :
      (ctx_wr_sqe[`SMB_SQE_MPTR] & {64{wr_format}});
  wire wr_stc = ctx_wr_copy ? (ctx_wr_sqe[`SMB_SQE_STCW] && (ctx_wr_pitype != 2'd0)) : ctx_wr_stc;

  // Pack the context word, with only the fields that the records carry
  wire [CTX_W-2:0] wr_body = {
    ctx_wr_sqe[`SMB_SQE_FUA],
    ctx_wr_sqe[`SMB_SQE_DESFMT] == `SMB_DESFMT_1,
    ctx_wr_sqe[`SMB_SQE_STCR],
    ctx_wr_sqe[`SMB_SQE_PRINFOR],
    ctx_wr_nsidx,
    ctx_wr_sqe[`SMB_SQE_NR],
    ctx_wr_zfill,
    ctx_wr_sts & {`SMB_STS_W{wr_format}},
    ctx_wr_pif & {`SMB_PIF_W{wr_format}},
    wr_stc && wr_format,
    ctx_wr_tuple16 && wr_format,
    ctx_wr_meta && wr_format,
    ctx_wr_sqe[`SMB_SQE_PSDT],
    ctx_wr_pitype & {2{wr_format}},
    ctx_wr_lba4k,
    ctx_wr_urgent,
    ctx_wr_sqid,
    ctx_wr_sqe[`SMB_SQE_PRINFO] & {4{wr_format}},
    ctx_wr_sqe[`SMB_SQE_ELBATM] & {16{wr_format}},
    ctx_wr_sqe[`SMB_SQE_ELBAT] & {16{wr_format}},
    ctx_wr_srt & {SRT_W{wr_format}},
    ctx_wr_bytes,
    wr_mptr,
    ctx_wr_sqe[`SMB_SQE_PRP2],
    ctx_wr_sqe[`SMB_SQE_PRP1]
  };
  wire [CTX_W-1:0] wr_word = {^wr_body, wr_body};
  wire [CTX_W-1:0] rd_word;

  // Mark written entries for the parity check
  reg [`SMB_NTAG-1:0] written_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      written_reg <= {`SMB_NTAG{1'b0}};
    end else if (ctx_wr_en) begin
      written_reg[ctx_wr_tag] <= 1'b1;
    end
  end

  // Count room in each output FIFO, including the record being built. The tag unit holds
  // one more record in its port register, so three places here keep four records at most
  // ahead of a newer urgent one.
  reg pend_valid_reg;
  reg pend_d2h_reg;
  reg pend_copy_reg;
  reg pend_move_reg;
  reg [`SMB_TAG_W-1:0] pend_tag_reg;
  reg [MOVE_W-1:0] pend_move_info_reg;
  reg turn_d2h_reg;
  reg turn_copy_reg;
  wire [2:0] h2d_count;
  wire [2:0] d2h_count;

  wire pend_h2d = pend_valid_reg && !pend_d2h_reg && !pend_copy_reg;
  wire pend_d2h = pend_valid_reg && pend_d2h_reg;
  wire h2d_room = ({1'b0, h2d_count} + {3'b000, pend_h2d}) < OUT_DEPTH;
  wire d2h_room = ({1'b0, d2h_count} + {3'b000, pend_d2h}) < OUT_DEPTH;
  wire h2d_want = !stop && h2d_room && (h2d_urgent_valid || h2d_move_valid || h2d_normal_valid);
  wire d2h_want = !stop && d2h_room && (d2h_urgent_valid || d2h_move_valid || d2h_normal_valid);

  // Take a Copy only when its port register is free and none is on its way there, so the
  // record needs no FIFO
  wire copy_want = !stop && cp_room && !(pend_valid_reg && pend_copy_reg) && cp_head_valid;

  // Alternate directions when both have work. A Copy goes first in the cycle after it
  // asks, which keeps the wants of the two directions off its pick.
  wire pick_copy = copy_want && turn_copy_reg;
  wire pick_d2h = !pick_copy && d2h_want && (!h2d_want || turn_d2h_reg);
  wire pick_h2d = !pick_copy && h2d_want && !pick_d2h;
  wire issue = pick_d2h || pick_h2d || pick_copy;

  // Serve the urgent lane first, then firmware moves, then the normal lane
  assign h2d_urgent_ready = pick_h2d && h2d_urgent_valid;
  assign h2d_move_ready   = pick_h2d && !h2d_urgent_valid && h2d_move_valid;
  assign h2d_normal_ready = pick_h2d && !h2d_urgent_valid && !h2d_move_valid;
  assign d2h_urgent_ready = pick_d2h && d2h_urgent_valid;
  assign d2h_move_ready   = pick_d2h && !d2h_urgent_valid && d2h_move_valid;
  assign d2h_normal_ready = pick_d2h && !d2h_urgent_valid && !d2h_move_valid;
  assign cp_head_ready    = pick_copy;

  reg [`SMB_TAG_W-1:0] issue_tag;
  reg                  issue_move;
  reg [    MOVE_W-1:0] issue_move_info;

  always @(*) begin
    issue_move      = 1'b0;
    issue_move_info = {d2h_move_offset, d2h_move_len, d2h_move_total};
    if (pick_copy) begin
      issue_tag = cp_head_tag;
    end else if (pick_d2h) begin
      issue_move_info = {d2h_move_offset, d2h_move_len, d2h_move_total};
      if (d2h_urgent_valid) begin
        issue_tag = d2h_urgent_tag;
      end else if (d2h_move_valid) begin
        issue_tag  = d2h_move_tag;
        issue_move = 1'b1;
      end else begin
        issue_tag = d2h_normal_tag;
      end
    end else begin
      issue_move_info = {h2d_move_offset, h2d_move_len, h2d_move_total};
      if (h2d_urgent_valid) begin
        issue_tag = h2d_urgent_tag;
      end else if (h2d_move_valid) begin
        issue_tag  = h2d_move_tag;
        issue_move = 1'b1;
      end else begin
        issue_tag = h2d_normal_tag;
      end
    end
  end

  // Keep the report length of each back-end completion, clamped to the length field. A
  // Receive's record reads it with the context.
  wire [BYTES_W-1:0] bec_rlen = (bec_lba[63:BYTES_W] != {(64 - BYTES_W) {1'b0}}) ?
      {BYTES_W{1'b1}} : bec_lba[BYTES_W-1:0];
  wire [BYTES_W-1:0] rlen_rd;

  // Register the write, so the RAM adds no load to the bec_tag port path. The Read push
  // register and the lane's head FIFO put the context read two edges later at the earliest.
  reg rlen_wr_reg;
  reg [`SMB_TAG_W-1:0] rlen_tag_reg;
  reg [BYTES_W-1:0] rlen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rlen_wr_reg <= 1'b0;
    end else begin
      rlen_wr_reg <= bec_valid;
    end
  end

  always @(posedge clk) begin
    if (bec_valid) begin
      rlen_tag_reg <= bec_tag;
      rlen_reg     <= bec_rlen;
    end
  end

  smb_ram_1r1w #(
      .DEPTH (`SMB_NTAG),
      .WIDTH (BYTES_W),
      .ADDR_W(`SMB_TAG_W)
  ) u_rlen (
      .clk    (clk),
      .wr_en  (rlen_wr_reg),
      .wr_addr(rlen_tag_reg),
      .wr_data(rlen_reg),
      .rd_en  (issue),
      .rd_addr(issue_tag),
      .rd_data(rlen_rd)
  );

  smb_ram_1r1w #(
      .DEPTH (`SMB_NTAG),
      .WIDTH (CTX_W),
      .ADDR_W(`SMB_TAG_W)
  ) u_ctx (
      .clk    (clk),
      .wr_en  (ctx_wr_en),
      .wr_addr(ctx_wr_tag),
      .wr_data(wr_word),
      .rd_en  (issue),
      .rd_addr(issue_tag),
      .rd_data(rd_word)
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pend_valid_reg <= 1'b0;
      turn_d2h_reg   <= 1'b0;
      turn_copy_reg  <= 1'b0;
    end else begin
      pend_valid_reg <= issue;
      if (h2d_want && d2h_want && !pick_copy) begin
        turn_d2h_reg <= !turn_d2h_reg;
      end
      turn_copy_reg <= copy_want && !pick_copy;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      pend_d2h_reg       <= pick_d2h;
      pend_copy_reg      <= pick_copy;
      pend_move_reg      <= issue_move;
      pend_tag_reg       <= issue_tag;
      pend_move_info_reg <= issue_move_info;
    end
  end

  // Build the record from the context word
  wire [             1:0] rd_pitype = rd_word[C_PITYPE_LO+:2];
  wire                    rd_lba4k = rd_word[C_LBA4K];
  wire                    rd_pi = (rd_pitype != 2'd0);
  wire [             3:0] rd_prinfo = rd_word[C_PRINFO_LO+:4];
  wire [`SMB_BYTES_W-1:0] rd_bytes = rd_word[C_BYTES_LO+:BYTES_W];
  wire                    rd_zfill = rd_word[C_ZFILL];
  wire [`SMB_BYTES_W-1:0] rd_rlen = (rlen_rd < rd_bytes) ? rlen_rd : rd_bytes;

  reg  [   `SMB_XF_W-1:0] record;

  always @(*) begin
    record = {`SMB_XF_W{1'b0}};
    record[`SMB_XF_TAG] = pend_tag_reg;
    record[`SMB_XF_QID] = rd_word[C_SQID_LO+:`SMB_QID_W];
    record[`SMB_XF_PSDT] = rd_word[C_PSDT_LO+:2];
    record[`SMB_XF_PRP1] = rd_word[C_PRP1_LO+:64];
    record[`SMB_XF_PRP2] = rd_word[C_PRP2_LO+:64];
    if (pend_move_reg) begin
      record[`SMB_XF_MOVE]   = 1'b1;
      record[`SMB_XF_OFFSET] = pend_move_info_reg[2*`SMB_BYTES_W+:`SMB_BYTES_W];
      record[`SMB_XF_BYTES]  = pend_move_info_reg[`SMB_BYTES_W+:`SMB_BYTES_W];
      record[`SMB_XF_TOTAL]  = pend_move_info_reg[0+:`SMB_BYTES_W];
    end else begin
      record[`SMB_XF_URGENT]  = rd_word[C_URGENT];
      record[`SMB_XF_LBA4K]   = rd_lba4k;
      record[`SMB_XF_PITYPE]  = rd_pitype;
      record[`SMB_XF_PRACT]   = rd_pi && rd_prinfo[3];
      record[`SMB_XF_PRCHK]   = rd_pi ? rd_prinfo[2:0] : 3'd0;
      record[`SMB_XF_BYTES]   = rd_bytes;
      record[`SMB_XF_TOTAL]   = rd_bytes;
      record[`SMB_XF_META]    = rd_word[C_META];
      record[`SMB_XF_TUPLE16] = rd_word[C_TUPLE16];
      record[`SMB_XF_MPTR]    = pend_copy_reg ? 64'd0 : rd_word[C_MPTR_LO+:64];
      record[`SMB_XF_SRT]     = rd_word[C_SRT_LO+:`SMB_SRT_W];
      record[`SMB_XF_APPTAG]  = rd_word[C_LBAT_LO+:16];
      record[`SMB_XF_APPMASK] = rd_word[C_LBATM_LO+:16];
      record[`SMB_XF_PIF]     = rd_word[C_PIF_LO+:`SMB_PIF_W];
      record[`SMB_XF_STS]     = rd_word[C_STS_LO+:`SMB_STS_W];
      record[`SMB_XF_STC]     = rd_word[C_STC];
      record[`SMB_XF_ZFILL]   = rd_zfill;
      record[`SMB_XF_RLEN]    = rd_zfill ? rd_rlen : {BYTES_W{1'b0}};
      if (pend_copy_reg) begin
        record[`SMB_XF_RLEN] = rd_bytes;
      end
    end
  end

  // Add the Copy's own fields, PRINFOR and STCR counting only with PI
  reg [`SMB_CP_W-1:0] copy_record;

  always @(*) begin
    copy_record                  = {`SMB_CP_W{1'b0}};
    copy_record[`SMB_CP_SDLBA]   = rd_word[C_MPTR_LO+:64];
    copy_record[`SMB_CP_NR]      = rd_word[C_NR_LO+:`SMB_CP_IDX_W];
    copy_record[`SMB_CP_NSIDX]   = rd_word[C_NSIDX_LO+:`SMB_NSIDX_W];
    copy_record[`SMB_CP_PRINFOR] = rd_word[C_PRINFOR_LO+:4] & {4{rd_pi}};
    copy_record[`SMB_CP_STCR]    = rd_word[C_STCR] && rd_pi;
    copy_record[`SMB_CP_FMT1]    = rd_word[C_FMT1];
    copy_record[`SMB_CP_FUA]     = rd_word[C_FUA];
  end

  assign cpr_valid = pend_valid_reg && pend_copy_reg && !stop_seen;
  assign cpr_xfer  = record;
  assign cpr_copy  = copy_record;

  // Hold records back during a quiesce
  // The stop unit registers them again at the port, and it skips stopped Reads there.
  wire h2d_out_valid;
  wire h2d_in_ready;
  wire d2h_in_ready;
  wire d2h_out_valid;

  // Hold them back from the cycle after the stop, so no port waits for it
  assign h2dq_valid = h2d_out_valid && !stop_seen;
  assign d2hq_valid = d2h_out_valid && !stop_seen;

  smb_fifo #(
      .WIDTH(`SMB_XF_W),
      .DEPTH(3),
      .PTR_W(2)
  ) u_h2d_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (pend_h2d),
      .in_ready (h2d_in_ready),
      .in_data  (record),
      .out_valid(h2d_out_valid),
      .out_ready(h2dq_ready && !stop_seen),
      .out_data (h2dq_xfer),
      .count    (h2d_count)
  );

  smb_fifo #(
      .WIDTH(`SMB_XF_W),
      .DEPTH(3),
      .PTR_W(2)
  ) u_d2h_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (pend_d2h),
      .in_ready (d2h_in_ready),
      .in_data  (record),
      .out_valid(d2h_out_valid),
      .out_ready(d2hq_ready && !stop_seen),
      .out_data (d2hq_xfer),
      .count    (d2h_count)
  );

  // Check parity of entries written since reset
  // Look the written mark up from the registered tag, because the issue pick depends on
  // qsc_stop. A tag in flight is never written, so the mark is the same as at the issue.
  assign parity_error = pend_valid_reg && written_reg[pend_tag_reg] && (^rd_word);
  assign parity_tag   = pend_tag_reg;
  assign parity_qid   = rd_word[C_SQID_LO+:`SMB_QID_W];
  assign busy         = pend_valid_reg;

  // Room is counted before the context read
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = h2d_in_ready ^ d2h_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
