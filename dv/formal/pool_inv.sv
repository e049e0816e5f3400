// Tag pool invariants

`include "smb_defs.vh"
`include "formal_inv.svh"

module pool_inv (
    input logic clk,
    input logic rst_n
);

  localparam NTAG = `SMB_NTAG;
  localparam TAG_W = `SMB_TAG_W;
  localparam CNT_W = `SMB_TAGCNT_W;

  logic check;

`ifdef FORMAL
  assign check = pool_harness.init_done && rst_n;
`else
  assign check = rst_n;
`endif

  // Fresh counter, free list and its head
  wire [CNT_W-1:0] fresh = pool_harness.u_pool.fresh_reg;
  wire [TAG_W-1:0] ram_wr = pool_harness.u_pool.u_free.wr_ptr_reg;
  wire [TAG_W-1:0] ram_rd = pool_harness.u_pool.u_free.rd_ptr_reg;
  wire [CNT_W-1:0] ram_count = pool_harness.u_pool.u_free.ram_count_reg;
  wire             pending = pool_harness.u_pool.u_free.rd_pending_reg;
  wire [TAG_W-1:0] pending_tag = pool_harness.u_pool.u_free.u_ram.g_flops.rd_data_reg;
  wire [      1:0] head_wr = pool_harness.u_pool.u_free.u_head.wr_ptr_reg;
  wire [      1:0] head_rd = pool_harness.u_pool.u_free.u_head.rd_ptr_reg;
  wire [      2:0] head_count = pool_harness.u_pool.u_free.u_head.count_reg;
  wire [ NTAG-1:0] owned = pool_harness.owned;
  wire [CNT_W-1:0] owned_count = pool_harness.owned_count;
  wire [CNT_W-1:0] rsv_total = pool_harness.rsv_total;

  // Reservations of all queues
  logic [CNT_W+1:0] rsv_sum;

  always_comb begin
    rsv_sum = '0;
    for (int q = 0; q < `SMB_NQ; q++) begin
      rsv_sum = rsv_sum + (CNT_W + 2)'(pool_harness.rsv_q[q]);
    end
  end

  // Count where each tag is: fresh, owned, in the RAM, read out of it, or in the head
  logic [3:0] places[0:NTAG-1];
  logic       once;

  always_comb begin
    for (int t = 0; t < NTAG; t++) begin
      places[t] = {3'd0, owned[t]} + {3'd0, !fresh[CNT_W-1] && (CNT_W'(t) >= fresh)};
    end
    if (pending) begin
      places[pending_tag] = places[pending_tag] + 4'd1;
    end
    for (int i = 0; i < NTAG; i++) begin
      logic [TAG_W-1:0] tag;
      tag = pool_harness.u_pool.u_free.u_ram.g_flops.mem_reg[TAG_W'(ram_rd+TAG_W'(i))];
      if (CNT_W'(i) < ram_count) begin
        places[tag] = places[tag] + 4'd1;
      end
    end
    for (int i = 0; i < 4; i++) begin
      logic [TAG_W-1:0] tag;
      tag = pool_harness.u_pool.u_free.u_head.mem_reg[2'(head_rd+2'(i))];
      if (3'(i) < head_count) begin
        places[tag] = places[tag] + 4'd1;
      end
    end
    once = 1'b1;
    for (int t = 0; t < NTAG; t++) begin
      once = once && (places[t] == 4'd1);
    end
  end

  // Counter and pointer ranges
  `FORMAL_INV(i_fresh, fresh <= CNT_W'(NTAG))
  `FORMAL_INV(i_ram_count, (ram_count <= CNT_W'(NTAG)) && (ram_wr == ram_rd + TAG_W'(ram_count)))
  `FORMAL_INV(i_head_count, (head_count <= 3'd4) && (head_wr == head_rd + 2'(head_count)))
  `FORMAL_INV(i_pending_room, !pending || (head_count <= 3'd2))

  // Tags owned and reserved never exceed the pool
  `FORMAL_INV(i_owned_count, owned_count == CNT_W'($countones(owned)))
  `FORMAL_INV(i_rsv_sum, (CNT_W + 2)'(rsv_total) == rsv_sum)
  `FORMAL_INV(i_rsv_room, {1'b0, owned_count} + {1'b0, rsv_total} <= (CNT_W + 1)'(NTAG))

  // Every tag is in exactly one place
  `FORMAL_INV(i_tag_once, once)

endmodule

bind pool_harness pool_inv u_inv (
    .clk  (clk),
    .rst_n(rst_n)
);
