// NAK queue and retrain count at the edges of a retrain

// Shared waits on single flits at the ports
class fl_test_linkup extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  // Drop the next run of data flits that side s sends and return the
  // number of the first
  task drop_next(int s, int run, output int seq);
    fl_pick p;
    p = new(MATCH_DATA, 0, run, ERR_DROP);
    env.phy.add_pick(s, p);
    wait_picked(p, 400 * run);
    seq = (p.hit_seq - run + 1 + 1024) % 1024;
  endtask

  // Cycle of the last beat of data flit seq at port s, sent (tx) or
  // received (rx), or -1 when it does not come within max_cycles
  task wait_data(int s, bit rx, int seq, int max_cycles, output longint last);
    last = -1;
    for (int n = 0; n < max_cycles && last < 0; n++) begin
      hdr_t h;
      longint c;
      env.cycles(1);
      h = rx ? env.phy.rx_hdr[s] : env.phy.tx_hdr[s];
      c = rx ? env.phy.rx_hdr_cycle[s] : env.phy.tx_hdr_cycle[s];
      if (c == env.cycle && h.ftype == PAL_FL_TYPE_DATA && h.seq == 10'(seq)) last = c;
    end
  endtask

  // Cycle of the last beat of an INIT with tag received at port s, or -1
  // when it does not come within max_cycles
  task wait_init(int s, bit [9:0] tag, int max_cycles, output longint last);
    last = -1;
    for (int n = 0; n < max_cycles && last < 0; n++) begin
      env.cycles(1);
      if (env.phy.rx_hdr_cycle[s] == env.cycle && env.phy.rx_hdr[s].ftype == PAL_FL_TYPE_INIT &&
          env.phy.rx_hdr[s].tag == tag)
        last = env.cycle;
    end
  endtask

  // Read counter index of port s
  task read_counter(int s, int index, output longint value);
    bit [31:0] v;
    env.apb[s].read(PAL_FL_REG_COUNTERS + 12'(4 * index), v);
    value = v;
  endtask

  // Index of the first flit of port s that starts at or after cycle c
  function int first_from(int s, longint c);
    for (int i = env.phy.sent[s].size() - 1; i >= 0; i--)
    if (env.phy.sent[s][i].start < c) return i + 1;
    return 0;
  endfunction

  task wait_link_up(longint last_up, int max_cycles, output longint up);
    for (int n = 0; env.phy.linkup_cycle == last_up && n < max_cycles; n++) env.cycles(1);
    up = env.phy.linkup_cycle;
  endtask

  task wait_quiet(int s, int max_cycles);
    int n;
    n = 0;
    while (env.model.side[s].unacked() != 0 && n < max_cycles) begin
      env.cycles(8);
      n += 8;
    end
    env.cycles(fl_model::LAG + 4);
  endtask
endclass

// A NAK queued before a retrain never leaves after link-up, and a run
// found by a flit that passes just after link-up is queued
class fl_test_nakq_retrain extends fl_test_linkup;
  localparam int WATCH = 40;
  int stale_lengths[$];
  int stale_runs[$];
  int fresh_leads[$];

  function new(fl_env env, string name);
    super.new(env, name);
    stale_lengths = '{1, 2, 3, 4, 8, 16, 30, 60, 1, 30};
    stale_runs = '{1, 1, 1, 1, 1, 1, 1, 1, 16, 16};
    fresh_leads = '{0, 1, 2, 0, 1, 2};
  endfunction

  // A at a flit every 16 cycles. The long ACK_BOUND and REFRESH keep B
  // from sending a control flit, so a queued NAK waits for the retrain.
  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{25, 0};
    env.cfg.ack_bound = 1000;
    env.cfg.refresh = 2000;
    env.cfg.replay_timer = 4000;
    env.cfg.nak_retry = 1000;
  endfunction

  // B queues a NAK for a run of dropped flits of A, selective for one flit
  // and go-back for 16, then CTRL.RETRAIN on B before any flit carries it
  task stale_trial(int length, int run);
    string label;
    int x;
    int after;
    int copies;
    longint naks_before;
    longint last;
    longint up_before;
    longint up;
    longint nak_start;
    hdr_t nak;
    string note;
    label = $sformatf("%s NAK queued, then CTRL.RETRAIN, training %0d",
                      run > 1 ? "go-back" : "selective", length);

    // Give B three unacked flits, so that its go-back leads after link-up
    drop_next(0, run, x);
    after = (x + run) % 1024;
    for (int k = 0; k < 3; k++) env.drv[1].push(good_frame());
    copies = env.phy.seen_seq[0][x];
    naks_before = env.phy.nak_flits[1];
    wait_data(1, 1, after, 200, last);
    if (last < 0) begin
      env.model.fail(1, $sformatf("%s: flit %0d after the hole never reached B", label, after));
      return;
    end

    // The flit after the hole passes five cycles after its last beat and B
    // queues the NAK. The write lands two cycles after that.
    env.cycles(4);
    env.phy.train_len = length;
    up_before = env.phy.linkup_cycle;
    env.apb[1].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_RETRAIN_BIT);
    wait_link_up(up_before, 2000, up);
    if (up == up_before) begin
      env.model.fail(1, $sformatf("%s: the link did not come back", label));
      return;
    end
    if (env.phy.nak_flits[1] != naks_before) begin
      env.model.fail(1, $sformatf("%s: B sent the NAK of flit %0d before the retrain, so the case was not reached",
                                  label, x));
      return;
    end

    // Every flit B binds before a flit from after link-up can reach it
    nak_start = -1;
    for (int n = 0; n < WATCH; n++) begin
      env.cycles(1);
      if (nak_start < 0 && env.phy.tx_hdr_cycle[1] == env.cycle &&
          env.phy.tx_hdr[1].ftype <= PAL_FL_TYPE_CTRL && env.phy.tx_hdr[1].nak != PAL_FL_NAK_NONE) begin
        nak_start = env.phy.tx_hdr_start[1];
        nak = env.phy.tx_hdr[1];
      end
    end
    if (env.phy.first_data_after_up[1] < 0 || !env.phy.first_after_up_replay[1])
      env.model.fail(1, $sformatf("%s: B sent no go-back after link-up, so the case was not reached", label));

    // A's go-back alone resends the dropped flit. One failure covers both
    // checks, so that the model prints every trial's.
    env.cycles(200);
    copies = env.phy.seen_seq[0][x] - copies;
    note = nak_start < 0 ? "no NAK after link-up" : $sformatf(
        "NAK kind %0d first %0d count %0d %0d cycles after link-up",
        nak.nak, nak.nak_first, nak.nak_cnt, nak_start - up);
    $display("%s: link-up at %0d, hole %0d, %s, flit %0d sent %0d more times", label, up, x, note, x,
             copies);
    if (nak_start >= 0 || copies != 1)
      env.model.fail(1, $sformatf(
                     "%s: B sent %s, and A sent flit %0d %0d more times after its drop; expected no NAK from before the retrain and one resend by the go-back",
                     label, note, x, copies));
    env.cycles(300);
  endtask

  // A flit that reveals a hole passes lead + 1 cycles after the link-up of a
  // one-cycle link loss; B must NAK the hole ahead of A's go-back
  task fresh_trial(int lead);
    string label;
    int x;
    int naks_before;
    longint sent;
    longint last;
    longint arrived;
    longint pass;
    longint up;
    longint nak_start;
    string note;
    label = $sformatf("hole found %0d cycles after link-up", lead + 1);
    drop_next(0, 1, x);
    naks_before = env.phy.snak_first[1][x];
    wait_data(0, 0, (x + 1) % 1024, 200, sent);
    if (sent < 0) begin
      env.model.fail(0, $sformatf("%s: A never sent flit %0d", label, x + 1));
      return;
    end

    // The last beat reaches B a channel delay later and passes five
    // cycles after that. The link is low at B for one edge, three to one
    // cycles after the last beat.
    last = sent + fl_phy::CHAN_DELAY;
    pass = last + fl_model::PASS_DELAY;
    env.cycles(fl_phy::CHAN_DELAY + 1 - lead);
    env.phy.link_drop(1);

    arrived = -1;
    nak_start = -1;
    for (int n = 0; n < 90; n++) begin
      if (arrived < 0 && env.phy.rx_hdr[1].ftype == PAL_FL_TYPE_DATA &&
          env.phy.rx_hdr[1].seq == 10'(x + 1) && env.phy.rx_hdr_cycle[1] > sent)
        arrived = env.phy.rx_hdr_cycle[1];
      env.cycles(1);
      if (nak_start < 0 && env.phy.snak_first[1][x] != naks_before) nak_start = env.phy.tx_hdr_start[1];
    end
    if (arrived != last) begin
      env.model.fail(1, $sformatf("%s: flit %0d reached B whole at %0d, expected at %0d", label,
                                  x + 1, arrived, last));
      return;
    end
    up = env.phy.linkup_cycle;
    if (up != pass - 1 - lead) begin
      env.model.fail(1, $sformatf("%s: link-up at %0d, expected at %0d", label, up, pass - 1 - lead));
      return;
    end
    note = nak_start < 0 ? "no NAK" : $sformatf("NAK of %0d leaves at %0d", x, nak_start);
    $display("%s: flit %0d passes at %0d, link-up at %0d, %s", label, x + 1, pass, up, note);
    if (nak_start < 0 || nak_start > pass + env.model.side[1].ack_bound + 8)
      env.model.fail(1, $sformatf(
                     "%s: the hole at %0d was not NAKed within ACK_BOUND + 8 cycles of the pass at %0d (%s)",
                     label, x, pass, note));
    env.cycles(300);
  endtask

  virtual task body();
    run_for(600);
    env.progress("NAK queued before a retrain, trainings of 1 to 60 cycles");
    foreach (stale_lengths[i]) stale_trial(stale_lengths[i], stale_runs[i]);
    env.progress("holes found just after link-up, ACK_BOUND and REFRESH at their reset values");
    for (int s = 0; s < 2; s++) begin
      env.apb[s].write(PAL_FL_REG_ACK_BOUND, PAL_FL_RST_ACK_BOUND);
      env.apb[s].write(PAL_FL_REG_REFRESH, PAL_FL_RST_REFRESH);
    end
    env.cycles(300);
    foreach (fresh_leads[i]) fresh_trial(fresh_leads[i]);
    env.drain();
  endtask
endclass

// Ack progress in the cycle a retrain starts clears STATUS.RETRAINS before
// the retrain counts one
class fl_test_retrain_ack_progress extends fl_test_linkup;
  int offsets[$];

  function new(fl_env env, string name);
    super.new(env, name);
    offsets = '{-1, 0, 1, 2, -1, 0, 1, 2};
  endfunction

  // B acks by control flits alone, ACK_BOUND after the ack moves
  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{0, 0};
    env.cfg.ack_bound = 20;
    env.cfg.refresh = 2000;
    env.cfg.replay_timer = 4000;
  endfunction

  // A sends six flits; B's control flit acks the first three and passes
  // at A in cycle V; the link falls and is first sampled low at V + offset
  task trial(int offset);
    string label;
    bit [31:0] status;
    bit [31:0] tx_seq;
    longint base;
    longint last;
    longint up_before;
    longint up;
    bit early;
    fl_flit_txn t;
    string used;
    label = $sformatf("link first low at V %s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);

    wait_quiet(0, 3000);
    env.apb[0].read(PAL_FL_REG_STATUS, status);
    if (status[23:16] != 0)
      env.model.fail(0, $sformatf("%s: STATUS.RETRAINS %0d before the trial, after ack progress",
                                  label, status[23:16]));
    base = env.model.side[0].next_abs;

    // Three flits, and three more late enough that B's first ack covers
    // the first three alone
    for (int k = 0; k < 6; k++) begin
      t = good_frame();
      if (k == 3) t.gap_before = 40;
      env.drv[0].push(t);
    end
    last = -1;
    early = 0;
    for (int n = 0; n < 600 && last < 0; n++) begin
      hdr_t h;
      env.cycles(1);
      h = env.phy.rx_hdr[0];
      if (env.phy.rx_hdr_cycle[0] == env.cycle && h.ftype <= PAL_FL_TYPE_CTRL) begin
        if (h.ftype == PAL_FL_TYPE_CTRL && h.ack == 10'(base + 2)) last = env.cycle;
        else if (((h.ack - 10'(base)) & 10'h3FF) < 6) early = 1;
      end
    end
    if (last < 0 || early) begin
      env.model.fail(0, $sformatf("%s: no control flit from B acking exactly three flits, so the case was not reached",
                                  label));
      return;
    end

    // The control flit passes at V, five cycles after its last beat
    env.cycles(fl_model::PASS_DELAY - 2 + offset);
    up_before = env.phy.linkup_cycle;
    env.phy.link_drop(20);
    wait_link_up(up_before, 200, up);
    env.cycles(20);
    env.apb[0].read(PAL_FL_REG_STATUS, status);
    env.apb[0].read(PAL_FL_REG_TX_SEQ, tx_seq);
    if (env.model.side[0].next_abs != base + 6)
      env.model.fail(0, $sformatf("%s: A sent %0d of its six flits", label,
                                  env.model.side[0].next_abs - base));
    used = tx_seq[9:0] == 10'(base + 3) ? "ack used" : "ack not used";
    $display("%s: V at %0d, link first low at %0d, STATUS.RETRAINS %0d, TX_SEQ.OLDEST %0d (%s)",
             label, last + fl_model::PASS_DELAY, env.phy.linkdown_cycle, status[23:16], tx_seq[9:0],
             used);
    if (env.phy.linkdown_cycle != last + fl_model::PASS_DELAY + offset)
      env.model.fail(0, $sformatf("%s: link first low at %0d, expected %0d", label,
                                  env.phy.linkdown_cycle, last + fl_model::PASS_DELAY + offset));
    if (status[23:16] != 1)
      env.model.fail(0, $sformatf("%s: STATUS.RETRAINS %0d after the retrain, expected 1 with three flits unacked",
                                  label, status[23:16]));
    if (env.model.reg_value(0, PAL_FL_REG_STATUS) >> 16 != 1)
      env.model.fail(0, $sformatf("%s: the model's RETRAINS is %0d, expected 1", label,
                                  env.model.reg_value(0, PAL_FL_REG_STATUS) >> 16));

    // One more flit, so that B acks the go-back and RETRAINS clears
    env.drv[0].push(good_frame());
  endtask

  virtual task body();
    run_for(500);
    env.drain();
    foreach (offsets[i]) trial(offsets[i]);
    env.drain();
  endtask
endclass

// Ack progress from a flit that passes as a retrain starts, after
// trainings of one and two cycles on a 10-cycle channel. B sends no data,
// so its acks reach A in control flits alone.
class fl_test_retrain_ack extends fl_test_linkup;
  localparam int DELAY = 10;
  int limit;
  int ack_bound;
  int gap;
  int acked;
  int offsets[$];
  int lengths[$];

  function new(fl_env env, string name);
    super.new(env, name);
    limit = 255;
    ack_bound = 20;
    gap = 16;
    acked = 3;
    offsets = '{0, 1, 0, 0, 1, 0};
    lengths = '{1, 1, 2, 1, 1, 2};
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{0, 0};
    env.cfg.ack_bound = ack_bound;
    env.cfg.refresh = 2000;
    env.cfg.replay_timer = 60000;
    env.cfg.retrain_thresh = 255;
    env.cfg.retrain_limit = limit;
    env.phy.set_delay(DELAY);
  endfunction

  // Send six flits from A, the last three after gap idle cycles, and wait
  // for B's first control flit to ack the first ones. Returns the number of
  // the first flit and the cycle of the control flit's last beat at B, or -1.
  task six_flits(string label, output longint base, output longint sent);
    fl_flit_txn t;
    bit early;
    wait_quiet(0, 3000);
    base = env.model.side[0].next_abs;
    for (int k = 0; k < 6; k++) begin
      t = good_frame();
      if (k == 3) t.gap_before = gap;
      env.drv[0].push(t);
    end

    sent  = -1;
    early = 0;
    for (int n = 0; n < 600 && sent < 0; n++) begin
      hdr_t h;
      env.cycles(1);
      h = env.phy.tx_hdr[1];
      if (env.phy.tx_hdr_cycle[1] == env.cycle && h.ftype <= PAL_FL_TYPE_CTRL) begin
        if (h.ftype == PAL_FL_TYPE_CTRL && h.ack == 10'(base + acked - 1)) sent = env.cycle;
        else if (((h.ack - 10'(base)) & 10'h3FF) < 6) early = 1;
      end
    end
    if (sent < 0 || early) begin
      env.model.fail(0, $sformatf("%s: no control flit from B acking exactly %0d flits, so the case was not reached",
                                  label, acked));
      sent = -1;
    end
  endtask

  // Wait for cycle c, noting the cycle in which the control flit that acks
  // through number ack reaches A whole
  task wait_until(longint c, bit [9:0] ack, inout longint arrived);
    while (env.cycle < c) begin
      env.cycles(1);
      if (env.phy.rx_hdr_cycle[0] == env.cycle && env.phy.rx_hdr[0].ftype == PAL_FL_TYPE_CTRL &&
          env.phy.rx_hdr[0].ack == ack)
        arrived = env.cycle;
    end
  endtask

  // Check A's registers after link-up at cycle up against the expected
  // count and the model. The reads end within ten cycles of link-up, before
  // an ack of the remaining flits can reach A, and TX_SEQ.OLDEST shows that
  // none did.
  task check_after(string label, longint base, longint pass, longint arrived, int offset,
                   int length, longint up);
    bit [31:0] status;
    bit [31:0] tx_seq;
    bit [31:0] irq;
    int expected;
    longint low;
    expected = acked == 6 ? 0 : 1;
    low = env.phy.linkdown_cycle;
    env.apb[0].read(PAL_FL_REG_STATUS, status);
    env.apb[0].read(PAL_FL_REG_TX_SEQ, tx_seq);
    env.apb[0].read(PAL_FL_REG_IRQ_STATUS, irq);
    $display("%s: V at %0d, A low from %0d to link-up at %0d, STATE %0d, RETRAINS %0d, TX_SEQ.OLDEST %0d NEXT %0d, IRQ_STATUS %03b",
             label, pass, low, up, status[2:0], status[23:16], tx_seq[9:0], tx_seq[25:16], irq[2:0]);

    // Check that the case was reached
    if (arrived != pass - fl_model::PASS_DELAY)
      env.model.fail(0, $sformatf("%s: the control flit reached A at %0d, expected %0d", label,
                                  arrived, pass - fl_model::PASS_DELAY));
    if (low != pass + offset || up - low != length)
      env.model.fail(0, $sformatf("%s: A saw the link low from %0d to %0d, expected %0d to %0d",
                                  label, low, up, pass + offset, pass + offset + length));

    // Check the ack, then the count
    if (tx_seq[9:0] != 10'(base + acked) || tx_seq[25:16] != 10'(base + 6))
      env.model.fail(0, $sformatf("%s: TX_SEQ.OLDEST %0d NEXT %0d, expected %0d and %0d with the ack used",
                                  label, tx_seq[9:0], tx_seq[25:16], 10'(base + acked), 10'(base + 6)));
    if (status[2:0] != LK_ACTIVE)
      env.model.fail(0, $sformatf("%s: STATUS.STATE %0d after link-up, expected ACTIVE (2)", label,
                                  status[2:0]));
    if (status[23:16] != expected)
      env.model.fail(0, $sformatf("%s: STATUS.RETRAINS %0d after link-up, expected %0d with %0d flits unacked",
                                  label, status[23:16], expected, 6 - acked));
    if (irq[PAL_FL_IRQ_FAILED_BIT])
      env.model.fail(0, $sformatf("%s: IRQ_STATUS.FAILED set", label));

    // Compare with the model once it has replayed the reads
    while (env.cycle < up + fl_model::LAG + 3) env.cycles(1);
    if (env.model.side[0].retrains != expected || env.model.side[0].state != LK_ACTIVE)
      env.model.fail(0, $sformatf("%s: the model gives RETRAINS %0d in state %0d, expected %0d in ACTIVE",
                                  label, env.model.side[0].retrains, env.model.side[0].state,
                                  expected));

    // Bring A back with a re-init when it is not ACTIVE, so that the next
    // trial starts clean
    if (status[2:0] != LK_ACTIVE) begin
      env.progress($sformatf("%s: A in state %0d, re-init of A", label, status[2:0]));
      env.apb[0].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_REINIT_BIT);
      env.wait_both_active();
      env.apb[0].write(PAL_FL_REG_IRQ_STATUS, 3'b111);
      env.cycles(100);
    end
  endtask

  // The link falls without a request, first sampled low at V + offset, for
  // length cycles
  task drop_trial(int offset, int length);
    string label;
    longint base;
    longint sent;
    longint pass;
    longint arrived;
    longint up_before;
    longint up;
    label = $sformatf("%0d-cycle fall first sampled at V + %0d", length, offset);
    six_flits(label, base, sent);
    if (sent < 0) return;
    pass = sent + env.phy.delay + fl_model::PASS_DELAY;
    arrived = -1;

    // Ask for the drop two cycles ahead, because the PHY model drives the
    // new level after the next edge
    wait_until(pass + offset - 2, 10'(base + acked - 1), arrived);
    up_before = env.phy.linkup_cycle;
    env.phy.link_drop(length);
    wait_until(pass + 1, 10'(base + acked - 1), arrived);
    wait_link_up(up_before, 200, up);
    check_after(label, base, pass, arrived, offset, length, up);

    // Send one more flit, so that B acks the go-back
    if (acked < 6) env.drv[0].push(good_frame());
  endtask

  virtual task body();
    run_for(500);
    env.drain();
    env.progress($sformatf("link falls as B's ack of %0d of six flits passes at A", acked));
    foreach (offsets[i]) drop_trial(offsets[i], lengths[i]);
    env.drain();
  endtask
endclass

// With RETRAIN_LIMIT 0, B's control flit acks all six flits as the link
// falls, so nothing is unacked when the retrain starts and the link stays up
class fl_test_retrain_ack_limit0 extends fl_test_retrain_ack;
  // Six flits in a row, and an ACK_BOUND long enough for one control flit
  // to ack them all
  function new(fl_env env, string name);
    super.new(env, name);
    limit = 0;
    ack_bound = 40;
    gap = 0;
    acked = 6;
  endfunction
endclass

// B requests the retrain, and A sees a one-cycle fall as B's ack of three
// flits passes at A
class fl_test_retrain_ack_request extends fl_test_retrain_ack;
  longint lead;

  function new(fl_env env, string name);
    super.new(env, name);
    offsets = '{0, 1, 0, 1};
  endfunction

  // Measure on an idle link the cycles from the call of B's CTRL.RETRAIN
  // write to the edge at which A first samples the link low
  task calibrate();
    longint call;
    longint up_before;
    longint up;
    wait_quiet(0, 3000);
    up_before = env.phy.linkup_cycle;
    call = env.cycle;
    env.apb[1].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_RETRAIN_BIT);
    wait_link_up(up_before, 200, up);
    lead = env.phy.linkdown_cycle - call;
    $display("CTRL.RETRAIN on B: link low from %0d cycles after the call to %0d", lead, up - call);
    if (up == up_before || up - env.phy.linkdown_cycle != 1)
      env.model.fail(1, $sformatf("a retrain of B with a one-cycle training held the link low from %0d to %0d",
                                  env.phy.linkdown_cycle, up));
    env.cycles(200);
  endtask

  task request_trial(int offset);
    string label;
    longint base;
    longint sent;
    longint pass;
    longint arrived;
    longint up_before;
    longint up;
    label = $sformatf("CTRL.RETRAIN on B, fall first sampled at A at V + %0d", offset);
    six_flits(label, base, sent);
    if (sent < 0) return;
    pass = sent + env.phy.delay + fl_model::PASS_DELAY;
    arrived = -1;
    if (pass + offset - lead < env.cycle) begin
      env.model.fail(1, $sformatf("%s: B's write would have to start %0d cycles ago", label,
                                  env.cycle - (pass + offset - lead)));
      return;
    end

    // Start the write in the background, so that the arrival is seen
    wait_until(pass + offset - lead, 10'(base + acked - 1), arrived);
    up_before = env.phy.linkup_cycle;
    fork
      env.apb[1].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_RETRAIN_BIT);
    join_none
    wait_until(pass + 1, 10'(base + acked - 1), arrived);
    wait_link_up(up_before, 200, up);
    check_after(label, base, pass, arrived, offset, 1, up);
    env.drv[0].push(good_frame());
  endtask

  virtual task body();
    run_for(500);
    env.drain();
    env.phy.train_len = 1;
    env.progress("one-cycle training requested by B, on an idle link");
    calibrate();
    env.progress("B requests a retrain that A sees as its ack of three of six flits passes");
    foreach (offsets[i]) request_trial(offsets[i]);
    env.drain();
  endtask
endclass
