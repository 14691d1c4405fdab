// Find first set

module pal_ffs #(
    parameter N = 8,
    parameter W = 3
) (
    input  wire [N-1:0] in,
    output wire         found,
    output reg  [W-1:0] index
);

  integer i;

  assign found = |in;

  // Scan from the top so the lowest set bit is written last
  always @(*) begin
    index = {W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (in[i]) index = i[W-1:0];
    end
  end

endmodule
