// Staging rollback assertions

module stage_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic [ 6:0] fill_dist,
    input logic [ 6:0] ready_dist,
    input logic        beat_write,
    input logic [ 5:0] beat_entry,
    input logic [ 6:0] wr_ptr,
    input logic [ 6:0] bnd_ptr,
    input logic        beat_valid,
    input logic        beat_accept,
    input logic        meta_accept,
    input logic        beat_rollback,
    input logic        beat_commit,
    input logic        any_commit,
    input logic        discard,
    input logic        head_stale,
    input logic        issuing,
    input logic [ 3:0] rq_count,
    input logic        start_take,
    input logic [12:0] pos_now,
    input logic [12:0] pos_past,
    input logic [12:0] mark_now,
    input logic        taken_2,
    input logic        commit_fresh,
    input logic        start_ready,
    input logic        start_tuple16,
    input logic        tuple16_cmd,
    input logic [ 7:0] meta_end,
    input logic [ 7:0] meta_room
);

  default clocking cb @(posedge clk);
  endclocking

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  default disable iff (!rst_n_sampled);

  // Pointer order and occupancy
  p_order :
  assert property (ready_dist <= fill_dist);
  p_occupancy :
  assert property (fill_dist <= 7'd64);
  p_write_room :
  assert property (beat_write |-> fill_dist < 7'd64);
  p_write_entry :
  assert property (beat_write |-> beat_entry == wr_ptr[5:0]);

  // Rollback and stop
  p_reload_bnd :
  assert property ((beat_rollback || discard) && !clear |=> wr_ptr == bnd_ptr);
  p_reload_fill :
  assert property ((beat_rollback || discard) && !clear |=> pos_now == $past(mark_now));

  // Boundary movement
  p_bnd_commit :
  assert property (!any_commit && !clear |=> $stable(bnd_ptr));
  p_commit_end :
  assert property (any_commit && !clear |=> bnd_ptr == $past(pos_past[12:6]));
  p_commit_clean :
  assert property (beat_commit |-> taken_2);
  p_fail_cancels :
  assert property (!(beat_commit && beat_rollback));
  p_commit_fresh :
  assert property (beat_commit |-> commit_fresh);
  p_start_clean :
  assert property (start_take |-> wr_ptr == bnd_ptr);

  // Dropped and taken beats
  p_drop_stale :
  assert property (beat_valid && head_stale |-> !(beat_accept || meta_accept || beat_rollback));
  p_take_fresh :
  assert property (beat_valid && !head_stale |-> beat_accept || meta_accept || beat_rollback ||
                   discard);
  p_reads_max :
  assert property (issuing |-> rq_count < 4'd8);

  // Host metadata entries
  a_tuple16_held :
  assume property (!start_ready |-> start_tuple16 == tuple16_cmd);
  p_meta_room :
  assert property (meta_accept |-> meta_end <= meta_room);

endmodule

bind stage_harness stage_sva u_sva (.*);
