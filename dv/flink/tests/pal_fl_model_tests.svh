// Counterexamples of the flit link protocol models

// M1: the replay timer rewinds while the oldest flit's ack is in flight
class fl_test_m1 extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{25, 10};
    env.cfg.replay_timer = 100;
    env.cfg.nak_retry = 60;
    env.cfg.retrain_thresh = 255;
  endfunction

  virtual task body();
    run_for(6000);
    expect_count(0, PAL_FL_CNT_TIMER_REWIND, 1, 1000000, "rewinds under a short replay timer");
    env.drain();
  endtask
endclass

// M2: an ack passes the selective range at the head of the sender's FIFO
class fl_test_m2 extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{30, 0};
    env.cfg.replay_timer = 130;
    env.cfg.nak_retry = 90;
    env.cfg.ack_bound = 4;
    env.cfg.retrain_thresh = 255;
  endfunction

  virtual task body();
    for (int k = 0; k < 12; k++) begin
      fl_pick p;
      run_for(300 + $urandom_range(200));
      p = new(MATCH_DATA, 0, 1, ERR_DROP);
      env.phy.add_pick(0, p);
      wait_picked(p, 2000);
    end
    run_for(500);
    expect_count(0, PAL_FL_CNT_SNAK_RCVD, 1, 1000000, "selective NAKs against timer rewinds");
    env.drain();
  endtask
endclass

// M3: a go-back NAK whose run a timer rewind filled before it left
class fl_test_m3 extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{100, 0};
    env.cfg.ack_bound = 400;
    env.cfg.refresh = 400;
    env.cfg.replay_timer = 150;
    env.cfg.nak_retry = 100;
    env.cfg.retrain_thresh = 255;
  endfunction

  virtual task body();
    fl_pick run;
    run_for(1000);
    for (int k = 0; k < 3; k++) begin
      env.progress("losing 16 consecutive flits");
      run = new(MATCH_DATA, 0, 16, ERR_DROP);
      env.phy.add_pick(0, run);
      wait_picked(run, 3000);
      run_for(1500);
    end
    expect_count(0, PAL_FL_CNT_HDR_ERR, 0, 0, "no stale go-back NAK");
    expect_count(0, PAL_FL_CNT_TIMER_REWIND, 1, 1000000, "runs filled by timer rewinds");
    env.drain();
  endtask
endclass

// M4: the last flits of a burst and the flit carrying their NAK are lost;
// the hole timer must resend the NAK with no later flit held
class fl_test_m4 extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{0, 0};
    env.cfg.refresh = 100;
    env.cfg.nak_retry = 300;
    env.cfg.replay_timer = 5000;
  endfunction

  virtual task body();
    fl_pick tail;
    fl_pick lose;
    run_for(200);
    for (int k = 0; k < 7; k++) env.drv[0].push(good_frame());
    while (!env.drv[0].idle()) env.cycles(4);
    env.cycles(300);
    tail = new(MATCH_DATA, 0, 3, ERR_DROP, 4);
    lose = new(MATCH_NAK, 0, 1, ERR_DROP);
    env.phy.add_pick(0, tail);
    env.phy.add_pick(1, lose);
    env.progress("losing the last three flits of a burst and their NAK");
    for (int k = 0; k < 7; k++) env.drv[0].push(good_frame());
    wait_picked(tail, 2000);
    wait_picked(lose, 2000);
    env.drain();
    expect_count(0, PAL_FL_CNT_TIMER_REWIND, 0, 0, "resent by the hole timer without a rewind");
  endtask
endclass

// P1, P2 and P3: holes filled while in-order flits keep arriving at
// random spacings, so that the replay meets bypasses and deliveries at
// every phase. P1 runs light (mostly bypasses), P2 heavy (deliveries from
// the buffer), P3 between the two.
class fl_test_p extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    case (name)
      "fl_model_p1_bypass_moves_e": env.cfg.load_pct = '{20, 10};
      "fl_model_p2_read_meets_write": env.cfg.load_pct = '{90, 10};
      default: env.cfg.load_pct = '{50, 10};
    endcase
    env.cfg.gap_pct = 40;
  endfunction

  virtual task body();
    run_for(300);
    for (int k = 0; k < 24; k++) begin
      fl_pick p;
      p = new(MATCH_DATA, 0, 1, ERR_DROP);
      env.phy.add_pick(0, p);
      wait_picked(p, 2000);
      run_for(250 + $urandom_range(100));
    end
    env.drain();
    expect_count(1, PAL_FL_CNT_SNAK_SENT, 24, 1000000, "holes filled by selective replay");
  endtask
endclass
