// Tests from the protocol model's counterexamples

// The link falls after one side entered ACTIVE and before the other heard
// its active answer. The first side's passive INIT_ACKs are dropped, so the
// other side can only complete on the active answer, which the fall loses.
class pal_test_model_m1_link_drop extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_BRINGUP_LINK_DROP, CP_LINK_LOSS};
  endfunction

  virtual task body();
    int offsets[3] = '{0, 5, 10};
    for (int k = 0; k < 6; k++) begin
      int first;
      int other;
      int answers;
      longint mark;
      pal_chan_error order;
      first = k % 2;
      other = 1 - first;
      if (k == 0) env.chan.set_link(1);
      else restart_both();
      order = new();
      if (!order.randomize() with {
            side == first;
            kind == ERR_DROP;
            pick == PICK_INIT_ACK;
            init_active == 0;
            count == -1;
          })
        fail("channel error failed to randomize");
      env.chan.inject(order);
      answers = env.chan.active_acks[first];
      mark = now();
      while (env.chan.active_acks[first] == answers && now() - mark < 2000) cycles(1);
      if (env.chan.active_acks[first] == answers) begin
        fail($sformatf("%s never sent its active INIT_ACK", env.side_name[first]));
        return;
      end
      cycles(offsets[k/2]);
      clear_damage(first);
      if (env.model[first].state == M_ACTIVE && env.model[other].state == M_INIT)
        env.cov.hit(CP_BRINGUP_LINK_DROP);
      else
        fail($sformatf(
             "link drop missed the window: %s in %s, %s in %s",
             env.side_name[first],
             env.model[first].state.name(),
             env.side_name[other],
             env.model[other].state.name()
             ));
      progress($sformatf(
               "%s ACTIVE, %s in INIT; link down for %0d cycles, %0d after the active answer",
               env.side_name[first],
               env.side_name[other],
               3 + k,
               offsets[k/2]
               ));
      env.chan.link_loss(3 + k);
      mark = now();
      wait_both_active(HANDSHAKE_MAX);
      progress($sformatf(
               "both ACTIVE %0d cycles after link-up (limit %0d)", now() - mark, HANDSHAKE_MAX));
      check_tags();

      // Traffic both ways after the handshake
      load(0, 40, 4);
      load(1, 40, 4);
      cycles(800);
      settle();
      load(0, 0);
      load(1, 0);
    end
    drain();
    check_counters(0, 0, 1);
    check_counters(1, 0, 1);
  endtask
endclass

