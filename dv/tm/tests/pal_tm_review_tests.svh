// Cases of the plan review findings

// Every queue's tail lined up, then one-beat packets to all 64 queues while port 0 reads a jumbo
class tm_test_tails_one_bank extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    env.src.interleave = 0;
    for (int round = 0; round < 3; round++) begin
      env.progress($sformatf("round %0d: a jumbo packet for port 0, then one 1,024-byte packet a queue",
                             round));
      env.src.push(make(7, 0, 9216));
      while (!env.src.idle()) env.cycles(1);
      for (int q = 0; q < 64; q++) env.src.push(make(q % 8, q / 8, 1024));
      while (!env.src.idle()) env.cycles(1);
      env.sb.check(env.sb.port_started[0], "scenario", "port 0 finished its jumbo packet too early");
      env.progress("64 one-beat packets, one a queue, on consecutive cycles");
      for (int q = 0; q < 64; q++) env.src.push(make(q % 8, q / 8, 1 + $urandom % 64));
      while (!env.src.idle()) env.cycles(1);
      env.drain(drain_cycles);
    end
  endtask
endclass

// A jumbo lossless packet stopped by XOFF in its middle at the smallest ALPHA, lossy queues congested
class tm_test_jumbo_xoff extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    super.configure();
    env.cfg.alpha[0] = 0;
  endfunction

  virtual task body();
    longint start;
    bit stopped;
    env.mac[0].mode = READY_LOW;
    env.mac[1].mode = READY_LOW;
    env.progress("lossy classes flood port 1 and class 0 fills its minimum on port 0, both ports stopped");
    for (int n = 0; n < 120; n++) env.src.push(make(6 + n % 2, 1, any_len(SIZE_MIXED)));
    while (!env.src.idle()) env.cycles(1);

    // Sixteen 9-cell packets fill the 144-cell minimum exactly
    for (int n = 0; n < 16; n++) env.src.push(make(0, 0, 576));
    while (!env.src.idle()) env.cycles(1);
    env.progress("one 9,216-byte packet of class 0");
    env.src.push(make(0, 0, 9216));
    start = env.cycle;
    stopped = 0;
    while (!env.src.idle() && env.cycle < start + 3000) begin
      env.cycles(1);
      if (env.vif.xoff[0] === 1'b1 && env.src.cur[0] != null) stopped = 1;
    end
    env.sb.check(stopped, "scenario", "XOFF never stopped class 0 inside its jumbo packet");
    env.progress($sformatf("class 0 %s inside the jumbo packet; releasing port 0",
                           stopped ? "was stopped" : "was not stopped"));
    env.mac[0].mode = READY_ALWAYS;
    while (!env.src.idle()) env.cycles(1);
    env.mac[1].mode = READY_ALWAYS;
  endtask
endclass

// XON must wait for the headroom to drain: port 1 pauses class 0 while a lossy flood ends
class tm_test_xon_headroom extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    super.configure();
    env.cfg.port_rate[2] = 1024;
  endfunction

  virtual task body();
    int rises;
    bit [31:0] pool;
    env.vif.pause[8*1+0] = 1'b1;
    env.progress("class 0 to paused port 1 and a lossy flood on shaped port 2");
    repeat (3) begin
      longint end_cycle;
      env.apb.write(PAL_TM_REG_PORT_RATE + 4 * 2, env.cfg.port_rate[2]);
      end_cycle = env.cycle + 4000;
      while (env.cycle < end_cycle) begin
        while (env.src.pending[0].size() < 2) env.src.push(make(0, 1, any_len(SIZE_MIXED)));
        for (int c = 6; c < 8; c++)
          while (env.src.pending[c].size() < 2) env.src.push(make(c, 2, any_len(SIZE_MIXED)));
        env.cycles(8);
      end
      env.progress("flood stops and port 2 drains unshaped, pause of class 0 on port 1 held");
      for (int c = 6; c < 8; c++) env.src.pending[c].delete();
      env.apb.write(PAL_TM_REG_PORT_RATE + 4 * 2, 0);
      end_cycle = env.cycle + 3000;
      while (env.cycle < end_cycle) begin
        while (env.src.pending[0].size() < 2) env.src.push(make(0, 1, any_len(SIZE_MIXED)));
        env.cycles(8);
      end
    end
    env.src.pending[0].delete();
    env.vif.pause = '0;
    env.apb.write(PAL_TM_REG_PORT_RATE + 4 * 2, 0);
    rises = env.cov.xoff_rises;
    env.apb.read(PAL_TM_REG_POOL, pool);
    env.progress($sformatf("POOL SHARED_USED %0d at the end of the last quiet phase", pool[28:16]));
    env.sb.check(rises > 0, "scenario", "class 0 never raised XOFF");
    env.progress($sformatf("%0d XOFF rises; pause released", rises));
  endtask
endclass
