// Base test of the traffic manager bench

class tm_test;
  tm_env env;
  string name;
  int drain_cycles = 60000;
  bit expect_empty = 1;

  function new(tm_env env, string name);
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

  // Reset, program, and end the discard that each context leaves reset in
  virtual task bring_up();
    env.reset_block(8);
    env.program_regs();
    env.flush_contexts();
    env.progress("block programmed and every class context flushed");
  endtask

  task run();
    $display("traffic manager top-level test %s", name);
    configure();
    $display("configuration: %s", env.cfg.describe());
    bring_up();
    body();
    env.progress("draining");
    env.drain(drain_cycles);
    env.sb.final_owed();
    env.progress("reading the counters");
    env.check_counters(expect_empty);
    env.check_irq();
    env.cov.report(name);
  endtask

  // A measured figure against its target, failed under its own kind
  function void figure(string what, real value, real target, bit at_most, string unit,
                       string kind = "target");
    bit ok;
    ok = at_most ? value <= target : value >= target;
    $display("figure %s: %0.2f%s, target %s %0.2f%s (make tmtop-%s): %s", what, value, unit,
             at_most ? "at most" : "at least", target, unit, name, ok ? "met" : "MISSED");
    if (!ok) env.sb.fail(kind, $sformatf("target missed: %s", what));
  endfunction

  // A drawn packet of the source's mix
  function tm_pkt draw(size_mix_e mix, int bad_pct = 0);
    tm_pkt p;
    p = new();
    p.mix = mix;
    p.max_len = env.cfg.max_len;
    p.bad_pct = bad_pct;
    if (!p.randomize()) $error("packet draw failed");
    return p;
  endfunction

  // A packet without the solver
  function tm_pkt make(int cls, int port, int len);
    tm_pkt p;
    p = new();
    p.max_len = env.cfg.max_len;
    p.set(3'(cls), 3'(port), len);
    return p;
  endfunction

  // Keep the source at least this many packets ahead
  task feed_for(int n, int depth, size_mix_e mix, int port = -1, int bad_pct = 0);
    repeat (n / 8) begin
      while (env.src.backlog() < depth) begin
        tm_pkt p;
        p = draw(mix, bad_pct);
        if (port >= 0) p.port = 3'(port);
        env.src.push(p);
      end
      env.cycles(8);
    end
  endtask

  // Random length in bytes of a mix, drawn with $urandom
  function int any_len(size_mix_e mix);
    case (mix)
      SIZE_SMALL: return 60 + $urandom % 197;
      SIZE_JUMBO: return 4096 + $urandom % 5121;
      default: begin
        int r;
        r = $urandom % 10;
        if (r < 4) return 60 + $urandom % 69;
        if (r < 8) return 129 + $urandom % 1390;
        return 1519 + $urandom % 7698;
      end
    endcase
  endfunction
endclass