// Reset A shortly after its handshake, with B held in INIT (A's INIT_ACKs
// dropped) or ACTIVE, and in the last two cases re-init A at once after
// its first INIT
class pal_test_model_m2_reset_reuse extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_RESET_PEER_INIT, CP_HOLD_ECHO, CP_REINIT_AFTER_RESET, CP_PEER_FLUSH};
  endfunction

  virtual task body();
    int offsets[6] = '{0, 8, 20, 40, 4, 24};
    pal_phy_channel chan;
    chan = env.chan;
    for (int k = 0; k < 6; k++) begin
      bit hold_b;
      bit reinit;
      int sent;
      int newest;
      bit [PAL_TAG_W-1:0] first;
      link_state_e b_state;
      hold_b = (k % 2 == 0);
      reinit = (k >= 4);
      if (k == 0) chan.set_link(1);
      else restart_both();
      load(0, 60, 4);
      load(1, 0);
      if (hold_b) begin
        pal_chan_error order;
        order = new();
        if (!order.randomize() with {
              side == 0;
              kind == ERR_DROP;
              pick == PICK_INIT_ACK;
              init_active == -1;
              count == -1;
            })
          fail("channel error failed to randomize");
        chan.inject(order);
      end
      wait_model_state(0, M_ACTIVE, 2000);
      cycles(offsets[k]);
      b_state = env.model[1].state;
      if (b_state == M_INIT) env.cov.hit(CP_RESET_PEER_INIT);
      progress($sformatf(
               "A ACTIVE with tag %0d for %0d cycles, B in %s; resetting A",
               env.model[0].own_tag,
               offsets[k],
               b_state.name()
               ));
      chan.forget_echoes(0);
      clear_damage(0);
      reset_side(0, 20, 0);
      env.clear_lost(0);

      // First INIT after the reset: past every echo that reached A since
      sent = chan.init_sent[0];
      while (chan.init_sent[0] == sent && now() - env.rst[0].release_cycle < 400) cycles(1);
      if (chan.init_sent[0] == sent) begin
        fail("A sent no INIT within 400 cycles of its reset");
        return;
      end
      first  = chan.init_tag[0];
      newest = 0;
      for (int i = 0; i < chan.echoes_since_reset[0].size(); i++)
      if (chan.echoes_since_reset[0][i] > newest) newest = chan.echoes_since_reset[0][i];
      progress($sformatf(
               "A's first INIT %0d cycles after the reset carries tag %0d; %0d echoes seen since, newest %0d",
               now() - env.rst[0].release_cycle,
               first,
               chan.echoes_since_reset[0].size(),
               newest
               ));
      if (now() - env.rst[0].release_cycle < RESET_HOLD - 2)
        fail($sformatf("A sent INIT %0d cycles after reset", now() - env.rst[0].release_cycle));
      for (int i = 0; i < chan.echoes_since_reset[0].size(); i++)
      if (chan.echoes_since_reset[0][i] >= first)
        fail($sformatf(
             "A's first tag %0d is not past echo %0d that reached it after the reset",
             first,
             chan.echoes_since_reset[0][i]
             ));
      if (first > 1) env.cov.hit(CP_HOLD_ECHO);

      // Software re-init right after the first INIT: the next tag is one
      // more. Let a second INIT already started at the end of the hold leave
      // first.
      if (reinit) begin
        cycles(2 * PAL_FLIT_BEATS);
        sw_reinit(0);
        sent = now();
        while (chan.init_tag[0] == first && now() - sent < 200) cycles(1);
        progress($sformatf("A's INIT after the re-init carries tag %0d", chan.init_tag[0]));
        if (chan.init_tag[0] != first + 1)
          fail($sformatf("A's tag after the re-init %0d, expected %0d", chan.init_tag[0], first + 1
               ));
        env.cov.hit(CP_REINIT_AFTER_RESET);
      end
      wait_both_active(HANDSHAKE_MAX + RESET_HOLD);
      check_tags();
      cycles(1500);
      settle();
      check_lost(0);
      check_lost(1);
      load(0, 0);
      load(1, 0);
    end
    drain();
  endtask
endclass

