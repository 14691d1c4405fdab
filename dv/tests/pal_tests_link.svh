// Link state tests: retrain, reset, re-init, link loss and FAILED

// Software retrains over a sweep of training lengths, by A, by B and by
// both, in mid-traffic and in mid-replay
class pal_test_retrain extends pal_test_base;
  int lengths[$];
  int runs;
  int retrain_count[SIDES];
  int worst[SIDES];
  string worst_run[SIDES];
  int worst_by_length[$][SIDES];

  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_RETRAIN, CP_RETRAIN_IN_REPLAY};
    lengths = '{1, 2, 3, 4, 5, 8, 9, 16, 100, 2000};
  endfunction

  function string requester_name(int who);
    return who == 2 ? "A and B" : env.side_name[who];
  endfunction

  // Damage one data flit each way and wait until both sides replay
  task start_replays(string label);
    longint start;
    void'(inject(0, ERR_FLIP, PICK_DATA, 1));
    void'(inject(1, ERR_FLIP, PICK_DATA, 1));
    start = now();
    while (!(env.model[0].in_replay && env.model[1].in_replay) && now() - start < 1000) cycles(1);
    if (!(env.model[0].in_replay && env.model[1].in_replay))
      fail($sformatf("%s: A and B not replaying together within 1000 cycles", label));
  endtask

  // Time the first data flit of side s after link-up and check that it
  // starts the replay from oldest
  task time_replay(int s, string label, int count_up, bit [PAL_SEQ_W-1:0] oldest_up,
                   bit [PAL_SEQ_W-1:0] next_up, output int latency, output string note);
    pal_phy_channel chan;
    bit [PAL_SEQ_W-1:0] seq;
    chan = env.chan;
    latency = -1;
    while (chan.data_start_count[s] == count_up && now() < chan.linkup_cycle + 200) cycles(1);
    if (chan.data_start_count[s] == count_up) begin
      note = "no data flit";
      fail($sformatf("%s: %s sent no data flit within 200 cycles of link-up", label,
                     env.side_name[s]));
      return;
    end
    latency = int'(chan.data_start_cycle[s] - chan.linkup_cycle);
    seq = chan.data_start_header[s][PAL_SEQ_W-1:0];
    note = $sformatf("%s %0d cycles (seq %0d, oldest %0d)", env.side_name[s], latency, seq,
                     oldest_up);
    if (next_up == oldest_up)
      fail($sformatf("%s: %s had nothing unacked at link-up, so no replay was timed", label,
                     env.side_name[s]));
    // The model takes an ack at the port a few cycles before the bridge
    // does, so a replayed flit just behind oldest may still leave first
    else if (PAL_SEQ_W'(oldest_up - seq) > PAL_WINDOW_MAX + PAL_HEADROOM)
      fail($sformatf("%s: %s sent flit %0d first after link-up, ahead of the replay from %0d",
                     label, env.side_name[s], seq, oldest_up));
    if (latency > RELINK_MAX)
      fail($sformatf("%s: %s first replayed flit %0d cycles after link-up, limit %0d", label,
                     env.side_name[s], latency, RELINK_MAX));
  endtask

  task one_retrain(bit replay, int who, int index);
    string label;
    string note[SIDES];
    bit replaying[SIDES];
    bit [PAL_SEQ_W-1:0] oldest_up[SIDES];
    bit [PAL_SEQ_W-1:0] next_up[SIDES];
    int count_up[SIDES];
    int latency[SIDES];
    int retrains_before;
    longint up_before;
    longint start;
    int length;
    pal_phy_channel chan;
    chan = env.chan;
    length = lengths[index];
    runs++;
    label = $sformatf("run %0d, %s, requested by %s, training %0d", runs,
                      replay ? "in a replay" : "in traffic", requester_name(who), length);
    if (replay) start_replays(label);

    // Request by software on one side, or on both in the same cycle
    chan.train_time = length;
    retrains_before = chan.retrains;
    up_before = chan.linkup_cycle;
    fork
      if (who != 1) env.apb[0].write(PAL_REG_CTRL, 1 << PAL_CTRL_RETRAIN_BIT);
      if (who != 0) env.apb[1].write(PAL_REG_CTRL, 1 << PAL_CTRL_RETRAIN_BIT);
    join

    // Note the sender state at training start and at link-up
    start = now();
    while (chan.retrains == retrains_before && now() - start < 200) cycles(1);
    if (chan.retrains == retrains_before) begin
      fail($sformatf("%s: the PHY saw no retrain request within 200 cycles", label));
      return;
    end
    for (int s = 0; s < SIDES; s++) replaying[s] = env.model[s].in_replay;
    while (chan.linkup_cycle == up_before) cycles(1);
    for (int s = 0; s < SIDES; s++) begin
      oldest_up[s] = env.model[s].tx_oldest;
      next_up[s] = env.model[s].tx_next;
      count_up[s] = chan.data_start_count[s];
    end

    // Time the first replayed flit at both bridges
    fork
      time_replay(0, label, count_up[0], oldest_up[0], next_up[0], latency[0], note[0]);
      time_replay(1, label, count_up[1], oldest_up[1], next_up[1], latency[1], note[1]);
    join
    progress($sformatf("%s: link-up at %0d, %s, %s, replaying at the request A %0d B %0d", label,
                       chan.linkup_cycle, note[0], note[1], replaying[0], replaying[1]));
    if (replay && !(replaying[0] && replaying[1]))
      fail($sformatf("%s: the retrain did not start in a replay at both bridges", label));
    for (int s = 0; s < SIDES; s++) begin
      if (latency[s] > worst_by_length[index][s]) worst_by_length[index][s] = latency[s];
      if (latency[s] > worst[s]) begin
        worst[s] = latency[s];
        worst_run[s] = label;
      end
    end

    // Check for one retrain, counted once at each bridge
    cycles(400);
    if (chan.retrains != retrains_before + 1)
      fail($sformatf("%s: %0d retrains by the PHY, expected 1", label,
                     chan.retrains - retrains_before));
    for (int s = 0; s < SIDES; s++) begin
      int value;
      env.apb[s].read_counter(PAL_CNT_RETRAIN, value);
      if (value != retrain_count[s] + 1)
        fail($sformatf("%s: %s RETRAIN counter %0d, expected %0d", label, env.side_name[s], value,
                       retrain_count[s] + 1));
      retrain_count[s] = value;
    end
  endtask

  virtual task body();
    load(0, 100, 6);
    load(1, 100, 6);
    cycles(3000);
    worst = '{-1, -1};
    retrain_count = '{0, 0};
    foreach (lengths[i]) worst_by_length.push_back('{-1, -1});
    for (int replay = 0; replay < 2; replay++)
      for (int who = 0; who < 3; who++) foreach (lengths[i]) one_retrain(replay, who, i);
    foreach (lengths[i])
      progress($sformatf("training %0d: worst first replayed flit A %0d, B %0d cycles after link-up",
                         lengths[i], worst_by_length[i][0], worst_by_length[i][1]));
    for (int s = 0; s < SIDES; s++)
      progress($sformatf("worst first replayed flit at %s: %0d cycles after link-up (limit %0d), %s",
                         env.side_name[s], worst[s], RELINK_MAX, worst_run[s]));
    drain();
  endtask
endclass

// One bridge reset in mid-traffic, ports used in the first cycle after it
class pal_test_reset extends pal_test_base;
  int side;

  function new(string name, pal_env env, int side);
    super.new(name, env);
    this.side = side;
    need = '{CP_PEER_FLUSH, CP_RESET_FIRST_CYCLE};
  endfunction

  virtual task body();
    bit [31:0] value;
    load(0, 60, 6);
    load(1, 60, 6);
    cycles(3000);
    reset_with_access(side, 20);
    progress("waiting for the link to return");
    wait_both_active();
    env.apb[1-side].read(PAL_REG_IRQ_STATUS, value);
    if (!value[PAL_IRQ_PEER_INIT_BIT])
      fail($sformatf(
           "%s shows no peer INIT interrupt after %s was reset",
           env.side_name[1-side],
           env.side_name[side]
           ));
    cycles(3000);
    drain();
  endtask
endclass

// A retrain and a link loss that hit a replay
class pal_test_retrain_mid_replay extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_RETRAIN_IN_REPLAY, CP_REWIND};
  endfunction

  virtual task body();
    load(0, 100, 6);
    load(1, 50, 6);
    cycles(2000);
    for (int k = 0; k < 2; k++) begin
      void'(inject(0, ERR_FLIP, PICK_DATA, 1));
      while (!env.model[0].in_replay) cycles(1);
      env.cov.hit(CP_REWIND);
      progress("A is replaying");
      if (k == 0) retrain_by_software(0, 500, 0);
      else begin
        if (env.model[0].in_replay) env.cov.hit(CP_RETRAIN_IN_REPLAY);
        env.chan.link_loss(300);
      end
      cycles(2000);
    end
    drain();
  endtask
endclass

// Software re-init of A, then of B 36 cycles later
class pal_test_init_overlap extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_INIT_OVERLAP, CP_PEER_FLUSH};
  endfunction

  virtual task body();
    load(0, 60, 6);
    load(1, 60, 6);
    cycles(2000);
    fork
      sw_reinit(0);
      begin
        cycles(36);
        sw_reinit(1);
      end
    join
    env.cov.hit(CP_INIT_OVERLAP);
    wait_both_active();
    cycles(2000);
    drain();
  endtask
