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

    // Copy list walker
    input  wire                 cp_walk_valid,
    output wire                 cp_walk_ready,
    input  wire [`SMB_XF_W-1:0] cp_walk_xfer,
    input  wire                 cp_pg_room,
    output wire                 cp_pg_valid,
    input  wire                 cp_pg_ready,
    output wire [`SMB_PG_W-1:0] cp_pg_data,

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

  // Copy list walker
  wire cp_fr_valid;
  wire cp_fr_ready;
  wire [`SMB_HADDR_W-1:0] cp_fr_addr;
  wire [1:0] cp_fr_line;
  wire cp_rw_valid;
  wire cp_ev_valid;
  wire [`SMB_EV_W-1:0] cp_ev_data;
  wire cp_pending;
  wire [1:0] cp_walk_free;
  wire [1:0] cp_rewalk_done;
  wire cp_pg_idx;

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

  // Walk a Copy's range list as a Read walks its data, without metadata
  // The group is built for two walkers and only walker 0 is used, because the walker
  // modules index their list lines by walker and need a power-of-two count.
  wire [`SMB_XF_W-1:0] cp_walk_plain = {
    cp_walk_xfer[`SMB_XF_W-1:`SMB_XF_META+1], 1'b0, cp_walk_xfer[`SMB_XF_META-1:0]
  };

  smb_dptr_walk #(
      .N        (2),
      .IDX_W    (1),
      .BUCKET_OK(0)
  ) u_cp (
      .clk          (clk),
      .rst_n        (rst_n),
      .qsc_stop     (qsc_stop),
      .qsc_clear    (qsc_clear),
      .walk_valid   (cp_walk_valid),
      .walk_ready   (cp_walk_free),
      .walk_idx     (1'b0),
      .walk_xfer    (cp_walk_plain),
      .rewalk_valid (2'b00),
      .rewalk_offset({2 * `SMB_BYTES_W{1'b0}}),
      .rewalk_done  (cp_rewalk_done),
      .pg_room      ({1'b0, cp_pg_room}),
      .pg_valid     (cp_pg_valid),
      .pg_ready     ({1'b0, cp_pg_ready}),
      .pg_idx       (cp_pg_idx),
      .pg_data      (cp_pg_data),
      .fr_valid     (cp_fr_valid),
      .fr_ready     (cp_fr_ready),
      .fr_addr      (cp_fr_addr),
      .fr_line      (cp_fr_line),
      .rw_valid     (cp_rw_valid),
      .rw_line      (track_out[1:0]),
      .rw_data      (r_data),
      .rw_error     (rw_error),
      .ev_valid     (cp_ev_valid),
      .ev_data      (cp_ev_data),
      .pending      (cp_pending)
  );

  // Take list reads from the groups in turn
  reg                     ar_valid_reg;
  reg  [`SMB_HADDR_W-1:0] ar_addr_reg;
  reg  [     TRACK_W-1:0] ar_track_reg;

  wire                    ar_free = !ar_valid_reg || ar_ready;
  wire                    ar_open = ar_free && !qsc_stop && track_in_ready;
  wire                    group_any;
  wire [             2:0] group_grant;
  wire [             1:0] group_idx;
  wire                    ar_load = ar_open && group_any;
  wire                    grant_h2d = group_grant[0];
  wire                    grant_d2h = group_grant[1];
  wire                    grant_cp = group_grant[2];

  smb_rr_pick #(
      .N    (3),
      .IDX_W(2)
  ) u_group_pick (
      .clk        (clk),
      .rst_n      (rst_n && !qsc_clear),
      .req        ({cp_fr_valid, d2h_fr_valid, h2d_fr_valid}),
      .advance    (ar_load),
      .grant_valid(group_any),
      .grant      (group_grant),
      .grant_idx  (group_idx)
  );

  assign h2d_fr_ready  = ar_open && grant_h2d;
  assign d2h_fr_ready  = ar_open && grant_d2h;
  assign cp_fr_ready   = ar_open && grant_cp;
  assign cp_walk_ready = cp_walk_free[0];

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      ar_valid_reg <= 1'b0;
    end else begin
      if (ar_load) begin
        ar_valid_reg <= 1'b1;
      end else if (ar_ready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  // Mark each line read with its group: h2d 0, d2h 10 and Copy 110 in the top bits
  always @(posedge clk) begin
    if (ar_load) begin
      case (1'b1)
        grant_cp: begin
          ar_addr_reg  <= cp_fr_addr;
          ar_track_reg <= {3'b110, cp_fr_line};
        end
        grant_d2h: begin
          ar_addr_reg  <= d2h_fr_addr;
          ar_track_reg <= {2'b10, d2h_fr_line};
        end
        default: begin
          ar_addr_reg  <= h2d_fr_addr;
          ar_track_reg <= {1'b0, h2d_fr_line};
        end
      endcase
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
  assign d2h_rw_valid = r_valid && track_out_valid && (track_out[TRACK_W-1-:2] == 2'b10);
  assign cp_rw_valid = r_valid && track_out_valid && (track_out[TRACK_W-1-:2] == 2'b11);

  // Merge events, one return per cycle
  assign ev_valid = h2d_ev_valid || d2h_ev_valid || cp_ev_valid;
  assign ev_data = cp_ev_valid ? cp_ev_data : (d2h_ev_valid ? d2h_ev_data : h2d_ev_data);

  // Read walkers never restart, the Copy group uses one walker, and Copy has no metadata
  wire unused_ok = &{
    1'b0,
    d2h_rewalk_done,
    cp_rewalk_done,
    cp_walk_free[1],
    cp_pg_idx,
    group_idx,
    cp_walk_xfer[`SMB_XF_META]
  };

  // Report idle with no list read outstanding and no page under way
  assign idle = !ar_valid_reg && (track_count == {(TRACK_PTR_W + 1) {1'b0}}) && !h2d_pending &&
      !d2h_pending && !cp_pending;

endmodule
