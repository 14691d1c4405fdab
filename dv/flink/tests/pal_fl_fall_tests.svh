// Link falls at a bound flit, and flushes that meet a re-init or a fall

// A NAK and an ack change bound into a flit that a link fall mutes
class fl_test_fall_nak_ack extends fl_test_linkup;
  localparam int EPISODES = 24;
  localparam int WATCH = 300;
  int muted_naks;
  int pending_acks;

  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
  endfunction

  // Whether port s started a data or control flit in cycle c
  function bit sent_at(int s, longint c);
    for (int i = 0; i < env.phy.sent[s].size(); i++)
    if (env.phy.sent[s][i].start == c && env.phy.sent[s][i].hdr.ftype <= PAL_FL_TYPE_CTRL) return 1;
    return 0;
  endfunction

  // First cycle in which port s started data flit seq, at or after cycle c
  function longint data_start(int s, int seq, longint c);
    for (int i = first_from(s, c); i < env.phy.sent[s].size(); i++)
    if (env.phy.sent[s][i].hdr.ftype == PAL_FL_TYPE_DATA && env.phy.sent[s][i].hdr.seq == 10'(seq))
      return env.phy.sent[s][i].start;
    return -1;
  endfunction

  // Block x holds a hole at m and another at m + 2, both NAKed, while its E
  // steps over the flits that a replay released. The link falls k cycles
  // after the first beat of the flit carrying the NAK of m, for length
  // cycles. The flit bound six cycles after that one carries the NAK of m + 2.
  task episode(int x, int k, int length);
    int y;
    int n;
    int m;
    int index;
    string label;
    fl_pick first;
    fl_pick holes[2];
    longint start;
    longint fall;
    longint up_before;
    longint up;
    longint e_fall;
    longint last_ack;
    longint first_ack;
    longint nak_late;
    bit certain;
    bit muted;
    bit ack_pending;
    bit [31:0] base[2][PAL_FL_COUNTERS];
    longint model_base[2][PAL_FL_COUNTERS];
    y = 1 - x;
    label = $sformatf("%s, fall %0d cycles after the NAK flit, %0d low", env.model.names[x], k, length);

    // Read the counters at the quiet start
    for (int s = 0; s < 2; s++) begin
      env.sb.read_counters(s);
      base[s] = env.sb.last_counters[s];
      model_base[s] = env.model.side[s].cnt;
    end
    env.load(1);
    env.cycles(200);

    // Lose one flit of y, so that x holds the flits behind it until the replay
    n = seq_ahead(y, 4);
    first = new(MATCH_SEQ, n, 1, ERR_UNCORR);
    env.phy.add_pick(y, first);
    wait_picked(first, 400);

    // Lose the first and third new flits after the replay
    index = env.phy.sent[y].size();
    m = -1;
    for (int c = 0; c < 600 && m < 0; c++) begin
      env.cycles(1);
      for (; index < env.phy.sent[y].size(); index++)
      if (env.phy.sent[y][index].hdr.ftype == PAL_FL_TYPE_DATA && env.phy.sent[y][index].hdr.seq == 10'(n))
        m = env.phy.tx_next[y];
    end
    if (m < 0) begin
      env.model.fail(y, $sformatf("%s: flit %0d was never sent again", label, n));
      return;
    end
    holes[0] = new(MATCH_SEQ, m, 1, ERR_UNCORR);
    holes[1] = new(MATCH_SEQ, (m + 2) % 1024, 1, ERR_UNCORR);
    env.phy.add_pick(y, holes[0]);
    env.phy.add_pick(y, holes[1]);

    // Wait for the NAK of m at x's port, then drop the link
    index = env.phy.sent[x].size();
    start = -1;
    for (int c = 0; c < 600 && start < 0; c++) begin
      env.cycles(1);
      for (; index < env.phy.sent[x].size(); index++) begin
        hdr_t h;
        h = env.phy.sent[x][index].hdr;
        if (h.ftype <= PAL_FL_TYPE_CTRL && h.nak == PAL_FL_NAK_SEL && h.nak_first == 10'(m))
          start = env.phy.sent[x][index].start;
      end
    end
    if (start < 0 || env.cycle != start + 3) begin
      env.model.fail(x, $sformatf("%s: no NAK of flit %0d seen at its last beat", label, m));
      return;
    end
    env.cycles(k - 5);
    up_before = env.phy.linkup_cycle;
    env.phy.link_drop(length);
    fall = start + k;

    // Note x's E as the fall is sampled
    while (env.model.model_time < fall) env.cycles(1);
    e_fall = env.model.side[x].e_abs;
    wait_link_up(up_before, 200, up);
    if (env.phy.linkdown_cycle != fall || up == up_before) begin
      env.model.fail(x, $sformatf("%s: link low from %0d, up at %0d, expected low from %0d", label,
                                  env.phy.linkdown_cycle, up, fall));
      return;
    end
    env.cycles(WATCH);

    // Expect SNAK_SENT to count the muted flit bound at start + 6 when x
    // bound a flit every four cycles and the flits after both holes left y
    // eight cycles apart. The NAK of m + 2 then entered the queue eight
    // cycles after the NAK of m, in time for that boundary.
    muted = k % 4 == 2 || k % 4 == 3;
    certain = 1;
    if (k == 6 || k == 7) begin
      longint after[2];
      after[0] = data_start(y, (m + 1) % 1024, start - 200);
      after[1] = data_start(y, (m + 3) % 1024, start - 200);
      certain = sent_at(x, start - 4) && sent_at(x, start + 4) && after[0] >= 0 &&
          after[1] == after[0] + 8;
      if (certain) env.model.side[x].cnt[PAL_FL_CNT_SNAK_SENT]++;
      else env.model.side[x].slack_hi[PAL_FL_CNT_SNAK_SENT]++;
      if (certain) muted_naks++;
    end

    // Find the acks and NAKs sent around the fall
    last_ack = -1;
    first_ack = -1;
    nak_late = -1;
    for (int i = 0; i < env.phy.sent[x].size(); i++) begin
      hdr_t h;
      h = env.phy.sent[x][i].hdr;
      if (h.ftype > PAL_FL_TYPE_CTRL || env.phy.sent[x][i].start < start - 200) continue;
      if (env.phy.sent[x][i].start <= fall) last_ack = h.ack;
      else begin
        if (first_ack < 0) first_ack = h.ack;
        if (h.nak == PAL_FL_NAK_SEL && (h.nak_first == 10'(m) || h.nak_first == 10'(m + 2)))
          nak_late = env.phy.sent[x][i].start;
      end
    end
    ack_pending = ((e_fall - 1 - last_ack) & 10'h3FF) inside {[1 : 128]};
    if (ack_pending && muted) pending_acks++;
    $display("%s: NAK of %0d leaves at %0d, link low at %0d, up at %0d, %s flit%s, ack %0d before the fall with E %0d, %0d after",
             label, m, start, fall, up, muted ? "a muted" : "no muted",
             muted && k < 10 ? $sformatf(" %s the NAK of %0d", certain ? "with" : "perhaps with", (m + 2) % 1024) : "",
             last_ack, e_fall % 1024, first_ack);

    // Check that no muted flit leaves late and no NAK of either hole leaves after link-up
    for (int s = 0; s < 2; s++) begin
      int i;
      i = first_from(s, fall + 1);
      if (i < env.phy.sent[s].size() && env.phy.sent[s][i].start <= up + 2)
        env.model.fail(s, $sformatf("%s: a flit started at %0d, after the fall at %0d and before link-up at %0d",
                                    label, env.phy.sent[s][i].start, fall, up));
    end
    if (nak_late >= 0)
      env.model.fail(x, $sformatf("%s: a NAK of flit %0d or %0d left at %0d, after link-up at %0d",
                                  label, m, m + 2, nak_late, up));

    // Check that the first flit after link-up carries a newer ack
    if (ack_pending && (first_ack < 0 || ((first_ack - last_ack) & 10'h3FF) == 0))
      env.model.fail(x, $sformatf("%s: E was %0d at the fall but the first flit after link-up acks %0d, as before the fall",
                                  label, e_fall % 1024, first_ack));

    env.drain();

    // Take back the model's slack for a muted flit counted again as a
    // replay, because a flit that never left is not counted
    for (int s = 0; s < 2; s++)
    if (env.model.side[s].slack_hi[PAL_FL_CNT_REPLAYED] > 0)
      env.model.side[s].slack_hi[PAL_FL_CNT_REPLAYED]--;

    // Compare this episode's NAKs sent at x and replays at both ends
    for (int s = 0; s < 2; s++) begin
      env.sb.read_counters(s);
      for (int i = 0; i < PAL_FL_COUNTERS; i++) begin
        longint seen;
        longint want;
        if (!(i == PAL_FL_CNT_REPLAYED || (i == PAL_FL_CNT_SNAK_SENT && s == x))) continue;
        seen = env.sb.last_counters[s][i] - base[s][i];
        want = env.model.side[s].cnt[i] - model_base[s][i];
        if (seen != want && !(i == PAL_FL_CNT_SNAK_SENT && !certain && seen == want + 1))
          env.model.fail(s, $sformatf("%s: %s grew by %0d, expected %0d", label,
                                      env.sb.counter_names[i], seen, want));
      end
      env.sb.check_counters(s);
    end
  endtask

  virtual task body();
    run_for(500);
    env.drain();
    env.progress("link falls of 1 to 3 cycles at every phase of the flits after a NAK");
    for (int i = 0; i < EPISODES; i++) episode((i / 8) % 2, 5 + i % 8, 1 + i % 3);
    env.progress($sformatf("%0d falls muted a flit carrying a NAK, %0d a flit with a changed ack",
                           muted_naks, pending_acks));
    if (muted_naks == 0)
      env.model.fail(0, "no fall muted a flit that surely carried a NAK, so the case was not reached");
    if (pending_acks == 0)
      env.model.fail(0, "no fall muted a flit with a changed ack, so the case was not reached");
  endtask
endclass

// A peer INIT that passes at B in the cycle in which B's CTRL.REINIT takes effect
class fl_test_reinit_peer_init extends fl_test_linkup;
  int offsets[$];
  int exact;

  function new(fl_env env, string name);
    super.new(env, name);
    offsets = '{-2, -1, 0, 1, 2, 0, -1, 1, 0, 2, -2, 0};
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{60, 60};
  endfunction

  // A re-inits, and B's own re-init takes effect offset cycles after A's
  // first INIT passes at B
  task trial(int offset);
    string label;
    bit [9:0] tag_a;
    bit [9:0] tag_b;
    bit [31:0] tags;
    longint last;
    longint pass;
    longint write;
    longint answer;
    longint bound;
    int index;
    sent_t first;
    sent_t reply;
    bit got_first;
    bit got_reply;
    label = $sformatf("B's re-init %0d cycles after A's INIT passes", offset);
    tag_a = env.model.side[0].tag + 10'd1;
    tag_b = env.model.side[1].tag;

    // Wait for A's first INIT at B's port
    env.apb[0].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_REINIT_BIT);
    wait_init(1, tag_a, 400, last);
    if (last < 0) begin
      env.model.fail(1, $sformatf("%s: A's INIT with tag %0d never reached B", label, tag_a));
      return;
    end
    pass = last + fl_model::PASS_DELAY;

    // Start B's write so that its access phase ends at pass + offset
    index = env.phy.sent[1].size();
    env.cycles(2 + offset);
    fork
      env.apb[1].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_REINIT_BIT);
    join_none
    env.cycles(80);
    write = env.apb[1].done_cycle;
    if (write != pass + offset) begin
      env.model.fail(1, $sformatf("%s: the write took effect at %0d, expected %0d", label, write,
                                  pass + offset));
      return;
    end

    // Find B's first INIT or INIT_ACK after the write, and its first INIT_ACK
    got_first = 0;
    got_reply = 0;
    for (int i = index; i < env.phy.sent[1].size(); i++) begin
      sent_t f;
      f = env.phy.sent[1][i];
      if (f.start <= write || f.hdr.ftype < PAL_FL_TYPE_INIT) continue;
      if (!got_first) first = f;
      got_first = 1;
      if (!got_reply && f.hdr.ftype == PAL_FL_TYPE_INIT_ACK) begin
        reply = f;
        got_reply = 1;
      end
    end
    answer = got_reply ? reply.start : -1;
    $display("%s: INIT %0d passes at %0d, write at %0d, B sends %s tag %0d first at %0d, INIT_ACK at %0d",
             label, tag_a, pass, write, got_first ? (first.hdr.ftype == PAL_FL_TYPE_INIT ? "INIT" : "INIT_ACK") : "nothing",
             got_first ? first.hdr.tag : 0, got_first ? first.start : 0, answer);

    // Check for one new tag and an INIT_ACK at the next boundary, well
    // before A's next INIT
    if (offset <= 0) begin
      bound = offset == 0 ? write + 8 : pass + 12;
      if (!got_reply || reply.hdr.tag != tag_b + 10'd1 || reply.hdr.echo != tag_a ||
          reply.hdr.seq[0] != 1'b0 || reply.start > bound)
        env.model.fail(1, $sformatf("%s: expected INIT_ACK(%0d, %0d, 0) from B by cycle %0d, got %s",
                                    label, tag_b + 10'd1, tag_a, bound,
                                    got_reply ? $sformatf("INIT_ACK(%0d, %0d, %0d) at %0d", reply.hdr.tag,
                                                          reply.hdr.echo, reply.hdr.seq[0], reply.start) : "none"));
      if (offset == 0 && got_first && first.hdr.ftype != PAL_FL_TYPE_INIT_ACK)
        env.model.fail(1, $sformatf("%s: B sent INIT(%0d) at %0d ahead of its INIT_ACK", label,
                                    first.hdr.tag, first.start));
      if (offset == 0) exact++;
    end

    // Check that both ends are back in one session with the model's tags
    env.wait_both_active();
    env.cycles(fl_model::LAG + 8);
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read(PAL_FL_REG_TAGS, tags);
      if (tags != env.model.reg_value(s, PAL_FL_REG_TAGS))
        env.model.fail(s, $sformatf("%s: TAGS %08h, the model expects %08h", label, tags,
                                    env.model.reg_value(s, PAL_FL_REG_TAGS)));
    end
    env.apb[1].read(PAL_FL_REG_TAGS, tags);
    if (offset <= 0 && tags[9:0] != tag_b + 10'd1)
      env.model.fail(1, $sformatf("%s: B's tag is %0d, expected one new tag, %0d", label, tags[9:0],
                                  tag_b + 10'd1));
    env.cycles(300);
  endtask

  virtual task body();
    run_for(1000);
    env.progress("A re-inits, and B's re-init meets A's INIT at offsets of -2 to 2 cycles");
    foreach (offsets[i]) trial(offsets[i]);
    env.drain();
    if (exact == 0) env.model.fail(1, "no re-init met the INIT in its cycle, so the case was not reached");
  endtask
endclass

// A link fall mutes the only control flit that carries B's new ack
class fl_test_fall_ack_muted extends fl_test_linkup;
  localparam int GAP = 40;
  localparam int UP_BOUND = 8;
  int offsets[$];
  int lengths[$];
  int muted;
  int missed;
  int carried;

  function new(fl_env env, string name);
    super.new(env, name);
    offsets = '{-2, -1, -2, -1, -2, -1, -8, -5, -3, -3, 0, 1, 3, 20, 70, -1, -2};
    lengths = '{1, 1, 2, 2, 3, 3, 3, 1, 3, 1, 1, 2, 3, 2, 1, 1, 3};
  endfunction

  // B sends no data, so its acks reach A in control flits alone
  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{0, 0};
    env.cfg.ack_bound = 20;
    env.cfg.refresh = 200;
  endfunction

  // Start of the next control flit that B sends with this ack, or -1
  task wait_ack_flit(bit [9:0] ack, int max_cycles, output longint start);
    start = -1;
    for (int n = 0; n < max_cycles && start < 0; n++) begin
      env.cycles(1);
      if (env.phy.tx_hdr_cycle[1] == env.cycle && env.phy.tx_hdr[1].ftype == PAL_FL_TYPE_CTRL &&
          env.phy.tx_hdr[1].ack == ack)
        start = env.phy.tx_hdr_start[1];
    end
  endtask

  // Index of B's first data or control flit that starts after cycle c, or
  // -1 when none has started by max_cycles from now
  task wait_b_flit(longint c, int max_cycles, output int index);
    for (int n = 0; n <= max_cycles; n++) begin
      index = first_from(1, c + 1);
      for (; index < env.phy.sent[1].size(); index++)
      if (env.phy.sent[1][index].hdr.ftype <= PAL_FL_TYPE_CTRL) return;
      env.cycles(1);
    end
    index = -1;
  endtask

  // A sends one flit, and the delay from its last beat at B to the start of
  // B's control flit that acks it is measured. Three more flits follow gap
  // cycles later, and B's control flit for them is due the same delay after
  // the first one's last beat. The link falls offset cycles from that start.
  task trial(int offset, int length, int gap);
    string label;
    string kind;
    longint base;
    longint lead_last;
    longint lead_start;
    longint delay;
    longint last;
    longint predicted;
    longint fall;
    longint up_before;
    longint up;
    longint since;
    longint low;
    longint high;
    longint arrived;
    longint dup[2];
    longint replayed[2];
    longint resent;
    bit [9:0] ack;
    bit [31:0] tx_seq;
    bit pending;
    bit used_before;
    int index;
    sent_t first;
    label = $sformatf("fall at S %s %0d for %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset,
                      length);

    // Time B's ack of a single flit
    wait_quiet(0, 3000);
    read_counter(1, PAL_FL_CNT_DUP, dup[0]);
    read_counter(0, PAL_FL_CNT_REPLAYED, replayed[0]);
    base = env.model.side[0].next_abs;
    env.drv[0].push(good_frame());
    wait_data(1, 1, int'(base % 1024), 200, lead_last);
    wait_ack_flit(10'(base), 200, lead_start);
    if (lead_last < 0 || lead_start < 0) begin
      env.model.fail(1, $sformatf("%s: B sent no control flit acking flit %0d, so the case was not reached",
                                  label, base % 1024));
      return;
    end
    index = first_from(1, lead_start) - 1;
    if (index >= 0 && env.phy.sent[1][index].start > lead_start - 8) begin
      env.model.fail(1, $sformatf("%s: B's flit at %0d may have delayed its ack at %0d, so the delay is unsure",
                                  label, env.phy.sent[1][index].start, lead_start));
      return;
    end
    delay = lead_start - lead_last;

    // Send three flits and place the fall against B's next control flit
    while (env.cycle < lead_start + gap) env.cycles(1);
    for (int k = 0; k < 3; k++) env.drv[0].push(good_frame());
    wait_data(1, 1, int'((base + 1) % 1024), 200, last);
    predicted = last + delay;
    fall = predicted + offset;
    if (last < 0 || env.cycle > fall - 2) begin
      env.model.fail(1, $sformatf("%s: flit %0d reached B at %0d, too late for a fall at %0d", label,
                                  (base + 1) % 1024, last, fall));
      return;
    end
    while (env.cycle < fall - 2) env.cycles(1);
    up_before = env.phy.linkup_cycle;
    env.phy.link_drop(length);

    // Note B's ack, the cycle since which it waits for a flit and whether
    // A has used it, all at the edge that samples the fall
    while (env.model.model_time <= fall) env.cycles(1);
    ack = 10'(env.model.side[1].e_abs - 1);
    since = env.model.side[1].ack_since;
    used_before = env.model.side[0].oldest_abs == base + 4;
    wait_link_up(up_before, 200, up);
    low = env.phy.linkdown_cycle;
    if (low != fall || up != fall + length) begin
      env.model.fail(1, $sformatf("%s: link low from %0d to link-up at %0d, expected %0d to %0d", label,
                                  low, up, fall, fall + length));
      return;
    end
    if (ack != 10'(base + 3))
      env.model.fail(1, $sformatf("%s: the model gives B's ack at the fall as %0d, expected %0d", label,
                                  ack, 10'(base + 3)));

    // Classify the fall. A fall sampled in the cycle of the boundary or the
    // next mutes the flit, an earlier one comes before the boundary, and
    // from the cycle of the first beat on the flit has left.
    pending = offset < 0;
    if (offset < -2) kind = "before the boundary";
    else if (offset < 0) kind = "flit muted";
    else if (used_before) kind = "flit left and used by A";
    else kind = "flit left and lost on the wire";

    // Check on the wire that a muted or unbound flit shows no beat, and
    // that one that left started at S
    index = first_from(1, lead_start + 1);
    if (pending) begin
      for (int i = index; i < env.phy.sent[1].size(); i++)
      if (env.phy.sent[1][i].start <= up + 2)
        env.model.fail(1, $sformatf("%s: B started a flit at %0d, by two cycles after link-up at %0d",
                                    label, env.phy.sent[1][i].start, up));
      if (since < 0 || predicted < since + env.cfg.ack_bound || predicted > since + env.cfg.ack_bound + 4)
        env.model.fail(1, $sformatf("%s: the measured flit start %0d does not fit an ack pending since %0d",
                                    label, predicted, since));
    end else begin
      if (index >= env.phy.sent[1].size() || env.phy.sent[1][index].start != predicted ||
          env.phy.sent[1][index].hdr.ftype != PAL_FL_TYPE_CTRL || env.phy.sent[1][index].hdr.ack != ack)
        env.model.fail(1, $sformatf("%s: B's control flit with ack %0d did not start at %0d, so the case was not reached",
                                    label, ack, predicted));
      if (since >= 0)
        env.model.fail(1, $sformatf("%s: the model gives B's ack as pending since %0d after its flit left",
                                    label, since));
    end

    // Expect a pending ack at the first boundary after link-up, or with
    // ACK_BOUND when that ends later, and a carried one with REFRESH
    if (pending) begin
      low  = since + env.cfg.ack_bound > up + 3 ? since + env.cfg.ack_bound : up + 3;
      high = since + env.cfg.ack_bound + 4 > up + UP_BOUND ? since + env.cfg.ack_bound + 4 : up + UP_BOUND;
    end else begin
      low  = up + env.cfg.refresh;
      high = up + env.cfg.refresh + 4;
    end
    wait_b_flit(fall, int'(up + env.cfg.refresh + 40 - env.cycle), index);
    if (index < 0) begin
      env.model.fail(1, $sformatf("%s: B sent no flit after link-up at %0d, expected one from %0d to %0d",
                                  label, up, low, high));
      return;
    end
    first = env.phy.sent[1][index];
    $display("%s: %s, B acks %0d pending since %0d, flit due at %0d (%0d after the last beat), link low %0d to %0d, first flit of B at %0d with ack %0d, expected %0d to %0d",
             label, kind, ack, since, predicted, delay, fall, up, first.start, first.hdr.ack, low, high);
    if (first.start < low || first.start > high)
      env.model.fail(1, $sformatf("%s (%s): B's first flit after link-up at %0d started at %0d, expected from %0d to %0d",
                                  label, kind, up, first.start, low, high));
    if (((first.hdr.ack - ack) & 10'h3FF) >= PAL_FL_RX_SPAN)
      env.model.fail(1, $sformatf("%s (%s): B's first flit after link-up acks %0d, expected %0d or later",
                                  label, kind, first.hdr.ack, ack));

    // Check that A uses the ack once that flit has passed
    arrived = -1;
    for (int n = 0; n < 200 && arrived < 0; n++) begin
      env.cycles(1);
      if (env.phy.rx_hdr_cycle[0] == env.cycle && env.phy.rx_hdr[0].ftype <= PAL_FL_TYPE_CTRL &&
          env.cycle > first.start + 3 && env.phy.rx_hdr[0].ack == first.hdr.ack)
        arrived = env.cycle;
    end
    env.cycles(fl_model::PASS_DELAY + 2);
    env.apb[0].read(PAL_FL_REG_TX_SEQ, tx_seq);
    if (arrived < 0 || tx_seq[9:0] != 10'(base + 4) || tx_seq[25:16] != 10'(base + 4))
      env.model.fail(0, $sformatf("%s (%s): TX_SEQ.OLDEST %0d NEXT %0d after B's flit of %0d reached A at %0d, expected %0d for both",
                                  label, kind, tx_seq[9:0], tx_seq[25:16], first.start, arrived,
                                  10'(base + 4)));

    // Check that A went back over its three flits and B dropped them,
    // unless A had the ack before the fall. B's ack can reach A before the
    // last of the replays reaches B, so wait a round trip first.
    env.cycles(2 * env.phy.delay + 40);
    read_counter(1, PAL_FL_CNT_DUP, dup[1]);
    read_counter(0, PAL_FL_CNT_REPLAYED, replayed[1]);
    resent = used_before ? 0 : 3;
    if (dup[1] - dup[0] != resent || replayed[1] - replayed[0] != resent)
      env.model.fail(1, $sformatf("%s (%s): A's REPLAYED grew by %0d and B's DUP by %0d, expected %0d each",
                                  label, kind, replayed[1] - replayed[0], dup[1] - dup[0], resent));
    if (offset == -2 || offset == -1) muted++;
    else if (pending) missed++;
    else carried++;
  endtask

  virtual task body();
    run_for(300);
    env.drain();
    env.progress("link falls of 1 to 3 cycles around B's control flit that acks three flits of A");
    foreach (offsets[i]) trial(offsets[i], lengths[i], GAP + i);
    env.progress($sformatf("%0d falls muted the control flit, %0d came before its boundary, %0d after it left",
                           muted, missed, carried));
    if (muted == 0) env.model.fail(1, "no fall muted the control flit, so the case was not reached");
    env.drain();
  endtask
endclass

// A new session of A flushes B, and B's link falls in the same cycles
class fl_test_retrain_after_flush extends fl_test_linkup;
  localparam int DELAY = 10;
  localparam int FLITS = 6;
  localparam int SETTLE = 300;
  int limits[$];
  int offsets[$];
  int lengths[$];
  string failed[$];
  int cases;

  function new(fl_env env, string name);
    super.new(env, name);
    limits  = '{0, 255, 0, 255, 0, 255, 0, 255, 0, 255, 0, 255};
    offsets = '{1, 1, 1, 1, 2, 2, 2, 2, 0, 0, 0, 0};
    lengths = '{1, 1, 20, 20, 1, 1, 20, 20, 1, 1, 20, 20};
  endfunction

  // A holds its ack of B's flits for ACK_BOUND cycles, and REFRESH is
  // longer than the test, so B's flits stay unacked until A's re-init
  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{0, 0};
    env.cfg.ack_bound = 200;
    env.cfg.refresh = 50000;
    env.cfg.replay_timer = 60000;
    env.cfg.retrain_thresh = 255;
    env.phy.set_delay(DELAY);
    // Print every error, because each failed case restarts both blocks
    // and its errors are its own
    env.model.max_errors = 400;
  endfunction

  function void fail_case(string label, string msg);
    env.model.fail(1, {label, ": ", msg});
  endfunction

  // B sends six flits, A re-inits before it acks them, and A's INIT passes
  // at B in cycle V. B's link is first sampled low at V + offset for
  // length cycles.
  task run_case(string label, int limit, int offset, int length);
    bit [31:0] status;
    bit [31:0] tx_seq;
    bit [31:0] tags;
    bit [31:0] irq;
    bit [9:0] tag_a;
    bit [9:0] tag_b;
    bit [9:0] want_tag_b;
    bit [9:0] base;
    longint lost_base;
    longint count_base;
    longint model_lost;
    longint model_count;
    longint lost;
    longint count;
    longint last;
    longint pass;
    longint low;
    longint up_before;
    longint up;
    longint reads_done;
    longint renewed;
    bit want_failed;
    int want_state;
    int want_retrains;
    int want_lost;
    int want_count;
    bit answered_old;
    bit got_reply;
    sent_t reply;
    fl_side m;

    // Expect at V the retrain to win and the INIT to be ignored, and from
    // V + 1 on the flush to leave nothing unacked for the retrain to count
    want_failed = offset == 0 && limit == 0;
    want_state = want_failed ? LK_FAILED : LK_ACTIVE;
    want_retrains = offset == 0 ? 1 : 0;
    want_lost = offset == 0 ? 0 : FLITS;
    want_count = want_failed ? 0 : 1;

    // Set B's limit and clear both interrupt states
    env.apb[1].write(PAL_FL_REG_RETRAIN_LIMIT, limit);
    for (int s = 0; s < 2; s++) env.apb[s].write(PAL_FL_REG_IRQ_STATUS, 3'b111);

    // Note B's state, counts and tags at the quiet start
    env.apb[1].read(PAL_FL_REG_STATUS, status);
    env.apb[1].read(PAL_FL_REG_TX_SEQ, tx_seq);
    if (status[2:0] != LK_ACTIVE || status[23:16] != 0 || tx_seq[9:0] != tx_seq[25:16]) begin
      fail_case(label, $sformatf("B is not quiet at the start: STATE %0d, RETRAINS %0d, TX_SEQ.OLDEST %0d NEXT %0d",
                                 status[2:0], status[23:16], tx_seq[9:0], tx_seq[25:16]));
      return;
    end
    base = tx_seq[25:16];
    read_counter(1, PAL_FL_CNT_TX_LOST, lost_base);
    read_counter(1, PAL_FL_CNT_RETRAIN, count_base);
    model_lost = env.model.side[1].cnt[PAL_FL_CNT_TX_LOST];
    model_count = env.model.side[1].cnt[PAL_FL_CNT_RETRAIN];
    env.apb[0].read(PAL_FL_REG_TAGS, tags);
    tag_a = tags[9:0] + 10'd1;
    env.apb[1].read(PAL_FL_REG_TAGS, tags);
    tag_b = tags[9:0];
    want_tag_b = tag_b + (offset == 0 ? 10'd1 : 10'd2);

    // Send six flits from B
    env.progress($sformatf("%s: B sends flits %0d to %0d", label, base, base + 10'(FLITS - 1)));
    for (int k = 0; k < FLITS; k++) env.drv[1].push(good_frame());
    wait_data(1, 0, int'(base + 10'(FLITS - 1)), 300, last);
    env.apb[1].read(PAL_FL_REG_TX_SEQ, tx_seq);
    if (last < 0 || tx_seq[9:0] != base || tx_seq[25:16] != base + 10'(FLITS)) begin
      fail_case(label, $sformatf("B holds TX_SEQ.OLDEST %0d NEXT %0d, expected %0d and %0d, so the case was not reached",
                                 tx_seq[9:0], tx_seq[25:16], base, base + 10'(FLITS)));
      return;
    end

    // Re-init A and find the cycle V in which its INIT passes at B
    env.apb[0].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_REINIT_BIT);
    wait_init(1, tag_a, 200, last);
    if (last < 0) begin
      fail_case(label, $sformatf("A's INIT with tag %0d never reached B, so the case was not reached", tag_a));
      return;
    end
    pass = last + fl_model::PASS_DELAY;

    // Ask for the drop two cycles ahead, because the PHY model drives the
    // new level after the next edge
    while (env.cycle < pass + offset - 2) env.cycles(1);
    up_before = env.phy.linkup_cycle;
    env.phy.link_drop(length);
    wait_link_up(up_before, 200, up);
    low = env.phy.linkdown_cycle;
    env.progress($sformatf("%s: INIT %0d passes at B at V = %0d, B low from %0d to link-up at %0d",
                           label, tag_a, pass, low, up));
    if (low != pass + offset || up - low != length) begin
      fail_case(label, $sformatf("B saw the link low from %0d to %0d, expected %0d to %0d, so the edge was not reached",
                                 low, up, pass + offset, pass + offset + length));
      return;
    end

    // Read B after link-up, before A's renewed INIT can pass at B
    env.cycles(2);
    env.apb[1].read(PAL_FL_REG_STATUS, status);
    read_counter(1, PAL_FL_CNT_TX_LOST, lost);
    env.apb[1].read(PAL_FL_REG_IRQ_STATUS, irq);
    read_counter(1, PAL_FL_CNT_RETRAIN, count);
    reads_done = env.cycle;
    renewed = -1;
    for (int i = first_from(0, low); i < env.phy.sent[0].size() && renewed < 0; i++)
    if (env.phy.sent[0][i].hdr.ftype == PAL_FL_TYPE_INIT)
      renewed = env.phy.sent[0][i].start + 3 + env.phy.delay + fl_model::PASS_DELAY;
    $display("%s: after link-up STATE %0d, RETRAINS %0d, TX_LOST +%0d, RETRAIN +%0d, IRQ_STATUS %03b, read by %0d, A's next INIT passes at B at %0d",
             label, status[2:0], status[23:16], lost - lost_base, count - count_base, irq[2:0],
             reads_done, renewed);
    if (renewed >= 0 && renewed <= reads_done)
      fail_case(label, $sformatf("A's next INIT passed at B at %0d, before the reads ended at %0d",
                                 renewed, reads_done));

    // Check the retrain against the flush
    if (status[2:0] != want_state)
      fail_case(label, $sformatf("STATUS.STATE %0d after link-up, expected %0d", status[2:0], want_state));
    if (!want_failed && status[23:16] != want_retrains)
      fail_case(label, $sformatf("STATUS.RETRAINS %0d after link-up, expected %0d", status[23:16],
                                 want_retrains));
    if (offset > 0 && lost == lost_base)
      fail_case(label, "the flush counted nothing in TX_LOST, so the case was not reached");
    else if (lost - lost_base != want_lost)
      fail_case(label, $sformatf("TX_LOST grew by %0d by link-up, expected %0d", lost - lost_base, want_lost));
    if (count - count_base != want_count)
      fail_case(label, $sformatf("RETRAIN grew by %0d, expected %0d", count - count_base, want_count));
    if (irq[PAL_FL_IRQ_FAILED_BIT] != want_failed)
      fail_case(label, $sformatf("IRQ_STATUS.FAILED %b after link-up, expected %b",
                                 irq[PAL_FL_IRQ_FAILED_BIT], want_failed));
    if (irq[PAL_FL_IRQ_LOST_BIT] != (offset > 0))
      fail_case(label, $sformatf("IRQ_STATUS.LOST %b after link-up, expected %b", irq[PAL_FL_IRQ_LOST_BIT],
                                 offset > 0));

    // Compare the model once it has replayed link-up
    while (env.model.model_time <= up + 3) env.cycles(1);
    m = env.model.side[1];
    if (m.state != want_state || (!want_failed && m.retrains != want_retrains) ||
        m.cnt[PAL_FL_CNT_TX_LOST] - model_lost != want_lost ||
        m.cnt[PAL_FL_CNT_RETRAIN] - model_count != want_count)
      fail_case(label, $sformatf("the model gives STATE %0d, RETRAINS %0d, TX_LOST +%0d, RETRAIN +%0d after link-up, expected %0d, %0d, +%0d, +%0d",
                                 m.state, m.retrains, m.cnt[PAL_FL_CNT_TX_LOST] - model_lost,
                                 m.cnt[PAL_FL_CNT_RETRAIN] - model_count, want_state, want_retrains,
                                 want_lost, want_count));

    // Bring B back with a re-init when it failed
    if (status[2:0] == LK_FAILED) begin
      env.progress($sformatf("%s: B in FAILED, re-init of B", label));
      env.apb[1].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_REINIT_BIT);
    end
    env.wait_both_active();
    env.cycles(SETTLE);

    // Check B's end state, its counts over the case and its tags
    env.apb[1].read(PAL_FL_REG_STATUS, status);
    env.apb[1].read(PAL_FL_REG_IRQ_STATUS, irq);
    read_counter(1, PAL_FL_CNT_TX_LOST, lost);
    read_counter(1, PAL_FL_CNT_RETRAIN, count);
    env.apb[1].read(PAL_FL_REG_TAGS, tags);
    $display("%s: at the end STATE %0d, RETRAINS %0d, TX_LOST +%0d, RETRAIN +%0d, IRQ_STATUS %03b, TAGS.LOCAL %0d PEER %0d",
             label, status[2:0], status[23:16], lost - lost_base, count - count_base, irq[2:0], tags[9:0],
             tags[25:16]);
    if (status[2:0] != LK_ACTIVE || status[23:16] != 0)
      fail_case(label, $sformatf("STATE %0d and RETRAINS %0d at the end, expected ACTIVE (2) and 0",
                                 status[2:0], status[23:16]));
    if (lost == lost_base)
      fail_case(label, "no flit of B was counted in TX_LOST, so the case was not reached");
    else if (lost - lost_base != FLITS)
      fail_case(label, $sformatf("TX_LOST grew by %0d, expected %0d", lost - lost_base, FLITS));
    if (count - count_base != want_count)
      fail_case(label, $sformatf("RETRAIN grew by %0d by the end, expected %0d", count - count_base, want_count));
    if (irq[PAL_FL_IRQ_FAILED_BIT] != want_failed)
      fail_case(label, $sformatf("IRQ_STATUS.FAILED %b at the end, expected %b", irq[PAL_FL_IRQ_FAILED_BIT],
                                 want_failed));
    if (tags[9:0] != want_tag_b || tags[25:16] != tag_a + 10'd1 || !tags[PAL_FL_TAGS_PEER_VALID_BIT])
      fail_case(label, $sformatf("TAGS.LOCAL %0d PEER %0d valid %b, expected %0d and %0d valid",
                                 tags[9:0], tags[25:16], tags[PAL_FL_TAGS_PEER_VALID_BIT], want_tag_b,
                                 tag_a + 10'd1));

    // Check that B never answered the INIT of tag V and answered the renewed one
    answered_old = 0;
    got_reply = 0;
    for (int i = first_from(1, last); i < env.phy.sent[1].size(); i++) begin
      sent_t f;
      f = env.phy.sent[1][i];
      if (f.hdr.ftype != PAL_FL_TYPE_INIT_ACK) continue;
      if (f.hdr.echo == tag_a) answered_old = 1;
      if (!got_reply) reply = f;
      got_reply = 1;
    end
    if (answered_old)
      fail_case(label, $sformatf("B sent an INIT_ACK echoing tag %0d, which the retrain drops", tag_a));
    if (!got_reply || reply.hdr.echo != tag_a + 10'd1)
      fail_case(label, $sformatf("B's first INIT_ACK after V echoes %s, expected tag %0d",
                                 got_reply ? $sformatf("tag %0d", reply.hdr.echo) : "nothing", tag_a + 10'd1));

    // Compare both blocks with the model
    for (int s = 0; s < 2; s++) begin
      env.sb.check_counters(s);
      env.sb.check_state(s);
    end
  endtask

  // One case, then a fresh start of both blocks when it failed, so that
  // the next case starts in step with the model
  task trial(int limit, int offset, int length);
    string label;
    int errors;
    label = $sformatf("limit %0d, %0d-cycle fall at V%s", limit, length,
                      offset == 0 ? "" : $sformatf(" + %0d", offset));
    errors = env.model.errors;
    cases++;
    run_case(label, limit, offset, length);
    errors = env.model.errors - errors;
    if (errors == 0) begin
      env.progress($sformatf("%s: passed", label));
      return;
    end
    env.progress($sformatf("%s: FAILED with %0d errors, restarting both blocks", label, errors));
    failed.push_back($sformatf("%s (%0d errors)", label, errors));
    bring_up();
    env.cycles(SETTLE);
  endtask

  virtual task body();
    env.load(0);
    env.cycles(SETTLE);
    env.progress("A starts a new session while B's link falls, with six flits of B unacked");
    foreach (offsets[i]) trial(limits[i], offsets[i], lengths[i]);
    env.drain();
    env.progress($sformatf("%0d of %0d cases failed", failed.size(), cases));
    foreach (failed[i]) $display("failed case: %s", failed[i]);
  endtask
endclass
