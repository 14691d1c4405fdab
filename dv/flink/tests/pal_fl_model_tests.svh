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

// P1, P2 and P3: holes filled with in-order flits around them, their
// arrival swept across the phases of a delivery
class fl_test_p extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{0, 20};
  endfunction

  virtual task body();
    run_for(200);
    for (int k = 0; k < 24; k++) begin
      fl_pick p;
      int gap;
      gap = name == "fl_model_p1_bypass_moves_e" ? 20 : k % 8;
      p   = new(MATCH_DATA, 0, 1, ERR_DROP, 2);
      env.phy.add_pick(0, p);
      for (int j = 0; j < 12; j++) begin
        fl_flit_txn t;
        t = good_frame();
        t.gap_before = j < 3 ? 0 : gap + j % 4;
        env.drv[0].push(t);
      end
      while (!env.drv[0].idle()) env.cycles(4);
      wait_picked(p, 2000);
      env.cycles(400);
    end
    expect_count(1, PAL_FL_CNT_SNAK_SENT, 24, 1000000, "holes filled by selective replay");
    env.drain();
  endtask
endclass
