// Traffic manager token bucket

module pal_tm_sch_bucket (
    clk,
    rst_n,
    tick,
    rate,
    burst,
    charge,
    charge_bytes,
    has_tokens
);

  `include "pal_tm_params.vh"
  `include "pal_tm_cell.vh"

  localparam RATE_W = PAL_TM_RATE_W;
  localparam BURST_W = PAL_TM_BURST_W;
  localparam TOKEN_W = PAL_TM_TOKEN_W;
  localparam FRAC_W = PAL_TM_RATE_FRAC_W;
  localparam CHARGE_W = PAL_TM_SIDE_BYTES_W + 1;

  input wire clk;
  input wire rst_n;
  input wire tick;
  input wire [RATE_W-1:0] rate;
  input wire [BURST_W-1:0] burst;
  input wire charge;
  input wire [CHARGE_W-1:0] charge_bytes;
  output wire has_tokens;

  // Tokens in sixteenths of a byte, signed so that a long packet can drive them negative
  reg signed [TOKEN_W-1:0] tokens;

  wire unshaped;
  wire signed [TOKEN_W-1:0] full;
  wire signed [TOKEN_W-1:0] gain;
  wire signed [TOKEN_W-1:0] cost;
  wire signed [TOKEN_W-1:0] limit;
  wire signed [TOKEN_W-1:0] sum;
  wire signed [TOKEN_W-1:0] capped;
  wire over;

  assign unshaped = (rate == {RATE_W{1'b0}});
  assign full = $signed({{(TOKEN_W - BURST_W - FRAC_W) {1'b0}}, burst, {FRAC_W{1'b0}}});
  assign gain = tick ? $signed({{(TOKEN_W - RATE_W) {1'b0}}, rate}) : {TOKEN_W{1'b0}};
  assign cost = charge ? $signed(
      {{(TOKEN_W - CHARGE_W - FRAC_W) {1'b0}}, charge_bytes, {FRAC_W{1'b0}}}
  ) : {TOKEN_W{1'b0}};

  // Refill up to the burst and charge in one step: the compare with the burst
  // less the gain runs beside the adders, so that it only selects
  assign limit = full - $signed({{(TOKEN_W - RATE_W) {1'b0}}, rate});
  assign over = tick && (tokens > limit);
  assign sum = tokens + gain - cost;
  assign capped = ((tokens > full) ? tokens : full) - cost;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tokens <= {TOKEN_W{1'b0}};
    else if (unshaped) tokens <= full;
    else if (over) tokens <= capped;
    else tokens <= sum;
  end

  assign has_tokens = unshaped || (tokens > $signed({TOKEN_W{1'b0}}));

endmodule
