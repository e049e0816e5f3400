// Command decode and admission checks

`include "smb_defs.vh"

module smb_ctag_admit (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire run,
    input wire stop_seen,

    input wire [ `SMB_NNS*`SMB_NS_W-1:0] ns_table,
    input wire                           zoned_set,
    input wire [        `SMB_ZASL_W-1:0] zasl,
    input wire [                    2:0] copy_ctrl,
    input wire [`SMB_NNS*`SMB_CPT_W-1:0] copy_table,

    // Entries from fetch
    input  wire                  sqe_valid,
    output wire                  sqe_ready,
    input  wire [`SMB_SQE_W-1:0] sqe_data,
    input  wire [`SMB_QID_W-1:0] sqe_qid,
    input  wire [`SMB_QID_W-1:0] sqe_cqid,
    input  wire                  sqe_urgent,

    // Room for the command
    input wire tag_ready,
    input wire cmd_room,

    // Admitted command
    output wire                     admit,
    output wire [   `SMB_SQE_W-1:0] adm_sqe,
    output wire [   `SMB_QID_W-1:0] adm_qid,
    output wire [   `SMB_QID_W-1:0] adm_cqid,
    output wire                     adm_urgent,
    output wire [              1:0] adm_kind,
    output wire                     adm_rw,
    output wire                     adm_append,
    output wire                     adm_place,
    output wire                     adm_zone,
    output wire                     adm_copy,
    output wire [             14:0] adm_zdw,
    output wire [ `SMB_BYTES_W-1:0] adm_bytes,
    output wire                     adm_piremap,
    output wire                     adm_admin,
    output wire                     adm_aer,
    output wire                     adm_error,
    output wire [`SMB_STATUS_W-1:0] adm_status,
    output wire                     adm_meta,
    output wire                     adm_tuple16,
    output wire [ `SMB_NSIDX_W-1:0] adm_nsidx,
    output wire                     adm_lba4k,
    output wire [              1:0] adm_pitype,
    output wire [   `SMB_PIF_W-1:0] adm_pif,
    output wire [   `SMB_STS_W-1:0] adm_sts,
    output wire                     adm_stc,
    output wire [   `SMB_SRT_W-1:0] adm_srt,
    output wire                     busy
);

  localparam QID_W = `SMB_QID_W;
  localparam ST_W = `SMB_STATUS_W;
  localparam PIF_W = `SMB_PIF_W;
  localparam STS_W = `SMB_STS_W;
  localparam SRT_W = `SMB_SRT_W;
  localparam REF_W = 64;

  // Decode fields in stage 1
  reg s1_valid_reg;
  reg [`SMB_SQE_W-1:0] s1_sqe_reg;
  reg [QID_W-1:0] s1_qid_reg;
  reg [QID_W-1:0] s1_cqid_reg;
  reg s1_urgent_reg;

  wire [7:0] s1_opc = s1_sqe_reg[`SMB_SQE_OPC];
  wire s1_admin = (s1_qid_reg == {QID_W{1'b0}});
  // A Zone Append is a Write with the append flag
  wire s1_append = (s1_opc == `SMB_OPC_ZONE_APPEND);
  wire s1_write = (s1_opc == `SMB_OPC_WRITE) || s1_append;
  wire s1_rw = (s1_opc == `SMB_OPC_READ) || s1_write;
  wire s1_send = (s1_opc == `SMB_OPC_ZONE_SEND);
  wire s1_recv = (s1_opc == `SMB_OPC_ZONE_RECV);
  wire s1_zone = s1_send || s1_recv;
  wire s1_copy = (s1_opc == `SMB_OPC_COPY);
  wire s1_opc_ok = s1_rw || s1_zone || (s1_opc == `SMB_OPC_FLUSH) ||
      (s1_copy && copy_ctrl[`SMB_COPYC_EN]);
  wire [31:0] s1_nsid = s1_sqe_reg[`SMB_SQE_NSID];
  wire s1_nsid_in_range = (s1_nsid != 32'd0) && (s1_nsid <= `SMB_NNS);
  wire [`SMB_NSIDX_W-1:0] s1_nsidx = s1_nsid[`SMB_NSIDX_W-1:0] - 1'b1;
  wire [`SMB_NS_W-1:0] s1_ns = ns_table[s1_nsidx*`SMB_NS_W+:`SMB_NS_W];
  wire s1_ns_ok = s1_nsid_in_range && s1_ns[`SMB_NS_VALID];
  wire s1_lba4k = s1_ns[`SMB_NS_LBA4K];
  wire [1:0] s1_pitype = s1_ns[`SMB_NS_PITYPE];
  wire [16:0] s1_blocks = {1'b0, s1_sqe_reg[`SMB_SQE_NLB]} + 17'd1;
  wire [28:0] s1_bytes = s1_lba4k ? {s1_blocks, 12'd0} : {3'd0, s1_blocks, 9'd0};
  // Compare the last LBA instead of the end, so that the sum needs no increment. A Zone
  // Append and Zone Management check only that SLBA is below the size, so NLB is left out.
  wire [15:0] s1_nlb_range = s1_sqe_reg[`SMB_SQE_NLB] & {16{!s1_append && !s1_zone}};
  wire [64:0] s1_lba_last = {1'b0, s1_sqe_reg[`SMB_SQE_SLBA]} + {49'd0, s1_nlb_range};

  // Zone Append: the zoned command set and a zoned namespace, ZSLBA on a zone start and
  // the data within ZASL (0 and 5 and above leave MDTS alone)
  wire s1_zone_cmd_bad = (s1_append || s1_zone) && !(zoned_set && s1_ns[`SMB_NS_ZONED]);
  wire [63:0] s1_zone_mask = ~({64{1'b1}} << s1_ns[`SMB_NS_ZSZE]);
  wire s1_select_all = s1_sqe_reg[`SMB_SQE_ZSALL];
  wire s1_zone_start_on = s1_append || (s1_send && !s1_select_all);
  wire s1_zslba_bad = s1_zone_start_on && ((s1_sqe_reg[`SMB_SQE_SLBA] & s1_zone_mask) != 64'd0);
  wire s1_zasl_on = (zasl != {`SMB_ZASL_W{1'b0}}) && (zasl <= 4'd4);
  wire [28:0] s1_zasl_bytes = {16'd0, 13'h1000} << zasl[2:0];
  wire s1_zasl_bad = s1_append && s1_zasl_on && (s1_bytes > s1_zasl_bytes);

  // Check the zone action against the namespace's extension size
  wire [7:0] s1_action = s1_sqe_reg[`SMB_SQE_ZACT];
  wire [7:0] s1_zdes = s1_ns[`SMB_NS_ZDES];
  wire s1_set_ext = s1_send && (s1_action == `SMB_ZSA_SET_ZDE);
  reg s1_action_ok;

  always @(*) begin
    s1_action_ok = 1'b0;
    if (s1_send) begin
      case (s1_action)
        `SMB_ZSA_CLOSE, `SMB_ZSA_FINISH, `SMB_ZSA_OPEN, `SMB_ZSA_RESET, `SMB_ZSA_OFFLINE: begin
          s1_action_ok = 1'b1;
        end
        `SMB_ZSA_SET_ZDE: s1_action_ok = !s1_select_all && (s1_zdes != 8'd0);
        default: s1_action_ok = 1'b0;
      endcase
    end else begin
      case (s1_action)
        `SMB_ZRA_REPORT:     s1_action_ok = 1'b1;
        `SMB_ZRA_EXT_REPORT: s1_action_ok = (s1_zdes != 8'd0);
        default:             s1_action_ok = 1'b0;
      endcase
    end
  end

  wire s1_action_bad = s1_zone && !s1_action_ok;

  // Size the Zone Management transfer in dwords. NUMD is tested whole against MDTS, so
  // only its low 15 bits reach the length of a Receive that passes.
  wire [31:0] s1_numd = s1_sqe_reg[`SMB_SQE_NUMD];
  wire s1_numd_bad = s1_recv && (s1_numd[31:15] != 17'd0);
  wire [7:0] s1_zdes_less = s1_zdes - 8'd1;
  wire [15:0] s1_numd_count = {1'b0, s1_numd[14:0]} + 16'd1;
  reg [14:0] s1_zone_dwords;
  reg [`SMB_BYTES_W-1:0] s1_zone_bytes;

  always @(*) begin
    s1_zone_dwords = 15'd0;
    s1_zone_bytes  = {`SMB_BYTES_W{1'b0}};
    if (s1_recv) begin
      s1_zone_dwords = s1_numd[14:0];
      s1_zone_bytes  = {s1_numd_count, 2'b00};
    end else if (s1_set_ext) begin
      s1_zone_dwords = {3'd0, s1_zdes_less, 4'hF};
      s1_zone_bytes  = {4'd0, s1_zdes, 6'd0};
    end
  end

  // Leave the pointers of a Send that moves no data unchecked
  wire s1_pointers_on = !s1_send || s1_set_ext;
  wire s1_range_on = !(s1_send && s1_select_all) && !s1_copy;

  wire [1:0] s1_psdt = s1_sqe_reg[`SMB_SQE_PSDT];
  wire s1_mptr_dword_bad = (s1_psdt == `SMB_PSDT_PRP) && (s1_sqe_reg[129:128] != 2'd0);
  wire s1_mptr_qword_bad = (s1_psdt == `SMB_PSDT_SGL_MSGL) && (s1_sqe_reg[130:128] != 3'd0);

  // Take the protection fields of the namespace's format
  wire s1_pi = (s1_pitype != 2'd0);
  wire [PIF_W-1:0] s1_pif = s1_pi ? s1_ns[`SMB_NS_PIF] : {PIF_W{1'b0}};
  wire [STS_W-1:0] s1_sts = s1_pi ? s1_ns[`SMB_NS_STS] : {STS_W{1'b0}};
  wire [31:0] s1_cdw3 = s1_sqe_reg[`SMB_SQE_CDW3];
  wire [31:0] s1_cdw14 = s1_sqe_reg[`SMB_SQE_CDW14];
  wire s1_stc = s1_pi && !s1_zone && s1_sqe_reg[`SMB_SQE_STC];
  // PIREMAP counts only on a Zone Append with PI: type 1 needs it, type 3 refuses it
  wire s1_piremap = s1_append && s1_sqe_reg[`SMB_SQE_PIREMAP];
  wire s1_remap_bad = s1_append && (((s1_pitype == 2'd1) && !s1_piremap) ||
      ((s1_pitype == 2'd3) && s1_piremap));
  wire s1_remap_desc = s1_piremap && ((s1_pitype == 2'd1) || (s1_pitype == 2'd2));
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] s1_cdw2 = s1_sqe_reg[`SMB_SQE_CDW2];
  wire [2:0] s1_prchk = s1_sqe_reg[`SMB_SQE_PRCHK];
  /* verilator lint_on UNUSEDSIGNAL */
  wire s1_ref_check = (s1_pitype == 2'd1) && !s1_zone && s1_prchk[`SMB_PRCHK_REF];

  // Check the Copy's entry format against the namespace and COPY_CTRL
  wire [3:0] s1_desfmt = s1_sqe_reg[`SMB_SQE_DESFMT];
  wire s1_fmt1 = (s1_desfmt == `SMB_DESFMT_1);
  wire s1_wide_guard = s1_pi && ((s1_pif == `SMB_PIF_32) || (s1_pif == `SMB_PIF_64));
  wire s1_fmt0_ok = (s1_desfmt == `SMB_DESFMT_0) && !s1_wide_guard && copy_ctrl[`SMB_COPYC_FMT0];
  wire s1_fmt1_ok = s1_fmt1 && s1_wide_guard && copy_ctrl[`SMB_COPYC_FMT1];
  wire s1_format_bad = s1_copy && !(s1_fmt0_ok || s1_fmt1_ok);

  // Compare NR with the namespace's MSRC
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`SMB_CPT_W-1:0] s1_copy_limits = copy_table[s1_nsidx*`SMB_CPT_W+:`SMB_CPT_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] s1_nr = s1_sqe_reg[`SMB_SQE_NR];
  wire s1_ranges_bad = s1_copy && (s1_nr > s1_copy_limits[`SMB_CPT_MSRC]);

  // Size the range entries, 32 or 40 bytes each
  wire [8:0] s1_ranges = {1'b0, s1_nr} + 9'd1;
  wire [`SMB_BYTES_W-1:0] s1_copy_bytes = {4'd0, s1_ranges, 5'd0} +
      ({6'd0, s1_ranges, 3'd0} & {`SMB_BYTES_W{s1_fmt1}});

  // Give the size limit the row of the length checks, to keep the status chain as it is.
  // A Copy meets only PSDT and its format among the 0/02h checks of that row, and both
  // come before the limit.
  wire s1_psdt_bad = (s1_psdt == 2'b11);
  wire s1_limit_first = s1_ranges_bad && !s1_psdt_bad && !s1_format_bad;
  wire [ST_W-1:0] s1_limit_status = s1_limit_first ? `SMB_ST_CMD_SIZE_LIMIT : `SMB_ST_INVALID_FIELD;

  // Check the Copy's protection fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] s1_prinfor = s1_sqe_reg[`SMB_SQE_PRINFOR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire s1_pract_bad = s1_copy && s1_pi && (s1_prinfor[3] != s1_sqe_reg[`SMB_SQE_PRACT]);
  wire s1_stcw_bad = s1_copy && s1_pi && s1_sqe_reg[`SMB_SQE_STCW] && (s1_sts == {STS_W{1'b0}});

  reg [SRT_W-1:0] s1_srt;

  always @(*) begin
    s1_srt = {SRT_W{1'b0}};
    if (s1_pi) begin
      case (s1_pif)
        `SMB_PIF_32: s1_srt = {s1_cdw2[15:0], s1_cdw3, s1_cdw14};
        `SMB_PIF_64: s1_srt = {32'd0, s1_cdw3[15:0], s1_cdw14};
        default:     s1_srt = {48'd0, s1_cdw14};
      endcase
    end
  end

  // Mask the reference tag as the data path does
  wire [SRT_W-1:0] s1_ref_mask;
  wire [SRT_W-1:0] s1_st_mask;
  wire [SRT_W-1:0] s1_srt_next;

  smb_pi_field u_field (
      .pif     (s1_pif),
      .sts     (s1_sts),
      .srt     (s1_srt),
      .ref_mask(s1_ref_mask),
      .st_mask (s1_st_mask),
      .srt_next(s1_srt_next)
  );

  wire [REF_W-1:0] s1_ref_diff =
      (s1_srt[REF_W-1:0] ^ s1_sqe_reg[`SMB_SQE_SLBA]) & s1_ref_mask[REF_W-1:0];

  // Drop the unused outputs and the mask above bit 63, which no valid format reaches
  wire unused_masks = &{1'b0, s1_ref_mask[SRT_W-1:REF_W], s1_st_mask, s1_srt_next};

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
      s1_kind = `SMB_KIND_ADMIN;
    end else if (s1_write || s1_set_ext) begin
      s1_kind = `SMB_KIND_WRITE;
    end else if ((s1_opc == `SMB_OPC_READ) || s1_recv) begin
      s1_kind = `SMB_KIND_READ;
    end else begin
      s1_kind = `SMB_KIND_FLUSH;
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
  reg s2_append_reg;
  reg s2_place_reg;
  reg s2_zone_reg;
  reg s2_copy_reg;
  reg s2_io_reg;
  reg s2_copy_bad_reg;
  reg [ST_W-1:0] s2_limit_status_reg;
  reg s2_pract_bad_reg;
  reg s2_stcw_bad_reg;
  reg [14:0] s2_zone_dwords_reg;
  reg s2_action_bad_reg;
  reg s2_range_on_reg;
  reg s2_piremap_reg;
  reg s2_zone_cmd_bad_reg;
  reg s2_zslba_bad_reg;
  reg s2_zasl_bad_reg;
  reg s2_remap_bad_reg;
  reg [ST_W-1:0] s2_early_status_reg;
  reg s2_mdts_bad_reg;
  reg s2_psdt_bad_reg;
  reg s2_prp_reg;
  reg s2_prp1_bad_reg;
  reg s2_mptr_bad_reg;
  reg s2_meta_reg;
  reg s2_tuple16_reg;
  reg [PIF_W-1:0] s2_pif_reg;
  reg [STS_W-1:0] s2_sts_reg;
  reg s2_stc_reg;
  reg [SRT_W-1:0] s2_srt_reg;
  reg s2_ref_check_reg;
  reg [REF_W-1:0] s2_ref_diff_reg;
  reg [64:0] s2_lba_last_reg;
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
  wire s2_lba_bad = s2_range_on_reg && (s2_lba_last_reg >= {1'b0, s2_ns_size_reg});
  wire s2_ilbrt_bad = s2_ref_check_reg && (s2_ref_diff_reg != {REF_W{1'b0}});
  wire s2_stc_bad = s2_stc_reg && (s2_sts_reg == {STS_W{1'b0}});

  reg [ST_W-1:0] s2_status;

  // Check range, length and pointers
  always @(*) begin
    s2_status = s2_early_status_reg;
    if (s2_io_reg && (s2_early_status_reg == `SMB_ST_SUCCESS)) begin
      if (s2_zone_cmd_bad_reg) begin
        s2_status = `SMB_ST_INVALID_OPCODE;
      end else if (s2_lba_bad) begin
        s2_status = `SMB_ST_LBA_RANGE;
      end else if (s2_mdts_bad_reg || s2_psdt_bad_reg || s2_zslba_bad_reg || s2_zasl_bad_reg ||
                   s2_action_bad_reg || s2_copy_bad_reg) begin
        s2_status = s2_limit_status_reg;
      end else if (s2_prp1_bad_reg || s2_prp2_bad) begin
        s2_status = `SMB_ST_PRP_OFFSET;
      end else if (s2_mptr_bad_reg || s2_pract_bad_reg) begin
        s2_status = `SMB_ST_INVALID_FIELD;
      end else if (s2_ilbrt_bad || s2_stc_bad || s2_remap_bad_reg || s2_stcw_bad_reg) begin
        s2_status = `SMB_ST_INVALID_PI;
      end
    end
  end

  wire s2_error = (s2_status != `SMB_ST_SUCCESS);
  wire s2_admin = (s2_kind_reg == `SMB_KIND_ADMIN);

  // Advance the stages, a quiesce discards entries without a tag
  wire s2_go = stop_seen || (tag_ready && cmd_room);
  wire s2_load = !s2_valid_reg || s2_go;
  wire s1_load = !s1_valid_reg || s2_load;

  assign admit     = s2_valid_reg && tag_ready && cmd_room && !stop_seen;
  assign sqe_ready = run && s1_load;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      if (s1_load) begin
        s1_valid_reg <= sqe_valid && run;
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
      s2_append_reg <= s1_append && !s1_admin;
      s2_place_reg <= (s1_append || s1_send) && !s1_admin;
      s2_zone_reg <= s1_zone && !s1_admin;
      s2_copy_reg <= s1_copy && !s1_admin;
      s2_io_reg <= (s1_rw || s1_zone || s1_copy) && !s1_admin;
      s2_copy_bad_reg <= s1_format_bad || s1_ranges_bad;
      s2_limit_status_reg <= s1_limit_status;
      s2_pract_bad_reg <= s1_pract_bad;
      s2_stcw_bad_reg <= s1_stcw_bad;
      s2_zone_dwords_reg <= s1_zone_dwords;
      s2_action_bad_reg <= s1_action_bad;
      s2_range_on_reg <= s1_range_on;
      s2_piremap_reg <= s1_remap_desc && !s1_admin;
      s2_zone_cmd_bad_reg <= s1_zone_cmd_bad;
      s2_zslba_bad_reg <= s1_zslba_bad;
      s2_zasl_bad_reg <= s1_zasl_bad;
      s2_remap_bad_reg <= s1_remap_bad;
      s2_early_status_reg <= s1_status;
      s2_mdts_bad_reg <= s1_zone ? s1_numd_bad : (!s1_copy && (s1_bytes > `SMB_MDTS_BYTES));
      s2_psdt_bad_reg <= s1_psdt_bad;
      s2_prp_reg <= (s1_psdt == `SMB_PSDT_PRP) && s1_pointers_on;
      s2_prp1_bad_reg <= (s1_psdt == `SMB_PSDT_PRP) && (s1_sqe_reg[193:192] != 2'd0) &&
          s1_pointers_on;
      s2_mptr_bad_reg <= s1_ns[`SMB_NS_META] && !s1_zone && !s1_copy &&
          (s1_mptr_dword_bad || s1_mptr_qword_bad);
      s2_meta_reg <= s1_ns[`SMB_NS_META];
      s2_tuple16_reg <= s1_ns[`SMB_NS_TUPLE16];
      s2_pif_reg <= s1_pif;
      s2_sts_reg <= s1_sts;
      s2_stc_reg <= s1_stc;
      s2_srt_reg <= s1_srt;
      s2_ref_check_reg <= s1_ref_check;
      s2_ref_diff_reg <= s1_ref_diff;
      s2_lba_last_reg <= s1_lba_last;
      s2_ns_size_reg <= s1_ns[`SMB_NS_SIZE];
      s2_nsidx_reg <= s1_nsidx;
      s2_lba4k_reg <= s1_lba4k;
      s2_pitype_reg <= s1_pitype;
      if (s1_zone) begin
        s2_bytes_reg <= s1_zone_bytes;
      end else if (s1_copy) begin
        s2_bytes_reg <= s1_copy_bytes;
      end else begin
        s2_bytes_reg <= s1_bytes[`SMB_BYTES_W-1:0];
      end
    end
  end

  // Send the admitted command on
  wire s2_aer = s2_admin && (s2_sqe_reg[`SMB_SQE_OPC] == `SMB_OPC_ADMIN_AER);

  assign adm_sqe     = s2_sqe_reg;
  assign adm_qid     = s2_qid_reg;
  assign adm_cqid    = s2_cqid_reg;
  assign adm_urgent  = s2_urgent_reg;
  assign adm_kind    = s2_kind_reg;
  assign adm_rw      = s2_rw_reg;
  assign adm_append  = s2_append_reg;
  assign adm_piremap = s2_piremap_reg;
  assign adm_admin   = s2_admin;
  assign adm_aer     = s2_aer;
  assign adm_error   = s2_error;
  assign adm_status  = s2_status;
  assign adm_meta    = s2_meta_reg;
  assign adm_tuple16 = s2_tuple16_reg;
  assign adm_nsidx   = s2_nsidx_reg;
  assign adm_lba4k   = s2_lba4k_reg;
  assign adm_pitype  = s2_pitype_reg;
  assign adm_pif     = s2_pif_reg;
  assign adm_sts     = s2_sts_reg;
  assign adm_stc     = s2_stc_reg;
  assign adm_srt     = s2_srt_reg;
  assign busy        = s1_valid_reg || s2_valid_reg;

  // Zone Management and placement
  assign adm_place   = s2_place_reg;
  assign adm_zone    = s2_zone_reg;
  assign adm_copy    = s2_copy_reg;
  assign adm_zdw     = s2_zone_dwords_reg;
  assign adm_bytes   = s2_bytes_reg;

endmodule
