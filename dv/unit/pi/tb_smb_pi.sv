// Protection information unit testbench

module tb_smb_pi;

  localparam int BeatBytes = 64;
  localparam int MaxBytes = 4096;
  localparam int UserW = 8;
  localparam logic [15:0] CrcPoly = 16'h8BB7;
  localparam int WatchdogCycles = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic in_valid;
  logic [511:0] in_data;
  logic in_first;
  logic in_last;
  logic [15:0] in_guard;
  logic in_check;
  logic [63:0] in_tuple;
  logic [31:0] in_reftag;
  logic [15:0] in_apptag;
  logic [15:0] in_appmask;
  logic [1:0] in_pitype;
  logic [2:0] in_prchk;
  logic [UserW-1:0] in_user;

  wire out_valid;
  wire [511:0] out_data;
  wire out_last;
  wire [15:0] out_guard;
  wire [63:0] out_tuple;
  wire out_guard_err;
  wire out_app_err;
  wire out_ref_err;
  wire [UserW-1:0] out_user;

  smb_pi #(
      .USER_W(UserW)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .in_first     (in_first),
      .in_last      (in_last),
      .in_guard     (in_guard),
      .in_check     (in_check),
      .in_tuple     (in_tuple),
      .in_reftag    (in_reftag),
      .in_apptag    (in_apptag),
      .in_appmask   (in_appmask),
      .in_pitype    (in_pitype),
      .in_prchk     (in_prchk),
      .in_user      (in_user),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .out_last     (out_last),
      .out_guard    (out_guard),
      .out_tuple    (out_tuple),
      .out_guard_err(out_guard_err),
      .out_app_err  (out_app_err),
      .out_ref_err  (out_ref_err),
      .out_user     (out_user)
  );

  // Write-side instance, which passes a checked host tuple on unchanged
  wire w_out_valid;
  wire [511:0] w_out_data;
  wire w_out_last;
  wire [15:0] w_out_guard;
  wire [63:0] w_out_tuple;
  wire w_out_guard_err;
  wire w_out_app_err;
  wire w_out_ref_err;
  wire [UserW-1:0] w_out_user;

  smb_pi #(
      .USER_W    (UserW),
      .WRITE_SIDE(1)
  ) dut_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .in_first     (in_first),
      .in_last      (in_last),
      .in_guard     (in_guard),
      .in_check     (in_check),
      .in_tuple     (in_tuple),
      .in_reftag    (in_reftag),
      .in_apptag    (in_apptag),
      .in_appmask   (in_appmask),
      .in_pitype    (in_pitype),
      .in_prchk     (in_prchk),
      .in_user      (in_user),
      .out_valid    (w_out_valid),
      .out_data     (w_out_data),
      .out_last     (w_out_last),
      .out_guard    (w_out_guard),
      .out_tuple    (w_out_tuple),
      .out_guard_err(w_out_guard_err),
      .out_app_err  (w_out_app_err),
      .out_ref_err  (w_out_ref_err),
      .out_user     (w_out_user)
  );

  int write_checked = 0;
  int write_failed = 0;

  always #5 clk = ~clk;

  // Stop a hung run
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // Advance the reference guard one bit at a time
  function automatic logic [15:0] crc_byte(logic [15:0] crc, logic [7:0] data);
    for (int i = 7; i >= 0; i--) begin
      logic feedback = crc[15] ^ data[i];
      crc = {crc[14:0], 1'b0} ^ (feedback ? CrcPoly : 16'h0000);
    end
    return crc;
  endfunction

  // One sector under test
  class sector_t;
    byte unsigned data[];
    int length;
    logic [15:0] crc;
    logic check;
    logic [1:0] pitype;
    logic [2:0] prchk;
    logic [31:0] reftag;
    logic [15:0] apptag;
    logic [15:0] appmask;
    logic [63:0] tuple;
    int next_beat;
    logic [15:0] model_guard;
    logic [15:0] fed_guard;
    bit failed;

    function new(int length_bytes);
      length = length_bytes;
      data   = new[length];
      foreach (data[i]) data[i] = 8'($urandom);
      check = 1'b0;
      pitype = 2'd1;
      prchk = 3'b111;
      reftag = $urandom;
      apptag = 16'($urandom);
      appmask = 16'hFFFF;
      next_beat = 0;
      model_guard = 16'h0000;
      fed_guard = 16'($urandom);
      failed = 1'b0;
      compute_crc();
      tuple = pack(crc, apptag, reftag);
    endfunction

    function void compute_crc();
      crc = 16'h0000;
      foreach (data[i]) crc = crc_byte(crc, data[i]);
    endfunction

    function int beats();
      return length / BeatBytes;
    endfunction

    function logic [511:0] beat(int index);
      logic [511:0] value;
      for (int b = 0; b < BeatBytes; b++) value[8*b+:8] = data[index*BeatBytes+b];
      return value;
    endfunction
  endclass

  // Lay out a tuple as it sits in memory
  function automatic logic [63:0] pack(logic [15:0] guard, logic [15:0] app, logic [31:0] ref_tag);
    logic [ 7:0] bytes [8];
    logic [63:0] value;
    bytes[0] = guard[15:8];
    bytes[1] = guard[7:0];
    bytes[2] = app[15:8];
    bytes[3] = app[7:0];
    bytes[4] = ref_tag[31:24];
    bytes[5] = ref_tag[23:16];
    bytes[6] = ref_tag[15:8];
    bytes[7] = ref_tag[7:0];
    for (int k = 0; k < 8; k++) value[8*k+:8] = bytes[k];
    return value;
  endfunction

  // Predict the error flags of a finished sector
  function automatic logic [2:0] predict_errors(sector_t s);
    logic [15:0] stored_guard = {s.tuple[7:0], s.tuple[15:8]};
    logic [15:0] stored_app = {s.tuple[23:16], s.tuple[31:24]};
    logic [31:0] stored_ref = {s.tuple[39:32], s.tuple[47:40], s.tuple[55:48], s.tuple[63:56]};
    logic guard_err, app_err, ref_err;
    bit escape;
    if (!s.check || s.pitype == 2'd0) return 3'b000;
    if (s.pitype == 2'd3) escape = (stored_app == 16'hFFFF) && (stored_ref == 32'hFFFF_FFFF);
    else escape = (stored_app == 16'hFFFF);
    if (escape) return 3'b000;
    guard_err = s.prchk[2] && (stored_guard != s.crc);
    app_err   = s.prchk[1] && ((stored_app & s.appmask) != (s.apptag & s.appmask));
    ref_err   = s.prchk[0] && (s.pitype != 2'd3) && (stored_ref != s.reftag);
    return {guard_err, app_err, ref_err};
  endfunction

  // Corrupt or escape the stored tuple at random
  function automatic void mutate_tuple(sector_t s);
    int pick = $urandom_range(0, 9);
    logic [15:0] g = s.crc;
    logic [15:0] a = s.apptag;
    logic [31:0] r = s.reftag;
    if ($urandom_range(0, 2) == 0) g ^= 16'(1 << $urandom_range(0, 15));
    if ($urandom_range(0, 2) == 0) a ^= 16'($urandom) | 16'h0001;
    if ($urandom_range(0, 2) == 0) r ^= $urandom | 32'h1;
    if (pick == 0) a = 16'hFFFF;
    if (pick == 1) begin
      a = 16'hFFFF;
      r = 32'hFFFF_FFFF;
    end
    if (pick == 2) r = 32'hFFFF_FFFF;
    s.tuple = pack(g, a, r);
  endfunction

  int passed = 0;
  int failed = 0;

  // Expected output of the beat driven last cycle
  bit exp_valid = 1'b0;
  logic [511:0] exp_data;
  logic exp_last;
  logic [UserW-1:0] exp_user;
  sector_t exp_sector;

  function automatic void note_fail(sector_t s, string what);
    if (!s.failed) $error("sector mismatch: %s", what);
    s.failed = 1'b1;
  endfunction

  // Compare the outputs against the beat driven one cycle earlier
  task automatic check_outputs();
    if (out_valid !== exp_valid) begin
      $error("out_valid %b, expected %b", out_valid, exp_valid);
      if (exp_valid) exp_sector.failed = 1'b1;
      else failed++;
    end
    if (!exp_valid) begin
      if (w_out_valid !== 1'b0 || w_out_last !== 1'b0) begin
        $error("write side active without a beat");
        failed++;
      end
      if (out_last !== 1'b0 || out_guard_err !== 1'b0 || out_app_err !== 1'b0 || out_ref_err !== 1'b0) begin
        $error("flags set without a beat");
        failed++;
      end
      return;
    end
    if (out_data !== exp_data) note_fail(exp_sector, "data");
    if (out_user !== exp_user) note_fail(exp_sector, "user");
    if (out_last !== exp_last) note_fail(exp_sector, "last");
    if (out_guard !== exp_sector.model_guard)
      note_fail(exp_sector, $sformatf("guard %h, expected %h", out_guard, exp_sector.model_guard));
    exp_sector.fed_guard = out_guard;
    if (w_out_valid !== 1'b1 || w_out_data !== exp_data || w_out_user !== exp_user ||
        w_out_last !== exp_last || w_out_guard !== exp_sector.model_guard)
      note_fail(exp_sector, "write side beat");
    if (exp_last) begin
      logic [63:0] want_tuple;
      want_tuple = exp_sector.check ? exp_sector.tuple :
          pack(exp_sector.crc, exp_sector.apptag, exp_sector.reftag);
      if (w_out_tuple !== want_tuple)
        note_fail(exp_sector, $sformatf("write side tuple %h, expected %h", w_out_tuple, want_tuple
                  ));
      if ({w_out_guard_err, w_out_app_err, w_out_ref_err} !== predict_errors(exp_sector))
        note_fail(exp_sector, "write side errors");
      if (exp_sector.check) write_checked++;
      if (predict_errors(exp_sector) != 3'b000) write_failed++;
      if (out_tuple !== pack(exp_sector.crc, exp_sector.apptag, exp_sector.reftag))
        note_fail(exp_sector, $sformatf("tuple %h", out_tuple));
      if ({out_guard_err, out_app_err, out_ref_err} !== predict_errors(exp_sector))
        note_fail(exp_sector, $sformatf(
                  "errors %b%b%b, expected %b",
                  out_guard_err,
                  out_app_err,
                  out_ref_err,
                  predict_errors(
                      exp_sector
                  )
                  ));
    end else if (out_guard_err !== 1'b0 || out_app_err !== 1'b0 || out_ref_err !== 1'b0 ||
                 w_out_guard_err !== 1'b0 || w_out_app_err !== 1'b0 || w_out_ref_err !== 1'b0) begin
      note_fail(exp_sector, "error flag before the last beat");
    end
  endtask

  task automatic drive_idle();
    in_valid  = 1'b0;
    in_data   = {16{$urandom}};
    in_first  = 1'($urandom);
    in_last   = 1'($urandom);
    in_guard  = 16'($urandom);
    in_check  = 1'($urandom);
    in_tuple  = {$urandom, $urandom};
    in_user   = 8'($urandom);
    exp_valid = 1'b0;
  endtask

  // Drive one beat of a sector, seeded as a caller would
  task automatic drive_beat(sector_t s, int slot);
    int index = s.next_beat;
    in_valid = 1'b1;
    in_data = s.beat(index);
    in_first = (index == 0);
    in_last = (index == s.beats() - 1);
    in_guard = s.fed_guard;
    in_check = s.check;
    in_tuple = s.tuple;
    in_reftag = s.reftag;
    in_apptag = s.apptag;
    in_appmask = s.appmask;
    in_pitype = s.pitype;
    in_prchk = s.prchk;
    in_user = {7'($urandom), slot[0]};
    if (index == 0) s.model_guard = 16'h0000;
    for (int b = 0; b < BeatBytes; b++)
      s.model_guard = crc_byte(s.model_guard, s.data[index*BeatBytes+b]);
    exp_valid  = 1'b1;
    exp_data   = in_data;
    exp_last   = in_last;
    exp_user   = in_user;
    exp_sector = s;
    s.next_beat++;
  endtask

  function automatic void score(sector_t s);
    if (s.failed) failed++;
    else passed++;
  endfunction

  // Feed two sectors beat by beat in random order with gaps
  task automatic run_pair(sector_t a, sector_t b, int gap_pct);
    sector_t pair[2];
    pair[0] = a;
    pair[1] = b;
    while (pair[0].next_beat < pair[0].beats() || (pair[1] != null && pair[1].next_beat < pair[1].beats())) begin
      @(posedge clk);
      #1;
      check_outputs();
      if ($urandom_range(0, 99) < gap_pct) begin
        drive_idle();
      end else begin
        int slot = (pair[1] == null) ? 0 : $urandom_range(0, 1);
        if (pair[slot].next_beat >= pair[slot].beats()) slot = 1 - slot;
        drive_beat(pair[slot], slot);
      end
    end
    @(posedge clk);
    #1;
    check_outputs();
    drive_idle();
    score(a);
    if (b != null) score(b);
  endtask

  // Build a checked sector from the random parameters
  function automatic sector_t random_checked(int length_bytes);
    sector_t s = new(length_bytes);
    s.check   = 1'($urandom_range(0, 3) != 0);
    s.pitype  = 2'($urandom);
    s.prchk   = 3'($urandom);
    s.appmask = ($urandom_range(0, 1) == 0) ? 16'hFFFF : 16'($urandom);
    mutate_tuple(s);
    return s;
  endfunction

  // Check known answers from the bit-serial model
  task automatic known_answers();
    byte unsigned text[9] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    logic [15:0] crc = 16'h0000;
    sector_t s;
    foreach (text[i]) crc = crc_byte(crc, text[i]);
    if (crc == 16'hD0DB) begin
      passed++;
    end else begin
      $error("model check value %h, expected d0db", crc);
      failed++;
    end
    for (int pattern = 0; pattern < 4; pattern++) begin
      for (int size = 512; size <= MaxBytes; size += MaxBytes - 512) begin
        s = new(size);
        foreach (s.data[i]) begin
          case (pattern)
            0: s.data[i] = 8'h00;
            1: s.data[i] = 8'hFF;
            2: s.data[i] = 8'(i);
            default: s.data[i] = (i == 0) ? 8'h80 : 8'h00;
          endcase
        end
        s.compute_crc();
        s.tuple = pack(s.crc, s.apptag, s.reftag);
        s.check = 1'b1;
        run_pair(s, null, 0);
        $display("  known answer: pattern %0d, %0d bytes, guard %h", pattern, size, s.crc);
      end
    end
  endtask

  // Sweep every type, PRCHK and tuple fault
  task automatic check_rules();
    for (int pitype = 0; pitype < 4; pitype++) begin
      for (int prchk = 0; prchk < 8; prchk++) begin
        for (int fault = 0; fault < 10; fault++) begin
          sector_t s = new(512);
          logic [15:0] g = s.crc;
          logic [15:0] a = s.apptag;
          logic [31:0] r = s.reftag;
          s.check  = (fault != 9);
          s.pitype = 2'(pitype);
          s.prchk  = 3'(prchk);
          case (fault)
            1: g ^= 16'h0100;
            2: a ^= 16'h0010;
            3: r ^= 32'h0100_0000;
            4: begin
              g = ~g;
              a = ~a;
              r = ~r;
            end
            5: a = 16'hFFFF;
            6: begin
              a = 16'hFFFF;
              r = 32'hFFFF_FFFF;
              g = ~g;
            end
            7: begin
              r = 32'hFFFF_FFFF;
              g = ~g;
            end
            8: begin
              s.appmask = 16'h00F0;
              a ^= 16'hFF0F;
            end
            9: begin
              g = ~g;
              a = ~a;
              r = ~r;
            end
            default: ;
          endcase
          s.tuple = pack(g, a, r);
          run_pair(s, null, 10);
        end
      end
      $display("  rules: type %0d done, %0d passed, %0d failed", pitype, passed, failed);
    end
  endtask

  // Run random interleaved sectors with faults
  task automatic random_pairs(int count);
    for (int n = 0; n < count; n++) begin
      int size_a = ($urandom_range(0, 3) == 0) ? 4096 : 512;
      int size_b = ($urandom_range(0, 3) == 0) ? 4096 : 512;
      run_pair(random_checked(size_a), random_checked(size_b), $urandom_range(0, 40));
      if (n % 50 == 49)
        $display("  random: %0d pairs, %0d passed, %0d failed", n + 1, passed, failed);
    end
  endtask

  // Reset in the middle of a sector, then send a sector at once
  task automatic reset_mid_sector();
    sector_t a = random_checked(4096);
    sector_t b;
    int stop_after = $urandom_range(3, 40);
    for (int n = 0; n < stop_after; n++) begin
      @(posedge clk);
      #1;
      check_outputs();
      drive_beat(a, 0);
    end
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    drive_beat(a, 0);
    for (int n = 0; n < 3; n++) begin
      @(posedge clk);
      #1;
      if (out_valid !== 1'b0 || out_last !== 1'b0 || out_guard_err || out_app_err || out_ref_err) begin
        $error("outputs active in reset");
        a.failed = 1'b1;
      end
      drive_beat(a, 0);
    end
    score(a);
    b = random_checked(512);
    rst_n = 1'b1;
    drive_beat(b, 0);
    run_pair(b, null, 0);
  endtask

  initial begin
    drive_idle();
    in_reftag  = '0;
    in_apptag  = '0;
    in_appmask = '0;
    in_pitype  = '0;
    in_prchk   = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    $display("known answers");
    known_answers();
    $display("check and escape rules");
    check_rules();
    $display("random interleaved sectors");
    random_pairs(400);
    $display("reset in mid-sector");
    for (int n = 0; n < 10; n++) reset_mid_sector();

    $display("write side: %0d sectors checked, %0d of them failing", write_checked, write_failed);
    if ((write_checked == 0) || (write_failed == 0)) begin
      $error("write side checks not reached");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "smb_pi unit test failed");
    $finish;
  end

endmodule
