// Copy verify step

`include "smb_defs.vh"

module smb_copy_verify (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire [`SMB_DADDR_W-1:0] data_base,
    input wire [`SMB_DADDR_W-1:0] meta_base,

    // One Copy at a time
    input wire                     start,
    input wire [   `SMB_TAG_W-1:0] start_tag,
    input wire [   `SMB_QID_W-1:0] start_qid,
    input wire [`SMB_CP_IDX_W-1:0] start_nr,
    input wire [   `SMB_MCL_W-1:0] start_total,
    input wire                     start_lba4k,
    input wire                     start_tuple16,
    input wire [              1:0] start_pitype,
    input wire [   `SMB_PIF_W-1:0] start_pif,
    input wire [   `SMB_STS_W-1:0] start_sts,
    input wire [              2:0] start_prchk_r,
    input wire                     start_stcr,
    input wire [              3:0] start_prinfo_w,
    input wire                     start_stcw,
    input wire [   `SMB_SRT_W-1:0] start_srt,
    input wire [             15:0] start_apptag,
    input wire [             15:0] start_appmask,
    input wire                     stop,

    // Range RAM
    output wire                     rg_rd_en,
    output wire [`SMB_CP_IDX_W-1:0] rg_rd_idx,
    input  wire [    `SMB_RG_W-1:0] rg_rd_data,
    input  wire                     rg_rd_err,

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

    output wire                     done,
    output wire [`SMB_STATUS_W-1:0] done_status,
    output wire                     ev_valid,
    output wire [    `SMB_EV_W-1:0] ev_data
);

  localparam SECTOR_W = `SMB_MCL_W;
  localparam LINE_W = 6;
  localparam BEAT_W = 6;
  localparam LANE_W = 3;
  localparam COUNT_W = 4;
  localparam SRT_W = `SMB_SRT_W;
  localparam TUPLE_W = `SMB_TUPLE_W;
  localparam GUARD_W = `SMB_GUARD_W;
  localparam DATA_W = `SMB_DATA_W;
  localparam STATUS_W = `SMB_STATUS_W;
  localparam WRITE_DEPTH = 4;
  localparam WRITE_PTR_W = 2;
  localparam RESERVE_W = 3;
  localparam READS_W = 7;
  localparam WRITES_W = 7;
  localparam INFO_W = SRT_W + 33;
  localparam WRITE_W = DATA_W + LINE_W + COUNT_W;
  localparam USER_W = 5;

  localparam [1:0] PITYPE_NONE = 2'd0;
  localparam [1:0] PITYPE_3 = 2'd3;

  localparam [1:0] ISSUE_IDLE = 2'd0;
  localparam [1:0] ISSUE_TUPLE = 2'd1;
  localparam [1:0] ISSUE_DATA = 2'd2;

  localparam [1:0] GEN_IDLE = 2'd0;
  localparam [1:0] GEN_READ = 2'd1;
  localparam [1:0] GEN_LOAD = 2'd2;
  localparam [1:0] GEN_RUN = 2'd3;

  localparam [`SMB_LEN_W-1:0] LEN_SECTOR_4K = 8'd63;

  // Settings of the Copy
  reg busy_reg;
  reg stopped_reg;
  reg failed_reg;
  reg done_reg;
  reg [STATUS_W-1:0] status_reg;
  reg [`SMB_TAG_W-1:0] tag_reg;
  reg [`SMB_QID_W-1:0] qid_reg;
  reg [`SMB_CP_IDX_W-1:0] nr_reg;
  reg [SECTOR_W-1:0] total_reg;
  reg lba4k_reg;
  reg tuple16_reg;
  reg [1:0] pitype_reg;
  reg [`SMB_PIF_W-1:0] pif_reg;
  reg [`SMB_STS_W-1:0] sts_reg;
  reg [2:0] prchk_r_reg;
  reg stcr_reg;
  reg [3:0] prinfo_w_reg;
  reg stcw_reg;
  reg [15:0] apptag_reg;
  reg [15:0] appmask_reg;
  reg [`SMB_DADDR_W-1:0] data_slot_reg;
  reg [`SMB_DADDR_W-1:0] meta_slot_reg;

  wire halt = stop || stopped_reg || failed_reg;
  wire step_ref = (pitype_reg != PITYPE_3);
  wire [BEAT_W-1:0] beat_max = lba4k_reg ? 6'd63 : 6'd7;
  wire [LANE_W-1:0] lane_max = tuple16_reg ? 3'd3 : 3'd7;
  wire [COUNT_W-1:0] per_line = tuple16_reg ? 4'd4 : 4'd8;

  wire begin_copy = start && !busy_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      nr_reg       <= {`SMB_CP_IDX_W{1'b0}};
      total_reg    <= {SECTOR_W{1'b0}};
      lba4k_reg    <= 1'b0;
      tuple16_reg  <= 1'b0;
      pitype_reg   <= 2'd0;
      pif_reg      <= `SMB_PIF_16;
      sts_reg      <= {`SMB_STS_W{1'b0}};
      prchk_r_reg  <= 3'd0;
      stcr_reg     <= 1'b0;
      prinfo_w_reg <= 4'd0;
      stcw_reg     <= 1'b0;
    end else if (begin_copy) begin
      nr_reg       <= start_nr;
      total_reg    <= start_total;
      lba4k_reg    <= start_lba4k;
      tuple16_reg  <= start_tuple16;
      pitype_reg   <= start_pitype;
      pif_reg      <= start_pif;
      sts_reg      <= start_sts;
      prchk_r_reg  <= start_prchk_r;
      stcr_reg     <= start_stcr;
      prinfo_w_reg <= start_prinfo_w;
      stcw_reg     <= start_stcw;
    end
  end

  always @(posedge clk) begin
    if (begin_copy) begin
      tag_reg <= start_tag;
      qid_reg <= start_qid;
      apptag_reg <= start_apptag;
      appmask_reg <= start_appmask;
      data_slot_reg <= data_base + {{(`SMB_DADDR_W - `SMB_TAG_W - `SMB_SLOT_SHIFT) {1'b0}}, start_tag,
          {`SMB_SLOT_SHIFT{1'b0}}};
      meta_slot_reg <= meta_base + {{(`SMB_DADDR_W - `SMB_TAG_W - `SMB_MSLOT_SHIFT) {1'b0}}, start_tag,
          {`SMB_MSLOT_SHIFT{1'b0}}};
    end
  end

  // Range walk
  // Each range is read once and its sectors are queued in order with their expected
  // fields. The queue is filled in three cycles per range at worst, well ahead of the
  // eight beats of the shortest sector, because R cannot wait.
  reg [1:0] gen_state_reg;
  reg [`SMB_CP_IDX_W-1:0] gen_range_reg;
  reg [SECTOR_W-1:0] gen_count_reg;
  reg [15:0] gen_left_reg;
  reg [SRT_W-1:0] gen_srt_reg;
  reg [15:0] gen_apptag_reg;
  reg [15:0] gen_appmask_reg;
  reg gen_err_reg;

  wire info_in_ready;
  wire info_valid;
  wire [INFO_W-1:0] info_data;
  wire info_pop;
  wire [1:0] unused_info_count;
  wire [SRT_W-1:0] gen_srt_next;
  wire [SRT_W-1:0] unused_gen_ref_mask;
  wire [SRT_W-1:0] unused_gen_st_mask;

  smb_pi_field u_gen_field (
      .pif     (pif_reg),
      .sts     (sts_reg),
      .srt     (gen_srt_reg),
      .ref_mask(unused_gen_ref_mask),
      .st_mask (unused_gen_st_mask),
      .srt_next(gen_srt_next)
  );

  wire info_push = (gen_state_reg == GEN_RUN) && info_in_ready && !halt;
  wire gen_last = (gen_count_reg + 1'b1 == total_reg);
  wire gen_range_end = (gen_left_reg == 16'd0);

  assign rg_rd_en  = (gen_state_reg == GEN_READ);
  assign rg_rd_idx = gen_range_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      gen_state_reg <= GEN_IDLE;
      gen_range_reg <= {`SMB_CP_IDX_W{1'b0}};
      gen_count_reg <= {SECTOR_W{1'b0}};
    end else if (begin_copy) begin
      gen_state_reg <= (start_total == {SECTOR_W{1'b0}}) ? GEN_IDLE : GEN_READ;
      gen_range_reg <= {`SMB_CP_IDX_W{1'b0}};
      gen_count_reg <= {SECTOR_W{1'b0}};
    end else if (halt) begin
      gen_state_reg <= GEN_IDLE;
    end else begin
      case (gen_state_reg)
        GEN_READ: gen_state_reg <= GEN_LOAD;
        GEN_LOAD: gen_state_reg <= GEN_RUN;
        GEN_RUN: begin
          if (info_push) begin
            gen_count_reg <= gen_count_reg + 1'b1;
            if (gen_err_reg || gen_last || (gen_range_end && (gen_range_reg == nr_reg))) begin
              gen_state_reg <= GEN_IDLE;
            end else if (gen_range_end) begin
              gen_range_reg <= gen_range_reg + 1'b1;
              gen_state_reg <= GEN_READ;
            end
          end
        end
        default:  gen_state_reg <= GEN_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      gen_left_reg <= 16'd0;
      gen_err_reg  <= 1'b0;
    end else if (gen_state_reg == GEN_LOAD) begin
      gen_left_reg <= rg_rd_data[`SMB_RG_NLB];
      gen_err_reg  <= rg_rd_err;
    end else if (info_push && !gen_range_end) begin
      gen_left_reg <= gen_left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (gen_state_reg == GEN_LOAD) begin
      gen_srt_reg     <= rg_rd_data[`SMB_RG_SRT];
      gen_apptag_reg  <= rg_rd_data[`SMB_RG_APPTAG];
      gen_appmask_reg <= rg_rd_data[`SMB_RG_APPMASK];
    end else if (info_push && !gen_range_end && step_ref) begin
      gen_srt_reg <= gen_srt_next;
    end
  end

  smb_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear || begin_copy),
      .in_valid (info_push),
      .in_ready (info_in_ready),
      .in_data  ({gen_err_reg, gen_appmask_reg, gen_apptag_reg, gen_srt_reg}),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data (info_data),
      .count    (unused_info_count)
  );

  wire [SRT_W-1:0] info_srt = info_data[SRT_W-1:0];
  wire [15:0] info_apptag = info_data[SRT_W+:16];
  wire [15:0] info_appmask = info_data[SRT_W+16+:16];
  wire info_err = info_valid && info_data[INFO_W-1];

  // Read requests
  // Each tuple line is read as one beat followed by the data of its sectors, all on
  // one ID so that they return in order. A line is requested only when a slot of the
  // write FIFO is set aside for it.
  reg [1:0] issue_state_reg;
  reg [SECTOR_W-1:0] issue_sector_reg;
  reg [LINE_W-1:0] issue_line_reg;
  reg [COUNT_W-1:0] issue_left_reg;
  reg [RESERVE_W-1:0] reserved_reg;
  reg ar_valid_reg;
  reg [`SMB_DADDR_W-1:0] ar_addr_reg;
  reg [`SMB_LEN_W-1:0] ar_len_reg;
  reg [READS_W-1:0] reads_out_reg;

  wire write_pop;
  wire ar_free = !ar_valid_reg || dram_arready;
  wire [SECTOR_W-1:0] sectors_left = total_reg - issue_sector_reg;
  wire [COUNT_W-1:0] line_sectors = (sectors_left < {{(SECTOR_W - COUNT_W) {1'b0}}, per_line}) ?
      sectors_left[COUNT_W-1:0] : per_line;
  wire issue_tuple = busy_reg && !halt && ar_free && (issue_state_reg == ISSUE_TUPLE) &&
      (issue_sector_reg != total_reg) && (reserved_reg != WRITE_DEPTH[RESERVE_W-1:0]);
  wire issue_data = busy_reg && !halt && ar_free && (issue_state_reg == ISSUE_DATA);

  // Data offsets stay below 128 KiB, so they are ORed into the aligned slot base
  wire [`SMB_SLOT_SHIFT-1:0] offset_512 = {issue_sector_reg[7:0], 9'd0};
  wire [`SMB_SLOT_SHIFT-1:0] offset_4k = {issue_sector_reg[4:0], 12'd0};
  wire [`SMB_DADDR_W-1:0] data_addr = data_slot_reg |
      {{(`SMB_DADDR_W - `SMB_SLOT_SHIFT) {1'b0}}, lba4k_reg ? offset_4k : offset_512};
  wire [`SMB_DADDR_W-1:0] tuple_addr = meta_slot_reg |
      {{(`SMB_DADDR_W - `SMB_MSLOT_SHIFT) {1'b0}}, issue_line_reg, 6'd0};
  wire [`SMB_LEN_W-1:0] data_len = lba4k_reg ? LEN_SECTOR_4K : {1'b0, issue_left_reg - 1'b1, 3'b111};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_state_reg  <= ISSUE_IDLE;
      issue_sector_reg <= {SECTOR_W{1'b0}};
      issue_line_reg   <= {LINE_W{1'b0}};
      issue_left_reg   <= {COUNT_W{1'b0}};
    end else if (begin_copy) begin
      issue_state_reg  <= ISSUE_TUPLE;
      issue_sector_reg <= {SECTOR_W{1'b0}};
      issue_line_reg   <= {LINE_W{1'b0}};
    end else if (issue_tuple) begin
      issue_state_reg <= ISSUE_DATA;
      issue_line_reg  <= issue_line_reg + 1'b1;
      issue_left_reg  <= line_sectors;
    end else if (issue_data && lba4k_reg) begin
      issue_sector_reg <= issue_sector_reg + 1'b1;
      issue_left_reg   <= issue_left_reg - 1'b1;
      if (issue_left_reg == 4'd1) begin
        issue_state_reg <= ISSUE_TUPLE;
      end
    end else if (issue_data) begin
      issue_sector_reg <= issue_sector_reg + {{(SECTOR_W - COUNT_W) {1'b0}}, issue_left_reg};
      issue_state_reg  <= ISSUE_TUPLE;
    end else if ((issue_state_reg == ISSUE_TUPLE) && (issue_sector_reg == total_reg)) begin
      issue_state_reg <= ISSUE_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ar_valid_reg <= 1'b0;
    end else if (issue_tuple || issue_data) begin
      ar_valid_reg <= 1'b1;
    end else if (dram_arready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue_tuple) begin
      ar_addr_reg <= tuple_addr;
      ar_len_reg  <= {`SMB_LEN_W{1'b0}};
    end else if (issue_data) begin
      ar_addr_reg <= data_addr;
      ar_len_reg  <= data_len;
    end
  end

  assign dram_arvalid = ar_valid_reg;
  assign dram_arid    = `SMB_DID_COPY_READ;
  assign dram_araddr  = ar_addr_reg;
  assign dram_arlen   = ar_len_reg;

  // Count bursts and reserved lines
  wire ar_take = ar_valid_reg && dram_arready;
  wire r_end = dram_rvalid && dram_rlast;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      reads_out_reg <= {READS_W{1'b0}};
      reserved_reg  <= {RESERVE_W{1'b0}};
    end else begin
      reads_out_reg <= reads_out_reg + {{(READS_W - 1) {1'b0}}, ar_take} -
          {{(READS_W - 1) {1'b0}}, r_end};
      if (begin_copy) begin
        reserved_reg <= {RESERVE_W{1'b0}};
      end else begin
        reserved_reg <= reserved_reg + {{(RESERVE_W - 1) {1'b0}}, issue_tuple} -
            {{(RESERVE_W - 1) {1'b0}}, write_pop};
      end
    end
  end

  // Place each returning beat in its line and sector
  reg rx_tuple_reg;
  reg [BEAT_W-1:0] rx_beat_reg;
  reg [LANE_W-1:0] rx_lane_reg;
  reg [SECTOR_W-1:0] rx_sector_reg;

  wire rx_sector_end = (rx_beat_reg == beat_max);
  wire rx_line_end = (rx_lane_reg == lane_max) || (rx_sector_reg + 1'b1 == total_reg);

  always @(posedge clk) begin
    if (!rst_n || clear || begin_copy) begin
      rx_tuple_reg  <= 1'b1;
      rx_beat_reg   <= {BEAT_W{1'b0}};
      rx_lane_reg   <= {LANE_W{1'b0}};
      rx_sector_reg <= {SECTOR_W{1'b0}};
    end else if (dram_rvalid) begin
      if (rx_tuple_reg) begin
        rx_tuple_reg <= 1'b0;
      end else if (rx_sector_end) begin
        rx_beat_reg   <= {BEAT_W{1'b0}};
        rx_sector_reg <= rx_sector_reg + 1'b1;
        if (rx_line_end) begin
          rx_lane_reg  <= {LANE_W{1'b0}};
          rx_tuple_reg <= 1'b1;
        end else begin
          rx_lane_reg <= rx_lane_reg + 1'b1;
        end
      end else begin
        rx_beat_reg <= rx_beat_reg + 1'b1;
      end
    end
  end

  // Register the beat
  reg arrive_valid_reg;
  reg arrive_tuple_reg;
  reg arrive_first_reg;
  reg arrive_last_reg;
  reg arrive_line_end_reg;
  reg arrive_err_reg;
  reg [LANE_W-1:0] arrive_lane_reg;
  reg [DATA_W-1:0] arrive_data_reg;
  reg [DATA_W-1:0] tuple_line_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      arrive_valid_reg <= 1'b0;
    end else begin
      arrive_valid_reg <= dram_rvalid && busy_reg;
    end
  end

  always @(posedge clk) begin
    if (dram_rvalid) begin
      arrive_tuple_reg    <= rx_tuple_reg;
      arrive_first_reg    <= (rx_beat_reg == {BEAT_W{1'b0}});
      arrive_last_reg     <= rx_sector_end;
      arrive_line_end_reg <= rx_line_end;
      arrive_err_reg      <= dram_rresp[1];
      arrive_lane_reg     <= rx_lane_reg;
      arrive_data_reg     <= dram_rdata;
    end
    if (arrive_valid_reg && arrive_tuple_reg) begin
      tuple_line_reg <= arrive_data_reg;
    end
  end

  wire arrive_sector = arrive_valid_reg && !arrive_tuple_reg;
  assign info_pop = arrive_sector && arrive_last_reg && info_valid;

  // Pick the source tuple of the sector
  wire [TUPLE_W-1:0] source_tuple = tuple16_reg ?
      tuple_line_reg[{arrive_lane_reg[1:0], 7'd0}+:TUPLE_W] :
      {64'd0, tuple_line_reg[{arrive_lane_reg, 6'd0}+:64]};

  // Guard and source checks
  wire pi_out_valid;
  wire [DATA_W-1:0] pi_out_data;
  wire pi_out_last;
  wire [GUARD_W-1:0] pi_out_guard;
  wire [TUPLE_W-1:0] pi_out_tuple;
  wire pi_guard_err;
  wire pi_app_err;
  wire pi_ref_err;
  wire pi_st_err;
  wire [USER_W-1:0] pi_out_user;

  smb_pi #(
      .USER_W    (USER_W),
      .WRITE_SIDE(1)
  ) u_pi (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (arrive_sector),
      .in_data      (arrive_data_reg),
      .in_first     (arrive_first_reg),
      .in_last      (arrive_last_reg),
      .in_guard     (pi_out_guard),
      .in_check     (1'b1),
      .in_tuple     (source_tuple),
      .in_srt       (info_srt),
      .in_apptag    (info_apptag),
      .in_appmask   (info_appmask),
      .in_pitype    (pitype_reg),
      .in_pif       (pif_reg),
      .in_sts       (sts_reg),
      .in_prchk     (prchk_r_reg),
      .in_stc       (stcr_reg),
      .in_user      ({info_err, arrive_line_end_reg, arrive_lane_reg}),
      .out_valid    (pi_out_valid),
      .out_data     (pi_out_data),
      .out_last     (pi_out_last),
      .out_guard    (pi_out_guard),
      .out_tuple    (pi_out_tuple),
      .out_guard_err(pi_guard_err),
      .out_app_err  (pi_app_err),
      .out_ref_err  (pi_ref_err),
      .out_st_err   (pi_st_err),
      .out_user     (pi_out_user)
  );

  wire sector_out = pi_out_valid && pi_out_last;

  // Step the destination field per sector
  reg [SRT_W-1:0] dest_srt_reg;
  wire [SRT_W-1:0] dest_ref_mask;
  wire [SRT_W-1:0] dest_st_mask;
  wire [SRT_W-1:0] dest_srt_next;

  smb_pi_field u_dest_field (
      .pif     (pif_reg),
      .sts     (sts_reg),
      .srt     (dest_srt_reg),
      .ref_mask(dest_ref_mask),
      .st_mask (dest_st_mask),
      .srt_next(dest_srt_next)
  );

  always @(posedge clk) begin
    if (begin_copy) begin
      dest_srt_reg <= start_srt;
    end else if (sector_out && step_ref) begin
      dest_srt_reg <= dest_srt_next;
    end
  end

  // Unpack the kept tuple, each field big endian from byte 0
  wire [TUPLE_W-1:0] kept_be;
  reg  [TUPLE_W-1:0] built_be;
  wire [TUPLE_W-1:0] built_tuple;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < TUPLE_W / 8; byte_index = byte_index + 1) begin : g_byte
      assign kept_be[TUPLE_W-1-8*byte_index-:8] = pi_out_tuple[8*byte_index+:8];
      assign built_tuple[8*byte_index+:8] = built_be[TUPLE_W-1-8*byte_index-:8];
    end
  endgenerate

  wire is_16 = (pif_reg == `SMB_PIF_16);
  wire is_32 = (pif_reg == `SMB_PIF_32);

  reg [GUARD_W-1:0] final_guard;
  reg [GUARD_W-1:0] kept_guard;
  reg [15:0] kept_app;
  reg [SRT_W-1:0] kept_field;
  reg kept_ones;

  always @(*) begin
    if (is_16) begin
      final_guard = {48'd0, pi_out_guard[15:0]};
      kept_guard  = {48'd0, kept_be[127:112]};
      kept_app    = kept_be[111:96];
      kept_field  = {48'd0, kept_be[95:64]};
      kept_ones   = &kept_be[95:64];
      built_be    = {final_guard[15:0], apptag_reg, dest_srt_reg[31:0], 64'd0};
    end else if (is_32) begin
      final_guard = {32'd0, ~pi_out_guard[31:0]};
      kept_guard  = {32'd0, kept_be[127:96]};
      kept_app    = kept_be[95:80];
      kept_field  = kept_be[79:0];
      kept_ones   = &kept_be[79:0];
      built_be    = {final_guard[31:0], apptag_reg, dest_srt_reg};
    end else begin
      final_guard = ~pi_out_guard;
      kept_guard  = kept_be[127:64];
      kept_app    = kept_be[63:48];
      kept_field  = {32'd0, kept_be[47:0]};
      kept_ones   = &kept_be[47:0];
      built_be    = {final_guard, apptag_reg, dest_srt_reg[47:0]};
    end
  end

  // Check the kept tuple against the destination fields
  wire app_escape = (kept_app == 16'hFFFF);
  wire escaped = step_ref ? app_escape : (app_escape && kept_ones);
  wire dest_check = !prinfo_w_reg[3] && (pitype_reg != PITYPE_NONE) && !escaped;
  wire [SRT_W-1:0] dest_diff = kept_field ^ dest_srt_reg;

  wire dest_guard_err = dest_check && prinfo_w_reg[`SMB_PRCHK_GUARD] && (kept_guard != final_guard);
  wire dest_app_err = dest_check && prinfo_w_reg[`SMB_PRCHK_APP] &&
      (((kept_app ^ apptag_reg) & appmask_reg) != 16'h0000);
  wire dest_ref_err = dest_check && prinfo_w_reg[`SMB_PRCHK_REF] && step_ref &&
      (|(dest_diff & dest_ref_mask));
  wire dest_st_err = dest_check && stcw_reg && (sts_reg != {`SMB_STS_W{1'b0}}) &&
      (|(dest_diff & dest_st_mask));

  // Register the sector result
  reg sector_valid_reg;
  reg sector_line_end_reg;
  reg sector_range_err_reg;
  reg [LANE_W-1:0] sector_lane_reg;
  reg [3:0] sector_source_err_reg;
  reg [3:0] sector_dest_err_reg;
  reg [TUPLE_W-1:0] sector_tuple_reg;
  reg read_err_delay_reg;
  reg read_err_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sector_valid_reg   <= 1'b0;
      read_err_delay_reg <= 1'b0;
      read_err_reg       <= 1'b0;
    end else begin
      sector_valid_reg   <= sector_out && busy_reg;
      read_err_delay_reg <= arrive_valid_reg && arrive_err_reg;
      read_err_reg       <= read_err_delay_reg && busy_reg;
    end
  end

  always @(posedge clk) begin
    if (sector_out) begin
      sector_line_end_reg   <= pi_out_user[LANE_W];
      sector_range_err_reg  <= pi_out_user[LANE_W+1];
      sector_lane_reg       <= pi_out_user[LANE_W-1:0];
      sector_source_err_reg <= {pi_guard_err, pi_app_err, pi_ref_err, pi_st_err};
      sector_dest_err_reg   <= {dest_guard_err, dest_app_err, dest_ref_err, dest_st_err};
      sector_tuple_reg      <= prinfo_w_reg[3] ? built_tuple : pi_out_tuple;
    end
  end

  // Decide the first failure
  // A read error is delayed to the sector results, so that events are taken in beat
  // order. Checks are dropped once the Copy is stopped, but DRAM errors still count.
  reg pipe_fail;
  reg [STATUS_W-1:0] pipe_status;
  reg [7:0] pipe_code;

  wire [3:0] sector_err = (sector_source_err_reg != 4'd0) ? sector_source_err_reg :
      sector_dest_err_reg;
  wire [STATUS_W-1:0] check_status = sector_err[3] ? `SMB_ST_GUARD_ERROR :
      sector_err[2] ? `SMB_ST_APPTAG_ERROR :
      sector_err[1] ? `SMB_ST_REFTAG_ERROR : `SMB_ST_STORTAG_ERROR;

  always @(*) begin
    pipe_fail   = 1'b0;
    pipe_status = `SMB_ST_DATA_XFER_ERROR;
    pipe_code   = `SMB_EVC_DRAM_READ_ERR;
    if (read_err_reg) begin
      pipe_fail = 1'b1;
    end else if (sector_valid_reg && !stop && !stopped_reg) begin
      if (sector_range_err_reg) begin
        pipe_fail   = 1'b1;
        pipe_status = `SMB_ST_INTERNAL_ERROR;
        pipe_code   = `SMB_EVC_PARITY;
      end else if (sector_err != 4'd0) begin
        pipe_fail   = 1'b1;
        pipe_status = check_status;
        pipe_code   = `SMB_EVC_COPY_PI_FAIL;
      end
    end
  end

  wire write_fail = busy_reg && dram_bvalid && dram_bresp[1];
  wire fail_now = busy_reg && !failed_reg && (pipe_fail || write_fail);
  wire [STATUS_W-1:0] fail_status = pipe_fail ? pipe_status : `SMB_ST_DATA_XFER_ERROR;
  wire [7:0] fail_code = pipe_fail ? pipe_code : `SMB_EVC_DRAM_WRITE_ERR;
  wire info_is_status = (fail_code == `SMB_EVC_DRAM_READ_ERR) ||
      (fail_code == `SMB_EVC_COPY_PI_FAIL);

  // Assemble the destination line
  reg [DATA_W-1:0] line_reg;
  reg push_reg;
  reg [LINE_W-1:0] push_line_reg;
  reg [COUNT_W-1:0] push_count_reg;
  integer lane;

  always @(posedge clk) begin
    if (sector_valid_reg) begin
      for (lane = 0; lane < 8; lane = lane + 1) begin
        if (tuple16_reg && (lane[2:1] == sector_lane_reg[1:0])) begin
          line_reg[lane*64+:64] <= sector_tuple_reg[lane[0]*64+:64];
        end else if (!tuple16_reg && (lane[2:0] == sector_lane_reg)) begin
          line_reg[lane*64+:64] <= sector_tuple_reg[63:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      push_reg      <= 1'b0;
      push_line_reg <= {LINE_W{1'b0}};
    end else begin
      push_reg <= sector_valid_reg && sector_line_end_reg && !halt && !fail_now;
      if (begin_copy) begin
        push_line_reg <= {LINE_W{1'b0}};
      end else if (push_reg) begin
        push_line_reg <= push_line_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sector_valid_reg) begin
      push_count_reg <= {1'b0, sector_lane_reg} + 1'b1;
    end
  end

  // Hold lines for their writes
  wire write_valid;
  wire [WRITE_W-1:0] write_data;
  wire [WRITE_PTR_W:0] unused_write_count;
  wire unused_write_ready;

  smb_fifo #(
      .WIDTH(WRITE_W),
      .DEPTH(WRITE_DEPTH),
      .PTR_W(WRITE_PTR_W)
  ) u_write (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear || begin_copy),
      .in_valid (push_reg),
      .in_ready (unused_write_ready),
      .in_data  ({push_line_reg, push_count_reg, line_reg}),
      .out_valid(write_valid),
      .out_ready(write_pop),
      .out_data (write_data),
      .count    (unused_write_count)
  );

  wire [COUNT_W-1:0] write_count = write_data[DATA_W+:COUNT_W];
  wire [LINE_W-1:0] write_line = write_data[DATA_W+COUNT_W+:LINE_W];

  // Send each line, address first
  reg aw_valid_reg;
  reg aw_sent_reg;
  reg [`SMB_DADDR_W-1:0] aw_addr_reg;
  reg [WRITES_W-1:0] writes_out_reg;

  wire aw_load = busy_reg && !halt && write_valid && !aw_valid_reg && !aw_sent_reg;
  wire aw_take = aw_valid_reg && dram_awready;
  assign write_pop = aw_sent_reg && dram_wready;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      aw_valid_reg   <= 1'b0;
      aw_sent_reg    <= 1'b0;
      writes_out_reg <= {WRITES_W{1'b0}};
    end else begin
      if (aw_load) begin
        aw_valid_reg <= 1'b1;
      end else if (aw_take) begin
        aw_valid_reg <= 1'b0;
      end
      if (aw_take) begin
        aw_sent_reg <= 1'b1;
      end else if (write_pop) begin
        aw_sent_reg <= 1'b0;
      end
      writes_out_reg <= writes_out_reg + {{(WRITES_W - 1) {1'b0}}, write_pop} -
          {{(WRITES_W - 1) {1'b0}}, dram_bvalid && busy_reg};
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_addr_reg <= meta_slot_reg | {{(`SMB_DADDR_W - `SMB_MSLOT_SHIFT) {1'b0}}, write_line, 6'd0};
    end
  end

  // Enable the bytes of the sectors present
  reg [`SMB_STRB_W-1:0] write_strb;
  reg [COUNT_W-1:0] lane_entry;
  integer quad;

  always @(*) begin
    for (quad = 0; quad < 8; quad = quad + 1) begin
      lane_entry = tuple16_reg ? {2'd0, quad[2:1]} : {1'b0, quad[2:0]};
      write_strb[quad*8+:8] = (lane_entry < write_count) ? 8'hFF : 8'h00;
    end
  end

  assign dram_awvalid = aw_valid_reg;
  assign dram_awid    = `SMB_DID_COPY_WRITE;
  assign dram_awaddr  = aw_addr_reg;
  assign dram_awlen   = {`SMB_LEN_W{1'b0}};
  assign dram_wvalid  = aw_sent_reg;
  assign dram_wdata   = write_data[DATA_W-1:0];
  assign dram_wstrb   = write_strb;
  assign dram_wlast   = 1'b1;

  // Finish once every request has its response
  wire pipe_idle = !arrive_valid_reg && !pi_out_valid && !sector_valid_reg && !push_reg &&
      !read_err_delay_reg && !read_err_reg;
  wire reads_idle = !ar_valid_reg && (reads_out_reg == {READS_W{1'b0}});
  wire writes_idle = !aw_valid_reg && !aw_sent_reg && (writes_out_reg == {WRITES_W{1'b0}});
  wire finished = (issue_state_reg == ISSUE_IDLE) && (reserved_reg == {RESERVE_W{1'b0}});
  wire done_now = busy_reg && pipe_idle && reads_idle && writes_idle && (finished || halt);

  reg ev_valid_reg;
  reg [`SMB_EV_W-1:0] ev_data_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      busy_reg     <= 1'b0;
      stopped_reg  <= 1'b0;
      failed_reg   <= 1'b0;
      done_reg     <= 1'b0;
      status_reg   <= `SMB_ST_SUCCESS;
      ev_valid_reg <= 1'b0;
    end else begin
      done_reg     <= done_now;
      ev_valid_reg <= fail_now;
      if (begin_copy) begin
        busy_reg    <= 1'b1;
        stopped_reg <= 1'b0;
        failed_reg  <= 1'b0;
        status_reg  <= `SMB_ST_SUCCESS;
      end else if (done_now) begin
        busy_reg <= 1'b0;
      end else begin
        if (stop && busy_reg) begin
          stopped_reg <= 1'b1;
        end
        if (fail_now) begin
          failed_reg <= 1'b1;
          status_reg <= fail_status;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fail_now) begin
      ev_data_reg <= {
        info_is_status ? {{(32 - STATUS_W) {1'b0}}, fail_status} : 32'd0,
        6'd0,
        tag_reg,
        qid_reg,
        fail_code
      };
    end
  end

  assign done        = done_reg;
  assign done_status = status_reg;
  assign ev_valid    = ev_valid_reg;
  assign ev_data     = ev_data_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the guard, the kept tuple and the flags of the engine are used
  wire unused_ok = &{
    1'b0,
    pi_out_data,
    unused_info_count,
    unused_gen_ref_mask,
    unused_gen_st_mask,
    unused_write_count,
    unused_write_ready,
    rg_rd_data[`SMB_RG_SLBA],
    dram_bresp[0],
    dram_rresp[0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
