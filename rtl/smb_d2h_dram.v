// Device-to-host DRAM read requests

`include "smb_defs.vh"

module smb_d2h_dram #(
    parameter BEAT_W = 12
) (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // New command in a context
    input wire                    load_valid,
    input wire [  `SMB_CTX_W-1:0] load_ctx,
    input wire [      BEAT_W-1:0] load_start_beat,
    input wire [      BEAT_W-1:0] load_end_beat,
    input wire [`SMB_DADDR_W-1:0] load_data_addr,
    input wire [`SMB_DADDR_W-1:0] load_meta_addr,
    input wire [             5:0] load_meta_last,

    // Context state
    input  wire [       `SMB_NCTX-1:0] busy,
    input  wire [       `SMB_NCTX-1:0] stop,
    input  wire [       `SMB_NCTX-1:0] meta_needed,
    input  wire [     `SMB_NCTX*7-1:0] meta_rx,
    input  wire [`SMB_NCTX*BEAT_W-1:0] rel_beat,
    output wire [`SMB_NCTX*BEAT_W-1:0] req_beat,
    output wire [       `SMB_NCTX-1:0] meta_issued,
    output wire [       `SMB_NCTX-1:0] meta_done,
    output wire [       `SMB_NCTX-1:0] ar_pending,

    // Buffer DRAM read address
    output wire [  `SMB_DID_W-1:0] m_dram_arid,
    output wire [`SMB_DADDR_W-1:0] m_dram_araddr,
    output wire [  `SMB_LEN_W-1:0] m_dram_arlen,
    output wire [             2:0] m_dram_arsize,
    output wire [             1:0] m_dram_arburst,
    output wire                    m_dram_arvalid,
    input  wire                    m_dram_arready
);

  localparam NCTX = `SMB_NCTX;
  localparam RING_BEATS = 128;
  localparam AXI_SIZE_64 = 3'd6;
  localparam AXI_BURST_INCR = 2'b01;

  integer i;
  genvar g;

  reg [NCTX-1:0] meta_issued_reg;
  reg [BEAT_W-1:0] end_beat_reg[0:NCTX-1];
  reg [BEAT_W-1:0] req_beat_reg[0:NCTX-1];
  reg [`SMB_DADDR_W-1:0] next_addr_reg[0:NCTX-1];
  reg [`SMB_DADDR_W-1:0] meta_addr_reg[0:NCTX-1];
  reg [5:0] meta_last_reg[0:NCTX-1];

  reg dar_valid_reg;
  reg [`SMB_DID_W-1:0] dar_id_reg;
  reg [`SMB_DADDR_W-1:0] dar_addr_reg;
  reg [`SMB_LEN_W-1:0] dar_len_reg;

  wire [NCTX-1:0] meta_cand;
  wire [NCTX-1:0] data_cand;
  wire [6:0] data_len[0:NCTX-1];

  // Read the slot in command order, ahead of the pages, as far as the ring has room. The beat
  // shared by two pages stays in the ring until the second page has read it.
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_cand
      wire [BEAT_W-1:0] remain = end_beat_reg[g] - req_beat_reg[g];
      wire [BEAT_W-1:0] used = req_beat_reg[g] - rel_beat[g*BEAT_W+:BEAT_W];
      wire [6:0] to_boundary = 7'd64 - {1'b0, next_addr_reg[g][11:6]};
      assign data_len[g] = (remain < {5'd0, to_boundary}) ? remain[6:0] : to_boundary;
      assign meta_done[g] = !meta_needed[g] || (meta_rx[g*7+:7] == {1'b0, meta_last_reg[g]} + 7'd1);
      assign meta_cand[g] = busy[g] && !stop[g] && meta_needed[g] && !meta_issued_reg[g];
      assign data_cand[g] = busy[g] && !stop[g] && meta_done[g] &&
          (remain != {BEAT_W{1'b0}}) && ({5'd0, data_len[g]} <= (RING_BEATS[BEAT_W-1:0] - used));
      assign req_beat[g*BEAT_W+:BEAT_W] = req_beat_reg[g];
      assign ar_pending[g] = dar_valid_reg && (dar_id_reg[`SMB_CTX_W-1:0] == g);
    end
  endgenerate

  assign meta_issued = meta_issued_reg;

  // Pick a context round robin
  wire dar_open = rst_n && !qsc_stop && !qsc_clear && !dar_valid_reg;
  wire dar_pick_valid;
  wire [NCTX-1:0] dar_pick;
  wire [`SMB_CTX_W-1:0] dar_pick_idx;
  wire dar_take = dar_open && dar_pick_valid;
  wire dar_meta = meta_cand[dar_pick_idx];

  smb_rr_pick #(
      .N    (NCTX),
      .IDX_W(`SMB_CTX_W)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (meta_cand | data_cand),
      .advance    (dar_take),
      .grant_valid(dar_pick_valid),
      .grant      (dar_pick),
      .grant_idx  (dar_pick_idx)
  );

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      dar_valid_reg <= 1'b0;
    end else if (dar_take) begin
      dar_valid_reg <= 1'b1;
    end else if (m_dram_arready) begin
      dar_valid_reg <= 1'b0;
    end
  end

  // Read the whole metadata in one burst
  // The slot is 4 KiB aligned and holds at most 64 beats, so the burst stays within one
  // 4 KiB block. Data reads stop at every 4 KiB boundary.
  always @(posedge clk) begin
    if (dar_take) begin
      if (dar_meta) begin
        dar_id_reg   <= `SMB_DID_META_READ0 + {2'b00, dar_pick_idx};
        dar_addr_reg <= meta_addr_reg[dar_pick_idx];
        dar_len_reg  <= {2'b00, meta_last_reg[dar_pick_idx]};
      end else begin
        dar_id_reg   <= `SMB_DID_READ0 + {2'b00, dar_pick_idx};
        dar_addr_reg <= next_addr_reg[dar_pick_idx];
        dar_len_reg  <= {1'b0, data_len[dar_pick_idx]} - 8'd1;
      end
    end
  end

  // Track the read position of each context
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      meta_issued_reg <= {NCTX{1'b0}};
      for (i = 0; i < NCTX; i = i + 1) begin
        req_beat_reg[i] <= {BEAT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NCTX; i = i + 1) begin
        if (load_valid && (load_ctx == i[`SMB_CTX_W-1:0])) begin
          meta_issued_reg[i] <= 1'b0;
          req_beat_reg[i] <= load_start_beat;
        end else if (dar_take && (dar_pick_idx == i[`SMB_CTX_W-1:0])) begin
          if (dar_meta) begin
            meta_issued_reg[i] <= 1'b1;
          end else begin
            req_beat_reg[i] <= req_beat_reg[i] + {{(BEAT_W - 7) {1'b0}}, data_len[i]};
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NCTX; i = i + 1) begin
      if (load_valid && (load_ctx == i[`SMB_CTX_W-1:0])) begin
        end_beat_reg[i]  <= load_end_beat;
        next_addr_reg[i] <= load_data_addr;
        meta_addr_reg[i] <= load_meta_addr;
        meta_last_reg[i] <= load_meta_last;
      end else if (dar_take && !dar_meta && (dar_pick_idx == i[`SMB_CTX_W-1:0])) begin
        next_addr_reg[i] <= next_addr_reg[i] + {{(`SMB_DADDR_W - 13) {1'b0}}, data_len[i], 6'd0};
      end
    end
  end

  assign m_dram_arvalid = dar_valid_reg;
  assign m_dram_arid = dar_id_reg;
  assign m_dram_araddr = dar_addr_reg;
  assign m_dram_arlen = dar_len_reg;
  assign m_dram_arsize = AXI_SIZE_64;
  assign m_dram_arburst = AXI_BURST_INCR;

  /* verilator lint_off UNUSEDSIGNAL */
  // The one-hot grant is not needed
  wire unused_pick = &{1'b0, dar_pick};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
