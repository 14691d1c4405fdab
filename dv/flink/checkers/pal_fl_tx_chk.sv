// Transmit interface checker

module pal_fl_tx_chk #(
    parameter SEQ_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic s_axis_tlast,
    input logic fk_active,
    input logic fk_flush,
    input logic [7:0] fk_window,
    input logic [7:0] fr_unacked,
    input logic fe_new_take,
    input logic ft_new_valid,
    input logic [SEQ_W-1:0] ft_new_seq,
    input logic ft_beat_valid,
    input logic [1:0] ft_beat_idx,
    input logic [SEQ_W-1:0] ft_beat_seq,
    input logic [1:0] ft_buffered,
    input logic [1:0] in_beat,
    input logic drop,
    input logic [1:0] whole
);

  wire first = (in_beat == 0) && !drop;
  wire beat = s_axis_tvalid && s_axis_tready;
  wire take = fe_new_take && ft_new_valid;

  // Ready rules
  a_ready_flush :
  assert property (@(posedge clk) disable iff (!rst_n) fk_flush && first |-> !s_axis_tready)
  else $error("tx: first beat ready during a flush");

  a_ready_rest :
  assert property (@(posedge clk) disable iff (!rst_n) !first && $past(rst_n) |-> s_axis_tready)
  else $error("tx: ready dropped inside a frame");

  a_ready_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      first && s_axis_tready |-> fk_active && (9'(fr_unacked) + 9'(ft_buffered) < 9'(fk_window))
          && ft_buffered < 2)
  else
    $error(
        "tx: first beat ready with window %0d, unacked %0d, buffered %0d",
        fk_window,
        fr_unacked,
        ft_buffered
    );

  a_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && first && !fk_flush && fk_active && (9'(fr_unacked) + 9'(ft_buffered) < 9'(fk_window)) &&
      ft_buffered < 2 |-> s_axis_tready)
  else $error("tx: first beat refused with the window open");

  // The window never exceeds its register, unless software lowered the
  // register below what was already in flight
  logic [8:0] in_flight;
  logic [7:0] window_q;
  logic lowered;
  assign in_flight = 9'(fr_unacked) + 9'(ft_buffered);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      lowered  <= 1'b0;
    end else begin
      window_q <= fk_window;
      if (in_flight <= 9'(fk_window)) lowered <= 1'b0;
      else if (fk_window != window_q) lowered <= 1'b1;
    end
  end

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight <= 9'(fk_window) || lowered || fk_window != window_q)
  else $error("tx: %0d flits in flight past window %0d", in_flight, fk_window);

  // Buffer and window bounds
  a_buffered_max :
  assert property (@(posedge clk) disable iff (!rst_n) ft_buffered <= 2 && whole <= ft_buffered)
  else $error("tx: %0d buffered, %0d whole", ft_buffered, whole);

  a_valid_whole :
  assert property (@(posedge clk) disable iff (!rst_n) ft_new_valid == (whole != 0))
  else $error("tx: head valid without a whole flit");

  // Head holds until taken
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ft_new_valid && !fe_new_take && !fk_flush |=> ft_new_valid && $stable(
      ft_new_seq
  ))
  else $error("tx: head changed before its take");

  // Encoder side of the contract
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fe_new_take |-> ft_new_valid)
  else $error("tx: take without a whole flit");

  a_take_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !fe_new_take ##1 !fe_new_take ##1 !fe_new_take)
  else $error("tx: boundaries closer than four cycles");

  // Beats follow a take on four consecutive cycles
  a_beat_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |=> ft_beat_valid && ft_beat_idx == 0 && ft_beat_seq == $past(
      ft_new_seq
  ) ##1 ft_beat_valid && ft_beat_idx == 1 ##1 ft_beat_valid && ft_beat_idx == 2 ##1 ft_beat_valid &&
      ft_beat_idx == 3)
  else $error("tx: beats of a taken flit out of order");

  a_beat_only_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) ft_beat_valid && ft_beat_idx == 0 |-> $past(
      take
  ))
  else $error("tx: beat 0 without a take");

  // No first beat is taken during a flush
  a_beat_flush :
  assert property (@(posedge clk) disable iff (!rst_n) beat && fk_flush |-> !first)
  else $error("tx: first beat taken during a flush");

endmodule

bind pal_fl_tx_ctl pal_fl_tx_chk #(
    .SEQ_W(SEQ_W)
) u_tx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast(s_axis_tlast),
    .fk_active(fk_active),
    .fk_flush(fk_flush),
    .fk_window(fk_window),
    .fr_unacked(fr_unacked),
    .fe_new_take(fe_new_take),
    .ft_new_valid(ft_new_valid),
    .ft_new_seq(ft_new_seq),
    .ft_beat_valid(ft_beat_valid),
    .ft_beat_idx(ft_beat_idx),
    .ft_beat_seq(ft_beat_seq),
    .ft_buffered(ft_buffered),
    .in_beat(in_beat_q),
    .drop(drop_q),
    .whole(whole_q)
);
