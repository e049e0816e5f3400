// Guard references of the protection information formats

`ifndef TB_CRC_SVH
`define TB_CRC_SVH

// Bit-serial guards, one data bit per step, so they share nothing with the
// matrix form of the design
class tb_guard;
  static function bit [63:0] poly(int pif);
    case (pif)
      0: return 64'h0000_0000_0000_8BB7;
      1: return 64'h0000_0000_1EDC_6F41;
      default: return 64'hAD93_D235_94C9_3659;
    endcase
  endfunction

  static function int width(int pif);
    case (pif)
      0: return 16;
      1: return 32;
      default: return 64;
    endcase
  endfunction

  static function bit [63:0] mask(int pif);
    return (width(pif) == 64) ? '1 : ((64'd1 << width(pif)) - 1);
  endfunction

  // Reverse the low bits of a polynomial for the reflected formats
  static function bit [63:0] reflected_poly(int pif);
    bit [63:0] p = poly(pif);
    bit [63:0] r = '0;
    for (int i = 0; i < width(pif); i++) r[width(pif)-1-i] = p[i];
    return r;
  endfunction

  // Start a sector
  static function bit [63:0] init(int pif);
    return (pif == 0) ? 64'd0 : mask(pif);
  endfunction

  // Fold one byte into the running state
  static function bit [63:0] update(int pif, bit [63:0] state, bit [7:0] data);
    int w = width(pif);
    if (pif == 0) begin
      for (int i = 7; i >= 0; i--) begin
        bit feedback = state[w-1] ^ data[i];
        state = (state << 1) & mask(pif);
        if (feedback) state ^= poly(pif);
      end
    end else begin
      for (int i = 0; i < 8; i++) begin
        bit feedback = state[0] ^ data[i];
        state = state >> 1;
        if (feedback) state ^= reflected_poly(pif);
      end
    end
    return state;
  endfunction

  // End a sector: the guard as stored in the tuple, zero-extended
  static function bit [63:0] final_guard(int pif, bit [63:0] state);
    return (pif == 0) ? state : ((state ^ mask(pif)) & mask(pif));
  endfunction

  // Guard of a whole byte string
  static function bit [63:0] of_bytes(int pif, byte unsigned data[]);
    bit [63:0] state = init(pif);
    foreach (data[i]) state = update(pif, state, data[i]);
    return final_guard(pif, state);
  endfunction
endclass

`endif
