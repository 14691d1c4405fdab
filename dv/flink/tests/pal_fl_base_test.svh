// Base test of the back-to-back flit link bench

class fl_test;
  fl_env env;
  string name;
  bit random_start;

  function new(fl_env env, string name);
    this.env = env;
    this.name = name;
    env.test_name = name;
  endfunction

  // Narrow the configuration; the base keeps the reset values
  virtual function void configure();
    env.cfg.set_defaults();
  endfunction

  virtual task body();
  endtask

  // Run both blocks from their start state, with the link down and every
  // input idle, then leave the reset to bring_up. The bound checkers mean
  // nothing before the first reset.
  task free_run();
    $assertoff(0);
    env.armed = 0;
    env.vif[0].rst_n = 1;
    env.vif[1].rst_n = 1;
    env.progress("both blocks running from their start state");
    env.cycles(50);
    env.armed = 1;
    env.vif[0].rst_n = 0;
    env.vif[1].rst_n = 0;
    env.cycles(2);
    $asserton(0);
  endtask

  // Reset both blocks, program them in the reset hold and wait for ACTIVE
  virtual task bring_up();
    env.power_up();
    env.program_both();
    env.wait_both_active();
    env.progress("both blocks ACTIVE");
  endtask

  task run();
    int unsigned seed;
    seed = $urandom;
    $display("flit link top-level test %s", name);
    configure();
    env.phy.train_len = env.cfg.retrain_len;
    $display("configuration: %s", env.cfg.describe());
    if (random_start) free_run();
    bring_up();
    body();
    env.progress("final checks");
    env.final_checks();
    env.cov.report(name);
  endtask

  // A measured figure against its target
  function void figure(string what, real value, real target, bit at_most, string unit);
    bit ok;
    ok = at_most ? value <= target : value >= target;
    $display("figure %s: %0.2f%s, target %s %0.2f%s (make fltop-%s): %s", what, value, unit,
             at_most ? "at most" : "at least", target, unit, name, ok ? "met" : "MISSED");
    if (!ok) env.model.fail(0, $sformatf("target missed: %s", what), "target");
  endfunction

  // A model count that the scenario must produce
  function void expect_count(int s, int index, longint low, longint high, string why);
    longint v;
    v = env.model.side[s].cnt[index];
    if (v < low || v > high)
      env.model.fail(
          s, $sformatf(
          "%s: %s is %0d, expected %0d to %0d", why, env.sb.counter_names[index], v, low, high));
  endfunction

  task run_for(int n);
    env.load(1);
    env.cycles(n);
  endtask

  // Wait until a condition on the sender model, polled every cycle
  task wait_next_at_least(int s, longint value, int max_cycles);
    int n;
    n = 0;
    while (env.model.side[s].next_abs < value && n < max_cycles) begin
      env.cycles(1);
      n++;
    end
    if (n >= max_cycles) env.model.fail(s, $sformatf("flit %0d never sent", value));
  endtask

  // Next sequence number a side will send, some flits ahead, as on the wire
  function int seq_ahead(int s, int ahead);
    return int'((env.model.side[s].next_abs + ahead) % 1024);
  endfunction

  function fl_flit_txn good_frame();
    fl_flit_txn t;
    t = new();
    if (!t.randomize() with {
          frame == FRAME_GOOD;
          gap_before == 0;
          gap_mid == 0;
        })
      $error("frame draw failed");
    return t;
  endfunction

  function fl_flit_txn bad_frame(frame_e kind, int n);
    fl_flit_txn t;
    t = new();
    t.bad_pct = 100;
    // Turn the frame mix off, because the frame and its length are fixed
    // here. Verilator draws a dist choice before the inline constraints and
    // then fails the draw.
    t.c_frame.constraint_mode(0);
    if (!t.randomize() with {
          frame == kind;
          beats == n;
          gap_before == 0;
          gap_mid == 0;
        })
      $error("frame draw failed");
    return t;
  endfunction

  // Wait for a pick to act
  task wait_picked(fl_pick p, int max_cycles);
    int n;
    n = 0;
    while (p.acted < p.count && n < max_cycles) begin
      env.cycles(1);
      n++;
    end
    if (p.acted < p.count)
      env.model.fail(0, $sformatf("channel fault acted %0d of %0d times", p.acted, p.count));
  endtask
endclass
