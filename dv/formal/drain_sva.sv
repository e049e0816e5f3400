// Staging drain assertions

module drain_sva #(
    parameter int NA = 2
) (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       ram_rd_en,
    input logic       read_other,
    input logic       w_data,
    input logic       track_armed,
    input logic [2:0] write_count,
    input logic [2:0] track_index,
    input logic [7:0] track_word,
    input logic [7:0] wdata_low,
    input logic       take_skip,
    input logic [NA-1:0] take_here,
    input logic [NA-1:0] skip_here,
    input logic [NA-1:0] read_here,
    input logic [NA-1:0] hfail,
    input logic [NA-1:0] hclosed,
    input logic [6:0] claim_dist [0:NA-1],
    input logic [6:0] commit_dist[0:NA-1],
    input logic [6:0] rd_ptr     [0:NA-1],
    input logic [6:0] skip_first [0:NA-1]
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

  // Reads and the W channel
  q_read_stream :
  assert property (ram_rd_en |-> !read_other);
  q_write_order :
  assert property (w_data && track_armed && (write_count == track_index) |->
                   wdata_low == track_word);

  for (genvar s = 0; s < NA; s++) begin : g_stream
    // Pointer order and reads
    q_order :
    assert property (claim_dist[s] <= commit_dist[s]);
    q_read_claimed :
    assert property (read_here[s] |-> claim_dist[s] != 7'd0);

    // Read pointer steps and skips
    q_read_step :
    assert property (!skip_here[s] && !clear |=>
                     rd_ptr[s] == 7'($past(rd_ptr[s]) + 7'($past(read_here[s]))));
    q_skip_target :
    assert property (skip_here[s] && !clear |=> rd_ptr[s] == $past(skip_first[s]));
    q_skip_failed :
    assert property (take_here[s] && take_skip |-> hfail[s] && hclosed[s]);
    q_data_clean :
    assert property (take_here[s] && !take_skip |-> !hfail[s]);
  end

endmodule

bind drain_harness drain_sva u_sva (
    .wdata_low(wdata[7:0]),
    .*
);
