// Packer assertions

module pal_pack_chk (
    input logic clk,
    input logic rst_n,
    input logic [31:0] adm_q_count,
    input logic [95:0] co_credit_avail,
    input logic rp_window_open,
    input logic [9:0] rp_next_seq,
    input logic [9:0] rp_send_seq,
    input logic rp_rpl_valid,
    input logic [2:0] lk_state,
    input logic lk_tx_en,
    input logic lk_flush,
    input logic lk_ctrl_req,
    input logic phy_link_up,
    input logic phy_tx_valid,
    input logic phy_tx_flit_start,
    input logic [511:0] phy_tx_data,
    input logic pk_deq_valid,
    input logic [2:0] pk_deq_class,
    input logic [2:0] pk_deq_count,
    input logic pk_free_valid,
    input logic pk_commit_valid,
    input logic [1:0] pk_commit_start,
    input logic [3:0] pk_commit_slots,
    input logic pk_rpl_take,
    input logic pk_sent_valid,
    input logic [2:0] pk_sent_class,
    input logic [2:0] pk_sent_cells,
    input logic pk_fields_take,
    input logic pk_ctrl_done,
    input logic pk_tx_idle,
    input logic pk_flit_sent,
    input logic pk_lost,
    input logic link_stop,
    input logic flush_apply
);

  localparam logic [2:0] INIT = 3'd1;
  localparam logic [2:0] ACTIVE = 3'd2;
  localparam logic [2:0] RETRAIN = 3'd3;

  // Track the beat number on the PHY
  logic [1:0] beat;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat <= 2'd0;
    else if (phy_tx_valid) beat <= phy_tx_flit_start ? 2'd1 : beat + 2'd1;
    else beat <= 2'd0;
  end

  wire [3:0] hdr_slots = phy_tx_data[27:24];
  wire [2:0] hdr_type = phy_tx_data[23:21];
  logic cut;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cut <= 1'b0;
    else cut <= !phy_link_up || lk_flush;
  end

  // Four consecutive beats, flit start on beat 0 only
  a_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n) phy_tx_flit_start |-> phy_tx_valid);
  a_start_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && beat == 2'd0 |-> phy_tx_flit_start);
  a_start_mid :
  assert property (@(posedge clk) disable iff (!rst_n) phy_tx_flit_start |-> beat == 2'd0);
  a_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat != 2'd0 && !cut |-> phy_tx_valid && !phy_tx_flit_start);

  // Nothing on the wire outside INIT and ACTIVE or with the link down
  a_link :
  assert property (@(posedge clk) disable iff (!rst_n) phy_tx_valid |-> $past(phy_link_up));
  a_state :
  assert property (@(posedge clk) disable iff (!rst_n) phy_tx_flit_start |-> $past(
      lk_state, 2
  ) == INIT || $past(
      lk_state, 2
  ) == ACTIVE);
  a_data_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_flit_start && hdr_slots != 4'd0 |-> $past(
      lk_tx_en, 2
  ));
  a_init_only :
  assert property (@(posedge clk) disable iff (!rst_n) phy_tx_flit_start && $past(
      lk_state, 2
  ) == INIT |-> hdr_slots == 4'd0 && (hdr_type == 3'd1 || hdr_type == 3'd2));
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pk_tx_idle |-> !phy_tx_valid);

  // Dequeue within the head cache, never one class on consecutive cycles
  a_deq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_deq_valid |-> pk_deq_count != 3'd0 && pk_deq_count <= 3'd4 &&
      {1'b0, pk_deq_count} <= adm_q_count[pk_deq_class*4+:4]);
  a_deq_repeat :
  assert property (@(posedge clk) disable iff (!rst_n) pk_deq_valid && $past(
      pk_deq_valid
  ) |-> pk_deq_class != $past(
      pk_deq_class
  ));

  // Far-end credit never overspent
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_sent_valid |-> pk_sent_cells != 3'd0 && pk_sent_cells <= 3'd4 &&
      {9'd0, pk_sent_cells} <= co_credit_avail[pk_sent_class*12+:12]);
  a_sent_commit :
  assert property (@(posedge clk) disable iff (!rst_n) pk_sent_valid |-> pk_commit_valid);

  // Commit rules
  a_commit_layout :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_commit_valid |-> pk_commit_slots != 4'd0 && pk_commit_slots <= 4'd15);
  a_commit_gate :
  assert property (@(posedge clk) disable iff (!rst_n) pk_commit_valid |-> $past(
      lk_tx_en
  ) && $past(
      rp_window_open
  ) && !$past(
      rp_rpl_valid
  ));
  a_commit_replay_done :
  assert property (@(posedge clk) disable iff (!rst_n) pk_commit_valid |-> $past(
      rp_send_seq
  ) == $past(
      rp_next_seq
  ));
  // A replayed flit is taken at a data boundary, or fetched ahead in a retrain
  a_take_gate :
  assert property (@(posedge clk) disable iff (!rst_n) pk_rpl_take |-> $past(
      rp_rpl_valid
  ) && ($past(
      lk_tx_en
  ) || $past(
      lk_state
  ) == RETRAIN));
  a_one_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pk_commit_valid, pk_rpl_take, pk_ctrl_done}
  ));
  a_boundary_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_commit_valid || pk_rpl_take || pk_ctrl_done |=>
      !(pk_commit_valid || pk_rpl_take || pk_ctrl_done));

  // Control request handshake
  a_ctrl_done :
  assert property (@(posedge clk) disable iff (!rst_n) pk_ctrl_done |-> $past(lk_ctrl_req));
  a_fields_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pk_fields_take |=> !pk_fields_take);

  // A marked header is driven in the next cycle exactly when the link is up
  // and link control does not stop the packer in the marking cycle. The
  // coalescer takes its fields only if the PHY accepts that beat. A flush
  // never drops it.
  a_fields_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_fields_take |=> phy_tx_flit_start == $past(phy_link_up && !link_stop));
  a_fields_no_flush :
  assert property (@(posedge clk) disable iff (!rst_n) pk_fields_take |-> !flush_apply);
  a_flit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pk_flit_sent |-> phy_tx_valid);
  a_free_lost :
  assert property (@(posedge clk) disable iff (!rst_n) pk_free_valid |-> pk_lost);

