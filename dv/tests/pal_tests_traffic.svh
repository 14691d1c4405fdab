// Traffic, throughput and latency tests

// Register reset values, clamps and refusals, then light traffic
class pal_test_smoke extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
  endfunction

  // Reset values, clamps, refusals and unmapped addresses
  task register_checks(int s);
    bit [31:0] data;
    pal_apb_agent apb;
    apb = env.apb[s];
    progress($sformatf("register checks on %s", env.side_name[s]));
    apb.expect_value(PAL_REG_BE_MAX, PAL_RST_BE_MAX);
    apb.expect_value(PAL_REG_WINDOW, PAL_RST_WINDOW);
    apb.expect_value(PAL_REG_REPLAY_TIMER, PAL_RST_REPLAY_TIMER);
    apb.expect_value(PAL_REG_COAL_BOUND, PAL_RST_COAL_BOUND);
    apb.expect_value(PAL_REG_REFRESH, PAL_RST_REFRESH);
    apb.expect_value(PAL_REG_REPLAY_THRESH, PAL_RST_REPLAY_THRESH);
    apb.expect_value(PAL_REG_RETRAIN_LIMIT, PAL_RST_RETRAIN_LIMIT);
    apb.expect_value(PAL_REG_RETRAIN_TIMEOUT, PAL_RST_RETRAIN_TIMEOUT);
    for (int c = 0; c < PAL_CLASSES; c++) begin
      apb.expect_value(PAL_REG_MIN + 12'(4 * c), PAL_RST_MIN);
      apb.expect_value(PAL_REG_ALPHA + 12'(4 * c), PAL_RST_ALPHA);
      apb.expect_value(PAL_REG_CREDIT_CAP + 12'(4 * c), PAL_RST_CREDIT_CAP);
      apb.expect_value(PAL_REG_QUANTUM + 12'(4 * c), PAL_RST_QUANTUM);
      apb.expect_value(PAL_REG_RX_ALLOC + 12'(4 * c), PAL_RST_RX_ALLOC);
      apb.expect_value(PAL_REG_CREDIT_LIMIT + 12'(4 * c), PAL_RST_CREDIT_LIMIT);
    end

    // Unmapped and misaligned addresses
    apb.read(12'h034, data, 1);
    if (data != 0) fail($sformatf("%s unmapped read returns %0h", env.side_name[s], data));
    apb.read(12'h005, data, 1);
    apb.write(12'h3F0, 32'h1234, 1);

    // Clamps and the receive allocation refusal
    apb.write(PAL_REG_RX_ALLOC, 129, 1);
    apb.expect_value(PAL_REG_RX_ALLOC, PAL_RST_RX_ALLOC);
    apb.write(PAL_REG_BE_MAX, 0);
    apb.expect_value(PAL_REG_BE_MAX, 1);
    apb.write(PAL_REG_BE_MAX, 5000);
    apb.expect_value(PAL_REG_BE_MAX, 2048);
    apb.write(PAL_REG_BE_MAX, PAL_RST_BE_MAX);
    apb.write(PAL_REG_QUANTUM + 12'h4, 0);
    apb.expect_value(PAL_REG_QUANTUM + 12'h4, 1);
    apb.write(PAL_REG_QUANTUM + 12'h4, PAL_RST_QUANTUM);
    apb.write(PAL_REG_MIN + 12'h8, 3000);
    apb.expect_value(PAL_REG_MIN + 12'h8, 2048);
    apb.write(PAL_REG_MIN + 12'h8, PAL_RST_MIN);
    apb.write(PAL_REG_CREDIT_LIMIT + 12'hC, 2000);
    apb.expect_value(PAL_REG_CREDIT_LIMIT + 12'hC, 1024);
    apb.write(PAL_REG_CREDIT_LIMIT + 12'hC, PAL_RST_CREDIT_LIMIT);
    env.cov.hit(CP_WINDOW_CLAMP);
  endtask

  virtual task body();
    register_checks(0);
    register_checks(1);
    load(0, 20);
    load(1, 20);
    cycles(3000);
    drain();
    check_counters(0);
    check_counters(1);
  endtask
endclass

// Payload goodput with every class loaded both ways
class pal_test_goodput extends pal_test_base;
  localparam int GOODPUT_CYCLES = 20000;

  function new(string name, pal_env env);
    super.new(name, env);
  endfunction

  virtual task body();
    real percent;
    load(0, 100, 8);
    load(1, 100, 8);
    cycles(2000);
    measure_goodput(1, GOODPUT_CYCLES, percent);
    progress($sformatf(
             "goodput at B's egress %0.2f%% over %0d cycles (target %0.1f%%)",
             percent,
             GOODPUT_CYCLES,
             GOODPUT_TARGET
             ));
    if (percent < GOODPUT_TARGET)
      fail($sformatf("goodput %0.2f%% below %0.1f%%", percent, GOODPUT_TARGET));
    drain();
    check_counters(0);
    check_counters(1);
  endtask
endclass

// Ingress to PHY and PHY to egress latency of single cells on an idle link
class pal_test_latency extends pal_test_base;
  localparam int TX_LATENCY_MAX = 12;
  localparam int RX_LATENCY_MAX = 14;

  function new(string name, pal_env env);
    super.new(name, env);
  endfunction

  virtual task body();
    int tx_worst;
    int rx_worst;
    pal_die_monitor mon_a;
    pal_die_monitor mon_b;
    pal_phy_channel chan;
    mon_a = env.mon[0];
    mon_b = env.mon[1];
    chan  = env.chan;
    load(0, 0);
    load(1, 0);
    tx_worst = 0;
    rx_worst = 0;
    for (int trial = 0; trial < 16; trial++) begin
      int c;
      int before_tx;
      longint before_in;
      longint before_eg;
      int tx_latency;
      int rx_latency;
      c = trial % PAL_LOSSLESS;
      if (trial == 8) begin
        if (!env.regs[0].randomize() with {
              refresh == 37;
              coal_bound == 3;
            })
          fail("registers of A failed to randomize");
        if (!env.regs[1].randomize() with {
              refresh == 37;
              coal_bound == 3;
            })
          fail("registers of B failed to randomize");
        env.apply_regs(0);
        env.apply_regs(1);
        progress("refresh and coalescing timers shortened so control flits meet data flits");
      end
      cycles(200 + $urandom_range(150));
      while (env.drv[0].credit[c] == 0) cycles(1);
      before_tx = chan.data_start_count[0];
      before_in = mon_a.ingress_beats;
      before_eg = mon_b.egress_beats;
      env.drv[0].allow_packets(c, 1);
      load_class(0, c, 100, 1);
      while (mon_a.ingress_beats == before_in) cycles(1);
      while (chan.data_start_count[0] == before_tx) cycles(1);
      while (mon_b.egress_beats == before_eg) cycles(1);
      load_class(0, c, 0, 1);
      tx_latency = chan.data_start_cycle[0] - mon_a.ingress_cycle;
      // The beat is presented one edge before the edge that first samples it
      rx_latency = mon_b.egress_rise_cycle - 1 - chan.rx_data_end_cycle;
      progress($sformatf(
               "class %0d: ingress to PHY %0d cycles, last PHY beat to egress %0d cycles",
               c,
               tx_latency,
               rx_latency
               ));
      if (tx_latency > tx_worst) tx_worst = tx_latency;
      if (rx_latency > rx_worst) rx_worst = rx_latency;
    end
    progress($sformatf(
             "worst ingress to PHY %0d cycles (limit %0d), last PHY beat to egress %0d (limit %0d)",
             tx_worst,
             TX_LATENCY_MAX,
             rx_worst,
             RX_LATENCY_MAX
             ));
    if (tx_worst > TX_LATENCY_MAX) fail($sformatf("ingress to PHY latency %0d cycles", tx_worst));
    if (rx_worst > RX_LATENCY_MAX) fail($sformatf("PHY to egress latency %0d cycles", rx_worst));
    for (int c = 0; c < PAL_CLASSES; c++) env.drv[0].allow_packets(c, -1);
    drain();
  endtask
endclass

// Goodput at a flit error rate of 1 in 100 against the error-free figure
class pal_test_errors extends pal_test_base;
  localparam int GOODPUT_CYCLES = 20000;
  localparam real ERROR_RATIO_TARGET = 0.75;

  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_CRC_ERR, CP_SEQ_AHEAD, CP_REWIND};
  endfunction

  virtual task body();
    real clean;
    real noisy;
    load(0, 100, 8);
    load(1, 100, 8);
    cycles(2000);
    measure_goodput(1, GOODPUT_CYCLES, clean);
    progress($sformatf("error-free goodput %0.2f%%", clean));
    bit_errors(0, 100);
    bit_errors(1, 100);
    cycles(500);
    measure_goodput(1, GOODPUT_CYCLES, noisy);
    progress($sformatf(
             "goodput at 1 flit error in 100: %0.2f%%, %0.1f%% of error-free (target %0.0f%%), %0d and %0d flits hit",
             noisy,
             100.0 * noisy / clean,
             100.0 * ERROR_RATIO_TARGET,
             env.chan.flips[0],
             env.chan.flips[1]
             ));
    if (noisy < ERROR_RATIO_TARGET * clean)
      fail($sformatf(
           "goodput with errors %0.2f%% is below %0.0f%% of %0.2f%%",
           noisy,
           100.0 * ERROR_RATIO_TARGET,
           clean
           ));
    drain();
    check_counters(0);
    check_counters(1);
  endtask
endclass

// XOFF toggled at random on every class under backpressure
class pal_test_xoff_beats extends pal_test_base;
  localparam int CHANGES = 200;

  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_XOFF_BACKPRESSURE};
  endfunction

  // Toggle the XOFF of a set of classes every 10 to 40 cycles
  function void toggle(int s, int percent, bit [7:0] classes);
    pal_sink_cfg sink;
    sink = env.drv[s].sink;
    sink.c_ready_default.constraint_mode(0);
    sink.c_xoff_default.constraint_mode(0);
    if (!sink.randomize() with {
          ready_pct == percent;
          xoff_mode == XOFF_TOGGLE;
          xoff_classes == classes;
          period_min == 10;
          period_max == 40;
        })
      fail("sink failed to randomize");
    env.drv[s].apply_sink();
  endfunction

  virtual task body();
    load(0, 80, 6);
    load(1, 80, 6);
    toggle(1, 50, 8'hFF);
    toggle(0, 60, 8'h0F);
    while (env.drv[0].xoff_changes < CHANGES || env.drv[1].xoff_changes < CHANGES) cycles(1);
    xoff(0, 0);
    xoff(1, 0);
    progress($sformatf(
             "at most %0d and %0d beats followed a sampled XOFF (limit %0d)",
             env.mon[0].xoff_follow_max,
             env.mon[1].xoff_follow_max,
             XOFF_BEATS_MAX
             ));
    drain();
  endtask
endclass

// Best-effort packets longer than BE_MAX
class pal_test_oversize extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_OVERSIZE};
  endfunction

  virtual task body();
    int value;
    int drops;
    if (!env.regs[0].randomize() with {be_max == 4;}) fail("registers of A failed to randomize");
    if (!env.regs[1].randomize() with {be_max == 1;}) fail("registers of B failed to randomize");
    env.apply_regs(0);
    env.apply_regs(1);
    progress("BE_MAX 4 at A and 1 at B, best-effort packets of up to 10 cells");
    load(0, 10, 4);
    load(1, 10, 4);
    for (int s = 0; s < SIDES; s++) begin
      load_class(s, 6, 40, 10);
      load_class(s, 7, 40, 10);
    end
    cycles(4000);
    drain();
    for (int s = 0; s < SIDES; s++) begin
      env.apb[s].read_counter(PAL_CNT_BE_DROP, drops);
      env.apb[s].read_counter(PAL_CNT_OVERSIZE, value);
      progress($sformatf(
               "%s OVERSIZE %0d, expected %0d, BE_DROP %0d",
               env.side_name[s],
               value,
               env.sb[s].oversize_packets,
               drops
               ));
      if (drops != 0)
        fail($sformatf(
             "%s dropped %0d best-effort packets with an empty pool", env.side_name[s], drops));
      if (value != env.sb[s].oversize_packets)
        fail($sformatf(
             "%s OVERSIZE %0d, expected %0d", env.side_name[s], value, env.sb[s].oversize_packets));
      if (env.sb[s].oversize_packets > 0) env.cov.hit(CP_OVERSIZE);
      check_counters(s);
    end
  endtask
endclass

// The bridges run from a random state before the first reset
class pal_test_random_init extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    random_start = 1;
    need = '{CP_RANDOM_INIT};
  endfunction

  virtual task body();
    for (int s = 0; s < SIDES; s++) check_reset_values(s);
    env.cov.hit(CP_RANDOM_INIT);
    bring_up();
    load(0, 50, 6);
    load(1, 50, 6);
    cycles(3000);
    drain();
    check_counters(0);
    check_counters(1);
  endtask
endclass
