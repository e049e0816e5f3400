// Write unit contract at the metadata unit ports

`include "smb_defs.vh"

// A stream is started by a start that names it in a cycle without reset or clear, and
// stays started until the next reset or clear. The rules hold from the first reset on.
module m59_contract #(
    parameter ASSUME = 0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear,
    input logic                     start_valid,
    input logic [`SMB_STREAM_W-1:0] start_stream,
    input logic                     write_valid,
    input logic [`SMB_STREAM_W-1:0] write_stream,
    input logic [ `SMB_NSTREAM-1:0] commit,
    input logic [ `SMB_NSTREAM-1:0] discard,
    input logic [ `SMB_NSTREAM-1:0] head_valid
);

  localparam N = `SMB_NSTREAM;

  logic                     run;
  logic                     init_reg = 1'b0;
  logic [            N-1:0] started_reg;
  logic [            N-1:0] started_d1_reg;
  logic [            N-1:0] started_d2_reg;
  logic                     run_d1_reg;
  logic                     run_d2_reg;
  logic [`SMB_STREAM_W-1:0] write_stream_d1_reg;
  logic [`SMB_STREAM_W-1:0] write_stream_d2_reg;

  assign run = rst_n && !clear;

  // Follow the starts and the last two cycles
  always_ff @(posedge clk) begin
    init_reg <= 1'b1;
    for (int k = 0; k < N; k++) begin
      if (!run) begin
        started_reg[k] <= 1'b0;
      end else if (start_valid && (start_stream == k)) begin
        started_reg[k] <= 1'b1;
      end
    end
    started_d1_reg      <= started_reg;
    started_d2_reg      <= started_d1_reg;
    run_d1_reg          <= run;
    run_d2_reg          <= run_d1_reg;
    write_stream_d1_reg <= write_stream;
    write_stream_d2_reg <= write_stream_d1_reg;
  end

  // State each rule
  // A commit takes the snapshot of the staging write two cycles back, so that write must
  // be of the same stream, started before it, with no reset or clear since.
  logic write_ok;
  logic [N-1:0] commit_ok;
  logic [N-1:0] discard_ok;
  logic [N-1:0] head_ok;

  always_comb begin
    write_ok = !run || !write_valid || started_reg[write_stream];
    for (int k = 0; k < N; k++) begin
      commit_ok[k] = !run || !commit[k] || (started_reg[k] && run_d1_reg && run_d2_reg &&
          started_d2_reg[k] && (write_stream_d2_reg == k));
      discard_ok[k] = !run || !discard[k] || started_reg[k];
      head_ok[k] = !run || !head_valid[k] || started_reg[k];
    end
  end

  // Start from reset
  always_comb begin
    if (!init_reg) begin
      first_reset : assume (!rst_n);
    end
  end

  generate
    if (ASSUME) begin : g_assume
      always_comb begin
        write_rule : assume (write_ok);
        commit_rule : assume (&commit_ok);
        discard_rule : assume (&discard_ok);
        head_rule : assume (&head_ok);
      end
    end else begin : g_assert
      always_comb begin
        write_rule : assert (write_ok);
        commit_rule : assert (&commit_ok);
        discard_rule : assert (&discard_ok);
        head_rule : assert (&head_ok);
      end
    end
  endgenerate

endmodule
