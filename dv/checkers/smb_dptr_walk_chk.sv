// Data pointer walker group checks

`include "smb_defs.vh"

// The checker mirrors the ports of its unit and reads only some of them
/* verilator lint_off UNUSEDSIGNAL */

module smb_dptr_walk_chk #(
    parameter N         = 8,
    parameter IDX_W     = 3,
    parameter BUCKET_OK = 1
) (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    input wire             walk_valid,
    input wire [    N-1:0] walk_ready,
    input wire [IDX_W-1:0] walk_idx,

    input wire                 pg_valid,
    input wire [        N-1:0] pg_ready,
    input wire [    IDX_W-1:0] pg_idx,
    input wire [`SMB_PG_W-1:0] pg_data,

    input wire [N-1:0] busy,

    input wire [N-1:0] rewalk_valid,
    input wire [N-1:0] rewalk_want,
    input wire [N-1:0] rewalk_pick,
    input wire [N-1:0] rewalk_done,
    input wire [N-1:0] page_grant,
    input wire         page_fire
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  // Handshakes of the indexed ready vectors
  wire walk_take = walk_ready[walk_idx];
  wire pg_take = pg_ready[pg_idx];

  // A walker taken in one cycle is not offered in the next
  a_walk_ready_drop :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
      (walk_valid && walk_take) |=> !walk_ready[$past(
      walk_idx
  )]);

  // A walker is offered only while its own state is idle
  a_walk_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear) (walk_ready & busy) == '0);

  // Page requests held until taken
  a_pg_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (pg_valid && !pg_take && !qsc_clear) |=> (pg_valid && $stable(
      pg_idx
  ) && $stable(
      pg_data
  )));

  // Data pages never cross a host page, and only a last page may be empty
  // Bit Bucket pages are left out only where the group may send them.
  a_pg_len :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (pg_valid && !pg_data[`SMB_PG_ERR] && !pg_data[`SMB_PG_META] &&
      !(BUCKET_OK && pg_data[`SMB_PG_BUCKET])) |->
      (((pg_data[`SMB_PG_LEN] != 13'd0) || pg_data[`SMB_PG_LAST]) &&
      ({1'b0, pg_data[11:0]} + pg_data[`SMB_PG_LEN] <= 13'd4096)));

  // The metadata page is neither the last nor an error, and holds whole 8-byte entries of
  // at most 256 sectors of 16 bytes
  a_meta_shape :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (pg_valid && pg_data[`SMB_PG_META]) |->
      (!pg_data[`SMB_PG_LAST] && !pg_data[`SMB_PG_ERR] && (pg_data[`SMB_PG_OFFSET] == '0) &&
      (pg_data[`SMB_PG_LEN] != 13'd0) && (pg_data[`SMB_PG_LEN] <= 13'd4096) &&
      (pg_data[`SMB_PG_LEN] % 8 == 0)));

  // Pages belong to a walk, and a metadata page comes only first
  // A restart opens the walk again, without its metadata page.
  logic [N-1:0] walk_open;
  logic [N-1:0] walk_first;
  logic [N-1:0] open_next;
  logic [N-1:0] first_next;

  always_comb begin
    open_next  = walk_open | rewalk_pick;
    first_next = walk_first & ~rewalk_pick;
    if (pg_valid && pg_take) begin
      first_next[pg_idx] = 1'b0;
      if (pg_data[`SMB_PG_LAST]) open_next[pg_idx] = 1'b0;
    end
    if (walk_valid && walk_take) begin
      open_next[walk_idx]  = 1'b1;
      first_next[walk_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      walk_open  <= '0;
      walk_first <= '0;
    end else begin
      walk_open  <= open_next;
      walk_first <= first_next;
    end
  end

  a_pg_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
      pg_valid |-> (walk_open[pg_idx] && (!pg_data[`SMB_PG_META] || walk_first[pg_idx])));

  // A walker asked to restart picks no page, is not offered from the next cycle on, and
  // restarts only when idle, confirming it in the next cycle
  a_rewalk_no_pick :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
      page_fire |-> ((page_grant & rewalk_want) == '0));
  a_rewalk_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
      ##1 ((walk_ready & rewalk_valid & $past(
      rewalk_valid
  )) == '0));
  a_rewalk_idle :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
      ((rewalk_pick & busy) == '0) && ((rewalk_pick & ~rewalk_want) == '0));
  a_rewalk_done :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
      ##1 (rewalk_done == $past(
      rewalk_pick
  )));

  // A walker is offered, and so taken, only when its previous walk has ended
  a_walk_closed :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
      (walk_ready & walk_open) == '0);

  // SGL decode and segment reads inside the group
  a_sgl_push_room :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (u_sgl.d2_valid_reg && u_sgl.d2_push) |-> !u_sgl.q1_valid_reg[u_sgl.d2_idx_reg]);
  a_sgl_one_decode :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      u_sgl.dec_any |-> !u_sgl.dec_busy[u_sgl.dec_idx]);
  a_sgl_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (u_line.seg_fire && !u_line.seg_retry) |-> (u_line.line_state_reg[u_line.seg_line] == 2'd0));
  a_sgl_piece_queued :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      u_sgl.pick_fire |-> u_sgl.q0_valid_reg[u_sgl.pick_idx]);

  // Segment reads start only for a walker that is running and never in a stop
  a_sgl_fetch_live :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      u_line.seg_any |-> (u_line.live[u_line.seg_idx] && !qsc_stop));

  // List reads likewise fill an empty slot of a running walker
  a_list_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (u_line.list_fire && !u_line.list_retry) |->
      (u_line.line_state_reg[u_line.list_line] == 2'd0));
  a_list_fetch_live :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      u_line.list_any |-> (u_line.live[u_line.list_idx] && !qsc_stop));

  // Error pages end the walk
  a_err_last :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (pg_valid && pg_data[`SMB_PG_ERR]) |-> pg_data[`SMB_PG_LAST]);

  // Require an offered walker to stay offered until a walk takes it or its data unit asks
  // it to restart. The requests are held by the rules of the h2d and d2h checkers, which
  // drive them, and a data unit asks for a restart only while its walk runs.
  logic [N-1:0] walk_taken;
  logic [N-1:0] offer_left;

  always_comb begin
    walk_taken = '0;
    if (walk_valid && walk_take) walk_taken[walk_idx] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || qsc_clear) offer_left <= '0;
    else offer_left <= walk_ready & ~walk_taken;
  end

  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
      (offer_left & ~walk_ready & ~rewalk_valid) == '0);

endmodule

bind smb_dptr_walk smb_dptr_walk_chk #(
    .N        (N),
    .IDX_W    (IDX_W),
    .BUCKET_OK(BUCKET_OK)
) u_walk_chk (.*);