endclass

// A long packet held mid-packet by XOFF at B's egress, then A reset
class pal_test_init_xoff_hang extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_PEER_FLUSH, CP_ABORT_BEAT};
  endfunction

  virtual task body();
    longint mark;
    pal_packet held;
    pal_die_monitor mon_b;
    mon_b = env.mon[1];
    bring_up();
    load(0, 0);
    load_class(0, 2, 100, 30);
    load_class(0, 0, 40, 4);
    load_class(0, 1, 40, 4);
    load(1, 20, 4);
    while (env.sb[0].egress_open[2] == null) cycles(1);
    held = env.sb[0].egress_open[2];
    xoff_class(1, 2, 1);
    progress("class 2 held mid-packet at B's egress");
    cycles(50);
    reset_side(0, 20, 0);
    wait_both_active();
    mark = mon_b.egress_class_beats[0] + mon_b.egress_class_beats[1];
    cycles(2000);
    progress($sformatf(
             "classes 0 and 1 delivered %0d beats while class 2 was still held",
             mon_b.egress_class_beats[0] + mon_b.egress_class_beats[1] - mark
             ));
    if (mon_b.egress_class_beats[0] + mon_b.egress_class_beats[1] == mark)
      fail("classes 0 and 1 did not recover while class 2 was held");
    xoff_class(1, 2, 0);
    cycles(200);
    if (env.sb[0].egress_open[2] == held)
      fail($sformatf("class 2 packet %0d still open at B after XOFF fell", held.id));
    drain();
  endtask
endclass

