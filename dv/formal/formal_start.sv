// Proof start from reset

module formal_start (
    input  logic clk,
    input  logic rst_n,
    output logic init_done
);

  logic done_reg = 1'b0;

  always_ff @(posedge clk) begin
    done_reg <= 1'b1;
  end

  // Hold reset in the first cycle
  always_comb begin
    if (!done_reg) begin
      assume (!rst_n);
    end
  end

  assign init_done = done_reg;

endmodule
