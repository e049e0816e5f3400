// Host-to-device stream control

`include "smb_defs.vh"

module smb_h2d_stream #(
    // Entries of the staging segment, as a power of two; reduced only in proofs
    parameter SEG_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire stop,

    // Command start, stop and close
    input  wire                     start_valid,
    output wire                     start_ready,
    input  wire [              5:0] start_lane,
    input  wire [ `SMB_BYTES_W-1:0] start_bytes,
    input  wire                     start_host,
    input  wire                     start_lba4k,
    input  wire                     start_tuple16,
    input  wire                     start_sector,
    input  wire                     open_failed,
    output wire                     fail_valid,
    output wire [`SMB_STATUS_W-1:0] fail_status,
    output wire                     close_valid,
    output wire [          SEG_W:0] close_end,

    // Page requests
    input  wire                 pg_valid,
    input  wire [`SMB_PG_W-1:0] pg_data,
    output wire                 pg_room,

    // Walk restart from the boundary
    output wire                    rewalk_valid,
    output wire [`SMB_BYTES_W-1:0] rewalk_offset,
    input  wire                    rewalk_done,

    // Read candidate
    output wire                    cand_valid,
    output wire [`SMB_HADDR_W-1:0] cand_addr,
    output wire [  `SMB_LEN_W-1:0] cand_len,
    input  wire                    issue,

    // Returning beat
    input  wire             beat_valid,
    input  wire             beat_error,
    input  wire             beat_last,
    output wire             beat_accept,
    output wire             beat_write,
    output wire [SEG_W-1:0] beat_entry,
    output wire [      5:0] beat_lo,
    output wire [      5:0] beat_fill,
    output wire             beat_complete,
    output wire             beat_meta,
    output wire             beat_meta_high,
    output wire             meta_accept,
    output wire             meta_load,
    output wire             beat_commit,
    output wire             beat_commit_sector,
    output wire             beat_rollback,
    output wire             discard,
    input  wire             tuple_room,

    // Tuple check of the beat taken two cycles earlier
    input wire                     check_fail,
    input wire [`SMB_STATUS_W-1:0] check_status,

    // Events
    output wire        ev_valid,
    output wire [ 7:0] ev_code,
    output wire [31:0] ev_info,

    // Staging pointers
    input  wire [SEG_W:0] rd_ptr,
    output wire [SEG_W:0] wr_ptr,
    output wire [SEG_W:0] bnd_ptr,
    output wire           busy
);

  localparam ST_IDLE = 2'd0;
  localparam ST_ACTIVE = 2'd1;
  localparam ST_FAIL = 2'd2;

  localparam NPAGE = 4;
  localparam NQUEUE = 8;
  localparam MAX_READ = 10'd512;
  localparam POS_W = SEG_W + 7;
  localparam [SEG_W:0] SEG_TOP = 1 << SEG_W;

  reg [1:0] state_reg;
  reg [SEG_W:0] wr_ptr_reg;
  reg [5:0] fill_reg;
  reg [SEG_W:0] boundary_ptr_reg;
  reg [5:0] boundary_fill_reg;
  reg [POS_W-1:0] issue_pos_reg;
  reg [POS_W-1:0] end_pos_reg;
  reg [`SMB_BYTES_W-1:0] boundary_bytes_reg;
  reg seen_last_reg;

  // Last sector end of a protected command, and the page that holds the byte after it
  reg sector_reg;
  reg [POS_W-1:0] start_pos_reg;
  reg [SEG_W:0] mark_ptr_reg;
  reg [5:0] mark_fill_reg;
  reg [2:0] mark_page_reg;

  // Freed page records and the walk restart
  reg mark_far_reg;
  reg boundary_far_reg;
  reg boundary_mid_reg;
  reg rewalk_reg;
  reg retry_valid_reg;
  reg [POS_W-1:0] retry_end_reg;

  // Host metadata of the command
  reg host_reg;
  reg lba4k_reg;
  reg tuple16_reg;
  reg [`SMB_HADDR_W-1:0] meta_base_reg;
  reg [`SMB_BYTES_W-1:0] pos_tail_reg;
  reg [6:0] meta_fill_reg;

  // Page records since the boundary
  reg [`SMB_HADDR_W-1:0] page_addr_reg[0:NPAGE-1];
  reg [`SMB_PGLEN_W-1:0] page_len_reg[0:NPAGE-1];
  reg [8:0] page_sector_reg[0:NPAGE-1];
  reg [3:0] page_entries_reg[0:NPAGE-1];
  reg [POS_W-1:0] page_pos_reg[0:NPAGE-1];
  reg [POS_W-1:0] page_end_pos_reg[0:NPAGE-1];
  reg [NPAGE-1:0] page_last_reg;
  reg [NPAGE-1:0] page_retried_reg;
  reg [2:0] page_head_reg;
  reg [2:0] page_issue_reg;
  reg [2:0] page_tail_reg;

  // Read being cut from the current page, metadata first
  reg issue_loaded_reg;
  reg issue_meta_reg;
  reg issue_meta_done_reg;
  reg issue_meta_first_reg;
  reg [`SMB_HADDR_W-1:0] issue_addr_reg;
  reg [`SMB_PGLEN_W-1:0] issue_left_reg;

  // Reads outstanding that will land in staging or the metadata block
  reg [5:0] queue_first_reg[0:NQUEUE-1];
  reg [5:0] queue_last_reg[0:NQUEUE-1];
  reg [2:0] queue_beats_reg[0:NQUEUE-1];
  reg [NQUEUE-1:0] queue_page_end_reg;
  reg [NQUEUE-1:0] queue_meta_reg;
  reg [NQUEUE-1:0] queue_meta_first_reg;
  reg [NQUEUE-1:0] queue_meta_end_reg;
  reg [2:0] queue_page_reg[0:NQUEUE-1];
  reg [3:0] queue_head_reg;
  reg [3:0] queue_tail_reg;
  reg [2:0] beat_idx_reg;

  // Everything in flight, dropped or not
  reg [3:0] out_reads_reg;
  reg [6:0] out_beats_reg;
  reg [6:0] drop_reg;

  // Data beats waiting for their tuple check
  reg check1_valid_reg;
  reg check1_end_reg;
  reg check1_close_reg;
  reg [2:0] check1_page_reg;
  reg [SEG_W:0] check1_ptr_reg;
  reg [5:0] check1_fill_reg;
  reg check1_sector_reg;
  reg [SEG_W:0] check1_mark_ptr_reg;
  reg [5:0] check1_mark_fill_reg;
  reg [2:0] check1_mark_page_reg;
  reg check1_mark_far_reg;
  reg check2_valid_reg;
  reg check2_end_reg;
  reg check2_close_reg;
  reg [2:0] check2_page_reg;
  reg [SEG_W:0] check2_ptr_reg;
  reg [5:0] check2_fill_reg;
  reg check2_sector_reg;
  reg [SEG_W:0] check2_mark_ptr_reg;
  reg [5:0] check2_mark_fill_reg;
  reg [2:0] check2_mark_page_reg;
  reg check2_mark_far_reg;

  reg fail_valid_reg;
  reg [`SMB_STATUS_W-1:0] fail_status_reg;
  reg ev_valid_reg;
  reg [7:0] ev_code_reg;
  reg [31:0] ev_info_reg;

  // Page request fields
  wire pg_last = pg_data[`SMB_PG_LAST];
  wire pg_err = pg_data[`SMB_PG_ERR];
  wire pg_meta = pg_data[`SMB_PG_META] && host_reg;
  wire [`SMB_PGLEN_W-1:0] pg_len = pg_data[`SMB_PG_LEN];
  wire [2:0] page_count = page_tail_reg - page_head_reg;

  // Sectors whose last byte lies in the new page
  wire [`SMB_BYTES_W-1:0] pg_end_pos = pos_tail_reg + {5'd0, pg_len};
  wire [8:0] pg_first_sector = lba4k_reg ? {3'd0, pos_tail_reg[17:12]} : pos_tail_reg[17:9];
  wire [8:0] pg_end_sector = lba4k_reg ? {3'd0, pg_end_pos[17:12]} : pg_end_pos[17:9];
  wire [8:0] pg_entries = pg_end_sector - pg_first_sector;
  wire [POS_W-1:0] pg_end_stage = start_pos_reg + pg_end_pos[POS_W-1:0];

  // Resume the page that holds the boundary from the boundary
  wire [1:0] load_page = page_issue_reg[1:0];
  wire resume_head = (sector_reg || boundary_mid_reg) && !boundary_far_reg &&
      (page_issue_reg == page_head_reg);
  wire [POS_W-1:0] resume_skip = resume_head ?
      ({boundary_ptr_reg, boundary_fill_reg} - page_pos_reg[load_page]) : {POS_W{1'b0}};
  wire [`SMB_PGLEN_W-1:0] resume_len = {
    {(`SMB_PGLEN_W + 1 - POS_W) {1'b0}}, resume_skip[POS_W-2:0]
  };

  // Take only the entries of sectors that end past the boundary
  // A resumed page starts at a sector end, so the sectors left end every sector length
  // from there.
  wire [`SMB_PGLEN_W-1:0] resume_left = page_len_reg[load_page] - resume_len;
  wire [3:0] resume_entries = lba4k_reg ? {3'd0, resume_left[12]} : resume_left[12:9];
  wire [3:0] load_entries = (resume_len != {`SMB_PGLEN_W{1'b0}}) ? resume_entries :
      page_entries_reg[load_page];
  wire [8:0] load_sector = page_sector_reg[load_page] + {5'd0, page_entries_reg[load_page]} -
      {5'd0, load_entries};

  // Entries of the next page to load, 8 or 16 bytes each
  wire [`SMB_HADDR_W-1:0] load_meta_offset = tuple16_reg ?
      {51'd0, load_sector, 4'd0} : {52'd0, load_sector, 3'd0};
  wire [`SMB_PGLEN_W-1:0] load_meta_len = tuple16_reg ?
      {5'd0, load_entries, 4'd0} : {6'd0, load_entries, 3'd0};

  // Read candidate
  wire [12:0] page_left = {3'd0, MAX_READ} - {4'd0, issue_addr_reg[8:0]};
  wire [12:0] len_page = (issue_left_reg < page_left) ? issue_left_reg : page_left;

  // Cut a read at the last entry boundary of a command that ends inside an entry, so
  // that its closing beat never spills into a second entry. Only moves end that way.
  wire [POS_W-1:0] tail_dist = {end_pos_reg[POS_W-1:6], 6'd0} - issue_pos_reg;
  wire tail_cut = !issue_meta_reg && (end_pos_reg[5:0] != 6'd0) &&
      (tail_dist != {POS_W{1'b0}}) &&
      (tail_dist < len_page);
  wire [12:0] len_tail = tail_cut ? tail_dist : len_page;

  // Cut a read of a protected command at the host line that reaches one segment past
  // the boundary
  // With 4 KiB sectors the segment holds one sector, which commits only once its last
  // entry is in, so a read that also brings the next sector would never fit. The cut
  // ends on a host line, so that no line is read twice, and its bytes past the sector
  // wait in the carry.
  wire [POS_W-1:0] segment_dist = {boundary_ptr_reg ^ SEG_TOP, boundary_fill_reg} - issue_pos_reg;
  wire [5:0] segment_lane = issue_addr_reg[5:0] + segment_dist[5:0];
  wire [POS_W-1:0] segment_len = segment_dist + {{(POS_W - 6) {1'b0}}, 6'd0 - segment_lane};
  wire segment_cut = sector_reg && !issue_meta_reg && (segment_dist != {POS_W{1'b0}}) &&
      (segment_dist < len_tail) && (segment_len < len_tail);
  wire [12:0] len_full = segment_cut ? segment_len : len_tail;
  // A read may end partway into the entry past the room, because that partial beat
  // stays in the carry register and is written only with the next read's bytes.
  wire [POS_W-1:0] room_end = {rd_ptr ^ SEG_TOP, 6'd0};
  wire [POS_W-1:0] room_floor = room_end + {{SEG_W{1'b0}}, 7'd63} - issue_pos_reg;

  // A read that closes the command inside an entry writes that entry at once, so the
  // whole entry must lie inside the room
  wire [POS_W-1:0] end_dist = end_pos_reg - issue_pos_reg;
  wire closes_in_entry = !issue_meta_reg && (end_pos_reg[5:0] != 6'd0) &&
      (len_full[POS_W-1:0] == end_dist);
  wire [13:0] close_need = {1'b0, len_full} + 14'd63;
  wire [13:0] room_floor_wide = {{(14 - POS_W) {1'b0}}, room_floor};
  wire fits = issue_meta_reg ||
      (closes_in_entry ? (close_need <= room_floor_wide) : (len_full <= room_floor));
  wire [9:0] span = {4'd0, issue_addr_reg[5:0]} + len_full[9:0] - 10'd1;
  wire [5:0] request_last_lane = span[5:0];
  wire [2:0] request_beats = span[8:6];
  wire request_page_end = (len_full == issue_left_reg);

  // Step the read address
  // A read never crosses a 512-byte block, so the upper bits take only the carry out
  // of the block, chosen between the bits and their increment to keep the add short.
  wire [9:0] issue_low_next = {1'b0, issue_addr_reg[8:0]} + len_full[9:0];
  wire [`SMB_HADDR_W-10:0] issue_high = issue_addr_reg[`SMB_HADDR_W-1:9];
  wire [`SMB_HADDR_W-10:0] issue_high_step = issue_high + 1'b1;
  wire [`SMB_HADDR_W-1:0] issue_addr_next = {
    issue_low_next[9] ? issue_high_step : issue_high, issue_low_next[8:0]
  };

  assign cand_valid = (state_reg == ST_ACTIVE) && issue_loaded_reg && !stop &&
      (out_reads_reg < 4'd8) && fits && tuple_room;
  assign cand_addr = issue_addr_reg;
  assign cand_len = {5'd0, request_beats};

  // Beat at the head of the read queue
  wire [2:0] head = queue_head_reg[2:0];
  wire head_first = (beat_idx_reg == 3'd0);
  wire head_end = (beat_idx_reg == queue_beats_reg[head]);
  wire head_meta = queue_meta_reg[head];
  wire [5:0] lo = head_first ? queue_first_reg[head] : 6'd0;
  wire [5:0] hi = head_end ? queue_last_reg[head] : 6'd63;
  wire [6:0] count = {1'b0, hi} - {1'b0, lo} + 7'd1;
  wire [6:0] sum = {1'b0, fill_reg} + count;
  wire [6:0] meta_fill = (queue_meta_first_reg[head] && head_first) ? 7'd0 : meta_fill_reg;
  wire [7:0] meta_sum = {1'b0, meta_fill} + {1'b0, count};
  wire [2:0] head_page = queue_page_reg[head];
  wire head_page_end = head_end && queue_page_end_reg[head];
  wire head_cmd_last = head_page_end && page_last_reg[head_page[1:0]];
  wire tail_write = head_cmd_last && (sum[5:0] != 6'd0);
  wire entry_done = sum[6] || tail_write;
  wire [SEG_W:0] wr_ptr_next = wr_ptr_reg + {{SEG_W{1'b0}}, entry_done};

  // Find the sector ends, counted in entries from the command start
  wire [SEG_W:0] start_ptr = start_pos_reg[POS_W-1:6];
  wire [SEG_W+6:0] cmd_entries = {6'd0, wr_ptr_reg - start_ptr};
  wire [5:0] sector_mask = lba4k_reg ? 6'd63 : 6'd7;
  wire sector_close = sector_reg && entry_done && ((cmd_entries[5:0] & sector_mask) == sector_mask);
  wire sector_at_page_end = head_page_end && (sum == 7'd64);
  wire [2:0] sector_page = sector_at_page_end ? head_page + 3'd1 : head_page;

  // A failed check belongs to the beat two cycles back and wins over a beat error now
  wire active = (state_reg == ST_ACTIVE);
  wire taking = beat_valid && active && (drop_reg == 7'd0);
  wire check_hit = active && check2_valid_reg && check_fail;
  wire beat_hit = taking && beat_error;
  wire fail_hit = check_hit || beat_hit;
  wire [1:0] fail_page = check_hit ? check2_page_reg[1:0] : head_page[1:0];
  wire fail_retried = page_retried_reg[fail_page];
  wire clean = taking && !beat_error && !check_hit;
  wire clean_data = clean && !head_meta;
  wire clean_meta = clean && head_meta;
  wire rollback = fail_hit && !fail_retried;
  wire second_failure = fail_hit && fail_retried;

  // Log the status of a failed tuple check, else the page address
  wire [31:0] fail_info = check_hit ? {{(32 - `SMB_STATUS_W) {1'b0}}, check_status} :
      page_addr_reg[fail_page][31:0];

  wire page_commit = active && check2_valid_reg && check2_end_reg && !fail_hit;

  // Put every page from the boundary to the failing one on its second attempt when
  // sectors are held, because each of them carries part of the sector read again
  wire [1:0] fail_span = fail_page - page_head_reg[1:0];
  wire [NPAGE-1:0] retry_mark;
  integer retry;

  genvar record;
  generate
    for (record = 0; record < NPAGE; record = record + 1) begin : g_retry_mark
      localparam [1:0] INDEX = record;
      wire [1:0] distance = INDEX - page_head_reg[1:0];
      assign retry_mark[record] = (INDEX == fail_page) || (sector_reg && (distance <= fail_span));
    end
  endgenerate

  // Restart the walk at the boundary when its page record is freed
  // Every page up to the walker's confirmation belongs to the old walk, the page in the
  // cycle of the failure included, so all of them are dropped.
  wire far_rollback = rollback && boundary_far_reg;
  wire pg_live = pg_valid && !rewalk_reg && !far_rollback;
  wire pg_data_page = pg_live && active && !pg_err && !pg_meta;

  // Mark every page of the new walk up to the one that failed as on its second attempt.
  // The pages come back in order from the boundary, so a page that failed before the
  // restart stays counted although its record was freed, and the restarts stay bounded.
  wire retry_match = retry_valid_reg && (pg_end_stage == retry_end_reg);

  // Commit a sector that began in an earlier page at its own end when the page that
  // completes it ends more than one segment past the boundary, because staging cannot
  // hold the sector together with the whole page
  wire [POS_W-1:0] page_reach = page_end_pos_reg[check2_page_reg[1:0]] -
      {boundary_ptr_reg, boundary_fill_reg};
  wire page_overflow = page_reach[POS_W-1] && (page_reach[POS_W-2:0] != {(POS_W - 1) {1'b0}});
  wire sector_commit = active && check2_valid_reg && check2_sector_reg &&
      ((check2_page_reg != page_head_reg) || boundary_far_reg) && page_overflow && !fail_hit;
  wire commit = page_commit || sector_commit;
  wire closing = page_commit && check2_close_reg;

  // Commit whole pages without protection information, and to the last sector end with it
  // The last page of a command commits whole, in case the length is not a whole number
  // of sectors.
  wire whole = !sector_reg || (page_commit && check2_close_reg);
  wire [SEG_W:0] commit_ptr = whole ? check2_ptr_reg : check2_mark_ptr_reg;
  wire [5:0] commit_fill = whole ? check2_fill_reg : check2_mark_fill_reg;

  // Free the records of checked pages once a sector holds all four
  // The sector stays in staging, and a failure then restarts the walk at the boundary.
  wire [2:0] held_pages = check2_page_reg - check2_mark_page_reg;
  wire free_records = sector_reg && page_commit && !check2_close_reg &&
      (check2_mark_far_reg || (held_pages == 3'd3));
  wire [2:0] commit_page = !sector_reg ? page_head_reg + 3'd1 :
      (whole || free_records) ? check2_page_reg + 3'd1 : check2_mark_page_reg;

  // Count the command bytes below the boundary
  wire [POS_W-1:0] boundary_pos = {boundary_ptr_reg, boundary_fill_reg};
  wire [POS_W-1:0] end_step = {check2_ptr_reg, check2_fill_reg} - boundary_pos;
  wire [POS_W-1:0] mark_step = {check2_mark_ptr_reg, check2_mark_fill_reg} - boundary_pos;
  wire [`SMB_BYTES_W-1:0] end_bytes = boundary_bytes_reg +
      {{(`SMB_BYTES_W - POS_W) {1'b0}}, end_step};
  wire [`SMB_BYTES_W-1:0] mark_bytes = boundary_bytes_reg +
      {{(`SMB_BYTES_W - POS_W) {1'b0}}, mark_step};

  // Move a mark older than a whole-page commit up to it
  wire lift = commit && whole && sector_reg;
  wire lift_check1 = lift && !(check1_valid_reg && check1_sector_reg);
  wire [SEG_W:0] mark_ptr_base = lift_check1 ? check2_ptr_reg : mark_ptr_reg;
  wire [5:0] mark_fill_base = lift_check1 ? check2_fill_reg : mark_fill_reg;
  wire [2:0] mark_page_base = lift_check1 ? commit_page : mark_page_reg;
  wire [SEG_W:0] mark_ptr_next = sector_close ? wr_ptr_next : mark_ptr_base;
  wire [5:0] mark_fill_next = sector_close ? 6'd0 : mark_fill_base;
  wire [2:0] mark_page_next = sector_close ? sector_page : mark_page_base;

  // Flag a mark whose page record is freed
  wire free_check1 = free_records && !(check1_valid_reg && check1_sector_reg);
  wire mark_far_base = free_check1 || (mark_far_reg && !lift_check1);
  wire mark_far_next = !sector_close && mark_far_base;

  // An empty last page ends the command once every page before it has committed
  wire empty_close = active && seen_last_reg && (page_head_reg == page_tail_reg);
  wire page_failure = pg_live && active && pg_err;
  wire stopping = active && !closing && !empty_close &&
      (open_failed || second_failure || page_failure);
  wire [SEG_W:0] boundary_ptr_now = commit ? commit_ptr : boundary_ptr_reg;
  wire [5:0] boundary_fill_now = commit ? commit_fill : boundary_fill_reg;

  // Commit the entries below a closing read that waits for room
  // A page that starts partway into an entry spans 65 entries, so a command that ends
  // inside the last of them would wait for the room that only its own page commit
  // frees. Once every beat before the closing read has been checked, the boundary moves
  // up to that read, which lets those entries drain and the room reach the last entry.
  wire close_wait = active && !sector_reg && issue_loaded_reg && closes_in_entry && !fits &&
      ({wr_ptr_reg, fill_reg} == {issue_pos_reg[POS_W-1:6], 6'd0}) &&
      (issue_pos_reg[5:0] == 6'd0) && (issue_pos_reg != boundary_pos) &&
      (out_reads_reg == 4'd0) && !check1_valid_reg && !check2_valid_reg;
  wire close_commit = close_wait && !stopping;
  wire [`SMB_BYTES_W-1:0] wait_bytes = boundary_bytes_reg +
      {{(`SMB_BYTES_W - POS_W) {1'b0}}, issue_pos_reg - boundary_pos};

  // Clear everything in flight on a rollback or stop
  wire flush = rollback || stopping;

  assign beat_accept = clean_data;
  assign beat_write = clean_data && entry_done;
  assign beat_entry = wr_ptr_reg[SEG_W-1:0];
  assign beat_lo = lo;
  assign beat_fill = head_meta ? meta_fill[5:0] : fill_reg;
  assign beat_complete = sum[6];
  assign beat_meta = head_meta;
  assign beat_meta_high = meta_fill[6];
  assign meta_accept = clean_meta;
  assign meta_load = clean_meta && head_end && queue_meta_end_reg[head];
  assign beat_commit = commit;
  assign beat_commit_sector = commit && !whole;
  assign beat_rollback = rollback || second_failure;
  assign discard = rollback || stopping;

  // Counters of everything in flight
  wire issuing = issue && cand_valid;
  wire [6:0] out_beats_next = out_beats_reg + (issuing ? {4'd0, request_beats} + 7'd1 : 7'd0) -
      {6'd0, beat_valid};
  wire [3:0] out_reads_next = out_reads_reg + {3'd0, issuing} - {3'd0, beat_valid && beat_last};
  wire seen_last_now = seen_last_reg || (pg_live && (pg_last || pg_err));
  wire fail_done = (state_reg == ST_FAIL) && seen_last_now && (out_reads_next == 4'd0);

  assign start_ready = (state_reg == ST_IDLE);
  assign pg_room = (active && (page_count < NPAGE[2:0])) ||
      ((state_reg == ST_FAIL) && !seen_last_reg) || rewalk_reg;
  assign rewalk_valid = rewalk_reg;
  assign rewalk_offset = boundary_bytes_reg;
  assign close_valid = closing || fail_done || empty_close;
  assign close_end = closing ? check2_ptr_reg : boundary_ptr_reg;
  assign fail_valid = fail_valid_reg;
  assign fail_status = fail_status_reg;
  assign ev_valid = ev_valid_reg;
  assign ev_code = ev_code_reg;
  assign ev_info = ev_info_reg;
  assign wr_ptr = wr_ptr_reg;
  assign bnd_ptr = boundary_ptr_reg;
  // Stay busy while a read, a check or a close of the stream is still to come, so the
  // quiesce does not take a stream that is about to close for a quiet one
  assign busy = (out_reads_reg != 4'd0) || check1_valid_reg || check2_valid_reg || empty_close ||
      ((state_reg == ST_FAIL) && seen_last_reg);

  wire unused_ok = &{
    1'b0,
    pg_data[`SMB_PG_OFFSET],
    pg_data[`SMB_PG_BUCKET],
    span[9],
    len_full[12:10],
    start_bytes[`SMB_BYTES_W-1:POS_W],
    meta_sum[7],
    pg_entries[8:4],
    cmd_entries[SEG_W+6:6],
    resume_skip[POS_W-1],
    resume_left[8:0]
  };

  // State, pointers and counters
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg            <= ST_IDLE;
      wr_ptr_reg           <= {(SEG_W + 1) {1'b0}};
      fill_reg             <= 6'd0;
      boundary_ptr_reg     <= {(SEG_W + 1) {1'b0}};
      boundary_fill_reg    <= 6'd0;
      issue_pos_reg        <= {POS_W{1'b0}};
      end_pos_reg          <= {POS_W{1'b0}};
      boundary_bytes_reg   <= {`SMB_BYTES_W{1'b0}};
      seen_last_reg        <= 1'b0;
      sector_reg           <= 1'b0;
      start_pos_reg        <= {POS_W{1'b0}};
      mark_ptr_reg         <= {(SEG_W + 1) {1'b0}};
      mark_fill_reg        <= 6'd0;
      mark_page_reg        <= 3'd0;
      mark_far_reg         <= 1'b0;
      boundary_far_reg     <= 1'b0;
      boundary_mid_reg     <= 1'b0;
      rewalk_reg           <= 1'b0;
      retry_valid_reg      <= 1'b0;
      host_reg             <= 1'b0;
      lba4k_reg            <= 1'b0;
      tuple16_reg          <= 1'b0;
      meta_base_reg        <= {`SMB_HADDR_W{1'b0}};
      pos_tail_reg         <= {`SMB_BYTES_W{1'b0}};
      meta_fill_reg        <= 7'd0;
      page_head_reg        <= 3'd0;
      page_issue_reg       <= 3'd0;
      page_tail_reg        <= 3'd0;
      page_retried_reg     <= {NPAGE{1'b0}};
      issue_loaded_reg     <= 1'b0;
      issue_meta_reg       <= 1'b0;
      issue_meta_done_reg  <= 1'b0;
      issue_meta_first_reg <= 1'b0;
      issue_addr_reg       <= {`SMB_HADDR_W{1'b0}};
      issue_left_reg       <= {`SMB_PGLEN_W{1'b0}};
      queue_head_reg       <= 4'd0;
      queue_tail_reg       <= 4'd0;
      beat_idx_reg         <= 3'd0;
      out_reads_reg        <= 4'd0;
      out_beats_reg        <= 7'd0;
      drop_reg             <= 7'd0;
      check1_valid_reg     <= 1'b0;
      check1_sector_reg    <= 1'b0;
      check2_valid_reg     <= 1'b0;
      check2_sector_reg    <= 1'b0;
      fail_valid_reg       <= 1'b0;
      fail_status_reg      <= `SMB_ST_SUCCESS;
      ev_valid_reg         <= 1'b0;
      ev_code_reg          <= 8'd0;
      ev_info_reg          <= 32'd0;
    end else begin
      out_reads_reg  <= out_reads_next;
      out_beats_reg  <= out_beats_next;
      fail_valid_reg <= 1'b0;
      ev_valid_reg   <= 1'b0;

      if (beat_valid && (drop_reg != 7'd0)) begin
        drop_reg <= drop_reg - 7'd1;
      end

      // Hold each clean data beat until its tuple check is known
      check1_valid_reg  <= clean_data;
      check1_sector_reg <= clean_data && sector_close;
      check2_valid_reg  <= check1_valid_reg;
      check2_sector_reg <= check1_sector_reg;

      // Start a command at the current write position
      if (start_valid && (state_reg == ST_IDLE)) begin
        state_reg           <= ST_ACTIVE;
        seen_last_reg       <= 1'b0;
        fill_reg            <= start_lane;
        boundary_fill_reg   <= start_lane;
        issue_pos_reg       <= {wr_ptr_reg, start_lane};
        end_pos_reg         <= {wr_ptr_reg, start_lane} + start_bytes[POS_W-1:0];
        boundary_bytes_reg  <= {`SMB_BYTES_W{1'b0}};
        host_reg            <= start_host;
        sector_reg          <= start_sector;
        start_pos_reg       <= {wr_ptr_reg, start_lane};
        mark_ptr_reg        <= wr_ptr_reg;
        mark_fill_reg       <= start_lane;
        mark_page_reg       <= 3'd0;
        mark_far_reg        <= 1'b0;
        boundary_far_reg    <= 1'b0;
        boundary_mid_reg    <= 1'b0;
        retry_valid_reg     <= 1'b0;
        lba4k_reg           <= start_lba4k;
        tuple16_reg         <= start_tuple16;
        pos_tail_reg        <= {`SMB_BYTES_W{1'b0}};
        page_head_reg       <= 3'd0;
        page_issue_reg      <= 3'd0;
        page_tail_reg       <= 3'd0;
        issue_loaded_reg    <= 1'b0;
        issue_meta_done_reg <= 1'b0;
      end

      // Record page requests, and the metadata buffer ahead of them
      if (pg_live) begin
        if (pg_last || pg_err) begin
          seen_last_reg <= 1'b1;
        end
        if (active && !pg_err && pg_meta) begin
          meta_base_reg <= pg_data[`SMB_PG_ADDR];
        end
        if (pg_data_page && (pg_len != {`SMB_PGLEN_W{1'b0}})) begin
          page_tail_reg <= page_tail_reg + 3'd1;
          page_retried_reg[page_tail_reg[1:0]] <= retry_valid_reg;
          pos_tail_reg <= pg_end_pos;
          if (retry_match) begin
            retry_valid_reg <= 1'b0;
          end
        end
      end

      // Take pages again once the walker has restarted
      if (rewalk_done) begin
        rewalk_reg <= 1'b0;
      end

      // Load the next page to cut into reads, its metadata entries first
      if (!issue_loaded_reg && (page_issue_reg != page_tail_reg) && active) begin
        issue_loaded_reg <= 1'b1;
        if (host_reg && !issue_meta_done_reg && (load_entries != 4'd0)) begin
          issue_meta_reg <= 1'b1;
          issue_meta_first_reg <= 1'b1;
          issue_addr_reg <= meta_base_reg + load_meta_offset;
          issue_left_reg <= load_meta_len;
        end else begin
          issue_meta_reg <= 1'b0;
          issue_addr_reg <= page_addr_reg[load_page] + {{(`SMB_HADDR_W - `SMB_PGLEN_W) {1'b0}}, resume_len};
          issue_left_reg <= resume_left;
        end
      end

      // Issue a read
      if (issuing) begin
        issue_addr_reg       <= issue_addr_next;
        issue_left_reg       <= issue_left_reg - len_full;
        issue_meta_first_reg <= 1'b0;
        if (!issue_meta_reg) begin
          issue_pos_reg <= issue_pos_reg + len_full;
        end
        queue_tail_reg <= queue_tail_reg + 4'd1;
        if (request_page_end) begin
          issue_loaded_reg <= 1'b0;
          if (issue_meta_reg) begin
            issue_meta_done_reg <= 1'b1;
          end else begin
            issue_meta_done_reg <= 1'b0;
            page_issue_reg      <= page_issue_reg + 3'd1;
          end
        end
      end

      // Take a clean beat into staging or the metadata block
      if (clean_data) begin
        wr_ptr_reg <= wr_ptr_next;
        fill_reg   <= sum[5:0];
      end
      if (clean_data || lift_check1 || free_check1) begin
        mark_ptr_reg  <= clean_data ? mark_ptr_next : mark_ptr_base;
        mark_fill_reg <= clean_data ? mark_fill_next : mark_fill_base;
        mark_page_reg <= clean_data ? mark_page_next : mark_page_base;
        mark_far_reg  <= clean_data ? mark_far_next : mark_far_base;
      end
      if (clean_meta) begin
        meta_fill_reg <= meta_sum[6:0];
      end
      if (clean) begin
        if (head_end) begin
          beat_idx_reg   <= 3'd0;
          queue_head_reg <= queue_head_reg + 4'd1;
        end else begin
          beat_idx_reg <= beat_idx_reg + 3'd1;
        end
      end

      // Commit once checked, close at the command's last page
      if (commit) begin
        boundary_ptr_reg   <= commit_ptr;
        boundary_fill_reg  <= commit_fill;
        boundary_bytes_reg <= whole ? end_bytes : mark_bytes;
        boundary_far_reg   <= free_records;
        page_head_reg      <= commit_page;
        boundary_mid_reg   <= 1'b0;
      end
      if (close_commit) begin
        boundary_ptr_reg   <= issue_pos_reg[POS_W-1:6];
        boundary_fill_reg  <= 6'd0;
        boundary_bytes_reg <= wait_bytes;
        boundary_mid_reg   <= 1'b1;
      end
      if (closing || empty_close) begin
        state_reg <= ST_IDLE;
      end

      // Drop the reads in flight and the beats waiting for their check. Beats of the
      // reads already issued still arrive in order on this ID, so they are counted off
      // instead of tracked.
      if (flush) begin
        issue_loaded_reg  <= 1'b0;
        queue_head_reg    <= 4'd0;
        queue_tail_reg    <= 4'd0;
        beat_idx_reg      <= 3'd0;
        drop_reg          <= out_beats_next;
        check1_valid_reg  <= 1'b0;
        check1_sector_reg <= 1'b0;
        check2_valid_reg  <= 1'b0;
        check2_sector_reg <= 1'b0;
      end

      // Roll back to the boundary and refetch
      if (rollback) begin
        wr_ptr_reg          <= boundary_ptr_reg;
        fill_reg            <= boundary_fill_reg;
        mark_ptr_reg        <= boundary_ptr_reg;
        mark_fill_reg       <= boundary_fill_reg;
        mark_page_reg       <= page_head_reg;
        mark_far_reg        <= 1'b0;
        issue_pos_reg       <= boundary_pos;
        page_issue_reg      <= page_head_reg;
        issue_meta_done_reg <= 1'b0;
        ev_valid_reg        <= 1'b1;
        ev_code_reg         <= check_hit ? `SMB_EVC_H2D_PI_ROLLBACK : `SMB_EVC_H2D_ROLLBACK;
        ev_info_reg         <= fail_info;
        for (retry = 0; retry < NPAGE; retry = retry + 1) begin
          if (retry_mark[retry]) begin
            page_retried_reg[retry] <= 1'b1;
          end
        end
      end

      // Walk again from the boundary, and note where the failed page ends
      if (far_rollback) begin
        page_tail_reg    <= page_head_reg;
        pos_tail_reg     <= boundary_bytes_reg;
        seen_last_reg    <= 1'b0;
        boundary_far_reg <= 1'b0;
        rewalk_reg       <= 1'b1;
        retry_valid_reg  <= 1'b1;
      end

      // Stop the command and discard what is not committed
      if (stopping) begin
        state_reg  <= ST_FAIL;
        wr_ptr_reg <= boundary_ptr_now;
        fill_reg   <= boundary_fill_now;
        if (second_failure || page_failure) begin
          fail_valid_reg <= 1'b1;
          fail_status_reg <= page_failure ? pg_data[`SMB_PG_STATUS] :
              check_hit ? check_status : `SMB_ST_DATA_XFER_ERROR;
        end
        if (second_failure) begin
          ev_valid_reg <= 1'b1;
          ev_code_reg  <= check_hit ? `SMB_EVC_H2D_PI_FAIL : `SMB_EVC_H2D_FAIL;
          ev_info_reg  <= fail_info;
        end
      end

      // Leave the failed command once its walk and reads are finished
      if (fail_done) begin
        state_reg <= ST_IDLE;
      end
    end
  end

  // Record and descriptor storage, not reset
  always @(posedge clk) begin
    if (pg_data_page) begin
      page_addr_reg[page_tail_reg[1:0]]    <= pg_data[`SMB_PG_ADDR];
      page_len_reg[page_tail_reg[1:0]]     <= pg_len;
      page_last_reg[page_tail_reg[1:0]]    <= pg_last;
      page_sector_reg[page_tail_reg[1:0]]  <= pg_first_sector;
      page_entries_reg[page_tail_reg[1:0]] <= pg_entries[3:0];
      page_pos_reg[page_tail_reg[1:0]]     <= start_pos_reg + pos_tail_reg[POS_W-1:0];
      page_end_pos_reg[page_tail_reg[1:0]] <= start_pos_reg + pg_end_pos[POS_W-1:0];
    end
    if (far_rollback) begin
      retry_end_reg <= page_end_pos_reg[fail_page];
    end
    if (issuing) begin
      queue_first_reg[queue_tail_reg[2:0]]      <= issue_addr_reg[5:0];
      queue_last_reg[queue_tail_reg[2:0]]       <= request_last_lane;
      queue_beats_reg[queue_tail_reg[2:0]]      <= request_beats;
      queue_page_end_reg[queue_tail_reg[2:0]]   <= request_page_end && !issue_meta_reg;
      queue_meta_reg[queue_tail_reg[2:0]]       <= issue_meta_reg;
      queue_meta_first_reg[queue_tail_reg[2:0]] <= issue_meta_first_reg;
      queue_meta_end_reg[queue_tail_reg[2:0]]   <= request_page_end;
      queue_page_reg[queue_tail_reg[2:0]]       <= page_issue_reg;
    end
    check1_end_reg <= head_page_end;
    check1_close_reg <= head_cmd_last;
    check1_page_reg <= head_page;
    check1_ptr_reg <= wr_ptr_next;
    check1_fill_reg <= sum[5:0];
    check1_mark_ptr_reg <= mark_ptr_next;
    check1_mark_fill_reg <= mark_fill_next;
    check1_mark_page_reg <= mark_page_next;
    check1_mark_far_reg <= mark_far_next;
    check2_end_reg <= check1_end_reg;
    check2_close_reg <= check1_close_reg;
    check2_page_reg <= check1_page_reg;
    check2_ptr_reg <= check1_ptr_reg;
    check2_fill_reg <= check1_fill_reg;
    check2_mark_ptr_reg <= lift_check1 ? mark_ptr_base : check1_mark_ptr_reg;
    check2_mark_fill_reg <= lift_check1 ? mark_fill_base : check1_mark_fill_reg;
    check2_mark_page_reg <= lift_check1 ? mark_page_base : check1_mark_page_reg;
    check2_mark_far_reg <= (lift_check1 || free_check1) ? mark_far_base : check1_mark_far_reg;
  end

endmodule
