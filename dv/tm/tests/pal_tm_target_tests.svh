// Tests of the traffic manager targets

// Mixed classes, ports and sizes, all ports ready
class tm_test_smoke extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bit [31:0] v;
    bit err;
    env.progress("sending 300 packets");
    repeat (300) env.src.push(draw(SIZE_MIXED));
    while (!env.src.idle()) env.cycles(64);

    // Unmapped and misaligned addresses answer PSLVERR with zero data
    foreach (bad_addr[i]) begin
      env.apb.transfer(1, bad_addr[i], 32'hFFFF_FFFF, v, err);
      env.sb.check(err, "apb", $sformatf("write of %03h gave no PSLVERR", bad_addr[i]));
      env.apb.transfer(0, bad_addr[i], 0, v, err);
      env.sb.check(err && v == 0, "apb", $sformatf("read of %03h gave %08h, PSLVERR %0b",
                                                   bad_addr[i], v, err));
    end
    env.apb.read(PAL_TM_REG_SHARED, v);
    env.sb.check(v == env.cfg.shared, "apb", $sformatf("SHARED reads %0d after the bad writes", v));

    // Write each class's and port's settings apart, read every one back, then restore them
    env.progress("reading back the per-class and per-port settings");
    foreach (array_base[a]) begin
      bit [31:0] saved[8];
      for (int i = 0; i < 8; i++) env.apb.read(array_base[a] + 4 * i, saved[i]);
      for (int i = 0; i < 8; i++) env.apb.write(array_base[a] + 4 * i, pattern(a, i));
      for (int i = 0; i < 8; i++) begin
        env.apb.read(array_base[a] + 4 * i, v);
        env.sb.check(v == pattern(a, i), "apb", $sformatf("register %03h reads %0h, written %0h",
                                                          array_base[a] + 4 * i, v, pattern(a, i)));
      end
      for (int i = 0; i < 8; i++) env.apb.write(array_base[a] + 4 * i, saved[i]);
    end
  endtask

  // Per-class and per-port arrays, and a value of each entry that fits its field
  bit [11:0] array_base[] = '{PAL_TM_REG_MIN, PAL_TM_REG_ALPHA, PAL_TM_REG_HEADROOM, PAL_TM_REG_XON_DELTA,
                              PAL_TM_REG_QUANTUM, PAL_TM_REG_PORT_RATE, PAL_TM_REG_PORT_BURST};

  function bit [31:0] pattern(int a, int i);
    if (array_base[a] == PAL_TM_REG_ALPHA) return 32'(i + 1);
    return 32'(100 + 17 * i + a);
  endfunction

  bit [11:0] bad_addr[] = '{12'h002, 12'h011, 12'h044, 12'h1FC, 12'h298, 12'hFFC};
endclass

