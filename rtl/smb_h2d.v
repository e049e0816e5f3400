// Host-to-device streams and staging

`include "smb_defs.vh"

module smb_h2d (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire [`SMB_DADDR_W-1:0] data_base,
    input wire [`SMB_DADDR_W-1:0] meta_base,
    input wire                    urgent_active,
    input wire [     `SMB_NQ-1:0] sq_deleting,

    // Stop of one command by tag
    input wire                     stop_valid,
    input wire [   `SMB_TAG_W-1:0] stop_tag,
    input wire [`SMB_STATUS_W-1:0] stop_status,

    // Write commands and firmware moves
    input  wire                 h2dq_valid,
    output wire                 h2dq_ready,
    input  wire [`SMB_XF_W-1:0] h2dq_xfer,

    // Walkers
    output wire                     walk_valid,
    input  wire [ `SMB_NSTREAM-1:0] walk_ready,
    output wire [`SMB_STREAM_W-1:0] walk_stream,
    output wire [    `SMB_XF_W-1:0] walk_xfer,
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
    input  wire                    r_valid,
    input  wire [  `SMB_MID_W-1:0] r_id,
    input  wire [ `SMB_DATA_W-1:0] r_data,
    input  wire                    r_last,
    input  wire [             1:0] r_resp,
    input  wire                    r_poison,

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

    // Credit
    output wire                  crd_rsv_valid,
    input  wire                  crd_rsv_ready,
    output wire [`SMB_BLK_W-1:0] crd_rsv_blocks,
    output wire                  crd_use_valid,
    output wire                  crd_free_valid,
    output wire [`SMB_BLK_W-1:0] crd_free_blocks,

    // Data-done descriptors
    output wire                     dd_valid,
    input  wire                     dd_ready,
    output wire [   `SMB_TAG_W-1:0] dd_tag,
    output wire [   `SMB_BLK_W-1:0] dd_blocks,
    output wire [`SMB_STATUS_W-1:0] dd_status,

    // Join event
    output wire                     done_valid,
    output wire [   `SMB_TAG_W-1:0] done_tag,
    output wire [`SMB_STATUS_W-1:0] done_status,
    output wire                     done_move,

    // Status
    output wire                 ev_valid,
    output wire [`SMB_EV_W-1:0] ev_data,
    output wire                 idle
);

  localparam NSLOT = 32;

  // Copy the data base
  // The setting is static while the controller runs, so a copy a cycle late takes
  // the port delay off the drain address adders.
  reg [`SMB_DADDR_W-1:0] data_base_reg;

  always @(posedge clk) begin
    data_base_reg <= data_base;
  end

  // Hold the readies low until the first cycle after reset
  // The intake ready is a function of registers alone, so rst_n has no path to it.
  reg run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  // Intake
  wire [`SMB_NSTREAM*3-1:0] alloc_ptr;
  wire [`SMB_NSTREAM*3-1:0] done_ptr;
  wire [  `SMB_NSTREAM-1:0] stream_ready;
  wire                      start;
  wire                      in_move;
  wire [  `SMB_BYTES_W-1:0] in_offset;
  wire [  `SMB_BYTES_W-1:0] in_bytes;
  wire                      in_pi;
  wire                      in_host;
  wire                      in_tuples;
  wire                      in_tuple16;
  wire [               8:0] in_sectors;
  wire [    `SMB_BLK_W-1:0] in_blocks;
  wire [    `SMB_BLK_W-1:0] in_slot_blocks;
  wire [               5:0] in_last_lane;
  wire                      in_stopped;
  wire [ `SMB_STATUS_W-1:0] in_stopped_status;

  smb_h2d_intake u_intake (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run_reg),
      .qsc_stop         (qsc_stop),
      .qsc_clear        (qsc_clear),
      .urgent_active    (urgent_active),
      .stop_valid       (stop_valid),
      .stop_tag         (stop_tag),
      .stop_status      (stop_status),
      .h2dq_valid       (h2dq_valid),
      .h2dq_ready       (h2dq_ready),
      .h2dq_xfer        (h2dq_xfer),
      .stream_ready     (stream_ready),
      .alloc_ptr        (alloc_ptr),
      .done_ptr         (done_ptr),
      .crd_rsv_valid    (crd_rsv_valid),
      .crd_rsv_ready    (crd_rsv_ready),
      .crd_rsv_blocks   (crd_rsv_blocks),
      .walk_valid       (walk_valid),
      .walk_ready       (walk_ready),
      .walk_stream      (walk_stream),
      .walk_xfer        (walk_xfer),
      .start            (start),
      .in_move          (in_move),
      .in_offset        (in_offset),
      .in_bytes         (in_bytes),
      .in_pi            (in_pi),
      .in_host          (in_host),
      .in_tuples        (in_tuples),
      .in_tuple16       (in_tuple16),
      .in_sectors       (in_sectors),
      .in_blocks        (in_blocks),
      .in_slot_blocks   (in_slot_blocks),
      .in_last_lane     (in_last_lane),
      .in_stopped       (in_stopped),
      .in_stopped_status(in_stopped_status)
  );

  // Returning beats, registered once
  reg                   beat_valid_reg;
  reg [            2:0] beat_stream_reg;
  reg [`SMB_DATA_W-1:0] beat_data_reg;
  reg                   beat_last_reg;
  reg                   beat_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= r_valid && (r_id[4:3] == 2'b01);
    end
  end

  always @(posedge clk) begin
    beat_stream_reg <= r_id[2:0];
    beat_data_reg   <= r_data;
    beat_last_reg   <= r_last;
    beat_error_reg  <= r_poison || r_resp[1];
  end

  // Streams
  wire [              `SMB_NSTREAM-1:0] s_fail_valid;
  wire [`SMB_NSTREAM*`SMB_STATUS_W-1:0] s_fail_status;
  wire [              `SMB_NSTREAM-1:0] s_close_valid;
  wire [            `SMB_NSTREAM*7-1:0] s_close_end;
  wire [              `SMB_NSTREAM-1:0] s_accept;
  wire [              `SMB_NSTREAM-1:0] s_write;
  wire [            `SMB_NSTREAM*6-1:0] s_entry;
  wire [            `SMB_NSTREAM*6-1:0] s_lo;
  wire [            `SMB_NSTREAM*6-1:0] s_fill;
  wire [              `SMB_NSTREAM-1:0] s_complete;
  wire [              `SMB_NSTREAM-1:0] s_commit;
  wire [              `SMB_NSTREAM-1:0] s_commit_sector;
  wire [              `SMB_NSTREAM-1:0] s_rollback;
  wire [              `SMB_NSTREAM-1:0] s_meta;
  wire [              `SMB_NSTREAM-1:0] s_meta_high;
  wire [              `SMB_NSTREAM-1:0] s_meta_accept;
  wire [              `SMB_NSTREAM-1:0] s_meta_load;
  wire [              `SMB_NSTREAM-1:0] check_fail;
  wire [             `SMB_STATUS_W-1:0] check_status;
  wire [              `SMB_NSTREAM-1:0] s_ev_valid;
  wire [            `SMB_NSTREAM*8-1:0] s_ev_code;
  wire [           `SMB_NSTREAM*32-1:0] s_ev_info;
  wire [            `SMB_NSTREAM*7-1:0] s_wr_ptr;
  wire [            `SMB_NSTREAM*7-1:0] s_boundary_ptr;
  wire [            `SMB_NSTREAM*7-1:0] s_rd_ptr;
  wire [              `SMB_NSTREAM-1:0] s_busy;
  wire [              `SMB_NSTREAM-1:0] s_open_failed;
  wire [              `SMB_NSTREAM-1:0] s_discard;
  wire [              `SMB_NSTREAM-1:0] tuple_room;
  wire [            `SMB_NSTREAM*6-1:0] tuple_boundary;

  smb_h2d_streams u_streams (
      .clk            (clk),
      .rst_n          (rst_n),
      .qsc_stop       (qsc_stop),
      .qsc_clear      (qsc_clear),
      .start          (start),
      .start_stream   (walk_stream),
      .start_lane     (in_offset[5:0]),
      .start_bytes    (in_bytes),
      .start_host     (in_host),
      .start_lba4k    (walk_xfer[`SMB_XF_LBA4K]),
      .start_tuple16  (in_tuple16),
      .start_sector   (in_host && (walk_xfer[`SMB_XF_PITYPE] != 2'd0)),
      .stream_ready   (stream_ready),
      .s_open_failed  (s_open_failed),
      .s_fail_valid   (s_fail_valid),
      .s_fail_status  (s_fail_status),
      .s_close_valid  (s_close_valid),
      .s_close_end    (s_close_end),
      .pg_room        (pg_room),
      .pg_valid       (pg_valid),
      .pg_ready       (pg_ready),
      .pg_stream      (pg_stream),
      .pg_data        (pg_data),
      .rewalk_valid   (rewalk_valid),
      .rewalk_offset  (rewalk_offset),
      .rewalk_done    (rewalk_done),
      .ar_valid       (ar_valid),
      .ar_ready       (ar_ready),
      .ar_id          (ar_id),
      .ar_addr        (ar_addr),
      .ar_len         (ar_len),
      .beat_valid     (beat_valid_reg),
      .beat_stream    (beat_stream_reg),
      .beat_error     (beat_error_reg),
      .beat_last      (beat_last_reg),
      .s_accept       (s_accept),
      .s_write        (s_write),
      .s_entry        (s_entry),
      .s_lo           (s_lo),
      .s_fill         (s_fill),
      .s_complete     (s_complete),
      .s_meta         (s_meta),
      .s_meta_high    (s_meta_high),
      .s_meta_accept  (s_meta_accept),
      .s_meta_load    (s_meta_load),
      .s_commit       (s_commit),
      .s_commit_sector(s_commit_sector),
      .s_rollback     (s_rollback),
      .s_discard      (s_discard),
      .tuple_room     (tuple_room),
      .check_fail     (check_fail),
      .check_status   (check_status),
      .s_ev_valid     (s_ev_valid),
      .s_ev_code      (s_ev_code),
      .s_ev_info      (s_ev_info),
      .s_rd_ptr       (s_rd_ptr),
      .s_wr_ptr       (s_wr_ptr),
      .s_boundary_ptr (s_boundary_ptr),
      .s_busy         (s_busy)
  );

  // Staging write side
  // A commit to a sector end leaves the carry checkpoint alone. The boundary then lies
  // between entries, where the carry is not used, or has not moved.
  wire                                  write_valid;
  wire [               `SMB_DATA_W-1:0] merged;
  wire [             `SMB_STREAM_W-1:0] commit_stream;
  wire [`SMB_NSTREAM*2*`SMB_DATA_W-1:0] host_blocks;
  wire [             `SMB_STREAM_W-1:0] load_stream;
  wire [               `SMB_DATA_W-1:0] ram_rd_data;
  wire                                  ram_rd_en;
  wire [         `SMB_STAGE_ADDR_W-1:0] ram_rd_addr;

  smb_h2d_stage u_stage (
      .clk          (clk),
      .beat_valid   (beat_valid_reg),
      .beat_stream  (beat_stream_reg),
      .beat_data    (beat_data_reg),
      .s_accept     (s_accept),
      .s_write      (s_write),
      .s_entry      (s_entry),
      .s_lo         (s_lo),
      .s_fill       (s_fill),
      .s_complete   (s_complete),
      .s_meta       (s_meta),
      .s_meta_high  (s_meta_high),
      .s_meta_accept(s_meta_accept),
      .s_meta_load  (s_meta_load),
      .s_commit     (s_commit & ~s_commit_sector),
      .s_rollback   (s_rollback),
      .write_valid  (write_valid),
      .merged       (merged),
      .commit_stream(commit_stream),
      .host_blocks  (host_blocks),
      .load_stream  (load_stream),
      .ram_rd_en    (ram_rd_en),
      .ram_rd_addr  (ram_rd_addr),
      .ram_rd_data  (ram_rd_data)
  );

  // Command slots
  wire [                  NSLOT-1:0] stop_hit;
  wire [           `SMB_NSTREAM-1:0] meta_head_valid;
  wire [           `SMB_NSTREAM-1:0] meta_head_failed;
  wire [           `SMB_NSTREAM-1:0] meta_head_closed;
  wire [`SMB_NSTREAM*`SMB_TAG_W-1:0] meta_head_tag;
  wire [         `SMB_NSTREAM*9-1:0] meta_head_rem;
  wire [         `SMB_NSTREAM*6-1:0] meta_head_block;
  wire [           `SMB_NSTREAM-1:0] meta_head_tuple16;
  wire [         `SMB_NSTREAM*2-1:0] meta_head_slot;
  wire [         `SMB_NSTREAM*6-1:0] meta_head_end;
  wire [           `SMB_NSTREAM-1:0] head_valid;
  wire [           `SMB_NSTREAM-1:0] head_failed;
  wire [           `SMB_NSTREAM-1:0] head_closed;
  wire [         `SMB_NSTREAM*7-1:0] head_end;
  wire [`SMB_NSTREAM*`SMB_TAG_W-1:0] head_tag;
  wire [        `SMB_NSTREAM*17-1:0] head_off;
  wire [        `SMB_NSTREAM*12-1:0] head_rem;
  wire [         `SMB_NSTREAM*6-1:0] head_lo;
  wire [         `SMB_NSTREAM*6-1:0] head_hi;
  wire [         `SMB_NSTREAM*2-1:0] head_slot;
  wire                               meta_take_valid;
  wire                               meta_drop_valid;
  wire [                        4:0] meta_drop_slot;
  wire [         `SMB_NSTREAM*4-1:0] slot_failed;
  wire                               slot_close_busy;
  wire [                        2:0] meta_take_stream;
  wire                               meta_take_skip;
  wire [                        3:0] meta_take_count;
  wire                               take_valid;
  wire [                        2:0] take_stream;
  wire                               take_skip;
  wire [                        6:0] take_beats;
  wire                               use_valid;
  wire [                        4:0] use_slot;
  wire                               ret_valid;
  wire [                        4:0] ret_slot;
  wire                               ret_err;
  wire                               skip_valid;
  wire [                        4:0] skip_slot;

  smb_h2d_slot u_slot (
      .clk              (clk),
      .rst_n            (rst_n),
      .qsc_stop         (qsc_stop),
      .qsc_clear        (qsc_clear),
      .sq_deleting      (sq_deleting),
      .stop_valid       (stop_valid),
      .stop_tag         (stop_tag),
      .stop_status      (stop_status),
      .stop_hit         (stop_hit),
      .start            (start),
      .in_stream        (walk_stream),
      .in_tag           (walk_xfer[`SMB_XF_TAG]),
      .in_qid           (walk_xfer[`SMB_XF_QID]),
      .in_move          (in_move),
      .in_offset        (in_offset),
      .in_bytes         (in_bytes),
      .in_tuples        (in_tuples),
      .in_tuple16       (in_tuple16),
      .in_sectors       (in_sectors),
      .in_blocks        (in_blocks),
      .in_slot_blocks   (in_slot_blocks),
      .in_last_lane     (in_last_lane),
      .in_stopped       (in_stopped),
      .in_stopped_status(in_stopped_status),
      .alloc_ptr        (alloc_ptr),
      .done_ptr         (done_ptr),
      .s_open_failed    (s_open_failed),
      .s_fail_valid     (s_fail_valid),
      .s_fail_status    (s_fail_status),
      .s_close_valid    (s_close_valid),
      .s_close_end      (s_close_end),
      .tuple_boundary   (tuple_boundary),
      .s_ev_valid       (s_ev_valid),
      .s_ev_code        (s_ev_code),
      .s_ev_info        (s_ev_info),
      .meta_head_valid  (meta_head_valid),
      .meta_head_failed (meta_head_failed),
      .meta_head_closed (meta_head_closed),
      .meta_head_tag    (meta_head_tag),
      .meta_head_rem    (meta_head_rem),
      .meta_head_block  (meta_head_block),
      .meta_head_tuple16(meta_head_tuple16),
      .meta_head_slot   (meta_head_slot),
      .meta_head_end    (meta_head_end),
      .meta_take_valid  (meta_take_valid),
      .meta_take_stream (meta_take_stream),
      .meta_take_skip   (meta_take_skip),
      .meta_take_count  (meta_take_count),
      .meta_drop_valid  (meta_drop_valid),
      .meta_drop_slot   (meta_drop_slot),
      .slot_failed      (slot_failed),
      .close_busy       (slot_close_busy),
      .head_valid       (head_valid),
      .head_failed      (head_failed),
      .head_closed      (head_closed),
      .head_end         (head_end),
      .head_tag         (head_tag),
      .head_off         (head_off),
      .head_rem         (head_rem),
      .head_lo          (head_lo),
      .head_hi          (head_hi),
      .head_slot        (head_slot),
      .take_valid       (take_valid),
      .take_stream      (take_stream),
      .take_skip        (take_skip),
      .take_beats       (take_beats),
      .use_valid        (use_valid),
      .use_slot         (use_slot),
      .ret_valid        (ret_valid),
      .ret_slot         (ret_slot),
      .ret_err          (ret_err),
      .skip_valid       (skip_valid),
      .skip_slot        (skip_slot),
      .crd_use_valid    (crd_use_valid),
      .crd_free_valid   (crd_free_valid),
      .crd_free_blocks  (crd_free_blocks),
      .dd_valid         (dd_valid),
      .dd_ready         (dd_ready),
      .dd_tag           (dd_tag),
      .dd_blocks        (dd_blocks),
      .dd_status        (dd_status),
      .done_valid       (done_valid),
      .done_tag         (done_tag),
      .done_status      (done_status),
      .done_move        (done_move),
      .ev_valid         (ev_valid),
      .ev_data          (ev_data)
  );

  // Metadata unit
  wire                    block_valid;
  wire [             4:0] block_slot;
  wire [`SMB_DADDR_W-1:0] block_addr;
  wire [ `SMB_STRB_W-1:0] block_strb;
  wire [ `SMB_DATA_W-1:0] block_data;
  wire                    block_take;
  wire                    block_pull;

  smb_h2d_meta u_meta (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (qsc_clear),
      .meta_base     (meta_base),
      .start_valid   (start),
      .start_stream  (walk_stream),
      .start_pi      (in_pi && !in_move),
      .start_host    (in_host),
      .start_lba4k   (walk_xfer[`SMB_XF_LBA4K]),
      .start_pitype  (walk_xfer[`SMB_XF_PITYPE]),
      .start_prchk   (walk_xfer[`SMB_XF_PRCHK]),
      .start_tuple16 (in_tuple16),
      .start_pif     (walk_xfer[`SMB_XF_PIF]),
      .start_sts     (walk_xfer[`SMB_XF_STS]),
      .start_stc     (walk_xfer[`SMB_XF_STC]),
      .start_srt     (walk_xfer[`SMB_XF_SRT]),
      .start_apptag  (walk_xfer[`SMB_XF_APPTAG]),
      .start_appmask (walk_xfer[`SMB_XF_APPMASK]),
      .write_valid   (write_valid),
      .write_stream  (beat_stream_reg),
      .write_data    (merged),
      .commit        (s_commit),
      .commit_sector (s_commit_sector),
      .discard       (s_discard),
      .load_valid    (|s_meta_load),
      .load_stream   (load_stream),
      .host_block    (host_blocks),
      .check_fail    (check_fail),
      .check_status  (check_status),
      .tuple_room    (tuple_room),
      .tuple_boundary(tuple_boundary),
      .head_valid    (meta_head_valid),
      .head_failed   (meta_head_failed),
      .head_closed   (meta_head_closed),
      .head_tag      (meta_head_tag),
      .head_rem      (meta_head_rem),
      .head_block    (meta_head_block),
      .head_tuple16  (meta_head_tuple16),
      .head_slot     (meta_head_slot),
      .head_end      (meta_head_end),
      .slot_failed   (slot_failed),
      .take_valid    (meta_take_valid),
      .take_stream   (meta_take_stream),
      .take_skip     (meta_take_skip),
      .take_count    (meta_take_count),
      .block_valid   (block_valid),
      .block_slot    (block_slot),
      .block_addr    (block_addr),
      .block_strb    (block_strb),
      .block_data    (block_data),
      .block_take    (block_take),
      .block_pull    (block_pull),
      .drop_valid    (meta_drop_valid),
      .drop_slot     (meta_drop_slot)
  );

  // Drain
  wire drain_idle;

  smb_h2d_drain u_drain (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (qsc_clear),
      .stop          (qsc_stop),
      .data_base     (data_base_reg),
      .head_valid    (head_valid),
      .head_failed   (head_failed),
      .head_closed   (head_closed),
      .head_end      (head_end),
      .head_tag      (head_tag),
      .head_off      (head_off),
      .head_rem      (head_rem),
      .head_lo       (head_lo),
      .head_hi       (head_hi),
      .head_slot     (head_slot),
      .boundary_ptr  (s_boundary_ptr),
      .rd_ptr        (s_rd_ptr),
      .take_valid    (take_valid),
      .take_stream   (take_stream),
      .take_skip     (take_skip),
      .take_beats    (take_beats),
      .use_valid     (use_valid),
      .use_slot      (use_slot),
      .ret_valid     (ret_valid),
      .ret_slot      (ret_slot),
      .ret_err       (ret_err),
      .skip_valid    (skip_valid),
      .skip_slot     (skip_slot),
      .block_valid   (block_valid),
      .block_slot    (block_slot),
      .block_addr    (block_addr),
      .block_strb    (block_strb),
      .block_data    (block_data),
      .block_take    (block_take),
      .block_pull    (block_pull),
      .ram_rd_en     (ram_rd_en),
      .ram_rd_addr   (ram_rd_addr),
      .ram_rd_data   (ram_rd_data),
      .m_dram_awid   (m_dram_awid),
      .m_dram_awaddr (m_dram_awaddr),
      .m_dram_awlen  (m_dram_awlen),
      .m_dram_awsize (m_dram_awsize),
      .m_dram_awburst(m_dram_awburst),
      .m_dram_awvalid(m_dram_awvalid),
      .m_dram_awready(m_dram_awready),
      .m_dram_wdata  (m_dram_wdata),
      .m_dram_wstrb  (m_dram_wstrb),
      .m_dram_wlast  (m_dram_wlast),
      .m_dram_wvalid (m_dram_wvalid),
      .m_dram_wready (m_dram_wready),
      .m_dram_bid    (m_dram_bid),
      .m_dram_bresp  (m_dram_bresp),
      .m_dram_bvalid (m_dram_bvalid),
      .idle          (drain_idle)
  );

  // Report idle only once no close is on its way to the drain heads and no failed head
  // waits for its skip, since the drain still skips during a quiesce
  wire skip_due = |(head_valid & head_failed & head_closed);

  assign idle = (s_busy == {`SMB_NSTREAM{1'b0}}) && !ar_valid && !beat_valid_reg && drain_idle &&
      !slot_close_busy && !skip_due;

  wire unused_ok = &{1'b0, s_wr_ptr, commit_stream, stop_hit, r_resp[0], in_offset[17]};

endmodule
