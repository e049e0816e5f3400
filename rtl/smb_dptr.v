// PRP and SGL walkers

`include "smb_defs.vh"

module smb_dptr (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Write walkers, one per stream
    input  wire                     h2d_walk_valid,
    output wire [ `SMB_NSTREAM-1:0] h2d_walk_ready,
    input  wire [`SMB_STREAM_W-1:0] h2d_walk_stream,
    input  wire [    `SMB_XF_W-1:0] h2d_walk_xfer,
    input  wire [ `SMB_NSTREAM-1:0] h2d_pg_room,
    output wire                     h2d_pg_valid,
    input  wire [ `SMB_NSTREAM-1:0] h2d_pg_ready,
    output wire [`SMB_STREAM_W-1:0] h2d_pg_stream,
    output wire [    `SMB_PG_W-1:0] h2d_pg_data,

    // Write walker restarts
    input  wire [ `SMB_NSTREAM-1:0] h2d_rewalk_valid,
    input  wire [`SMB_REWALK_W-1:0] h2d_rewalk_offset,
    output wire [ `SMB_NSTREAM-1:0] h2d_rewalk_done,

    // Read walkers, one per context
    input  wire                  d2h_walk_valid,
    output wire [ `SMB_NCTX-1:0] d2h_walk_ready,
    input  wire [`SMB_CTX_W-1:0] d2h_walk_ctx,
    input  wire [ `SMB_XF_W-1:0] d2h_walk_xfer,
    input  wire [ `SMB_NCTX-1:0] d2h_pg_room,
    output wire                  d2h_pg_valid,
    input  wire [ `SMB_NCTX-1:0] d2h_pg_ready,
    output wire [`SMB_CTX_W-1:0] d2h_pg_ctx,
    output wire [ `SMB_PG_W-1:0] d2h_pg_data,

    // List reads
    output wire                    ar_valid,
    input  wire                    ar_ready,
    output wire [  `SMB_MID_W-1:0] ar_id,
    output wire [`SMB_HADDR_W-1:0] ar_addr,
    output wire [  `SMB_LEN_W-1:0] ar_len,
    input  wire                    r_valid,
    input  wire [ `SMB_DATA_W-1:0] r_data,
    input  wire                    r_last,
    input  wire [             1:0] r_resp,
    input  wire                    r_poison,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

  localparam integer TRACK_W = 5;
  localparam integer TRACK_DEPTH = 32;
  localparam integer TRACK_PTR_W = 5;

  wire [TRACK_PTR_W:0] track_count;
  wire track_in_ready;
  wire rw_error = r_poison || (r_resp == `SMB_RESP_SLVERR) || (r_resp == `SMB_RESP_DECERR);

  // Write walkers
  wire h2d_fr_valid;
  wire h2d_fr_ready;
  wire [`SMB_HADDR_W-1:0] h2d_fr_addr;
  wire [`SMB_STREAM_W:0] h2d_fr_line;
  wire h2d_rw_valid;
  wire h2d_ev_valid;
  wire [`SMB_EV_W-1:0] h2d_ev_data;
  wire h2d_pending;

  // Read walkers
  wire d2h_fr_valid;
  wire d2h_fr_ready;
  wire [`SMB_HADDR_W-1:0] d2h_fr_addr;
  wire [`SMB_CTX_W:0] d2h_fr_line;
  wire d2h_rw_valid;
  wire d2h_ev_valid;
  wire [`SMB_EV_W-1:0] d2h_ev_data;
  wire d2h_pending;
  wire [`SMB_NCTX-1:0] d2h_rewalk_done;

  // Outstanding list reads, returned in order on one ID
  wire track_out_valid;
  wire [TRACK_W-1:0] track_out;

  smb_dptr_walk #(
      .N        (`SMB_NSTREAM),
      .IDX_W    (`SMB_STREAM_W),
      .BUCKET_OK(0)
  ) u_h2d (
      .clk          (clk),
      .rst_n        (rst_n),
      .qsc_stop     (qsc_stop),
      .qsc_clear    (qsc_clear),
      .walk_valid   (h2d_walk_valid),
      .walk_ready   (h2d_walk_ready),
      .walk_idx     (h2d_walk_stream),
      .walk_xfer    (h2d_walk_xfer),
      .rewalk_valid (h2d_rewalk_valid),
      .rewalk_offset(h2d_rewalk_offset),
      .rewalk_done  (h2d_rewalk_done),
      .pg_room      (h2d_pg_room),
      .pg_valid     (h2d_pg_valid),
      .pg_ready     (h2d_pg_ready),
      .pg_idx       (h2d_pg_stream),
      .pg_data      (h2d_pg_data),
      .fr_valid     (h2d_fr_valid),
      .fr_ready     (h2d_fr_ready),
      .fr_addr      (h2d_fr_addr),
      .fr_line      (h2d_fr_line),
      .rw_valid     (h2d_rw_valid),
      .rw_line      (track_out[`SMB_STREAM_W:0]),
      .rw_data      (r_data),
      .rw_error     (rw_error),
      .ev_valid     (h2d_ev_valid),
      .ev_data      (h2d_ev_data),
      .pending      (h2d_pending)
  );

  smb_dptr_walk #(
      .N        (`SMB_NCTX),
      .IDX_W    (`SMB_CTX_W),
      .BUCKET_OK(1)
  ) u_d2h (
      .clk          (clk),
      .rst_n        (rst_n),
      .qsc_stop     (qsc_stop),
      .qsc_clear    (qsc_clear),
      .walk_valid   (d2h_walk_valid),
      .walk_ready   (d2h_walk_ready),
      .walk_idx     (d2h_walk_ctx),
      .walk_xfer    (d2h_walk_xfer),
      .rewalk_valid ({`SMB_NCTX{1'b0}}),
      .rewalk_offset({`SMB_NCTX * `SMB_BYTES_W{1'b0}}),
      .rewalk_done  (d2h_rewalk_done),
      .pg_room      (d2h_pg_room),
      .pg_valid     (d2h_pg_valid),
      .pg_ready     (d2h_pg_ready),
      .pg_idx       (d2h_pg_ctx),
      .pg_data      (d2h_pg_data),
      .fr_valid     (d2h_fr_valid),
      .fr_ready     (d2h_fr_ready),
      .fr_addr      (d2h_fr_addr),
      .fr_line      (d2h_fr_line),
      .rw_valid     (d2h_rw_valid),
      .rw_line      (track_out[`SMB_CTX_W:0]),
      .rw_data      (r_data),
      .rw_error     (rw_error),
      .ev_valid     (d2h_ev_valid),
      .ev_data      (d2h_ev_data),
      .pending      (d2h_pending)
  );

  // Alternate list reads between the groups
  reg                     ar_valid_reg;
  reg  [`SMB_HADDR_W-1:0] ar_addr_reg;
  reg  [     TRACK_W-1:0] ar_track_reg;
  reg                     prefer_d2h_reg;

  wire                    ar_free = !ar_valid_reg || ar_ready;
  wire                    grant_d2h = d2h_fr_valid && (!h2d_fr_valid || prefer_d2h_reg);
  wire                    grant_h2d = h2d_fr_valid && !grant_d2h;
  wire                    ar_open = ar_free && !qsc_stop && track_in_ready;
  wire                    ar_load = ar_open && (grant_h2d || grant_d2h);

  assign h2d_fr_ready = ar_open && grant_h2d;
  assign d2h_fr_ready = ar_open && grant_d2h;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      ar_valid_reg   <= 1'b0;
      prefer_d2h_reg <= 1'b0;
    end else begin
      if (ar_load) begin
        ar_valid_reg   <= 1'b1;
        prefer_d2h_reg <= grant_h2d;
      end else if (ar_ready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_addr_reg  <= grant_d2h ? d2h_fr_addr : h2d_fr_addr;
      ar_track_reg <= grant_d2h ? {1'b1, 1'b0, d2h_fr_line} : {1'b0, h2d_fr_line};
    end
  end

  assign ar_valid = ar_valid_reg;
  assign ar_id    = `SMB_ID_LIST;
  assign ar_addr  = ar_addr_reg;
  assign ar_len   = {`SMB_LEN_W{1'b0}};

  // Track each read until its beat returns
  smb_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(TRACK_DEPTH),
      .PTR_W(TRACK_PTR_W)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (qsc_clear),
      .in_valid (ar_valid_reg && ar_ready),
      .in_ready (track_in_ready),
      .in_data  (ar_track_reg),
      .out_valid(track_out_valid),
      .out_ready(r_valid && r_last),
      .out_data (track_out),
      .count    (track_count)
  );

  // Route the returned line
  assign h2d_rw_valid = r_valid && track_out_valid && !track_out[TRACK_W-1];
  assign d2h_rw_valid = r_valid && track_out_valid && track_out[TRACK_W-1];

  // Merge events, one return per cycle
  assign ev_valid = h2d_ev_valid || d2h_ev_valid;
  assign ev_data = d2h_ev_valid ? d2h_ev_data : h2d_ev_data;

  // Read walkers never restart
  wire unused_ok = &{1'b0, d2h_rewalk_done};

  // Report idle with no list read outstanding
  assign idle = !ar_valid_reg && (track_count == {(TRACK_PTR_W + 1) {1'b0}}) && !h2d_pending && !d2h_pending;

endmodule
