// Corner cases of selective replay, the code, the header and framing

// The replay of a selectively NAKed flit is corrupted as well
class fl_test_rpl_corrupt extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{60, 30};
  endfunction

  virtual task body();
    fl_pick drop;
    fl_pick spoil;
    int x;
    run_for(600);
    x = seq_ahead(0, 20);
    env.progress($sformatf("dropping flit %0d and corrupting its replay", x));
    drop  = new(MATCH_SEQ, x, 1, ERR_DROP);
    spoil = new(MATCH_REPLAY_OF, x, 1, ERR_UNCORR);
    env.phy.add_pick(0, drop);
    env.phy.add_pick(0, spoil);
    wait_picked(spoil, 3000);
    env.cycles(1500);
    if (env.phy.seen_seq[0][x] < 3) env.model.fail(0, "corrupted replay was not replayed again");
    expect_count(1, PAL_FL_CNT_UNCORR, 1, 1, "the corrupted replay");
    env.drain();
  endtask
endclass

// A lost NAK at sequence wrap is recovered by the hole timer, without a go-back
class fl_test_nak_lost_wrap extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{100, 20};
    env.cfg.nak_retry = 300;
    env.cfg.replay_timer = 3000;
  endfunction

  virtual task body();
    fl_pick drop;
    fl_pick lose;
    run_for(100);
    wait_next_at_least(0, 1000, 20000);
    for (int i = 0; i < 1024; i++) env.phy.snak_first[1][i] = 0;
    env.progress("dropping flit 1022 and the first NAK that names it");
    drop = new(MATCH_SEQ, 1022, 1, ERR_DROP);
    lose = new(MATCH_NAK, 0, 1, ERR_DROP);
    env.phy.add_pick(0, drop);
    wait_picked(drop, 1000);
    env.phy.add_pick(1, lose);
    wait_picked(lose, 1000);
    env.cycles(1500);
    if (env.phy.snak_first[1][1022] < 2)
      env.model.fail(1, $sformatf(
                     "flit 1022 NAKed %0d times, the hole timer should NAK it again",
                     env.phy.snak_first[1][1022]
                     ));
    env.drain();
    expect_count(0, PAL_FL_CNT_TIMER_REWIND, 0, 0, "recovered by the hole timer");
    expect_count(0, PAL_FL_CNT_GNAK_RCVD, 0, 0, "recovered by the hole timer");
  endtask
endclass

// Three holes in one window
class fl_test_holes3 extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{100, 0};
  endfunction

  virtual task body();
    fl_pick p[3];
    int x;
    run_for(800);
    x = seq_ahead(0, 30);
    env.progress($sformatf("dropping flits %0d, %0d and %0d", x, (x + 4) % 1024, (x + 9) % 1024));
    p[0] = new(MATCH_SEQ, x, 1, ERR_DROP);
    p[1] = new(MATCH_SEQ, (x + 4) % 1024, 1, ERR_DROP);
    p[2] = new(MATCH_SEQ, (x + 9) % 1024, 1, ERR_DROP);
    foreach (p[i]) env.phy.add_pick(0, p[i]);
    foreach (p[i]) wait_picked(p[i], 2000);
    env.cycles(1500);
    env.drain();
    expect_count(1, PAL_FL_CNT_SNAK_SENT, 3, 1000, "three holes");
    expect_count(0, PAL_FL_CNT_TIMER_REWIND, 0, 0, "three holes, selective replay only");
  endtask
endclass