// A's ack carriers from B are corrupted until A's replay timer fires. With
// REFRESH at its maximum only the duplicates can bring the ack back.
class pal_test_model_m3_dup_ack extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_DUP_ACK, CP_TIMER_REPLAY, CP_DUP};
  endfunction

  virtual task body();
    int timer;
    int value;
    timer = 300;
    if (!env.regs[0].randomize() with {
          refresh == 16'hFFFF;
          replay_timer == timer;
        })
      fail("registers of A failed to randomize");
    if (!env.regs[1].randomize() with {refresh == 16'hFFFF;})
      fail("registers of B failed to randomize");
    env.apply_regs(0);
    env.apply_regs(1);
    load(0, 0);
    load(1, 0);
    cycles(300);
    for (int round = 0; round < 3; round++) begin
      int rewinds;
      int dups;
      int replayed;
      int bound;
      longint start;
      rewinds = env.model[0].rewinds;
      dups = env.model[1].dup;
      void'(inject(1, ERR_FLIP, PICK_NORMAL, -1));
      for (int c = 0; c < 2; c++) begin
        env.drv[0].allow_packets(c, 1);
        load_class(0, c, 100, 3 + round);
      end
      start = now();
      while (env.model[0].rewinds == rewinds && now() - start < 4 * timer) cycles(1);
      clear_damage(1);
      if (env.model[0].rewinds == rewinds) begin
        fail("A's replay timer did not fire");
        break;
      end
      replayed = env.model[0].unacked();
      bound = timer + PAL_RST_COAL_BOUND + ROUND_TRIP + COAL_LATENCY_MAX + PAL_FLIT_BEATS * replayed;
      progress($sformatf(
               "round %0d: %0d flits from B corrupted, A replays %0d flits",
               round,
               env.chan.picked[1],
               replayed
               ));
      while (env.model[0].unacked() != 0 && now() - env.chan.last_pick_cycle[1] <= 4 * bound)
      cycles(1);
      progress($sformatf(
               "A's flits acked %0d cycles after the last corrupted flit (limit %0d), %0d duplicates at B",
               now() - env.chan.last_pick_cycle[1],
               bound,
               env.model[1].dup - dups
               ));
      if (env.model[0].unacked() != 0 || now() - env.chan.last_pick_cycle[1] > bound)
        fail($sformatf("ack not recovered within %0d cycles", bound));
      else if (env.model[1].dup > dups) env.cov.hit(CP_DUP_ACK);
      for (int c = 0; c < 2; c++) begin
        load_class(0, c, 0, 3 + round);
        env.drv[0].allow_packets(c, -1);
      end
      cycles(500);
    end
    env.apb[0].read_counter(PAL_CNT_TIMER_REPLAY, value);
    if (value > 0) env.cov.hit(CP_TIMER_REPLAY);
    for (int s = 0; s < SIDES; s++) begin
      int state;
      env.apb[s].read_counter(PAL_CNT_RETRAIN, value);
      if (value != 0) fail($sformatf("%s retrained %0d times", env.side_name[s], value));
      env.apb[s].link_state(state);
      if (state != PAL_LK_ACTIVE) fail($sformatf("%s in state %0d", env.side_name[s], state));
    end
    drain();
    check_counters(0);
    check_counters(1);
  endtask
endclass

// Short replay timers under load, with B's normal flits held back and then
// let through, so acks arrive while A replays
class pal_test_model_m4_late_ack extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_TIMER_REPLAY, CP_ACK_IN_REPLAY, CP_ACK_PASSES_REPLAY};
  endfunction

  virtual task body();
    int timers[4] = '{32, 48, 80, 128};
    int value;
    if (!env.regs[0].randomize() with {replay_thresh == 255;})
      fail("registers of A failed to randomize");
    if (!env.regs[1].randomize() with {coal_bound == 4;})
      fail("registers of B failed to randomize");
    env.apply_regs(0);
    env.apply_regs(1);
    load(0, 100, 6);
    load(1, 10, 2);
    cycles(500);
    for (int phase = 0; phase < 4; phase++) begin
      int timer;
      timer = timers[phase];
      if (!env.regs[0].randomize() with {
            replay_thresh == 255;
            replay_timer == timer;
          })
        fail("registers of A failed to randomize");
      env.apply_regs(0);
      for (int k = 0; k < 8; k++) begin
        void'(inject(1, ERR_DROP, PICK_NORMAL, -1));
        cycles(40 + $urandom_range(120));
        clear_damage(1);
        cycles(100 + $urandom_range(200));
      end
      progress($sformatf(
               "REPLAY_TIMER %0d: %0d rewinds so far, %0d acks during a replay, %0d past the replay pointer",
               timers[phase],
               env.model[0].rewinds,
               env.model[0].acks_in_replay,
               env.model[0].acks_past_replay
               ));
    end
    if (!env.regs[0].randomize() with {replay_thresh == 255;})
      fail("registers of A failed to randomize");
    env.apply_regs(0);
    env.apb[0].read_counter(PAL_CNT_TIMER_REPLAY, value);
    progress($sformatf("A TIMER_REPLAY %0d", value));
    if (value > 0) env.cov.hit(CP_TIMER_REPLAY);
    if (env.model[0].acks_in_replay > 0) env.cov.hit(CP_ACK_IN_REPLAY);
    if (env.model[0].acks_past_replay > 0) env.cov.hit(CP_ACK_PASSES_REPLAY);
    drain();
    check_counters(0);
    check_counters(1);
  endtask
endclass
