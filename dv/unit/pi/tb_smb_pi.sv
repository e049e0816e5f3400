// Protection information unit testbench

`timescale 1ns / 1ps
`include "tb_crc.svh"

module tb_smb_pi;

  localparam int BeatBytes = 64;
  localparam int UserW = 8;
  localparam int NumStreams = 4;
  localparam int WatchdogCycles = 2_000_000;

  localparam int FormatGuard16 = 0;
  localparam int FormatGuard32 = 1;
  localparam int FormatGuard64 = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic in_valid = 1'b0;
  logic [511:0] in_data = '0;
  logic in_first = 1'b0;
  logic in_last = 1'b0;
  logic in_check = 1'b0;
  logic [127:0] in_tuple = '0;
  logic [79:0] in_srt = '0;
  logic [15:0] in_apptag = '0;
  logic [15:0] in_appmask = '0;
  logic [1:0] in_pitype = '0;
  logic [1:0] in_pif = '0;
  logic [6:0] in_sts = '0;
  logic [2:0] in_prchk = '0;
  logic in_stc = 1'b0;
  logic [UserW-1:0] in_user = '0;

  // Each instance gets back its own running guard, straight from its output when the
  // same stream had the beat before, as the callers in the design wire it
  logic guard_bypass = 1'b0;
  logic [63:0] guard_held[2] = '{default: '0};
  wire [63:0] in_guard[2];

  wire out_valid[2];
  wire [511:0] out_data[2];
  wire out_last[2];
  wire [63:0] out_guard[2];
  wire [127:0] out_tuple[2];
  wire out_guard_err[2];
  wire out_app_err[2];
  wire out_ref_err[2];
  wire out_st_err[2];
  wire [UserW-1:0] out_user[2];

  for (genvar side = 0; side < 2; side++) begin : g_side
    assign in_guard[side] = guard_bypass ? out_guard[side] : guard_held[side];

    smb_pi #(
        .USER_W    (UserW),
        .WRITE_SIDE(side)
    ) dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (in_valid),
        .in_data      (in_data),
        .in_first     (in_first),
        .in_last      (in_last),
        .in_guard     (in_guard[side]),
        .in_check     (in_check),
        .in_tuple     (in_tuple),
        .in_srt       (in_srt),
        .in_apptag    (in_apptag),
        .in_appmask   (in_appmask),
        .in_pitype    (in_pitype),
        .in_pif       (in_pif),
        .in_sts       (in_sts),
        .in_prchk     (in_prchk),
        .in_stc       (in_stc),
        .in_user      (in_user),
        .out_valid    (out_valid[side]),
        .out_data     (out_data[side]),
        .out_last     (out_last[side]),
        .out_guard    (out_guard[side]),
        .out_tuple    (out_tuple[side]),
        .out_guard_err(out_guard_err[side]),
        .out_app_err  (out_app_err[side]),
        .out_ref_err  (out_ref_err[side]),
        .out_st_err   (out_st_err[side]),
        .out_user     (out_user[side])
    );
  end

  logic [1:0] field_pif = '0;
  logic [6:0] field_sts = '0;
  logic [79:0] field_srt = '0;
  wire [79:0] field_ref_mask;
  wire [79:0] field_st_mask;
  wire [79:0] field_srt_next;

  smb_pi_field field (
      .pif     (field_pif),
      .sts     (field_sts),
      .srt     (field_srt),
      .ref_mask(field_ref_mask),
      .st_mask (field_st_mask),
      .srt_next(field_srt_next)
  );

  always #5 clk = ~clk;

  // Stop a hung run
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // Format model

  function automatic int field_width(int pif);
    case (pif)
      FormatGuard16: return 32;
      FormatGuard32: return 80;
      default: return 48;
    endcase
  endfunction

  function automatic int guard_bytes(int pif);
    return tb_guard::width(pif) / 8;
  endfunction

  function automatic int tuple_bytes(int pif);
    return (pif == FormatGuard16) ? 8 : 16;
  endfunction

  function automatic int sts_min(int pif);
    return (pif == FormatGuard32) ? 16 : 0;
  endfunction

  function automatic int sts_max(int pif);
    case (pif)
      FormatGuard16: return 32;
      FormatGuard32: return 64;
      FormatGuard64: return 48;
      default: return 0;
    endcase
  endfunction

  function automatic string format_name(int pif);
    case (pif)
      FormatGuard16: return "16b";
      FormatGuard32: return "32b";
      default: return "64b";
    endcase
  endfunction

  function automatic logic [79:0] low_ones(int count);
    logic [79:0] value = '0;
    for (int i = 0; i < count && i < 80; i++) value[i] = 1'b1;
    return value;
  endfunction

  function automatic logic [79:0] ref_mask_of(int pif, int sts);
    return low_ones(field_width(pif) - sts);
  endfunction

  function automatic logic [79:0] st_mask_of(int pif, int sts);
    return low_ones(field_width(pif)) & ~ref_mask_of(pif, sts);
  endfunction

  function automatic logic [79:0] srt_next_of(int pif, int sts, logic [79:0] srt);
    logic [79:0] ref_mask = ref_mask_of(pif, sts);
    return (srt & st_mask_of(pif, sts)) | ((srt + 80'd1) & ref_mask);
  endfunction

  function automatic logic [127:0] tuple_mask(int pif);
    return (pif == FormatGuard16) ? {64'd0, {64{1'b1}}} : {128{1'b1}};
  endfunction

  // Lay out guard, application tag and field big endian, tuple byte 0 lowest
  function automatic logic [127:0] pack_tuple(int pif, logic [63:0] guard, logic [15:0] app,
                                              logic [79:0] srt);
    int guard_n = guard_bytes(pif);
    int field_n = field_width(pif) / 8;
    logic [127:0] tuple = '0;
    for (int j = 0; j < guard_n; j++) tuple[8*j+:8] = guard[8*(guard_n-1-j)+:8];
    tuple[8*guard_n+:8] = app[15:8];
    tuple[8*(guard_n+1)+:8] = app[7:0];
    for (int j = 0; j < field_n; j++) tuple[8*(guard_n+2+j)+:8] = srt[8*(field_n-1-j)+:8];
    return tuple;
  endfunction

  function automatic logic [63:0] tuple_guard(int pif, logic [127:0] tuple);
    int guard_n = guard_bytes(pif);
    logic [63:0] guard = '0;
    for (int j = 0; j < guard_n; j++) guard[8*(guard_n-1-j)+:8] = tuple[8*j+:8];
    return guard;
  endfunction

  function automatic logic [15:0] tuple_app(int pif, logic [127:0] tuple);
    int guard_n = guard_bytes(pif);
    return {tuple[8*guard_n+:8], tuple[8*(guard_n+1)+:8]};
  endfunction

  function automatic logic [79:0] tuple_srt(int pif, logic [127:0] tuple);
    int guard_n = guard_bytes(pif);
    int field_n = field_width(pif) / 8;
    logic [79:0] srt = '0;
    for (int j = 0; j < field_n; j++) srt[8*(field_n-1-j)+:8] = tuple[8*(guard_n+2+j)+:8];
    return srt;
  endfunction

  // One sector and the command fields it is checked with
  class pi_sector;
    int id;
    int stream;
    int pif;
    int pitype;
    int sts;
    bit stc;
    bit [2:0] prchk;
    bit check;
    logic [15:0] apptag;
    logic [15:0] appmask;
    logic [79:0] srt;
    byte unsigned data[];
    logic [63:0] guard;
    logic [127:0] tuple;
    string fault;
    int next_beat;
    bit failed;

    function new(int pif_value, int bytes, bit fill);
      pif = pif_value;
      pitype = 1;
      sts = sts_min(pif_value);
      stc = 1'b0;
      prchk = 3'b111;
      check = 1'b1;
      apptag = 16'($urandom_range(0, 16'hFFFE));
      appmask = 16'hFFFF;
      srt = {$urandom, $urandom, $urandom} & low_ones(field_width(pif_value));
      data = new[bytes];
      if (fill) begin
        foreach (data[i]) data[i] = 8'($urandom);
        guard = tb_guard::of_bytes(pif, data);
      end
      fault = "clean";
      next_beat = 0;
      failed = 1'b0;
    endfunction

    // Take the data and guard of another sector of the same format
    function void share_data(pi_sector other);
      data  = other.data;
      guard = other.guard;
    endfunction

    function int beats();
      return data.size() / BeatBytes;
    endfunction

    function logic [511:0] beat(int index);
      logic [511:0] value;
      for (int b = 0; b < BeatBytes; b++) value[8*b+:8] = data[index*BeatBytes+b];
      return value;
    endfunction

    // Store the tuple a host would send, with noise above a 16b Guard tuple
    function void store_clean();
      tuple = pack_tuple(pif, guard, apptag, srt) | ({$urandom, $urandom, $urandom, $urandom} & ~tuple_mask(pif));
    endfunction

    function string describe();
      return $sformatf(
          "sector %0d: %s type %0d sts %0d stc %0d prchk %03b check %0d %0d B, %s",
          id,
          format_name(pif),
          pitype,
          sts,
          stc,
          prchk,
          check,
          data.size(),
          fault
      );
    endfunction
  endclass

  typedef pi_sector sector_list[$];

  // Expected error flags {guard, app, ref, storage} of a sector
  function automatic logic [3:0] model_errors(pi_sector s);
    logic [63:0] guard = tuple_guard(s.pif, s.tuple);
    logic [15:0] app = tuple_app(s.pif, s.tuple);
    logic [79:0] srt = tuple_srt(s.pif, s.tuple);
    logic [79:0] ref_mask = ref_mask_of(s.pif, s.sts);
    logic [79:0] st_mask = st_mask_of(s.pif, s.sts);
    bit escape;
    logic [3:0] errors;
    if (!s.check || s.pitype == 0) return 4'b0000;
    if (s.pitype == 3) escape = (app == 16'hFFFF) && (srt == low_ones(field_width(s.pif)));
    else escape = (app == 16'hFFFF);
    if (escape) return 4'b0000;
    errors[3] = s.prchk[2] && (guard != s.guard);
    errors[2] = s.prchk[1] && (((app ^ s.apptag) & s.appmask) != 16'h0000);
    errors[1] = s.prchk[0] && (s.pitype != 3) && (((srt ^ s.srt) & ref_mask) != '0);
    errors[0] = s.stc && (s.sts != 0) && (((srt ^ s.srt) & st_mask) != '0);
    return errors;
  endfunction

  // Expected output tuple of one instance
  function automatic logic [127:0] model_tuple(pi_sector s, int side);
    if (side == 1 && s.check) return s.tuple;
    return pack_tuple(s.pif, s.guard, s.apptag, s.srt);
  endfunction

  int passed = 0;
  int failed = 0;
  int sector_count = 0;
  int error_sectors = 0;

  // One beat in flight, or an idle cycle
  class pi_beat;
    pi_sector sector;
    int index;
    bit last;
    logic [511:0] data;
    logic [UserW-1:0] user;
  endclass

  // What was driven at the last two edges: the beat and whether reset was low
  pi_beat pipe_beat[2];
  bit pipe_reset[2] = '{1'b1, 1'b1};
  bit pipe_ignore[2] = '{1'b1, 1'b1};
  int last_stream = -1;
  bit hold_reset = 1'b1;
  bit reset_driven = 1'b1;
  logic [63:0] stream_guard[2][NumStreams];

  function automatic void mismatch(pi_sector s, int side, string what, logic [127:0] expected,
                                   logic [127:0] seen, bit flags = 1'b0);
    string values = flags ? $sformatf("%04b, seen %04b", expected[3:0], seen[3:0]) :
        $sformatf("%0h, seen %0h", expected, seen);
    if (!s.failed)
      $error("cycle %0d: %s, WRITE_SIDE %0d: %s expected %s", cycle, s.describe(), side, what,
             values);
    s.failed = 1'b1;
  endfunction

  function automatic void stray(int side, string what);
    $error("cycle %0d: WRITE_SIDE %0d: %s without a beat", cycle, side, what);
    failed++;
  endfunction

  // Compare both instances against the beat driven two edges ago
  function automatic void check_outputs();
    pi_beat b = pipe_beat[1];
    if (pipe_ignore[1]) return;
    for (int side = 0; side < 2; side++) begin
      logic [3:0] seen_errors = {
        out_guard_err[side], out_app_err[side], out_ref_err[side], out_st_err[side]
      };
      if (b == null || pipe_reset[1]) begin
        if (out_valid[side] !== 1'b0) stray(side, "out_valid");
        if (out_last[side] !== 1'b0) stray(side, "out_last");
        if (seen_errors !== 4'b0000) stray(side, "error flag");
        continue;
      end
      if (out_valid[side] !== 1'b1) mismatch(b.sector, side, "out_valid", 1, out_valid[side]);
      if (out_data[side] !== b.data)
        mismatch(b.sector, side, $sformatf("beat %0d data", b.index), b.data, out_data[side]);
      if (out_user[side] !== b.user)
        mismatch(b.sector, side, $sformatf("beat %0d user", b.index), b.user, out_user[side]);
      if (out_last[side] !== b.last)
        mismatch(b.sector, side, $sformatf("beat %0d last", b.index), b.last, out_last[side]);
      stream_guard[side][b.sector.stream] = out_guard[side];
      if (b.last) begin
        logic [127:0] want = model_tuple(b.sector, side);
        logic [127:0] mask = '1;

        // A type 0 namespace ignores the format, so its kept metadata is compared whole
        if (side == 1 && b.sector.check && b.sector.pitype != 0) mask = tuple_mask(b.sector.pif);
        if ((out_tuple[side] & mask) !== (want & mask))
          mismatch(b.sector, side, "tuple", want & mask, out_tuple[side] & mask);
        if (seen_errors !== model_errors(b.sector))
          mismatch(b.sector, side, "errors g/a/r/s", model_errors(b.sector), seen_errors, 1'b1);
      end else if (seen_errors !== 4'b0000) begin
        mismatch(b.sector, side, $sformatf("beat %0d errors g/a/r/s", b.index), 0, seen_errors,
                 1'b1);
      end
    end
    if (b != null && b.last && !pipe_reset[1]) begin
      sector_count++;
      if (model_errors(b.sector) != 4'b0000) error_sectors++;
      if (b.sector.failed) failed++;
      else passed++;
    end
  endfunction

  // Drive one beat of a sector, or idle inputs full of noise
  task automatic drive(pi_sector s);
    pi_beat b = null;
    if (s == null) begin
      in_valid <= 1'b0;
      in_data <= {16{$urandom}};
      in_first <= 1'($urandom);
      in_last <= 1'($urandom);
      in_check <= 1'($urandom);
      in_tuple <= {$urandom, $urandom, $urandom, $urandom};
      in_user <= UserW'($urandom);
      guard_bypass <= 1'b0;
      guard_held[0] <= {$urandom, $urandom};
      guard_held[1] <= {$urandom, $urandom};
      last_stream = -1;
    end else begin
      b = new();
      b.sector = s;
      b.index = s.next_beat;
      b.last = (b.index == s.beats() - 1);
      b.data = s.beat(b.index);
      b.user = UserW'($urandom);
      in_valid <= 1'b1;
      in_data <= b.data;
      in_first <= (b.index == 0);
      in_last <= b.last;
      in_check <= s.check;
      in_tuple <= s.tuple;
      in_srt <= s.srt;
      in_apptag <= s.apptag;
      in_appmask <= s.appmask;
      in_pitype <= 2'(s.pitype);
      in_pif <= 2'(s.pif);
      in_sts <= 7'(s.sts);
      in_prchk <= s.prchk;
      in_stc <= s.stc;
      in_user <= b.user;
      if (b.index == 0) begin
        guard_bypass <= 1'b0;
        guard_held[0] <= {$urandom, $urandom};
        guard_held[1] <= {$urandom, $urandom};
      end else begin
        guard_bypass <= (last_stream == s.stream);
        guard_held[0] <= stream_guard[0][s.stream];
        guard_held[1] <= stream_guard[1][s.stream];
      end
      last_stream = s.stream;
      s.next_beat++;
    end
    rst_n <= !hold_reset;
    pipe_beat[1] = pipe_beat[0];
    pipe_reset[1] = pipe_reset[0];
    pipe_ignore[1] = pipe_ignore[0];
    pipe_beat[0] = b;
    pipe_reset[0] = hold_reset;
    pipe_ignore[0] = 1'b0;

    // Skip the beat ahead of a reset, which an asynchronous reset may clear
    if (hold_reset && !reset_driven) pipe_ignore[1] = 1'b1;
    reset_driven = hold_reset;
  endtask

  // Advance one edge: check, then drive
  task automatic step(pi_sector s);
    @(posedge clk);
    check_outputs();
    drive(s);
  endtask

  task automatic flush();
    repeat (2) step(null);
  endtask

  // Interleave the sectors of several streams beat by beat, with random gaps
  task automatic run_streams(pi_sector streams[NumStreams][$], int gap_pct);
    forever begin
      int ready[$];
      for (int n = 0; n < NumStreams; n++) if (streams[n].size() != 0) ready.push_back(n);
      if (ready.size() == 0) break;
      if ($urandom_range(0, 99) < gap_pct) begin
        step(null);
      end else begin
        int n = ready[$urandom_range(0, ready.size() - 1)];
        pi_sector s = streams[n][0];
        s.stream = n;
        step(s);
        if (s.next_beat == s.beats()) void'(streams[n].pop_front());
      end
    end
    flush();
  endtask

  int next_id = 0;

  function automatic pi_sector new_sector(int pif, int bytes, bit fill = 1'b1);
    pi_sector s = new(pif, bytes, fill);
    s.id = next_id++;
    return s;
  endfunction

  // Run sectors one after another on one stream
  task automatic run_serial(pi_sector list[$], int gap_pct);
    pi_sector streams[NumStreams][$];
    streams[0] = list;
    run_streams(streams, gap_pct);
  endtask

  function automatic void tally(string name, bit ok);
    if (ok) passed++;
    else begin
      failed++;
      $error("cycle %0d: %s", cycle, name);
    end
  endfunction

  task automatic report(string name);
    $display("[%0t] %s: %0d passed, %0d failed so far", $time, name, passed, failed);
  endtask

  // Check the guard references against the published check values
  task automatic guard_references();
    byte unsigned text[] = new[9];
    logic [63:0] expected[3] = '{64'hD0DB, 64'hE306_9283, 64'hAE8B_1486_0A79_9888};
    foreach (text[i]) text[i] = 8'h31 + 8'(i);
    for (int pif = 0; pif < 3; pif++) begin
      logic [63:0] seen = tb_guard::of_bytes(pif, text);
      tally($sformatf("%s guard of \"123456789\" is %0h, expected %0h", format_name(pif), seen,
                      expected[pif]), seen === expected[pif]);
    end
    report("guard references");
  endtask

  // Drive the field logic with one value and check it at the next edge
  task automatic field_case(int pif, int sts, logic [79:0] srt);
    logic [79:0] ref_mask = ref_mask_of(pif, sts);
    logic [79:0] st_mask = st_mask_of(pif, sts);
    logic [79:0] next = srt_next_of(pif, sts, srt);
    field_pif <= 2'(pif);
    field_sts <= 7'(sts);
    field_srt <= srt;
    step(null);
    tally($sformatf("field %s sts %0d srt %0h: masks %0h %0h next %0h, expected %0h %0h %0h",
                    format_name(pif), sts, srt, field_ref_mask, field_st_mask, field_srt_next,
                    ref_mask, st_mask, next),
          field_ref_mask === ref_mask && field_st_mask === st_mask && field_srt_next === next);
  endtask

  // Sweep every STS of every format, with reference tags at the wrap
  task automatic field_sweep();
    for (int pif = 0; pif < 3; pif++) begin
      logic [79:0] all = low_ones(field_width(pif));
      for (int sts = sts_min(pif); sts <= sts_max(pif); sts++) begin
        logic [79:0] ref_mask = ref_mask_of(pif, sts);
        logic [79:0] st_mask = st_mask_of(pif, sts);
        logic [79:0] noise = {$urandom, $urandom, $urandom} & all;
        field_case(pif, sts, '0);
        field_case(pif, sts, all);
        field_case(pif, sts, ref_mask);
        field_case(pif, sts, (noise & st_mask) | ref_mask);
        field_case(pif, sts, (noise & st_mask) | (ref_mask & ~80'd1));
        field_case(pif, sts, st_mask);
        for (int n = 0; n < 4; n++) field_case(pif, sts, {$urandom, $urandom, $urandom} & all);
      end
    end
    step(null);
    report("storage and reference field");
  endtask

  // Every format, type, size, PRCHK and direction with clean tuples
  task automatic clean_sweep();
    pi_sector list[$];
    for (int pif = 0; pif < 3; pif++) begin
      for (int pitype = 0; pitype < 4; pitype++) begin
        for (int size = 0; size < 2; size++) begin
          for (int check = 0; check < 2; check++) begin
            for (int prchk = 0; prchk < 8; prchk++) begin
              pi_sector s = new_sector(pif, size ? 4096 : 512);
              s.pitype = pitype;
              s.check = check;
              s.prchk = 3'(prchk);
              s.sts = $urandom_range(sts_min(pif), sts_max(pif));
              s.stc = (s.sts != 0) && $urandom_range(0, 1);

              // Type 0 ignores STS, so give it values outside the format's range too
              if (pitype == 0 && prchk >= 4) begin
                s.sts = $urandom_range(0, 127);
                s.stc = $urandom_range(0, 1);
              end
              case ((prchk + check) % 4)
                1: foreach (s.data[i]) s.data[i] = 8'h00;
                2: foreach (s.data[i]) s.data[i] = 8'hFF;
                3: foreach (s.data[i]) s.data[i] = 8'(i);
                default: ;
              endcase
              s.guard = tb_guard::of_bytes(pif, s.data);
              s.store_clean();
              list.push_back(s);
            end
          end
        end
      end
      run_serial(list, 0);
      list.delete();
      report($sformatf("clean sectors, %s", format_name(pif)));
    end
  endtask

  // Flip each bit of each tuple field, one sector per bit
  task automatic bit_flips();
    for (int pif = 0; pif < 3; pif++) begin
      pi_sector base = new_sector(pif, 512);
      for (int pitype = 1; pitype < 4; pitype++) begin
        pi_sector list[$];
        for (int k = 0; k < 8 * tuple_bytes(pif); k++) begin
          pi_sector s = new_sector(pif, 512, 1'b0);
          s.share_data(base);
          s.pitype = pitype;
          s.sts = (sts_min(pif) + sts_max(pif)) / 2;
          s.stc = 1'b1;
          s.appmask = (k % 3 == 2) ? 16'($urandom) : 16'hFFFF;
          s.prchk = (k % 5 == 4) ? 3'($urandom) : 3'b111;
          s.store_clean();
          s.tuple[k] = ~s.tuple[k];
          s.fault = $sformatf("tuple bit %0d flipped, appmask %h", k, s.appmask);
          list.push_back(s);
        end
        run_serial(list, 10);
      end
      report($sformatf("single-bit faults, %s", format_name(pif)));
    end
  endtask

  // Sweep STS with STC on and off, faulting each side of the tag boundary
  task automatic storage_tags();
    for (int pif = 0; pif < 3; pif++) begin
      pi_sector base = new_sector(pif, 512);
      pi_sector list[$];
      for (int sts = sts_min(pif); sts <= sts_max(pif); sts++) begin
        int w = field_width(pif) - sts;
        for (int stc = 0; stc < 2; stc++) begin
          for (int fault = 0; fault < 4; fault++) begin
            pi_sector s = new_sector(pif, 512, 1'b0);
            logic [79:0] srt;
            s.share_data(base);
            s.pitype = 1 + (fault + sts) % 3;
            s.sts = sts;
            s.stc = stc;
            s.store_clean();
            srt = s.srt;
            case (fault)
              1: if (w > 0) srt[w-1] = ~srt[w-1];
              2: if (sts > 0) srt[w] = ~srt[w];
              3: if (sts > 0) srt[field_width(pif)-1] = ~srt[field_width(pif)-1];
              default: ;
            endcase
            s.tuple = (s.tuple & ~tuple_mask(pif)) | pack_tuple(pif, s.guard, s.apptag, srt);
            s.fault = $sformatf("stored field %0h", srt);
            list.push_back(s);
          end
        end
      end
      run_serial(list, 5);
      report($sformatf("storage tags, %s", format_name(pif)));
    end
  endtask

  // Escape values, and values that just miss them
  task automatic escapes();
    pi_sector list[$];
    for (int pif = 0; pif < 3; pif++) begin
      int sts_choice[3] = '{sts_min(pif), (sts_min(pif) + sts_max(pif)) / 2, sts_max(pif)};
      for (int pitype = 0; pitype < 4; pitype++) begin
        for (int pick = 0; pick < 3; pick++) begin
          for (int kind = 0; kind < 6; kind++) begin
            pi_sector s = new_sector(pif, 512);
            logic [79:0] all = low_ones(field_width(pif));
            logic [15:0] app = 16'hFFFF;
            logic [79:0] srt = all;
            s.pitype = pitype;
            s.sts = sts_choice[pick];
            s.stc = (s.sts != 0);
            s.prchk = 3'b111;
            case (kind)
              1: srt = ~s.srt & all;
              2: srt[$urandom_range(0, field_width(pif) - 1)] = 1'b0;
              3: app = 16'hFFFE;
              4: app = 16'h7FFF;
              5: begin
                s.apptag = 16'hFFFF;
                app = 16'hFFFF;
                srt = s.srt;
              end
              default: ;
            endcase
            s.tuple = pack_tuple(pif, ~s.guard, app, srt);
            s.fault = $sformatf("escape case %0d, stored app %h field %0h, guard inverted", kind,
                                app, srt);
            list.push_back(s);
          end
        end
      end
    end
    run_serial(list, 20);
    report("escapes");
  endtask

  // Commands whose reference tags cross the wrap, then stored fields that miss it
  task automatic reference_wrap();
    pi_sector list[$];
    for (int pif = 0; pif < 3; pif++) begin
      int sts_choice[4] = '{sts_min(pif), (sts_min(pif) + sts_max(pif)) / 2, sts_max(pif) - 1,
                            sts_max(pif)};
      for (int pick = 0; pick < 4; pick++) begin
        for (int pitype = 1; pitype < 4; pitype++) begin
          int sts = sts_choice[pick];
          logic [79:0] all = low_ones(field_width(pif));
          logic [79:0] srt = ({$urandom, $urandom, $urandom} & st_mask_of(pif, sts)) |
              (ref_mask_of(pif, sts) & ~80'd1);
          pi_sector command[$];
          for (int i = 0; i < 6; i++) begin
            pi_sector s = new_sector(pif, (i == 1) ? 4096 : 512);
            logic [79:0] stored;
            s.pitype = pitype;
            s.sts = sts;
            s.stc = 1'b1;
            s.srt = (i < 4) ? srt : command[2].srt;
            stored = s.srt;
            if (i == 4) begin
              stored = (command[1].srt + 80'd1) & all;
              s.fault = $sformatf("stored field %0h carried past the reference tag", stored);
            end else if (i == 5) begin
              stored = command[1].srt;
              s.fault = $sformatf("stored field %0h of the sector before", stored);
            end else begin
              s.fault = $sformatf("sector %0d of the command", i);
            end
            s.tuple = pack_tuple(pif, s.guard, s.apptag, stored);
            command.push_back(s);
            list.push_back(s);
            if (pitype != 3) srt = srt_next_of(pif, sts, srt);
          end
        end
      end
    end
    run_serial(list, 10);
    report("reference tag wrap");
  endtask

  // Build one random command of a stream, clean or with a fault per sector
  function automatic sector_list random_command(int fault_pct);
    int pif = $urandom_range(0, 2);
    int pitype = $urandom_range(0, 3);
    int sts = $urandom_range(sts_min(pif), sts_max(pif));
    bit stc = (sts != 0) && $urandom_range(0, 1);
    bit check = $urandom_range(0, 3) != 0;
    bit [2:0] prchk = 3'($urandom);
    logic [15:0] apptag = 16'($urandom_range(0, 16'hFFFE));
    logic [15:0] appmask = $urandom_range(0, 1) ? 16'hFFFF : 16'($urandom);
    logic [79:0] ref_mask = ref_mask_of(pif, sts);
    logic [79:0] srt = {$urandom, $urandom, $urandom} & low_ones(field_width(pif));
    int count = $urandom_range(1, 6);
    int bytes = $urandom_range(0, 3) == 0 ? 4096 : 512;
    sector_list list;
    if ($urandom_range(0, 2) == 0) srt = (srt & ~ref_mask) | ((ref_mask - 80'($urandom_range(0, 3))) & ref_mask);
    for (int i = 0; i < count; i++) begin
      pi_sector s = new_sector(pif, bytes);
      s.pitype = pitype;
      s.sts = sts;
      s.stc = stc;
      s.check = check;
      s.prchk = prchk;
      s.apptag = apptag;
      s.appmask = appmask;
      s.srt = srt;
      s.store_clean();
      if ($urandom_range(0, 99) < fault_pct) begin
        case ($urandom_range(0, 3))
          0: begin
            int k = $urandom_range(0, 8 * tuple_bytes(pif) - 1);
            s.tuple[k] = ~s.tuple[k];
            s.fault = $sformatf("tuple bit %0d flipped", k);
          end
          1: begin
            s.tuple = pack_tuple(pif, ~s.guard, 16'hFFFF, s.srt);
            s.fault = "application tag escape";
          end
          2: begin
            s.tuple = pack_tuple(pif, s.guard, 16'hFFFF, low_ones(field_width(pif)));
            s.fault = "escape of every type";
          end
          default: begin
            s.tuple = {$urandom, $urandom, $urandom, $urandom};
            s.fault = "random tuple";
          end
        endcase
      end
      list.push_back(s);
      if (pitype != 3) srt = srt_next_of(pif, sts, srt);
    end
    return list;
  endfunction

  // Interleave random commands on every stream
  task automatic interleaved(int rounds);
    for (int r = 0; r < rounds; r++) begin
      pi_sector streams[NumStreams][$];
      for (int n = 0; n < NumStreams; n++) begin
        int commands = $urandom_range(1, 3);
        for (int c = 0; c < commands; c++) streams[n] = {streams[n], random_command(30)};
      end
      run_streams(streams, $urandom_range(0, 3) * 15);
      if (r % 10 == 9) report($sformatf("interleaved streams, round %0d", r + 1));
    end
  endtask

  // Reset in the middle of sectors, then run clean traffic
  task automatic reset_mid_sector(int count);
    for (int n = 0; n < count; n++) begin
      pi_sector streams[NumStreams][$];
      pi_sector list[$];
      pi_sector s = new_sector($urandom_range(0, 2), 4096);
      int held = $urandom_range(1, 4);
      s.store_clean();
      repeat ($urandom_range(2, 40)) step(s);
      hold_reset = 1'b1;
      repeat (held) step($urandom_range(0, 1) ? s : null);
      hold_reset = 1'b0;
      step(null);
      for (int m = 0; m < NumStreams; m++) streams[m] = random_command(30);
      run_streams(streams, 20);
    end
    report("reset in mid-sector");
  endtask

  initial begin
    $display("[%0t] protection information engine, %0d streams", $time, NumStreams);
    repeat (4) step(null);
    hold_reset = 1'b0;
    step(null);

    guard_references();
    field_sweep();
    clean_sweep();
    bit_flips();
    storage_tags();
    escapes();
    reference_wrap();
    interleaved(60);
    reset_mid_sector(8);

    $display("[%0t] %0d sectors, %0d of them with an expected error", $time, sector_count,
             error_sectors);
    if (error_sectors == 0 || error_sectors == sector_count) begin
      $error("the sectors never or always expect an error");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "smb_pi unit test failed");
    $finish;
  end

endmodule
