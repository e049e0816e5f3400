// Protection information engine checks

`include "smb_defs.vh"

module smb_pi_chk #(
    parameter USER_W     = 8,
    parameter WRITE_SIDE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                   in_valid,
    input wire [`SMB_DATA_W-1:0] in_data,
    input wire                   in_first,
    input wire                   in_last,
    input wire [           15:0] in_guard,
    input wire                   in_check,
    input wire [           63:0] in_tuple,
    input wire [           31:0] in_reftag,
    input wire [           15:0] in_apptag,
    input wire [           15:0] in_appmask,
    input wire [            1:0] in_pitype,
    input wire [            2:0] in_prchk,
    input wire [     USER_W-1:0] in_user,

    input wire                   out_valid,
    input wire [`SMB_DATA_W-1:0] out_data,
    input wire                   out_last,
    input wire [           15:0] out_guard,
    input wire [           63:0] out_tuple,
    input wire                   out_guard_err,
    input wire                   out_app_err,
    input wire                   out_ref_err,
    input wire [     USER_W-1:0] out_user
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  // Latency of one cycle
  a_valid_follows :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && in_valid |=> out_valid);
  a_no_spurious_valid :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && !in_valid |=> !out_valid);
  a_last_follows :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && (in_valid && in_last) |=> out_last);
  a_data_follows :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && in_valid |=> (out_data == $past(
      in_data
  )));
  a_user_follows :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && in_valid |=> (out_user == $past(
      in_user
  )));

  // Flags only with a last beat
  a_last_has_valid :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) out_last |-> out_valid);
  a_guard_err_at_last :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) out_guard_err |-> out_last);
  a_app_err_at_last :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) out_app_err |-> out_last);
  a_ref_err_at_last :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) out_ref_err |-> out_last);

  // No checks without a request
  a_unchecked_clean :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (in_valid && (!in_check || in_pitype == 2'd0)) |=>
      !(out_guard_err || out_app_err || out_ref_err));
  a_type3_no_ref :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (in_valid && in_pitype == 2'd3) |=> !out_ref_err);

  // Generated tuple carries the tags
  wire keep = (WRITE_SIDE != 0) && in_check;

  a_tuple_tags :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (in_valid && in_last && !keep) |=> (out_tuple[63:16] == {
        $past(
      in_reftag[7:0]
  ), $past(
      in_reftag[15:8]
  ), $past(
      in_reftag[23:16]
  ), $past(
      in_reftag[31:24]
  ), $past(
      in_apptag[7:0]
  ), $past(
      in_apptag[15:8]
  )}));

  // Host tuple passes unchanged on the write side
  a_tuple_kept :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (in_valid && in_last && keep) |=> (out_tuple == $past(
      in_tuple
  )));

  // Guard holds between beats
  a_guard_holds :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && !in_valid |=> $stable(out_guard));

  // Quiet while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

endmodule

bind smb_pi smb_pi_chk #(
    .USER_W    (USER_W),
    .WRITE_SIDE(WRITE_SIDE)
) u_chk (.*);
