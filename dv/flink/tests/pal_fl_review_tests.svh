// Plan review findings, resets of one block, and the random mix

// A long TVALID pause in mid-flit with a short replay timer
class fl_test_pause extends fl_test;
  int window;

  function new(fl_env env, string name);
    super.new(env, name);
    window = name == "pause_w1" ? 1 : 128;
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{0, 20};
    env.cfg.window = window;
    env.cfg.replay_timer = 400;
    env.cfg.nak_retry = 200;
  endfunction

  virtual task body();
    fl_flit_txn t;
    run_for(200);
    if (window == 1) env.cov.hit(CP_WINDOW_ONE);
    for (int k = 0; k < 10; k++) env.drv[0].push(good_frame());
    t = good_frame();
    t.gap_beat = 2;
    t.gap_mid = 3000;
    env.drv[0].push(t);
    for (int k = 0; k < 10; k++) env.drv[0].push(good_frame());
    env.progress("pausing 3000 cycles after beat 1 of flit 10");
    env.cov.hit(CP_TVALID_PAUSE);
    while (!env.drv[0].idle()) env.cycles(10);
    env.drain();
  endtask
endclass

// The peer is reset with four INITs in flight; exact lost and delivered counts
class fl_test_peer_reset_inits extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{60, 60};
  endfunction

  virtual task body();
    fl_pick hole;
    longint delivered_b;
    longint inits;
    longint flushes;
    bit [31:0] lost_tx;
    bit [31:0] lost_rx;
    run_for(1500);
    env.progress("one flit from B lost, so A holds the flits behind it");
    hole = new(MATCH_DATA, 0, 1, ERR_DROP);
    env.phy.add_pick(1, hole);
    wait_picked(hole, 1000);
    env.cycles(60);
    env.drv[1].enabled = 0;
    delivered_b = env.rxm[1].deliveries;
    inits = env.phy.init_flits[1];
    flushes = env.model.side[0].flushes;
    env.progress("resetting B with traffic in flight");
    env.reset_side(1, 40);
    env.wait_both_active(4000);
    env.cycles(fl_model::LAG + 8);
    inits = env.phy.init_flits[1] - inits;
    $display("B sent %0d INIT or INIT_ACK flits before the session resumed", inits);
    if (inits < 4) env.model.fail(1, "fewer than four INITs in flight");
    if (env.model.side[0].flushes - flushes != 1)
      env.model.fail(0, $sformatf("A flushed %0d times", env.model.side[0].flushes - flushes));
    env.apb[0].read(PAL_FL_REG_COUNTERS + 4 * PAL_FL_CNT_TX_LOST, lost_tx);
    env.apb[0].read(PAL_FL_REG_COUNTERS + 4 * PAL_FL_CNT_RX_LOST, lost_rx);
    if (lost_tx != env.model.side[0].cnt[PAL_FL_CNT_TX_LOST] || env.model.side[0].slack_lo[PAL_FL_CNT_TX_LOST] != 0)
      env.model.fail(0, $sformatf(
                     "TX_LOST %0d, the model expects exactly %0d",
                     lost_tx,
                     env.model.side[0].cnt[PAL_FL_CNT_TX_LOST]
                     ));
    if (lost_rx != env.model.side[0].cnt[PAL_FL_CNT_RX_LOST] || lost_rx == 0)
      env.model.fail(0, $sformatf(
                     "RX_LOST %0d, the model expects exactly %0d, at least one",
                     lost_rx,
                     env.model.side[0].cnt[PAL_FL_CNT_RX_LOST]
                     ));
    // Every flit A took before its flush reached B's upper layer or was
    // counted lost at A
    $display(
        "A took %0d flits before its flush, B delivered %0d of them, A lost %0d on transmit and %0d on receive",
        env.model.side[0].acc_at_flush, delivered_b, lost_tx, lost_rx);
    if (delivered_b > env.model.side[0].acc_at_flush ||
        delivered_b + lost_tx < env.model.side[0].acc_at_flush)
      env.model.fail(0, "flits taken before the flush neither delivered nor counted lost");
    run_for(1500);
    env.drain();
  endtask
endclass

