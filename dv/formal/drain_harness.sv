// Staging drain harness

`include "smb_defs.vh"

module drain_harness (
    input logic       clk,
    input logic       rst_n,
    input logic       clear_req,
    input logic       stop,
    input logic [1:0] cmd_start,
    input logic [6:0] cmd_len0,
    input logic [6:0] cmd_len1,
    input logic [5:0] cmd_off0,
    input logic [5:0] cmd_off1,
    input logic [1:0] cmd_fail,
    input logic [1:0] cmd_close,
    input logic [5:0] lane_lo,
    input logic [5:0] lane_hi,
    input logic [6:0] bnd_step0,
    input logic [6:0] bnd_step1,
    input logic       awready,
    input logic       wready,
    input logic       b_req,
    input logic       b_error,
    input logic [2:0] track_index
);

  localparam NS = `SMB_NSTREAM;
  localparam NA = 2;

  // Command at the drain head of each modeled stream
  logic [  NA-1:0] hv;
  logic [  NA-1:0] hfail;
  logic [  NA-1:0] hclosed;
  logic [     6:0] hend     [0:NA-1];
  logic [     6:0] hrem     [0:NA-1];
  logic [     5:0] hoff     [0:NA-1];
  logic [     6:0] bnd      [0:NA-1];
  logic [     6:0] drh      [0:NA-1];

  // Skips claimed and not yet applied, oldest first
  logic [     1:0] skip_count[0:NA-1];
  logic [     6:0] skip_first[0:NA-1];
  logic [     6:0] skip_second[0:NA-1];

  logic [NS*7-1:0] bnd_bus;
  logic [NS*7-1:0] rd_bus;
  logic [  NS-1:0] head_valid;
  logic [  NS-1:0] head_failed;
  logic [  NS-1:0] head_closed;
  logic [NS*7-1:0] head_end;
  logic [NS*17-1:0] head_off;
  logic [NS*12-1:0] head_rem;

  always_comb begin
    bnd_bus     = '0;
    head_valid  = '0;
    head_failed = '0;
    head_closed = '0;
    head_end    = '0;
    head_off    = '0;
    head_rem    = '0;
    for (int s = 0; s < NA; s++) begin
      bnd_bus[s*7+:7]    = bnd[s];
      head_valid[s]      = hv[s];
      head_failed[s]     = hfail[s];
      head_closed[s]     = hclosed[s];
      head_end[s*7+:7]   = hend[s];
      head_off[s*17+:17] = {5'd0, hoff[s], 6'd0};
      head_rem[s*12+:12] = {5'd0, hrem[s]};
    end
  end

  logic                         take_valid;
  logic [                  2:0] take_stream;
  logic                         take_skip;
  logic [                  6:0] take_beats;
  logic                         skip_valid;
  logic [                  4:0] skip_slot;
  logic                         ram_rd_en;
  logic [`SMB_STAGE_ADDR_W-1:0] ram_rd_addr;
  logic [      `SMB_DATA_W-1:0] ram_rd_data;
  logic                         awvalid;
  logic [       `SMB_LEN_W-1:0] awlen;
  logic [      `SMB_DATA_W-1:0] wdata;
  logic                         wvalid;
  logic                         bvalid;
  logic                         idle;
  logic [                  4:0] aw_out;

  wire clear = clear_req && stop && idle;

  smb_h2d_drain u_drain (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .stop          (stop),
      .data_base     ('0),
      .head_valid    (head_valid),
      .head_failed   (head_failed),
      .head_closed   (head_closed),
      .head_end      (head_end),
      .head_tag      ('0),
      .head_off      (head_off),
      .head_rem      (head_rem),
      .head_lo       ({NS{lane_lo}}),
      .head_hi       ({NS{lane_hi}}),
      .head_slot     ('0),
      .boundary_ptr  (bnd_bus),
      .rd_ptr        (rd_bus),
      .take_valid    (take_valid),
      .take_stream   (take_stream),
      .take_skip     (take_skip),
      .take_beats    (take_beats),
      .use_valid     (),
      .use_slot      (),
      .ret_valid     (),
      .ret_slot      (),
      .ret_err       (),
      .skip_valid    (skip_valid),
      .skip_slot     (skip_slot),
      .block_valid   (1'b0),
      .block_slot    ('0),
      .block_addr    ('0),
      .block_strb    ('0),
      .block_data    ('0),
      .block_take    (),
      .block_pull    (),
      .ram_rd_en     (ram_rd_en),
      .ram_rd_addr   (ram_rd_addr),
      .ram_rd_data   (ram_rd_data),
      .m_dram_awid   (),
      .m_dram_awaddr (),
      .m_dram_awlen  (awlen),
      .m_dram_awsize (),
      .m_dram_awburst(),
      .m_dram_awvalid(awvalid),
      .m_dram_awready(awready),
      .m_dram_wdata  (wdata),
      .m_dram_wstrb  (),
      .m_dram_wlast  (),
      .m_dram_wvalid (wvalid),
      .m_dram_wready (wready),
      .m_dram_bid    (`SMB_DID_WRITE),
      .m_dram_bresp  ({b_error, 1'b0}),
      .m_dram_bvalid (bvalid),
      .idle          (idle)
  );

  // Write responses only for bursts that were sent
  assign bvalid = b_req && (aw_out != 5'd0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      aw_out <= 5'd0;
    end else begin
      aw_out <= aw_out + 5'(awvalid && awready) - 5'(bvalid);
    end
  end

  // Staging words carry their stream and pointer
  logic [7:0] word_reg;
  logic [6:0] rd_ptr[0:NA-1];
  wire        read_stream = ram_rd_addr[6];
  wire        read_other = (ram_rd_addr[8:7] != 2'd0);

  always_comb begin
    for (int s = 0; s < NA; s++) begin
      rd_ptr[s] = rd_bus[s*7+:7];
    end
  end

  always_ff @(posedge clk) begin
    if (ram_rd_en) begin
      word_reg <= {read_stream, rd_ptr[read_stream]};
    end
  end

  assign ram_rd_data = {{(`SMB_DATA_W - 8) {1'b0}}, word_reg};

  // Model the stream side and the command bookkeeping
  wire [6:0] bnd_step[0:NA-1];
  wire [6:0] cmd_len[0:NA-1];
  wire [5:0] cmd_off[0:NA-1];

  assign bnd_step[0] = bnd_step0;
  assign bnd_step[1] = bnd_step1;
  assign cmd_len[0]  = cmd_len0;
  assign cmd_len[1]  = cmd_len1;
  assign cmd_off[0]  = cmd_off0;
  assign cmd_off[1]  = cmd_off1;

  logic [NA-1:0] take_here;
  logic [NA-1:0] skip_here;
  logic [NA-1:0] read_here;
  logic [NA-1:0] opening;
  logic [   6:0] bnd_room [0:NA-1];
  logic [   6:0] bnd_next [0:NA-1];
  logic [   6:0] head_data[0:NA-1];

  always_comb begin
    for (int s = 0; s < NA; s++) begin
      take_here[s] = take_valid && (take_stream == 3'(s));
      skip_here[s] = skip_valid && (skip_slot[4:2] == 3'(s));
      read_here[s] = ram_rd_en && !read_other && (read_stream == 1'(s));
      head_data[s] = drh[s] + hrem[s];
      opening[s] = !hv[s] && cmd_start[s] && (skip_count[s] != 2'd2) && (cmd_len[s] != 7'd0) &&
          (cmd_len[s] <= 7'd64) && ((bnd[s] - drh[s]) <= cmd_len[s]);
      // A stream commits at most a segment ahead of the drain, and within its open command
      bnd_room[s] = 7'd64 - (bnd[s] - rd_ptr[s]);
      if (hv[s] && !hclosed[s] && (hfail[s] || ((head_data[s] - bnd[s]) < bnd_room[s]))) begin
        bnd_room[s] = hfail[s] ? 7'd0 : (head_data[s] - bnd[s]);
      end
      if (opening[s]) begin
        bnd_room[s] = 7'd0;
      end
      bnd_next[s] = bnd[s] + ((bnd_step[s] <= bnd_room[s]) ? bnd_step[s] : 7'd0);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NA; s++) begin
      if (!rst_n || clear) begin
        hv[s]          <= 1'b0;
        hfail[s]       <= 1'b0;
        hclosed[s]     <= 1'b0;
        hend[s]        <= 7'd0;
        hrem[s]        <= 7'd0;
        hoff[s]        <= 6'd0;
        bnd[s]         <= 7'd0;
        drh[s]         <= 7'd0;
        skip_count[s]  <= 2'd0;
        skip_first[s]  <= 7'd0;
        skip_second[s] <= 7'd0;
      end else begin
        bnd[s] <= bnd_next[s];

        // Open the next command, which may already have committed data
        if (opening[s]) begin
          hv[s]      <= 1'b1;
          hfail[s]   <= 1'b0;
          hclosed[s] <= 1'b0;
          hrem[s]    <= cmd_len[s];
          hoff[s]    <= cmd_off[s];
        end

        // Close once every beat has committed or the command has failed
        if (hv[s] && !hclosed[s] && cmd_close[s] && (hfail[s] || (bnd[s] == head_data[s]))) begin
          hclosed[s] <= 1'b1;
          hend[s]    <= bnd[s];
        end

        // Fail at any time, also after the close
        if (hv[s] && cmd_fail[s]) begin
          hfail[s] <= 1'b1;
        end

        // Follow the claims of the drain
        if (take_here[s]) begin
          drh[s] <= drh[s] + take_beats;
          if (take_skip || (take_beats == hrem[s])) begin
            hv[s] <= 1'b0;
          end
          if (!take_skip) begin
            hrem[s] <= hrem[s] - take_beats;
            hoff[s] <= hoff[s] + take_beats[5:0];
          end
        end

        // Queue the skip targets
        if (take_here[s] && take_skip) begin
          if (skip_here[s]) begin
            if (skip_count[s] == 2'd2) begin
              skip_first[s] <= skip_second[s];
              skip_second[s] <= hend[s];
            end else begin
              skip_first[s] <= hend[s];
            end
          end else begin
            skip_count[s] <= skip_count[s] + 2'd1;
            if (skip_count[s] == 2'd0) begin
              skip_first[s] <= hend[s];
            end else begin
              skip_second[s] <= hend[s];
            end
          end
        end else if (skip_here[s]) begin
          skip_count[s] <= skip_count[s] - 2'd1;
          skip_first[s] <= skip_second[s];
        end
      end
    end
  end

  // Distances from the read pointer
  logic [6:0] claim_dist [0:NA-1];
  logic [6:0] commit_dist[0:NA-1];

  always_comb begin
    for (int s = 0; s < NA; s++) begin
      claim_dist[s]  = drh[s] - rd_ptr[s];
      commit_dist[s] = bnd[s] - rd_ptr[s];
    end
  end

  // Remember the last cycle
  logic [NA-1:0] read_past;
  logic [NA-1:0] skip_past;
  logic [   6:0] rd_past    [0:NA-1];
  logic [   6:0] target_past[0:NA-1];
  logic          hold_past;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_past <= '0;
      skip_past <= '0;
      hold_past <= 1'b0;
    end else begin
      read_past <= read_here;
      skip_past <= skip_here;
      hold_past <= 1'b1;
    end
    for (int s = 0; s < NA; s++) begin
      rd_past[s]     <= rd_ptr[s];
      target_past[s] <= skip_first[s];
    end
  end

  // Follow one symbolic read through the W channel
  logic [2:0] read_count;
  logic [2:0] write_count;
  logic       track_armed;
  logic [7:0] track_word;
  logic       read_pending;
  wire        w_data = wvalid && wready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_count   <= 3'd0;
      write_count  <= 3'd0;
      track_armed  <= 1'b0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= ram_rd_en && (read_count == track_index) && !track_armed;
      if (ram_rd_en) begin
        read_count <= read_count + 3'd1;
      end
      if (w_data) begin
        write_count <= write_count + 3'd1;
      end
      if (read_pending) begin
        track_armed <= 1'b1;
        track_word  <= word_reg;
      end
      if (w_data && track_armed && (write_count == track_index)) begin
        track_armed <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic init_done;

  formal_start u_start (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done)
  );

  // Track one fixed read
  always_ff @(posedge clk) begin
    if (init_done) begin
      assume (track_index == $past(track_index));
    end
  end

  always_ff @(posedge clk) begin
    if (init_done && rst_n) begin
      // Only modeled streams are read
      q_read_stream : assert (!ram_rd_en || !read_other);

      // Word leaves on W in read order, exactly once
      q_write_order : assert (!(w_data && track_armed && (write_count == track_index)) ||
                              (wdata[7:0] == track_word));
    end
  end

  for (genvar s = 0; s < NA; s++) begin : g_check
    always_ff @(posedge clk) begin
      if (init_done && rst_n) begin
        // Read pointer, claim pointer and boundary stay in order
        q_order : assert (claim_dist[s] <= commit_dist[s]);

        // A staging read takes a claimed, committed entry at the read pointer
        q_read_claimed : assert (!read_here[s] || (claim_dist[s] != 7'd0));

        // The read pointer moves by one per read, or to the end of a failed command
        q_read_step : assert (!hold_past || skip_past[s] ||
                              (rd_ptr[s] == rd_past[s] + 7'(read_past[s])));
        q_skip_target : assert (!(hold_past && skip_past[s]) || (rd_ptr[s] == target_past[s]));

        // Only a failed command is skipped
        q_skip_failed : assert (!(take_here[s] && take_skip) || (hfail[s] && hclosed[s]));

        // Data is never taken from a failed command
        q_data_clean : assert (!(take_here[s] && !take_skip) || !hfail[s]);
      end
    end
  end

  // Reachability of skips behind queued data
  always_ff @(posedge clk) begin
    if (init_done && rst_n) begin
      c_skip : cover (skip_valid);
      c_two_skips : cover (skip_count[0] == 2'd2);
      c_tracked : cover (w_data && track_armed && (write_count == track_index));
    end
  end
`endif

endmodule