// More holes than the NAK queue holds, and a run longer than 15
class fl_test_nakq_overflow extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct  = '{100, 0};
    env.cfg.ack_bound = 200;
  endfunction

  virtual task body();
    fl_pick p[$];
    fl_pick run;
    int x;
    longint gnaks;
    run_for(800);
    x = seq_ahead(0, 30);
    env.progress($sformatf("ten holes from flit %0d", x));
    for (int k = 0; k < 10; k++) begin
      fl_pick q;
      q = new(MATCH_SEQ, (x + 2 * k) % 1024, 1, ERR_DROP);
      p.push_back(q);
      env.phy.add_pick(0, q);
    end
    foreach (p[i]) wait_picked(p[i], 3000);
    env.cycles(2000);
    expect_count(1, PAL_FL_CNT_GNAK_SENT, 1, 100, "ten holes against a queue of 8");
    gnaks = env.model.side[1].cnt[PAL_FL_CNT_GNAK_SENT];
    if (gnaks > 0) env.cov.hit(CP_NAKQ_OVERFLOW);
    env.progress("a run of 16 missing flits");
    run = new(MATCH_DATA, 0, 16, ERR_DROP);
    env.phy.add_pick(0, run);
    wait_picked(run, 3000);
    env.cycles(2000);
    expect_count(1, PAL_FL_CNT_GNAK_SENT, gnaks + 1, gnaks + 100, "a run longer than 15");
    env.drain();
  endtask
endclass

// E - D reaches 128 after a long hole
class fl_test_ed_128 extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    // B's own flits carry the ack past the lost NAKs, so the window moves up
    // to the hole
    env.cfg.load_pct = '{100, 20};
    env.cfg.nak_retry = 700;
    env.cfg.replay_timer = 5000;
  endfunction

  virtual task body();
    fl_pick drop;
    fl_pick lose;
    int x;
    run_for(600);
    x = seq_ahead(0, 20);
    env.progress($sformatf("holding a hole at %0d until the window fills", x));
    drop = new(MATCH_SEQ, x, 1, ERR_DROP);
    lose = new(MATCH_NAK, 0, 2, ERR_DROP);
    env.phy.add_pick(0, drop);
    wait_picked(drop, 1000);
    env.phy.add_pick(1, lose);
    wait_picked(lose, 3000);
    env.cycles(2000);
    if (env.cov.hits[CP_ED_128] == 0) env.model.fail(1, "E - D never reached 128");
    env.drain();
  endtask
endclass

// A retrain starts in the middle of a selective replay
class fl_test_retrain_mid_replay extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{100, 30};
    env.cfg.retrain_len = 300;
  endfunction

  virtual task body();
    fl_pick run;
    int x;
    int n;
    run_for(800);
    x = seq_ahead(0, 0);
    env.progress("dropping eight flits, retraining at the first replay");
    run = new(MATCH_DATA, 0, 8, ERR_DROP);
    env.phy.add_pick(0, run);
    wait_picked(run, 1000);
    x = (x + 1024) % 1024;
    n = 0;
    while (env.phy.replays[0] == 0 && n < 2000) begin
      env.cycles(1);
      n++;
    end
    env.phy.link_drop(300);
    env.cov.hit(CP_RETRAIN_MID_REPLAY);
    env.cycles(2000);
    env.drain();
  endtask
endclass