endmodule

bind pal_pack pal_pack_chk u_pal_pack_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adm_q_count(adm_q_count),
    .co_credit_avail(co_credit_avail),
    .rp_window_open(rp_window_open),
    .rp_next_seq(rp_next_seq),
    .rp_send_seq(rp_send_seq),
    .rp_rpl_valid(rp_rpl_valid),
    .lk_state(lk_state),
    .lk_tx_en(lk_tx_en),
    .lk_flush(lk_flush),
    .lk_ctrl_req(lk_ctrl_req),
    .phy_link_up(phy_link_up),
    .phy_tx_valid(phy_tx_valid),
    .phy_tx_flit_start(phy_tx_flit_start),
    .phy_tx_data(phy_tx_data),
    .pk_deq_valid(pk_deq_valid),
    .pk_deq_class(pk_deq_class),
    .pk_deq_count(pk_deq_count),
    .pk_free_valid(pk_free_valid),
    .pk_commit_valid(pk_commit_valid),
    .pk_commit_start(pk_commit_start),
    .pk_commit_slots(pk_commit_slots),
    .pk_rpl_take(pk_rpl_take),
    .pk_sent_valid(pk_sent_valid),
    .pk_sent_class(pk_sent_class),
    .pk_sent_cells(pk_sent_cells),
    .pk_fields_take(pk_fields_take),
    .pk_ctrl_done(pk_ctrl_done),
    .pk_tx_idle(pk_tx_idle),
    .pk_flit_sent(pk_flit_sent),
    .pk_lost(pk_lost),
    .link_stop(link_stop),
    .flush_apply(flush_apply)
);

// Commit stage assertions
module pal_pack_sched_chk (
    input logic clk,
    input logic rst_n,
    input logic [31:0] adm_q_count,
    input logic [95:0] co_credit_avail,
    input logic new_go,
    input logic [2:0] new_class,
    input logic [2:0] take,
    input logic carry_valid,
    input logic [2:0] carry_class,
    input logic [1:0] carry_slots,
    input logic [2:0] lk_state,
    input logic lk_tx_en,
    input logic phy_link_up,
    input logic fetch_busy,
    input logic pipe_busy,
    input logic retrain_q,
    input logic hold_wait,
    input logic hold_empty,
    input logic hold_go,
    input logic link_stop,
    input logic ahead_go,
    input logic ahead_busy,
    input logic ctrl_go,
    input logic replay_go,
    input logic normal_go
);

  localparam logic [2:0] ACTIVE = 3'd2;
  localparam logic [2:0] RETRAIN = 3'd3;

  // Commits are at least four cycles apart, which the registered choice relies on
  a_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) new_go |=> !new_go [* 3]);

  // The cells taken, chosen a cycle early, still fit the head cache and credit
  a_take_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_go |-> {1'b0, take} <= adm_q_count[new_class*4+:4]);
  a_take_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_go |-> {9'd0, take} <= co_credit_avail[new_class*12+:12]);
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_go |-> take <= ((carry_valid && carry_slots == 2'd3) ? 3'd3 : 3'd4));

  // A flit is fetched ahead only in a retrain, with the packer and the hold
  // empty, and never beside another job
  a_ahead_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_go |-> lk_state == RETRAIN && retrain_q && hold_empty && !fetch_busy && !pipe_busy);
  // A stop at link fall leaves the fetch, beat and hold stages empty, so no
  // flit fetched ahead in an earlier retrain is still on its way to the hold
  a_stop_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_stop |=> !fetch_busy && !pipe_busy && !ahead_busy && hold_empty);
  a_ahead_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_go |-> !(ctrl_go || replay_go || new_go || normal_go));

  // The held flit starts only where a data flit may, and nothing else
  // starts before it
  a_hold_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_go |-> hold_wait && lk_tx_en && lk_state == ACTIVE && phy_link_up && !ctrl_go);
  a_hold_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_wait && !hold_go |-> !(replay_go || new_go || normal_go));

  // The carry class goes first and no flit is empty
  a_carry_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_go && carry_valid |-> new_class == carry_class);
  a_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) new_go |-> take != 3'd0 || carry_valid);

