// Copy range entry parser and checks

`include "smb_defs.vh"

module smb_copy_parse (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire flush,

    // Settings of the Copy
    input wire                     cfg_load,
    input wire [`SMB_CP_IDX_W-1:0] nr,
    input wire                     fmt1,
    input wire [   `SMB_PIF_W-1:0] pif,
    input wire [   `SMB_STS_W-1:0] sts,
    input wire                     refchk,
    input wire [             15:0] mssrl,
    input wire [   `SMB_MCL_W-1:0] mcl,
    input wire [             63:0] ns_size,
    input wire [             63:0] sdlba,

    // Packed beats, bytes from lane 0
    input  wire                   beat_valid,
    output wire                   beat_ready,
    input  wire                   beat_err,
    input  wire [            6:0] beat_bytes,
    input  wire [`SMB_DATA_W-1:0] beat_data,

    // Range RAM writes
    output wire                     rg_wr_en,
    output wire [`SMB_CP_IDX_W-1:0] rg_wr_idx,
    output wire [    `SMB_RG_W-1:0] rg_wr_data,

    // Result of the pass
    output wire                     fail,
    output wire [`SMB_STATUS_W-1:0] fail_status,
    output wire                     ok,
    output wire                     hit_err,
    output wire [   `SMB_MCL_W-1:0] total,
    output wire                     idle
);

  localparam ACC_W = 2 * `SMB_DATA_W;
  localparam ENTRY_W = 8 * `SMB_CPE1_W;
  localparam TOTAL_W = 10;

  // Settings
  reg [`SMB_CP_IDX_W:0] count_reg;
  reg fmt1_reg;
  reg pif64_reg;
  reg refchk_reg;
  reg [15:0] mssrl_reg;
  reg [`SMB_MCL_W-1:0] mcl_reg;
  reg [63:0] size_reg;
  reg [63:0] sdlba_reg;
  reg [63:0] ref_mask_reg;

  // Find the reference tag width from the field width and STS
  wire [7:0] field_w = (pif == `SMB_PIF_32) ? 8'd80 : (pif == `SMB_PIF_64) ? 8'd48 : 8'd32;
  wire [7:0] ref_w = field_w - {1'b0, sts};
  wire [63:0] ref_mask = ref_w[7] ? 64'd0 : (ref_w[6] ? {64{1'b1}} : ((64'd1 << ref_w[5:0]) - 64'd1));

  always @(posedge clk) begin
    if (cfg_load) begin
      count_reg    <= {1'b0, nr} + 1'b1;
      fmt1_reg     <= fmt1;
      pif64_reg    <= (pif == `SMB_PIF_64);
      refchk_reg   <= refchk;
      mssrl_reg    <= mssrl;
      mcl_reg      <= mcl;
      size_reg     <= ns_size;
      sdlba_reg    <= sdlba;
      ref_mask_reg <= ref_mask;
    end
  end

  // Byte realigner
  reg [ACC_W-1:0] acc_reg;
  reg [7:0] fill_reg;
  reg acc_err_reg;
  reg [`SMB_CP_IDX_W:0] emitted_reg;
  reg fail_reg;
  reg [`SMB_STATUS_W-1:0] fail_status_reg;
  wire dead = flush || fail_reg;
  wire all_out = (emitted_reg == count_reg);
  wire [7:0] entry_bytes = fmt1_reg ? 8'd40 : 8'd32;
  wire can_emit = !dead && (fill_reg >= entry_bytes) && !all_out;
  wire [7:0] after = fill_reg - (can_emit ? entry_bytes : 8'd0);
  wire append = beat_valid && !dead && !all_out && !acc_err_reg && !beat_err && (after <= 8'd64);
  wire [ACC_W-1:0] acc_kept = !can_emit ? acc_reg : fmt1_reg ? (acc_reg >> 320) : (acc_reg >> 256);
  wire [ACC_W-1:0] acc_add = {{`SMB_DATA_W{1'b0}}, beat_data} << {after[6:0], 3'd0};

  assign beat_ready = beat_valid && (dead || all_out || acc_err_reg || beat_err || (after <= 8'd64));

  always @(posedge clk) begin
    if (!rst_n || clear || dead) begin
      fill_reg <= 8'd0;
    end else begin
      fill_reg <= after + (append ? {1'b0, beat_bytes} : 8'd0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_err_reg <= 1'b0;
      emitted_reg <= {(`SMB_CP_IDX_W + 1) {1'b0}};
    end else begin
      if (beat_valid && !dead && !all_out && beat_err) begin
        acc_err_reg <= 1'b1;
      end
      if (can_emit) begin
        emitted_reg <= emitted_reg + 1'b1;
      end
    end
  end

  // Keep bytes above the fill at zero so that a beat can be ORed in
  always @(posedge clk) begin
    if (!rst_n || clear || dead) begin
      acc_reg <= {ACC_W{1'b0}};
    end else begin
      acc_reg <= acc_kept | (append ? acc_add : {ACC_W{1'b0}});
    end
  end

  // Take one entry
  reg entry_valid_reg;
  reg [ENTRY_W-1:0] entry_reg;
  reg [`SMB_CP_IDX_W-1:0] entry_idx_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_valid_reg <= 1'b0;
    end else begin
      entry_valid_reg <= can_emit;
    end
  end

  always @(posedge clk) begin
    if (can_emit) begin
      entry_reg     <= acc_reg[ENTRY_W-1:0];
      entry_idx_reg <= emitted_reg[`SMB_CP_IDX_W-1:0];
    end
  end

  // Split the entry into its fields
  reg     [79:0] field80;
  integer        fb;

  always @(*) begin
    for (fb = 0; fb < 10; fb = fb + 1) begin
      field80[fb*8+:8] = entry_reg[(35-fb)*8+:8];
    end
  end

  wire [63:0] slba = entry_reg[127:64];
  wire [15:0] nlb = entry_reg[143:128];
  wire [79:0] srt = !fmt1_reg ? {48'd0, entry_reg[223:192]} :
      pif64_reg ? {32'd0, field80[47:0]} : field80;
  wire [15:0] apptag = fmt1_reg ? entry_reg[303:288] : entry_reg[239:224];
  wire [15:0] appmask = fmt1_reg ? entry_reg[319:304] : entry_reg[255:240];

  assign rg_wr_en   = entry_valid_reg && !dead;
  assign rg_wr_idx  = entry_idx_reg;
  assign rg_wr_data = {appmask, apptag, srt, nlb, slba};

  // First check stage; the last pass through it carries SDLBA and the total
  reg [`SMB_CP_IDX_W:0] passed_reg;
  reg [1:0] final_reg;
  wire all_passed = (passed_reg == count_reg);
  wire inject = all_passed && (final_reg == 2'd0) && !dead;
  reg [TOTAL_W-1:0] total_reg;
  wire [16:0] total_sum = {7'd0, total_reg} + {1'b0, nlb} + 17'd1;
  wire [   TOTAL_W-1:0] total_next = (total_sum[16:TOTAL_W] != 0) ? {TOTAL_W{1'b1}} : total_sum[TOTAL_W-1:0];
  wire [63:0] add_base = inject ? sdlba_reg : slba;
  wire [15:0] add_count = inject ? {6'd0, total_reg} : nlb;

  reg c1_valid_reg;
  reg c1_final_reg;
  reg c1_mssrl_reg;
  reg c1_ref_reg;
  reg [32:0] c1_low_reg;
  reg [31:0] c1_high_reg;
  reg [32:0] c1_high_up_reg;
  reg [TOTAL_W-1:0] c1_total_reg;
  wire entry_live = entry_valid_reg && !dead;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      c1_valid_reg <= 1'b0;
      c1_final_reg <= 1'b0;
      total_reg    <= {TOTAL_W{1'b0}};
    end else begin
      c1_valid_reg <= entry_live || inject;
      c1_final_reg <= inject;
      if (entry_live) begin
        total_reg <= total_next;
      end
    end
  end

  always @(posedge clk) begin
    c1_mssrl_reg   <= !inject && (nlb >= mssrl_reg);
    c1_ref_reg     <= !inject && refchk_reg && ((srt[63:0] ^ slba) & ref_mask_reg) != 64'd0;
    c1_low_reg     <= {1'b0, add_base[31:0]} + {17'd0, add_count} + {32'd0, !inject};
    c1_high_reg    <= add_base[63:32];
    c1_high_up_reg <= {1'b0, add_base[63:32]} + 33'd1;
    c1_total_reg   <= total_next;
  end

  // Compare the end of the range with the namespace size in halves
  reg         c2_valid_reg;
  reg         c2_final_reg;
  reg         c2_mssrl_reg;
  reg         c2_ref_reg;
  reg         c2_total_reg;
  reg         c2_high_gt_reg;
  reg         c2_high_eq_reg;
  reg         c2_low_gt_reg;
  wire [32:0] c1_high = c1_low_reg[32] ? c1_high_up_reg : {1'b0, c1_high_reg};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      c2_valid_reg <= 1'b0;
      c2_final_reg <= 1'b0;
    end else begin
      c2_valid_reg <= c1_valid_reg;
      c2_final_reg <= c1_final_reg;
    end
  end

  always @(posedge clk) begin
    c2_mssrl_reg   <= c1_mssrl_reg;
    c2_ref_reg     <= c1_ref_reg;
    c2_total_reg   <= !c1_final_reg && (c1_total_reg > {1'b0, mcl_reg});
    c2_high_gt_reg <= c1_high > {1'b0, size_reg[63:32]};
    c2_high_eq_reg <= c1_high == {1'b0, size_reg[63:32]};
    c2_low_gt_reg  <= c1_low_reg[31:0] > size_reg[31:0];
  end

  // Keep the first failing check in list order
  wire c2_lba = c2_high_gt_reg || (c2_high_eq_reg && c2_low_gt_reg);
  wire c2_live = c2_valid_reg && !dead;
  wire c2_fail = c2_mssrl_reg || c2_lba || c2_ref_reg || c2_total_reg;
  wire [`SMB_STATUS_W-1:0] c2_status = c2_mssrl_reg ? `SMB_ST_CMD_SIZE_LIMIT :
      c2_lba ? `SMB_ST_LBA_RANGE : c2_ref_reg ? `SMB_ST_INVALID_PI : `SMB_ST_CMD_SIZE_LIMIT;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fail_reg        <= 1'b0;
      fail_status_reg <= `SMB_ST_INTERNAL_ERROR;
      passed_reg      <= {(`SMB_CP_IDX_W + 1) {1'b0}};
      final_reg       <= 2'd0;
    end else begin
      if (c2_live && c2_fail) begin
        fail_reg        <= 1'b1;
        fail_status_reg <= c2_status;
      end
      if (c2_live && !c2_fail && !c2_final_reg) begin
        passed_reg <= passed_reg + 1'b1;
      end
      if (inject) begin
        final_reg <= 2'd1;
      end else if (c2_live && c2_final_reg) begin
        final_reg <= c2_fail ? 2'd3 : 2'd2;
      end
    end
  end

  assign fail = fail_reg;
  assign fail_status = fail_status_reg;
  assign ok = (final_reg == 2'd2);
  assign hit_err = acc_err_reg;
  assign total = total_reg[`SMB_MCL_W-1:0];
  assign idle = !can_emit && !entry_valid_reg && !c1_valid_reg && !c2_valid_reg && !inject &&
      (final_reg != 2'd1);

endmodule
