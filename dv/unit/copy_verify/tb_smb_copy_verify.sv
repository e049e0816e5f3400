// Copy verify unit testbench

`timescale 1ns / 1ps

`include "smb_defs.vh"
`include "tb_crc.svh"
`include "tb_pi.svh"

module tb_smb_copy_verify;

  localparam int RandomCases = 160;
  localparam int StopCases = 24;
  localparam int OrderCases = 8;
  localparam int EscapeCases = 24;
  localparam int LateWriteCases = 8;
  localparam int StopReadErrorCases = 4;
  localparam int CaseCycles = 400_000;
  localparam int MaxSectors = 256;
  localparam int MaxLines = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // Copy start
  logic                     clear = 1'b0;
  logic [ `SMB_DADDR_W-1:0] data_base = '0;
  logic [ `SMB_DADDR_W-1:0] meta_base = '0;
  logic                     start = 1'b0;
  logic [   `SMB_TAG_W-1:0] start_tag = '0;
  logic [   `SMB_QID_W-1:0] start_qid = '0;
  logic [`SMB_CP_IDX_W-1:0] start_nr = '0;
  logic [   `SMB_MCL_W-1:0] start_total = '0;
  logic                     start_lba4k = 1'b0;
  logic                     start_tuple16 = 1'b0;
  logic [              1:0] start_pitype = '0;
  logic [   `SMB_PIF_W-1:0] start_pif = '0;
  logic [   `SMB_STS_W-1:0] start_sts = '0;
  logic [              2:0] start_prchk_r = '0;
  logic                     start_stcr = 1'b0;
  logic [              3:0] start_prinfo_w = '0;
  logic                     start_stcw = 1'b0;
  logic [   `SMB_SRT_W-1:0] start_srt = '0;
  logic [             15:0] start_apptag = '0;
  logic [             15:0] start_appmask = '0;
  logic                     stop = 1'b0;

  // Range RAM
  wire                      rg_rd_en;
  wire  [`SMB_CP_IDX_W-1:0] rg_rd_idx;
  logic [    `SMB_RG_W-1:0] rg_rd_data = '0;
  logic                     rg_rd_err = 1'b0;

  // Buffer DRAM
  wire                      dram_arvalid;
  logic                     dram_arready = 1'b0;
  wire  [   `SMB_DID_W-1:0] dram_arid;
  wire  [ `SMB_DADDR_W-1:0] dram_araddr;
  wire  [   `SMB_LEN_W-1:0] dram_arlen;
  logic                     dram_rvalid = 1'b0;
  logic [  `SMB_DATA_W-1:0] dram_rdata = '0;
  logic [              1:0] dram_rresp = '0;
  logic                     dram_rlast = 1'b0;
  wire                      dram_awvalid;
  logic                     dram_awready = 1'b0;
  wire  [   `SMB_DID_W-1:0] dram_awid;
  wire  [ `SMB_DADDR_W-1:0] dram_awaddr;
  wire  [   `SMB_LEN_W-1:0] dram_awlen;
  wire                      dram_wvalid;
  logic                     dram_wready = 1'b0;
  wire  [  `SMB_DATA_W-1:0] dram_wdata;
  wire  [  `SMB_STRB_W-1:0] dram_wstrb;
  wire                      dram_wlast;
  logic                     dram_bvalid = 1'b0;
  logic [              1:0] dram_bresp = '0;

  wire                      done;
  wire  [`SMB_STATUS_W-1:0] done_status;
  wire                      ev_valid;
  wire  [    `SMB_EV_W-1:0] ev_data;

  smb_copy_verify dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .data_base     (data_base),
      .meta_base     (meta_base),
      .start         (start),
      .start_tag     (start_tag),
      .start_qid     (start_qid),
      .start_nr      (start_nr),
      .start_total   (start_total),
      .start_lba4k   (start_lba4k),
      .start_tuple16 (start_tuple16),
      .start_pitype  (start_pitype),
      .start_pif     (start_pif),
      .start_sts     (start_sts),
      .start_prchk_r (start_prchk_r),
      .start_stcr    (start_stcr),
      .start_prinfo_w(start_prinfo_w),
      .start_stcw    (start_stcw),
      .start_srt     (start_srt),
      .start_apptag  (start_apptag),
      .start_appmask (start_appmask),
      .stop          (stop),
      .rg_rd_en      (rg_rd_en),
      .rg_rd_idx     (rg_rd_idx),
      .rg_rd_data    (rg_rd_data),
      .rg_rd_err     (rg_rd_err),
      .dram_arvalid  (dram_arvalid),
      .dram_arready  (dram_arready),
      .dram_arid     (dram_arid),
      .dram_araddr   (dram_araddr),
      .dram_arlen    (dram_arlen),
      .dram_rvalid   (dram_rvalid),
      .dram_rdata    (dram_rdata),
      .dram_rresp    (dram_rresp),
      .dram_rlast    (dram_rlast),
      .dram_awvalid  (dram_awvalid),
      .dram_awready  (dram_awready),
      .dram_awid     (dram_awid),
      .dram_awaddr   (dram_awaddr),
      .dram_awlen    (dram_awlen),
      .dram_wvalid   (dram_wvalid),
      .dram_wready   (dram_wready),
      .dram_wdata    (dram_wdata),
      .dram_wstrb    (dram_wstrb),
      .dram_wlast    (dram_wlast),
      .dram_bvalid   (dram_bvalid),
      .dram_bresp    (dram_bresp),
      .done          (done),
      .done_status   (done_status),
      .ev_valid      (ev_valid),
      .ev_data       (ev_data)
  );

  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int case_errors = 0;
  int outcomes[string];
  string case_name = "";

  function automatic void fail(string what);
    if (case_errors < 8) $error("cycle %0d: %s: %s", cycle, case_name, what);
    case_errors++;
  endfunction

  // Settings of the current case
  int pif;
  int sts;
  int pitype;
  int total;
  int ranges;
  int beats_per_sector;
  int per_line;
  int lines;
  int entry_bytes;
  bit lba4k;
  bit pract;
  bit stcr;
  bit stcw;
  bit [2:0] prchk_r;
  bit [2:0] prchk_w;
  bit [79:0] dest_srt;
  bit [15:0] lbat;
  bit [15:0] lbatm;
  bit [9:0] tag;
  bit [7:0] qid;
  bit [39:0] data_slot;
  bit [39:0] meta_slot;

  bit [79:0] range_srt[MaxSectors];
  bit [15:0] range_app[MaxSectors];
  bit [15:0] range_mask[MaxSectors];
  bit [63:0] range_slba[MaxSectors];
  int range_first[MaxSectors];
  int range_count[MaxSectors];
  bit range_parity[MaxSectors];

  bit [63:0] sector_guard[MaxSectors];
  bit [127:0] sector_tuple[MaxSectors];
  int sector_range[MaxSectors];
  int sector_index[MaxSectors];

  // Faults and DRAM behaviour of the case
  int read_err_beat;
  bit [1:0] read_err_resp;
  int write_err_index;
  int stop_after;
  int latency_min;
  int latency_max;
  int gap_percent;
  int ready_percent;
  int write_ready_percent;
  int b_latency_min;
  int b_latency_max;
  bit stop_at_first_read = 1'b0;

  // Expected outcome
  bit [10:0] want_status;
  bit [7:0] want_code;
  bit [31:0] want_info;
  int write_limit;
  bit [511:0] want_meta[MaxLines];
  bit [63:0] want_strb[MaxLines];

  // Buffer DRAM contents, one 64-byte line per entry
  bit [511:0] mem[longint unsigned];

  function automatic bit [511:0] read_line(longint unsigned line);
    if (mem.exists(line)) return mem[line];
    return '0;
  endfunction

  // Range RAM model
  always @(posedge clk) begin
    if (rg_rd_en) begin
      if (int'(rg_rd_idx) >= ranges) fail($sformatf("range %0d read past the list", rg_rd_idx));
      rg_rd_data[`SMB_RG_SLBA] <= range_slba[rg_rd_idx];
      rg_rd_data[`SMB_RG_NLB] <= 16'(range_count[rg_rd_idx] - 1);
      rg_rd_data[`SMB_RG_SRT] <= range_srt[rg_rd_idx];
      rg_rd_data[`SMB_RG_APPTAG] <= range_app[rg_rd_idx];
      rg_rd_data[`SMB_RG_APPMASK] <= range_mask[rg_rd_idx];
      rg_rd_err <= range_parity[rg_rd_idx];
    end else begin
      rg_rd_data <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      rg_rd_err  <= 1'($urandom);
    end
  end

  // DRAM read side
  typedef struct {
    longint unsigned addr;
    int len;
    int ready_at;
  } read_req_t;

  read_req_t read_queue[$];
  read_req_t read_burst;
  bit read_active = 1'b0;
  int read_beat = 0;
  int reads_sent = 0;
  int read_beats_sent = 0;
  int first_beat_cycle = -1;
  int last_beat_cycle = -1;
  longint unsigned want_ar_addr[$];
  int want_ar_len[$];
  int ar_seen = 0;
  bit ar_pending = 1'b0;
  bit aw_pending = 1'b0;
  bit stop_seen = 1'b0;

  always @(posedge clk) begin
    bit beat_out;
    cycle <= cycle + 1;

    // Take a read request
    if (dram_arvalid && !rst_n) fail("read request in reset");
    if (dram_arvalid && stop_seen && !ar_pending) fail("read request after stop");
    ar_pending = dram_arvalid && !dram_arready;
    if (dram_arvalid && dram_arready) begin
      read_req_t req;
      if (dram_arid !== `SMB_DID_COPY_READ) fail($sformatf("read ID %0d", dram_arid));
      if (ar_seen >= want_ar_addr.size()) begin
        fail($sformatf("read %0h beyond the %0d expected", dram_araddr, want_ar_addr.size()));
      end else if (dram_araddr !== want_ar_addr[ar_seen] || int'(dram_arlen) != want_ar_len[ar_seen]) begin
        fail($sformatf(
             "read %0d at %0h len %0d, expected %0h len %0d",
             ar_seen,
             dram_araddr,
             dram_arlen,
             want_ar_addr[ar_seen],
             want_ar_len[ar_seen]
             ));
      end
      if ((dram_araddr & 40'hFFF) + (dram_arlen + 1) * 64 > 4096) fail("read crosses 4 KiB");
      ar_seen++;
      req.addr = dram_araddr;
      req.len = dram_arlen;
      req.ready_at = cycle + $urandom_range(latency_min, latency_max);
      read_queue.push_back(req);
    end
    dram_arready <= ($urandom_range(0, 99) < ready_percent);

    // Hold each read back for a cycle, so that a stop can come with the first one
    if (stop_at_first_read) dram_arready <= dram_arvalid && !dram_arready;

    // Return read beats in order, with gaps
    beat_out = 1'b0;
    if (!read_active && read_queue.size() > 0 && read_queue[0].ready_at <= cycle) begin
      read_burst  = read_queue.pop_front();
      read_active = 1'b1;
      read_beat   = 0;
    end
    if (read_active && ($urandom_range(0, 99) >= gap_percent)) begin
      beat_out = 1'b1;
      dram_rdata <= read_line((read_burst.addr >> 6) + read_beat);
      dram_rlast <= (read_beat == read_burst.len);
      dram_rresp <= (read_beats_sent == read_err_beat) ? read_err_resp : `SMB_RESP_OKAY;
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      read_beats_sent++;
      if (read_beat == read_burst.len) begin
        read_active = 1'b0;
        reads_sent++;
      end
      read_beat++;
    end else begin
      dram_rdata <= {16{$urandom}};
      dram_rlast <= 1'($urandom);
      dram_rresp <= 2'($urandom);
    end
    dram_rvalid <= beat_out;
  end

  // DRAM write side
  longint unsigned aw_queue[$];
  int b_queue[$];
  int b_last_at = 0;
  int writes_seen = 0;
  int responses_sent = 0;

  always @(posedge clk) begin
    if (dram_awvalid && stop_seen && !aw_pending) fail("write request after stop");
    aw_pending = dram_awvalid && !dram_awready;
    if (dram_awvalid && dram_awready) begin
      if (dram_awid !== `SMB_DID_COPY_WRITE) fail($sformatf("write ID %0d", dram_awid));
      if (dram_awlen !== 8'd0) fail($sformatf("write length %0d", dram_awlen));
      aw_queue.push_back(dram_awaddr);
    end
    dram_awready <= ($urandom_range(0, 99) < write_ready_percent);

    // Apply a write and check it against the model
    if (dram_wvalid && dram_wready) begin
      longint unsigned addr;
      longint unsigned line;
      bit [511:0] value;
      if (aw_queue.size() == 0) begin
        fail("write data before its address");
      end else begin
        addr = aw_queue.pop_front();
        line = (addr - meta_slot) >> 6;
        if (dram_wlast !== 1'b1) fail("write without last");
        if (addr < meta_slot || (addr & 63) != 0 || line >= lines) begin
          fail($sformatf("write at %0h outside the tuple lines", addr));
        end else if (int'(line) != writes_seen) begin
          fail($sformatf("line %0d written as write %0d", line, writes_seen));
        end else if (writes_seen >= write_limit) begin
          fail($sformatf("line %0d written after the failing sector", line));
        end else begin
          if (dram_wstrb !== want_strb[line])
            fail($sformatf("line %0d strobes %0h, expected %0h", line, dram_wstrb, want_strb[line]
                 ));
          value = read_line(addr >> 6);
          for (int b = 0; b < 64; b++) begin
            if (dram_wstrb[b]) value[8*b+:8] = dram_wdata[8*b+:8];
          end
          if (value !== want_meta[line])
            fail($sformatf("line %0d written %0h, expected %0h", line, value, want_meta[line]));
          mem[addr>>6] = value;
        end
        writes_seen++;
        begin
          int at;
          at = cycle + $urandom_range(b_latency_min, b_latency_max);
          b_last_at = (at > b_last_at) ? at : b_last_at + 1;
        end
        b_queue.push_back(b_last_at);
      end
    end
    dram_wready <= ($urandom_range(0, 99) < write_ready_percent);

    // Answer writes in order
    if (b_queue.size() > 0 && b_queue[0] <= cycle) begin
      void'(b_queue.pop_front());
      dram_bvalid <= 1'b1;
      dram_bresp  <= (responses_sent == write_err_index) ? `SMB_RESP_SLVERR : `SMB_RESP_OKAY;
      responses_sent++;
    end else begin
      dram_bvalid <= 1'b0;
      dram_bresp  <= 2'($urandom);
    end

    stop_seen <= stop;
  end

  // Events and completion
  int events_seen = 0;
  bit [63:0] event_data;
  int done_seen = 0;
  bit [10:0] status_seen;
  int done_cycle = 0;

  always @(posedge clk) begin
    if (ev_valid) begin
      events_seen++;
      event_data = ev_data;
    end
    if (done) begin
      done_seen++;
      status_seen = done_status;
      done_cycle  = cycle;
      if (read_queue.size() != 0 || read_active || dram_rvalid)
        fail("done while reads are still out");
      if (aw_queue.size() != 0 || b_queue.size() != 0 || dram_bvalid || dram_wvalid)
        fail("done while writes are still out");
    end
  end

  // Build a case
  function automatic int pick_sts(int format);
    int low = tb_pi::sts_min(format);
    int high = tb_pi::sts_max(format);
    case ($urandom_range(
        0, 5
    ))
      0: return low;
      1: return high;
      default: return $urandom_range(low, high);
    endcase
  endfunction

  function automatic bit [79:0] random_field();
    return {$urandom, $urandom, $urandom} & tb_pi::field_ones(pif);
  endfunction

  function automatic bit [79:0] range_field(int first);
    bit [63:0] stag = tb_pi::stag_of(pif, sts, dest_srt);
    return tb_pi::compose(pif, sts, stag, tb_pi::expected_ref(pif, sts, pitype, dest_srt, first));
  endfunction

  // Lay out ranges, data and tuples that pass every check, to be broken afterwards
  task automatic build_case(bit big, int force_pitype = 0);
    int cuts[$];
    mem.delete();
    pif = $urandom_range(0, 2);
    sts = pick_sts(pif);
    pitype = (force_pitype != 0) ? force_pitype : $urandom_range(1, 3);
    lba4k = ($urandom_range(0, 3) == 0);
    if (lba4k) total = $urandom_range(1, 32);
    else if (big || $urandom_range(0, 4) == 0) total = $urandom_range(1, 256);
    else total = $urandom_range(1, 40);
    case ($urandom_range(
        0, 3
    ))
      0: ranges = 1;
      1: ranges = total;
      default: ranges = $urandom_range(1, (total < 8) ? total : 8);
    endcase
    beats_per_sector = lba4k ? 64 : 8;
    per_line = (pif == 0) ? 8 : 4;
    entry_bytes = tb_pi::entry_bytes(pif);
    lines = (total + per_line - 1) / per_line;
    pract = 1'($urandom);
    prchk_r = 3'($urandom);
    prchk_w = 3'($urandom);
    stcr = (sts != 0) && 1'($urandom);
    stcw = (sts != 0) && 1'($urandom);
    dest_srt = random_field();
    lbat = 16'($urandom_range(0, 16'hFFFE));
    lbatm = $urandom_range(0, 1) ? 16'hFFFF : 16'($urandom);
    tag = 10'($urandom);
    qid = 8'($urandom);
    data_base = 40'({$urandom, $urandom}) & 40'h7F_FFFE_0000;
    meta_base = 40'({$urandom, $urandom}) & 40'h7F_FFFF_F000;
    data_slot = data_base + (40'(tag) << 17);
    meta_slot = meta_base + (40'(tag) << 12);

    // Split the sectors into ranges
    cuts = {};
    for (int k = 1; k < total; k++) cuts.push_back(k);
    cuts.shuffle();
    while (cuts.size() > ranges - 1) void'(cuts.pop_back());
    cuts.push_back(0);
    cuts.push_back(total);
    cuts.sort();
    for (int r = 0; r < ranges; r++) begin
      range_first[r] = cuts[r];
      range_count[r] = cuts[r+1] - cuts[r];
      range_srt[r] = range_field(cuts[r]);
      range_mask[r] = $urandom_range(0, 1) ? 16'hFFFF : 16'($urandom);
      range_app[r] = 16'($urandom);
      range_slba[r] = {$urandom, $urandom};
      range_parity[r] = 1'b0;
      for (int j = 0; j < range_count[r]; j++) begin
        sector_range[cuts[r]+j] = r;
        sector_index[cuts[r]+j] = j;
      end
    end

    // Fill the data slot and make each sector's tuple
    for (int k = 0; k < total; k++) begin
      bit [63:0] state = tb_guard::init(pif);
      int r = sector_range[k];
      bit [15:0] app;
      for (int b = 0; b < beats_per_sector; b++) begin
        bit [511:0] beat = {16{$urandom}};
        mem[(data_slot>>6)+k*beats_per_sector+b] = beat;
        state = tb_guard_table::update_line(pif, state, beat);
      end
      sector_guard[k] = tb_guard::final_guard(pif, state);
      // Take an application tag that both masks accept, and the range's tag from it
      app = lbat ^ (16'($urandom) & ~lbatm & ~range_mask[r]);
      if (sector_index[k] == 0) range_app[r] = app ^ (16'($urandom) & ~range_mask[r]);
      sector_tuple[k] = tb_pi::pack(
          pif,
          sector_guard[k],
          app,
          tb_pi::compose(
              pif,
              sts,
              tb_pi::stag_of(
                  pif, sts, range_srt[r]
              ),
              tb_pi::expected_ref(
                  pif, sts, pitype, range_srt[r], sector_index[k]))
      );
    end

    read_err_beat = -1;
    read_err_resp = `SMB_RESP_OKAY;
    write_err_index = -1;
    stop_after = -1;
  endtask

  // Break the case in a few places
  task automatic break_case(int count);
    for (int n = 0; n < count; n++) begin
      int k = $urandom_range(0, total - 1);
      int r = $urandom_range(0, ranges - 1);
      int w = tb_pi::ref_width(pif, sts);
      case ($urandom_range(
          0, 9
      ))
        0, 1: sector_tuple[k] ^= tb_pi::flip(pif, sts, $urandom_range(0, 3));
        2:
        range_srt[r] = tb_pi::compose(
            pif,
            sts,
            tb_pi::stag_of(
                pif, sts, range_srt[r]
            ),
            tb_pi::ref_of(
                pif, sts, range_srt[r]) + 1
        );
        3: if (sts != 0) range_srt[r] ^= 80'd1 << (w + $urandom_range(0, sts - 1));
        4: range_app[r] ^= 16'h0101;
        5: sector_tuple[k] = tb_pi::escape(pif, pitype, sector_tuple[k], 1'($urandom));
        6: begin
          longint unsigned line = (data_slot >> 6) + k * beats_per_sector + $urandom_range(
              0, beats_per_sector - 1
          );
          mem[line] = mem[line] ^ (512'd1 << $urandom_range(0, 511));
        end
        7: sector_tuple[k] = {$urandom, $urandom, $urandom, $urandom};
        8: begin
          sector_tuple[k] = tb_pi::pack(
              pif,
              tb_pi::guard_of(
                  pif, sector_tuple[k]
              ),
              16'hFFFF,
              tb_pi::field_of(
                  pif, sector_tuple[k])
          );
        end
        default: begin
          if ($urandom_range(0, 1)) lbat ^= 16'h8000;
          else dest_srt ^= 80'd1 << $urandom_range(0, tb_pi::field_width(pif) - 1);
        end
      endcase
    end
  endtask

  // Work out the outcome from the specification
  task automatic model_case();
    int beat = 0;
    bit [127:0] entry_mask = (pif == 0) ? 128'h0000_0000_0000_0000_FFFF_FFFF_FFFF_FFFF : '1;
    want_status = `SMB_ST_SUCCESS;
    want_code   = 8'h00;
    want_info   = 32'd0;
    write_limit = lines;

    // Recompute each guard from the data as stored
    for (int k = 0; k < total; k++) begin
      bit [63:0] state = tb_guard::init(pif);
      for (int b = 0; b < beats_per_sector; b++)
      state = tb_guard_table::update_line(pif, state,
                                          read_line((data_slot >> 6) + k * beats_per_sector + b));
      sector_guard[k] = tb_guard::final_guard(pif, state);
      sector_tuple[k] &= entry_mask;
    end

    // Lay out the tuple lines, before and after the step
    for (int line = 0; line < lines; line++) begin
      bit [511:0] value = {16{$urandom}};
      want_strb[line] = '0;
      for (int lane = 0; lane < per_line; lane++) begin
        int k = line * per_line + lane;
        if (k < total) begin
          if (pif == 0) value[lane*64+:64] = sector_tuple[k][63:0];
          else value[lane*128+:128] = sector_tuple[k];
          for (int b = 0; b < entry_bytes; b++) want_strb[line][lane*entry_bytes+b] = 1'b1;
        end
      end
      mem[(meta_slot>>6)+line] = value;
      for (int lane = 0; lane < per_line; lane++) begin
        int k = line * per_line + lane;
        if (k < total) begin
          bit [127:0] t = pract ? tb_pi::generate_tuple(
              pif, sts, pitype, sector_guard[k], lbat, dest_srt, k
          ) : sector_tuple[k];
          if (pif == 0) value[lane*64+:64] = t[63:0];
          else value[lane*128+:128] = t;
        end
      end
      want_meta[line] = value;
    end

    // Walk the beats in order and find the first failure
    for (int line = 0; line < lines; line++) begin
      if (beat == read_err_beat) begin
        want_status = `SMB_ST_DATA_XFER_ERROR;
        want_code   = `SMB_EVC_DRAM_READ_ERR;
        want_info   = 32'(`SMB_ST_DATA_XFER_ERROR);
        write_limit = line;
        return;
      end
      beat++;
      for (int lane = 0; lane < per_line && line * per_line + lane < total; lane++) begin
        int k = line * per_line + lane;
        int r = sector_range[k];
        bit [10:0] source;
        bit [10:0] dest;
        if (read_err_beat >= beat && read_err_beat < beat + beats_per_sector) begin
          want_status = `SMB_ST_DATA_XFER_ERROR;
          want_code   = `SMB_EVC_DRAM_READ_ERR;
          want_info   = 32'(`SMB_ST_DATA_XFER_ERROR);
          write_limit = line;
          return;
        end
        beat += beats_per_sector;
        if (range_parity[r] && sector_index[k] == 0) begin
          want_status = `SMB_ST_INTERNAL_ERROR;
          want_code   = `SMB_EVC_PARITY;
          want_info   = 32'd0;
          write_limit = line;
          return;
        end
        source = tb_pi::check(
            pif,
            sts,
            pitype,
            prchk_r,
            stcr,
            sector_tuple[k],
            sector_guard[k],
            range_app[r],
            range_mask[r],
            range_srt[r],
            sector_index[k]
        );
        dest = pract ? `SMB_ST_SUCCESS : tb_pi::check(
            pif,
            sts,
            pitype,
            prchk_w,
            stcw,
            sector_tuple[k],
            sector_guard[k],
            lbat,
            lbatm,
            dest_srt,
            k
        );
        if (source != `SMB_ST_SUCCESS || dest != `SMB_ST_SUCCESS) begin
          want_status = (source != `SMB_ST_SUCCESS) ? source : dest;
          want_code   = `SMB_EVC_COPY_PI_FAIL;
          want_info   = 32'(want_status);
          write_limit = line;
          return;
        end
      end
    end

    // A failed write response fails a Copy that would pass
    if (write_err_index >= 0) begin
      want_status = `SMB_ST_DATA_XFER_ERROR;
      want_code   = `SMB_EVC_DRAM_WRITE_ERR;
      want_info   = 32'd0;
    end
  endtask

  // Expected read requests, in order
  task automatic plan_reads();
    want_ar_addr = {};
    want_ar_len  = {};
    for (int line = 0; line < lines; line++) begin
      int first = line * per_line;
      int count = (total - first < per_line) ? total - first : per_line;
      want_ar_addr.push_back(meta_slot + line * 64);
      want_ar_len.push_back(0);
      if (lba4k) begin
        for (int k = first; k < first + count; k++) begin
          want_ar_addr.push_back(data_slot + k * 4096);
          want_ar_len.push_back(63);
        end
      end else begin
        want_ar_addr.push_back(data_slot + first * 512);
        want_ar_len.push_back(count * 8 - 1);
      end
    end
  endtask

  function automatic string describe();
    return $sformatf(
        "%s type %0d sts %0d %0s %0d sectors in %0d ranges, PRINFOR %0b%03b STCR %0d PRINFOW %0b%03b STCW %0d",
        tb_pi::name(
            pif
        ),
        pitype,
        sts,
        lba4k ? "4K" : "512B",
        total,
        ranges,
        pract,
        prchk_r,
        stcr,
        pract,
        prchk_w,
        stcw
    );
  endfunction

  // Run the case and check what came back
  task automatic run_case(string name);
    int start_cycle;
    case_name   = $sformatf("%s (%s)", name, describe());
    case_errors = 0;
    plan_reads();
    ar_seen = 0;
    writes_seen = 0;
    responses_sent = 0;
    read_beats_sent = 0;
    reads_sent = 0;
    events_seen = 0;
    done_seen = 0;
    first_beat_cycle = -1;

    @(posedge clk);
    start <= 1'b1;
    start_tag <= tag;
    start_qid <= qid;
    start_nr <= 8'(ranges - 1);
    start_total <= 9'(total);
    start_lba4k <= lba4k;
    start_tuple16 <= (pif != 0);
    start_pitype <= 2'(pitype);
    start_pif <= 2'(pif);
    start_sts <= 7'(sts);
    start_prchk_r <= prchk_r;
    start_stcr <= stcr;
    start_prinfo_w <= {pract, prchk_w};
    start_stcw <= stcw;
    start_srt <= dest_srt;
    start_apptag <= lbat;
    start_appmask <= lbatm;
    @(posedge clk);
    start <= 1'b0;
    start_srt <= random_field();
    start_apptag <= 16'($urandom);
    start_qid <= 8'($urandom);
    start_cycle = cycle;

    while (done_seen == 0 && cycle - start_cycle < CaseCycles) begin
      if (stop_after >= 0 && cycle - start_cycle >= stop_after) stop <= 1'b1;
      if (stop_at_first_read && dram_arvalid) stop <= 1'b1;
      @(posedge clk);
    end
    stop <= 1'b0;
    repeat (20) @(posedge clk);

    if (done_seen != 1) fail($sformatf("%0d completions", done_seen));
    if (status_seen != want_status)
      fail($sformatf("status %03h, expected %03h", status_seen, want_status));
    if (want_status == `SMB_ST_SUCCESS && stop_after < 0) begin
      if (writes_seen != lines) fail($sformatf("%0d lines written of %0d", writes_seen, lines));
      if (ar_seen != want_ar_addr.size())
        fail($sformatf("%0d reads of %0d", ar_seen, want_ar_addr.size()));
    end
    if (want_status == `SMB_ST_SUCCESS) begin
      if (events_seen != 0) fail($sformatf("%0d events on success", events_seen));
    end else if (events_seen != 1) begin
      fail($sformatf("%0d events, expected one", events_seen));
    end else if (event_data[`SMB_EV_CODE] != want_code || event_data[`SMB_EV_INFO] != want_info ||
                 event_data[`SMB_EV_TAG] != tag || event_data[`SMB_EV_QID] != qid) begin
      fail($sformatf(
           "event %0h, expected code %02h info %0h tag %0d queue %0d",
           event_data,
           want_code,
           want_info,
           tag,
           qid
           ));
    end
    if (write_err_index >= 0 && responses_sent <= write_err_index)
      fail("the failing write response was never sent");
    if (dram_arvalid || dram_awvalid || dram_wvalid) fail("requests after done");

    if (case_errors == 0) passed++;
    else failed++;
    outcomes[$sformatf("%02h %03h", want_code, want_status)]++;
  endtask

  task automatic report(string name);
    $display("[%0t] %s: %0d passed, %0d failed so far", $time, name, passed, failed);
  endtask

  task automatic dram_timing(int speed);
    case (speed)
      0: begin
        latency_min = 1;
        latency_max = 4;
        gap_percent = 0;
        ready_percent = 100;
        write_ready_percent = 100;
        b_latency_min = 1;
        b_latency_max = 3;
      end
      1: begin
        latency_min = 5;
        latency_max = 60;
        gap_percent = 20;
        ready_percent = 70;
        write_ready_percent = 70;
        b_latency_min = 1;
        b_latency_max = 40;
      end
      2: begin
        latency_min = 1;
        latency_max = 4;
        gap_percent = 0;
        ready_percent = 100;
        write_ready_percent = 2;
        b_latency_min = 1;
        b_latency_max = 3;
      end
      default: begin
        latency_min = 1;
        latency_max = 200;
        gap_percent = 60;
        ready_percent = 30;
        write_ready_percent = 30;
        b_latency_min = 1;
        b_latency_max = 300;
      end
    endcase
  endtask

  // Random checks, faults and DRAM timing
  task automatic random_cases(int count);
    for (int n = 0; n < count; n++) begin
      dram_timing($urandom_range(0, 3));
      build_case(1'b0);
      if ($urandom_range(0, 2) != 0) break_case($urandom_range(1, 3));
      if ($urandom_range(0, 6) == 0)
        read_err_beat = $urandom_range(0, lines + total * beats_per_sector - 1);
      read_err_resp = $urandom_range(0, 1) ? `SMB_RESP_SLVERR : `SMB_RESP_DECERR;
      if ($urandom_range(0, 7) == 0) range_parity[$urandom_range(0, ranges-1)] = 1'b1;
      model_case();
      if (want_status == `SMB_ST_SUCCESS && $urandom_range(0, 5) == 0) begin
        write_err_index = $urandom_range(0, lines - 1);
        model_case();
      end
      run_case($sformatf("random %0d", n));
      if (n % 20 == 19) report($sformatf("random cases, %0d run", n + 1));
    end
  endtask

  // Stop in mid-step on clean cases
  task automatic stop_cases(int count);
    int cut_short = 0;
    for (int n = 0; n < count; n++) begin
      dram_timing($urandom_range(0, 3));
      build_case(1'b0);
      model_case();
      if (want_status != `SMB_ST_SUCCESS) begin
        $error("stop case %0d: clean case fails in the model", n);
        failed++;
        continue;
      end
      stop_after = $urandom_range(0, 30 + total * beats_per_sector);
      run_case($sformatf("stop %0d", n));
      if (writes_seen < lines) cut_short++;
    end
    report($sformatf("stops in mid-step, %0d of them before the last write", cut_short));
    if (cut_short == 0) begin
      $error("no stop came before the last write");
      failed++;
    end
  endtask

  // Hold the last write responses back
  task automatic late_write_cases(int count);
    for (int n = 0; n < count; n++) begin
      dram_timing(0);
      b_latency_min = 300 + 50 * n;
      b_latency_max = 300 + 50 * n;
      build_case(1'b0);
      model_case();
      run_case($sformatf("late write responses %0d", n));
      if (done_cycle - last_beat_cycle < 50)
        fail("done came before the held write responses could have returned");
    end
    report("late write responses");
  endtask

  // Turn off the checks of some sectors, or only seem to, with every destination check on
  task automatic escape_cases(int count);
    for (int n = 0; n < count; n++) begin
      dram_timing(0);
      build_case(1'b0, n % 3 + 1);
      pract   = 1'b0;
      prchk_w = 3'b111;
      for (int m = $urandom_range(1, 3); m > 0; m--) begin
        int k = $urandom_range(0, total - 1);
        if ($urandom_range(0, 1)) begin
          sector_tuple[k] = tb_pi::escape(pif, pitype, sector_tuple[k], 1'b1);
        end else begin
          sector_tuple[k] = tb_pi::pack(
              pif,
              tb_pi::guard_of(
                  pif, sector_tuple[k]
              ),
              16'hFFFF,
              tb_pi::field_of(
                  pif, sector_tuple[k])
          );
        end
      end
      model_case();
      run_case($sformatf("escapes %0d", n));
    end
    report("escapes");
  endtask

  // Fail a sector's guard with a read error on the very next beat, which must lose
  task automatic order_cases(int count);
    for (int n = 0; n < count; n++) begin
      int k;
      int line;
      int lane;
      dram_timing(0);
      build_case(1'b0);
      prchk_r[`SMB_PRCHK_GUARD] = 1'b1;
      k = $urandom_range(0, total - 1);
      line = k / per_line;
      lane = k % per_line;
      sector_tuple[k] ^= tb_pi::flip(pif, sts, 0);
      read_err_beat = line * (1 + per_line * beats_per_sector) + 1 + (lane + 1) * beats_per_sector;
      read_err_resp = `SMB_RESP_SLVERR;
      model_case();
      if (want_status != `SMB_ST_GUARD_ERROR) begin
        $error("order case %0d: the model expects %03h", n, want_status);
        failed++;
        continue;
      end
      run_case($sformatf("guard failure before a read error %0d", n));
    end
    report("guard failure then read error");
  endtask

  // Stop the step while its first read is out and fail that read. The read error must
  // still fail the Copy after the stop, and the step must wait for its event.
  task automatic stop_read_error_cases(int count);
    for (int n = 0; n < count; n++) begin
      dram_timing(0);
      build_case(1'b0);
      read_err_beat = 0;
      read_err_resp = (n % 2 == 0) ? `SMB_RESP_SLVERR : `SMB_RESP_DECERR;
      model_case();
      stop_at_first_read = 1'b1;
      run_case($sformatf("read error after a stop %0d", n));
      stop_at_first_read = 1'b0;
    end
    report("read errors after a stop");
  endtask

  // Measure the beat rate with no DRAM stalls
  task automatic rate_cases();
    for (int format = 0; format < 3; format++) begin
      real rate;
      dram_timing(0);
      latency_min = 24;
      latency_max = 24;
      build_case(1'b1);
      pif = format;
      sts = tb_pi::sts_min(format);
      lba4k = 1'b0;
      total = 256;
      ranges = 1;
      dest_srt = random_field();
      beats_per_sector = 8;
      per_line = (pif == 0) ? 8 : 4;
      entry_bytes = tb_pi::entry_bytes(pif);
      lines = total / per_line;
      range_first[0] = 0;
      range_count[0] = total;
      range_srt[0] = range_field(0);
      range_app[0] = lbat;
      range_mask[0] = 16'hFFFF;
      for (int k = 0; k < total; k++) begin
        sector_range[k] = 0;
        sector_index[k] = k;
        sector_tuple[k] = tb_pi::pack(pif, 64'd0, lbat, '0);
      end
      prchk_r = 3'b000;
      prchk_w = 3'b000;
      stcr = 1'b0;
      stcw = 1'b0;
      model_case();
      run_case($sformatf("rate %s", tb_pi::name(format)));
      rate = real'(read_beats_sent) / real'(last_beat_cycle - first_beat_cycle + 1);
      $display("[%0t] %s: %0d beats in %0d cycles, %0.3f beats per cycle", $time, tb_pi::name(
               format), read_beats_sent, last_beat_cycle - first_beat_cycle + 1, rate);
      if (rate < 0.9) begin
        $error("%s: beat rate %0.3f below 0.9", tb_pi::name(format), rate);
        failed++;
      end
    end
    report("beat rate");
  endtask

  string expected_outcomes[] = '{
      "00 000",
      "24 004",
      "23 004",
      "50 006",
      "28 282",
      "28 283",
      "28 284",
      "28 288"
  };

  initial begin
    $display("[%0t] Copy verify step", $time);
    dram_timing(0);
    read_err_beat = -1;
    write_err_index = -1;
    ranges = 1;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    rate_cases();
    random_cases(RandomCases);
    escape_cases(EscapeCases);
    order_cases(OrderCases);
    stop_cases(StopCases);
    late_write_cases(LateWriteCases);
    stop_read_error_cases(StopReadErrorCases);

    // Every kind of outcome must have been reached
    foreach (outcomes[key])
    $display("[%0t] code and status %s: %0d cases", $time, key, outcomes[key]);
    foreach (expected_outcomes[i]) begin
      if (!outcomes.exists(expected_outcomes[i])) begin
        $error("no case ended with code and status %s", expected_outcomes[i]);
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "smb_copy_verify unit test failed");
    $finish;
  end

endmodule
