// Admission boundary tests

// Admission settings of one bridge as the rule applies them
class pal_adm_setting;
  int minimum[PAL_CLASSES];
  int alpha[PAL_CLASSES];
  int cap[PAL_CLASSES];
  int be_max;

  function new();
    foreach (minimum[c]) begin
      minimum[c] = PAL_RST_MIN;
      alpha[c] = PAL_RST_ALPHA;
      cap[c] = PAL_RST_CREDIT_CAP;
    end
    be_max = PAL_RST_BE_MAX;
  endfunction

  function pal_adm_setting copy();
    pal_adm_setting other = new();
    other.minimum = minimum;
    other.alpha = alpha;
    other.cap = cap;
    other.be_max = be_max;
    return other;
  endfunction
endclass

// Usage of every class at bridge A, kept from A's die ports and from the
// acks that the link model sees arrive at A, and the admission rule of the
// interface specification applied to it
class pal_adm_ledger;
  localparam int POOL = PAL_TX_CELLS;
  localparam int NEAR = 8;
  localparam int JUDGE = 8;
  localparam int REPORTED = 20;

  pal_env env;
  virtual pal_die_if vif;
  pal_adm_setting cfg;

  // Settings that a register write replaced, each valid up to its cycle,
  // because the bridge takes a write one to three cycles after it arrives
  pal_adm_setting replaced[$];
  longint replaced_until[$];

  // Outstanding die credits, cells written, cells freed as the link model
  // saw them acked, the unused part of each open best-effort reservation,
  // and the classes of beats taken without credit and not yet admitted
  int credits[PAL_CLASSES];
  int stored[PAL_CLASSES];
  int freed_seen[PAL_CLASSES];
  int reserve[PAL_CLASSES];
  int waiting[$];

  // Open best-effort packet of each class
  bit be_open[PAL_CLASSES];
  bit be_granted[PAL_CLASSES];
  int be_cells[PAL_CLASSES];
  int be_beats[PAL_CLASSES];
  int be_limit[PAL_CLASSES];
  longint be_first[PAL_CLASSES];
  int be_last_class;

  // Expected counter totals and packets
  int want_drop;
  int want_oversize;
  int want_credit_err;
  int be_admitted[PAL_CLASSES];

  // Activity and run statistics
  longint last_activity;
  longint signature;
  longint beats;
  longint last_free[PAL_CLASSES];
  bit crossed_min[PAL_CLASSES];
  int grants;
  int grants_beside_frees;
  int frees;
  int refused;

  function new(pal_env env);
    this.env = env;
    vif = env.mon[0].vif;
    cfg = new();
    be_last_class = -1;
    foreach (last_free[c]) last_free[c] = -1000;
  endfunction

  // Start from the credits the die monitor counted, with the store empty
  function void sync(longint cycle);
    foreach (credits[c]) begin
      credits[c] = (c < PAL_LOSSLESS) ? env.mon[0].outstanding[c] : 0;
      stored[c] = 0;
      reserve[c] = 0;
      freed_seen[c] = freed(c);
    end
    last_activity = cycle;
  endfunction

  function int freed(int c);
    return env.model[0].stream_acked[c] / PAL_SLOTS_PER_CELL;
  endfunction

  function void usage(output int u[PAL_CLASSES]);
    foreach (u[c]) u[c] = credits[c] + stored[c] - freed(c) + reserve[c];
  endfunction

  function int usage_of(int c);
    return credits[c] + stored[c] - freed(c) + reserve[c];
  endfunction

  function int sum_of(int u[PAL_CLASSES]);
    int total = 0;
    foreach (u[c]) total += u[c];
    return total;
  endfunction

  function int committed_of(int u[PAL_CLASSES], pal_adm_setting s);
    int total = 0;
    foreach (u[c]) total += (u[c] > s.minimum[c]) ? u[c] : s.minimum[c];
    return total;
  endfunction

  function int free_pool();
    int u[PAL_CLASSES];
    usage(u);
    return POOL - committed_of(u, cfg);
  endfunction

  // Usage above the minimum below alpha times the free pool, with
  // alpha = 2^(ALPHA-3), in integers
  function bit below_share(int over, int a, int free);
    if (free <= 0) return 0;
    if (a >= 3) return over < (free << (a - 3));
    return (over << (3 - a)) < free;
  endfunction

  // Grant of g cells to class c
  function bit grant_ok(int u[PAL_CLASSES], pal_adm_setting s, int c, int g);
    int committed;
    int own;
    int over;
    committed = committed_of(u, s);
    own = (u[c] > s.minimum[c]) ? u[c] : s.minimum[c];
    over = (u[c] > s.minimum[c]) ? u[c] - s.minimum[c] : 0;
    if (u[c] + g <= s.minimum[c]) return sum_of(u) + g <= POOL;
    if (committed - own + u[c] + g > POOL) return 0;
    return below_share(over, s.alpha[c], POOL - committed);
  endfunction

  // Lossless beat without credit: no alpha test
  function bit uncredited_ok(int u[PAL_CLASSES], pal_adm_setting s, int c);
    int own;
    own = (u[c] > s.minimum[c]) ? u[c] : s.minimum[c];
    if (u[c] + 1 <= s.minimum[c]) return sum_of(u) + 1 <= POOL;
    return committed_of(u, s) - own + u[c] + 1 <= POOL;
  endfunction

  // A die credit passes under the present settings or under any setting
  // that a write replaced in the last cycles
  function bit credit_ok(int u[PAL_CLASSES], int c, int held);
    if (held < cfg.cap[c] && grant_ok(u, cfg, c, 1)) return 1;
    foreach (replaced[i]) if (held < replaced[i].cap[c] && grant_ok(u, replaced[i], c, 1)) return 1;
    return 0;
  endfunction

  // Note the settings before a write, and how long they stay valid
  function void hold_settings(longint expiry);
    replaced.push_back(cfg.copy());
    replaced_until.push_back(expiry);
  endfunction

  function void release_settings(longint expiry);
    replaced_until[replaced_until.size()-1] = expiry;
    last_activity = expiry;
  endfunction

  function string describe();
    int u[PAL_CLASSES];
    string text;
    usage(u);
    text = "U";
    foreach (u[c]) text = {text, $sformatf(" %0d:%0d/%0d", c, u[c], cfg.minimum[c])};
    return {text, $sformatf(", sum %0d, committed %0d, F %0d", sum_of(u), committed_of(u, cfg),
                            POOL - committed_of(u, cfg))};
  endfunction

  function int classes_freeing(longint cycle);
    int n = 0;
    foreach (last_free[c]) if (cycle - last_free[c] <= NEAR) n++;
    return n;
  endfunction

  // Credits class c ends with when it alone takes grants from now on
  function int predict(int c);
    int u[PAL_CLASSES];
    int held;
    usage(u);
    held = credits[c];
    while (held < cfg.cap[c] && grant_ok(u, cfg, c, 1)) begin
      u[c]++;
      held++;
    end
    return held;
  endfunction

  // Grants the lossless classes would take from now on under a setting,
  // given to the lowest class that qualifies each time
  function int more_grants(pal_adm_setting s);
    int u[PAL_CLASSES];
    int held[PAL_CLASSES];
    int n;
    bit found;
    usage(u);
    held = credits;
    n = 0;
    do begin
      found = 0;
      for (int c = 0; c < PAL_LOSSLESS && !found; c++)
        if (held[c] < s.cap[c] && grant_ok(u, s, c, 1)) begin
          u[c]++;
          held[c]++;
          n++;
          found = 1;
        end
    end while (found);
    return n;
  endfunction

  // Beats waiting without credit that the rule admits, in arrival order
  function int admissible_waiting();
    int u[PAL_CLASSES];
    int n = 0;
    usage(u);
    foreach (waiting[i]) begin
      if (!uncredited_ok(u, cfg, waiting[i])) break;
      u[waiting[i]]++;
      n++;
    end
    return n;
  endfunction

  function void admit_waiting(int count);
    repeat (count) begin
      if (waiting.size() == 0) return;
      stored[waiting.pop_front()]++;
    end
  endfunction

  // The last best-effort packet went the other way at the bridge
  function void turn_last_packet();
    int c;
    c = be_last_class;
    if (c < 0) return;
    if (be_granted[c]) begin
      stored[c] -= be_cells[c];
      if (be_beats[c] > be_limit[c]) want_oversize--;
      be_admitted[c]--;
      want_drop++;
    end else begin
      be_cells[c] = (be_beats[c] < be_limit[c]) ? be_beats[c] : be_limit[c];
      stored[c] += be_cells[c];
      if (be_beats[c] > be_limit[c]) want_oversize++;
      be_admitted[c]++;
      want_drop--;
    end
    be_granted[c] = !be_granted[c];
  endfunction

  function bit any_open();
    foreach (be_open[c]) if (be_open[c]) return 1;
    return 0;
  endfunction

  // Best-effort beat: the reservation is judged at the first beat
  function void be_beat(int c, bit last);
    if (!be_open[c]) begin
      int u[PAL_CLASSES];
      usage(u);
      be_open[c] = 1;
      be_cells[c] = 0;
      be_beats[c] = 0;
      be_limit[c] = cfg.be_max;
      be_first[c] = env.now();
      be_granted[c] = grant_ok(u, cfg, c, cfg.be_max);
      be_last_class = c;
      if (be_granted[c]) begin
        reserve[c] = cfg.be_max;
        be_admitted[c]++;
      end else want_drop++;
      if (env.trace)
        $display("[%0d] A class %0d first beat, reservation of %0d %s: %s", env.now(), c,
                 cfg.be_max, be_granted[c] ? "granted" : "refused", describe());
    end
    be_beats[c]++;
    if (be_granted[c] && be_cells[c] < be_limit[c]) begin
      be_cells[c]++;
      stored[c]++;
      reserve[c]--;
      if (be_cells[c] == be_limit[c] && !last) want_oversize++;
    end
    if (last) begin
      reserve[c] = 0;
      be_open[c] = 0;
    end
  endfunction

  // One rising edge of A's die ports
  function void step(longint cycle);
    int u[PAL_CLASSES];
    bit beat;
    int cls;
    longint now_signature;
    while (replaced.size() > 0 && replaced_until[0] < cycle) begin
      void'(replaced.pop_front());
      void'(replaced_until.pop_front());
    end
    if (vif.rst_n !== 1'b1) return;
    beat = vif.s_tvalid === 1'b1 && vif.s_tready === 1'b1;
    cls = vif.s_tid;

    // Frees seen acked, ahead of the bridge, which applies them later
    for (int c = 0; c < PAL_CLASSES; c++) begin
      int now_freed;
      now_freed = freed(c);
      if (now_freed != freed_seen[c]) begin
        int was;
        was = credits[c] + stored[c] - freed_seen[c] + reserve[c];
        if (was > cfg.minimum[c] && usage_of(c) <= cfg.minimum[c]) crossed_min[c] = 1;
        frees += now_freed - freed_seen[c];
        freed_seen[c] = now_freed;
        last_free[c] = cycle;
      end
    end

    // A die credit must pass the rule on the usage without it
    if (vif.credit_valid === 1'b1) begin
      int c;
      int held;
      c = vif.credit_class;
      if (c >= PAL_LOSSLESS) env.fail($sformatf("A die credit for class %0d", c), "admission");
      else begin
        held = credits[c];
        if (beat && cls == c && held > 0) held--;
        usage(u);

        // A reservation whose first beat is still on its way to the grant
        // may not be counted yet
        for (int b = PAL_LOSSLESS; b < PAL_CLASSES; b++)
          if (be_open[b] && be_granted[b] && cycle - be_first[b] <= JUDGE) u[b] -= reserve[b];
        if (!credit_ok(u, c, held)) begin
          refused++;
          if (refused <= REPORTED) env.fail($sformatf(
                   "A granted a class %0d credit that the admission rule refuses (%0d outstanding, CREDIT_CAP %0d, ALPHA %0d): %s",
                   c, held, cfg.cap[c], cfg.alpha[c], describe()), "admission");
        end
        credits[c]++;
        grants++;
        if (classes_freeing(cycle) >= 2) grants_beside_frees++;
      end
    end

    // Ingress beat
    if (beat) begin
      beats++;
      if (cls < PAL_LOSSLESS) begin
        if (credits[cls] > 0) begin
          credits[cls]--;
          stored[cls]++;
        end else waiting.push_back(cls);
      end else be_beat(cls, vif.s_tlast);
    end

    // Anything that moves at A or B's egress counts as activity
    now_signature = grants + beats + frees + env.mon[1].egress_beats;
    for (int c = 0; c < PAL_CLASSES; c++) now_signature += env.model[0].stream_sent[c];
    if (now_signature != signature) begin
      signature = now_signature;
      last_activity = cycle;
    end
  endfunction

  // At rest, no class may be owed a credit and no waiting beat a cell
  function void check_settled(string label);
    int u[PAL_CLASSES];
    usage(u);

    // A flush restarts the link model's ack counts that the frees come from
    if (env.model[0].flushes != 0)
      env.fail($sformatf("%s: A flushed, so its frees are no longer known", label), "testbench");
    for (int c = 0; c < PAL_LOSSLESS; c++) begin
      if (credits[c] != env.mon[0].outstanding[c])
        env.fail($sformatf("%s: class %0d ledger holds %0d credits, the die monitor %0d", label,
                           c, credits[c], env.mon[0].outstanding[c]), "testbench");
      if (credits[c] < cfg.cap[c] && grant_ok(u, cfg, c, 1))
        env.fail($sformatf(
                 "%s: A holds class %0d at %0d credits (CREDIT_CAP %0d, ALPHA %0d), but the admission rule grants another: %s",
                 label, c, credits[c], cfg.cap[c], cfg.alpha[c], describe()), "admission");
    end
    for (int c = 0; c < PAL_CLASSES; c++)
      if (u[c] < 0)
        env.fail($sformatf("%s: class %0d freed more cells than it stored: %s", label, c, describe()),
                 "testbench");
  endfunction
endclass

// Lossless and best-effort classes at the exact boundaries of the admission
// rule, driven at A with B's XOFF holding cells in A's store
class pal_test_admission_edges extends pal_test_base;
  localparam int POOL = PAL_TX_CELLS;
  localparam int QUIET = 200;
  localparam int CAP_OPEN = 4095;
  localparam int ROOM = 1530;
  localparam int BE_LIMIT = 16;
  localparam int UNCREDITED_LIMIT = 8;
  int spares[4] = '{0, 1, 2, 3};

  pal_adm_ledger ledger;
  int seen_credit_err;
  int seen_drop;
  int seen_oversize;
  int cases;
  int expectations;

  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
  endfunction

  task watch();
    forever begin
      @(posedge env.clk_vif.clk);
      ledger.step(now());
    end
  endtask

  // One admission register of A, with the settings before it kept valid
  // while the bridge takes the write
  task set_reg(bit [11:0] base, int c, int value);
    pal_reg_cfg regs;
    regs = env.regs[0];
    ledger.hold_settings(now() + 1000);
    case (base)
      PAL_REG_MIN: begin
        regs.minimum[c] = value;
        ledger.cfg.minimum[c] = (value > POOL) ? POOL : value;
      end
      PAL_REG_ALPHA: begin
        regs.alpha[c] = value;
        ledger.cfg.alpha[c] = value % 8;
      end
      PAL_REG_CREDIT_CAP: begin
        regs.credit_cap[c] = value;
        ledger.cfg.cap[c] = value % 4096;
      end
      PAL_REG_BE_MAX: begin
        regs.be_max = value;
        ledger.cfg.be_max = (value > POOL) ? POOL : (value == 0) ? 1 : value;
      end
      default: fail($sformatf("no admission register at %03h", base), "testbench");
    endcase
    env.apply_regs(0);
    ledger.release_settings(now() + 6);

    // A grant may still use the old value for two cycles, so the next
    // stimulus waits until the bridge has taken the write
    cycles(4);
  endtask

  // Wait until nothing moves at A, then check the rule and the counters
  task settle(string label, int limit = 30000);
    longint start;
    int value;
    int want;
    int got;
    start = now();
    while (now() - ledger.last_activity < QUIET || env.model[0].unacked() != 0 || ledger.any_open())
    begin
      if (now() - start > limit) begin
        fail($sformatf("%s: A still busy after %0d cycles", label, limit), "time");
        break;
      end
      cycles(1);
    end
    cases++;

    // Beats taken without credit that A admitted since the last check
    env.apb[0].read_counter(PAL_CNT_CREDIT_ERR, value);
    want = ledger.admissible_waiting();
    got = value - seen_credit_err;
    seen_credit_err = value;
    ledger.want_credit_err += want;
    if (got != want)
      fail($sformatf(
           "%s: CREDIT_ERR rose by %0d, but the rule admits %0d of the %0d beats waiting without credit: %s",
           label, got, want, ledger.waiting.size(), ledger.describe()), "admission");
    ledger.admit_waiting(got);
    if (ledger.waiting.size() > 0)
      progress($sformatf("%s: %0d class %0d beats without credit wait for room", label,
                         ledger.waiting.size(), ledger.waiting[0]));

    // Best-effort packets dropped and cut
    env.apb[0].read_counter(PAL_CNT_BE_DROP, value);
    if (value != ledger.want_drop) begin
      fail($sformatf("%s: BE_DROP %0d, expected %0d", label, value, ledger.want_drop), "admission");
      if (ledger.be_last_class >= 0 && value - ledger.want_drop ==
          (ledger.be_granted[ledger.be_last_class] ? 1 : -1))
        ledger.turn_last_packet();
    end
    seen_drop = value;
    env.apb[0].read_counter(PAL_CNT_OVERSIZE, value);
    if (value != ledger.want_oversize)
      fail($sformatf("%s: OVERSIZE %0d, expected %0d", label, value, ledger.want_oversize),
           "admission");
    seen_oversize = value;

    ledger.check_settled(label);
    progress($sformatf("%s: %s", label, ledger.describe()));
  endtask

  // XOFF at B, which starts activity at A that settle must wait for
  function void hold_at_b(bit [7:0] mask);
    xoff(1, mask);
    ledger.last_activity = now();
  endfunction

  function void expect_credits(int c, int want, string why);
    expectations++;
    progress($sformatf("class %0d holds %0d credits, expected %0d (%s)", c, ledger.credits[c], want,
                       why));
    if (ledger.credits[c] != want)
      fail($sformatf("class %0d holds %0d credits, expected %0d (%s)", c, ledger.credits[c], want,
                     why), "admission");
  endfunction

  function void expect_free(int want, string why);
    expectations++;
    if (ledger.free_pool() != want)
      fail($sformatf("free pool %0d, expected %0d (%s)", ledger.free_pool(), want, why),
           "testbench");
  endfunction

  // Let the die use every credit of a class, one cell a packet
  task spend(int c);
    longint start;
    env.drv[0].allow_packets(c, -1);
    load_class(0, c, 100, 1);
    start = now();
    while (ledger.credits[c] > 0 && now() - start < 20000) cycles(1);
    load_class(0, c, 0, 1);
    if (ledger.credits[c] > 0)
      fail($sformatf("class %0d still holds %0d credits", c, ledger.credits[c]), "time");
  endtask

  // Stop a class's credits and let its die use those it holds
  task empty_class(int c);
    set_reg(PAL_REG_CREDIT_CAP, c, 0);
    spend(c);
  endtask

  // Offer a number of packets of one class, then stop it
  task send_packets(int c, int count, int length_max);
    longint start;
    int started;
    started = env.drv[0].packets_started;
    env.drv[0].allow_packets(c, count);
    load_class(0, c, 100, length_max);
    start = now();
    while (!(env.drv[0].packets_started == started + count && env.drv[0].index[c] < 0) &&
           now() - start < 5000)
      cycles(1);
    load_class(0, c, 0, length_max);
    if (env.drv[0].index[c] >= 0) fail($sformatf("class %0d packet still open", c), "time");
  endtask

  function void send_uncredited(int c, bit value);
    pal_traffic_cfg traffic;
    traffic = env.drv[0].traffic;
    traffic.free_only(c);
    traffic.free_credit = 1;
    if (!traffic.randomize() with {
          uncredited[c] == value;
          rate[c] == 0;
          len_max[c] == 1;
        })
      fail("traffic failed to randomize");
    traffic.free_credit = 0;
  endfunction

  // Move the free pool to a figure through the MIN of spare classes, which
  // hold nothing and take no credits
  task dial_free(int target);
    int delta;
    delta = ledger.free_pool() - target;
    if (delta > 0) set_reg(PAL_REG_MIN, spares[0], ledger.cfg.minimum[spares[0]] + delta);
    foreach (spares[i]) begin
      int s;
      int give;
      s = spares[i];
      if (delta >= 0) break;
      give = ledger.cfg.minimum[s] - ledger.usage_of(s);
      if (give > -delta) give = -delta;
      if (give > 0) begin
        set_reg(PAL_REG_MIN, s, ledger.cfg.minimum[s] - give);
        delta += give;
      end
    end
    expect_free(target, "set through the MIN of spare classes");
  endtask

  // Smallest usage above the minimum that is not below alpha times the rest
  // of a room of the given size
  function int threshold(int room, int a);
    int over;
    over = 0;
    while (ledger.below_share(over, a, room - over)) over++;
    return over;
  endfunction

  // A lossless class up to its MIN and one cell past it, at small and
  // large MIN, and the sum of usage at 2,048
  task min_edges();
    int want;
    progress("class 0 up to its MIN of 70 with the rest of the pool committed");
    set_reg(PAL_REG_MIN, 6, 829);
    set_reg(PAL_REG_MIN, 7, 829);
    set_reg(PAL_REG_MIN, 0, 70);
    set_reg(PAL_REG_CREDIT_CAP, 0, CAP_OPEN);
    settle("MIN 70");
    expect_free(0, "MIN settings fill the pool");
    expect_credits(0, 70, "below MIN up to exactly MIN, then committed would pass 2,048");

    progress("one free cell, class 0 at its MIN with ALPHA 0");
    set_reg(PAL_REG_ALPHA, 0, 0);
    set_reg(PAL_REG_MIN, 7, 828);
    settle("MIN 70, one free cell");
    expect_credits(0, 71, "one cell past MIN, 0 below 1/8 of one free cell");
    expect_free(0, "the cell past MIN took the free cell");

    progress("class 0 up to its MIN of 1,500 with the rest of the pool committed");
    set_reg(PAL_REG_CREDIT_CAP, 0, 0);
    set_reg(PAL_REG_MIN, 6, 114);
    set_reg(PAL_REG_MIN, 7, 114);
    set_reg(PAL_REG_MIN, 0, 1500);
    set_reg(PAL_REG_ALPHA, 0, 3);
    set_reg(PAL_REG_CREDIT_CAP, 0, CAP_OPEN);
    settle("MIN 1500");
    expect_credits(0, 1500, "below MIN up to exactly MIN");

    set_reg(PAL_REG_MIN, 6, 113);
    settle("MIN 1500, one free cell");
    expect_credits(0, 1501, "one cell past MIN with one free cell");

    progress("class 0 MIN written 3,000, so the sum of usage limits it");
    set_reg(PAL_REG_MIN, 0, 3000);
    settle("MIN 2048");
    want = POOL - 5 * int'(PAL_RST_CREDIT_CAP);
    expect_credits(0, want, "below MIN until the sum of usage is 2,048");
    begin
      bit [31:0] data;
      env.apb[0].read(PAL_REG_MIN, data);
      if (data != POOL) fail($sformatf("MIN written 3000 reads %0d, expected 2048", data));
    end

    progress("class 0 emptied");
    set_reg(PAL_REG_CREDIT_CAP, 0, 0);
    set_reg(PAL_REG_MIN, 0, PAL_RST_MIN);
    spend(0);
    settle("class 0 empty");
  endtask

  // One class at alpha times the free pool for every ALPHA, and one free
  // cell either side
  task alpha_one_class();
    int c;
    int base;
    c = 1;
    base = PAL_RST_MIN;
    progress($sformatf("class 1 at its alpha threshold for ALPHA 0 to 7, room of %0d cells", ROOM));
    set_reg(PAL_REG_MIN, 6, 67);
    set_reg(PAL_REG_MIN, 7, 67);
    settle("room set");
    expect_free(ROOM, "room above the minimums");
    set_reg(PAL_REG_ALPHA, c, 0);
    set_reg(PAL_REG_CREDIT_CAP, c, CAP_OPEN);
    for (int a = 0; a < 8; a++) begin
      int over;
      int want;
      if (a > 0) set_reg(PAL_REG_ALPHA, c, a);
      want = ledger.predict(c);
      settle($sformatf("class 1 ALPHA %0d", a));
      over = threshold(ROOM, a);
      expect_credits(c, base + over, $sformatf("threshold of ALPHA %0d, model %0d", a, want));
      if ((a >= 3 && over != (ledger.free_pool() << (a - 3))) ||
          (a < 3 && (over << (3 - a)) != ledger.free_pool()))
        fail($sformatf("ALPHA %0d: usage above MIN %0d is not alpha times the free pool %0d", a,
                       over, ledger.free_pool()), "testbench");

      // One free cell more: exactly one more grant
      set_reg(PAL_REG_MIN, 7, 66);
      settle($sformatf("class 1 ALPHA %0d, one cell more", a));
      expect_credits(c, base + over + 1, "one more free cell, one more grant");

      // Two cells fewer, then back: no grant
      set_reg(PAL_REG_MIN, 7, 68);
      settle($sformatf("class 1 ALPHA %0d, one cell fewer", a));
      expect_credits(c, base + over + 1, "one cell fewer than the threshold, no grant");
      set_reg(PAL_REG_MIN, 7, 67);
    end
    progress("class 1 emptied");
    empty_class(c);
    set_reg(PAL_REG_ALPHA, c, PAL_RST_ALPHA);
    settle("class 1 empty");
  endtask

  // Three classes at once, each with its own ALPHA
  task alpha_several_classes();
    int total;
    int more;
    pal_adm_setting setting;
    int alphas[3] = '{1, 4, 6};
    progress("classes 2, 3 and 4 grow at once with ALPHA 1, 4 and 6");
    expect_free(ROOM, "room above the minimums");
    for (int k = 0; k < 3; k++) set_reg(PAL_REG_ALPHA, 2 + k, alphas[k]);
    for (int k = 0; k < 3; k++) set_reg(PAL_REG_CREDIT_CAP, 2 + k, CAP_OPEN);
    settle("classes 2 to 4 at their thresholds");
    total = ledger.credits[2] + ledger.credits[3] + ledger.credits[4];
    progress($sformatf("classes 2 to 4 hold %0d, %0d and %0d credits, free pool %0d",
                       ledger.credits[2], ledger.credits[3], ledger.credits[4],
                       ledger.free_pool()));

    // One free cell more lets at most one class past its threshold, and the
    // grant takes the cell back
    setting = ledger.cfg.copy();
    setting.minimum[7] = 66;
    more = ledger.more_grants(setting);
    set_reg(PAL_REG_MIN, 7, 66);
    settle("classes 2 to 4, one cell more");
    expectations++;
    progress($sformatf("classes 2 to 4 took %0d credits for one more free cell, expected %0d",
                       ledger.credits[2] + ledger.credits[3] + ledger.credits[4] - total, more));
    if (ledger.credits[2] + ledger.credits[3] + ledger.credits[4] != total + more)
      fail($sformatf("classes 2 to 4 took %0d credits for one more free cell, expected %0d",
                     ledger.credits[2] + ledger.credits[3] + ledger.credits[4] - total, more),
           "admission");
    total += more;
    set_reg(PAL_REG_MIN, 7, 68);
    settle("classes 2 to 4, one cell fewer");
    expectations++;
    if (ledger.credits[2] + ledger.credits[3] + ledger.credits[4] != total)
      fail("classes 2 to 4 took a credit with one cell fewer", "admission");
    set_reg(PAL_REG_MIN, 7, 67);
    progress("classes 2 to 4 emptied");
    for (int k = 0; k < 3; k++) set_reg(PAL_REG_CREDIT_CAP, 2 + k, 0);
    for (int k = 0; k < 3; k++) begin
      env.drv[0].allow_packets(2 + k, -1);
      load_class(0, 2 + k, 100, 1);
    end
    while (ledger.credits[2] + ledger.credits[3] + ledger.credits[4] > 0) cycles(1);
    for (int k = 0; k < 3; k++) load_class(0, 2 + k, 0, 1);
    settle("classes 2 to 4 empty");
  endtask

  // Cells of classes 2 and 3 held in A above their MIN, then freed through
  // it while classes 4 and 5 take credits
  task frees_with_grants();
    int mark;
    int held[2];
    progress("classes 2 and 3 fill A's store above their MIN of 100 while B holds them");
    set_reg(PAL_REG_MIN, 2, 100);
    set_reg(PAL_REG_MIN, 3, 100);
    set_reg(PAL_REG_ALPHA, 2, 3);
    set_reg(PAL_REG_ALPHA, 3, 3);
    set_reg(PAL_REG_ALPHA, 4, 7);
    set_reg(PAL_REG_ALPHA, 5, 0);
    hold_at_b(8'h0C);
    for (int c = 2; c <= 3; c++) begin
      set_reg(PAL_REG_CREDIT_CAP, c, PAL_RST_CREDIT_CAP);
      env.drv[0].allow_packets(c, -1);
      load_class(0, c, 100, 1);
    end
    settle("classes 2 and 3 at their thresholds");
    for (int c = 2; c <= 3; c++) begin
      load_class(0, c, 0, 1);
      set_reg(PAL_REG_CREDIT_CAP, c, 0);
      spend(c);
    end
    settle("classes 2 and 3 hold cells only");
    for (int k = 0; k < 2; k++) begin
      held[k] = ledger.usage_of(2 + k);
      if (held[k] <= ledger.cfg.minimum[2 + k])
        fail($sformatf("class %0d holds %0d cells, not above its MIN", 2 + k, held[k]),
             "testbench");
    end

    progress("classes 4 and 5 take the rest with ALPHA 7 and 0");
    set_reg(PAL_REG_CREDIT_CAP, 4, CAP_OPEN);
    settle("class 4 at its threshold");
    set_reg(PAL_REG_CREDIT_CAP, 5, CAP_OPEN);
    settle("class 5 at its threshold");

    progress($sformatf("B releases classes 2 and 3, %0d and %0d cells to free", held[0], held[1]));
    mark = ledger.grants;
    ledger.crossed_min[2] = 0;
    ledger.crossed_min[3] = 0;
    ledger.grants_beside_frees = 0;
    hold_at_b(0);
    settle("classes 2 and 3 freed");
    progress($sformatf(
             "%0d credits granted during the frees, %0d of them within %0d cycles of frees of two classes",
             ledger.grants - mark, ledger.grants_beside_frees, pal_adm_ledger::NEAR));
    expectations++;
    for (int c = 2; c <= 3; c++) begin
      if (!ledger.crossed_min[c])
        fail($sformatf("class %0d was not freed through its MIN", c), "testbench");
      if (ledger.usage_of(c) != 0)
        fail($sformatf("class %0d still holds %0d cells", c, ledger.usage_of(c)), "testbench");
    end
    if (ledger.grants_beside_frees == 0)
      fail("no credit was granted beside frees of two classes", "testbench");
    probe_pool("after the frees");
  endtask

  // Measure the free pool as the bridge sees it: class 3, empty, with MIN 0
  // and ALPHA 7, takes every free cell up to 16 and most of a larger pool.
  // Its reserve moves to a spare class first, so that the pool stays as it
  // was for the classes that wait.
  task probe_pool(string label);
    int want;
    int moved;
    moved = ledger.cfg.minimum[3];
    set_reg(PAL_REG_MIN, spares[0], ledger.cfg.minimum[spares[0]] + moved);
    set_reg(PAL_REG_MIN, 3, 0);
    set_reg(PAL_REG_ALPHA, 3, 7);
    set_reg(PAL_REG_CREDIT_CAP, 3, CAP_OPEN);
    want = ledger.predict(3);
    settle($sformatf("%s, pool probe", label));
    expect_credits(3, want, $sformatf("%s, free pool taken by the probe class", label));
    set_reg(PAL_REG_CREDIT_CAP, 3, 0);
    spend(3);
    set_reg(PAL_REG_ALPHA, 3, 3);
    set_reg(PAL_REG_MIN, 3, moved);
    set_reg(PAL_REG_MIN, spares[0], ledger.cfg.minimum[spares[0]] - moved);
    settle($sformatf("%s, probe class empty", label));
  endtask

  // MIN of a class rewritten above and below its usage while its cells are
  // freed, so that frees meet MIN changes, with classes 4 and 5 waiting
  task min_writes_during_frees();
    int writes;
    int value;
    progress("class 2 fills A's store again while B holds it");
    hold_at_b(8'h04);
    set_reg(PAL_REG_CREDIT_CAP, 2, PAL_RST_CREDIT_CAP);
    env.drv[0].allow_packets(2, -1);
    load_class(0, 2, 100, 1);
    settle("class 2 at its threshold");
    load_class(0, 2, 0, 1);
    set_reg(PAL_REG_CREDIT_CAP, 2, 0);
    spend(2);
    settle("class 2 holds cells only");
    progress($sformatf("B releases class 2, MIN of class 2 rewritten while its %0d cells are freed",
                       ledger.usage_of(2)));
    hold_at_b(0);
    writes = 0;
    while (ledger.usage_of(2) > 0 && writes < 400) begin
      value = (writes % 2 == 0) ? ledger.usage_of(2) + 6 : ledger.usage_of(2) - 6;
      if (value < 0) value = 0;
      set_reg(PAL_REG_MIN, 2, value);
      writes++;
    end
    progress($sformatf("%0d writes of MIN[2] during the frees", writes));
    set_reg(PAL_REG_MIN, 2, 100);
    settle("class 2 freed under MIN writes");
    expectations++;
    if (ledger.usage_of(2) != 0)
      fail($sformatf("class 2 still holds %0d cells", ledger.usage_of(2)), "testbench");
    probe_pool("after the MIN writes");
  endtask

  // Best-effort classes up to the point where they are dropped, and back
  task best_effort_edges();
    int drops;
    int mark;
    int crossing[3] = '{11, 12, 12};
    progress("best-effort classes 6 (MIN 0, ALPHA 3) and 7 (MIN 40, ALPHA 7) held by B");
    set_reg(PAL_REG_CREDIT_CAP, 4, 0);
    set_reg(PAL_REG_CREDIT_CAP, 5, 0);
    set_reg(PAL_REG_MIN, 6, 0);
    set_reg(PAL_REG_MIN, 7, 40);
    set_reg(PAL_REG_ALPHA, 7, 7);
    settle("best-effort settings");
    dial_free(260);
    hold_at_b(8'hC0);

    // Class 6 until it is dropped twice
    mark = ledger.want_drop;
    for (int k = 0; k < 40 && ledger.want_drop - mark < 2; k++) begin
      send_packets(6, 1, 32);
      settle($sformatf("class 6 packet %0d", k));
    end
    if (ledger.want_drop - mark < 2) fail("class 6 was never dropped twice", "testbench");

    // Class 7 below its MIN goes by the sum of usage, then by the pool
    mark = ledger.want_drop;
    for (int k = 0; k < 24 && ledger.want_drop == mark; k++) begin
      send_packets(7, 1, 32);
      settle($sformatf("class 7 packet %0d", k));
    end
    if (ledger.want_drop == mark) fail("class 7 was never dropped", "testbench");

    // And back: B lets both go and A frees their cells
    progress("B releases classes 6 and 7");
    hold_at_b(0);
    settle("classes 6 and 7 freed");
    drops = ledger.want_drop;
    for (int k = 0; k < 3; k++) begin
      send_packets(6, 1, 32);
      settle($sformatf("class 6 packet after the frees %0d", k));
    end
    if (ledger.want_drop != drops) fail("class 6 dropped after its cells were freed", "admission");

    // Class 7 below a fresh MIN with a reservation that crosses it: its
    // usage above MIN is zero, so the committed total alone decides
    progress("class 7 below a new MIN of 20, a reservation of 32 crossing it, 11 and 12 free cells");
    set_reg(PAL_REG_ALPHA, 7, 0);
    set_reg(PAL_REG_MIN, 7, 20);
    foreach (crossing[k]) begin
      drops = ledger.want_drop;
      dial_free(crossing[k]);
      send_packets(7, 1, 4);
      settle($sformatf("class 7 below MIN, %0d free cells", crossing[k]));
      expectations++;
      if (ledger.want_drop - drops != (crossing[k] < 12))
        fail($sformatf("class 7 below MIN with %0d free cells: %s expected", crossing[k],
                       (crossing[k] < 12) ? "a drop" : "a grant"), "testbench");
    end
    set_reg(PAL_REG_ALPHA, 7, 7);
    set_reg(PAL_REG_MIN, 7, 40);

    progress("BE_MAX 8, class 7 packets of up to 12 cells");
    set_reg(PAL_REG_BE_MAX, 0, 8);
    mark = ledger.want_oversize;
    for (int k = 0; k < 20 && ledger.want_oversize - mark < 2; k++) begin
      send_packets(7, 1, 12);
      settle($sformatf("class 7 packet with BE_MAX 8, %0d", k));
    end
    if (ledger.want_oversize - mark < 2) fail("fewer than two packets were cut", "testbench");
    set_reg(PAL_REG_BE_MAX, 0, PAL_RST_BE_MAX);
    settle("BE_MAX 32");
  endtask

  // Lossless beats without credit: within MIN, at the committed limit, and
  // with no alpha test
  task uncredited_edges();
    bit [31:0] data;
    int u[PAL_CLASSES];
    progress("class 5 without credit, held by B, with every lossless class capped");
    set_reg(PAL_REG_CREDIT_CAP, 5, 0);
    spend(5);
    settle("class 5 empty");
    hold_at_b(8'h20);
    send_uncredited(5, 1);
    dial_free(40);
    send_packets(5, UNCREDITED_LIMIT, 1);
    settle("class 5 far-end credit used");

    set_reg(PAL_REG_MIN, 5, 1);
    dial_free(0);
    send_packets(5, 1, 1);
    settle("class 5 below MIN with no free cell");
    expectations++;
    if (ledger.waiting.size() != 0 || ledger.usage_of(5) != 1)
      fail("class 5 below its MIN was not admitted by the sum of usage", "admission");

    send_packets(5, 1, 1);
    settle("class 5 at MIN with no free cell");
    expectations++;
    if (ledger.waiting.size() != 1) fail("class 5 at its MIN was admitted with no free cell",
                                         "admission");
    dial_free(1);
    settle("class 5 at MIN, one free cell");
    expectations++;
    if (ledger.waiting.size() != 0) fail("class 5 still waits with one free cell", "admission");

    progress("class 5 above MIN with ALPHA 0: the alpha test does not apply");
    set_reg(PAL_REG_ALPHA, 5, 0);
    set_reg(PAL_REG_MIN, 5, 0);
    dial_free(5);
    ledger.usage(u);
    if (ledger.grant_ok(u, ledger.cfg, 5, 1))
      fail("class 5 would take a credit here, so the case shows nothing", "testbench");
    send_packets(5, 6, 1);
    settle("class 5 past its alpha threshold");
    expectations++;
    if (ledger.waiting.size() != 1)
      fail($sformatf("%0d class 5 beats wait, expected 1 after 5 cells", ledger.waiting.size()),
           "admission");
    dial_free(1);
    settle("class 5, one more free cell");

    env.apb[0].read(PAL_REG_IRQ_STATUS, data);
    expectations++;
    if (!data[PAL_IRQ_CREDIT_ERR_BIT]) fail("IRQ_STATUS.CREDIT_ERR clear after beats without credit");
    env.apb[0].write(PAL_REG_IRQ_STATUS, 1 << PAL_IRQ_CREDIT_ERR_BIT);
    env.apb[0].read(PAL_REG_IRQ_STATUS, data);
    if (data[PAL_IRQ_CREDIT_ERR_BIT]) fail("IRQ_STATUS.CREDIT_ERR not cleared");
    send_uncredited(5, 0);
    hold_at_b(0);
    settle("class 5 freed");
  endtask

  // Back to the reset values under mixed traffic
  task wrap_up();
    int value;
    int delivered;
    int admitted;
    progress("settings back to their reset values, mixed traffic");
    for (int c = 0; c < PAL_CLASSES; c++) begin
      set_reg(PAL_REG_MIN, c, PAL_RST_MIN);
      set_reg(PAL_REG_ALPHA, c, PAL_RST_ALPHA);
      set_reg(PAL_REG_CREDIT_CAP, c, PAL_RST_CREDIT_CAP);
    end
    for (int c = 0; c < PAL_LOSSLESS; c++) begin
      env.drv[0].allow_packets(c, -1);
      load_class(0, c, 100, 1);
    end
    cycles(3000);
    for (int c = 0; c < PAL_CLASSES; c++) env.drv[0].allow_packets(c, -1);
    load(0, 30, 4);
    cycles(3000);
    load(0, 0);
    settle("mixed traffic");
    drain();
    settle("drained");

    env.apb[0].read_counter(PAL_CNT_CREDIT_ERR, value);
    progress($sformatf("A CREDIT_ERR %0d, expected %0d", value, ledger.want_credit_err));
    if (value != ledger.want_credit_err)
      fail($sformatf("A CREDIT_ERR %0d, expected %0d", value, ledger.want_credit_err), "admission");
    progress($sformatf("A BE_DROP %0d, OVERSIZE %0d, expected %0d and %0d", seen_drop,
                       seen_oversize, ledger.want_drop, ledger.want_oversize));
    delivered = env.sb[0].delivered_packets[6] + env.sb[0].delivered_packets[7];
    admitted = ledger.be_admitted[6] + ledger.be_admitted[7];
    progress($sformatf("B delivered %0d best-effort packets, A admitted %0d", delivered, admitted));
    if (delivered != admitted)
      fail($sformatf("B delivered %0d best-effort packets, A admitted %0d", delivered, admitted),
           "admission");
    check_counters(0);
    check_counters(1);
  endtask

  virtual task body();
    // Small far-end limits, so that few cells pass to B while it holds a class
    env.regs[0].credit_limit[5] = UNCREDITED_LIMIT;
    env.regs[0].credit_limit[6] = BE_LIMIT;
    env.regs[0].credit_limit[7] = BE_LIMIT;
    env.apply_regs(0);
    load(0, 0);
    load(1, 0);
    cycles(600);
    ledger = new(env);
    ledger.sync(now());
    fork
      watch();
    join_none
    bring_up();
    settle("after reset");
    for (int c = 0; c < PAL_LOSSLESS; c++)
      expect_credits(c, PAL_RST_CREDIT_CAP, "CREDIT_CAP at reset");

    min_edges();
    alpha_one_class();
    alpha_several_classes();
    frees_with_grants();
    min_writes_during_frees();
    best_effort_edges();
    uncredited_edges();
    wrap_up();
    progress($sformatf(
             "%0d checks at rest, %0d exact expectations, %0d credits checked against the rule, %0d refused, %0d cells freed, %0d best-effort packets dropped, %0d cut",
             cases, expectations, ledger.grants, ledger.refused, ledger.frees, ledger.want_drop,
             ledger.want_oversize));
    if (ledger.refused > pal_adm_ledger::REPORTED)
      fail($sformatf("%0d credits the rule refuses, the first %0d of them reported",
                     ledger.refused, pal_adm_ledger::REPORTED), "admission");
  endtask
endclass
