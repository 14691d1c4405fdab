// Link control checker

module pal_lnk_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic [ 4:0] irq_status,
    input logic [ 4:0] irq_enable,
    input logic        phy_link_up,
    input logic        phy_retrain_req,
    input logic        phy_retrain_ack,
    input logic        rc_init_valid,
    input logic [ 2:0] rc_init_subtype,
    input logic        pk_ctrl_done,
    input logic        pk_tx_idle,
    input logic [ 2:0] lk_state,
    input logic        lk_tx_en,
    input logic        lk_flush,
    input logic        lk_retrain_start,
    input logic        lk_relink,
    input logic        lk_ctrl_req,
    input logic [ 2:0] lk_ctrl_subtype,
    input logic [ 9:0] lk_ctrl_tag,
    input logic [ 9:0] lk_ctrl_echo,
    input logic        lk_ctrl_active,
    input logic [ 6:0] lk_cfg_window,
    input logic [11:0] lk_cfg_be_max
);

  localparam logic [2:0] DOWN = 3'd0;
  localparam logic [2:0] INIT = 3'd1;
  localparam logic [2:0] ACTIVE = 3'd2;
  localparam logic [2:0] RETRAIN = 3'd3;
  localparam logic [2:0] FAILED = 3'd4;

  // APB
  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("pal_lnk: pready high in reset");

  a_pready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready)
  else $error("pal_lnk: wait state after reset");

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("pal_lnk: pslverr outside an access phase");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("pal_lnk: irq disagrees with status and enable");

  // State legality
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) lk_state <= FAILED)
  else $error("pal_lnk: illegal state %0d", lk_state);

  a_down_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lk_state
  ) == DOWN && $past(
      rst_n
  ) |-> lk_state == DOWN || lk_state == INIT)
  else $error("pal_lnk: DOWN left for state %0d", lk_state);

  a_init_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lk_state
  ) == INIT && $past(
      rst_n
  ) |-> lk_state != RETRAIN && lk_state != FAILED)
  else $error("pal_lnk: INIT left for state %0d", lk_state);

  a_active_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lk_state
  ) == INIT && lk_state == ACTIVE |-> $past(
      rc_init_valid
  ) && $past(
      rc_init_subtype
  ) == 3'd2)
  else $error("pal_lnk: ACTIVE entered without INIT_ACK");

  a_active_to_init_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lk_state
  ) == ACTIVE && (lk_state == INIT || lk_state == DOWN) |-> lk_flush)
  else $error("pal_lnk: ACTIVE left for INIT without a flush");

  a_failed_exit_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lk_state
  ) == FAILED && lk_state != FAILED |-> lk_flush)
  else $error("pal_lnk: FAILED left without a flush");

  a_retrain_entry :
  assert property (@(posedge clk) disable iff (!rst_n) lk_state == RETRAIN && $past(
      lk_state
  ) != RETRAIN |-> $past(
      lk_state
  ) == ACTIVE && lk_retrain_start && !lk_tx_en)
  else $error("pal_lnk: RETRAIN entered wrongly");

  a_retrain_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_retrain_start |-> lk_state == RETRAIN && $past(
      lk_state
  ) == ACTIVE)
  else $error("pal_lnk: lk_retrain_start outside RETRAIN entry");

  // A requested retrain waits for the packer, a link fall does not
  a_retrain_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) lk_retrain_start && $past(
      phy_link_up
  ) |-> $past(
      pk_tx_idle
  ) && !$past(
      lk_tx_en
  ))
  else $error("pal_lnk: retrain entered with the packer busy");

  a_retrain_at_fall :
  assert property (@(posedge clk) disable iff (!rst_n) lk_state == ACTIVE && !phy_link_up |=>
      lk_state != ACTIVE)
  else $error("pal_lnk: ACTIVE kept after the link fell");

  a_relink :
  assert property (@(posedge clk) disable iff (!rst_n) lk_relink |-> lk_state == ACTIVE && $past(
      lk_state
  ) == RETRAIN && $past(
      phy_link_up
  ))
  else $error("pal_lnk: lk_relink without a return from RETRAIN");

  a_tx_en_active :
  assert property (@(posedge clk) disable iff (!rst_n) lk_tx_en |-> lk_state == ACTIVE)
  else $error("pal_lnk: lk_tx_en outside ACTIVE");

  // Retrain handshake order
  // The request is registered from a cycle with the link up, and the link
  // can fall under it in the cycle it rises
  a_req_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      phy_retrain_req
  ) |-> lk_retrain_start && $past(
      phy_link_up
  ))
  else $error("pal_lnk: phy_retrain_req rose outside RETRAIN entry");

  // A request that finds the link down in its first cycle is withdrawn
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_retrain_req && !phy_retrain_ack && !(lk_retrain_start && !phy_link_up) |=> phy_retrain_req)
  else $error("pal_lnk: phy_retrain_req fell before ack");

  a_req_falls_on_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_retrain_req && phy_retrain_ack |=> !phy_retrain_req)
  else $error("pal_lnk: phy_retrain_req held after ack");

  a_relink_after_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) lk_relink |-> !phy_retrain_req)
  else $error("pal_lnk: relink while the retrain request is high");

  // Control flit requests
  a_ctrl_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_ctrl_req |-> lk_state == INIT || lk_state == ACTIVE)
  else $error("pal_lnk: control flit requested in state %0d", lk_state);

  a_ctrl_init_only_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_ctrl_req && lk_ctrl_subtype == 3'd1 |-> lk_state == INIT && lk_ctrl_echo == 0 && !lk_ctrl_active)
  else $error("pal_lnk: INIT requested outside INIT");

  a_ctrl_subtype :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_ctrl_req |-> lk_ctrl_subtype == 3'd1 || lk_ctrl_subtype == 3'd2)
  else $error("pal_lnk: control request with subtype %0d", lk_ctrl_subtype);

  a_ctrl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_ctrl_req && !pk_ctrl_done |=>
      (lk_ctrl_req && $stable(
      lk_ctrl_subtype
  ) && $stable(
      lk_ctrl_tag
  ) && $stable(
      lk_ctrl_echo
  ) && $stable(
      lk_ctrl_active
  )) || lk_flush || (lk_state != INIT && lk_state != ACTIVE) || (lk_state == ACTIVE && $past(
      lk_state
  ) == INIT))
  else $error("pal_lnk: control request dropped or changed before done");

  a_ctrl_done_clears :
  assert property (@(posedge clk) disable iff (!rst_n) lk_ctrl_req && pk_ctrl_done |=> !lk_ctrl_req)
  else $error("pal_lnk: control request held after done");

  // Configuration limits
  a_window_range :
  assert property (@(posedge clk) disable iff (!rst_n) lk_cfg_window >= 1 && lk_cfg_window <= 96)
  else $error("pal_lnk: window %0d out of range", lk_cfg_window);

  a_be_max_range :
  assert property (@(posedge clk) disable iff (!rst_n) lk_cfg_be_max >= 1 && lk_cfg_be_max <= 2048)
  else $error("pal_lnk: BE_MAX %0d out of range", lk_cfg_be_max);

endmodule

bind pal_lnk pal_lnk_chk u_pal_lnk_chk (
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
    .rc_init_valid   (rc_init_valid),
    .rc_init_subtype (rc_init_subtype),
    .pk_ctrl_done    (pk_ctrl_done),
    .pk_tx_idle      (pk_tx_idle),
    .lk_state        (lk_state),
    .lk_tx_en        (lk_tx_en),
    .lk_flush        (lk_flush),
    .lk_retrain_start(lk_retrain_start),
    .lk_relink       (lk_relink),
    .lk_ctrl_req     (lk_ctrl_req),
    .lk_ctrl_subtype (lk_ctrl_subtype),
    .lk_ctrl_tag     (lk_ctrl_tag),
    .lk_ctrl_echo    (lk_ctrl_echo),
    .lk_ctrl_active  (lk_ctrl_active),
    .lk_cfg_window   (lk_cfg_window),
    .lk_cfg_be_max   (lk_cfg_be_max)
);
