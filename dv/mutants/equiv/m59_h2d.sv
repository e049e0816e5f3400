// Write unit checked against its contract at the metadata unit ports

`include "smb_defs.vh"

// A stream leaves idle only at a start, and a slot is allocated only at a start, so
// every stream that is busy or has a metadata head was started since the last reset or
// clear.
module m59_h2d_started;

  localparam N = `SMB_NSTREAM;

  logic [N-1:0] started;
  logic [N-1:0] busy;
  logic [N-1:0] allocated;

  assign started = smb_h2d.u_meta.u_contract.started_reg;

  genvar k;
  generate
    for (k = 0; k < N; k = k + 1) begin : g_stream
      assign busy[k] = !smb_h2d.u_streams.g_stream[k].u_stream.start_ready;
      assign allocated[k] = smb_h2d.u_slot.alloc_ptr_reg[k] != smb_h2d.u_slot.meta_ptr_reg[k];
    end
  endgenerate

  // Check from the first cycle after reset
  always_comb begin
    if (smb_h2d.u_meta.u_contract.init_reg) begin
      busy_started : assert ((busy & ~started) == {N{1'b0}});
      head_started : assert ((allocated & ~started) == {N{1'b0}});
    end
  end

endmodule

bind smb_h2d_meta m59_contract #(.ASSUME(0)) u_contract (.*);
bind smb_h2d m59_h2d_started u_started ();

// Take the engine's results as free values
config m59_h2d_config;
  design work.smb_h2d;
  instance smb_h2d.u_meta.u_pi liblist free;
endconfig