// Reset of a block in mid-flit, then a short and a long frame, each
// followed by flits that must be delivered exactly
class fl_test_reset_mid_flit extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{0, 30};
  endfunction

  task five_good();
    for (int k = 0; k < 5; k++) env.drv[0].push(good_frame());
    while (!env.drv[0].idle()) env.cycles(4);
  endtask

  virtual task body();
    fl_flit_txn t;
    int n;
    run_for(200);
    five_good();
    env.drv[0].resume_after_reset = 1;
    t = good_frame();
    t.gap_beat = 2;
    t.gap_mid = 600;
    env.drv[0].push(t);
    n = 0;
    while (!(env.drv[0].cur == t && env.drv[0].beat == 2) && n < 1000) begin
      env.cycles(1);
      n++;
    end
    env.progress("resetting A after beats 0 and 1 of a flit");
    env.reset_side(0, 60);
    env.wait_both_active(4000);
    while (!env.drv[0].idle()) env.cycles(4);
    env.drv[0].resume_after_reset = 0;
    five_good();
    env.progress("a short frame");
    env.drv[0].push(bad_frame(FRAME_EARLY, 2));
    five_good();
    env.progress("a long frame");
    env.drv[0].push(bad_frame(FRAME_LATE, 6));
    five_good();
    env.cycles(300);
    expect_count(0, PAL_FL_CNT_FRAMING, 3, 3, "rest of the cut flit, a short and a long frame");
    env.drain();
  endtask
endclass

// A burst of errors that ends in a retrain, after which the link resumes
class fl_test_retrain_resume extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{60, 30};
    env.cfg.replay_timer = 400;
    env.cfg.nak_retry = 200;
    env.cfg.retrain_thresh = 2;
    env.cfg.retrain_len = 150;
  endfunction

  virtual task body();
    fl_pick burst;
    int retrains_before;
    bit [31:0] v;
    run_for(1000);
    env.progress("every flit from A uncorrectable until a retrain starts");
    burst = new(MATCH_ANY, 0, 1000000, ERR_UNCORR);
    retrains_before = env.phy.retrains;
    env.phy.add_pick(0, burst);
    while (env.phy.retrains == retrains_before) env.cycles(1);
    burst.count = burst.acted;
    env.wait_both_active(4000);
    run_for(3000);
    env.drain();
    expect_count(0, PAL_FL_CNT_RETRAIN, 1, 1, "one retrain after the burst");
    expect_count(1, PAL_FL_CNT_RETRAIN, 1, 1, "one retrain after the burst");
    env.apb[0].read(PAL_FL_REG_STATUS, v);
    if (v[15:8] != 0 || v[23:16] != 0)
      env.model.fail(0, $sformatf("STATUS %08h: failed replays or retrains left after recovery", v
                     ));
  endtask
endclass

