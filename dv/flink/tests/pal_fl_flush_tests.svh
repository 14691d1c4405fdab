// Retrains around the flush of a new peer session

// A re-inits under traffic, and B starts a retrain whose entry edge lies
// from one cycle before to three cycles after the edge V at which A's
// first INIT passes at B. The trigger is a fall of the link or a
// CTRL.RETRAIN write of B, and B's RETRAIN_LIMIT is 0, 1 or 255.
class fl_test_retrain_flush_sweep extends fl_test_linkup;
  localparam int ROUNDS = 20;
  localparam int FIRST = -1;
  localparam int LAST = 3;
  localparam int OFFSETS = LAST - FIRST + 1;
  localparam int TRAIN = 24;
  localparam int SETTLE = 16;
  localparam int GAP = 300;

  // Model state of B after one edge
  typedef struct {
    lk_e state;
    int retrains;
    longint unacked;
    longint flushes;
    bit failed;
    longint cnt[3];
    longint lo[3];
    longint hi[3];
  } snap_t;

  int watched[3];
  int limits[3];
  snap_t history[longint];
  bit recording;
  int trials[OFFSETS];
  int reached[OFFSETS];
  int failing[OFFSETS];
  int runs[OFFSETS][2][3];
  int fails[OFFSETS][2][3];

  function new(fl_env env, string name);
    super.new(env, name);
    watched = '{PAL_FL_CNT_TX_LOST, PAL_FL_CNT_RX_LOST, PAL_FL_CNT_RETRAIN};
    limits = '{0, 1, 255};
  endfunction

  // A short training and a replay timer that does not expire while A is
  // in INIT, so that B's failed-replay count stays out of the trials
  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{60, 60};
    env.cfg.replay_timer = 4000;
    env.cfg.retrain_thresh = 255;
    env.cfg.retrain_len = TRAIN;
    env.limit = 1000000;
    env.model.max_errors = 1000;
  endfunction

  function string at_v(int offset);
    if (offset == 0) return "V";
    return $sformatf("V %s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  endfunction

  function snap_t snap();
    snap_t n;
    fl_side m;
    m = env.model.side[1];
    n.state = m.state;
    n.retrains = m.retrains;
    n.unacked = m.unacked();
    n.flushes = m.flushes;
    n.failed = m.irq_status[PAL_FL_IRQ_FAILED_BIT];
    foreach (watched[j]) begin
      n.cnt[j] = m.cnt[watched[j]];
      n.lo[j] = m.slack_lo[watched[j]];
      n.hi[j] = m.slack_hi[watched[j]];
    end
    return n;
  endfunction

  // Keep B's model state by the edge it has replayed up to
  task record();
    while (recording) begin
      env.cycles(1);
      history[env.model.model_time-1] = snap();
    end
  endtask

  function snap_t state_at(longint c);
    if (history.exists(c)) return history[c];
    env.model.fail(1, $sformatf("no model state of B recorded for edge %0d", c));
    return snap();
  endfunction

  // A read returns the value at the start or at the end of its setup
  // cycle, so compare with B's model after both edges
  function bit status_fits(bit [31:0] v, longint done, output string want);
    snap_t n[2];
    bit ok;
    n[0] = state_at(done - 2);
    n[1] = state_at(done - 1);
    ok = 0;
    foreach (n[i]) if (v[2:0] == n[i].state && v[23:16] == n[i].retrains) ok = 1;
    want = $sformatf("STATE %0d RETRAINS %0d", n[1].state, n[1].retrains);
    if (n[0].state != n[1].state || n[0].retrains != n[1].retrains)
      want = $sformatf("%s or STATE %0d RETRAINS %0d", want, n[0].state, n[0].retrains);
    return ok;
  endfunction

  function bit failed_fits(bit [31:0] v, longint done, output string want);
    snap_t n[2];
    n[0] = state_at(done - 2);
    n[1] = state_at(done - 1);
    want = $sformatf("%0d", n[1].failed);
    if (n[0].failed != n[1].failed) want = "either";
    return v[PAL_FL_IRQ_FAILED_BIT] == n[0].failed || v[PAL_FL_IRQ_FAILED_BIT] == n[1].failed;
  endfunction

  // Growth of watched counter j since the base, against the model's growth
  // and the slack it adds over the same span
  function bit count_fits(int j, longint grown, longint done, snap_t base, output string want);
    snap_t n[2];
    bit ok;
    n[0] = state_at(done - 2);
    n[1] = state_at(done - 1);
    ok = 0;
    foreach (n[i])
    if (grown >= n[i].cnt[j] - base.cnt[j] - (n[i].lo[j] - base.lo[j]) &&
        grown <= n[i].cnt[j] - base.cnt[j] + (n[i].hi[j] - base.hi[j]))
      ok = 1;
    want = $sformatf("%0d", n[1].cnt[j] - base.cnt[j]);
    if (n[1].lo[j] != base.lo[j] || n[1].hi[j] != base.hi[j])
      want = $sformatf("%s (-%0d/+%0d)", want, n[1].lo[j] - base.lo[j], n[1].hi[j] - base.hi[j]);
    return ok;
  endfunction

  task trial(int offset, bit by_write, int limit_index, int length);
    string label;
    string trigger;
    string found;
    string want;
    string outcome;
    int limit;
    int errors;
    int o;
    bit [9:0] tag_a;
    bit [31:0] base_dut[3];
    bit [31:0] value[5];
    longint done[5];
    snap_t base;
    snap_t early;
    snap_t ahead;
    snap_t sampled;
    longint last;
    longint pass;
    longint entry;
    longint hit;
    longint up_before;
    longint up;
    bit fell;
    bit flush;
    bit enters;
    lk_e want_state;
    int want_retrains;
    int want_count;
    bit want_failed;

    limit = limits[limit_index];
    o = offset - FIRST;
    trigger = by_write ? "CTRL.RETRAIN of B" : $sformatf("%0d-cycle link fall", length);
    errors = env.model.errors;
    found = "";

    // Set B's limit and clear its interrupt status
    env.apb[1].write(PAL_FL_REG_RETRAIN_LIMIT, limit);
    env.apb[1].write(PAL_FL_REG_IRQ_STATUS, 3'b111);
    foreach (watched[j]) env.apb[1].read(PAL_FL_REG_COUNTERS + 12'(4 * watched[j]), base_dut[j]);
    env.cycles(fl_model::LAG + 4);
    base = snap();
    history.delete();
    recording = 1;
    fork
      record();
    join_none

    // Re-init A and wait for its first INIT at B's port
    tag_a = env.model.side[0].tag + 10'd1;
    env.apb[0].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_REINIT_BIT);
    wait_init(1, tag_a, 400, last);
    pass = last + fl_model::PASS_DELAY;
    entry = pass + offset;
    label = $sformatf("%s at %s, RETRAIN_LIMIT %0d", trigger, at_v(offset), limit);
    trials[o]++;
    runs[o][by_write][limit_index]++;
    if (last < 0) begin
      env.model.fail(1, $sformatf("%s: A's INIT with tag %0d never reached B", label, tag_a));
      found = "no INIT";
    end else begin
      // Drop the link two cycles ahead, because the PHY drives the new level
      // after the next edge. The write's access phase ends three cycles
      // after it starts.
      up_before = env.phy.linkup_cycle;
      if (by_write) begin
        env.cycles(entry - 3 - env.cycle);
        fork
          env.apb[1].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_RETRAIN_BIT);
        join_none
      end else begin
        env.cycles(entry - 2 - env.cycle);
        env.phy.link_drop(length);
      end
      env.cycles(entry + 1 - env.cycle);
      hit = by_write ? env.apb[1].done_cycle : env.phy.linkdown_cycle;

      // Wait for link-up when the link went down, then read B
      env.cycles(entry + SETTLE - env.cycle);
      fell = env.phy.linkdown_cycle >= entry;
      up = up_before;
      if (fell) wait_link_up(up_before, 4 * TRAIN + 200, up);
      if (fell && up == up_before)
        env.model.fail(1, $sformatf("%s: the link fell at %0d and did not come back", label,
                                    env.phy.linkdown_cycle));
      if (fell && env.cycle < up + 4) env.cycles(up + 4 - env.cycle);
      env.apb[1].read(PAL_FL_REG_STATUS, value[0]);
      done[0] = env.apb[1].done_cycle;
      env.apb[1].read(PAL_FL_REG_IRQ_STATUS, value[1]);
      done[1] = env.apb[1].done_cycle;
      foreach (watched[j]) begin
        env.apb[1].read(PAL_FL_REG_COUNTERS + 12'(4 * watched[j]), value[2+j]);
        done[2+j] = env.apb[1].done_cycle;
      end
      while (env.model.model_time <= done[4]) env.cycles(1);

      // Expect the outcome from B's model state before the entry edge. A
      // fall at V wins over the INIT, and the flush decided at V wins over
      // a request in its cycle.
      early = state_at(pass - 1);
      ahead = state_at(entry - 1);
      sampled = state_at(done[4] - 1);
      if (hit == entry && early.unacked > 0) reached[o]++;
      else
        env.model.fail(1, $sformatf("%s: entry edge %0d with %0d flits of B unacked before V, expected %0d with some, so the case was not reached",
                                    label, hit, early.unacked, entry));
      flush = by_write ? offset >= 0 : offset >= 1;
      enters = !(by_write && offset == 0);
      want_failed = enters && offset <= 0 && ahead.unacked > 0 && ahead.retrains + 1 > limit;
      want_state = !enters ? LK_ACTIVE : want_failed ? LK_FAILED : fell ? LK_ACTIVE : LK_RETRAIN;
      want_retrains = !enters || offset >= 1 || ahead.unacked == 0 ? 0 :
          want_failed ? ahead.retrains : ahead.retrains + 1;
      want_count = enters && !want_failed;
      if (sampled.state != want_state || sampled.retrains != want_retrains ||
          sampled.failed != want_failed || sampled.cnt[2] - base.cnt[2] != want_count ||
          sampled.flushes - early.flushes != (flush ? 1 : 0))
        env.model.fail(1, $sformatf(
                       "%s: the model gives STATE %0d RETRAINS %0d FAILED %0d RETRAIN +%0d and %0d flushes, the specification STATE %0d RETRAINS %0d FAILED %0d RETRAIN +%0d and %0d flushes (%0d unacked, RETRAINS %0d before the entry)",
                       label, sampled.state, sampled.retrains, sampled.failed, sampled.cnt[2] - base.cnt[2],
                       sampled.flushes - early.flushes, want_state, want_retrains, want_failed,
                       want_count, flush ? 1 : 0, ahead.unacked, ahead.retrains), "model");

      // Check B's registers against the model
      if (!status_fits(value[0], done[0], want)) begin
        env.model.fail(1, $sformatf("%s: STATUS.STATE %0d RETRAINS %0d, the model expects %s", label,
                                    value[0][2:0], value[0][23:16], want));
        found = {found, " STATUS"};
      end
      if (!failed_fits(value[1], done[1], want)) begin
        env.model.fail(1, $sformatf("%s: IRQ_STATUS.FAILED %0d, the model expects %s", label,
                                    value[1][PAL_FL_IRQ_FAILED_BIT], want));
        found = {found, " FAILED"};
      end
      foreach (watched[j])
      if (!count_fits(j, value[2+j] - base_dut[j], done[2+j], base, want)) begin
        env.model.fail(1, $sformatf("%s: %s grew by %0d, the model expects %s", label,
                                    env.sb.counter_names[watched[j]], value[2+j] - base_dut[j], want));
        found = {found, " ", env.sb.counter_names[watched[j]]};
      end
      outcome = $sformatf("STATE %0d RETRAINS %0d FAILED %0d, TX_LOST +%0d RX_LOST +%0d RETRAIN +%0d",
                          value[0][2:0], value[0][23:16], value[1][PAL_FL_IRQ_FAILED_BIT],
                          value[2] - base_dut[0], value[3] - base_dut[1], value[4] - base_dut[2]);
      $display("%s: INIT %0d passes at %0d, entry at %0d, %s%s, %s", label, tag_a, pass, hit,
               fell ? $sformatf("link low %0d to %0d, ", env.phy.linkdown_cycle, up) : "",
               outcome, found == "" && env.model.errors == errors ? "as the model" : "MISMATCH");

      // Re-init B out of FAILED, and where B and the model part, so that
      // the next trial starts from one state
      if (value[0][2:0] == LK_FAILED || env.model.side[1].state == LK_FAILED ||
          value[0][2:0] != sampled.state) begin
        env.apb[1].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_REINIT_BIT);
        env.apb[1].write(PAL_FL_REG_IRQ_STATUS, 3'b111);
      end
    end
    env.wait_both_active();
    recording = 0;
    env.cycles(GAP);
    if (env.model.errors != errors) begin
      failing[o]++;
      fails[o][by_write][limit_index]++;
      $display("%s: FAILED%s", label, found);
    end
  endtask

  virtual task body();
    int order[$];
    run_for(600);
    env.progress($sformatf("%0d rounds of retrains from %s to %s around A's INIT at B", ROUNDS,
                           at_v(FIRST), at_v(LAST)));

    // Run every offset, trigger and limit once a round, in a random order
    for (int r = 0; r < ROUNDS; r++) begin
      order.delete();
      for (int i = 0; i < OFFSETS * 6; i++) order.push_back(i);
      for (int i = order.size() - 1; i > 0; i--) begin
        int k;
        int swap;
        k = $urandom_range(i);
        swap = order[i];
        order[i] = order[k];
        order[k] = swap;
      end
      foreach (order[i])
      trial(FIRST + order[i] / 6, order[i] % 2, (order[i] / 2) % 3, $urandom_range(30, 1));
    end

    // Report per offset, then fail an offset that no trial reached
    for (int o = 0; o < OFFSETS; o++) begin
      string line;
      line = "";
      for (int w = 0; w < 2; w++)
      for (int l = 0; l < 3; l++)
      if (fails[o][w][l] > 0)
        line = $sformatf("%s, %s limit %0d: %0d of %0d", line, w ? "write" : "fall", limits[l],
                         fails[o][w][l], runs[o][w][l]);
      $display("entry at %s: %0d trials, %0d reached exactly, %0d failed%s", at_v(FIRST + o),
               trials[o], reached[o], failing[o], line);
      if (reached[o] == 0)
        env.model.fail(1, $sformatf("no trial reached an entry at %s", at_v(FIRST + o)));
    end
    env.drain();
  endtask
endclass