// Five software retrains of A with traffic only from B
class pal_test_retrain_one_way extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_ONE_WAY_RETRAINS, CP_RETRAIN};
  endfunction

  virtual task body();
    int state;
    bit [31:0] data;
    load(0, 0);
    load(1, 80, 4);
    cycles(1000);
    for (int k = 0; k < 5; k++) begin
      retrain_by_software(0, 300, 0);
      cycles(800);
    end
    env.cov.hit(CP_ONE_WAY_RETRAINS);
    env.apb[0].link_state(state);
    if (state != PAL_LK_ACTIVE)
      fail($sformatf("A in state %0d after five retrains, expected ACTIVE", state));
    env.apb[0].read(PAL_REG_IRQ_STATUS, data);
    if (data[PAL_IRQ_FAILED_BIT]) fail("A raised the FAILED interrupt");
    drain();
  endtask
endclass

// Link losses under load, so that acks are lost and duplicates arrive
class pal_test_dup_class_mismatch extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_LINK_LOSS, CP_DUP, CP_DUP_OTHER_CLASS};
  endfunction

  virtual task body();
    int  naks_before;
    int  naks_after;
    int  dups;
    real percent;
    load(0, 100, 3);
    load(1, 60, 3);
    cycles(2000);
    for (int k = 0; k < 3; k++) begin
      env.apb[1].read_counter(PAL_CNT_NAK_SENT, naks_before);
      env.chan.link_loss(100);
      cycles(600);
      env.apb[1].read_counter(PAL_CNT_NAK_SENT, naks_after);
      progress($sformatf(
               "link loss %0d: B sent %0d NAKs during recovery", k, naks_after - naks_before));
      if (naks_after - naks_before > 2)
        fail($sformatf("NAK storm: %0d NAKs after one link loss", naks_after - naks_before));
      measure_goodput(1, 4000, percent);
      progress($sformatf("goodput after recovery %0.2f%%", percent));
      if (percent < GOODPUT_TARGET) fail($sformatf("goodput after recovery %0.2f%%", percent));
    end
    env.apb[1].read_counter(PAL_CNT_DUP, dups);
    if (dups == 0) fail("no duplicate was dropped after the link losses");
    drain();
  endtask
endclass

// Software re-init with unacked flits and packets half sent
class pal_test_lost_cells extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_LOST_CELLS, CP_LOST_OPEN_PACKET, CP_ABORT_BEAT, CP_PEER_FLUSH};
  endfunction

  virtual task body();
    bit [31:0] data;
    int aborts;
    if (!env.regs[0].randomize() with {window == 24;}) fail("registers of A failed to randomize");
    if (!env.regs[1].randomize() with {window == 8;}) fail("registers of B failed to randomize");
    env.apply_regs(0);
    env.apply_regs(1);
    load(0, 0);
    for (int c = 0; c < PAL_LOSSLESS; c++) load_class(0, c, 100, 24);
    load(1, 20, 6);
    cycles(2000);
    progress("dropping every normal flit from B, so nothing of A is acked");
    void'(inject(1, ERR_DROP, PICK_NORMAL, -1));
    cycles(300);
    progress($sformatf(
             "A has %0d unacked flits and holds %0d cells for them",
             env.model[0].unacked(),
             env.model[0].lost_now()
             ));
    aborts = env.sb[0].aborts;
    sw_reinit(0);
    cycles(40);
    clear_damage(1);
    wait_both_active();
    cycles(2000);
    drain();
    progress($sformatf("%0d abort beats at B", env.sb[0].aborts - aborts));
    if (env.sb[0].aborts == aborts) fail("B sent no abort beat for the packets cut by the flush");
    check_lost(0);
    check_lost(1);
    env.apb[0].read(PAL_REG_IRQ_STATUS, data);
    if (!data[PAL_IRQ_LOST_BIT]) fail("A IRQ_STATUS.LOST clear after the flush");
    check_counters(0, 0, 1);
  endtask
endclass

