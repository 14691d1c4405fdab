// Traffic manager environment

class tm_env;
  virtual pal_tm_if vif;
  tm_cfg cfg;
  tm_cov cov;
  tm_model sb;
  tm_source src;
  tm_mac mac[8];
  tm_apb apb;
  string test_name;
  longint cycle;
  longint limit = 400000;
  bit in_reset;
  longint reset_edge;
  bit [7:0] xoff_last;
  longint tready_low;
  longint tready_checked;
  longint port_busy[8];
  longint port_work[8];
  bit measure_ports;
  int work_delay = 11;
  longint last_port_beat;
  bit [31:0] first_read;
  bit first_read_err;

  function new(virtual pal_tm_if vif);
    this.vif = vif;
    cfg = new();
    cov = new();
    sb  = new(cfg, cov);
    src = new(vif, sb);
    apb = new(vif, sb);
    for (int p = 0; p < 8; p++) mac[p] = new(vif, p);
  endfunction

  function void init_ports();
    vif.rst_n    = 1'b0;
    vif.s_tvalid = 1'b0;
    vif.s_tdata  = '0;
    vif.s_tkeep  = '0;
    vif.s_tlast  = 1'b0;
    vif.s_tid    = '0;
    vif.s_tdest  = '0;
    vif.s_tuser  = 1'b0;
    vif.m_tready = '1;
    vif.pause    = '0;
    vif.psel     = 1'b0;
    vif.penable  = 1'b0;
    vif.pwrite   = 1'b0;
    vif.paddr    = '0;
    vif.pwdata   = '0;
    in_reset     = 1;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      tick();
      if (cycle >= limit) begin
        sb.fail("watchdog", $sformatf("the test ran past %0d cycles", limit));
        sb_summary_and_stop();
      end
    end
  endtask

  function void sb_summary_and_stop();
    sb.errors++;
    $display("%0d checks failed", sb.errors);
    $finish;
  endfunction

  // One rising edge
  function void tick();
    bit first_edge;
    cycle++;
    first_edge = 0;
    if (vif.rst_n !== 1'b1) in_reset = 1;
    else if (in_reset) begin
      in_reset = 0;
      first_edge = 1;
      reset_edge = cycle;
    end

    // Reset outputs and the first edge after reset
    if (in_reset || first_edge) begin
      sb.check(vif.s_tready !== 1'b1 && vif.m_tvalid === 8'h00 && vif.xoff === 8'h00 &&
               vif.pready !== 1'b1 && vif.irq !== 1'b1, "reset",
               $sformatf("an output is active in reset at cycle %0d", cycle));
    end
    else begin
      tready_checked++;
      if (vif.s_tready !== 1'b1) begin
        tready_low++;
        sb.fail("tready", $sformatf("s_axis_tready low at cycle %0d", cycle));
      end
      for (int c = 0; c < 8; c++) begin
        if (vif.xoff[c] === 1'b1 && !xoff_last[c]) cov.sample_xoff(c);
        if (vif.xoff[c] === 1'b1 && !cfg.lossless[c])
          sb.fail("xoff", $sformatf("xoff of lossy class %0d high at cycle %0d", c, cycle));
      end
      xoff_last = vif.xoff;
    end

    src.tick(cycle, in_reset || first_edge);
    apb.tick(in_reset);

    // Ports
    for (int p = 0; p < 8; p++) begin
      bit valid, ready, took;
      valid = vif.m_tvalid[p] === 1'b1;
      ready = vif.m_tready[p] === 1'b1;
      took  = valid && ready && !in_reset;
      if (took) last_port_beat = cycle;
      if (!in_reset) begin
        for (int c = 0; c < 8; c++) begin
          sb.pause_edge(8 * p + c, vif.pause[8*p+c] === 1'b1, cycle);
        end
        sb.port_edge(p, cycle, valid, ready, vif.m_tdata[64*p+:64], vif.m_tkeep[8*p+:8],
                     vif.m_tlast[p] === 1'b1);
        if (measure_ports && ready && port_has_work(p)) begin
          port_work[p]++;
          if (took) port_busy[p]++;
        end
      end
      mac[p].tick(took, vif.m_tlast[p] === 1'b1);
    end
  endfunction

  // A port with a packet in progress, or one in its queues that the latency
  // rule could have started by now. A packet counts from 11 cycles after its
  // last ingress beat, because an idle port cannot present it earlier.
  function bit port_has_work(int p);
    if (sb.port_started[p]) return 1;
    for (int c = 0; c < 8; c++)
      for (int i = 0; i < sb.expect_q[8*p+c].size(); i++)
        if (sb.expect_q[8*p+c][i].fate == FATE_TAKE && sb.expect_q[8*p+c][i].last_cycle >= 0 &&
            sb.expect_q[8*p+c][i].last_cycle + work_delay <= cycle)
          return 1;
    return 0;
  endfunction

  task cycles(int n);
    repeat (n) @(negedge vif.clk);
  endtask

  function void progress(string msg);
    $display("[%0d] %s: %s", cycle, test_name, msg);
  endfunction

  // Hold the block in reset between clock edges
  task reset_block(int n, bit first_access = 0, bit [11:0] addr = 0);
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    sb.block_reset();
    src.reset();
    cycles(n - 1);

    // Start a read whose setup cycle ends at the first edge out of reset
    if (first_access) begin
      apb.release_next = 1;
      fork
        apb.transfer(0, addr, 0, first_read, first_read_err);
      join_none
    end
    cycles(1);
    #0.3 vif.rst_n = 1'b1;
    @(negedge vif.clk);
    if (first_access) while (apb.busy) cycles(1);
  endtask

  // Program every register of the configuration
  task program_regs();
    apb.write(PAL_TM_REG_CTRL, 0);
    apb.write(PAL_TM_REG_LOSSLESS, cfg.lossless);
    apb.write(PAL_TM_REG_SP, cfg.sp);
    apb.write(PAL_TM_REG_MAX_LEN, cfg.max_len);
    for (int c = 0; c < 8; c++) begin
      apb.write(PAL_TM_REG_MIN + 4 * c, cfg.min_cells[c]);
      apb.write(PAL_TM_REG_ALPHA + 4 * c, cfg.alpha[c]);
      apb.write(PAL_TM_REG_HEADROOM + 4 * c, cfg.headroom[c]);
      apb.write(PAL_TM_REG_XON_DELTA + 4 * c, cfg.xon_delta[c]);
      apb.write(PAL_TM_REG_QUANTUM + 4 * c, cfg.quantum[c]);
    end
    apb.write(PAL_TM_REG_SHARED, cfg.shared);
    for (int p = 0; p < 8; p++) begin
      apb.write(PAL_TM_REG_PORT_RATE + 4 * p, cfg.port_rate[p]);
      apb.write(PAL_TM_REG_PORT_BURST + 4 * p, cfg.port_burst[p]);
    end
    for (int q = 0; q < 64; q++)
      if (cfg.queue_rate[q] != 0 || cfg.queue_burst[q] != 9216) begin
        apb.write(PAL_TM_REG_QUEUE_SEL, q);
        cycles(1);
        apb.write(PAL_TM_REG_QUEUE_RATE, cfg.queue_rate[q]);
        apb.write(PAL_TM_REG_QUEUE_BURST, cfg.queue_burst[q]);
      end
    apb.write(PAL_TM_REG_IRQ_ENABLE, cfg.irq_enable);
    apb.write(PAL_TM_REG_CTRL, cfg.enable);
    sb.enabled = cfg.enable;
  endtask

  // One sacrificial packet a class ends the discard that every context leaves reset in
  task flush_contexts();
    for (int c = 0; c < 8; c++) begin
      tm_pkt p;
      p = new();
      p.set(3'(c), 3'(c), 64);
      src.push(p);
    end
    while (!src.idle()) cycles(1);
  endtask

  // Run until every packet owed has left, or fail
  task drain(int max_cycles);
    int n;
    int quiet_cycles;

    // A packet that admission may have dropped is not owed, so wait for the ports to go quiet too
    quiet_cycles = sb.lossless_cut_allowed != 0 ? 2000 : 300;
    n = 0;
    while ((!src.idle() || sb.owed() > 0 || busy_ports() ||
            cycle < last_port_beat + quiet_cycles) && n < max_cycles) begin
      cycles(16);
      n += 16;
    end
    if (n >= max_cycles)
      sb.fail("drain", $sformatf("%0d packets still owed after %0d cycles", sb.owed(), max_cycles));
    cycles(64);
  endtask

  function bit busy_ports();
    for (int p = 0; p < 8; p++) if (sb.port_started[p]) return 1;
    return 0;
  endfunction

  // Interrupt status and pin against the cuts of the run
  task check_irq();
    bit [31:0] v;
    bit [2:0] want;
    want[PAL_TM_IRQ_OVERRUN_BIT] = sb.cut_exp[PAL_TM_CNT_OVERRUN] > 0 || sb.lossless_cut_allowed != 0;
    want[PAL_TM_IRQ_KEEP_FAULT_BIT] = sb.cut_exp[PAL_TM_CNT_KEEP_FAULT] > 0;
    want[PAL_TM_IRQ_OVERSIZE_BIT] = sb.cut_exp[PAL_TM_CNT_OVERSIZE] > 0;
    apb.read(PAL_TM_REG_IRQ_STATUS, v);
    sb.check(v[2:0] == want, "irq", $sformatf("IRQ_STATUS is %03b, expected %03b", v[2:0], want));
    sb.check(vif.irq === |(v[2:0] & cfg.irq_enable), "irq", $sformatf(
             "irq is %b with IRQ_STATUS %03b and IRQ_ENABLE %03b", vif.irq, v[2:0], cfg.irq_enable));
    apb.write(PAL_TM_REG_IRQ_STATUS, 32'h7);
    cycles(2);
    apb.read(PAL_TM_REG_IRQ_STATUS, v);
    sb.check(v[2:0] == 0 && vif.irq === 1'b0, "irq", $sformatf(
             "IRQ_STATUS is %03b and irq %b after a write of ones", v[2:0], vif.irq));
  endtask

  // Counters and pool over APB against the model
  task check_counters(bit expect_empty);
    bit [31:0] v;
    longint pkts, bytes;
    pkts = 0;
    bytes = 0;
    for (int p = 0; p < 8; p++) begin
      pkts += sb.sent_pkts[p];
      bytes += sb.sent_bytes[p];
    end
    progress($sformatf("lossy first beats: %0d had to be taken, %0d dropped, %0d in the window where either is allowed",
                       sb.answers_take, sb.answers_drop, sb.answers_either));
    progress($sformatf("scoreboard: %0d packets and %0d bytes sent and matched, %0d errors", pkts,
                       bytes, sb.errors));
    for (int c = 0; c < 8; c++) begin
      bit [31:0] t, d;
      apb.read(PAL_TM_REG_TAKEN + 4 * c, t);
      apb.read(PAL_TM_REG_DROPPED + 4 * c, d);
      if (sb.lossless_cut_allowed != 0 && cfg.lossless[c]) begin
        // A first beat cut as an overrun is neither taken nor dropped
        sb.check(t <= sb.taken_hi[c] && t + sb.lossless_missing >= sb.taken_lo[c] &&
                 t + d <= sb.answered[c] && t + d + sb.lossless_missing >= sb.answered[c],
                 "counter", $sformatf(
                 "TAKEN[%0d] %0d and DROPPED %0d do not fit %0d answered with %0d overruns", c, t,
                 d, sb.answered[c], sb.lossless_missing));
        progress($sformatf("class %0d: %0d answered, TAKEN %0d, DROPPED %0d, %0d sent", c,
                           sb.answered[c], t, d, sb.sent_class[c]));
        continue;
      end
      sb.check(t >= sb.taken_lo[c] && t <= sb.taken_hi[c], "counter", $sformatf(
               "TAKEN[%0d] is %0d, expected %0d to %0d", c, t, sb.taken_lo[c], sb.taken_hi[c]));
      sb.check(d >= sb.dropped_lo[c] && d <= sb.dropped_hi[c], "counter", $sformatf(
               "DROPPED[%0d] is %0d, expected %0d to %0d", c, d, sb.dropped_lo[c], sb.dropped_hi[c]));
      progress($sformatf("class %0d: %0d answered, TAKEN %0d, DROPPED %0d, %0d sent", c,
                         sb.answered[c], t, d, sb.sent_class[c]));
      sb.check(t + d == sb.answered[c], "counter", $sformatf(
               "TAKEN[%0d] + DROPPED[%0d] is %0d, first beats answered %0d", c, c, t + d, sb.answered[c]));
    end
    for (int p = 0; p < 8; p++) begin
      apb.read(PAL_TM_REG_SENT_PKTS + 4 * p, v);
      sb.check(v == sb.sent_pkts[p], "counter", $sformatf("SENT_PKTS[%0d] is %0d, expected %0d", p,
                                                         v, sb.sent_pkts[p]));
      apb.read(PAL_TM_REG_SENT_BYTES + 4 * p, v);
      sb.check(v == 32'(sb.sent_bytes[p]), "counter", $sformatf(
               "SENT_BYTES[%0d] is %0d, expected %0d", p, v, sb.sent_bytes[p]));
    end
    for (int i = 0; i < PAL_TM_CUT_COUNTERS; i++) begin
      string names[PAL_TM_CUT_COUNTERS] = '{"ABORT", "OVERSIZE", "KEEP_FAULT", "LOSSY_CUT", "OVERRUN", "RESET_DROP"};
      apb.read(PAL_TM_REG_CUTS + 4 * i, v);
      if (i == PAL_TM_CNT_OVERRUN && sb.lossless_cut_allowed < 0) begin
        sb.check(v > 0, "counter", "OVERRUN is zero with a source that ignored XOFF");
        sb.check(v == sb.lossless_missing, "counter", $sformatf(
                 "OVERRUN is %0d, but %0d lossless packets were taken and never sent", v,
                 sb.lossless_missing));
        progress($sformatf("OVERRUN %0d, lossless packets taken and not sent %0d", v,
                           sb.lossless_missing));
      end
      else
        sb.check(v >= sb.cut_exp[i] && v <= sb.cut_exp[i] + sb.cut_either[i], "counter",
                 $sformatf("%s is %0d, expected %0d to %0d", names[i], v, sb.cut_exp[i],
                           sb.cut_exp[i] + sb.cut_either[i]));
    end
    if (expect_empty) begin
      int waited;

      // Give the discard walker time to return cut cells
      waited = 0;
      apb.read(PAL_TM_REG_POOL, v);
      while ((v[12:0] != 4032 || v[28:16] != 0) && waited < 5000) begin
        cycles(100);
        waited += 100;
        apb.read(PAL_TM_REG_POOL, v);
      end
      progress($sformatf("POOL FREE %0d SHARED_USED %0d, %0d cycles after the drain", v[12:0],
                         v[28:16], waited));
      sb.check(v[12:0] == 4032 && v[28:16] == 0, "pool", $sformatf(
               "POOL is FREE %0d SHARED_USED %0d after the drain, expected 4032 and 0", v[12:0], v[28:16]));
      for (int c = 0; c < 8; c++) begin
        apb.read(PAL_TM_REG_CLASS_USE + 4 * c, v);
        sb.check(v == 0, "pool", $sformatf("CLASS_USE[%0d] is %08h after the drain", c, v));
      end
    end
  endtask
endclass
