// Flit link encoder assertions

module pal_fl_enc_chk (
    input logic clk,
    input logic rst_n,
    input logic fk_active,
    input logic fk_send_init,
    input logic fk_send_init_ack,
    input logic ft_new_valid,
    input logic ft_beat_valid,
    input logic [1:0] ft_beat_idx,
    input logic fr_rpl_valid,
    input logic fr_beat_valid,
    input logic [1:0] fr_beat_idx,
    input logic fq_nak_valid,
    input logic [1:0] fq_nak_kind,
    input logic phy_link_up,
    input logic phy_tx_valid,
    input logic phy_tx_flit_start,
    input logic fe_new_take,
    input logic fe_rpl_take,
    input logic fe_nak_take,
    input logic fe_init_sent,
    input logic fe_init_ack_sent,
    input logic fe_ev_snak_sent,
    input logic fe_ev_gnak_sent,
    // Internal state of the encoder
    input logic boundary,
    input logic pick_any,
    input logic pick_flow,
    input logic pick_ctrl
);

  localparam logic [1:0] NAK_SEL = 2'd1;
  localparam logic [1:0] NAK_GOBACK = 2'd2;

  // Beat count of the flit on the PHY, kept from the outputs alone
  logic [2:0] sh_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sh_beats <= '0;
    else if (phy_tx_valid && phy_tx_flit_start) sh_beats <= 3'd1;
    else if (phy_tx_valid) sh_beats <= sh_beats + 3'd1;
    else sh_beats <= '0;
  end

  // Nothing leaves in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !phy_tx_valid && !fe_new_take && !fe_rpl_take);

  // Four consecutive beats with the start on the first
  a_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n) phy_tx_flit_start |-> phy_tx_valid);
  a_four_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && phy_tx_flit_start |=> (phy_tx_valid && !phy_tx_flit_start) [* 3]);
  a_beat_in_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && !phy_tx_flit_start |-> sh_beats >= 3'd1 && sh_beats <= 3'd3);
  a_start_after_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && phy_tx_flit_start |-> sh_beats == 3'd0 || sh_beats == 3'd4);

  // Takes only at a boundary, one per boundary, boundaries four cycles apart
  a_take_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) fe_new_take || fe_rpl_take |-> boundary);
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(fe_new_take && fe_rpl_take));
  a_pick_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pick_any |=> !pick_any [* 3]);

  // Take only what is offered
  a_new_offered :
  assert property (@(posedge clk) disable iff (!rst_n) fe_new_take |-> ft_new_valid && fk_active);
  a_rpl_offered :
  assert property (@(posedge clk) disable iff (!rst_n) fe_rpl_take |-> fr_rpl_valid && fk_active);
  a_flow_active :
  assert property (@(posedge clk) disable iff (!rst_n) pick_flow |-> fk_active);

  // Priority at a boundary
  a_link_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      fk_send_init || fk_send_init_ack |-> !pick_flow);
  a_rpl_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary && fk_active && fr_rpl_valid && !fk_send_init && !fk_send_init_ack |->
      fe_rpl_take);
  a_new_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary && fk_active && !fr_rpl_valid && ft_new_valid && !fk_send_init &&
      !fk_send_init_ack |-> fe_new_take);
  a_ctrl_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_ctrl |-> !ft_new_valid && !fr_rpl_valid);

  // A chosen flit starts two cycles on, or sends no beat at all when the
  // link was down in the cycle of the choice or the next
  logic pick_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pick_q <= 1'b0;
    else pick_q <= pick_any;
  end

  a_pick_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_q && phy_link_up && $past(phy_link_up) |=> phy_tx_valid && phy_tx_flit_start);
  a_pick_muted :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_q && !(phy_link_up && $past(phy_link_up)) |=> !phy_tx_valid [* 4]);
  a_start_picked :
  assert property (@(posedge clk) disable iff (!rst_n) phy_tx_valid && phy_tx_flit_start |-> $past(
      pick_any, 2
  ));

  // The sources deliver a taken flit's beats on the next four cycles
  a_new_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_new_take |=> ft_beat_valid && ft_beat_idx == 2'd0 ##1 ft_beat_valid && ft_beat_idx == 2'd1
      ##1 ft_beat_valid && ft_beat_idx == 2'd2 ##1 ft_beat_valid && ft_beat_idx == 2'd3);
  a_rpl_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_rpl_take |=> fr_beat_valid && fr_beat_idx == 2'd0 ##1 fr_beat_valid && fr_beat_idx == 2'd1
      ##1 fr_beat_valid && fr_beat_idx == 2'd2 ##1 fr_beat_valid && fr_beat_idx == 2'd3);

  // Pulses of the bound header, in the cycle of the choice
  a_nak_take :
  assert property (@(posedge clk) disable iff (!rst_n) fe_nak_take == (pick_flow && fq_nak_valid));
  a_snak :
  assert property (@(posedge clk) disable iff (!rst_n) fe_ev_snak_sent == $past(
      fe_nak_take && fq_nak_kind == NAK_SEL
  ));
  a_gnak :
  assert property (@(posedge clk) disable iff (!rst_n) fe_ev_gnak_sent == $past(
      fe_nak_take && fq_nak_kind == NAK_GOBACK
  ));
  a_init_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_init_sent |-> fk_send_init && !fk_send_init_ack && pick_any);
  a_init_ack_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_init_ack_sent |-> fk_send_init_ack && pick_any);
  a_link_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_any && !pick_flow |-> fe_init_sent || fe_init_ack_sent);

endmodule

bind pal_fl_enc pal_fl_enc_chk u_pal_fl_enc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fk_active(fk_active),
    .fk_send_init(fk_send_init),
    .fk_send_init_ack(fk_send_init_ack),
    .ft_new_valid(ft_new_valid),
    .ft_beat_valid(ft_beat_valid),
    .ft_beat_idx(ft_beat_idx),
    .fr_rpl_valid(fr_rpl_valid),
    .fr_beat_valid(fr_beat_valid),
    .fr_beat_idx(fr_beat_idx),
    .fq_nak_valid(fq_nak_valid),
    .fq_nak_kind(fq_nak_kind),
    .phy_link_up(phy_link_up),
    .phy_tx_valid(phy_tx_valid),
    .phy_tx_flit_start(phy_tx_flit_start),
    .fe_new_take(fe_new_take),
    .fe_rpl_take(fe_rpl_take),
    .fe_nak_take(fe_nak_take),
    .fe_init_sent(fe_init_sent),
    .fe_init_ack_sent(fe_init_ack_sent),
    .fe_ev_snak_sent(fe_ev_snak_sent),
    .fe_ev_gnak_sent(fe_ev_gnak_sent),
    .boundary(boundary),
    .pick_any(pick_any),
    .pick_flow(pick_flow),
    .pick_ctrl(pick_ctrl)
);
