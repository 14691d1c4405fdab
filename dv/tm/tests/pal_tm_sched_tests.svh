// Scheduler, pause and threshold tests

// Shares of one port by quantum, every class backlogged
class tm_test_dwrr extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    super.configure();
    for (int c = 0; c < 8; c++) env.cfg.quantum[c] = 1024 * (1 + c % 4);

    // Every class lossy, so that XOFF never empties a queue
    env.cfg.lossless = 0;
    for (int c = 0; c < 8; c++) env.cfg.min_cells[c] = 16;
    env.cfg.shared = env.cfg.max_shared();
  endfunction

  task keep_backlog(int port, longint end_cycle);
    while (env.cycle < end_cycle) begin
      for (int c = 0; c < 8; c++)
        while (env.src.pending[c].size() < 2) env.src.push(make(c, port, 60 + $urandom % 1459));
      env.cycles(8);
    end
  endtask

  virtual task body();
    longint start[8];
    longint total;
    real worst;
    int qsum;
    env.progress("backlogging every class of port 0");
    keep_backlog(0, env.cycle + 3000);
    for (int c = 0; c < 8; c++) start[c] = env.sb.sent_qbytes[c];
    env.progress("measuring 20000 cycles");
    keep_backlog(0, env.cycle + 20000);
    total = 0;
    qsum = 0;
    for (int c = 0; c < 8; c++) begin
      total += env.sb.sent_qbytes[c] - start[c];
      qsum += env.cfg.quantum[c];
    end
    worst = 0;
    for (int c = 0; c < 8; c++) begin
      real share, want;
      share = 100.0 * (env.sb.sent_qbytes[c] - start[c]) / total;
      want = 100.0 * env.cfg.quantum[c] / qsum;
      $display("dwrr: class %0d quantum %0d sent %0d bytes, share %0.2f%%, quantum share %0.2f%%",
               c, env.cfg.quantum[c], env.sb.sent_qbytes[c] - start[c], share, want);
      if (share - want > worst) worst = share - want;
      if (want - share > worst) worst = want - share;
    end
    for (int c = 0; c < 8; c++) env.src.pending[c].delete();
    figure("largest share error of port 0, percentage points of its bytes", worst, 2.0, 1, "");
  endtask
endclass

// A shaped queue and a shaped port
class tm_test_shaper extends tm_test;
  int queue_rate = 2048;
  int port_rate = 4096;

  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    super.configure();
    env.cfg.queue_rate[8*1+2] = queue_rate;
    env.cfg.port_rate[2] = port_rate;
  endfunction

  task keep_backlog(longint end_cycle);
    while (env.cycle < end_cycle) begin
      while (env.src.pending[2].size() < 2) env.src.push(make(2, 1, any_len(SIZE_SMALL)));
      for (int c = 3; c < 8; c++)
        while (env.src.pending[c].size() < 2) env.src.push(make(c, 2, any_len(SIZE_SMALL)));
      env.cycles(8);
    end
  endtask

  virtual task body();
    longint queue_start, port_start;
    real queue_bytes, port_bytes, queue_want, port_want;
    env.progress("backlogging queue 10 and port 2 past their bursts");
    keep_backlog(env.cycle + 4000);
    queue_start = env.sb.sent_qbytes[10];
    port_start = env.sb.sent_bytes[2];
    env.progress("measuring 20000 cycles");
    keep_backlog(env.cycle + 20000);
    queue_bytes = env.sb.sent_qbytes[10] - queue_start;
    port_bytes = env.sb.sent_bytes[2] - port_start;
    queue_want = 20000.0 * queue_rate / 1024;
    port_want = 20000.0 * port_rate / 1024;
    $display("shaper: queue 10 sent %0.0f bytes for %0.0f, port 2 sent %0.0f bytes for %0.0f",
             queue_bytes, queue_want, port_bytes, port_want);
    for (int c = 0; c < 8; c++) env.src.pending[c].delete();
    figure("queue 10 rate error", 100.0 * (queue_bytes > queue_want ? queue_bytes - queue_want
           : queue_want - queue_bytes) / queue_want, 1.0, 1, "%");
    figure("port 2 rate error", 100.0 * (port_bytes > port_want ? port_bytes - port_want
           : port_want - port_bytes) / port_want, 1.0, 1, "%");
  endtask
endclass

// Pause toggled on every class and port under traffic; the scoreboard checks each start
class tm_test_pause extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    longint end_cycle;
    end_cycle = env.cycle + 15000;
    env.progress("15000 cycles of traffic with pause toggled");
    while (env.cycle < end_cycle) begin
      for (int c = 0; c < 8; c++)
        while (env.src.pending[c].size() < 2) env.src.push(make(c, $urandom % 8, any_len(SIZE_SMALL)));
      if ($urandom % 4 == 0) begin
        int i;
        i = $urandom % 64;
        env.vif.pause[i] = ~env.vif.pause[i];
        if (env.vif.pause[i]) env.cov.sample_pause(i);
      end
      env.cycles(4);
    end
    for (int c = 0; c < 8; c++) env.src.pending[c].delete();
    env.vif.pause = '0;
    env.progress($sformatf("%0d pauses raised", env.cov.pauses));
  endtask
endclass

// One congested lossy queue settles at ALPHA / (1 + ALPHA) of the pool
class tm_test_lossy_settle extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  task settle(int code);
    bit [31:0] v;
    int want, got, tolerance;
    real alpha;
    env.apb.write(PAL_TM_REG_ALPHA + 4 * 6, code);
    env.cfg.alpha[6] = code;
    env.mac[3].mode = READY_LOW;
    env.progress($sformatf("flooding queue 30 with port 3 stopped, ALPHA code %0d", code));
    repeat (600) begin
      while (env.src.pending[6].size() < 2) env.src.push(make(6, 3, any_len(SIZE_MIXED)));
      env.cycles(8);
    end
    env.apb.read(PAL_TM_REG_CLASS_USE + 4 * 6, v);
    alpha = code >= 6 ? real'(1 << (code - 6)) : 1.0 / (1 << (6 - code));
    got = int'(v[12:0]) - env.cfg.min_cells[6];
    want = int'(alpha / (1.0 + alpha) * env.cfg.shared);
    tolerance = (env.cfg.max_len + 63) / 64;
    $display("lossy_settle: ALPHA code %0d, queue 30 holds %0d shared cells, ALPHA/(1+ALPHA) of %0d is %0d",
             code, got, env.cfg.shared, want);
    figure($sformatf("settled shared use off ALPHA/(1+ALPHA) of the pool, code %0d, cells", code),
           got > want ? got - want : want - got, tolerance, 1, "");
    env.src.pending[6].delete();
    while (!env.src.idle()) env.cycles(1);
    env.mac[3].mode = READY_ALWAYS;
    env.drain(drain_cycles);
  endtask

  virtual task body();
    settle(6);
    settle(5);
    settle(7);
  endtask
endclass
