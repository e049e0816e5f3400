// Device-to-host context state

`include "smb_defs.vh"

module smb_d2h_ctx #(
    parameter BEAT_W = 12,
    parameter BCNT_W = 7
) (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    input wire [`SMB_NQ-1:0] sq_deleting,

    // Abort and timeout stops
    input wire                     stop_valid,
    input wire [   `SMB_TAG_W-1:0] stop_tag,
    input wire [`SMB_STATUS_W-1:0] stop_status,

    // Record taken into a context
    input wire                  accept,
    input wire [`SMB_CTX_W-1:0] pick_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ `SMB_XF_W-1:0] d2hq_xfer,      // command fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`SMB_TAG_W-1:0] in_tag,
    input wire                  in_lba4k,
    input wire                  in_check,
    input wire                  in_host_meta,
    input wire                  in_tuple16,
    input wire [    BEAT_W-1:0] in_start_beat,
    input wire [ `SMB_NCTX-1:0] retire,

    // DRAM data and checked beats
    input wire                     r_take,
    input wire                     r_meta,
    input wire [   `SMB_CTX_W-1:0] r_ctx,
    input wire                     r_err,
    input wire                     r_sector_end,
    input wire                     pc_valid,
    input wire [   `SMB_CTX_W-1:0] pc_ctx,
    input wire                     pc_guard_bad,
    input wire                     pc_app_bad,
    input wire                     pc_ref_bad,
    input wire                     pc_st_bad,
    input wire [`SMB_STATUS_W-1:0] pc_pi_status,

    // Pages, bursts and responses
    input wire                               release_valid,
    input wire                               release_meta,
    input wire [             `SMB_CTX_W-1:0] release_ctx,
    input wire [                 BEAT_W-1:0] release_beat,
    input wire [              `SMB_NCTX-1:0] pf_pop,
    input wire [              `SMB_NCTX-1:0] page_drop,
    input wire [              `SMB_NCTX-1:0] bucket_pop,
    input wire [              `SMB_NCTX-1:0] head_last,
    input wire [              `SMB_NCTX-1:0] head_err,
    input wire [`SMB_NCTX*`SMB_STATUS_W-1:0] head_status,
    input wire [       `SMB_NCTX*BEAT_W-1:0] head_release_all,
    input wire                               aw_done,
    input wire [             `SMB_CTX_W-1:0] aw_ctx,
    input wire [              `SMB_NCTX-1:0] b_current,
    input wire                               b_err,

    // Context state
    output wire [              `SMB_NCTX-1:0] busy,
    output wire [              `SMB_NCTX-1:0] move,
    output wire [              `SMB_NCTX-1:0] check,
    output wire [              `SMB_NCTX-1:0] meta,
    output wire [              `SMB_NCTX-1:0] lba4k,
    output wire [              `SMB_NCTX-1:0] tuple16,
    output wire [              `SMB_NCTX-1:0] zfill,
    output wire [ `SMB_BYTES_W*`SMB_NCTX-1:0] rlen,
    output wire [              `SMB_NCTX-1:0] stop,
    output wire [              `SMB_NCTX-1:0] pages_done,
    output wire [              `SMB_NCTX-1:0] stop_hit_all,
    output wire [            3*`SMB_NCTX-1:0] error_events_all,
    output wire [   `SMB_NCTX*`SMB_TAG_W-1:0] tag,
    output wire [   `SMB_NCTX*`SMB_QID_W-1:0] qid,
    output wire [`SMB_NCTX*`SMB_STATUS_W-1:0] status,
    output wire [            2*`SMB_NCTX-1:0] pitype,
    output wire [            3*`SMB_NCTX-1:0] prchk,
    output wire [   `SMB_PIF_W*`SMB_NCTX-1:0] pif,
    output wire [   `SMB_STS_W*`SMB_NCTX-1:0] sts,
    output wire [              `SMB_NCTX-1:0] stc,
    output wire [   `SMB_SRT_W*`SMB_NCTX-1:0] srt,
    output wire [           16*`SMB_NCTX-1:0] apptag,
    output wire [           16*`SMB_NCTX-1:0] appmask,
    output wire [       BEAT_W*`SMB_NCTX-1:0] rx_beat,
    output wire [       BEAT_W*`SMB_NCTX-1:0] arr_beat,
    output wire [       BEAT_W*`SMB_NCTX-1:0] rel_beat,
    output wire [            7*`SMB_NCTX-1:0] meta_rx,
    output wire [       BCNT_W*`SMB_NCTX-1:0] bcnt,
    output wire [       BCNT_W*`SMB_NCTX-1:0] unsent
);

  localparam NCTX = `SMB_NCTX;

  integer i;
  genvar g;

  reg [NCTX-1:0] busy_reg;
  reg [NCTX-1:0] move_reg;
  reg [NCTX-1:0] check_reg;
  reg [NCTX-1:0] meta_reg;
  reg [NCTX-1:0] lba4k_reg;
  reg [NCTX-1:0] tuple16_reg;
  reg [NCTX-1:0] zfill_reg;
  reg [NCTX-1:0] stc_reg;
  reg [NCTX-1:0] stop_reg;
  reg [NCTX-1:0] pages_done_reg;
  reg [NCTX-1:0] deleting_reg;
  reg [`SMB_TAG_W-1:0] tag_reg[0:NCTX-1];
  reg [`SMB_QID_W-1:0] qid_reg[0:NCTX-1];
  reg [`SMB_BYTES_W-1:0] rlen_reg[0:NCTX-1];
  reg [1:0] pitype_reg[0:NCTX-1];
  reg [2:0] prchk_reg[0:NCTX-1];
  reg [`SMB_PIF_W-1:0] pif_reg[0:NCTX-1];
  reg [`SMB_STS_W-1:0] sts_reg[0:NCTX-1];
  reg [`SMB_SRT_W-1:0] srt_reg[0:NCTX-1];
  reg [15:0] apptag_reg[0:NCTX-1];
  reg [15:0] appmask_reg[0:NCTX-1];
  reg [`SMB_STATUS_W-1:0] status_reg[0:NCTX-1];
  reg [BEAT_W-1:0] rx_beat_reg[0:NCTX-1];
  reg [BEAT_W-1:0] arr_beat_reg[0:NCTX-1];
  reg [BEAT_W-1:0] rel_beat_reg[0:NCTX-1];
  reg [6:0] meta_rx_reg[0:NCTX-1];
  reg [BCNT_W-1:0] bcnt_reg[0:NCTX-1];
  reg [BCNT_W-1:0] unsent_reg[0:NCTX-1];

  // Pad the deletion flags to the index range
  wire [255:0] deleting_wide = {{(256 - `SMB_NQ) {1'b0}}, sq_deleting};

  // Match a stop against the Reads in the contexts
  wire [NCTX-1:0] stop_hit;
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_stop
      assign stop_hit[g] = stop_valid && !qsc_stop && busy_reg[g] && !move_reg[g] &&
          (tag_reg[g] == stop_tag);
    end
  endgenerate

  wire [`SMB_STATUS_W-1:0] error_status[0:NCTX-1];
  wire [NCTX-1:0] error_hit;
  wire [NCTX-1:0] read_bad;
  wire [2:0] error_events[0:NCTX-1];

  // Collect errors in a fixed order
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_error
      wire host_bad = b_current[g] && b_err;
      wire dram_bad = r_take && (r_ctx == g) && r_err;
      wire pi_bad = pc_valid && (pc_ctx == g) && (pc_guard_bad || pc_app_bad || pc_ref_bad ||
          pc_st_bad);
      wire page_bad = page_drop[g] && head_err[g] && !stop_reg[g];
      wire delete_stop = busy_reg[g] && deleting_reg[g] && !move_reg[g] && !stop_reg[g];
      assign error_hit[g] = host_bad || dram_bad || pi_bad || page_bad || delete_stop;
      assign error_status[g] = (host_bad || dram_bad) ? `SMB_ST_DATA_XFER_ERROR :
          (pi_bad ? pc_pi_status : (page_bad ? head_status[g*`SMB_STATUS_W+:`SMB_STATUS_W] : `SMB_ST_ABORT_SQ_DELETE));
      assign error_events[g] = {pi_bad, dram_bad, host_bad};
      assign read_bad[g] = busy_reg[g] && dram_bad;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      busy_reg <= {NCTX{1'b0}};
      stop_reg <= {NCTX{1'b0}};
      pages_done_reg <= {NCTX{1'b0}};
      deleting_reg <= {NCTX{1'b0}};
      for (i = 0; i < NCTX; i = i + 1) begin
        bcnt_reg[i]     <= {BCNT_W{1'b0}};
        unsent_reg[i]   <= {BCNT_W{1'b0}};
        meta_rx_reg[i]  <= 7'd0;
        rx_beat_reg[i]  <= {BEAT_W{1'b0}};
        arr_beat_reg[i] <= {BEAT_W{1'b0}};
        rel_beat_reg[i] <= {BEAT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NCTX; i = i + 1) begin
        deleting_reg[i] <= busy_reg[i] && deleting_wide[qid_reg[i]];

        // Load a new record
        if (accept && (pick_ctx == i[`SMB_CTX_W-1:0])) begin
          busy_reg[i] <= 1'b1;
          stop_reg[i] <= 1'b0;
          pages_done_reg[i] <= 1'b0;
          meta_rx_reg[i] <= 7'd0;
          tag_reg[i] <= in_tag;
          qid_reg[i] <= d2hq_xfer[`SMB_XF_QID];
          move_reg[i] <= d2hq_xfer[`SMB_XF_MOVE];
          check_reg[i] <= in_check;
          meta_reg[i] <= in_check || in_host_meta;
          lba4k_reg[i] <= in_lba4k;
          tuple16_reg[i] <= in_tuple16;
          zfill_reg[i] <= d2hq_xfer[`SMB_XF_ZFILL];
          rlen_reg[i] <= d2hq_xfer[`SMB_XF_RLEN];
          pitype_reg[i] <= d2hq_xfer[`SMB_XF_PITYPE];
          prchk_reg[i] <= d2hq_xfer[`SMB_XF_PRCHK];
          pif_reg[i] <= d2hq_xfer[`SMB_XF_PIF];
          sts_reg[i] <= d2hq_xfer[`SMB_XF_STS];
          stc_reg[i] <= d2hq_xfer[`SMB_XF_STC];
          apptag_reg[i] <= d2hq_xfer[`SMB_XF_APPTAG];
          appmask_reg[i] <= d2hq_xfer[`SMB_XF_APPMASK];
          status_reg[i] <= `SMB_ST_SUCCESS;
          rx_beat_reg[i] <= in_start_beat;
          arr_beat_reg[i] <= in_start_beat;
          rel_beat_reg[i] <= in_start_beat;
        end

        if (retire[i]) begin
          busy_reg[i] <= 1'b0;
        end

        // DRAM data
        if (r_take && (r_ctx == i[`SMB_CTX_W-1:0])) begin
          if (r_meta) begin
            meta_rx_reg[i] <= meta_rx_reg[i] + 7'd1;
          end else begin
            rx_beat_reg[i] <= rx_beat_reg[i] + 12'd1;
          end
        end
        if (pc_valid && (pc_ctx == i[`SMB_CTX_W-1:0])) begin
          arr_beat_reg[i] <= arr_beat_reg[i] + 12'd1;
        end

        // Ring entries freed by the sequencer or passed over by a Bit Bucket page
        if (release_valid && !release_meta && (release_ctx == i[`SMB_CTX_W-1:0])) begin
          rel_beat_reg[i] <= release_beat;
        end
        if (bucket_pop[i]) begin
          rel_beat_reg[i] <= head_release_all[i*BEAT_W+:BEAT_W];
        end

        // Bursts accepted but not yet read out of the ring
        case ({
          aw_done && (aw_ctx == i[`SMB_CTX_W-1:0]),
          release_valid && (release_ctx == i[`SMB_CTX_W-1:0])
        })
          2'b10:   unsent_reg[i] <= unsent_reg[i] + 1'b1;
          2'b01:   unsent_reg[i] <= unsent_reg[i] - 1'b1;
          default: unsent_reg[i] <= unsent_reg[i];
        endcase

        // Bursts of the command in the context still waiting for a response
        if (retire[i]) begin
          bcnt_reg[i] <= {BCNT_W{1'b0}};
        end else begin
          case ({
            aw_done && (aw_ctx == i[`SMB_CTX_W-1:0]), b_current[i]
          })
            2'b10:   bcnt_reg[i] <= bcnt_reg[i] + 1'b1;
            2'b01:   bcnt_reg[i] <= bcnt_reg[i] - 1'b1;
            default: bcnt_reg[i] <= bcnt_reg[i];
          endcase
        end

        // Last page taken or dropped
        if (pf_pop[i] && (head_last[i] || head_err[i])) begin
          pages_done_reg[i] <= 1'b1;
        end

        // The first error or stop sets the status
        if (busy_reg[i] && (status_reg[i] == `SMB_ST_SUCCESS)) begin
          if (error_hit[i]) begin
            status_reg[i] <= error_status[i];
          end else if (stop_hit[i]) begin
            status_reg[i] <= stop_status;
          end
        end

        // A failed page, a DRAM read error, a deleted queue or a stop ends the transfer
        // A bad beat stops the context two cycles before the check stage counts it in, so the
        // page that holds it never offers its host write address.
        if ((page_drop[i] && head_err[i]) || read_bad[i] ||
            (busy_reg[i] && deleting_reg[i] && !move_reg[i]) || stop_hit[i]) begin
          stop_reg[i] <= 1'b1;
        end
      end
    end
  end

  // Cut the initial field of a new record to the width of its format
  wire [`SMB_SRT_W-1:0] in_srt = d2hq_xfer[`SMB_XF_SRT];
  reg  [`SMB_SRT_W-1:0] in_srt_cut;

  always @(*) begin
    case (d2hq_xfer[`SMB_XF_PIF])
      `SMB_PIF_16: in_srt_cut = {48'd0, in_srt[31:0]};
      `SMB_PIF_64: in_srt_cut = {32'd0, in_srt[47:0]};
      default:     in_srt_cut = in_srt;
    endcase
  end

  // Step the expected field at the end of each sector
  // Types 1 and 2 count the reference tag up within its width. Type 3 keeps the field.
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_srt
      wire [`SMB_SRT_W-1:0] srt_next;
      wire [`SMB_SRT_W-1:0] ref_mask;
      wire [`SMB_SRT_W-1:0] st_mask;
      wire counting = (pitype_reg[g] == 2'd1) || (pitype_reg[g] == 2'd2);

      smb_pi_field u_field (
          .pif     (pif_reg[g]),
          .sts     (sts_reg[g]),
          .srt     (srt_reg[g]),
          .ref_mask(ref_mask),
          .st_mask (st_mask),
          .srt_next(srt_next)
      );

      always @(posedge clk) begin
        if (accept && (pick_ctx == g)) begin
          srt_reg[g] <= in_srt_cut;
        end else if (r_sector_end && (r_ctx == g) && counting) begin
          srt_reg[g] <= srt_next;
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */
      // The check applies the masks itself
      wire unused_masks = &{1'b0, ref_mask, st_mask};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // Send the state out
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_out
      assign error_events_all[g*3+:3] = error_events[g];
      assign tag[g*`SMB_TAG_W+:`SMB_TAG_W] = tag_reg[g];
      assign qid[g*`SMB_QID_W+:`SMB_QID_W] = qid_reg[g];
      assign rlen[g*`SMB_BYTES_W+:`SMB_BYTES_W] = rlen_reg[g];
      assign status[g*`SMB_STATUS_W+:`SMB_STATUS_W] = status_reg[g];
      assign pitype[g*2+:2] = pitype_reg[g];
      assign prchk[g*3+:3] = prchk_reg[g];
      assign pif[g*`SMB_PIF_W+:`SMB_PIF_W] = pif_reg[g];
      assign sts[g*`SMB_STS_W+:`SMB_STS_W] = sts_reg[g];
      assign srt[g*`SMB_SRT_W+:`SMB_SRT_W] = srt_reg[g];
      assign apptag[g*16+:16] = apptag_reg[g];
      assign appmask[g*16+:16] = appmask_reg[g];
      assign rx_beat[g*BEAT_W+:BEAT_W] = rx_beat_reg[g];
      assign arr_beat[g*BEAT_W+:BEAT_W] = arr_beat_reg[g];
      assign rel_beat[g*BEAT_W+:BEAT_W] = rel_beat_reg[g];
      assign meta_rx[g*7+:7] = meta_rx_reg[g];
      assign bcnt[g*BCNT_W+:BCNT_W] = bcnt_reg[g];
      assign unsent[g*BCNT_W+:BCNT_W] = unsent_reg[g];
    end
  endgenerate

  assign busy = busy_reg;
  assign move = move_reg;
  assign check = check_reg;
  assign meta = meta_reg;
  assign lba4k = lba4k_reg;
  assign tuple16 = tuple16_reg;
  assign zfill = zfill_reg;
  assign stc = stc_reg;
  assign stop = stop_reg;
  assign pages_done = pages_done_reg;
  assign stop_hit_all = stop_hit;

endmodule
