// One-class egress tests

// One class alone in both directions, goodput at B's egress
class pal_test_goodput_one_class extends pal_test_base;
  localparam int GOODPUT_CYCLES = 20000;
  int cls;
  int len_max;

  function new(string name, pal_env env, int cls, int len_max);
    super.new(name, env);
    this.cls = cls;
    this.len_max = len_max;
  endfunction

  virtual task body();
    real percent;
    longint mark_all;
    longint mark_class;
    int credit_peak;
    pal_die_monitor mon_b;
    mon_b = env.mon[1];
    load(0, 0);
    load(1, 0);
    load_class(0, cls, 100, len_max);
    load_class(1, cls, 100, len_max);
    progress($sformatf("class %0d alone both ways, packets of 1 to %0d cells", cls, len_max));
    cycles(2000);
    mark_all = mon_b.egress_beats;
    mark_class = mon_b.egress_class_beats[cls];
    credit_peak = 0;
    fork
      measure_goodput(1, GOODPUT_CYCLES, percent);
      repeat (GOODPUT_CYCLES) begin
        cycles(1);
        if (env.model[0].credit_used(cls) > credit_peak)
          credit_peak = env.model[0].credit_used(cls);
      end
    join
    progress($sformatf(
             "class %0d goodput at B's egress %0.2f%% over %0d cycles (target %0.1f%%), A's far-end credit in use at most %0d of %0d cells",
             cls,
             percent,
             GOODPUT_CYCLES,
             GOODPUT_TARGET,
             credit_peak,
             env.model[0].credit_limit[cls]
             ));
    if (mon_b.egress_beats - mark_all != mon_b.egress_class_beats[cls] - mark_class)
      fail("beats of other classes left B's egress");
    if (percent < GOODPUT_TARGET)
      fail($sformatf("class %0d goodput %0.2f%% below %0.1f%%", cls, percent, GOODPUT_TARGET));
    drain();
    check_counters(0);
    check_counters(1);
  endtask
endclass

// One class alone under XOFF episodes and TREADY at 90%, lossless then
// best-effort
class pal_test_xoff_one_class extends pal_test_base;
  int classes[2] = '{2, 7};
  int lengths[2] = '{8, PAL_RST_BE_MAX};

  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_XOFF_BACKPRESSURE, CP_XOFF_BOUND_REACHED, CP_CLASS_STREAK};
  endfunction

  virtual task body();
    foreach (classes[k]) begin
      int c;
      c = classes[k];
      load(0, 0);
      load(1, 0);
      load_class(0, c, 100, lengths[k]);
      load_class(1, c, 100, lengths[k]);
      for (int s = 0; s < SIDES; s++) begin
        env.drv[s].stop = 0;
        ready(s, 90);
        env.mon[s].watch_streak(c);
      end
      progress($sformatf("class %0d alone, TREADY 90%%, XOFF episodes", c));
      for (int e = 0; e < 40; e++) begin
        int s;
        s = (e % 3 == 2) ? 0 : 1;
        cycles(50 + $urandom_range(250));
        xoff_class(s, c, 1);
        cycles(1 + $urandom_range(80));
        xoff_class(s, c, 0);
      end
      cycles(200);
      for (int s = 0; s < SIDES; s++) env.mon[s].watch_streak(-1);
      progress($sformatf(
               "class %0d: at most %0d and %0d beats after a sampled XOFF (limit %0d), longest runs %0d and %0d beats",
               c,
               env.mon[0].xoff_follow_max,
               env.mon[1].xoff_follow_max,
               XOFF_BEATS_MAX,
               env.mon[0].streak_max,
               env.mon[1].streak_max
               ));
      if (env.mon[0].streak_max >= 16 || env.mon[1].streak_max >= 16) env.cov.hit(CP_CLASS_STREAK);
      drain();
    end
    if (env.mon[0].xoff_follow_max == XOFF_BEATS_MAX || env.mon[1].xoff_follow_max == XOFF_BEATS_MAX)
      env.cov.hit(CP_XOFF_BOUND_REACHED);
  endtask
endclass
