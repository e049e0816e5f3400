// Arbiter group stage

module smb_arb_group (
    input  wire [15:0] req,
    input  wire [ 3:0] last,
    output wire        first_valid,
    output wire [ 3:0] first_idx,
    output wire        second_valid,
    output wire [ 3:0] second_idx
);

  wire    [15:0] above;
  wire    [31:0] order;
  wire    [31:0] first_hot;
  wire    [31:0] rest;
  wire    [31:0] second_hot;
  reg     [ 4:0] first_pos;
  reg     [ 4:0] second_pos;
  integer        i;

  // Requests above the last grant come first, then the rest in order
  assign above = req & ~((16'd2 << last) - 16'd1);
  assign order = {req, above};

  // Take the two lowest set bits
  assign first_hot = order & (~order + 32'd1);
  assign rest = order & (order - 32'd1);
  assign second_hot = rest & (~rest + 32'd1);

  always @(*) begin
    first_pos  = 5'd0;
    second_pos = 5'd0;
    for (i = 0; i < 32; i = i + 1) begin
      if (first_hot[i]) begin
        first_pos = first_pos | i[4:0];
      end
      if (second_hot[i]) begin
        second_pos = second_pos | i[4:0];
      end
    end
  end

  // A lone request shows in both halves and gives no second queue
  assign first_valid  = |req;
  assign first_idx    = first_pos[3:0];
  assign second_valid = (|rest) && (second_pos[3:0] != first_pos[3:0]);
  assign second_idx   = second_pos[3:0];

endmodule
