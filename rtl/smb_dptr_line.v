// List and segment line fetcher

`include "smb_defs.vh"

module smb_dptr_line #(
    parameter N     = 8,
    parameter IDX_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Walker state
    input  wire [  N-1:0] live,
    input  wire [  N-1:0] seg_walk,
    input  wire [  N-1:0] line_clear,
    input  wire [2*N-1:0] line_free,
    output wire [2*N-1:0] line_valid,
    output wire [2*N-1:0] line_empty,
    output wire [2*N-1:0] line_bad,
    output wire [  N-1:0] line_pending,

    // New PRP list lines
    input  wire [           N-1:0] list_want,
    output wire [       IDX_W-1:0] list_idx,
    input  wire [`SMB_HADDR_W-7:0] list_next_addr,
    output wire                    list_issue,

    // New SGL segment lines
    input  wire [           N-1:0] seg_want,
    output wire [       IDX_W-1:0] seg_idx,
    input  wire [`SMB_HADDR_W-7:0] seg_next_addr,
    output wire                    seg_issue,

    // Line reads
    output wire                    fr_valid,
    input  wire                    fr_ready,
    output wire [`SMB_HADDR_W-1:0] fr_addr,
    output wire [         IDX_W:0] fr_line,

    // Line returns
    input  wire           rw_valid,
    input  wire [IDX_W:0] rw_line,
    input  wire           rw_error,
    output wire           list_good,
    output wire           list_fail,
    output wire           seg_good,
    output wire           seg_fail,

    // Retry and failure events
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data
);

  localparam integer LINES = 2 * N;
  localparam integer LADDR_W = `SMB_HADDR_W - 6;

  // Line states
  localparam [1:0] LINE_EMPTY = 2'd0;
  localparam [1:0] LINE_PENDING = 2'd1;
  localparam [1:0] LINE_VALID = 2'd2;
  localparam [1:0] LINE_RETRY = 2'd3;

  integer               sl;
  integer               rw;

  reg     [        1:0] line_state_reg   [0:LINES-1];
  reg     [  LINES-1:0] line_retried_reg;
  reg     [  LINES-1:0] line_bad_reg;
  reg     [LADDR_W-1:0] line_addr_reg    [0:LINES-1];

  // Decode line states
  genvar gl;
  generate
    for (gl = 0; gl < LINES; gl = gl + 1) begin : g_line
      assign line_valid[gl] = (line_state_reg[gl] == LINE_VALID);
      assign line_empty[gl] = (line_state_reg[gl] == LINE_EMPTY);
    end
  endgenerate

  assign line_bad = line_bad_reg;

  // Find walkers with a read out or a retry due
  reg [N-1:0] pending;
  reg [N-1:0] retry_req;
  reg [N-1:0] tail_reg;
  reg [N-1:0] tail_empty;

  always @(*) begin
    for (rw = 0; rw < N; rw = rw + 1) begin
      pending[rw] = (line_state_reg[2*rw] == LINE_PENDING) || (line_state_reg[2*rw+1] == LINE_PENDING);
      retry_req[rw] = live[rw] && ((line_state_reg[2*rw] == LINE_RETRY) || (line_state_reg[2*rw+1] == LINE_RETRY));
      tail_empty[rw] = (line_state_reg[{rw[IDX_W-1:0], tail_reg[rw]}] == LINE_EMPTY);
    end
  end

  assign line_pending = pending;

  // Request a retry, or a new line into an empty tail
  wire [N-1:0] list_req = {N{!qsc_stop}} & ((retry_req & ~seg_walk) | (list_want & tail_empty));
  wire [N-1:0] seg_req = {N{!qsc_stop}} & ((retry_req & seg_walk) | (seg_want & tail_empty));

  // Restart the pickers on a clear as on reset
  wire pick_rst_n = rst_n && !qsc_clear;

  // Pick a walker of each kind
  wire list_any;
  wire seg_any;
  wire list_fire;
  wire seg_fire;
  wire [N-1:0] list_grant;
  wire [N-1:0] seg_grant;

  smb_rr_pick #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_list_pick (
      .clk        (clk),
      .rst_n      (pick_rst_n),
      .req        (list_req),
      .advance    (list_fire),
      .grant_valid(list_any),
      .grant      (list_grant),
      .grant_idx  (list_idx)
  );

  smb_rr_pick #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_seg_pick (
      .clk        (clk),
      .rst_n      (pick_rst_n),
      .req        (seg_req),
      .advance    (seg_fire),
      .grant_valid(seg_any),
      .grant      (seg_grant),
      .grant_idx  (seg_idx)
  );

  // Retry the slot in RETRY, else fill the tail
  wire list_retry = |(retry_req & list_grant);
  wire seg_retry = |(retry_req & seg_grant);
  wire list_retry_slot = (line_state_reg[{list_idx, 1'b0}] != LINE_RETRY);
  wire seg_retry_slot = (line_state_reg[{seg_idx, 1'b0}] != LINE_RETRY);
  wire [IDX_W:0] list_line = {list_idx, list_retry ? list_retry_slot : tail_reg[list_idx]};
  wire [IDX_W:0] seg_line = {seg_idx, seg_retry ? seg_retry_slot : tail_reg[seg_idx]};

  // Take turns between the kinds
  reg prefer_seg_reg;

  wire seg_wins = seg_any && (!list_any || prefer_seg_reg);
  wire fire_retry = seg_wins ? seg_retry : list_retry;
  wire [LADDR_W-1:0] fire_new_addr = seg_wins ? seg_next_addr : list_next_addr;
  wire fire = list_fire || seg_fire;

  assign list_fire  = list_any && fr_ready && !seg_wins;
  assign seg_fire   = seg_wins && fr_ready;
  assign list_issue = list_fire && !list_retry;
  assign seg_issue  = seg_fire && !seg_retry;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      prefer_seg_reg <= 1'b0;
    end else if (fr_ready && (list_any || seg_any)) begin
      prefer_seg_reg <= !seg_wins;
    end
  end

  // Fill the two slots of a walker in turn, from slot 0 after a clear
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      tail_reg <= {N{1'b0}};
    end else begin
      for (rw = 0; rw < N; rw = rw + 1) begin
        if (fire && !fire_retry && (fr_line[IDX_W:1] == rw[IDX_W-1:0])) begin
          tail_reg[rw] <= ~tail_reg[rw];
        end
        if (line_clear[rw]) begin
          tail_reg[rw] <= 1'b0;
        end
      end
    end
  end

  assign fr_valid = list_any || seg_any;
  assign fr_line  = seg_wins ? seg_line : list_line;
  assign fr_addr  = {fire_retry ? line_addr_reg[fr_line] : fire_new_addr, 6'b000000};

  // Sort a returned line
  wire [IDX_W-1:0] rw_idx = rw_line[IDX_W:1];
  wire rw_live = live[rw_idx];
  wire rw_taken = rw_valid && (line_state_reg[rw_line] == LINE_PENDING);
  wire rw_good = rw_taken && !rw_error;
  wire rw_retry = rw_taken && rw_error && rw_live && !line_retried_reg[rw_line];
  wire rw_fail = rw_taken && rw_error && !rw_retry;

  assign list_good = rw_good && !seg_walk[rw_idx];
  assign list_fail = rw_fail && !seg_walk[rw_idx];
  assign seg_good  = rw_good && seg_walk[rw_idx];
  assign seg_fail  = rw_fail && seg_walk[rw_idx];

  // Track line states
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      line_retried_reg <= {LINES{1'b0}};
      line_bad_reg     <= {LINES{1'b0}};
      for (sl = 0; sl < LINES; sl = sl + 1) begin
        line_state_reg[sl] <= LINE_EMPTY;
      end
    end else begin
      for (sl = 0; sl < LINES; sl = sl + 1) begin
        if (line_clear[sl[IDX_W:1]]) begin
          line_state_reg[sl] <= LINE_EMPTY;
          line_bad_reg[sl]   <= 1'b0;
        end
        if (fire && (fr_line == sl[IDX_W:0])) begin
          line_state_reg[sl] <= LINE_PENDING;
          if (!fire_retry) begin
            line_retried_reg[sl] <= 1'b0;
            line_bad_reg[sl]     <= 1'b0;
          end
        end
        if (rw_taken && (rw_line == sl[IDX_W:0])) begin
          if (rw_retry) begin
            line_state_reg[sl]   <= LINE_RETRY;
            line_retried_reg[sl] <= 1'b1;
          end else if (rw_fail) begin
            line_state_reg[sl] <= LINE_EMPTY;
            line_bad_reg[sl]   <= 1'b1;
          end else begin
            line_state_reg[sl] <= LINE_VALID;
          end
        end
        if (line_free[sl]) begin
          line_state_reg[sl] <= LINE_EMPTY;
        end
      end
    end
  end

  // Keep each line address for its retry and event
  always @(posedge clk) begin
    for (sl = 0; sl < LINES; sl = sl + 1) begin
      if (fire && !fire_retry && (fr_line == sl[IDX_W:0])) begin
        line_addr_reg[sl] <= fire_new_addr;
      end
    end
  end

  // Report retries and failures
  reg                 ev_valid_reg;
  reg [`SMB_EV_W-1:0] ev_data_reg;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      ev_valid_reg <= 1'b0;
    end else begin
      ev_valid_reg <= rw_retry || (rw_fail && rw_live);
    end
  end

  always @(posedge clk) begin
    if (rw_valid) begin
      ev_data_reg               <= {`SMB_EV_W{1'b0}};
      ev_data_reg[`SMB_EV_CODE] <= rw_retry ? `SMB_EVC_LIST_RETRY : `SMB_EVC_LIST_FAIL;
      ev_data_reg[`SMB_EV_INFO] <= {line_addr_reg[rw_line][25:0], 6'b000000};
    end
  end

  assign ev_valid = ev_valid_reg;
  assign ev_data  = ev_data_reg;

endmodule
