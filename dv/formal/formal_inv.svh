// Invariant assertion for proofs and simulation

// The proof reads each invariant as an immediate assertion and the simulator as a
// concurrent one, so both check the same expression. The including module drives
// check high once the invariants must hold.
`ifndef FORMAL_INV_SVH
`define FORMAL_INV_SVH
`ifdef FORMAL
`define FORMAL_INV(name, expr) \
  always_comb begin \
    if (check) begin \
      name : assert (expr); \
    end \
  end
`else
`define FORMAL_INV(name, expr) \
  name : assert property (@(posedge clk) disable iff (!check) (expr));
`endif
`endif
