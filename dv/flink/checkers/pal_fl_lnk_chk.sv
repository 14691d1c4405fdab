// Flit link control checker

module pal_fl_lnk_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       psel,
    input logic       penable,
    input logic       pready,
    input logic       pslverr,
    input logic       irq,
    input logic [2:0] irq_status,
    input logic [2:0] irq_enable,
    input logic       phy_link_up,
    input logic       phy_retrain_req,
    input logic       phy_retrain_ack,
    input logic       fd_rx_valid,
    input logic [2:0] fd_rx_type,
    input logic [9:0] fd_rx_echo,
    input logic [2:0] fk_state,
    input logic       fk_active,
    input logic       fk_flush,
    input logic [3:0] fk_flush_copies,
    input logic       fk_linkup,
    input logic       fk_retrain_start,
    input logic       fk_send_init,
    input logic       fk_send_init_ack,
    input logic [9:0] fk_tag,
    input logic [7:0] fk_window,
    input logic       peer_known,
    input logic       hold,
    input logic       sw_reinit
);

  localparam logic [2:0] DOWN = 3'd0;
  localparam logic [2:0] INIT = 3'd1;
  localparam logic [2:0] ACTIVE = 3'd2;
  localparam logic [2:0] RETRAIN = 3'd3;
  localparam logic [2:0] FAILED = 3'd4;
  localparam logic [2:0] TYPE_INIT = 3'd2;
  localparam logic [2:0] TYPE_INIT_ACK = 3'd3;

  // Nothing offered at the first edge after reset
  a_quiet_first_edge :
  assert property (@(posedge clk) rst_n && !$past(
      rst_n
  ) |-> !pready && !irq && !phy_retrain_req && !fk_send_init && !fk_send_init_ack)
  else $error("fl_lnk: a port active at the first edge after reset");

  // APB
  a_pready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready)
  else $error("fl_lnk: wait state out of reset");

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("fl_lnk: pslverr outside an access phase");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("fl_lnk: irq disagrees with status and enable");

  // States
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) fk_state <= FAILED)
  else $error("fl_lnk: illegal state %0d", fk_state);

  a_active_flag :
  assert property (@(posedge clk) disable iff (!rst_n) fk_active == (fk_state == ACTIVE))
  else $error("fl_lnk: fk_active disagrees with the state");

  a_hold_down :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> fk_state == DOWN)
  else $error("fl_lnk: state %0d in the reset hold", fk_state);

  a_down_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      fk_state
  ) == DOWN && $past(
      rst_n
  ) |-> fk_state == DOWN || fk_state == INIT)
  else $error("fl_lnk: DOWN left for state %0d", fk_state);

  a_init_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      fk_state
  ) == INIT && $past(
      rst_n
  ) |-> fk_state == INIT || fk_state == DOWN || fk_state == ACTIVE)
  else $error("fl_lnk: INIT left for state %0d", fk_state);

  a_active_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      fk_state
  ) == INIT && fk_state == ACTIVE |-> $past(
      fd_rx_valid && fd_rx_type == TYPE_INIT_ACK && fd_rx_echo == fk_tag
  ))
  else $error("fl_lnk: ACTIVE entered without an INIT_ACK echoing the own tag");

  a_leave_to_init_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      fk_state
  ) != DOWN && $past(
      fk_state
  ) != INIT && (fk_state == INIT || fk_state == DOWN) |-> fk_flush)
  else $error("fl_lnk: state %0d left for INIT or DOWN without a flush", $past(fk_state));

  a_failed_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      fk_state
  ) == FAILED && fk_state != FAILED |-> fk_flush && $past(
      sw_reinit
  ))
  else $error("fl_lnk: FAILED left without a software re-init");

  a_flush_copies :
  assert property (@(posedge clk) disable iff (!rst_n) fk_flush_copies == {4{fk_flush}})
  else $error("fl_lnk: flush copies %b, flush %b", $sampled(fk_flush_copies), $sampled(fk_flush));

  a_flush_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && fk_flush |-> $past(
      sw_reinit
  ) || ($past(
      fk_state == ACTIVE && fd_rx_valid && (fd_rx_type == TYPE_INIT || fd_rx_type == TYPE_INIT_ACK)
  ) && fk_state == ACTIVE && fk_tag != $past(
      fk_tag
  )))
  else $error("fl_lnk: flush without a re-init or a peer's new session");

  // Retrain and its handshake
  a_retrain_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fk_state == RETRAIN && $past(
      fk_state
  ) != RETRAIN |-> $past(
      fk_state
  ) == ACTIVE && fk_retrain_start)
  else $error("fl_lnk: RETRAIN entered wrongly");

  a_retrain_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      fk_retrain_start |-> fk_state == RETRAIN && $past(
      fk_state
  ) == ACTIVE)
  else $error("fl_lnk: fk_retrain_start outside the entry to RETRAIN");

  a_linkup_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fk_linkup |-> fk_state == ACTIVE && $past(
      fk_state
  ) == RETRAIN && $past(
      phy_link_up
  ))
  else $error("fl_lnk: fk_linkup without a return from RETRAIN");

  a_relink_after_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) fk_linkup |-> !$past(
      phy_retrain_req
  ) && !$past(
      phy_retrain_ack
  ))
  else $error("fl_lnk: link-up while the retrain handshake runs");

  a_req_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      phy_retrain_req
  ) |-> $past(
      fk_state
  ) == RETRAIN && $past(
      phy_link_up
  ) && !$past(
      fk_active, 5
  ))
  else $error("fl_lnk: phy_retrain_req rose before the last flit left");

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_retrain_req && !phy_retrain_ack |=> phy_retrain_req)
  else $error("fl_lnk: phy_retrain_req fell before its ack");

  a_req_falls_on_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_retrain_req && phy_retrain_ack |=> !phy_retrain_req)
  else $error("fl_lnk: phy_retrain_req held after its ack");

  // INIT and INIT_ACK requests
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(fk_send_init && fk_send_init_ack))
  else $error("fl_lnk: INIT and INIT_ACK asked for at once");

  a_init_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      fk_send_init |-> fk_state == INIT && !peer_known)
  else $error("fl_lnk: INIT asked for in state %0d or with the peer known", fk_state);

  a_init_ack_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      fk_send_init_ack |-> (fk_state == INIT || fk_state == ACTIVE) && peer_known)
  else $error("fl_lnk: INIT_ACK asked for in state %0d or with no peer tag", fk_state);

  // Settings
  a_window_range :
  assert property (@(posedge clk) disable iff (!rst_n) fk_window >= 8'd1 && fk_window <= 8'd128)
  else $error("fl_lnk: window %0d out of range", fk_window);

endmodule

bind pal_fl_lnk pal_fl_lnk_chk u_pal_fl_lnk_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .irq_status      (u_regs.irq_status),
    .irq_enable      (u_regs.irq_enable),
    .phy_link_up     (phy_link_up),
    .phy_retrain_req (phy_retrain_req),
    .phy_retrain_ack (phy_retrain_ack),
    .fd_rx_valid     (fd_rx_valid),
    .fd_rx_type      (fd_rx_type),
    .fd_rx_echo      (fd_rx_echo),
    .fk_state        (fk_state),
    .fk_active       (fk_active),
    .fk_flush        (fk_flush),
    .fk_flush_copies ({fk_flush_tx, fk_flush_rpl, fk_flush_enc, fk_flush_rx}),
    .fk_linkup       (fk_linkup),
    .fk_retrain_start(fk_retrain_start),
    .fk_send_init    (fk_send_init),
    .fk_send_init_ack(fk_send_init_ack),
    .fk_tag          (fk_tag),
    .fk_window       (fk_window),
    .peer_known      (peer_known),
    .hold            (hold),
    .sw_reinit       (sw_reinit)
);
