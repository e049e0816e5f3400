// Guard references against published values

`include "smb_defs.vh"

package tb_guard_values_pkg;
`include "tb_crc.svh"
`include "tb_pi.svh"
endpackage

module tb_guard_values;
  import tb_guard_values_pkg::*;

  int passed;
  int failed;

  function automatic void expect_value(string what, bit [63:0] got, bit [63:0] want);
    if (got == want) begin
      passed++;
      $display("  %s: %h", what, got);
    end else begin
      failed++;
      $error("%s: %h, expected %h", what, got, want);
    end
  endfunction

  typedef byte unsigned bytes_t[];

  function automatic bytes_t fill(int count, int kind);
    bytes_t data = new[count];
    foreach (data[i]) data[i] = (kind == 0) ? 8'h00 : (kind == 1) ? 8'hFF : (kind == 2) ? 8'(i) : 8'(255 - i);
    return data;
  endfunction

  // Guard of a byte string through the table steps
  function automatic bit [63:0] table_guard(int pif, byte unsigned data[]);
    bit [63:0] state = tb_guard::init(pif);
    foreach (data[i]) state = tb_guard_table::update(pif, state, data[i]);
    return tb_guard::final_guard(pif, state);
  endfunction

  initial begin
    automatic bytes_t data;
    automatic bit [63:0] check_values[3] = '{64'hD0DB, 64'hE306_9283, 64'hAE8B_1486_0A79_9888};
    automatic bit [63:0] vectors_16[3] = '{64'h0000, 64'hA293, 64'h0224};
    automatic bit [63:0] vectors_32[3] = '{64'h8A91_36AA, 64'h62A8_AB43, 64'h46DD_794E};
    automatic bit [63:0] vectors_64[4] = '{64'h6482_D367_EB22_B64E, 64'hC0DD_BA73_02EC_A3AC, 64'h3E72_9F5F_6750_449C,
                                 64'h9A2D_F64B_8E9E_517E};
    automatic string kinds[4] = '{"zeros", "ones", "incrementing", "decrementing"};

    $display("check values over \"123456789\"");
    data = new[9];
    foreach (data[i]) data[i] = 8'h31 + 8'(i);
    for (int pif = 0; pif < 3; pif++) begin
      expect_value($sformatf("%s", tb_pi::name(pif)), tb_guard::of_bytes(pif, data), check_values[pif]);
      expect_value($sformatf("%s by table", tb_pi::name(pif)), table_guard(pif, data), check_values[pif]);
    end

    // Test cases of the NVM Command Set specification
    $display("32-byte and 4 KiB test cases");
    for (int k = 0; k < 3; k++) begin
      data = fill(32, k);
      expect_value($sformatf("16b Guard, 32 bytes %s", kinds[k]), tb_guard::of_bytes(0, data), vectors_16[k]);
      expect_value($sformatf("32b Guard, 32 bytes %s", kinds[k]), tb_guard::of_bytes(1, data), vectors_32[k]);
    end
    for (int k = 0; k < 4; k++) begin
      data = fill(4096, k);
      expect_value($sformatf("64b Guard, 4 KiB %s", kinds[k]), tb_guard::of_bytes(2, data), vectors_64[k]);
    end

    $display("table steps against the bit-serial guards on random sectors");
    for (int n = 0; n < 30; n++) begin
      automatic int pif = n % 3;
      data = new[(n % 2) ? 4096 : 512];
      foreach (data[i]) data[i] = 8'($urandom);
      expect_value($sformatf("%s, random sector %0d", tb_pi::name(pif), n), table_guard(pif, data),
                   tb_guard::of_bytes(pif, data));
    end

    // Bytes 1 to 16 in order show the big-endian fields in their places
    $display("tuple layout");
    begin
      automatic bit [127:0] want = '0;
      automatic bit [127:0] t;
      for (int k = 0; k < 16; k++) want[8*k+:8] = 8'(k + 1);
      t = tb_pi::pack(0, 64'h0102, 16'h0304, 80'h0506_0708);
      expect_value("16b Guard tuple", 64'(t), 64'(want));
      t = tb_pi::pack(1, 64'h0102_0304, 16'h0506, 80'h0708_090A_0B0C_0D0E_0F10);
      expect_value("32b Guard tuple, low bytes", t[63:0], want[63:0]);
      expect_value("32b Guard tuple, high bytes", t[127:64], want[127:64]);
      t = tb_pi::pack(2, 64'h0102_0304_0506_0708, 16'h090A, 80'h0B0C_0D0E_0F10);
      expect_value("64b Guard tuple, low bytes", t[63:0], want[63:0]);
      expect_value("64b Guard tuple, high bytes", t[127:64], want[127:64]);
    end

    $display("storage and reference tag split");
    expect_value("64b Guard, STS 8, storage tag", tb_pi::stag_of(2, 8, 80'hAB_1234_5678_9A), 64'hAB);
    expect_value("64b Guard, STS 8, reference tag", tb_pi::ref_of(2, 8, 80'hAB_1234_5678_9A), 64'h12_3456_789A);
    expect_value("32b Guard, STS 64, reference tag", tb_pi::ref_of(1, 64, 80'h1111_2222_3333_4444_5555),
                 64'h5555);
    expect_value("32b Guard, STS 16, storage tag", tb_pi::stag_of(1, 16, 80'h1111_2222_3333_4444_5555), 64'h1111);
    expect_value("16b Guard, STS 32, reference tag width", 64'(tb_pi::ref_width(0, 32)), 0);
    expect_value("type 1 reference tag wraps at 16 bits",
                 tb_pi::expected_ref(1, 64, 1, 80'h0000_0000_0000_0000_FFFE, 3), 64'h0001);
    expect_value("storage tag kept across the wrap",
                 tb_pi::stag_of(1, 64, tb_pi::field_of(1, tb_pi::generate_tuple(1, 64, 2, 0, 0,
                     80'hCAFE_0000_0000_0000_FFFF, 1))), 64'hCAFE_0000_0000_0000);

    // A generated tuple passes its own checks, and each broken field fails its check
    $display("generated tuples against the checks");
    for (int pif = 0; pif < 3; pif++)
      for (int choice = 0; choice < 3; choice++)
        for (int pitype = 1; pitype <= 3; pitype++) begin
          automatic int sts = (choice == 0) ? tb_pi::sts_min(pif) : (choice == 1) ? tb_pi::sts_max(pif) :
              (tb_pi::sts_min(pif) + tb_pi::sts_max(pif)) / 2;
          automatic int w = tb_pi::ref_width(pif, sts);
          automatic bit [79:0] init = {$urandom, $urandom, $urandom};
          automatic bit [63:0] guard = {$urandom, $urandom} & tb_guard::mask(pif);
          automatic int i = $urandom % 256;
          automatic bit [127:0] t = tb_pi::generate_tuple(pif, sts, pitype, guard, 16'h1234, init, i);
          automatic string what = $sformatf("%s, STS %0d, type %0d", tb_pi::name(pif), sts, pitype);
          bit [10:0] want[4];
          want[0] = `SMB_ST_GUARD_ERROR;
          want[1] = `SMB_ST_APPTAG_ERROR;
          want[2] = (pitype == 3 || w == 0) ? `SMB_ST_SUCCESS : `SMB_ST_REFTAG_ERROR;
          want[3] = (sts == 0) ? `SMB_ST_SUCCESS : `SMB_ST_STORTAG_ERROR;
          expect_value({what, ", clean"}, 64'(tb_pi::check(pif, sts, pitype, 3'b111, 1, t, guard, 16'h1234, 16'hFFFF,
                                                          init, i)), 64'(`SMB_ST_SUCCESS));
          for (int kind = 0; kind < 4; kind++)
            expect_value($sformatf("%s, field %0d broken", what, kind),
                         64'(tb_pi::check(pif, sts, pitype, 3'b111, 1, t ^ tb_pi::flip(pif, sts, kind), guard, 16'h1234,
                                          16'hFFFF, init, i)), 64'(want[kind]));
          expect_value({what, ", escape with a bad guard"},
                       64'(tb_pi::check(pif, sts, pitype, 3'b111, 1, tb_pi::escape(pif, pitype, t, 1), guard, 16'h1234,
                                        16'hFFFF, init, i)), 64'(`SMB_ST_SUCCESS));
        end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "guard check values failed");
    $finish;
  end
endmodule
