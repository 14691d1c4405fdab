// Round-robin arbiter

module pal_rr_arb #(
    parameter N = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant,
    output wire         grant_valid
);

  reg  [N-1:0] last_grant;
  wire [N-1:0] at_or_below;
  wire [N-1:0] above_mask;
  wire [N-1:0] req_above;
  wire [N-1:0] pick_above;
  wire [N-1:0] pick_any;

  // Mask off requests at or below the last grant. The shift wraps to zero
  // when the top request was last, which leaves no request above it.
  assign at_or_below = (last_grant << 1) - {{(N - 1) {1'b0}}, 1'b1};
  assign above_mask  = ~at_or_below;
  assign req_above   = req & above_mask;

  // Isolate the lowest set bit of each candidate vector
  assign pick_above  = req_above & (~req_above + {{(N - 1) {1'b0}}, 1'b1});
  assign pick_any    = req & (~req + {{(N - 1) {1'b0}}, 1'b1});

  assign grant       = (|req_above) ? pick_above : pick_any;
  assign grant_valid = |req;

  // Move the pointer on an accepted grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant <= {1'b1, {(N - 1) {1'b0}}};
    end else if (advance && grant_valid) begin
      last_grant <= grant;
    end
  end

endmodule
