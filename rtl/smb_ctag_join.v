// Completion join

`include "smb_defs.vh"

module smb_ctag_join (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire stop_seen,

    // SQs being deleted
    input wire [`SMB_NQ-1:0] sq_deleting,

    // Admission
    input wire                     adm_valid,
    input wire [   `SMB_TAG_W-1:0] adm_tag,
    input wire [              1:0] adm_kind,
    input wire                     adm_append,
    input wire                     adm_place,
    input wire                     adm_copy,
    input wire                     adm_urgent,
    input wire                     adm_error,
    input wire [`SMB_STATUS_W-1:0] adm_status,
    input wire [   `SMB_QID_W-1:0] adm_sqid,
    input wire [   `SMB_QID_W-1:0] adm_cqid,
    input wire [   `SMB_CID_W-1:0] adm_cid,
    input wire                     adm_stop,
    input wire                     adm_aer,

    // Abort stop mark
    input  wire                  mark_valid,
    input  wire [`SMB_TAG_W-1:0] mark_tag,
    output wire                  mark_ok,
    output wire                  mark_place,

    // Back-end completion of a marked Zone Append or Send
    input  wire [`SMB_TAG_W-1:0] hold_tag,
    output wire                  hold_done,
    output wire                  hold_placed,

    // Timeout mark
    input  wire                  tmo_valid,
    input  wire [`SMB_TAG_W-1:0] tmo_tag,
    output wire                  tmo_ok,

    // Stopped Reads taken off the device-to-host queue
    input  wire                  skip_valid,
    input  wire [`SMB_TAG_W-1:0] skip_tag,
    input  wire                  copy_skip_valid,
    input  wire [`SMB_TAG_W-1:0] copy_skip_tag,
    output wire [ `SMB_NTAG-1:0] halted,
    output wire [ `SMB_NTAG-1:0] stopped,
    output wire [ `SMB_NTAG-1:0] aer,

    // Events
    input wire                     bec_valid,
    input wire [   `SMB_TAG_W-1:0] bec_tag,
    input wire [`SMB_STATUS_W-1:0] bec_status,
    input wire                     h2d_valid,
    input wire [   `SMB_TAG_W-1:0] h2d_tag,
    input wire [`SMB_STATUS_W-1:0] h2d_status,
    input wire                     d2h_valid,
    input wire [   `SMB_TAG_W-1:0] d2h_tag,
    input wire [`SMB_STATUS_W-1:0] d2h_status,
    input wire                     fwc_valid,
    input wire [   `SMB_TAG_W-1:0] fwc_tag,
    input wire [`SMB_STATUS_W-1:0] fwc_status,
    input wire [             31:0] fwc_dw0,
    input wire                     cpe_valid,
    input wire [   `SMB_TAG_W-1:0] cpe_tag,
    input wire [`SMB_STATUS_W-1:0] cpe_status,

    // Reads whose data is in the slot
    output wire                  rdq_valid,
    output wire [`SMB_TAG_W-1:0] rdq_tag,
    output wire                  rdq_urgent,

    // Completions
    output wire                     cpl_valid,
    input  wire                     cpl_ready,
    output wire [   `SMB_TAG_W-1:0] cpl_tag,
    output wire [   `SMB_QID_W-1:0] cpl_sqid,
    output wire [   `SMB_QID_W-1:0] cpl_cqid,
    output wire [   `SMB_CID_W-1:0] cpl_cid,
    output wire [`SMB_STATUS_W-1:0] cpl_status,
    output wire [             31:0] cpl_dw0,
    output wire                     cpl_lba,

    // Admin CQ entry for an Asynchronous Event Request
    output wire aer_rsv_valid,
    input  wire aer_rsv_grant,

    output wire busy
);

  localparam NTAG = `SMB_NTAG;
  localparam TAG_W = `SMB_TAG_W;
  localparam ST_W = `SMB_STATUS_W;
  localparam NGROUP = 32;
  localparam GROUP_W = 5;
  localparam GROUP_SIZE = NTAG / NGROUP;
  localparam INFO_W = 2 * `SMB_QID_W + `SMB_CID_W + ST_W + 1;
  localparam CPL_W = TAG_W + INFO_W + 32;
  localparam [4:0] AER_DEPTH = 5'd8;

  // Where the final status is kept
  localparam [2:0] SRC_NONE = 3'd0;
  localparam [2:0] SRC_BEC = 3'd1;
  localparam [2:0] SRC_H2D = 3'd2;
  localparam [2:0] SRC_D2H = 3'd3;
  localparam [2:0] SRC_FWC = 3'd4;
  localparam [2:0] SRC_ADMIT = 3'd5;
  localparam [2:0] SRC_COPY = 3'd6;

  // Per-tag join state
  reg [2*NTAG-1:0] kind_reg;
  reg [3*NTAG-1:0] src_reg;
  reg [NTAG-1:0] bec_seen_reg;
  reg [NTAG-1:0] data_seen_reg;
  reg [NTAG-1:0] pending_reg;
  reg [NTAG-1:0] urgent_reg;
  reg [NTAG-1:0] stopped_reg;
  reg [NTAG-1:0] tmo_reg;
  reg [NTAG-1:0] aer_reg;
  reg [NTAG-1:0] done_reg;
  reg [NTAG-1:0] place_reg;
  reg [NTAG-1:0] placed_reg;
  reg [NTAG-1:0] copy_reg;

  wire bec_error = (bec_status != `SMB_ST_SUCCESS);

  // A Zone Append or a Send is placed once its back-end completion with success is here.
  // From this cycle on no Abort or timeout marks it, and its success overrides any earlier
  // stop.
  wire bec_ok = bec_valid && !bec_error;

  wire h2d_error = (h2d_status != `SMB_ST_SUCCESS);
  wire d2h_error = (d2h_status != `SMB_ST_SUCCESS);
  wire cpe_error = (cpe_status != `SMB_ST_SUCCESS);

  // Pick one pending tag per cycle. Picking stops from the second cycle of a quiesce,
  // because the stop reaches every tag through the pick. A completion picked in the first
  // cycle is held, and the clear drops it.
  reg out_pend_reg;
  reg out_aer_reg;
  wire [2:0] out_count;
  wire [3:0] aer_count;
  wire pick_room = ({1'b0, out_count} + {3'b000, out_pend_reg}) < 4'd4;
  wire pick_go = !stop_seen && pick_room;

  // Leave event requests pending while their holding place is full, the rest still go
  wire aer_block = ({1'b0, aer_count} + {4'b0000, out_pend_reg && out_aer_reg}) >= AER_DEPTH;
  wire [NTAG-1:0] pick_pending = pending_reg & ~(aer_reg &{NTAG{aer_block}});
  reg [NGROUP-1:0] group_nz;
  reg group_valid_reg;
  reg [GROUP_W-1:0] group_reg;
  wire group_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NGROUP-1:0] group_grant;  // the index is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GROUP_W-1:0] group_idx;
  wire [NGROUP-1:0] word_found_all;
  wire [NGROUP*GROUP_W-1:0] word_idx_all;
  integer i;
  genvar g;

  // Choose the group a cycle ahead of the tag and hold it while picking waits. Its pick
  // then needs only a lookup of that group's own round robin.
  wire group_load = !(group_valid_reg && !pick_go);

  always @(*) begin
    for (i = 0; i < NGROUP; i = i + 1) begin
      group_nz[i] = |pick_pending[i*GROUP_SIZE+:GROUP_SIZE];
    end
  end

  smb_rr_pick #(
      .N    (NGROUP),
      .IDX_W(GROUP_W)
  ) u_group_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (group_nz),
      .advance    (group_load),
      .grant_valid(group_valid),
      .grant      (group_grant),
      .grant_idx  (group_idx)
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      group_valid_reg <= 1'b0;
      group_reg       <= {GROUP_W{1'b0}};
    end else if (group_load) begin
      group_valid_reg <= group_valid;
      group_reg       <= group_idx;
    end
  end

  // Take the tags of each group in turn, starting past the one taken last
  wire pick;

  generate
    for (g = 0; g < NGROUP; g = g + 1) begin : g_word
      localparam [GROUP_W-1:0] GROUP = g;

      /* verilator lint_off UNUSEDSIGNAL */
      wire [GROUP_SIZE-1:0] word_grant;  // the index is used
      /* verilator lint_on UNUSEDSIGNAL */

      smb_rr_pick #(
          .N    (GROUP_SIZE),
          .IDX_W(GROUP_W)
      ) u_word_pick (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (pick_pending[g*GROUP_SIZE+:GROUP_SIZE]),
          .advance    (pick && (group_reg == GROUP)),
          .grant_valid(word_found_all[g]),
          .grant      (word_grant),
          .grant_idx  (word_idx_all[g*GROUP_W+:GROUP_W])
      );
    end
  endgenerate

  // The group was chosen from the previous cycle, so a group emptied since picks nothing
  wire [GROUP_W-1:0] word_idx = word_idx_all[group_reg*GROUP_W+:GROUP_W];
  assign pick = group_valid_reg && pick_go && word_found_all[group_reg];
  wire [TAG_W-1:0] pick_tag = {group_reg, word_idx};

  // Update the per-tag state
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      kind_reg      <= {2 * NTAG{1'b0}};
      src_reg       <= {3 * NTAG{1'b0}};
      bec_seen_reg  <= {NTAG{1'b0}};
      data_seen_reg <= {NTAG{1'b0}};
      pending_reg   <= {NTAG{1'b0}};
      urgent_reg    <= {NTAG{1'b0}};
      stopped_reg   <= {NTAG{1'b0}};
      tmo_reg       <= {NTAG{1'b0}};
      aer_reg       <= {NTAG{1'b0}};
      done_reg      <= {NTAG{1'b1}};
      place_reg     <= {NTAG{1'b0}};
      placed_reg    <= {NTAG{1'b0}};
      copy_reg      <= {NTAG{1'b0}};
    end else begin
      for (i = 0; i < NTAG; i = i + 1) begin
        if (adm_valid && adm_tag == i[TAG_W-1:0]) begin
          kind_reg[2*i+:2] <= adm_kind;
          src_reg[3*i+:3]  <= adm_error ? SRC_ADMIT : SRC_NONE;
          bec_seen_reg[i]  <= 1'b0;
          data_seen_reg[i] <= 1'b0;
          pending_reg[i]   <= adm_error;
          urgent_reg[i]    <= adm_urgent;
          stopped_reg[i]   <= adm_stop;
          tmo_reg[i]       <= 1'b0;
          aer_reg[i]       <= adm_aer;
          done_reg[i]      <= 1'b0;
          place_reg[i]     <= adm_place;
          placed_reg[i]    <= 1'b0;
          copy_reg[i]      <= adm_copy;
        end else begin
          if (pick && pick_tag == i[TAG_W-1:0]) begin
            pending_reg[i] <= 1'b0;
            done_reg[i]    <= 1'b1;
          end
          if (mark_valid && mark_ok && mark_tag == i[TAG_W-1:0]) begin
            stopped_reg[i] <= 1'b1;
          end
          if (tmo_valid && tmo_ok && tmo_tag == i[TAG_W-1:0]) begin
            tmo_reg[i] <= 1'b1;
          end
          if (bec_valid && bec_tag == i[TAG_W-1:0]) begin
            bec_seen_reg[i] <= 1'b1;
          end
          if (bec_ok && bec_tag == i[TAG_W-1:0] && place_reg[i]) begin
            placed_reg[i] <= 1'b1;
          end
          case (kind_reg[2*i+:2])
            `SMB_KIND_WRITE: begin
              if (h2d_valid && h2d_tag == i[TAG_W-1:0]) begin
                data_seen_reg[i] <= 1'b1;
              end
              // First error in arrival order, the back end first on a tie
              if (src_reg[3*i+:3] == SRC_NONE) begin
                if (bec_valid && bec_tag == i[TAG_W-1:0] && bec_error) begin
                  src_reg[3*i+:3] <= SRC_BEC;
                end else if (h2d_valid && h2d_tag == i[TAG_W-1:0] && h2d_error) begin
                  src_reg[3*i+:3] <= SRC_H2D;
                end
              end
              if ((bec_seen_reg[i] || (bec_valid && bec_tag == i[TAG_W-1:0])) &&
                  (data_seen_reg[i] || (h2d_valid && h2d_tag == i[TAG_W-1:0])) &&
                  !(bec_seen_reg[i] && data_seen_reg[i])) begin
                pending_reg[i] <= 1'b1;
              end
            end
            `SMB_KIND_READ: begin
              // A stopped Read completes at its back-end completion and moves no data
              if (bec_valid && bec_tag == i[TAG_W-1:0] && bec_error) begin
                src_reg[3*i+:3] <= SRC_BEC;
                pending_reg[i]  <= 1'b1;
              end
              if (bec_valid && bec_tag == i[TAG_W-1:0] && (stopped_reg[i] || tmo_reg[i])) begin
                pending_reg[i] <= 1'b1;
              end
              if (skip_valid && skip_tag == i[TAG_W-1:0]) begin
                pending_reg[i] <= 1'b1;
              end
              if (d2h_valid && d2h_tag == i[TAG_W-1:0]) begin
                src_reg[3*i+:3] <= d2h_error ? SRC_D2H : SRC_NONE;
                pending_reg[i]  <= 1'b1;
              end
            end
            `SMB_KIND_FLUSH: begin
              // A Copy is held as a Flush. It completes on the event of smb_copy alone,
              // which takes its back-end completions, or when it is stopped while queued.
              if (copy_reg[i]) begin
                if (cpe_valid && cpe_tag == i[TAG_W-1:0]) begin
                  src_reg[3*i+:3] <= cpe_error ? SRC_COPY : SRC_NONE;
                  pending_reg[i]  <= 1'b1;
                end
                if (copy_skip_valid && copy_skip_tag == i[TAG_W-1:0]) begin
                  pending_reg[i] <= 1'b1;
                end
              end else if (bec_valid && bec_tag == i[TAG_W-1:0]) begin
                src_reg[3*i+:3] <= bec_error ? SRC_BEC : SRC_NONE;
                pending_reg[i]  <= 1'b1;
              end
            end
            default: begin
              if (fwc_valid && fwc_tag == i[TAG_W-1:0]) begin
                src_reg[3*i+:3] <= SRC_FWC;
                pending_reg[i]  <= 1'b1;
              end
            end
          endcase
        end
      end
    end
  end

  // Accept a stop or timeout mark only while the completion has not left and the command
  // is not placed
  wire mark_placed = placed_reg[mark_tag] ||
      (bec_ok && (bec_tag == mark_tag) && place_reg[mark_tag]);
  wire tmo_placed = placed_reg[tmo_tag] || (bec_ok && (bec_tag == tmo_tag) && place_reg[tmo_tag]);

  assign mark_ok = !done_reg[mark_tag] && !(pick && pick_tag == mark_tag) &&
      !(adm_valid && adm_tag == mark_tag) && !mark_placed;
  assign mark_place = place_reg[mark_tag];

  // Report the held command from registers only
  assign hold_done = bec_seen_reg[hold_tag];
  assign hold_placed = placed_reg[hold_tag];

  assign tmo_ok = !done_reg[tmo_tag] && !(pick && pick_tag == tmo_tag) &&
      !(adm_valid && adm_tag == tmo_tag) && !tmo_placed;
  assign halted = stopped_reg | tmo_reg;
  assign stopped = stopped_reg;
  assign aer = aer_reg;

  // Pass successful Reads that are not stopped on to the device-to-host queue
  assign rdq_valid = bec_valid && !bec_error && (kind_reg[2*bec_tag+:2] == `SMB_KIND_READ) &&
      !stopped_reg[bec_tag] && !tmo_reg[bec_tag];
  assign rdq_tag = bec_tag;
  assign rdq_urgent = urgent_reg[bec_tag];

  // Store status and identity, one writer each
  wire [ INFO_W-1:0] info_rd;
  wire [   ST_W-1:0] bec_rd;
  wire [   ST_W-1:0] h2d_rd;
  wire [   ST_W-1:0] d2h_rd;
  wire [ST_W+32-1:0] fwc_rd;
  wire [   ST_W-1:0] cpe_rd;

  smb_ram_1r1w #(
      .DEPTH (NTAG),
      .WIDTH (INFO_W),
      .ADDR_W(TAG_W)
  ) u_info (
      .clk    (clk),
      .wr_en  (adm_valid),
      .wr_addr(adm_tag),
      .wr_data({adm_append, adm_status, adm_cid, adm_cqid, adm_sqid}),
      .rd_en  (pick),
      .rd_addr(pick_tag),
      .rd_data(info_rd)
  );

  smb_ram_1r1w #(
      .DEPTH (NTAG),
      .WIDTH (ST_W),
      .ADDR_W(TAG_W)
  ) u_bec_status (
      .clk    (clk),
      .wr_en  (bec_valid),
      .wr_addr(bec_tag),
      .wr_data(bec_status),
      .rd_en  (pick),
      .rd_addr(pick_tag),
      .rd_data(bec_rd)
  );

  smb_ram_1r1w #(
      .DEPTH (NTAG),
      .WIDTH (ST_W),
      .ADDR_W(TAG_W)
  ) u_h2d_status (
      .clk    (clk),
      .wr_en  (h2d_valid),
      .wr_addr(h2d_tag),
      .wr_data(h2d_status),
      .rd_en  (pick),
      .rd_addr(pick_tag),
      .rd_data(h2d_rd)
  );

  smb_ram_1r1w #(
      .DEPTH (NTAG),
      .WIDTH (ST_W),
      .ADDR_W(TAG_W)
  ) u_d2h_status (
      .clk    (clk),
      .wr_en  (d2h_valid),
      .wr_addr(d2h_tag),
      .wr_data(d2h_status),
      .rd_en  (pick),
      .rd_addr(pick_tag),
      .rd_data(d2h_rd)
  );

  smb_ram_1r1w #(
      .DEPTH (NTAG),
      .WIDTH (ST_W + 32),
      .ADDR_W(TAG_W)
  ) u_fwc (
      .clk    (clk),
      .wr_en  (fwc_valid),
      .wr_addr(fwc_tag),
      .wr_data({fwc_status, fwc_dw0}),
      .rd_en  (pick),
      .rd_addr(pick_tag),
      .rd_data(fwc_rd)
  );

  smb_ram_1r1w #(
      .DEPTH (NTAG),
      .WIDTH (ST_W),
      .ADDR_W(TAG_W)
  ) u_cpe_status (
      .clk    (clk),
      .wr_en  (cpe_valid),
      .wr_addr(cpe_tag),
      .wr_data(cpe_status),
      .rd_en  (pick),
      .rd_addr(pick_tag),
      .rd_data(cpe_rd)
  );

  // Select the final status a cycle after the pick
  reg [TAG_W-1:0] out_tag_reg;
  reg [      1:0] out_kind_reg;
  reg [      2:0] out_src_reg;
  reg             out_stopped_reg;
  reg             out_tmo_reg;
  reg             out_placed_reg;
  reg             out_lba_reg;
  reg [ ST_W-1:0] final_status;

  // Sample deletion at the pick, so a completion picked earlier keeps its status
  localparam NQ_ALL = 1 << `SMB_QID_W;

  reg  [`SMB_NQ-1:0] out_deleting_reg;
  wire [ NQ_ALL-1:0] out_deleting_all = {{(NQ_ALL - `SMB_NQ) {1'b0}}, out_deleting_reg};
  wire               out_deleted = out_deleting_all[info_rd[`SMB_QID_W-1:0]];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      out_pend_reg <= 1'b0;
    end else begin
      out_pend_reg <= pick;
    end
  end

  always @(posedge clk) begin
    if (pick) begin
      out_tag_reg <= pick_tag;
      out_kind_reg <= kind_reg[2*pick_tag+:2];
      out_src_reg <= src_reg[3*pick_tag+:3];
      out_stopped_reg <= stopped_reg[pick_tag];
      // A timeout mark set before the placement does not count
      out_tmo_reg <= tmo_reg[pick_tag] && !placed_reg[pick_tag];
      out_placed_reg <= placed_reg[pick_tag];
      // The CQ unit fills in the LBA for a placed Zone Append that met no error. A placed
      // Send has no LBA, which the append bit read with the identity tells apart.
      out_lba_reg <= placed_reg[pick_tag] && (src_reg[3*pick_tag+:3] == SRC_NONE);
      out_aer_reg <= aer_reg[pick_tag];
      out_deleting_reg <= sq_deleting;
    end
  end

  // An aborted command reports the abort whatever else happened to it, a
  // command of a deleting SQ reports the deletion unless it was aborted first,
  // and a timed-out command without an error reports Internal Error. A placed Zone
  // Append or Send keeps its status through an Abort stop, a deletion and an earlier
  // timeout.
  always @(*) begin
    case (out_src_reg)
      SRC_BEC:   final_status = bec_rd;
      SRC_H2D:   final_status = h2d_rd;
      SRC_D2H:   final_status = d2h_rd;
      SRC_FWC:   final_status = fwc_rd[32+:ST_W];
      SRC_COPY:  final_status = cpe_rd;
      SRC_ADMIT: final_status = info_rd[INFO_W-2-:ST_W];
      default:   final_status = out_tmo_reg ? `SMB_ST_INTERNAL_ERROR : `SMB_ST_SUCCESS;
    endcase
    if (out_stopped_reg && !out_placed_reg) begin
      final_status = `SMB_ST_ABORT_REQUESTED;
    end else if (out_deleted && (out_kind_reg != `SMB_KIND_ADMIN) && !out_placed_reg) begin
      final_status = `SMB_ST_ABORT_SQ_DELETE;
    end
  end

  // Dword 0 from firmware for an admin command, else 0
  wire [31:0] final_dw0 = (out_kind_reg == `SMB_KIND_ADMIN) ? fwc_rd[31:0] : 32'd0;
  wire out_lba = out_lba_reg && info_rd[INFO_W-1];
  wire [CPL_W-1:0] out_word = {
    out_lba, final_dw0, final_status, info_rd[INFO_W-ST_W-2:0], out_tag_reg
  };
  wire [CPL_W-1:0] norm_word;
  wire [CPL_W-1:0] aer_word;
  wire [CPL_W-1:0] cpl_word;
  wire out_in_ready;
  wire out_valid;
  wire aer_in_ready;
  wire aer_valid;
  reg aer_granted_reg;
  reg cpl_held_reg;
  reg cpl_held_aer_reg;

  // Send a granted Asynchronous Event Request ahead of the normal path, but never switch
  // away from a completion already on offer
  wire aer_go = aer_valid && aer_granted_reg && !(cpl_held_reg && !cpl_held_aer_reg);
  // Hold completions back from the cycle after the stop, so no port waits for it
  wire cpl_take = cpl_ready && !stop_seen;

  smb_fifo #(
      .WIDTH(CPL_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (out_pend_reg && !out_aer_reg),
      .in_ready (out_in_ready),
      .in_data  (out_word),
      .out_valid(out_valid),
      .out_ready(cpl_take && !aer_go),
      .out_data (norm_word),
      .count    (out_count)
  );

  // Park completed Asynchronous Event Requests until the admin CQ has room. They are admin
  // commands, so their LBA flag is not kept.
  wire [CPL_W-2:0] aer_word_out;

  smb_fifo #(
      .WIDTH(CPL_W - 1),
      .DEPTH(AER_DEPTH),
      .PTR_W(3)
  ) u_aer (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (out_pend_reg && out_aer_reg),
      .in_ready (aer_in_ready),
      .in_data  (out_word[CPL_W-2:0]),
      .out_valid(aer_valid),
      .out_ready(cpl_take && aer_go),
      .out_data (aer_word_out),
      .count    (aer_count)
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cpl_held_reg     <= 1'b0;
      cpl_held_aer_reg <= 1'b0;
    end else begin
      cpl_held_reg     <= cpl_valid && !cpl_ready;
      cpl_held_aer_reg <= aer_go;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      aer_granted_reg <= 1'b0;
    end else if (aer_rsv_grant) begin
      aer_granted_reg <= 1'b1;
    end else if (cpl_take && aer_go) begin
      aer_granted_reg <= 1'b0;
    end
  end

  assign aer_rsv_valid = aer_valid && !aer_granted_reg && !stop_seen;
  assign aer_word      = {1'b0, aer_word_out};
  assign cpl_word      = aer_go ? aer_word : norm_word;

  // Hold completions during a quiesce
  assign cpl_valid     = (out_valid || aer_go) && !stop_seen;
  assign cpl_tag       = cpl_word[0+:TAG_W];
  assign cpl_sqid      = cpl_word[TAG_W+:`SMB_QID_W];
  assign cpl_cqid      = cpl_word[TAG_W+`SMB_QID_W+:`SMB_QID_W];
  assign cpl_cid       = cpl_word[TAG_W+2*`SMB_QID_W+:`SMB_CID_W];
  assign cpl_status    = cpl_word[TAG_W+2*`SMB_QID_W+`SMB_CID_W+:ST_W];
  assign cpl_dw0       = cpl_word[CPL_W-2-:32];
  assign cpl_lba       = cpl_word[CPL_W-1];
  assign busy          = out_pend_reg;

  // Room is counted at the pick
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = out_in_ready ^ aer_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