endmodule

bind pal_pack_sched pal_pack_sched_chk u_pal_pack_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adm_q_count(adm_q_count),
    .co_credit_avail(co_credit_avail),
    .new_go(new_go),
    .new_class(new_class),
    .take(take),
    .carry_valid(carry_valid),
    .carry_class(carry_class),
    .carry_slots(carry_slots),
    .lk_state(lk_state),
    .lk_tx_en(lk_tx_en),
    .phy_link_up(phy_link_up),
    .fetch_busy(fetch_busy),
    .pipe_busy(pipe_busy),
    .retrain_q(retrain_q),
    .hold_wait(hold_wait),
    .hold_empty(hold_empty),
    .hold_go(hold_go),
    .link_stop(link_stop),
    .ahead_go(ahead_go),
    .ahead_busy(ahead_busy),
    .ctrl_go(ctrl_go),
    .replay_go(replay_go),
    .normal_go(normal_go)
);

// Cell read assertions
module pal_pack_fetch_chk (
    input logic clk,
    input logic rst_n,
    input logic issue,
    input logic [2:0] step,
    input logic [2:0] count
);

  // Every step, and so every read, names one of the five descriptor cells
  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> step < 3'd5 && count <= 3'd5);

endmodule

bind pal_pack_fetch pal_pack_fetch_chk u_pal_pack_fetch_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .issue(issue),
    .step (step),
    .count(count)
);

// Hold of a replayed flit fetched ahead
module pal_pack_beat_chk (
    input logic clk,
    input logic rst_n,
    input logic lk_flush,
    input logic tag_valid,
    input logic tag_beat,
    input logic tag_ahead,
    input logic [1:0] tag_index,
    input logic [1:0] tag_kind,
    input logic ahead_direct,
    input logic hold_go,
    input logic hold_store,
    input logic hold_sending,
    input logic [2:0] hold_count,
    input logic pk_fields_take,
    input logic phy_tx_flit_start,
    input logic fields_start,
    input logic live,
    input logic in_valid
);

  localparam logic [1:0] KIND_REPLAY = 2'd1;

  // A flit's beats enter back to back, so a flit in progress gets a beat
  // every cycle (formal/pack proves this inside the packer)
  a_live_beat :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> in_valid);

  // Only replayed flits are held, four beats at most
  a_hold_kind :
  assert property (@(posedge clk) disable iff (!rst_n) hold_store |-> tag_kind == KIND_REPLAY);
  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_store |-> !hold_sending && hold_count < 3'd4);

  // A flit fetched ahead is either held whole or sent whole as it arrives
  a_hold_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_store |-> (tag_index == 2'd0) == (hold_count == 3'd0));
  a_direct_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_valid && tag_beat && tag_ahead && tag_index != 2'd0 |-> ahead_direct == !hold_store);

  // Held beats go on four consecutive cycles while no tag reaches the stage
  a_hold_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_go || hold_sending |-> !(tag_valid && tag_beat));
  a_hold_run :
  assert property (@(posedge clk) disable iff (!rst_n || lk_flush)
      hold_go |=> hold_sending [* 3] ##1 !hold_sending && hold_count == 3'd0);

  // Fields are bound as the held flit starts, not when it was fetched
  a_hold_fields :
  assert property (@(posedge clk) disable iff (!rst_n) hold_go |=> pk_fields_take);

  // The scheduler sees the fields as not yet taken up to the header beat of
  // a marked header, and no further
  a_fields_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      fields_start == (phy_tx_flit_start && $past(rst_n && pk_fields_take)));

endmodule

bind pal_pack_beat pal_pack_beat_chk u_pal_pack_beat_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lk_flush(clear),
    .tag_valid(tag_valid),
    .tag_beat(tag_beat),
    .tag_ahead(tag_ahead),
    .tag_index(tag_index),
    .tag_kind(tag_kind),
    .ahead_direct(ahead_direct),
    .hold_go(hold_go),
    .hold_store(hold_store),
    .hold_sending(hold_sending),
    .hold_count(hold_count),
    .pk_fields_take(pk_fields_take),
    .phy_tx_flit_start(phy_tx_flit_start),
    .fields_start(fields_start),
    .live(live),
    .in_valid(in_valid)
);
