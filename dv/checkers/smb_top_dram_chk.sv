// Buffer-DRAM burst checker

`include "smb_defs.vh"

module smb_top_dram_chk (
    input wire clk,
    input wire rst_n,

    input wire [`SMB_DADDR_W-1:0] m_dram_awaddr,
    input wire [  `SMB_LEN_W-1:0] m_dram_awlen,
    input wire [             2:0] m_dram_awsize,
    input wire                    m_dram_awvalid,
    input wire [`SMB_DADDR_W-1:0] m_dram_araddr,
    input wire [  `SMB_LEN_W-1:0] m_dram_arlen,
    input wire [             2:0] m_dram_arsize,
    input wire                    m_dram_arvalid
);

  // Hold rst_n from the falling edge, as the other checkers do
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  localparam longint unsigned BlockBytes = 4096;

  // Find whether the last byte of an incrementing burst leaves the 4 KiB block of the first
  function automatic bit crosses(input logic [`SMB_DADDR_W-1:0] addr,
                                 input logic [`SMB_LEN_W-1:0] len, input logic [2:0] size);
    longint unsigned first = longint'(addr);
    longint unsigned last = first + (longint'(len) + 1) * (longint'(1) << size) - 1;
    return (first / BlockBytes) != (last / BlockBytes);
  endfunction

  a_dram_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) m_dram_awvalid |-> !crosses(
      m_dram_awaddr, m_dram_awlen, m_dram_awsize
  ))
  else
    $error("m_dram write burst at %h, %0d beats, crosses 4 KiB", m_dram_awaddr, m_dram_awlen + 1);

  a_dram_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) m_dram_arvalid |-> !crosses(
      m_dram_araddr, m_dram_arlen, m_dram_arsize
  ))
  else $error("m_dram read burst at %h, %0d beats, crosses 4 KiB", m_dram_araddr, m_dram_arlen + 1);

  c_dram_ar_full_block :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
    m_dram_arvalid && (m_dram_araddr[11:0] == 12'h000) && (m_dram_arlen == 8'd63));

endmodule

bind smb_top smb_top_dram_chk u_top_dram_chk (.*);
