// Doorbell check checker

`include "smb_defs.vh"

module smb_qctx_doorbell_chk (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            db2_valid_reg,
    input logic                            db2_cq_reg,
    input logic                            db2_qid_ok_reg,
    input logic [          `SMB_QID_W-1:0] db2_qid_reg,
    input logic [        `SMB_QSIZE_W-1:0] db2_posted,
    input logic [`SMB_NQ*`SMB_QSIZE_W-1:0] cq_posted
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  localparam SW = `SMB_QSIZE_W;

  // The posted count read ahead of its stage matches the counter of that stage
  a_posted_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    db2_valid_reg && db2_cq_reg && db2_qid_ok_reg |->
        (db2_posted == cq_posted[db2_qid_reg*SW+:SW]));

endmodule

bind smb_qctx_doorbell smb_qctx_doorbell_chk u_chk (.*);
