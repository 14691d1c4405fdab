// FIFO checker

module pal_fifo_chk #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [ ADDR_W:0] count
);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // Occupancy bounds
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("pal_fifo: count %0d above depth %0d", count, DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (count == DEPTH) |-> !in_ready)
  else $error("pal_fifo: ready while full");

  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0))
  else $error("pal_fifo: out_valid disagrees with count");

  // Count follows the handshakes
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("pal_fifo: count stepped wrongly");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == 0 && !out_valid)
  else $error("pal_fifo: clear left entries");

  // Head holds while stalled
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !clear |=> out_valid && $stable(
      out_data
  ))
  else $error("pal_fifo: head changed while stalled");

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> in_ready == (count != DEPTH))
  else $error("pal_fifo: in_ready disagrees with room");

  // Nothing is accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid)
  else $error("pal_fifo: handshake signals active in reset");

endmodule

bind pal_fifo pal_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_pal_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