// FAILED by retrain count and by time-out, its interrupt, and the re-init
class pal_test_failed extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_FAILED_COUNT, CP_FAILED_TIMEOUT, CP_FAILED_IRQ, CP_FAILED_REINIT};
  endfunction

  // FAILED status, interrupt and its clear, then the re-init that leaves it
  task failed_irq_and_reinit(int s);
    bit [31:0] data;
    int state;
    pal_apb_agent apb;
    apb = env.apb[s];
    cycles(10);
    if (env.apb[s].vif.irq !== 1'b1)
      fail($sformatf("%s irq low in FAILED with the FAILED interrupt enabled", env.side_name[s]));
    else env.cov.hit(CP_FAILED_IRQ);
    apb.read(PAL_REG_IRQ_STATUS, data);
    if (!data[PAL_IRQ_FAILED_BIT])
      fail($sformatf("%s IRQ_STATUS.FAILED clear in FAILED", env.side_name[s]));
    apb.write(PAL_REG_IRQ_STATUS, 1 << PAL_IRQ_FAILED_BIT);
    apb.read(PAL_REG_IRQ_STATUS, data);
    if (data[PAL_IRQ_FAILED_BIT])
      fail($sformatf("%s IRQ_STATUS.FAILED not cleared by a write of one", env.side_name[s]));
    cycles(2);
    if (env.apb[s].vif.irq !== 1'b0)
      fail($sformatf("%s irq high after FAILED was cleared", env.side_name[s]));
    cycles(300);
    apb.link_state(state);
    if (state != PAL_LK_FAILED)
      fail($sformatf("%s left FAILED without a re-init (state %0d)", env.side_name[s], state));
    sw_reinit(s);
    wait_both_active();
    env.cov.hit(CP_FAILED_REINIT);
  endtask

  virtual task body();
    int value;
    longint mark;

    // Retrains without ack progress
    if (!env.regs[0].randomize() with {
          irq_enable == (1 << PAL_IRQ_FAILED_BIT);
          retrain_limit == 2;
          replay_timer == 100;
          replay_thresh == 1;
          window == 8;
        })
      fail("registers of A failed to randomize");
    env.apply_regs(0);
    load(0, 0);
    for (int c = 0; c < PAL_LOSSLESS; c++) load_class(0, c, 60, 6);
    load(1, 0);
    cycles(1000);
    if (env.apb[0].vif.irq !== 1'b0) fail("A irq high before FAILED");
    progress("dropping every normal flit from B, so A retrains without ack progress");
    void'(inject(1, ERR_DROP, PICK_NORMAL, -1));
    wait_failed(0, 20000);
    clear_damage(1);
    if (!env.regs[0].randomize() with {irq_enable == (1 << PAL_IRQ_FAILED_BIT);})
      fail("registers of A failed to randomize");
    env.apply_regs(0);
    env.apb[0].read_counter(PAL_CNT_RETRAIN, value);
    progress($sformatf("A RETRAIN counter %0d with RETRAIN_LIMIT 2", value));
    if (value != 2) fail($sformatf("A entered RETRAIN %0d times before FAILED, expected 2", value));
    env.cov.hit(CP_FAILED_COUNT);
    failed_irq_and_reinit(0);
    check_lost(0);
    load(1, 30, 4);
    cycles(1500);

    // A retrain longer than RETRAIN_TIMEOUT
    if (!env.regs[0].randomize() with {
          irq_enable == (1 << PAL_IRQ_FAILED_BIT);
          retrain_timeout == 300;
        })
      fail("registers of A failed to randomize");
    env.apply_regs(0);
    retrain_by_software(0, 700, 0);
    wait_failed(0, 2000);
    if (env.model[0].failed_by_timeout == 0) fail("the model saw no retrain time-out");
    else env.cov.hit(CP_FAILED_TIMEOUT);
    failed_irq_and_reinit(0);
    if (!env.regs[0].randomize() with {irq_enable == (1 << PAL_IRQ_FAILED_BIT);})
      fail("registers of A failed to randomize");
    env.apply_regs(0);

    // Traffic resumes both ways
    for (int c = 0; c < PAL_LOSSLESS; c++) load_class(0, c, 60, 6);
    mark = env.mon[0].egress_beats + env.mon[1].egress_beats;
    cycles(2000);
    progress($sformatf(
             "%0d beats delivered after the re-init",
             env.mon[0].egress_beats + env.mon[1].egress_beats - mark
             ));
    if (env.mon[1].egress_beats == 0 || env.mon[0].egress_beats + env.mon[1].egress_beats == mark)
      fail("no traffic after the re-init");
    drain();
    // Allow two unsent flits of four new cells, the partly sent cell, and
    // the rest of two packets of up to six cells that those flits started
    check_lost(0, 2 * PAL_NEW_CELLS + 1 + 2 * 5);
  endtask
endclass

// Retrain by the rewind threshold with every flit from B dropped, twice
class pal_test_rewinds_retrain extends pal_test_base;
  localparam int TIMER = 80;
  localparam int THRESH = 2;

  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_RETRAIN, CP_TIMER_REPLAY};
  endfunction

  // Wait for the next retrain of the PHY and for link-up after it
  task wait_retrain(int retrains_seen, int limit, output longint start);
    longint mark;
    mark = now();
    while (env.chan.retrains == retrains_seen && now() - mark < limit) cycles(1);
    start = now();
    if (env.chan.retrains == retrains_seen) begin
      fail($sformatf("no retrain within %0d cycles", limit));
      return;
    end
    while (env.chan.training) cycles(1);
  endtask

  virtual task body();
    bit [31:0] status;
    int rewind_up;
    int rewind_next;
    int timer_count;
    longint first;
    longint second;
    longint linkup;
    if (!env.regs[0].randomize() with {
          replay_timer == TIMER;
          replay_thresh == THRESH;
        })
      fail("registers of A failed to randomize");
    env.apply_regs(0);
    env.chan.train_time = 10;
    load(0, 0);
    load_class(0, 2, 60, 4);
    load(1, 0);
    cycles(500);

    // Three timer rewinds without an ack exceed the threshold
    progress("dropping every normal flit from B, so A sees no ack");
    void'(inject(1, ERR_DROP, PICK_NORMAL, -1));
    wait_retrain(0, 20 * TIMER, first);
    linkup = env.chan.linkup_cycle;
    env.apb[0].read(PAL_REG_STATUS, status);
    env.apb[0].read_counter(PAL_CNT_REWIND, rewind_up);
    progress($sformatf(
             "first retrain at %0d, link up at %0d, A STATUS %08h (REWINDS %0d)",
             first,
             linkup,
             status,
             status[PAL_STATUS_REWINDS_LSB+:8]
             ));
    if (status[PAL_STATUS_REWINDS_LSB+:8] != 0)
      fail($sformatf(
           "A STATUS.REWINDS %0d after the retrain, expected 0",
           status[PAL_STATUS_REWINDS_LSB+:8]
           ));

    // The next request needs REPLAY_THRESH + 1 further rewinds
    wait_retrain(1, 20 * TIMER, second);
    env.apb[0].read_counter(PAL_CNT_REWIND, rewind_next);
    progress($sformatf(
             "second retrain %0d cycles after link-up, after %0d further rewinds (expected %0d)",
             second - linkup,
             rewind_next - rewind_up,
             THRESH + 1
             ));
    if (rewind_next - rewind_up != THRESH + 1)
      fail($sformatf(
           "A requested a retrain after %0d rewinds since link-up, expected %0d",
           rewind_next - rewind_up,
           THRESH + 1
           ));
    if (second - linkup < (THRESH + 1) * TIMER)
      fail($sformatf(
           "A requested a retrain %0d cycles after link-up, before %0d timer rewinds could pass",
           second - linkup,
           THRESH + 1
           ));
    env.apb[0].read_counter(PAL_CNT_TIMER_REPLAY, timer_count);
    if (timer_count > 0) env.cov.hit(CP_TIMER_REPLAY);

    // Acks return and traffic drains
    clear_damage(1);
    wait_both_active();
    if (!env.regs[0].randomize()) fail("registers of A failed to randomize");
    env.apply_regs(0);
    cycles(500);
    drain();
  endtask
endclass

// IRQ_STATUS.LINK_DOWN after software retrains by A, by B and by both, and
// after a fall of the link while both bridges are in INIT
class pal_test_link_down_irq extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_RETRAIN, CP_LINK_LOSS};
  endfunction

  // Clear every interrupt bit at both bridges
  task clear_irq();
    for (int s = 0; s < SIDES; s++) env.apb[s].write(PAL_REG_IRQ_STATUS, (1 << PAL_IRQ_W) - 1);
  endtask

  // LINK_DOWN of each bridge against the expected value
  task check_link_down(string label, bit want[SIDES]);
    bit [31:0] data;
    for (int s = 0; s < SIDES; s++) begin
      env.apb[s].read(PAL_REG_IRQ_STATUS, data);
      progress($sformatf(
               "%s: %s IRQ_STATUS %02h, LINK_DOWN expected %0d",
               label,
               env.side_name[s],
               data,
               want[s]
               ));
      if (data[PAL_IRQ_LINK_DOWN_BIT] != want[s])
        fail($sformatf(
             "%s: %s IRQ_STATUS.LINK_DOWN %0d, expected %0d",
             label,
             env.side_name[s],
             data[PAL_IRQ_LINK_DOWN_BIT],
             want[s]
             ));
    end
  endtask

  // Retrain requested by software at A, B or both (2) in one cycle
  task one_retrain(int who, int length);
    string label;
    bit want[SIDES];
    int retrains_seen;
    label = $sformatf(
        "retrain by %s, training %0d", who == 2 ? "A and B" : env.side_name[who], length);
    clear_irq();
    env.chan.train_time = length;
    retrains_seen = env.chan.retrains;
    fork
      if (who != 1) env.apb[0].write(PAL_REG_CTRL, 1 << PAL_CTRL_RETRAIN_BIT);
      if (who != 0) env.apb[1].write(PAL_REG_CTRL, 1 << PAL_CTRL_RETRAIN_BIT);
    join
    while (env.chan.retrains == retrains_seen) cycles(1);
    while (env.chan.training) cycles(1);
    wait_both_active();
    want[0] = (who == 1);
    want[1] = (who == 0);
    check_link_down(label, want);
  endtask

  virtual task body();
    int lengths[3] = '{1, 10, 40};
    int state[SIDES];
    bit want[SIDES];
    for (int s = 0; s < SIDES; s++) begin
      if (!env.regs[s].randomize() with {irq_enable == (1 << PAL_IRQ_W) - 1;})
        fail("registers failed to randomize");
      env.apply_regs(s);
    end

    // Retrains on an idle link, so that both requests of a joint retrain
    // rise in the same cycle
    bring_up();
    for (int who = 0; who < 3; who++) foreach (lengths[i]) one_retrain(who, lengths[i]);

    // A fall in INIT, with a channel of 40 cycles so the handshake is slow
    progress("restarting both bridges with a 40-cycle channel");
    env.chan.set_link(0);
    for (int s = 0; s < SIDES; s++) env.chan.set_delay(s, 40);
    fork
      reset_side(0, 20, 0);
      reset_side(1, 20, 0);
    join
    for (int s = 0; s < SIDES; s++) begin
      if (!env.regs[s].randomize() with {irq_enable == (1 << PAL_IRQ_W) - 1;})
        fail("registers failed to randomize");
      env.apply_regs(s);
    end
    cycles(100);
    env.chan.set_link(1);
    wait_model_state(0, M_INIT, 400);
    wait_model_state(1, M_INIT, 400);
    cycles(20);
    for (int s = 0; s < SIDES; s++) env.apb[s].link_state(state[s]);
    progress($sformatf("A in state %0d, B in state %0d; dropping the link", state[0], state[1]));
    if (state[0] != PAL_LK_INIT || state[1] != PAL_LK_INIT)
      fail("the bridges were not both in INIT when the link fell");
    env.chan.link_loss(30);
    want = '{1, 1};
    check_link_down("link fall in INIT", want);
    wait_both_active();
    for (int s = 0; s < SIDES; s++) env.chan.set_delay(s, CHAN_DELAY);
    load(0, 30, 4);
    load(1, 30, 4);
    cycles(1000);
    drain();
  endtask
endclass

// Forty software re-inits of A under traffic, with one-way delays of 15 to
// 17 cycles drawn before each, so that B's INIT_ACK meets A's INIT slot
class pal_test_init_in_active extends pal_test_base;
  localparam int REINITS = 40;

  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_PEER_FLUSH};
  endfunction

  virtual task body();
    int strays;
    load(0, 60, 4);
    load(1, 60, 4);
    cycles(1000);
    for (int k = 0; k < REINITS; k++) begin
      int delay_ab;
      int delay_ba;
      delay_ab = 15 + $urandom_range(2);
      delay_ba = 15 + $urandom_range(2);
      env.chan.set_delay(0, delay_ab);
      env.chan.set_delay(1, delay_ba);
      cycles(100 + $urandom_range(31));
      strays = env.chan.init_after_active[0];
      sw_reinit(0);
      wait_both_active(HANDSHAKE_MAX + 400);
      cycles(200);
      if (env.chan.init_after_active[0] != strays)
        fail($sformatf("re-init %0d (delays %0d and %0d): A sent INIT in ACTIVE", k, delay_ab,
                       delay_ba));
    end
    progress($sformatf("%0d re-inits of A, both bridges ACTIVE after each", REINITS));
    for (int s = 0; s < SIDES; s++) env.chan.set_delay(s, CHAN_DELAY);
    check_tags();
    drain();
  endtask
