// Corner cases and review findings

// Reset of the block with a packet of every class half sent
class tm_test_reset_mid extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  task mid_reset(int round);
    bit [31:0] v;
    bit err;
    int open;
    env.progress($sformatf("round %0d: traffic end_cycle every class is inside a packet", round));
    for (int c = 0; c < 8; c++) env.src.push(make(c, $urandom % 8, 4096 + $urandom % 4096));
    open = 0;
    while (open < 8) begin
      env.cycles(1);
      open = 0;
      for (int c = 0; c < 8; c++) if (env.src.cur[c] != null && env.src.beat[c] > 1) open++;
      for (int c = 0; c < 8; c++)
        if (env.src.pending[c].size() == 0 && env.src.cur[c] == null)
          env.src.push(make(c, $urandom % 8, 4096 + $urandom % 4096));
    end
    env.progress("resetting the block; the source holds its beat and an APB read waits");
    env.reset_block(6, 1, PAL_TM_REG_SHARED);
    v = env.first_read;
    err = env.first_read_err;
    env.sb.check(!err && v == 2808, "reset", $sformatf(
                 "APB read of SHARED in the first cycle after reset gave %0d, pslverr %0b", v, err));
    env.cfg.set_defaults();
    env.program_regs();
    for (int c = 0; c < 8; c++)
      if (env.src.cur[c] == null) env.src.push(make(c, c, 64));
    repeat (200) env.src.push(draw(SIZE_MIXED));
    while (!env.src.idle()) env.cycles(64);
  endtask

  virtual task body();
    env.src.hold_through_reset = 1;
    mid_reset(0);
    mid_reset(1);
  endtask
endclass

// One-beat packets back to back on one queue
class tm_test_back_to_back extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    env.src.interleave = 0;
    env.progress("3000 one-beat packets on queue 43, then on every queue");
    repeat (3000) env.src.push(make(3, 5, 1 + $urandom % 64));
    while (!env.src.idle()) env.cycles(64);
    for (int n = 0; n < 3000; n++) env.src.push(make($urandom % 8, $urandom % 8, 1 + $urandom % 64));
    while (!env.src.idle()) env.cycles(64);
  endtask
endclass

// A source that ignores XOFF: lossless overruns are cut, counted and raise the interrupt
class tm_test_xoff_ignored extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    env.src.ignore_xoff = 1;
    env.sb.lossless_cut_allowed = -1;
    env.mac[0].mode = READY_LOW;
    env.progress("class 0 to port 0 with port 0 stopped and XOFF ignored");
    repeat (700) env.src.push(make(0, 0, any_len(SIZE_MIXED) % 2000 + 60));
    while (!env.src.idle()) env.cycles(64);
    env.sb.check(env.cov.xoff_rises > 0, "xoff", "class 0 never raised XOFF");
    env.mac[0].mode = READY_ALWAYS;
  endtask
endclass

// Abort beats, oversize packets and TKEEP faults among good packets
class tm_test_faults extends tm_test;
  pkt_kind_e kind;

  function new(tm_env env, string name, pkt_kind_e kind);
    super.new(env, name);
    this.kind = kind;
  endfunction

  virtual function void configure();
    super.configure();
    if (kind == PKT_OVERSIZE) env.cfg.max_len = 1518;
  endfunction

  virtual task body();
    env.progress($sformatf("400 packets, a third of them %s", kind.name()));
    repeat (400) begin
      tm_pkt p;
      p = draw(SIZE_SMALL);
      if ($urandom % 3 == 0) begin
        p = new();
        p.max_len = env.cfg.max_len;
        // Turn the kind mix off, because Verilator draws a dist choice
        // before the inline constraints and then fails the draw
        p.c_kind_mix.constraint_mode(0);
        if (!p.randomize() with {kind == local::kind; len <= 2 * 1518;}) $error("packet draw failed");
      end
      env.src.push(p);
    end
    while (!env.src.idle()) env.cycles(64);
  endtask
endclass

// Random configuration, traffic, TREADY, pause, faults and register rewrites
class tm_test_random extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    if (!env.cfg.randomize()) $error("configuration draw failed");
  endfunction

  virtual task body();
    longint end_cycle;
    for (int p = 0; p < 8; p++) begin
      env.mac[p].mode = ready_mode_e'($urandom % 3);
      env.mac[p].ready_pct = 30 + $urandom % 70;
    end
    env.src.load_pct = 40 + $urandom % 61;
    end_cycle = env.cycle + 15000;
    env.progress("15000 cycles of random traffic");
    while (env.cycle < end_cycle) begin
      for (int c = 0; c < 8; c++)
        while (env.src.pending[c].size() < 2) begin
          tm_pkt p;
          p = draw(SIZE_MIXED, 6);
          p.cls = 3'(c);
          env.src.push(p);
        end
      case ($urandom % 16)
        0: begin
          int i;
          i = $urandom % 64;
          env.vif.pause[i] = ~env.vif.pause[i];
          if (env.vif.pause[i]) env.cov.sample_pause(i);
        end
        1: begin
          int c;
          c = $urandom % 8;
          env.cfg.quantum[c] = 256 + $urandom % 8192;
          env.apb.write(PAL_TM_REG_QUANTUM + 4 * c, env.cfg.quantum[c]);
        end
        2: begin
          int p;
          p = $urandom % 8;
          env.apb.write(PAL_TM_REG_PORT_RATE + 4 * p, $urandom % 2 ? 0 : 1024 + $urandom % 7168);
        end
        3: env.apb.write(PAL_TM_REG_SP, $urandom % 256);
        default: ;
      endcase
      env.cycles(8);
    end
    for (int c = 0; c < 8; c++) env.src.pending[c].delete();
    env.vif.pause = '0;
    for (int p = 0; p < 8; p++) env.apb.write(PAL_TM_REG_PORT_RATE + 4 * p, 0);
    for (int p = 0; p < 8; p++) env.mac[p].mode = READY_ALWAYS;
  endtask
endclass
