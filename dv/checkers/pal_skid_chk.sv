// Skid buffer checker

module pal_skid_chk #(
    parameter WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic [1:0] held;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // Track entries held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= 2'd0;
    else held <= held + push - pop;
  end

  a_held_max :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 2)
  else $error("pal_skid: more than two entries held");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (held == 2) |-> !in_ready)
  else $error("pal_skid: ready while both entries are full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != 0))
  else $error("pal_skid: out_valid disagrees with entries held");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("pal_skid: output changed while stalled");

  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && held == 0 |-> in_ready)
  else $error("pal_skid: not ready while empty");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid)
  else $error("pal_skid: handshake signals active in reset");

endmodule

bind pal_skid pal_skid_chk #(
    .WIDTH(WIDTH)
) u_pal_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