// Every flit from A uncorrectable: A ends in FAILED, and a re-init recovers
class fl_test_one_way_failed extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{60, 0};
    env.cfg.replay_timer = 400;
    env.cfg.nak_retry = 200;
    env.cfg.retrain_thresh = 1;
    env.cfg.retrain_limit = 2;
    env.cfg.retrain_len = 100;
  endfunction

  virtual task body();
    fl_pick dead;
    run_for(800);
    env.progress("every flit from A uncorrectable");
    dead = new(MATCH_ANY, 0, 1000000, ERR_UNCORR);
    env.phy.add_pick(0, dead);
    env.wait_state(0, LK_FAILED, 30000);
    env.cycles(fl_model::LAG + 8);
    expect_count(0, PAL_FL_CNT_RETRAIN, 2, 2, "RETRAIN_LIMIT retrains, then FAILED");
    if (env.model.side[0].state != LK_FAILED) env.model.fail(0, "the model is not in FAILED");
    if (env.vif[0].irq !== 1'b1) env.model.fail(0, "irq low in FAILED");
    env.sb.check_counters(0);
    env.sb.check_state(0);
    env.sb.check_state(1);
    dead.count = dead.acted;
    env.progress("software re-init of A");
    env.apb[0].write(PAL_FL_REG_CTRL, 32'h1);
    env.wait_both_active(4000);
    env.cfg.load_pct = '{60, 60};
    run_for(2000);
    env.drain();
    env.progress("a retrain longer than RETRAIN_TIMEOUT");
    for (int s = 0; s < 2; s++) env.apb[s].write(PAL_FL_REG_RETRAIN_TIMEOUT, 3000);
    env.phy.train_len = 3500;
    env.apb[0].write(PAL_FL_REG_CTRL, 32'h2);
    env.wait_state(0, LK_FAILED, 6000);
    env.wait_state(1, LK_FAILED, 200);
    env.cycles(600);
    for (int s = 0; s < 2; s++) env.apb[s].write(PAL_FL_REG_CTRL, 32'h1);
    env.wait_both_active(4000);
    run_for(2000);
    env.drain();
  endtask
endclass

// One block reset alone in mid-traffic, with an APB write, a transmit beat
// and a received flit start in the first cycle after the reset
class fl_test_reset_one extends fl_test;
  int target;

  function new(fl_env env, string name);
    super.new(env, name);
    target = name == "reset_b" ? 1 : 0;
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{70, 70};
  endfunction

  virtual task body();
    longint e1;
    run_for(2000);
    env.progress($sformatf("resetting %s alone", env.model.names[target]));
    env.reset_side(target, $urandom_range(200, 20), 1, PAL_FL_REG_WINDOW, 77);
    e1 = env.cycle + 1;
    env.cycles(4);
    if (env.apb[target].done_cycle != e1 + 1)
      env.model.fail(
          target, $sformatf(
          "first access completed at %0d, expected %0d", env.apb[target].done_cycle, e1 + 1));
    begin
      bit [31:0] v;
      env.apb[target].read(PAL_FL_REG_WINDOW, v);
      if (v != 77) env.model.fail(target, $sformatf("WINDOW %0d after the first-cycle write", v));
      env.apb[target].write(PAL_FL_REG_WINDOW, 128);
    end
    env.wait_both_active(4000);
    run_for(2000);
    env.drain();
  endtask
endclass

// Constrained-random mix of load, errors, retrains and register changes
class fl_test_random extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    if (!env.cfg.randomize() with {
          foreach (load_pct[i]) load_pct[i] inside {[30 : 100]};
          foreach (profile[i]) profile[i] == PROFILE_MIXED;
          foreach (err_one_in[i]) err_one_in[i] inside {[40 : 400]};
          gap_pct <= 30;
          bad_frame_pct <= 3;
          retrain_thresh >= 4;
          retrain_limit == 8;
          replay_timer >= 1000;
          retrain_len <= 1500;
        })
      $error("configuration draw failed");
  endfunction

  virtual task body();
    env.phy.random_errors = 1;
    env.load(1);
    for (int k = 0; k < 30; k++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 8) begin
        env.phy.train_len = $urandom_range(env.cfg.retrain_len, 10);
        if (pick < 4) env.phy.link_drop(env.phy.train_len);
        else env.apb[pick%2].write(PAL_FL_REG_CTRL, 32'h2);
        env.progress($sformatf("retrain of %0d cycles", env.phy.train_len));
      end else if (pick < 11) begin
        env.progress($sformatf("software re-init of %s", env.model.names[pick%2]));
        env.apb[pick%2].write(PAL_FL_REG_CTRL, 32'h1);
      end else if (pick < 13) begin
        env.progress($sformatf("reset of %s", env.model.names[pick%2]));
        env.reset_side(pick % 2, $urandom_range(200, 20));
      end else if (pick < 25) begin
        int s;
        s = pick % 2;
        env.cov.hit(CP_REG_UNDER_TRAFFIC);
        case ($urandom_range(
            3
        ))
          0: env.apb[s].write(PAL_FL_REG_WINDOW, $urandom_range(128, 1));
          1: env.apb[s].write(PAL_FL_REG_ACK_BOUND, $urandom_range(200));
          2: env.apb[s].write(PAL_FL_REG_REFRESH, $urandom_range(env.cfg.replay_timer - 1, 16));
          default:
          env.apb[s].write(PAL_FL_REG_NAK_RETRY, $urandom_range(env.cfg.replay_timer - 1, 200));
        endcase
      end
      env.cycles(1000);
    end
    env.phy.random_errors = 0;
    env.drain(40000);
  endtask
endclass
