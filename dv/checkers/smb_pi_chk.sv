// Protection information engine checks

`include "smb_defs.vh"

module smb_pi_chk #(
    parameter USER_W     = 8,
    parameter WRITE_SIDE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                    in_valid,
    input wire [ `SMB_DATA_W-1:0] in_data,
    input wire                    in_first,
    input wire                    in_last,
    input wire [`SMB_GUARD_W-1:0] in_guard,
    input wire                    in_check,
    input wire [`SMB_TUPLE_W-1:0] in_tuple,
    input wire [  `SMB_SRT_W-1:0] in_srt,
    input wire [            15:0] in_apptag,
    input wire [            15:0] in_appmask,
    input wire [             1:0] in_pitype,
    input wire [  `SMB_PIF_W-1:0] in_pif,
    input wire [  `SMB_STS_W-1:0] in_sts,
    input wire [             2:0] in_prchk,
    input wire                    in_stc,
    input wire [      USER_W-1:0] in_user,

    input wire                    out_valid,
    input wire [ `SMB_DATA_W-1:0] out_data,
    input wire                    out_last,
    input wire [`SMB_GUARD_W-1:0] out_guard,
    input wire [`SMB_TUPLE_W-1:0] out_tuple,
    input wire                    out_guard_err,
    input wire                    out_app_err,
    input wire                    out_ref_err,
    input wire                    out_st_err,
    input wire [      USER_W-1:0] out_user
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

  a_st_err_at_last :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) out_st_err |-> out_last);

  // No checks without a request
  a_unchecked_clean :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      rst_n && (in_valid && (!in_check || in_pitype == 2'd0)) |=>
      !(out_guard_err || out_app_err || out_ref_err || out_st_err));
  a_type3_no_ref :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      rst_n && (in_valid && in_pitype == 2'd3) |=> !out_ref_err);
  a_no_st_check :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      rst_n && (in_valid && (!in_stc || in_sts == '0)) |=> !out_st_err);

  // Tuple size of the format
  wire is_16 = (in_pif == `SMB_PIF_16);
  wire is_32 = (in_pif == `SMB_PIF_32);
  wire [`SMB_TUPLE_W-1:0] tuple_mask = is_16 ? {{64{1'b0}}, {64{1'b1}}} : {128{1'b1}};

  // Place the tags of a generated tuple, big endian per field
  function automatic [`SMB_TUPLE_W-1:0] tags_of(input logic [`SMB_PIF_W-1:0] pif,
                                                input logic [15:0] apptag,
                                                input logic [`SMB_SRT_W-1:0] srt);
    logic [`SMB_TUPLE_W-1:0] be;
    case (pif)
      `SMB_PIF_16: be = {16'h0, apptag, srt[31:0], 64'h0};
      `SMB_PIF_32: be = {32'h0, apptag, srt};
      default: be = {64'h0, apptag, srt[47:0]};
    endcase
    for (int k = 0; k < `SMB_TUPLE_W / 8; k++) tags_of[8*k+:8] = be[`SMB_TUPLE_W-1-8*k-:8];
  endfunction

  // Bytes of the generated tuple that hold tags rather than the guard
  function automatic [`SMB_TUPLE_W-1:0] tag_bytes(input logic [`SMB_PIF_W-1:0] pif);
    case (pif)
      `SMB_PIF_16: tag_bytes = {{64{1'b0}}, {48{1'b1}}, {16{1'b0}}};
      `SMB_PIF_32: tag_bytes = {{96{1'b1}}, {32{1'b0}}};
      default: tag_bytes = {{64{1'b1}}, {64{1'b0}}};
    endcase
  endfunction

  // Generated tuple carries the tags and nothing above its size
  wire keep = (WRITE_SIDE != 0) && in_check;
  wire [`SMB_TUPLE_W-1:0] tag_select = tag_bytes(in_pif);
  wire [`SMB_TUPLE_W-1:0] expected_tags = tags_of(in_pif, in_apptag, in_srt);
  wire [`SMB_TUPLE_W-1:0] kept_mask = (in_pitype == 2'd0) ? {128{1'b1}} : tuple_mask;
  wire [`SMB_TUPLE_W-1:0] kept_tuple = in_tuple & kept_mask;

  a_tuple_tags :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      rst_n && (in_valid && in_last && !keep) |=>
      ((out_tuple & $past(
      tag_select
  )) == $past(
      expected_tags
  )));
  a_tuple_size :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      rst_n && (in_valid && in_last && !keep) |=> ((out_tuple & ~$past(
      tuple_mask
  )) == '0));

  // Host tuple passes unchanged on the write side, plain metadata whole
  a_tuple_kept :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      rst_n && (in_valid && in_last && keep) |=> (out_tuple == $past(
      kept_tuple
  )));

  // Running guard is zero above the format's width
  wire [`SMB_GUARD_W-1:0] guard_mask = is_16 ? 64'h0000_0000_0000_FFFF :
      (is_32 ? 64'h0000_0000_FFFF_FFFF : {64{1'b1}});

  a_guard_width :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && in_valid |=> ((out_guard & ~$past(
      guard_mask
  )) == '0));

  // Guard holds between beats
  a_guard_holds :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && !in_valid |=> $stable(
      out_guard
  ));

  // Quiet while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

endmodule

bind smb_pi smb_pi_chk #(
    .USER_W    (USER_W),
    .WRITE_SIDE(WRITE_SIDE)
) u_chk (.*);