endclass

// A reset for 100 cycles under load with a 13-cycle channel, so that the
// handshake completes while B's flush still runs
class pal_test_flush_ack_range extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_PEER_FLUSH};
  endfunction

  virtual task body();
    bit [31:0] status;
    int naks_before;
    int naks_after;
    int hdr_before;
    int hdr_after;
    int rewinds;
    int polls;
    bit active_in_flush;
    for (int s = 0; s < SIDES; s++) env.chan.set_delay(s, 13);
    cycles(20);
    bring_up();
    load(0, 60, 4);
    load(1, 60, 4);
    cycles(2000);
    reset_side(0, 100, 0);

    // Wait for B's NAK of the flit that the reset cut short
    while (env.model[1].nak_wanted > 0) cycles(1);
    env.apb[1].read_counter(PAL_CNT_NAK_SENT, naks_before);
    env.apb[1].read_counter(PAL_CNT_HDR_ERR, hdr_before);

    // Watch B's flush from A's INIT on
    while (env.model[1].state == M_ACTIVE) cycles(1);
    polls = 0;
    active_in_flush = 0;
    do begin
      env.apb[1].read(PAL_REG_STATUS, status);
      polls++;
      if (status[PAL_STATUS_FLUSH_BIT] && status[PAL_STATUS_STATE_LSB+:3] == PAL_LK_ACTIVE)
        active_in_flush = 1;
    end while ((status[PAL_STATUS_FLUSH_BIT] || polls < 3) && polls < 200);
    progress($sformatf(
             "B's flush ended after %0d status reads, B ACTIVE during it: %0d",
             polls,
             active_in_flush
             ));
    if (!active_in_flush) fail("the handshake did not complete while B's flush ran");
    wait_both_active();
    cycles(500);

    // The new session's flits pass B's checks
    env.apb[1].read_counter(PAL_CNT_NAK_SENT, naks_after);
    env.apb[1].read_counter(PAL_CNT_HDR_ERR, hdr_after);
    env.apb[0].read_counter(PAL_CNT_REWIND, rewinds);
    progress($sformatf(
             "B HDR_ERR %0d to %0d, NAK_SENT %0d to %0d; A REWIND %0d since its reset",
             hdr_before,
             hdr_after,
             naks_before,
             naks_after,
             rewinds
             ));
    if (hdr_after != hdr_before) fail($sformatf("B counted %0d HDR_ERR", hdr_after - hdr_before));
    if (naks_after != naks_before) fail($sformatf("B sent %0d NAKs", naks_after - naks_before));
    if (rewinds != 0) fail($sformatf("A rewound %0d times", rewinds));
    for (int s = 0; s < SIDES; s++) env.chan.set_delay(s, CHAN_DELAY);
    drain();
    check_counters(1, 0, 1);
  endtask
