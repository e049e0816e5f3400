// Host-to-device stream array and host reads

`include "smb_defs.vh"

module smb_h2d_streams (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Command start
    input  wire                     start,
    input  wire [`SMB_STREAM_W-1:0] start_stream,
    input  wire [              5:0] start_lane,
    input  wire [ `SMB_BYTES_W-1:0] start_bytes,
    input  wire                     start_host,
    input  wire                     start_lba4k,
    input  wire                     start_tuple16,
    input  wire                     start_sector,
    output wire [ `SMB_NSTREAM-1:0] stream_ready,

    // Command state from the slots
    input  wire [              `SMB_NSTREAM-1:0] s_open_failed,
    output wire [              `SMB_NSTREAM-1:0] s_fail_valid,
    output wire [`SMB_NSTREAM*`SMB_STATUS_W-1:0] s_fail_status,
    output wire [              `SMB_NSTREAM-1:0] s_close_valid,
    output wire [            `SMB_NSTREAM*7-1:0] s_close_end,

    // Walker pages
    output wire [ `SMB_NSTREAM-1:0] pg_room,
    input  wire                     pg_valid,
    output wire [ `SMB_NSTREAM-1:0] pg_ready,
    input  wire [`SMB_STREAM_W-1:0] pg_stream,
    input  wire [    `SMB_PG_W-1:0] pg_data,

    // Walker restarts
    output wire [ `SMB_NSTREAM-1:0] rewalk_valid,
    output wire [`SMB_REWALK_W-1:0] rewalk_offset,
    input  wire [ `SMB_NSTREAM-1:0] rewalk_done,

    // Host reads
    output wire                    ar_valid,
    input  wire                    ar_ready,
    output wire [  `SMB_MID_W-1:0] ar_id,
    output wire [`SMB_HADDR_W-1:0] ar_addr,
    output wire [  `SMB_LEN_W-1:0] ar_len,

    // Registered beats
    input wire                     beat_valid,
    input wire [`SMB_STREAM_W-1:0] beat_stream,
    input wire                     beat_error,
    input wire                     beat_last,

    // Beat handling per stream
    output wire [  `SMB_NSTREAM-1:0] s_accept,
    output wire [  `SMB_NSTREAM-1:0] s_write,
    output wire [`SMB_NSTREAM*6-1:0] s_entry,
    output wire [`SMB_NSTREAM*6-1:0] s_lo,
    output wire [`SMB_NSTREAM*6-1:0] s_fill,
    output wire [  `SMB_NSTREAM-1:0] s_complete,
    output wire [  `SMB_NSTREAM-1:0] s_meta,
    output wire [  `SMB_NSTREAM-1:0] s_meta_high,
    output wire [  `SMB_NSTREAM-1:0] s_meta_accept,
    output wire [  `SMB_NSTREAM-1:0] s_meta_load,
    output wire [  `SMB_NSTREAM-1:0] s_commit,
    output wire [  `SMB_NSTREAM-1:0] s_commit_sector,
    output wire [  `SMB_NSTREAM-1:0] s_rollback,
    output wire [  `SMB_NSTREAM-1:0] s_discard,

    // Metadata checks
    input wire [ `SMB_NSTREAM-1:0] tuple_room,
    input wire [ `SMB_NSTREAM-1:0] check_fail,
    input wire [`SMB_STATUS_W-1:0] check_status,

    // Events
    output wire [`SMB_NSTREAM-1:0] s_ev_valid,
    output wire [`SMB_NSTREAM*8-1:0] s_ev_code,
    output wire [`SMB_NSTREAM*32-1:0] s_ev_info,

    // Staging pointers
    input  wire [`SMB_NSTREAM*7-1:0] s_rd_ptr,
    output wire [`SMB_NSTREAM*7-1:0] s_wr_ptr,
    output wire [`SMB_NSTREAM*7-1:0] s_boundary_ptr,
    output wire [  `SMB_NSTREAM-1:0] s_busy
);

  wire [             `SMB_NSTREAM-1:0] s_request_valid;
  wire [`SMB_NSTREAM*`SMB_HADDR_W-1:0] s_request_addr;
  wire [  `SMB_NSTREAM*`SMB_LEN_W-1:0] s_request_len;
  wire [             `SMB_NSTREAM-1:0] s_issue;

  // Offer pages on the room bits, which are low after reset
  assign pg_ready = pg_room;

  genvar g;
  generate
    for (g = 0; g < `SMB_NSTREAM; g = g + 1) begin : g_stream
      smb_h2d_stream u_stream (
          .clk               (clk),
          .rst_n             (rst_n),
          .clear             (qsc_clear),
          .stop              (qsc_stop),
          .start_valid       (start && (start_stream == g)),
          .start_ready       (stream_ready[g]),
          .start_lane        (start_lane),
          .start_bytes       (start_bytes),
          .start_host        (start_host),
          .start_lba4k       (start_lba4k),
          .start_tuple16     (start_tuple16),
          .start_sector      (start_sector),
          .open_failed       (s_open_failed[g]),
          .fail_valid        (s_fail_valid[g]),
          .fail_status       (s_fail_status[g*`SMB_STATUS_W+:`SMB_STATUS_W]),
          .close_valid       (s_close_valid[g]),
          .close_end         (s_close_end[g*7+:7]),
          .pg_valid          (pg_valid && pg_ready[g] && (pg_stream == g)),
          .pg_data           (pg_data),
          .pg_room           (pg_room[g]),
          .rewalk_valid      (rewalk_valid[g]),
          .rewalk_offset     (rewalk_offset[g*`SMB_BYTES_W+:`SMB_BYTES_W]),
          .rewalk_done       (rewalk_done[g]),
          .cand_valid        (s_request_valid[g]),
          .cand_addr         (s_request_addr[g*`SMB_HADDR_W+:`SMB_HADDR_W]),
          .cand_len          (s_request_len[g*`SMB_LEN_W+:`SMB_LEN_W]),
          .issue             (s_issue[g]),
          .beat_valid        (beat_valid && (beat_stream == g)),
          .beat_error        (beat_error),
          .beat_last         (beat_last),
          .beat_accept       (s_accept[g]),
          .beat_write        (s_write[g]),
          .beat_entry        (s_entry[g*6+:6]),
          .beat_lo           (s_lo[g*6+:6]),
          .beat_fill         (s_fill[g*6+:6]),
          .beat_complete     (s_complete[g]),
          .beat_meta         (s_meta[g]),
          .beat_meta_high    (s_meta_high[g]),
          .meta_accept       (s_meta_accept[g]),
          .meta_load         (s_meta_load[g]),
          .beat_commit       (s_commit[g]),
          .beat_commit_sector(s_commit_sector[g]),
          .beat_rollback     (s_rollback[g]),
          .discard           (s_discard[g]),
          .tuple_room        (tuple_room[g]),
          .check_fail        (check_fail[g]),
          .check_status      (check_status),
          .ev_valid          (s_ev_valid[g]),
          .ev_code           (s_ev_code[g*8+:8]),
          .ev_info           (s_ev_info[g*32+:32]),
          .rd_ptr            (s_rd_ptr[g*7+:7]),
          .wr_ptr            (s_wr_ptr[g*7+:7]),
          .bnd_ptr           (s_boundary_ptr[g*7+:7]),
          .busy              (s_busy[g])
      );
    end
  endgenerate

  // Host read arbitration
  reg                     ar_valid_reg;
  reg  [  `SMB_MID_W-1:0] ar_id_reg;
  reg  [`SMB_HADDR_W-1:0] ar_addr_reg;
  reg  [  `SMB_LEN_W-1:0] ar_len_reg;
  wire                    ar_load = !ar_valid_reg || ar_ready;
  wire                    ar_pick_valid;
  wire [`SMB_NSTREAM-1:0] ar_pick_grant;
  wire [             2:0] ar_pick_idx;

  smb_rr_pick #(
      .N    (`SMB_NSTREAM),
      .IDX_W(3)
  ) u_ar_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (s_request_valid),
      .advance    (ar_load),
      .grant_valid(ar_pick_valid),
      .grant      (ar_pick_grant),
      .grant_idx  (ar_pick_idx)
  );

  assign s_issue = ar_load ? ar_pick_grant : {`SMB_NSTREAM{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      ar_valid_reg <= 1'b0;
      ar_id_reg    <= `SMB_ID_H2D0;
      ar_addr_reg  <= {`SMB_HADDR_W{1'b0}};
      ar_len_reg   <= {`SMB_LEN_W{1'b0}};
    end else if (ar_load) begin
      ar_valid_reg <= ar_pick_valid;
      if (ar_pick_valid) begin
        ar_id_reg   <= `SMB_ID_H2D0 | {2'b00, ar_pick_idx};
        ar_addr_reg <= s_request_addr[{ar_pick_idx, 6'd0}+:`SMB_HADDR_W];
        ar_len_reg  <= s_request_len[{ar_pick_idx, 3'd0}+:`SMB_LEN_W];
      end
    end
  end

  assign ar_valid = ar_valid_reg;
  assign ar_id    = ar_id_reg;
  assign ar_addr  = ar_addr_reg;
  assign ar_len   = ar_len_reg;

endmodule
