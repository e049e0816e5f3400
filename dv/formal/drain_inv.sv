// Staging drain invariants

`include "smb_defs.vh"
`include "formal_inv.svh"

module drain_inv #(
    parameter int NA = 2
) (
    input logic clk,
    input logic rst_n
);

  localparam BURST_W = 27;
  localparam WDATA_W = `SMB_DATA_W + `SMB_STRB_W + 1;

  logic check;

`ifdef FORMAL
  assign check = drain_harness.init_done && rst_n;
`else
  assign check = rst_n;
`endif

  // Burst queue, W engine and W buffer of the drain
  wire [        1:0] burst_rd = drain_harness.u_drain.u_bursts.rd_ptr_reg;
  wire [        2:0] burst_count = drain_harness.u_drain.u_bursts.count_reg;
  wire [        1:0] burst_wr = drain_harness.u_drain.u_bursts.wr_ptr_reg;
  wire [        6:0] wbeat = drain_harness.u_drain.wbeat_reg;
  wire               inflight = drain_harness.u_drain.inflight_reg;
  wire [        1:0] wdata_rd = drain_harness.u_drain.u_wdata.rd_ptr_reg;
  wire [        1:0] wdata_wr = drain_harness.u_drain.u_wdata.wr_ptr_reg;
  wire [        2:0] wdata_count = drain_harness.u_drain.u_wdata.count_reg;

  // Tracked word of the harness
  wire [        2:0] read_count = drain_harness.read_count;
  wire [        2:0] write_count = drain_harness.write_count;
  wire [        2:0] track_index = drain_harness.track_index;
  wire               track_armed = drain_harness.track_armed;
  wire [        7:0] track_word = drain_harness.track_word;
  wire               read_pending = drain_harness.read_pending;

  // Bursts queued for each stream, walked from its read pointer: each skip ends at the
  // harness target for it, and the last burst ends at the claim pointer
  logic [NA-1:0] walk_ok;
  logic          bursts_ok;

  always_comb begin
    bursts_ok = 1'b1;
    for (int i = 0; i < 4; i++) begin
      logic [BURST_W-1:0] burst;
      burst = drain_harness.u_drain.u_bursts.mem_reg[2'(burst_rd+2'(i))];
      if (3'(i) < burst_count) begin
        bursts_ok = bursts_ok && !burst[25] && (burst[24:22] < 3'(NA)) &&
            (burst[26] || (burst[19:13] != 7'd0));
        if (i == 0) begin
          bursts_ok = bursts_ok && (burst[26] ? (wbeat == 7'd0) : (wbeat < burst[19:13]));
        end
      end
    end
    if (burst_count == 3'd0) begin
      bursts_ok = bursts_ok && (wbeat == 7'd0);
    end

    for (int s = 0; s < NA; s++) begin
      logic [8:0] at;
      logic [1:0] skips;
      at = {2'd0, drain_harness.rd_ptr[s]};
      skips = 2'd0;
      walk_ok[s] = 1'b1;
      for (int i = 0; i < 4; i++) begin
        logic [BURST_W-1:0] burst;
        burst = drain_harness.u_drain.u_bursts.mem_reg[2'(burst_rd+2'(i))];
        if ((3'(i) < burst_count) && (burst[24:22] == 3'(s))) begin
          if (burst[26]) begin
            at = at + {2'd0, burst[19:13]};
            walk_ok[s] = walk_ok[s] && (skips != 2'd2) &&
                (at[6:0] == ((skips == 2'd0) ? drain_harness.skip_first[s] : drain_harness.skip_second[s]));
            skips = skips + 2'd1;
          end else begin
            at = at + {2'd0, burst[19:13]} - ((i == 0) ? {2'd0, wbeat} : 9'd0);
          end
        end
      end
      walk_ok[s] = walk_ok[s] && (skips == drain_harness.skip_count[s]) &&
          (at[6:0] == drain_harness.drh[s]) && ((at - {2'd0, drain_harness.rd_ptr[s]}) <= 9'd64);
    end
  end

  `FORMAL_INV(i_bursts, (burst_count <= 3'd4) && (burst_wr == burst_rd + 2'(burst_count)) && bursts_ok)
  `FORMAL_INV(i_walk, &walk_ok)

  // Claims, boundary and the end of a closed command in order from the read pointer
  for (genvar s = 0; s < NA; s++) begin : g_stream
    wire [6:0] rd = drain_harness.rd_ptr[s];
    wire [6:0] claim_dist = drain_harness.drh[s] - rd;
    wire [6:0] commit_dist = drain_harness.bnd[s] - rd;
    wire [6:0] end_dist = drain_harness.hend[s] - rd;
    wire [6:0] ahead = drain_harness.bnd[s] - drain_harness.drh[s];
    wire       open = drain_harness.hv[s];
    wire       closed = open && drain_harness.hclosed[s];
    wire       failed = drain_harness.hfail[s];

    `FORMAL_INV(i_claim, drain_harness.drh[s] == drain_harness.u_drain.claim_ptr_reg[s])
    `FORMAL_INV(i_commit_room, (claim_dist <= commit_dist) && (commit_dist <= 7'd64))
    `FORMAL_INV(i_closed_end, !closed || ((claim_dist <= end_dist) && (end_dist <= commit_dist)))
    `FORMAL_INV(i_closed_data, !closed || failed || (drain_harness.hend[s] == drain_harness.head_data[s]))
    `FORMAL_INV(i_open_data, !open || closed || failed || (ahead <= drain_harness.hrem[s]))
    `FORMAL_INV(i_skip_room, !open || (drain_harness.skip_count[s] <= 2'd1))
    `FORMAL_INV(i_open_rem, !open || (drain_harness.hrem[s] <= 7'd64))
  end

  // Words read and not yet written wait in the read register or the W buffer, and the
  // tracked word is at its place
  wire [2:0] unwritten = read_count - write_count;
  wire [2:0] track_place = track_index - write_count;
  wire [WDATA_W-1:0] track_entry = drain_harness.u_drain.u_wdata.mem_reg[2'(wdata_rd+track_place[1:0])];

  `FORMAL_INV(i_wdata, (wdata_count <= 3'd4) && (wdata_wr == wdata_rd + 2'(wdata_count)))
  `FORMAL_INV(i_unwritten, (unwritten == wdata_count + {2'd0, inflight}) && (unwritten <= 3'd3))
  `FORMAL_INV(i_pending, !read_pending || (inflight && !track_armed && (track_index == read_count - 3'd1)))
  `FORMAL_INV(i_armed, !track_armed || ((track_place < wdata_count) && (track_entry[7:0] == track_word)))

endmodule

bind drain_harness drain_inv u_inv (
    .clk  (clk),
    .rst_n(rst_n)
);
