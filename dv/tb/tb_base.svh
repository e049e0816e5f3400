// Testbench utilities

class tb_log;
  static virtual tb_ctl_if ctl;
  static int errors = 0;
  static int max_print = 100;
  static bit verbose = 0;

  static function void error(string msg);
    errors++;
    if (errors <= max_print) $display("[cycle %0d] ERROR %s", now(), msg);
    if (errors == max_print) $display("[cycle %0d] further errors are counted only", now());
  endfunction

  static function void info(string msg);
    $display("[cycle %0d] %s", now(), msg);
  endfunction

  static function void debug(string msg);
    if (verbose) $display("[cycle %0d] %s", now(), msg);
  endfunction

  static function longint now();
    return (ctl == null) ? 0 : ctl.cycle;
  endfunction
endclass

// Faults planted in what the agents report, to prove the checks can fail
class tb_fault;
  localparam int NONE = 0;
  localparam int READ_DATA = 1;
  localparam int CQE_PHASE = 2;
  localparam int MSIX_DATA = 3;
  localparam int DRAM_DATA = 4;
  localparam int DESC_NLB = 5;
  localparam int LATE_B = 6;
  localparam int CQE_CID = 7;
  localparam int CQE_STATUS = 8;
  localparam int CREDIT = 9;
  localparam int LAST = 9;
  static int kind = NONE;
  static bit fired = 0;

  static function bit active(int k);
    return kind == k && fired;
  endfunction

  static function bit fire(int k);
    if (kind != k || fired) return 0;
    fired = 1;
    return 1;
  endfunction
endclass

// Mix a 64-bit key with the splitmix64 finalizer
function automatic bit [63:0] tb_mix64(bit [63:0] x);
  x = x + 64'h9E37_79B9_7F4A_7C15;
  x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
  return x ^ (x >> 31);
endfunction

function automatic bit [511:0] tb_pattern_line(bit [63:0] key);
  bit [511:0] line;
  for (int k = 0; k < 8; k++) line[64*k+:64] = tb_mix64({key[60:0], 3'(k)});
  return line;
endfunction

function automatic bit [63:0] tb_admin_data_key(bit [15:0] cid);
  return 64'h1D00_0000_0000 ^ (64'(cid) << 16);
endfunction

function automatic int tb_urand_range(int lo, int hi);
  if (hi <= lo) return lo;
  return lo + int'($urandom % (hi - lo + 1));
endfunction

function automatic bit tb_chance(int pct);
  return int'($urandom % 100) < pct;
endfunction

// Sparse byte memory of 64-byte lines
class tb_mem;
  bit [511:0] lines[bit [63:0]];
  bit [63:0] salt;

  function new(bit [63:0] salt);
    this.salt = salt;
  endfunction

  function void clear();
    lines.delete();
  endfunction

  function bit [511:0] read_line(bit [63:0] addr);
    bit [63:0] idx = addr >> 6;
    if (lines.exists(idx)) return lines[idx];
    return tb_pattern_line(idx ^ salt);
  endfunction

  function bit has_line(bit [63:0] addr);
    return lines.exists(addr >> 6);
  endfunction

  function void write_line(bit [63:0] addr, bit [511:0] data, bit [63:0] strb);
    bit [511:0] line;
    bit [63:0] idx = addr >> 6;
    if (&strb) begin
      lines[idx] = data;
      return;
    end
    line = read_line(addr);
    for (int i = 0; i < 64; i++) if (strb[i]) line[8*i+:8] = data[8*i+:8];
    lines[idx] = line;
  endfunction

  function bit [7:0] read_byte(bit [63:0] addr);
    bit [511:0] line = read_line(addr);
    return line[8*addr[5:0]+:8];
  endfunction

  function void write_byte(bit [63:0] addr, bit [7:0] value);
    bit [511:0] data;
    data[8*addr[5:0]+:8] = value;
    write_line(addr, data, 64'd1 << addr[5:0]);
  endfunction

  function bit [31:0] read32(bit [63:0] addr);
    bit [511:0] line = read_line(addr);
    return line[8*addr[5:0]+:32];
  endfunction

  function void write32(bit [63:0] addr, bit [31:0] value);
    bit [511:0] data;
    data[8*addr[5:0]+:32] = value;
    write_line(addr, data, 64'hF << addr[5:0]);
  endfunction

  function bit [63:0] read64(bit [63:0] addr);
    bit [511:0] line = read_line(addr);
    return line[8*addr[5:0]+:64];
  endfunction

  function void write64(bit [63:0] addr, bit [63:0] value);
    bit [511:0] data;
    data[8*addr[5:0]+:64] = value;
    write_line(addr, data, 64'hFF << addr[5:0]);
  endfunction
endclass