endclass

// CTRL.REINIT written again while the flush of a software re-init runs,
// and while the flush of a peer's INIT runs
class pal_test_reinit_in_flush extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_PEER_FLUSH};
  endfunction

  // Read TAGS.OWN of a side
  task own_tag(int s, output int tag);
    bit [31:0] data;
    env.apb[s].read(PAL_REG_TAGS, data);
    tag = data[PAL_TAG_W-1:0];
  endtask

  // Fill A's window, so that the next flush of A walks many descriptors
  task hold_acks();
    void'(inject(1, ERR_DROP, PICK_NORMAL, -1));
    cycles(400);
  endtask

  // Write CTRL.REINIT of A while STATUS.FLUSH reads 1, then read FLUSH again
  task reinit_during_flush(string label);
    bit [31:0] status;
    int reads;
    reads = 0;
    do begin
      env.apb[0].read(PAL_REG_STATUS, status);
      reads++;
    end while (!status[PAL_STATUS_FLUSH_BIT] && reads < 10);
    if (!status[PAL_STATUS_FLUSH_BIT]) begin
      fail($sformatf("%s: STATUS.FLUSH of A never read 1 (STATUS %08h)", label, status));
      return;
    end
    env.apb[0].write(PAL_REG_CTRL, 1 << PAL_CTRL_REINIT_BIT);
    env.apb[0].read(PAL_REG_STATUS, status);
    progress($sformatf("%s: CTRL.REINIT written during the flush, then STATUS %08h", label, status
             ));
    if (!status[PAL_STATUS_FLUSH_BIT])
      fail($sformatf("%s: A's flush had ended when the write was read back", label));
  endtask

  task check_one_tag(string label, int tag_before);
    int after;
    wait_both_active();
    cycles(200);
    own_tag(0, after);
    progress($sformatf("%s: A's own tag %0d before, %0d after", label, tag_before, after));
    if (after != tag_before + 1)
      fail($sformatf("%s: A's own tag went from %0d to %0d, expected one new tag", label, tag_before,
                     after));
    check_tags();
  endtask

  virtual task body();
    int tag_before;
    longint start;
    load(0, 80, 4);
    load(1, 60, 4);
    cycles(1000);

    // Software re-init, then a second write during its flush
    hold_acks();
    own_tag(0, tag_before);
    sw_reinit(0);
    reinit_during_flush("software re-init");
    clear_damage(1);
    check_one_tag("software re-init", tag_before);
    cycles(1000);

    // Re-init of B, so that A flushes on B's INIT, then a write at A
    hold_acks();
    own_tag(0, tag_before);
    sw_reinit(1);
    start = now();
    while (env.model[0].state == M_ACTIVE && now() - start < 400) cycles(1);
    reinit_during_flush("peer INIT");
    clear_damage(1);
    check_one_tag("peer INIT", tag_before);
    cycles(1000);
    drain();
  endtask