// Unloaded latency from the last ingress beat to the first port beat
class tm_test_latency extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int sizes[] = '{60, 64, 65, 128, 129, 512, 1500, 1518, 4096, 8191, 9216};
    env.sb.record_latency = 1;
    foreach (sizes[i])
      for (int k = 0; k < 4; k++) begin
        env.src.push(make($urandom % 8, $urandom % 8, sizes[i]));
        while (!env.src.idle() || env.sb.owed() > 0 || env.busy_ports()) env.cycles(1);
        env.cycles(20);
      end
    $display("latency: %0d packets, mean %0.2f cycles, worst %0d cycles", env.sb.latency_count,
             real'(env.sb.latency_sum) / env.sb.latency_count, env.sb.latency_worst);
    if (env.sb.latency_count != sizes.size() * 4)
      env.sb.fail("latency", $sformatf("%0d of %0d packets measured", env.sb.latency_count,
                                       sizes.size() * 4));
    figure("unloaded latency, last ingress beat to first port beat", env.sb.latency_worst, 12, 1,
           " cycles");
  endtask
endclass

// Full-rate ingress, all classes interleaved beat by beat
class tm_test_ingress_rate extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  task phase(string what, bit fixed);
    longint low0, checked0, beats0, idle0;
    low0 = env.tready_low;
    checked0 = env.tready_checked;
    beats0 = env.src.beats_taken;
    idle0 = env.src.idle_cycles;
    env.progress($sformatf("20000 cycles of %s packets", what));
    for (int n = 0; n < 20000; n += 4) begin
      for (int c = 0; c < 8; c++)
        while (env.src.pending[c].size() < 4)
          env.src.push(make(c, $urandom % 8, fixed ? 64 : any_len(SIZE_MIXED)));
      env.cycles(4);
    end
    $display("ingress %s: s_axis_tready high on %0d of %0d cycles, %0d beats taken, source idle %0d cycles",
             what, (env.tready_checked - checked0) - (env.tready_low - low0),
             env.tready_checked - checked0, env.src.beats_taken - beats0, env.src.idle_cycles - idle0);
    figure($sformatf("ingress cycles with s_axis_tready high, %s", what),
           100.0 * ((env.tready_checked - checked0) - (env.tready_low - low0)) /
               (env.tready_checked - checked0), 100.0, 0, "%");
    // Stop feeding, so the next phase starts from an empty source
    for (int c = 0; c < 8; c++) env.src.pending[c].delete();
    while (!env.src.idle()) env.cycles(1);
    env.drain(drain_cycles);
  endtask

  virtual task body();
    phase("64-byte", 1);
    phase("60 to 9216-byte", 0);
  endtask
endclass

// Port beats on the cycles a port has work and TREADY
class tm_test_port_rate extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  task phase(string what, int size);
    real worst;
    env.progress($sformatf("prefilling with %s packets and every TREADY low", what));
    for (int p = 0; p < 8; p++) env.mac[p].mode = READY_LOW;
    for (int n = 0; n < 2400; n += 8) begin
      for (int c = 0; c < 8; c++)
        while (env.src.pending[c].size() < 2)
          env.src.push(make(c, $urandom % 8, size > 0 ? size : any_len(SIZE_MIXED)));
      env.cycles(8);
    end
    for (int p = 0; p < 8; p++) begin
      env.mac[p].mode = READY_ALWAYS;
      env.port_busy[p] = 0;
      env.port_work[p] = 0;
    end
    env.measure_ports = 1;
    env.progress($sformatf("20000 cycles of %s packets, all TREADY high", what));
    for (int n = 0; n < 20000; n += 8) begin
      for (int c = 0; c < 8; c++)
        while (env.src.pending[c].size() < 2)
          env.src.push(make(c, $urandom % 8, size > 0 ? size : any_len(SIZE_MIXED)));
      env.cycles(8);
    end
    env.measure_ports = 0;
    worst = 100.0;
    for (int p = 0; p < 8; p++) begin
      real r;
      r = env.port_work[p] == 0 ? 0.0 : 100.0 * env.port_busy[p] / env.port_work[p];
      $display("port %0d, %s: beats on %0d of %0d cycles with work and TREADY (%0.2f%%)", p, what,
               env.port_busy[p], env.port_work[p], r);
      if (r < worst) worst = r;
    end
    // Report the 65-byte miss under a kind of its own, the one listed known issue
    figure($sformatf("worst port beat share with work, %s", what), worst, 99.0, 0, "%",
           size == 65 ? "65-byte target" : "target");
    for (int c = 0; c < 8; c++) env.src.pending[c].delete();
    while (!env.src.idle()) env.cycles(1);
    env.drain(drain_cycles);
  endtask

  virtual task body();
    phase("64-byte", 64);
    phase("65-byte", 65);
    phase("mixed", 0);
  endtask
endclass

// Every class to one port at the full ingress rate
class tm_test_incast extends tm_test;
  function new(tm_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    super.configure();
    env.cfg.max_len = 2048;
    for (int c = 0; c < 8; c++) env.cfg.min_cells[c] = c < 6 ? 32 : 16;
    env.cfg.shared = 600;
  endfunction

  task poll_use(ref int worst_over);
    bit [31:0] v;
    for (int c = 0; c < 6; c++) begin
      int bound;
      env.apb.read(PAL_TM_REG_CLASS_USE + 4 * c, v);
      bound = env.cfg.min_cells[c] + env.cfg.shared + env.cfg.headroom[c];
      if (v[12:0] > bound)
        env.sb.fail("use", $sformatf("CLASS_USE[%0d] is %0d cells, above MIN + SHARED + HEADROOM %0d",
                                     c, v[12:0], bound));
      if (v[28:16] > env.cfg.headroom[c])
        env.sb.fail("use", $sformatf("class %0d uses %0d headroom cells of %0d", c, v[28:16],
                                     env.cfg.headroom[c]));
      if (int'(v[12:0]) - bound > worst_over) worst_over = int'(v[12:0]) - bound;
    end
  endtask

  virtual task body();
    int worst_over;
    longint start;
    worst_over = -100000;
    start = env.cycle;
    env.progress("6000 cycles of every class to port 0");
    while (env.cycle < start + 6000) begin
      for (int c = 0; c < 8; c++)
        while (env.src.pending[c].size() < 2) env.src.push(make(c, 0, any_len(SIZE_MIXED) % 2048 + 1));
      poll_use(worst_over);
    end
    for (int c = 0; c < 8; c++) env.src.pending[c].delete();
    $display("incast: lossless classes stayed %0d cells or more below MIN + SHARED + HEADROOM",
             -worst_over);
  endtask
endclass
