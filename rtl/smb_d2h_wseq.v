// Device-to-host write beat sequencer

`include "smb_defs.vh"

module smb_d2h_wseq (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Bursts in AW order
    input  wire                  burst_valid,
    output wire                  burst_ready,
    input  wire [`SMB_CTX_W-1:0] burst_ctx,
    input  wire [           6:0] burst_ring_start,
    input  wire [           6:0] burst_read_last,
    input  wire [           5:0] burst_host_last,
    input  wire                  burst_pull,
    input  wire [           5:0] burst_rotate,
    input  wire [           5:0] burst_first_lane,
    input  wire [           5:0] burst_end_lane,
    input  wire [          11:0] burst_release,
    input  wire                  burst_meta,

    // Ring entries freed
    output wire                  release_valid,
    output wire [`SMB_CTX_W-1:0] release_ctx,
    output wire [          11:0] release_beat,
    output wire                  release_meta,

    // Ring read port
    output wire                   ram_rd_en,
    output wire [            8:0] ram_rd_addr,
    output wire                   ram_rd_meta,
    input  wire                   ram_meta_busy,
    input  wire [`SMB_DATA_W-1:0] ram_rd_data,

    // Host write beats
    output wire                   w_valid,
    input  wire                   w_ready,
    output wire [`SMB_DATA_W-1:0] w_data,
    output wire [`SMB_STRB_W-1:0] w_strb,
    output wire                   w_last,

    output wire busy
);

  localparam W_W = `SMB_DATA_W + `SMB_STRB_W + 1;
  localparam OUT_DEPTH = 4;

  reg                    active_reg;
  reg  [ `SMB_CTX_W-1:0] ctx_reg;
  reg  [            6:0] rd_ptr_reg;
  reg  [            7:0] rd_left_reg;
  reg  [            5:0] out_index_reg;
  reg  [            5:0] host_last_reg;
  reg                    prime_reg;
  reg  [            5:0] rotate_reg;
  reg  [            5:0] first_lane_reg;
  reg  [            5:0] end_lane_reg;
  reg  [           11:0] release_reg;
  reg                    meta_reg;

  reg                    s1_out_reg;
  reg                    s1_read_reg;
  reg                    s1_first_reg;
  reg                    s1_last_reg;
  reg  [            5:0] s1_rotate_reg;
  reg  [            5:0] s1_first_lane_reg;
  reg  [            5:0] s1_end_lane_reg;
  reg  [`SMB_DATA_W-1:0] carry_reg;

  wire [            2:0] out_count;
  wire                   out_fifo_in_ready;

  // Step when the output FIFO has room for this beat and the one in flight. A metadata read
  // waits while the tuple check holds the metadata buffer port.
  wire                   room = ({1'b0, out_count} + {3'b000, s1_out_reg}) < OUT_DEPTH[3:0];
  wire                   do_read = (rd_left_reg != 8'd0);
  wire                   port_free = !(meta_reg && do_read && ram_meta_busy);
  wire                   step = active_reg && room && port_free;
  wire                   out_en = !prime_reg;
  wire                   burst_end = out_en && (out_index_reg == host_last_reg);
  wire                   load = burst_valid && burst_ready;

  assign burst_ready = rst_n && !clear && (!active_reg || (step && burst_end));

  // Step through the burst
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      active_reg <= 1'b0;
    end else if (load) begin
      active_reg <= 1'b1;
    end else if (step && burst_end) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      ctx_reg        <= burst_ctx;
      rd_ptr_reg     <= burst_ring_start;
      rd_left_reg    <= {1'b0, burst_read_last} + 8'd1;
      out_index_reg  <= 6'd0;
      host_last_reg  <= burst_host_last;
      prime_reg      <= burst_pull;
      rotate_reg     <= burst_rotate;
      first_lane_reg <= burst_first_lane;
      end_lane_reg   <= burst_end_lane;
      release_reg    <= burst_release;
      meta_reg       <= burst_meta;
    end else if (step) begin
      if (do_read) begin
        rd_ptr_reg  <= rd_ptr_reg + 7'd1;
        rd_left_reg <= rd_left_reg - 8'd1;
      end
      if (prime_reg) begin
        prime_reg <= 1'b0;
      end else begin
        out_index_reg <= out_index_reg + 6'd1;
      end
    end
  end

  assign ram_rd_en = step && do_read;
  assign ram_rd_addr = {ctx_reg, rd_ptr_reg};
  assign ram_rd_meta = meta_reg;

  // Free the ring up to the next page start once the last read is issued. A metadata burst
  // reads the metadata buffer and frees nothing.
  assign release_valid = step && burst_end;
  assign release_ctx = ctx_reg;
  assign release_beat = release_reg;
  assign release_meta = meta_reg;

  // Carry stage
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_out_reg  <= 1'b0;
      s1_read_reg <= 1'b0;
    end else begin
      s1_out_reg  <= step && out_en;
      s1_read_reg <= step && do_read;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      s1_first_reg      <= out_en && (out_index_reg == 6'd0);
      s1_last_reg       <= burst_end;
      s1_rotate_reg     <= rotate_reg;
      s1_first_lane_reg <= first_lane_reg;
      s1_end_lane_reg   <= end_lane_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_read_reg) begin
      carry_reg <= ram_rd_data;
    end
  end

  // Rotate from command to host alignment
  wire [`SMB_DATA_W-1:0] high_beat = s1_read_reg ? ram_rd_data : carry_reg;
  wire [2*`SMB_DATA_W-1:0] pair = {high_beat, carry_reg};
  wire [2*`SMB_DATA_W-1:0] pair_shifted = pair >> {s1_rotate_reg, 3'd0};
  wire [`SMB_DATA_W-1:0] host_beat = pair_shifted[`SMB_DATA_W-1:0];

  // Trim the strobes of the first and last beats
  wire [  `SMB_STRB_W-1:0] low_mask = s1_first_reg ? ({`SMB_STRB_W{1'b1}} << s1_first_lane_reg) :
                                                     {`SMB_STRB_W{1'b1}};
  wire [  `SMB_STRB_W-1:0] high_mask = (s1_last_reg && (s1_end_lane_reg != 6'd0)) ?
      ~({`SMB_STRB_W{1'b1}} << s1_end_lane_reg) : {`SMB_STRB_W{1'b1}};

  wire out_fifo_out_valid;
  wire [W_W-1:0] out_fifo_out_data;

  smb_fifo #(
      .WIDTH(W_W),
      .DEPTH(OUT_DEPTH),
      .PTR_W(2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (s1_out_reg),
      .in_ready (out_fifo_in_ready),
      .in_data  ({host_beat, low_mask & high_mask, s1_last_reg}),
      .out_valid(out_fifo_out_valid),
      .out_ready(w_ready),
      .out_data (out_fifo_out_data),
      .count    (out_count)
  );

  assign w_valid = out_fifo_out_valid;
  assign {w_data, w_strb, w_last} = out_fifo_out_data;
  assign busy = active_reg || s1_out_reg || s1_read_reg || out_fifo_out_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // Room is granted by the step credit, and the upper half of the shifted pair is dropped
  wire unused_ready = &{1'b0, out_fifo_in_ready, pair_shifted[2*`SMB_DATA_W-1:`SMB_DATA_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