endclass

// A re-inited by software under 60% load both ways, and CTRL.REINIT of B
// written to take effect at an edge from the last beat of A's INIT at B's
// receive port to seven cycles later
class pal_test_reinit_at_init extends pal_test_base;
  localparam int OFFSETS = 8;
  localparam int STALE = 12;

  // INIT and INIT_ACK flits that B starts, and the INITs that reach B's
  // receive port: edge of the first beat and header
  bit watching;
  string order[OFFSETS];
  longint sent_edge[$];
  bit [31:0] sent_header[$];
  longint arrive_edge[$];
  bit [31:0] arrive_header[$];

  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_PEER_FLUSH};
  endfunction

  function bit init_kind(bit [31:0] header);
    return header[PAL_HDR_SLOTS_LSB+:4] == 0 && (header[PAL_HDR_CLASS_LSB+:3] == PAL_CTRL_INIT ||
                                                 header[PAL_HDR_CLASS_LSB+:3] == PAL_CTRL_INIT_ACK);
  endfunction

  function string describe(bit [31:0] header);
    if (header[PAL_HDR_CLASS_LSB+:3] == PAL_CTRL_INIT)
      return $sformatf("INIT(%0d)", header[PAL_HDR_SEQ_LSB+:PAL_TAG_W]);
    return $sformatf("INIT_ACK(%0d, echo %0d)", header[PAL_HDR_SEQ_LSB+:PAL_TAG_W],
                     header[PAL_HDR_ACK_LSB+:PAL_TAG_W]);
  endfunction

  task watch_b();
    virtual pal_phy_if vif;
    vif = env.chan.vif[1];
    forever begin
      @(posedge env.clk_vif.clk);
      if (!watching) continue;
      if (vif.link_up && vif.tx_valid && vif.tx_start && init_kind(vif.tx_data[31:0])) begin
        sent_edge.push_back(now());
        sent_header.push_back(vif.tx_data[31:0]);
      end
      if (vif.link_up && vif.rx_valid && vif.rx_start && init_kind(vif.rx_data[31:0]) &&
          vif.rx_data[PAL_HDR_CLASS_LSB+:3] == PAL_CTRL_INIT) begin
        arrive_edge.push_back(now());
        arrive_header.push_back(vif.rx_data[31:0]);
      end
    end
  endtask

  task read_tags(int s, output bit [31:0] tags);
    env.apb[s].read(PAL_REG_TAGS, tags);
  endtask

  task one_collision(int offset);
    bit [31:0] tags_before[SIDES];
    bit [31:0] tags_after[SIDES];
    bit [31:0] tags_early;
    bit [31:0] irq;
    bit [PAL_TAG_W-1:0] peer;
    bit [PAL_TAG_W-1:0] own;
    longint last;
    longint target;
    longint answer;
    int grown;
    string label;
    string flits;
    string kind;
    for (int s = 0; s < SIDES; s++) read_tags(s, tags_before[s]);
    env.apb[1].write(PAL_REG_IRQ_STATUS, (1 << PAL_IRQ_W) - 1);
    sent_edge.delete();
    sent_header.delete();
    arrive_edge.delete();
    arrive_header.delete();
    watching = 1;
    label = $sformatf("offset %0d", offset);
    fork
      sw_reinit(0);
      begin
        virtual pal_phy_if vif;
        longint start;
        bit arrived;
        vif = env.chan.vif[1];
        start = now();
        do begin
          cycles(1);
          arrived = vif.link_up && vif.rx_valid && vif.rx_start &&
              vif.rx_data[PAL_HDR_SLOTS_LSB+:4] == 0 &&
              vif.rx_data[PAL_HDR_CLASS_LSB+:3] == PAL_CTRL_INIT;
        end while (!arrived && now() - start < 400);
        if (!arrived) begin
          fail($sformatf("%s: no INIT from A reached B within 400 cycles", label));
          last = now();
        end else begin
          // Queue B's write at the negedge before its setup edge, so that
          // its access phase ends at edge target
          last = now() + PAL_FLIT_BEATS - 1;
          target = last + offset;
          while (now() < target - 3) cycles(1);
          @(negedge env.clk_vif.clk);
          env.software_reinit(1);
          if (env.apb[1].last_start != target - 2)
            fail($sformatf("%s: B's write started its setup at edge %0d, wanted %0d", label,
                           env.apb[1].last_start, target - 2));

          // TAGS of B before A's next INIT can arrive
          while (now() < last + STALE + 1) cycles(1);
          @(negedge env.clk_vif.clk);
          read_tags(1, tags_early);
        end
      end
    join
    wait_both_active(HANDSHAKE_MAX + 400);
    cycles(100);
    watching = 0;
    for (int s = 0; s < SIDES; s++) read_tags(s, tags_after[s]);
    env.apb[1].read(PAL_REG_IRQ_STATUS, irq);
    if (arrive_edge.size() == 0) return;

    // Summary of the episode
    peer = arrive_header[0][PAL_HDR_SEQ_LSB+:PAL_TAG_W];
    own = tags_before[1][PAL_TAG_W-1:0] + 1;
    grown = PAL_TAG_W'(tags_after[1][PAL_TAG_W-1:0] - tags_before[1][PAL_TAG_W-1:0]);
    flits = "";
    foreach (sent_edge[i])
      flits = {flits, $sformatf(" %s at %0d", describe(sent_header[i]), sent_edge[i] - last)};
    progress($sformatf(
             "%s: A's INIT(%0d) last beat at B at %0d, B's write at %0d; B's own tag %0d to %0d, PEER_INIT %0d, TAGS %0d cycles after the INIT: own %0d peer %0d valid %0d; B sent%s",
             label, peer, last, target, tags_before[1][PAL_TAG_W-1:0],
             tags_after[1][PAL_TAG_W-1:0], irq[PAL_IRQ_PEER_INIT_BIT], STALE + 1,
             tags_early[PAL_TAG_W-1:0], tags_early[16+:PAL_TAG_W], tags_early[31], flits));

    // Order at B of the write and the use of the INIT
    if (!irq[PAL_IRQ_PEER_INIT_BIT] && sent_header.size() > 0 &&
        sent_header[0][PAL_HDR_CLASS_LSB+:3] == PAL_CTRL_INIT && tags_early[31] &&
        tags_early[16+:PAL_TAG_W] == peer)
      order[offset] = "write first";
    else if (irq[PAL_IRQ_PEER_INIT_BIT] && sent_header.size() > 0 &&
             sent_header[0][PAL_HDR_CLASS_LSB+:3] == PAL_CTRL_INIT_ACK)
      order[offset] = "INIT first";
    else order[offset] = "same edge";
    progress($sformatf("%s: %s", label, order[offset]));
    kind = order[offset] == "same edge" ? "re-init and INIT in one cycle" : "re-init near INIT";

    if (PAL_TAG_W'(tags_after[0][PAL_TAG_W-1:0] - tags_before[0][PAL_TAG_W-1:0]) != 1)
      fail($sformatf("%s: A's own tag went from %0d to %0d, expected one new tag", label,
                     tags_before[0][PAL_TAG_W-1:0], tags_after[0][PAL_TAG_W-1:0]),
           kind);
    check_tags();

    // A write after the flush of an INIT taken in ACTIVE has ended is a
    // second re-init
    if (grown == 2 && irq[PAL_IRQ_PEER_INIT_BIT]) begin
      progress($sformatf("%s: B's write came after its flush had ended, a second re-init", label));
      return;
    end
    if (grown != 1) begin
      fail($sformatf("%s: B's own tag went from %0d to %0d, expected one new tag", label,
                     tags_before[1][PAL_TAG_W-1:0], tags_after[1][PAL_TAG_W-1:0]), kind);
      return;
    end

    // The peer tag is recorded at once
    if (!tags_early[31] || tags_early[16+:PAL_TAG_W] != peer || tags_early[PAL_TAG_W-1:0] != own)
      fail($sformatf(
           "%s: TAGS of B %0d cycles after the last beat of A's INIT(%0d): own %0d peer %0d valid %0d, expected own %0d peer %0d valid 1",
           label, STALE + 1, peer, tags_early[PAL_TAG_W-1:0], tags_early[16+:PAL_TAG_W],
           tags_early[31], own, peer), kind);

    // Past the stale window B answers INIT_ACK(own, peer), never INIT. The
    // first flit after a re-init that came before B used the INIT was
    // formed on entry to INIT, so it may be an INIT.
    answer = -1;
    foreach (sent_edge[i]) begin
      bit [31:0] header;
      header = sent_header[i];
      if (answer < 0 && header[PAL_HDR_CLASS_LSB+:3] == PAL_CTRL_INIT_ACK &&
          header[PAL_HDR_ACK_LSB+:PAL_TAG_W] == peer)
        answer = sent_edge[i];
      if (!(i == 0 && order[offset] == "write first") && sent_edge[i] > last + STALE &&
          (header[PAL_HDR_CLASS_LSB+:3] != PAL_CTRL_INIT_ACK ||
           header[PAL_HDR_SEQ_LSB+:PAL_TAG_W] != own || header[PAL_HDR_ACK_LSB+:PAL_TAG_W] != peer))
        fail($sformatf("%s: B sent %s %0d cycles after the last beat of A's INIT(%0d), expected INIT_ACK(%0d, echo %0d)",
                       label, describe(header), sent_edge[i] - last, peer, own, peer),
             kind);
    end

    // The answer goes at once or in the next INIT period, not after A's next INIT
    if (answer < 0)
      fail($sformatf("%s: B never answered A's INIT(%0d) with INIT_ACK", label, peer),
           kind);
    else if (answer > last + STALE + PAL_INIT_PERIOD)
      fail($sformatf("%s: B's INIT_ACK echoing %0d started %0d cycles after the last beat of A's INIT, limit %0d",
                     label, peer, answer - last, STALE + PAL_INIT_PERIOD), kind);
  endtask

  // The sweep must hold a write before B's use of the INIT and one after it
  function void report_sweep();
    int last_write;
    int first_init;
    last_write = -1;
    first_init = OFFSETS;
    foreach (order[i]) begin
      if (order[i] == "write first") last_write = i;
      if (order[i] == "INIT first" && first_init == OFFSETS) first_init = i;
    end
    if (last_write < 0 || first_init == OFFSETS || last_write > first_init) begin
      fail($sformatf("the offsets do not span B's use of A's INIT (last write first %0d, first INIT first %0d)",
                     last_write, first_init), "offset sweep");
      return;
    end
    if (first_init - last_write == 2)
      progress($sformatf("the write at offset %0d met B's use of A's INIT at the same edge",
                         last_write + 1));
    else if (first_init - last_write > 2)
      progress($sformatf("the writes at offsets %0d to %0d met B's use of A's INIT at the same edge",
                         last_write + 1, first_init - 1));
    else
      progress($sformatf("the write at offset %0d met B's use of A's INIT at the same edge or followed it",
                         first_init));
  endfunction

  virtual task body();
    fork
      watch_b();
    join_none
    load(0, 60, 4);
    load(1, 60, 4);
    cycles(1000);
    for (int offset = 0; offset < OFFSETS; offset++) begin
      one_collision(offset);
      cycles(1500);
    end
    report_sweep();
    drain();
  endtask
endclass
