// Staging drain to buffer DRAM

`include "smb_defs.vh"

module smb_h2d_drain (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire stop,

    input wire [`SMB_DADDR_W-1:0] data_base,

    // Command at the drain head of each stream
    input wire [`SMB_NSTREAM-1:0] head_valid,
    input wire [`SMB_NSTREAM-1:0] head_failed,
    input wire [`SMB_NSTREAM-1:0] head_closed,
    input wire [`SMB_NSTREAM*7-1:0] head_end,
    input wire [`SMB_NSTREAM*`SMB_TAG_W-1:0] head_tag,
    input wire [`SMB_NSTREAM*17-1:0] head_off,
    input wire [`SMB_NSTREAM*12-1:0] head_rem,
    input wire [`SMB_NSTREAM*6-1:0] head_lo,
    input wire [`SMB_NSTREAM*6-1:0] head_hi,
    input wire [`SMB_NSTREAM*2-1:0] head_slot,

    // Staging pointers
    input  wire [`SMB_NSTREAM*7-1:0] boundary_ptr,
    output wire [`SMB_NSTREAM*7-1:0] rd_ptr,

    // Bursts taken from a head command
    output wire       take_valid,
    output wire [2:0] take_stream,
    output wire       take_skip,
    output wire [6:0] take_beats,

    // Beats sent, bursts and skips retired
    output wire       use_valid,
    output wire [4:0] use_slot,
    output wire       ret_valid,
    output wire [4:0] ret_slot,
    output wire       ret_err,
    output wire       skip_valid,
    output wire [4:0] skip_slot,

    // Metadata blocks
    input  wire                    block_valid,
    input  wire [             4:0] block_slot,
    input  wire [`SMB_DADDR_W-1:0] block_addr,
    input  wire [ `SMB_STRB_W-1:0] block_strb,
    input  wire [ `SMB_DATA_W-1:0] block_data,
    output wire                    block_take,
    output wire                    block_pull,

    // Staging read port
    output wire                         ram_rd_en,
    output wire [`SMB_STAGE_ADDR_W-1:0] ram_rd_addr,
    input  wire [      `SMB_DATA_W-1:0] ram_rd_data,

    // Buffer DRAM writes
    output wire [  `SMB_DID_W-1:0] m_dram_awid,
    output wire [`SMB_DADDR_W-1:0] m_dram_awaddr,
    output wire [  `SMB_LEN_W-1:0] m_dram_awlen,
    output wire [             2:0] m_dram_awsize,
    output wire [             1:0] m_dram_awburst,
    output wire                    m_dram_awvalid,
    input  wire                    m_dram_awready,
    output wire [ `SMB_DATA_W-1:0] m_dram_wdata,
    output wire [ `SMB_STRB_W-1:0] m_dram_wstrb,
    output wire                    m_dram_wlast,
    output wire                    m_dram_wvalid,
    input  wire                    m_dram_wready,
    input  wire [  `SMB_DID_W-1:0] m_dram_bid,
    input  wire [             1:0] m_dram_bresp,
    input  wire                    m_dram_bvalid,

    output wire idle
);

  localparam MAX_BURST = 7'd16;
  localparam BURST_W = 2 + 3 + 2 + 7 + 13;

  reg     [             6:0] claim_ptr_reg     [0:`SMB_NSTREAM-1];
  reg     [             6:0] rd_ptr_reg        [0:`SMB_NSTREAM-1];

  reg                        aw_valid_reg;
  reg     [  `SMB_DID_W-1:0] aw_id_reg;
  reg     [`SMB_DADDR_W-1:0] aw_addr_reg;
  reg     [  `SMB_LEN_W-1:0] aw_len_reg;
  reg     [             2:0] aw_credit_reg;

  reg     [             6:0] wbeat_reg;
  reg                        started_reg;
  reg                        inflight_reg;
  reg                        inflight_last_reg;
  reg                        inflight_meta_reg;
  reg     [ `SMB_DATA_W-1:0] meta_data_reg;
  reg     [ `SMB_STRB_W-1:0] meta_strb_reg;
  reg     [ `SMB_STRB_W-1:0] inflight_strb_reg;

  // Burst candidates per stream
  reg     [`SMB_NSTREAM-1:0] data_req;
  reg     [`SMB_NSTREAM-1:0] skip_req;
  reg     [             6:0] offer_beats       [0:`SMB_NSTREAM-1];
  reg     [             6:0] offer_skip        [0:`SMB_NSTREAM-1];
  reg     [             6:0] avail;
  reg     [             6:0] to_page;
  reg     [             5:0] low_addr;
  reg     [             6:0] beats;
  reg     [  `SMB_TAG_W-1:0] offer_tag         [0:`SMB_NSTREAM-1];
  reg     [            16:0] offer_off         [0:`SMB_NSTREAM-1];
  reg     [            11:0] offer_rem         [0:`SMB_NSTREAM-1];
  reg     [            11:0] offer_lanes       [0:`SMB_NSTREAM-1];
  integer                    s;

  always @(*) begin
    for (s = 0; s < `SMB_NSTREAM; s = s + 1) begin
      avail = boundary_ptr[s*7+:7] - claim_ptr_reg[s];
      low_addr = data_base[11:6] + head_off[s*17+6+:6];
      to_page = 7'd64 - {1'b0, low_addr};
      beats = avail;
      if (head_rem[s*12+:12] < {5'd0, beats}) begin
        beats = head_rem[s*12+:7];
      end
      if (to_page < beats) begin
        beats = to_page;
      end
      if (MAX_BURST < beats) begin
        beats = MAX_BURST;
      end
      offer_beats[s] = beats;
      offer_tag[s] = head_tag[s*`SMB_TAG_W+:`SMB_TAG_W];
      offer_off[s] = head_off[s*17+:17];
      offer_rem[s] = head_rem[s*12+:12];
      offer_lanes[s] = {head_lo[s*6+:6], head_hi[s*6+:6]};
      offer_skip[s] = head_end[s*7+:7] - claim_ptr_reg[s];
      data_req[s] = head_valid[s] && !head_failed[s] && (beats != 7'd0);
      skip_req[s] = head_valid[s] && head_failed[s] && head_closed[s];
    end
  end

  // Pick one stream per cycle
  wire burst_in_ready;
  wire [2:0] burst_count;
  wire wdata_in_ready;
  wire burst_pop;
  wire burst_out_valid;
  wire [BURST_W-1:0] burst_out_data;
  wire [4:0] resp_count;
  wire resp_in_ready;
  wire aw_free = !aw_valid_reg || m_dram_awready;
  wire meta_resp_in_ready;
  wire data_ok = aw_free && resp_in_ready && burst_in_ready;
  wire meta_ok = block_valid && aw_free && meta_resp_in_ready && burst_in_ready;
  wire meta_go = meta_ok && !stop;

  // Gather the requests of a running drain, and of a stopped one, which only skips
  wire [`SMB_NSTREAM-1:0] stop_req = burst_in_ready ? skip_req : 8'd0;
  wire [`SMB_NSTREAM-1:0] run_req = meta_ok ? 8'd0 : ((data_ok ? data_req : 8'd0) | stop_req);

  // Grant round robin after the last grant
  function [`SMB_NSTREAM-1:0] rr_grant;
    input [`SMB_NSTREAM-1:0] req;
    input [`SMB_NSTREAM-1:0] last;
    reg [`SMB_NSTREAM-1:0] above;
    begin
      above = req & ~((last - 1'b1) | last);
      rr_grant = (|above) ? (above & (~above + 1'b1)) : (req & (~req + 1'b1));
    end
  endfunction

  // Encode a one-hot grant
  function [2:0] grant_index;
    input [`SMB_NSTREAM-1:0] grant;
    integer i;
    begin
      grant_index = 3'd0;
      for (i = 0; i < `SMB_NSTREAM; i = i + 1) begin
        if (grant[i]) begin
          grant_index = grant_index | i[2:0];
        end
      end
    end
  endfunction

  // Pick both request sets side by side and let the stop choose a result afterwards,
  // so that the stop input does not run through the pick on its way to the slot flags.
  reg  [`SMB_NSTREAM-1:0] pick_last_reg;
  wire [`SMB_NSTREAM-1:0] run_grant = rr_grant(run_req, pick_last_reg);
  wire [`SMB_NSTREAM-1:0] stop_grant = rr_grant(stop_req, pick_last_reg);
  wire [             2:0] run_idx = grant_index(run_grant);
  wire [             2:0] stop_idx = grant_index(stop_grant);
  wire                    run_skip = skip_req[run_idx];
  wire                    stop_skip = skip_req[stop_idx];
  wire [             6:0] run_beats = run_skip ? offer_skip[run_idx] : offer_beats[run_idx];
  wire [             6:0] stop_beats = stop_skip ? offer_skip[stop_idx] : offer_beats[stop_idx];

  wire                    pick_valid = stop ? (|stop_req) : (|run_req);
  wire [`SMB_NSTREAM-1:0] pick_grant = stop ? stop_grant : run_grant;
  wire [             2:0] pick_idx = stop ? stop_idx : run_idx;
  wire                    pick_skip = stop ? stop_skip : run_skip;
  wire [             6:0] pick_beats = stop ? stop_beats : run_beats;

  // Keep the last grant
  always @(posedge clk) begin
    if (!rst_n) begin
      pick_last_reg <= {{(`SMB_NSTREAM - 1) {1'b0}}, 1'b1};
    end else if (pick_valid) begin
      pick_last_reg <= pick_grant;
    end
  end

  wire [4:0] pick_slot = {pick_idx, head_slot[pick_idx*2+:2]};
  wire [12:0] pick_lanes = {
    {5'd0, offer_beats[pick_idx]} == offer_rem[pick_idx], offer_lanes[pick_idx]
  };
  wire [`SMB_DADDR_W-1:0] pick_addr = data_base +
      {{(`SMB_DADDR_W - `SMB_TAG_W - 17) {1'b0}}, offer_tag[pick_idx], offer_off[pick_idx]};
  wire take_data = pick_valid && !pick_skip;

  assign take_valid  = pick_valid;
  assign take_stream = pick_idx;
  assign take_skip   = pick_skip;
  assign take_beats  = pick_beats;

  // Bursts in W order, skips in line with them
  smb_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_bursts (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(pick_valid || meta_go),
      .in_ready(burst_in_ready),
      .in_data  (meta_go ? {2'b01, block_slot, 7'd1, 13'h003f} :
                 {pick_skip, 1'b0, pick_idx, head_slot[pick_idx*2+:2], pick_beats, pick_lanes}),
      .out_valid(burst_out_valid),
      .out_ready(burst_pop),
      .out_data(burst_out_data),
      .count(burst_count)
  );

  // Slots waiting for a write response, in AW order
  // Take a response on its valid alone, because its ready is rst_n, driven at the
  // top. In reset the synchronous reset overrides the take.
  wire       resp_out_valid;
  wire [4:0] resp_out_data;
  wire       b_take = m_dram_bvalid && (m_dram_bid == `SMB_DID_WRITE);
  wire       bm_take = m_dram_bvalid && (m_dram_bid == `SMB_DID_META_WRITE);
  wire       meta_resp_out_valid;
  wire [4:0] meta_resp_out_data;
  wire [2:0] meta_resp_count;

  smb_fifo #(
      .WIDTH(5),
      .DEPTH(16),
      .PTR_W(4)
  ) u_resp (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (take_data),
      .in_ready (resp_in_ready),
      .in_data  (pick_slot),
      .out_valid(resp_out_valid),
      .out_ready(b_take),
      .out_data (resp_out_data),
      .count    (resp_count)
  );

  smb_fifo #(
      .WIDTH(5),
      .DEPTH(4),
      .PTR_W(2)
  ) u_meta_resp (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (meta_go),
      .in_ready (meta_resp_in_ready),
      .in_data  (block_slot),
      .out_valid(meta_resp_out_valid),
      .out_ready(bm_take),
      .out_data (meta_resp_out_data),
      .count    (meta_resp_count)
  );

  assign block_take = meta_go;
  assign ret_valid = (b_take && resp_out_valid) || (bm_take && meta_resp_out_valid);
  assign ret_slot = bm_take ? meta_resp_out_data : resp_out_data;
  assign ret_err = m_dram_bresp[1];

  // AW register
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      aw_valid_reg <= 1'b0;
      aw_id_reg    <= `SMB_DID_WRITE;
      aw_addr_reg  <= {`SMB_DADDR_W{1'b0}};
      aw_len_reg   <= {`SMB_LEN_W{1'b0}};
    end else if (aw_free) begin
      aw_valid_reg <= take_data || meta_go;
      if (meta_go) begin
        aw_id_reg   <= `SMB_DID_META_WRITE;
        aw_addr_reg <= block_addr;
        aw_len_reg  <= {`SMB_LEN_W{1'b0}};
      end else if (take_data) begin
        aw_id_reg   <= `SMB_DID_WRITE;
        aw_addr_reg <= pick_addr;
        aw_len_reg  <= {1'b0, pick_beats - 7'd1};
      end
    end
  end

  assign m_dram_awid    = aw_id_reg;
  assign m_dram_awaddr  = aw_addr_reg;
  assign m_dram_awlen   = aw_len_reg;
  assign m_dram_awsize  = 3'd6;
  assign m_dram_awburst = 2'b01;
  assign m_dram_awvalid = aw_valid_reg;

  // W engine
  wire       burst_skip = burst_out_data[BURST_W-1];
  wire       burst_meta = burst_out_data[BURST_W-2];
  wire [2:0] burst_stream = burst_out_data[BURST_W-3-:3];
  wire [1:0] burst_slot = burst_out_data[21:20];
  wire [6:0] burst_beats = burst_out_data[19:13];
  wire       burst_end = burst_out_data[12];
  wire [5:0] burst_lo = burst_out_data[11:6];
  wire [5:0] burst_hi = burst_out_data[5:0];
  wire [2:0] wdata_count;
  wire       wdata_room = ({1'b0, wdata_count} + {3'd0, inflight_reg}) <= 4'd2;
  wire       aw_seen = started_reg || (aw_credit_reg != 3'd0);
  wire       burst_read = burst_out_valid && !burst_skip && aw_seen && wdata_room;
  wire       burst_read_last = (wbeat_reg == burst_beats - 7'd1);
  wire       burst_skip_now = burst_out_valid && burst_skip;
  assign burst_pop = burst_skip_now || (burst_read && burst_read_last);
  wire aw_hs = m_dram_awvalid && m_dram_awready;
  wire credit_take = burst_read && !started_reg;

  assign ram_rd_en   = burst_read && !burst_meta;
  assign block_pull  = burst_read && burst_meta;
  assign ram_rd_addr = {burst_stream, rd_ptr_reg[burst_stream][5:0]};
  assign use_valid   = burst_read;
  assign use_slot    = {burst_stream, burst_slot};
  assign skip_valid  = burst_skip_now;
  assign skip_slot   = {burst_stream, burst_slot};

  integer j;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (j = 0; j < `SMB_NSTREAM; j = j + 1) begin
        claim_ptr_reg[j] <= 7'd0;
        rd_ptr_reg[j] <= 7'd0;
      end
      aw_credit_reg     <= 3'd0;
      wbeat_reg         <= 7'd0;
      started_reg       <= 1'b0;
      inflight_reg      <= 1'b0;
      inflight_last_reg <= 1'b0;
      inflight_meta_reg <= 1'b0;
    end else begin
      // Claim entries at burst build
      if (pick_valid) begin
        claim_ptr_reg[pick_idx] <= claim_ptr_reg[pick_idx] + pick_beats;
      end

      aw_credit_reg <= aw_credit_reg + {2'd0, aw_hs} - {2'd0, credit_take};

      // Read staging one beat at a time, or skip in one step
      if (burst_read && !burst_meta) begin
        rd_ptr_reg[burst_stream] <= rd_ptr_reg[burst_stream] + 7'd1;
      end
      if (burst_read) begin
        started_reg <= !burst_read_last;
        wbeat_reg   <= burst_read_last ? 7'd0 : wbeat_reg + 7'd1;
      end
      if (burst_skip_now) begin
        rd_ptr_reg[burst_stream] <= rd_ptr_reg[burst_stream] + burst_beats;
      end
      inflight_reg      <= burst_read;
      inflight_last_reg <= burst_read && burst_read_last;
      inflight_meta_reg <= burst_read && burst_meta;
    end
  end

  // Strobes of a move that starts or ends inside a block
  wire [5:0] strb_lo = (wbeat_reg == 7'd0) ? burst_lo : 6'd0;
  wire [5:0] strb_hi = (burst_read_last && burst_end) ? burst_hi : 6'd63;
  reg [`SMB_STRB_W-1:0] strb_next;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < `SMB_STRB_W; lane = lane + 1) begin
      strb_next[lane] = (lane[5:0] >= strb_lo) && (lane[5:0] <= strb_hi);
    end
  end

  always @(posedge clk) begin
    if (burst_read) begin
      inflight_strb_reg <= strb_next;
    end
  end

  // Hold the block across the staging read latency
  always @(posedge clk) begin
    if (block_pull) begin
      meta_data_reg <= block_data;
      meta_strb_reg <= block_strb;
    end
  end

  // W buffer behind the one-cycle staging read
  localparam WDATA_W = `SMB_DATA_W + `SMB_STRB_W + 1;
  wire               wdata_out_valid;
  wire [WDATA_W-1:0] wdata_out_data;

  smb_fifo #(
      .WIDTH(WDATA_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_wdata (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(inflight_reg),
      .in_ready(wdata_in_ready),
      .in_data  (inflight_meta_reg ? {1'b1, meta_strb_reg, meta_data_reg} :
                 {inflight_last_reg, inflight_strb_reg, ram_rd_data}),
      .out_valid(wdata_out_valid),
      .out_ready(m_dram_wready),
      .out_data(wdata_out_data),
      .count(wdata_count)
  );

  assign m_dram_wvalid = wdata_out_valid;
  assign m_dram_wdata  = wdata_out_data[`SMB_DATA_W-1:0];
  assign m_dram_wstrb  = wdata_out_data[`SMB_DATA_W+:`SMB_STRB_W];
  assign m_dram_wlast  = wdata_out_data[WDATA_W-1];

  genvar g;
  generate
    for (g = 0; g < `SMB_NSTREAM; g = g + 1) begin : g_rd
      assign rd_ptr[g*7+:7] = rd_ptr_reg[g];
    end
  endgenerate

  assign idle = !aw_valid_reg && !burst_out_valid && !wdata_out_valid && !inflight_reg &&
      (resp_count == 5'd0) && (meta_resp_count == 3'd0);

  // Tie off unused signals
  wire unused_ok = &{1'b0, burst_count, wdata_in_ready, m_dram_bresp[0], data_base[5:0]};

endmodule
