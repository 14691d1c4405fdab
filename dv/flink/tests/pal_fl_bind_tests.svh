// Retrains at the flit boundary that binds a data flit

// A idle with everything acked hands over one data flit, and the link
// falls at one edge of a sweep from before its first upper beat to after
// its first PHY beat. Edges are named from B, the boundary that binds the
// flit, two edges before its first PHY beat.
class fl_test_retrain_at_bind extends fl_test_linkup;
  localparam int DELAY = 10;
  localparam int LOW = 40;
  localparam int READ_AT = 10;
  localparam int FIRST = -1;
  localparam int LEAD = 6;
  localparam int WATCH = 120;
  localparam int SETTLE = 100;

  int limits[2];
  int latency;
  int trials;
  int bound_unsent[2];
  int unbound[2];
  int req_high;
  string failed[$];

  function new(fl_env env, string name);
    super.new(env, name);
    limits = '{255, 0};
  endfunction

  // B sends no data, and REFRESH is longer than the test but below
  // REPLAY_TIMER, so A binds no flit of its own between the trials
  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{0, 0};
    env.cfg.refresh = 50000;
    env.cfg.replay_timer = 60000;
    env.cfg.retrain_thresh = 255;
    env.cfg.retrain_limit = 255;
    env.phy.set_delay(DELAY);
  endfunction

  function string edge_name(int offset);
    int d;
    d = offset - (latency - 2);
    if (d == 0) return "B";
    return $sformatf("B %s %0d", d < 0 ? "-" : "+", d < 0 ? -d : d);
  endfunction

  // Count the cycles in which A's phy_retrain_req is high
  task watch_request();
    forever begin
      env.cycles(1);
      if (env.vif[0].retrain_req === 1'b1) req_high++;
    end
  endtask

  // Start of the first data flit seq at A's port from cycle c up to cycle
  // last, or -1
  function longint data_start(int seq, longint c, longint last);
    for (int i = first_from(0, c); i < env.phy.sent[0].size(); i++)
    if (env.phy.sent[0][i].start <= last && env.phy.sent[0][i].hdr.ftype == PAL_FL_TYPE_DATA &&
        env.phy.sent[0][i].hdr.seq == 10'(seq))
      return env.phy.sent[0][i].start;
    return -1;
  endfunction

  // Measure from first upper beat to first PHY beat on an idle link,
  // three times at different phases
  task calibrate();
    int seen[$];
    for (int i = 0; i < 3; i++) begin
      int seq;
      int taken;
      longint last;
      longint u;
      longint start;
      wait_quiet(0, 3000);
      env.cycles(17 * i);
      seq = seq_ahead(0, 0);
      taken = env.txm[0].first_cycles.size();
      env.drv[0].push(good_frame());
      wait_data(0, 0, seq, 100, last);
      if (last < 0 || env.txm[0].first_cycles.size() != taken + 1) begin
        env.model.fail(0, $sformatf("calibration: A did not send flit %0d", seq));
        seen.push_back(-1);
        continue;
      end
      u = env.txm[0].first_cycles[taken];
      start = env.phy.tx_hdr_start[0];
      if (first_from(0, u - 8) != env.phy.sent[0].size() - 1)
        env.model.fail(0, $sformatf("calibration: A sent another flit near flit %0d", seq));
      seen.push_back(int'(start - u));
      $display("calibration: flit %0d, first upper beat at %0d, first PHY beat at %0d, %0d cycles",
               seq, u, start, start - u);
    end
    latency = seen[0];
    foreach (seen[i])
    if (seen[i] != latency)
      env.model.fail(0, $sformatf("calibration: the first PHY beat followed the first upper beat by %0d and %0d cycles",
                                  latency, seen[i]));
    if (latency < 6 || latency > 10)
      env.model.fail(0, $sformatf("calibration: first PHY beat %0d cycles after the first upper beat, expected 6 to 10 from the four upper beats, the boundary and the specification's bound",
                                  latency));
    wait_quiet(0, 3000);
  endtask

  // One trial: the flit's first upper beat at u, the link first sampled
  // low at u + offset for LOW cycles
  task trial(int offset, int limit);
    string label;
    int errors;
    int seq;
    int firsts;
    int req_base;
    bit [31:0] status;
    bit [31:0] tx_seq;
    bit [31:0] irq;
    bit [31:0] b_status;
    longint count_base;
    longint replayed_base;
    longint count;
    longint replayed;
    longint model_count;
    longint deliveries;
    longint naks;
    longint u;
    longint fall;
    longint up_before;
    longint up;
    longint left;
    longint reads_done;
    bit bound;
    bit want_bound;
    bit want_failed;
    lk_e want_state;
    int want_retrains;
    int want_count;
    fl_side m;

    label = $sformatf("fall at %s, RETRAIN_LIMIT %0d", edge_name(offset), limit);
    errors = env.model.errors;
    trials++;

    // Set A's limit and check that it is idle with everything acked
    wait_quiet(0, 3000);
    env.apb[0].write(PAL_FL_REG_RETRAIN_LIMIT, limit);
    for (int s = 0; s < 2; s++) env.apb[s].write(PAL_FL_REG_IRQ_STATUS, 3'b111);
    env.apb[0].read(PAL_FL_REG_STATUS, status);
    env.apb[0].read(PAL_FL_REG_TX_SEQ, tx_seq);
    if (status[2:0] != LK_ACTIVE || status[23:16] != 0 || tx_seq[9:0] != tx_seq[25:16]) begin
      env.model.fail(0, $sformatf("%s: A is not idle at the start: STATE %0d, RETRAINS %0d, TX_SEQ %08h, so the case was not reached",
                                  label, status[2:0], status[23:16], tx_seq));
      restart(label, errors);
      return;
    end
    seq = tx_seq[25:16];
    read_counter(0, PAL_FL_CNT_RETRAIN, count_base);
    read_counter(0, PAL_FL_CNT_REPLAYED, replayed_base);
    model_count = env.model.side[0].cnt[PAL_FL_CNT_RETRAIN];
    deliveries = env.rxm[1].deliveries;
    naks = env.phy.nak_flits[1];
    req_base = req_high;
    firsts = env.txm[0].first_cycles.size();

    // Offer the flit and drop the link, each two edges ahead, because the
    // driver and the PHY model drive the new level after the next edge
    u = env.cycle + LEAD;
    fall = u + offset;
    up_before = env.phy.linkup_cycle;
    while (env.cycle < (fall > u ? fall : u)) begin
      if (env.cycle == fall - 2) env.phy.link_drop(LOW);
      if (env.cycle == u - 2) env.drv[0].push(good_frame());
      env.cycles(1);
    end

    // Read A 10 cycles after the fall
    while (env.cycle < fall + READ_AT) env.cycles(1);
    env.apb[0].read(PAL_FL_REG_TX_SEQ, tx_seq);
    env.apb[0].read(PAL_FL_REG_STATUS, status);
    env.apb[0].read(PAL_FL_REG_IRQ_STATUS, irq);
    read_counter(0, PAL_FL_CNT_RETRAIN, count);
    reads_done = env.cycle;
    left = data_start(seq, u, fall + LOW);
    bound = tx_seq[25:16] != tx_seq[9:0];
    $display("%s: first upper beat at %0d, link low from %0d, flit %0d %s, TX_SEQ %08h, STATE %0d, RETRAINS %0d, IRQ_STATUS %03b, RETRAIN +%0d",
             label, u, env.phy.linkdown_cycle, seq,
             left >= 0 ? $sformatf("first PHY beat at %0d", left) : "not on the wire", tx_seq,
             status[2:0], status[23:16], irq[2:0], count - count_base);

    // Check that the trial reached its edge
    if (env.phy.linkdown_cycle != fall)
      env.model.fail(0, $sformatf("%s: link first sampled low at %0d, expected %0d, so the edge was not reached",
                                  label, env.phy.linkdown_cycle, fall));
    if (offset >= 0 && (env.txm[0].first_cycles.size() != firsts + 1 || env.txm[0].first_cycle != u))
      env.model.fail(0, $sformatf("%s: the first upper beat was not taken at %0d, so the edge was not reached",
                                  label, u));
    if (offset < 0 && env.txm[0].first_cycles.size() != firsts)
      env.model.fail(0, $sformatf("%s: a first upper beat was taken at %0d in RETRAIN", label,
                                  env.txm[0].first_cycle));
    if (left != (offset >= latency ? u + latency : -1))
      env.model.fail(0, $sformatf("%s: the flit's first PHY beat at %0d, expected %s", label, left,
                                  offset >= latency ? $sformatf("%0d", u + latency) : "none before link-up"));

    // Expect the flit bound when its boundary at B was in ACTIVE
    want_bound = offset >= latency - 2;
    if (tx_seq[9:0] != 10'(seq) || (tx_seq[25:16] != 10'(seq) && tx_seq[25:16] != 10'(seq + 1)))
      env.model.fail(0, $sformatf("%s: TX_SEQ %08h, expected OLDEST %0d and NEXT %0d or %0d", label,
                                  tx_seq, seq, seq, seq + 1), "retrain");
    else if (bound != want_bound)
      env.model.fail(0, $sformatf("%s: TX_SEQ %08h shows the flit %s, but its boundary at B was %s the fall",
                                  label, tx_seq, bound ? "bound" : "not bound",
                                  want_bound ? "at or before" : "after"), "retrain");
    if (bound && left < 0 && offset == latency - 2) bound_unsent[limit == 0]++;
    if (!bound) unbound[limit == 0]++;

    // Expect the retrain from TX_SEQ, because no flit is chosen in RETRAIN
    want_failed = bound && limit == 0;
    want_state = want_failed ? LK_FAILED : LK_RETRAIN;
    want_retrains = bound && !want_failed ? 1 : 0;
    want_count = want_failed ? 0 : 1;
    if (status[2:0] != want_state)
      env.model.fail(0, $sformatf("%s: STATUS.STATE %0d with TX_SEQ %08h, expected %0d", label,
                                  status[2:0], tx_seq, want_state), "retrain");
    if (!want_failed && status[23:16] != want_retrains)
      env.model.fail(0, $sformatf("%s: STATUS.RETRAINS %0d with TX_SEQ %08h, expected %0d", label,
                                  status[23:16], tx_seq, want_retrains), "retrain");
    if (irq[PAL_FL_IRQ_FAILED_BIT] != want_failed)
      env.model.fail(0, $sformatf("%s: IRQ_STATUS.FAILED %0d with TX_SEQ %08h, expected %0d", label,
                                  irq[PAL_FL_IRQ_FAILED_BIT], tx_seq, want_failed), "retrain");
    if (count - count_base != want_count)
      env.model.fail(0, $sformatf("%s: the RETRAIN counter grew by %0d with TX_SEQ %08h, expected %0d",
                                  label, count - count_base, tx_seq, want_count), "retrain");
    if (req_high != req_base)
      env.model.fail(0, $sformatf("%s: phy_retrain_req high in %0d cycles", label, req_high - req_base),
                     "retrain");

    // Compare the model once it has replayed the reads
    while (env.model.model_time <= reads_done) env.cycles(1);
    m = env.model.side[0];
    if (m.state != want_state || (!want_failed && m.retrains != want_retrains) ||
        m.irq_status[PAL_FL_IRQ_FAILED_BIT] != want_failed ||
        m.cnt[PAL_FL_CNT_RETRAIN] - model_count != want_count)
      env.model.fail(0, $sformatf("%s: the model gives STATE %0d RETRAINS %0d FAILED %0d RETRAIN +%0d, expected %0d, %0d, %0d, +%0d",
                                  label, m.state, m.retrains, m.irq_status[PAL_FL_IRQ_FAILED_BIT],
                                  m.cnt[PAL_FL_CNT_RETRAIN] - model_count, want_state,
                                  want_retrains, want_failed, want_count), "model");

    // Restart both blocks where A and the model part, before link-up
    if (status[2:0] != m.state) begin
      restart(label, errors);
      return;
    end

    // Leave FAILED with CTRL.REINIT once the link is up
    wait_link_up(up_before, 200, up);
    if (up == up_before) begin
      env.model.fail(0, $sformatf("%s: the link did not come back", label));
      restart(label, errors);
      return;
    end
    if (status[2:0] == LK_FAILED) begin
      env.cycles(20);
      env.apb[0].read(PAL_FL_REG_STATUS, status);
      if (status[2:0] != LK_FAILED)
        env.model.fail(0, $sformatf("%s: STATUS.STATE %0d after link-up, expected FAILED (4) until the re-init",
                                    label, status[2:0]));
      if (first_from(0, fall + 1) != env.phy.sent[0].size())
        env.model.fail(0, $sformatf("%s: A sent a flit in FAILED", label));
      env.progress($sformatf("%s: A in FAILED, re-init of A", label));
      env.apb[0].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_REINIT_BIT);
      env.wait_both_active();
      for (int s = 0; s < 2; s++) env.apb[s].write(PAL_FL_REG_IRQ_STATUS, 3'b111);
      finish(label, errors);
      return;
    end

    // Check that the flit reaches B once, in order, after link-up
    begin
      int arrivals;
      int data_flits;
      arrivals = 0;
      for (int n = 0; n < WATCH; n++) begin
        env.cycles(1);
        if (env.phy.rx_hdr_cycle[1] == env.cycle && env.phy.rx_hdr[1].ftype == PAL_FL_TYPE_DATA) begin
          if (env.phy.rx_hdr[1].seq == 10'(seq)) arrivals++;
          else
            env.model.fail(1, $sformatf("%s: B received data flit %0d, expected only %0d", label,
                                        env.phy.rx_hdr[1].seq, seq));
        end
      end
      wait_quiet(0, 3000);
      data_flits = 0;
      for (int i = first_from(0, fall + 1); i < env.phy.sent[0].size(); i++)
      if (env.phy.sent[0][i].hdr.ftype == PAL_FL_TYPE_DATA) data_flits++;
      env.apb[0].read(PAL_FL_REG_STATUS, status);
      env.apb[0].read(PAL_FL_REG_TX_SEQ, tx_seq);
      env.apb[1].read(PAL_FL_REG_STATUS, b_status);
      read_counter(0, PAL_FL_CNT_REPLAYED, replayed);
      $display("%s: link-up at %0d, flit %0d reached B %0d times, A sent %0d data flits after the fall, STATE %0d RETRAINS %0d, TX_SEQ %08h, REPLAYED +%0d",
               label, up, seq, arrivals, data_flits, status[2:0], status[23:16], tx_seq,
               replayed - replayed_base);
      if (arrivals != 1 || env.rxm[1].deliveries != deliveries + 1)
        env.model.fail(1, $sformatf("%s: flit %0d reached B %0d times and B delivered %0d flits, expected one each",
                                    label, seq, arrivals, env.rxm[1].deliveries - deliveries));
      if (data_flits != 1)
        env.model.fail(0, $sformatf("%s: A sent %0d data flits after the fall, expected one", label,
                                    data_flits));
      if (env.phy.nak_flits[1] != naks)
        env.model.fail(1, $sformatf("%s: B sent %0d flits with a NAK", label, env.phy.nak_flits[1] - naks));
      if (status[2:0] != LK_ACTIVE || status[23:16] != 0 || tx_seq[9:0] != 10'(seq + 1) ||
          tx_seq[25:16] != 10'(seq + 1) || b_status[2:0] != LK_ACTIVE)
        env.model.fail(0, $sformatf("%s: after the ack A has STATE %0d RETRAINS %0d TX_SEQ %08h and B STATE %0d, expected both ACTIVE, RETRAINS 0 and OLDEST and NEXT %0d",
                                    label, status[2:0], status[23:16], tx_seq, b_status[2:0], seq + 1));
      if (replayed - replayed_base != (left >= 0 ? 1 : 0))
        env.model.fail(0, $sformatf("%s: REPLAYED grew by %0d, expected %0d", label,
                                    replayed - replayed_base, left >= 0 ? 1 : 0));
    end
    finish(label, errors);
  endtask

  // Note a trial's verdict
  task finish(string label, int errors);
    env.cycles(SETTLE);
    if (env.model.errors == errors) return;
    failed.push_back($sformatf("%s (%0d errors)", label, env.model.errors - errors));
    env.progress($sformatf("%s: FAILED", label));
  endtask

  // Restart both blocks, so that the next trial starts in step with the model
  task restart(string label, int errors);
    env.progress($sformatf("%s: A and the model part, restarting both blocks", label));
    bring_up();
    finish(label, errors);
  endtask

  virtual task body();
    int order[$];
    fork
      watch_request();
    join_none
    env.cycles(SETTLE);
    env.progress("first upper beat to first PHY beat on an idle link");
    calibrate();
    if (latency < 6 || latency > 10) return;

    // Run each edge at both limits once, in a random order
    for (int k = FIRST; k <= latency + 2; k++)
    for (int l = 0; l < 2; l++) order.push_back(2 * (k - FIRST) + l);
    order.shuffle();
    env.progress($sformatf("%0d trials from the edge before the first upper beat to %s", order.size(),
                           edge_name(latency + 2)));
    foreach (order[i]) trial(FIRST + order[i] / 2, limits[order[i] % 2]);

    // Report, then fail a sweep that missed either case
    env.progress($sformatf("%0d trials, %0d failed", trials, failed.size()));
    foreach (failed[i]) $display("failed trial: %s", failed[i]);
    for (int l = 0; l < 2; l++) begin
      $display("RETRAIN_LIMIT %0d: %0d trials at B with the flit bound and unsent, %0d with no flit bound",
               limits[l], bound_unsent[l], unbound[l]);
      if (bound_unsent[l] == 0)
        env.model.fail(0, $sformatf("RETRAIN_LIMIT %0d: no trial at B found the flit bound with none of its beats sent, so the case was not reached",
                                    limits[l]));
      if (unbound[l] == 0)
        env.model.fail(0, $sformatf("RETRAIN_LIMIT %0d: no trial found no flit bound, so the case was not reached",
                                    limits[l]));
    end
    env.drain();
  endtask
endclass
