// Data pointer walker group

`include "smb_defs.vh"

module smb_dptr_walk #(
    parameter N         = 8,
    parameter IDX_W     = 3,
    parameter BUCKET_OK = 1
) (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Walk requests
    input  wire                 walk_valid,
    output wire [        N-1:0] walk_ready,
    input  wire [    IDX_W-1:0] walk_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    // The data and PI fields of the transfer record are for the data units
    input  wire [`SMB_XF_W-1:0] walk_xfer,
    /* verilator lint_on UNUSEDSIGNAL */

    // Walk restarts from a byte offset of the transfer
    input  wire [             N-1:0] rewalk_valid,
    input  wire [N*`SMB_BYTES_W-1:0] rewalk_offset,
    output wire [             N-1:0] rewalk_done,

    // Page requests
    input  wire [        N-1:0] pg_room,
    output wire                 pg_valid,
    input  wire [        N-1:0] pg_ready,
    output wire [    IDX_W-1:0] pg_idx,
    output wire [`SMB_PG_W-1:0] pg_data,

    // List line fetch
    output wire                    fr_valid,
    input  wire                    fr_ready,
    output wire [`SMB_HADDR_W-1:0] fr_addr,
    output wire [         IDX_W:0] fr_line,

    // List line return
    input wire                   rw_valid,
    input wire [        IDX_W:0] rw_line,
    input wire [`SMB_DATA_W-1:0] rw_data,
    input wire                   rw_error,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 pending
);

  localparam integer LINES = 2 * N;
  localparam integer POS_W = 20;
  localparam integer LADDR_W = `SMB_HADDR_W - 6;
  localparam integer ENTRY_W = 64;
  localparam [9:0] LIST_SLOTS = 10'd512;
  localparam [3:0] LINE_SLOTS = 4'd8;
  localparam [5:0] LAST_LINE = 6'h3F;

  // Walk modes
  localparam [1:0] MODE_SINGLE = 2'd0;
  localparam [1:0] MODE_DIRECT = 2'd1;
  localparam [1:0] MODE_LIST = 2'd2;
  localparam [1:0] MODE_ERR = 2'd3;

  // Page sources
  localparam [1:0] SRC_PRP1 = 2'd0;
  localparam [1:0] SRC_PRP2 = 2'd1;
  localparam [1:0] SRC_LIST = 2'd2;

  integer                     bw;
  integer                     fw;
  integer                     pw;
  integer                     cw;
  integer                     lw;
  integer                     dl;
  integer                     rw;

  // Walker state
  reg     [            N-1:0] active_reg;
  reg     [            N-1:0] init_reg;
  reg     [            N-1:0] head_reg;
  reg     [            N-1:0] wait_chain_reg;
  reg     [            N-1:0] force_chain_reg;
  reg     [            N-1:0] fetch_err_reg;
  reg     [            N-1:0] sgl_reg;
  reg     [            N-1:0] meta_pend_reg;
  reg     [              1:0] mode_reg        [    0:N-1];
  reg     [`SMB_STATUS_W-1:0] status_reg      [    0:N-1];
  reg     [             63:0] prp1_reg        [    0:N-1];
  reg     [             63:0] prp2_reg        [    0:N-1];
  reg     [        POS_W-1:0] pos_reg         [    0:N-1];
  reg     [        POS_W-1:0] end_reg         [    0:N-1];
  reg     [        POS_W-1:0] total_end_reg   [    0:N-1];
  reg     [             63:0] mptr_reg        [    0:N-1];
  reg     [             12:0] meta_len_reg    [    0:N-1];
  reg     [   `SMB_TAG_W-1:0] tag_reg         [    0:N-1];
  reg     [   `SMB_QID_W-1:0] qid_reg         [    0:N-1];
  reg     [      LADDR_W-1:0] fetch_addr_reg  [    0:N-1];
  reg     [              2:0] fetch_first_reg [    0:N-1];
  reg     [              7:0] fetch_left_reg  [    0:N-1];
  reg     [              8:0] chain_skip_reg  [    0:N-1];
  reg     [              7:0] chain_left_reg  [    0:N-1];
  reg     [ `SMB_BYTES_W-1:0] offset_reg      [    0:N-1];
  reg     [ `SMB_BYTES_W-1:0] bytes_reg       [    0:N-1];

  // List line fields
  reg     [              2:0] line_next_reg   [0:LINES-1];
  reg     [              2:0] line_last_reg   [0:LINES-1];
  reg     [        LINES-1:0] line_chain_reg;
  reg     [        LINES-1:0] line_zero_reg;

  // Line states, kept by the fetcher
  wire    [        LINES-1:0] line_valid;
  wire    [        LINES-1:0] line_empty;
  wire    [        LINES-1:0] line_bad;
  wire    [            N-1:0] line_pending;

  // Find busy walkers and pages in flight
  reg     [            N-1:0] inflight;
  reg     [            N-1:0] busy;
  wire    [            N-1:0] sgl_busy;
  wire    [            N-1:0] sgl_head_valid;

  wire                        s1_valid;
  wire    [        IDX_W-1:0] s1_idx;
  wire                        s1_stop;

  always @(*) begin
    for (bw = 0; bw < N; bw = bw + 1) begin
      inflight[bw] = (s1_valid && (s1_idx == bw[IDX_W-1:0])) ||
          (pg_valid && (pg_idx == bw[IDX_W-1:0]));
      busy[bw] = active_reg[bw] || init_reg[bw] || line_pending[bw] || inflight[bw] || sgl_busy[bw];
    end
  end

  // Offer each walker from a register
  // A walker taken or restarted this cycle is held busy in the register, because its
  // own busy flags only rise a cycle later. The registers clear in reset, so no walker
  // is offered in the first cycle after it and the ready never follows rst_n. A walker
  // asked to restart is not offered from the next cycle on.
  reg  [N-1:0] free_reg;
  reg  [N-1:0] rewalk_hold_reg;
  wire [N-1:0] walk_pick;
  wire [N-1:0] rewalk_pick;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      free_reg        <= {N{1'b0}};
      rewalk_hold_reg <= {N{1'b0}};
    end else begin
      free_reg <= ~busy & ~walk_pick;
      rewalk_hold_reg <= rewalk_valid;
    end
  end

  assign walk_ready = free_reg & ~rewalk_hold_reg;
  assign pending = |line_pending || |inflight;

  wire walk_fire = walk_valid && walk_ready[walk_idx];

  // Decode the taken walker by compare, so an unset index with no valid stays clear
  genvar tw;
  generate
    for (tw = 0; tw < N; tw = tw + 1) begin : g_walk_pick
      assign walk_pick[tw] = (walk_fire && (walk_idx == tw)) || rewalk_pick[tw];
    end
  endgenerate

  // Place the walk in command byte space
  wire [63:0] walk_prp1 = walk_xfer[`SMB_XF_PRP1];
  wire [POS_W-1:0] walk_start_pos = {{(POS_W - 12) {1'b0}}, walk_prp1[11:0]} +
      {{(POS_W - `SMB_BYTES_W) {1'b0}}, walk_xfer[`SMB_XF_OFFSET]};
  wire [POS_W-1:0] walk_end_pos = walk_start_pos +
      {{(POS_W - `SMB_BYTES_W) {1'b0}}, walk_xfer[`SMB_XF_BYTES]};
  wire [`SMB_BYTES_W-1:0] walk_total = walk_xfer[`SMB_XF_TOTAL];
  wire [POS_W-1:0] walk_total_end = (walk_total == {`SMB_BYTES_W{1'b0}}) ? walk_end_pos :
      {{(POS_W - 12) {1'b0}}, walk_prp1[11:0]} + {{(POS_W - `SMB_BYTES_W) {1'b0}}, walk_total};
  wire [63:0] walk_mptr = walk_xfer[`SMB_XF_MPTR];
  wire walk_sgl = (walk_xfer[`SMB_XF_PSDT] != `SMB_PSDT_PRP);

  // Restart a stopped walker from a byte offset
  // A walker asked to restart stops sending pages at once and restarts once nothing of
  // its walk is left in the unit, so the data unit can drop every page up to the
  // confirmation. A new walk taken in the same cycle has the setup stage first, and the
  // restart waits a cycle.
  reg [N-1:0] rewalk_taken_reg;
  reg [N-1:0] rewalk_done_reg;
  reg rewalk_sel_reg;
  reg [IDX_W-1:0] rewalk_idx_reg;
  reg rewalk_any;
  reg [IDX_W-1:0] rewalk_next;
  reg [`SMB_BYTES_W-1:0] rewalk_skip;

  wire [N-1:0] rewalk_want = rewalk_valid & ~rewalk_taken_reg;
  wire [N-1:0] rewalk_idle = rewalk_want & ~busy;
  wire rewalk_fire = rewalk_sel_reg && !walk_fire;

  always @(*) begin
    rewalk_any  = |rewalk_idle;
    rewalk_next = {IDX_W{1'b0}};
    for (rw = N - 1; rw >= 0; rw = rw - 1) begin
      if (rewalk_idle[rw]) begin
        rewalk_next = rw[IDX_W-1:0];
      end
    end
    rewalk_skip = {`SMB_BYTES_W{1'b0}};
    for (rw = 0; rw < N; rw = rw + 1) begin
      if (rewalk_idx_reg == rw[IDX_W-1:0]) begin
        rewalk_skip = rewalk_offset[rw*`SMB_BYTES_W+:`SMB_BYTES_W];
      end
    end
  end

  genvar rp;
  generate
    for (rp = 0; rp < N; rp = rp + 1) begin : g_rewalk_pick
      assign rewalk_pick[rp] = rewalk_fire && (rewalk_idx_reg == rp);
    end
  endgenerate

  // Place the restart in command byte space
  wire [`SMB_BYTES_W-1:0] rewalk_from = offset_reg[rewalk_idx_reg] + rewalk_skip;
  wire [`SMB_BYTES_W-1:0] rewalk_bytes = bytes_reg[rewalk_idx_reg] - rewalk_skip;
  wire [POS_W-1:0] rewalk_prp_pos = {{(POS_W - 12) {1'b0}}, prp1_reg[rewalk_idx_reg][11:0]} +
      {{(POS_W - `SMB_BYTES_W) {1'b0}}, rewalk_from};
  wire rewalk_sgl = sgl_reg[rewalk_idx_reg];

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      rewalk_taken_reg <= {N{1'b0}};
      rewalk_done_reg  <= {N{1'b0}};
      rewalk_sel_reg   <= 1'b0;
      rewalk_idx_reg   <= {IDX_W{1'b0}};
    end else begin
      rewalk_taken_reg <= (rewalk_taken_reg | rewalk_pick) & rewalk_valid;
      rewalk_done_reg  <= rewalk_pick;
      if (rewalk_fire) begin
        rewalk_sel_reg <= 1'b0;
      end else if (!rewalk_sel_reg && rewalk_any) begin
        rewalk_sel_reg <= 1'b1;
        rewalk_idx_reg <= rewalk_next;
      end
    end
  end

  assign rewalk_done = rewalk_done_reg;

  // Find host metadata, one 8-byte or 16-byte entry per sector
  wire walk_host_meta = !walk_xfer[`SMB_XF_MOVE] && walk_xfer[`SMB_XF_META] &&
      ((walk_xfer[`SMB_XF_PITYPE] == 2'd0) || !walk_xfer[`SMB_XF_PRACT]);
  wire [`SMB_BYTES_W-1:0] walk_bytes = walk_xfer[`SMB_XF_BYTES];
  wire [8:0] walk_sectors = walk_xfer[`SMB_XF_LBA4K] ? {3'd0, walk_bytes[17:12]} : walk_bytes[17:9];
  wire [12:0] walk_meta_len = walk_xfer[`SMB_XF_TUPLE16] ? {walk_sectors, 4'b0000} :
      {1'b0, walk_sectors, 3'b000};
  wire walk_meta_sgl = walk_host_meta && (walk_xfer[`SMB_XF_PSDT] == `SMB_PSDT_SGL_MSGL);

  // Set up the list fetch one cycle after the walk is taken
  reg setup_valid_reg;
  reg [IDX_W-1:0] setup_idx_reg;

  wire [POS_W-1:0] setup_end = end_reg[setup_idx_reg];
  wire [POS_W-1:0] setup_total_end = total_end_reg[setup_idx_reg];
  wire [63:0] setup_prp2 = prp2_reg[setup_idx_reg];
  wire [7:0] setup_entries = setup_total_end[POS_W-1:12] - {7'd0, (setup_total_end[11:0] == 12'h000)};
  wire [7:0] setup_move_entries = setup_end[POS_W-1:12] - {7'd0, (setup_end[11:0] == 12'h000)};
  wire [7:0] setup_start_page = pos_reg[setup_idx_reg][POS_W-1:12];
  wire [7:0] setup_first_entry = (setup_start_page == 8'd0) ? 8'd0 : setup_start_page - 1'b1;
  wire [7:0] setup_move_left = (setup_move_entries > setup_first_entry) ? setup_move_entries - setup_first_entry : 8'd0;
  wire [9:0] setup_page_slots = LIST_SLOTS - {1'b0, setup_prp2[11:3]};
  wire setup_chained = {2'b00, setup_entries} > setup_page_slots;
  wire setup_skip = setup_chained && ({2'b00, setup_first_entry} >= setup_page_slots - 1'b1);
  wire [8:0] setup_slot = setup_prp2[11:3] + {1'b0, setup_first_entry};
  wire [8:0] setup_chain_skip = {1'b0, setup_first_entry} - (setup_page_slots[8:0] - 1'b1);

  reg [1:0] setup_mode;
  reg [`SMB_STATUS_W-1:0] setup_status;

  // Choose how the walk finds its pages. Admission checks PRP1 of I/O commands only,
  // so a move's PRP1 offset is checked here.
  always @(*) begin
    setup_status = `SMB_ST_SUCCESS;
    if (sgl_reg[setup_idx_reg]) begin
      setup_mode = MODE_SINGLE;
    end else if (prp1_reg[setup_idx_reg][1:0] != 2'b00) begin
      setup_mode   = MODE_ERR;
      setup_status = `SMB_ST_PRP_OFFSET;
    end else if ((setup_entries == 8'd0) || (setup_end == pos_reg[setup_idx_reg])) begin
      setup_mode = MODE_SINGLE;
    end else if (setup_entries == 8'd1) begin
      setup_mode = MODE_DIRECT;
    end else if (setup_prp2[2:0] != 3'b000) begin
      setup_mode   = MODE_ERR;
      setup_status = `SMB_ST_PRP_OFFSET;
    end else begin
      setup_mode = MODE_LIST;
    end
  end

  // Restart the pickers on a clear as on reset
  wire pick_rst_n = rst_n && !qsc_clear;

  // Ask for the next list line
  reg [N-1:0] fetch_want;

  always @(*) begin
    for (fw = 0; fw < N; fw = fw + 1) begin
      fetch_want[fw] = active_reg[fw] && !init_reg[fw] && (mode_reg[fw] == MODE_LIST) &&
          (fetch_left_reg[fw] != 8'd0) && !wait_chain_reg[fw] && !fetch_err_reg[fw];
    end
  end

  // Shape the line of the walker the fetcher picks
  wire [IDX_W-1:0] fetch_idx;
  wire fetch_issue;
  wire [LADDR_W-1:0] fetch_new_addr = fetch_addr_reg[fetch_idx];
  wire [2:0] fetch_first = fetch_first_reg[fetch_idx];
  wire [7:0] fetch_left = fetch_left_reg[fetch_idx];
  wire [3:0] fetch_room = LINE_SLOTS - {1'b0, fetch_first};
  wire fetch_page_end = (fetch_new_addr[5:0] == LAST_LINE);
  wire fetch_force = force_chain_reg[fetch_idx];
  wire [7:0] fetch_chain_left = chain_left_reg[fetch_idx];
  wire fetch_chain = fetch_page_end && (fetch_force ||
      ((fetch_chain_left > {4'd0, fetch_room}) && (fetch_left >= {4'd0, fetch_room})));
  reg [3:0] fetch_count;

  always @(*) begin
    if (fetch_chain) begin
      fetch_count = fetch_force ? 4'd0 : fetch_room - 1'b1;
    end else if (fetch_left < {4'd0, fetch_room}) begin
      fetch_count = fetch_left[3:0];
    end else begin
      fetch_count = fetch_room;
    end
  end

  wire [        2:0] fetch_last = fetch_first + fetch_count[2:0] - 1'b1;

  // Take a returned line
  wire [  IDX_W-1:0] rw_idx = rw_line[IDX_W:1];
  wire               rw_good;
  wire               rw_fail;
  wire [ENTRY_W-1:0] rw_chain_entry = rw_data[`SMB_DATA_W-1-:ENTRY_W];
  wire               rw_chain = rw_good && line_chain_reg[rw_line];
  wire               rw_chain_bad = rw_chain && (rw_chain_entry[11:0] != 12'h000);
  wire [        8:0] rw_skip = chain_skip_reg[rw_idx];

  // Pick the next page to send
  // No page starts during a quiesce, as no list read does, so the lines that return then
  // are dropped and the units fed by the walkers stay quiet once the pages under way are out.
  reg  [      N-1:0] page_req;

  always @(*) begin
    for (pw = 0; pw < N; pw = pw + 1) begin
      page_req[pw] = !qsc_stop && active_reg[pw] && !init_reg[pw] && !inflight[pw] && pg_room[pw] &&
          !rewalk_want[pw];
      if (meta_pend_reg[pw]) begin
        page_req[pw] = page_req[pw];
      end else if (sgl_reg[pw]) begin
        page_req[pw] = page_req[pw] && sgl_head_valid[pw];
      end else if ((mode_reg[pw] == MODE_LIST) && (pos_reg[pw][POS_W-1:12] != 8'd0)) begin
        page_req[pw] = page_req[pw] && (line_valid[{pw[IDX_W-1:0], head_reg[pw]}] ||
            (line_empty[{pw[IDX_W-1:0], head_reg[pw]}] && fetch_err_reg[pw]));
      end
    end
  end

  wire             s0_ready;
  wire             page_any;
  wire [    N-1:0] page_grant;
  wire [IDX_W-1:0] page_idx;
  wire             page_fire = page_any && s0_ready;

  smb_rr_pick #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_page_pick (
      .clk        (clk),
      .rst_n      (pick_rst_n),
      .req        (page_req),
      .advance    (page_fire),
      .grant_valid(page_any),
      .grant      (page_grant),
      .grant_idx  (page_idx)
  );

  // Cut the page at the host page or the transfer end
  wire [POS_W-1:0] page_pos = pos_reg[page_idx];
  wire [POS_W-1:0] page_end = end_reg[page_idx];
  wire [1:0] page_mode = mode_reg[page_idx];
  wire page_first = (page_pos[POS_W-1:12] == 8'd0) || (page_mode == MODE_SINGLE);
  wire [POS_W-1:0] page_boundary = {page_pos[POS_W-1:12] + 1'b1, 12'h000};
  wire page_final = (page_end <= page_boundary);
  wire [POS_W-1:0] page_pos_next = page_final ? page_end : page_boundary;
  wire [12:0] page_len = page_pos_next[12:0] - page_pos[12:0];
  wire page_use_list = (page_mode == MODE_LIST) && !page_first;
  wire [IDX_W:0] page_line = {page_idx, head_reg[page_idx]};
  wire page_err = (page_mode == MODE_ERR) || (page_use_list && !line_valid[page_line]);
  wire             page_line_done = page_use_list && !page_err &&
      (line_next_reg[page_line] == line_last_reg[page_line]);
  wire [1:0] page_src = page_first ? SRC_PRP1 : (page_use_list ? SRC_LIST : SRC_PRP2);

  // Take the metadata page or an SGL piece as it stands
  wire page_meta = meta_pend_reg[page_idx];
  wire page_sgl = sgl_reg[page_idx] && !page_meta;
  wire page_direct = page_meta || sgl_reg[page_idx];
  wire page_prp_fire = page_fire && !page_direct;
  wire sgl_pick_fire = page_fire && page_sgl;

  wire [63:0] sgl_pick_addr;
  wire [12:0] sgl_pick_len;
  wire sgl_pick_last;
  wire sgl_pick_err;
  wire [`SMB_STATUS_W-1:0] sgl_pick_status;
  wire sgl_pick_bucket;
  wire sgl_pick_meta;
  wire sgl_pick_end = sgl_pick_last || sgl_pick_err;
  reg [`SMB_PG_W-1:0] page_direct_data;

  always @(*) begin
    page_direct_data = {`SMB_PG_W{1'b0}};
    if (page_meta) begin
      page_direct_data[`SMB_PG_ADDR] = mptr_reg[page_idx];
      page_direct_data[`SMB_PG_LEN]  = meta_len_reg[page_idx];
      page_direct_data[`SMB_PG_META] = 1'b1;
    end else begin
      page_direct_data[`SMB_PG_ADDR] = sgl_pick_err ? 64'd0 : sgl_pick_addr;
      page_direct_data[`SMB_PG_LEN] = sgl_pick_len;
      page_direct_data[`SMB_PG_OFFSET] = sgl_pick_meta ? {`SMB_BYTES_W{1'b0}} : page_pos[`SMB_BYTES_W-1:0];
      page_direct_data[`SMB_PG_LAST] = sgl_pick_end;
      page_direct_data[`SMB_PG_ERR] = sgl_pick_err;
      page_direct_data[`SMB_PG_STATUS] = sgl_pick_status;
      page_direct_data[`SMB_PG_BUCKET] = sgl_pick_bucket;
      page_direct_data[`SMB_PG_META] = sgl_pick_meta;
    end
  end

  // Read the list line alongside
  wire [`SMB_DATA_W-1:0] line_data;

  smb_ram_1r1w #(
      .DEPTH (LINES),
      .WIDTH (`SMB_DATA_W),
      .ADDR_W(IDX_W + 1)
  ) u_lines (
      .clk    (clk),
      .wr_en  (rw_good),
      .wr_addr(rw_line),
      .wr_data(rw_data),
      .rd_en  (page_prp_fire && page_use_list),
      .rd_addr(page_line),
      .rd_data(line_data)
  );

  // Resolve and send the page
  smb_dptr_page #(
      .IDX_W(IDX_W)
  ) u_page (
      .clk           (clk),
      .rst_n         (rst_n),
      .qsc_clear     (qsc_clear),
      .in_valid      (page_fire),
      .in_ready      (s0_ready),
      .in_idx        (page_idx),
      .in_pos        (page_pos[`SMB_BYTES_W-1:0]),
      .in_prp1_offset(prp1_reg[page_idx][11:0]),
      .in_len        (page_len),
      .in_last       (page_final || page_err),
      .in_err        (page_err),
      .in_status     (status_reg[page_idx]),
      .in_src        (page_src),
      .in_base       (page_first ? prp1_reg[page_idx] : prp2_reg[page_idx]),
      .in_slot       (line_next_reg[page_line]),
      .in_direct     (page_direct),
      .in_direct_page(page_direct_data),
      .line_data     (line_data),
      .s1_valid      (s1_valid),
      .s1_idx        (s1_idx),
      .s1_stop       (s1_stop),
      .pg_valid      (pg_valid),
      .pg_ready      (pg_ready[pg_idx]),
      .pg_idx        (pg_idx),
      .pg_data       (pg_data)
  );

  // Update walker control state
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      active_reg      <= {N{1'b0}};
      init_reg        <= {N{1'b0}};
      head_reg        <= {N{1'b0}};
      wait_chain_reg  <= {N{1'b0}};
      force_chain_reg <= {N{1'b0}};
      fetch_err_reg   <= {N{1'b0}};
      sgl_reg         <= {N{1'b0}};
      meta_pend_reg   <= {N{1'b0}};
      setup_valid_reg <= 1'b0;
      setup_idx_reg   <= {IDX_W{1'b0}};
      for (cw = 0; cw < N; cw = cw + 1) begin
        mode_reg[cw]   <= MODE_SINGLE;
        status_reg[cw] <= `SMB_ST_SUCCESS;
      end
    end else begin
      setup_valid_reg <= walk_fire || rewalk_fire;
      if (walk_fire) begin
        setup_idx_reg <= walk_idx;
      end else if (rewalk_fire) begin
        setup_idx_reg <= rewalk_idx_reg;
      end

      for (cw = 0; cw < N; cw = cw + 1) begin
        // Take a new walk
        if (walk_fire && (walk_idx == cw[IDX_W-1:0])) begin
          active_reg[cw]      <= 1'b1;
          init_reg[cw]        <= 1'b1;
          head_reg[cw]        <= 1'b0;
          wait_chain_reg[cw]  <= 1'b0;
          force_chain_reg[cw] <= 1'b0;
          fetch_err_reg[cw]   <= 1'b0;
          status_reg[cw]      <= `SMB_ST_SUCCESS;
          sgl_reg[cw]         <= walk_sgl;
          meta_pend_reg[cw]   <= walk_host_meta && !walk_meta_sgl;
        end

        // Stop a walker that is to restart, then restart it without the metadata page
        if (rewalk_want[cw]) begin
          active_reg[cw] <= 1'b0;
        end
        if (rewalk_pick[cw]) begin
          active_reg[cw]      <= 1'b1;
          init_reg[cw]        <= 1'b1;
          head_reg[cw]        <= 1'b0;
          wait_chain_reg[cw]  <= 1'b0;
          force_chain_reg[cw] <= 1'b0;
          fetch_err_reg[cw]   <= 1'b0;
          status_reg[cw]      <= `SMB_ST_SUCCESS;
          meta_pend_reg[cw]   <= 1'b0;
        end

        // Finish the setup
        if (setup_valid_reg && (setup_idx_reg == cw[IDX_W-1:0])) begin
          init_reg[cw]        <= 1'b0;
          mode_reg[cw]        <= setup_mode;
          status_reg[cw]      <= setup_status;
          force_chain_reg[cw] <= setup_skip;
        end

        // Issue a new line
        if (fetch_issue && fetch_chain && (fetch_idx == cw[IDX_W-1:0])) begin
          wait_chain_reg[cw] <= 1'b1;
        end

        // Follow the chain pointer
        if (rw_chain && (rw_idx == cw[IDX_W-1:0])) begin
          wait_chain_reg[cw]  <= 1'b0;
          force_chain_reg[cw] <= 1'b0;
        end

        // Skip a line that holds only the chain pointer
        if (rw_good && line_zero_reg[rw_line] && (rw_idx == cw[IDX_W-1:0])) begin
          head_reg[cw] <= ~head_reg[cw];
        end

        // Note the first list error
        if ((rw_fail || rw_chain_bad) && (rw_idx == cw[IDX_W-1:0]) && !fetch_err_reg[cw]) begin
          fetch_err_reg[cw] <= 1'b1;
          status_reg[cw]    <= rw_fail ? `SMB_ST_DATA_XFER_ERROR : `SMB_ST_PRP_OFFSET;
        end

        // Send a page
        if (page_prp_fire && page_grant[cw]) begin
          if (page_final || page_err) begin
            active_reg[cw] <= 1'b0;
          end
          if (page_line_done) begin
            head_reg[cw] <= ~head_reg[cw];
          end
        end
        if (page_fire && page_meta && page_grant[cw]) begin
          meta_pend_reg[cw] <= 1'b0;
        end
        if (sgl_pick_fire && page_grant[cw] && sgl_pick_end) begin
          active_reg[cw] <= 1'b0;
        end

        // Stop at a bad list entry
        if (s1_stop && (s1_idx == cw[IDX_W-1:0])) begin
          active_reg[cw] <= 1'b0;
        end
      end
    end
  end

  // Load walker fields, not reset
  always @(posedge clk) begin
    for (lw = 0; lw < N; lw = lw + 1) begin
      if (walk_fire && (walk_idx == lw[IDX_W-1:0])) begin
        mptr_reg[lw] <= walk_mptr;
        meta_len_reg[lw] <= walk_meta_len;
        total_end_reg[lw] <= walk_total_end;
        prp1_reg[lw] <= walk_prp1;
        prp2_reg[lw] <= walk_xfer[`SMB_XF_PRP2];
        tag_reg[lw] <= walk_xfer[`SMB_XF_TAG];
        qid_reg[lw] <= walk_xfer[`SMB_XF_QID];
        pos_reg[lw]  <= walk_sgl ? {{(POS_W - `SMB_BYTES_W) {1'b0}}, walk_xfer[`SMB_XF_OFFSET]} : walk_start_pos;
        end_reg[lw] <= walk_end_pos;
        offset_reg[lw] <= walk_xfer[`SMB_XF_OFFSET];
        bytes_reg[lw] <= walk_bytes;
      end
      if (rewalk_pick[lw]) begin
        pos_reg[lw] <= rewalk_sgl ? {{(POS_W - `SMB_BYTES_W) {1'b0}}, rewalk_from} : rewalk_prp_pos;
      end

      if (setup_valid_reg && (setup_idx_reg == lw[IDX_W-1:0])) begin
        fetch_left_reg[lw] <= setup_move_left;
        chain_left_reg[lw] <= setup_entries - setup_first_entry;
        chain_skip_reg[lw] <= setup_skip ? setup_chain_skip : 9'd0;
        if (setup_skip) begin
          fetch_addr_reg[lw]  <= {setup_prp2[63:12], LAST_LINE};
          fetch_first_reg[lw] <= 3'd7;
        end else begin
          fetch_addr_reg[lw]  <= {setup_prp2[63:12], setup_slot[8:3]};
          fetch_first_reg[lw] <= setup_slot[2:0];
        end
      end

      if (fetch_issue && (fetch_idx == lw[IDX_W-1:0])) begin
        fetch_left_reg[lw] <= fetch_left - {4'd0, fetch_count};
        chain_left_reg[lw] <= fetch_chain_left - {4'd0, fetch_count};
        if (!fetch_chain) begin
          fetch_addr_reg[lw]  <= fetch_new_addr + 1'b1;
          fetch_first_reg[lw] <= 3'd0;
        end
      end

      if (rw_chain && (rw_idx == lw[IDX_W-1:0])) begin
        fetch_addr_reg[lw]  <= {rw_chain_entry[63:12], rw_skip[8:3]};
        fetch_first_reg[lw] <= rw_skip[2:0];
      end

      if (page_prp_fire && page_grant[lw]) begin
        pos_reg[lw] <= page_pos_next;
      end
      if (sgl_pick_fire && page_grant[lw] && !sgl_pick_meta) begin
        pos_reg[lw] <= page_pos + {{(POS_W - 13) {1'b0}}, sgl_pick_len};
      end
    end
  end

  // Free a used line, and a line that holds only the chain pointer
  reg [LINES-1:0] list_free;

  always @(*) begin
    for (dl = 0; dl < LINES; dl = dl + 1) begin
      list_free[dl] = (page_prp_fire && page_line_done && (page_line == dl[IDX_W:0])) ||
          (rw_good && line_zero_reg[dl] && (rw_line == dl[IDX_W:0]));
    end
  end

  // Load list line fields, not reset
  always @(posedge clk) begin
    for (dl = 0; dl < LINES; dl = dl + 1) begin
      if (fetch_issue && (fr_line == dl[IDX_W:0])) begin
        line_next_reg[dl]  <= fetch_first;
        line_last_reg[dl]  <= fetch_last;
        line_chain_reg[dl] <= fetch_chain;
        line_zero_reg[dl]  <= (fetch_count == 4'd0);
      end
      if (page_prp_fire && page_use_list && !page_err && (page_line == dl[IDX_W:0])) begin
        line_next_reg[dl] <= line_next_reg[dl] + 1'b1;
      end
    end
  end

  // Fetch list and segment lines through one port
  wire [`SMB_EV_W-1:0] line_ev_data;
  wire [        N-1:0] seg_want;
  wire [    IDX_W-1:0] seg_idx;
  wire [  LADDR_W-1:0] seg_next_addr;
  wire                 seg_issue;
  wire                 seg_good;
  wire                 seg_fail;
  wire [    LINES-1:0] seg_free;
  wire [        N-1:0] seg_clear;

  smb_dptr_line #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_line (
      .clk           (clk),
      .rst_n         (rst_n),
      .qsc_stop      (qsc_stop),
      .qsc_clear     (qsc_clear),
      .live          (active_reg),
      .seg_walk      (sgl_reg),
      .line_clear    (walk_pick | seg_clear),
      .line_free     (list_free | seg_free),
      .line_valid    (line_valid),
      .line_empty    (line_empty),
      .line_bad      (line_bad),
      .line_pending  (line_pending),
      .list_want     (fetch_want),
      .list_idx      (fetch_idx),
      .list_next_addr(fetch_new_addr),
      .list_issue    (fetch_issue),
      .seg_want      (seg_want),
      .seg_idx       (seg_idx),
      .seg_next_addr (seg_next_addr),
      .seg_issue     (seg_issue),
      .fr_valid      (fr_valid),
      .fr_ready      (fr_ready),
      .fr_addr       (fr_addr),
      .fr_line       (fr_line),
      .rw_valid      (rw_valid),
      .rw_line       (rw_line),
      .rw_error      (rw_error),
      .list_good     (rw_good),
      .list_fail     (rw_fail),
      .seg_good      (seg_good),
      .seg_fail      (seg_fail),
      .ev_valid      (ev_valid),
      .ev_data       (line_ev_data)
  );

  // Walk SGL descriptors
  wire [IDX_W-1:0] sgl1_idx;

  smb_dptr_sgl #(
      .N        (N),
      .IDX_W    (IDX_W),
      .BUCKET_OK(BUCKET_OK)
  ) u_sgl (
      .clk            (clk),
      .rst_n          (rst_n),
      .qsc_clear      (qsc_clear),
      .start_valid    ((walk_fire && walk_sgl) || (rewalk_fire && rewalk_sgl)),
      .start_idx      (rewalk_fire ? rewalk_idx_reg : walk_idx),
      .start_meta     (walk_meta_sgl && !rewalk_fire),
      .start_mptr     (walk_mptr[63:3]),
      .start_offset   (rewalk_fire ? rewalk_from : walk_xfer[`SMB_XF_OFFSET]),
      .start_bytes    (rewalk_fire ? rewalk_bytes : walk_bytes),
      .start_meta_len (walk_meta_len),
      .live           (active_reg),
      .sgl1_idx       (sgl1_idx),
      .sgl1_desc      ({prp2_reg[sgl1_idx], prp1_reg[sgl1_idx]}),
      .head_valid     (sgl_head_valid),
      .busy           (sgl_busy),
      .pick_idx       (page_idx),
      .pick_fire      (sgl_pick_fire),
      .pick_addr      (sgl_pick_addr),
      .pick_len       (sgl_pick_len),
      .pick_last      (sgl_pick_last),
      .pick_err       (sgl_pick_err),
      .pick_status    (sgl_pick_status),
      .pick_bucket    (sgl_pick_bucket),
      .pick_meta      (sgl_pick_meta),
      .fetch_want     (seg_want),
      .fetch_idx      (seg_idx),
      .fetch_next_addr(seg_next_addr),
      .fetch_issue    (seg_issue),
      .line_valid     (line_valid),
      .line_bad       (line_bad),
      .line_free      (seg_free),
      .line_clear     (seg_clear),
      .rw_good        (seg_good),
      .rw_fail        (seg_fail),
      .rw_line        (rw_line),
      .rw_data        (rw_data)
  );

  // Name the command in a line read event
  reg [`SMB_QID_W-1:0] ev_qid_reg;
  reg [`SMB_TAG_W-1:0] ev_tag_reg;
  reg [ `SMB_EV_W-1:0] ev_full;

  always @(posedge clk) begin
    if (rw_valid) begin
      ev_qid_reg <= qid_reg[rw_idx];
      ev_tag_reg <= tag_reg[rw_idx];
    end
  end

  always @(*) begin
    ev_full              = line_ev_data;
    ev_full[`SMB_EV_QID] = ev_qid_reg;
    ev_full[`SMB_EV_TAG] = ev_tag_reg;
  end

  assign ev_data = ev_full;

endmodule