// A 25-bit burst is corrected; a 26-bit burst with two bad bytes in one
// interleave is not delivered
class fl_test_burst_25_26 extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{50, 20};
  endfunction

  virtual task body();
    longint corr;
    longint bad;
    run_for(500);
    for (int k = 0; k < 8; k++) begin
      fl_pick p;
      p = new(MATCH_DATA, 0, 1, ERR_BURST);
      p.err.burst_len = 25;
      p.err.offset = k < 2 ? 8 * k + 7 : $urandom_range(2048 - 25);
      corr = env.model.side[1].cnt[PAL_FL_CNT_CORR_FLITS];
      bad = env.model.side[1].cnt[PAL_FL_CNT_UNCORR] + env.model.side[1].cnt[PAL_FL_CNT_CRC_ERR];
      env.phy.add_pick(0, p);
      wait_picked(p, 1000);
      env.cycles(80);
      expect_count(1, PAL_FL_CNT_CORR_FLITS, corr + 1, corr + 1, "25-bit burst");
      if (env.model.side[1].cnt[PAL_FL_CNT_CORR_FLITS] == corr + 1) env.cov.hit(CP_BURST_25);
    end
    for (int k = 0; k < 6; k++) begin
      fl_pick p;
      int i;
      i = $urandom_range(251);
      p = new(MATCH_DATA, 0, 1, ERR_BURST);
      p.err.burst_len = 26;
      p.err.offset = 8 * i + 7;
      bad = env.model.side[1].cnt[PAL_FL_CNT_UNCORR] + env.model.side[1].cnt[PAL_FL_CNT_CRC_ERR];
      env.phy.add_pick(0, p);
      wait_picked(p, 1000);
      env.cycles(80);
      if (env.model.side[1].cnt[PAL_FL_CNT_UNCORR] + env.model.side[1].cnt[PAL_FL_CNT_CRC_ERR] !=
          bad + 1)
        env.model.fail(1, $sformatf("26-bit burst from byte %0d was not rejected", i));
      else env.cov.hit(CP_BURST_26_REJECTED);
    end
    for (int k = 0; k < 3; k++) begin
      fl_pick p;
      longint crc;
      p   = new(MATCH_DATA, 0, 1, ERR_MISCORRECT);
      crc = env.model.side[1].cnt[PAL_FL_CNT_CRC_ERR];
      env.phy.add_pick(0, p);
      wait_picked(p, 1000);
      env.cycles(80);
      expect_count(1, PAL_FL_CNT_CRC_ERR, crc + 1, crc + 1, "miscorrection caught by the CRC");
    end
    env.drain();
  endtask
endclass

// Flits that pass code and CRC with an impossible header
class fl_test_hdr_impossible extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{50, 20};
  endfunction

  virtual task body();
    hdr_fault_e faults[5];
    faults = '{HDR_TYPE, HDR_NAK3, HDR_CNT0, HDR_SEQ_FAR, HDR_ACK_FAR};
    run_for(500);
    foreach (faults[i]) begin
      fl_pick p;
      env.progress($sformatf("impossible header: %s", faults[i].name()));
      p = new(MATCH_DATA, 0, 1, ERR_HDR);
      p.err.hdr_fault = faults[i];
      env.phy.add_pick(0, p);
      wait_picked(p, 1000);
      env.cycles(300);
    end
    expect_count(1, PAL_FL_CNT_HDR_ERR, 5, 5, "five impossible headers");
    env.drain();
  endtask
endclass

// TLAST on the wrong beat, early or late, between good flits
class fl_test_tlast extends fl_test;
  frame_e kind;

  function new(fl_env env, string name);
    super.new(env, name);
    kind = name == "tlast_late" ? FRAME_LATE : FRAME_EARLY;
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{0, 30};
  endfunction

  virtual task body();
    int bad;
    run_for(200);
    bad = 0;
    for (int k = 0; k < 40; k++) begin
      if (k % 5 == 2) begin
        int n;
        n = kind == FRAME_EARLY ? 1 + bad % 3 : 5 + bad % 3;
        env.drv[0].push(bad_frame(kind, n));
        bad++;
      end else env.drv[0].push(good_frame());
    end
    while (!env.drv[0].idle()) env.cycles(10);
    env.cycles(200);
    expect_count(0, PAL_FL_CNT_FRAMING, bad, bad, "frames with TLAST on the wrong beat");
    env.cov.hit(kind == FRAME_EARLY ? CP_FRAME_EARLY : CP_FRAME_LATE);
    env.drain();
  endtask
endclass

// The peer is reset in mid-traffic
class fl_test_peer_reset extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{70, 70};
  endfunction

  virtual task body();
    run_for(2000);
    env.progress("resetting B in mid-traffic");
    env.reset_side(1, $urandom_range(300, 50));
    env.wait_both_active(4000);
    run_for(2000);
    env.drain();
  endtask
endclass
