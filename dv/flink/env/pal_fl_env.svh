// Scoreboard and environment of the back-to-back flit link bench

class fl_scoreboard;
  fl_model model;
  fl_apb_agent apb[2];
  string counter_names[PAL_FL_COUNTERS];
  bit [31:0] last_counters[2][PAL_FL_COUNTERS];

  function new(fl_model model, fl_apb_agent a, fl_apb_agent b);
    this.model = model;
    apb[0] = a;
    apb[1] = b;
    counter_names = '{
        "CORR_BYTES",
        "CORR_FLITS",
        "UNCORR",
        "CRC_ERR",
        "HDR_ERR",
        "CUT",
        "DUP",
        "SNAK_SENT",
        "GNAK_SENT",
        "SNAK_RCVD",
        "GNAK_RCVD",
        "REPLAYED",
        "TIMER_REWIND",
        "RETRAIN",
        "TX_LOST",
        "RX_LOST",
        "FRAMING"
    };
  endfunction

  task read_counters(int s);
    for (int i = 0; i < PAL_FL_COUNTERS; i++)
      apb[s].read(PAL_FL_REG_COUNTERS + 12'(4 * i), last_counters[s][i]);
  endtask

  // Every counter against the model, within the slack the model allows
  task check_counters(int s);
    fl_side m;
    string  line;
    m = model.side[s];
    read_counters(s);
    line = "";
    for (int i = 0; i < PAL_FL_COUNTERS; i++) begin
      longint got;
      got  = last_counters[s][i];
      line = {line, $sformatf(" %s=%0d", counter_names[i], got)};
      if (got < m.cnt[i] - m.slack_lo[i] || got > m.cnt[i] + m.slack_hi[i]) begin
        if (m.slack_lo[i] == 0 && m.slack_hi[i] == 0)
          model.fail(s, $sformatf(
                     "counter %s is %0d, the model expects %0d", counter_names[i], got, m.cnt[i]));
        else
          model.fail(s, $sformatf(
                     "counter %s is %0d, the model expects %0d (-%0d/+%0d)",
                     counter_names[i],
                     got,
                     m.cnt[i],
                     m.slack_lo[i],
                     m.slack_hi[i]
                     ));
      end
    end
    $display("counters %s:%s", model.names[s], line);
  endtask

  // Link state, tags, sequence numbers and interrupt state
  task check_state(int s);
    bit [31:0] v;
    fl_side m;
    m = model.side[s];
    apb[s].read(PAL_FL_REG_STATUS, v);
    if (v[2:0] != m.state)
      model.fail(s, $sformatf("STATUS.STATE %0d, the model is in %0d", v[2:0], m.state));
    apb[s].read(PAL_FL_REG_IRQ_STATUS, v);
    if (v[2:0] != m.irq_status)
      model.fail(s, $sformatf("IRQ_STATUS %03b, the model expects %03b", v[2:0], m.irq_status));
    if ((apb[s].vif.irq === 1'b1) != ((v[2:0] & m.irq_enable) != 0))
      model.fail(
          s, $sformatf(
          "irq %b with IRQ_STATUS %03b and IRQ_ENABLE %03b", apb[s].vif.irq, v[2:0], m.irq_enable));
    apb[s].read(PAL_FL_REG_TAGS, v);
    if (v != model.reg_value(s, PAL_FL_REG_TAGS))
      model.fail(s, $sformatf(
                 "TAGS %08h, the model expects %08h", v, model.reg_value(s, PAL_FL_REG_TAGS)));
    if (m.state == LK_ACTIVE) begin
      apb[s].read(PAL_FL_REG_TX_SEQ, v);
      if (v != model.reg_value(s, PAL_FL_REG_TX_SEQ))
        model.fail(s, $sformatf(
                   "TX_SEQ %08h, the model expects %08h", v, model.reg_value(s, PAL_FL_REG_TX_SEQ)
                   ));
      apb[s].read(PAL_FL_REG_RX_SEQ, v);
      if (v != model.reg_value(s, PAL_FL_REG_RX_SEQ))
        model.fail(s, $sformatf(
                   "RX_SEQ %08h, the model expects %08h", v, model.reg_value(s, PAL_FL_REG_RX_SEQ)
                   ));
    end
  endtask

  // Every flit accepted at one side was delivered at the other, and acked
  function bit drained(int d);
    fl_side tx;
    fl_side rx;
    tx = model.side[d];
    rx = model.side[1-d];
    return tx.acc.size() == rx.d_abs && tx.oldest_abs == tx.acc.size() &&
        tx.next_abs == tx.acc.size() && !tx.frame_open;
  endfunction

  function void check_drained(int d);
    fl_side tx;
    fl_side rx;
    tx = model.side[d];
    rx = model.side[1-d];
    if (!drained(d))
      model.fail(d, $sformatf(
                 "not drained: %0d accepted, %0d sent, %0d acked, %0d delivered at the far end",
                 tx.acc.size(),
                 tx.next_abs,
                 tx.oldest_abs,
                 rx.d_abs
                 ));
  endfunction
endclass

class fl_env;
  virtual pal_fl_if vif[2];
  fl_cfg cfg;
  fl_cov cov;
  fl_model model;
  fl_phy phy;
  fl_ul_driver drv[2];
  fl_tx_monitor txm[2];
  fl_rx_monitor rxm[2];
  fl_apb_agent apb[2];
  fl_scoreboard sb;
  longint cycle;
  longint limit;
  bit in_reset_prev[2];
  bit first_edge[2];
  bit armed;
  string test_name;

  function new(virtual pal_fl_if va, virtual pal_fl_if vb);
    vif[0] = va;
    vif[1] = vb;
    cfg = new();
    cov = new();
    model = new(cov);
    phy = new(va, vb, model, cov, cfg);
    for (int s = 0; s < 2; s++) begin
      drv[s] = new(vif[s], s, cfg);
      txm[s] = new(vif[s], s, model);
      rxm[s] = new(vif[s], s, model);
      apb[s] = new(vif[s], s, model);
    end
    sb = new(model, apb[0], apb[1]);
    limit = 200000;
    armed = 1;
  endfunction

  // Ports of a block in reset and at the first edge after it
  function void check_ports(longint now);
    for (int s = 0; s < 2; s++) begin
      bit quiet;
      first_edge[s] = in_reset_prev[s] && vif[s].rst_n === 1'b1;
      quiet = vif[s].rst_n !== 1'b1 || first_edge[s];
      if (quiet) begin
        if (vif[s].s_tready !== 1'b0) model.fail(s, "s_axis_tready high in reset or at its end");
        if (vif[s].m_tvalid !== 1'b0) model.fail(s, "m_axis_tvalid high in reset or at its end");
        if (vif[s].tx_valid !== 1'b0) model.fail(s, "phy_tx_valid high in reset or at its end");
        if (vif[s].retrain_req !== 1'b0)
          model.fail(s, "phy_retrain_req high in reset or at its end");
        if (vif[s].pready !== 1'b0) model.fail(s, "pready high in reset or at its end");
        if (vif[s].irq !== 1'b0) model.fail(s, "irq high in reset or at its end");
      end else if (vif[s].pready !== 1'b1) model.fail(s, "pready low out of reset");
      in_reset_prev[s] = vif[s].rst_n !== 1'b1;
    end
  endfunction

  // One clock edge: sample everything, then drive
  // Before the first reset of a random start nothing is sampled or driven,
  // and the inputs keep their start values
  function void tick();
    cycle++;
    if (!armed) return;
    check_ports(cycle);
    for (int s = 0; s < 2; s++) begin
      txm[s].tick(cycle);
      rxm[s].tick(cycle);
    end
    phy.tick(cycle);
    model.tick(cycle);
    for (int s = 0; s < 2; s++) begin
      drv[s].tick();
      apb[s].tick(cycle);
    end
  endfunction

  task run();
    forever begin
      @(posedge vif[0].clk);
      tick();
      if (cycle >= limit) begin
        model.fail(0, $sformatf("watchdog: the test ran past %0d cycles", limit));
        $finish;
      end
    end
  endtask

  function void init_ports();
    for (int s = 0; s < 2; s++) begin
      vif[s].rst_n = 0;
      vif[s].s_tvalid = 0;
      vif[s].s_tdata = '0;
      vif[s].s_tlast = 0;
      vif[s].psel = 0;
      vif[s].penable = 0;
      vif[s].pwrite = 0;
      vif[s].paddr = 0;
      vif[s].pwdata = 0;
      in_reset_prev[s] = 1;
    end
    phy.init_ports();
  endfunction

  // ---------------------------------------------------------------------------
  // Test-side helpers; they act at falling edges, between the bench's ticks
  // ---------------------------------------------------------------------------

  task cycles(int n);
    repeat (n) @(negedge vif[0].clk);
  endtask

  task progress(string msg);
    $display("[%0d] %s: %s", cycle, test_name, msg);
  endtask

  // Hold one block in reset; optionally start an APB write, a transmit beat
  // and a received flit in the first cycle after it. The flit has one bad
  // byte, so it would be counted if the block took its first beat.
  task reset_side(int s, int length, bit first_access = 0, bit [11:0] addr = PAL_FL_REG_WINDOW,
                  bit [31:0] data = 77);
    @(negedge vif[0].clk);
    vif[s].rst_n = 0;
    model.post_reset(s, cycle + 1);
    if (first_access)
      fork
        apb[s].write(addr, data);
      join_none
    cycles(length - 1);
    if (first_access) begin
      flit_t f;
      hdr_t  h;
      h = '0;
      h.ftype = PAL_FL_TYPE_CTRL;
      f = fl_chan_err::bad_byte(flit_build('0, h), 1, 7);
      for (int b = 0; b < 4; b++) phy.inject[s].push_back('{1, b == 0, f[512*b+:512]});
      apb[s].release_next = 1;
      drv[s].release_next = 1;
      cov.hit(CP_RESET_FIRST_CYCLE);
    end
    @(negedge vif[0].clk);
    vif[s].rst_n = 1;
    model.post_reset_end(s, cycle + 1);
  endtask

  // Reset both blocks, then raise the link
  task power_up();
    reset_both(8);
    cycles(16);
    phy.hold_down = 0;
    cycles(2);
  endtask

  task reset_both(int length);
    @(negedge vif[0].clk);
    for (int s = 0; s < 2; s++) begin
      vif[s].rst_n = 0;
      model.post_reset(s, cycle + 1);
    end
    cycles(length);
    for (int s = 0; s < 2; s++) begin
      vif[s].rst_n = 1;
      model.post_reset_end(s, cycle + 1);
    end
  endtask

  task wait_state(int s, lk_e state, int max_cycles);
    int n;
    bit [31:0] v;
    n = 0;
    forever begin
      apb[s].read(PAL_FL_REG_STATUS, v);
      if (v[2:0] == state) break;
      n += 8;
      cycles(6);
      if (n > max_cycles) begin
        model.fail(s, $sformatf(
                   "link state %0d not reached in %0d cycles (STATUS %08h)", state, max_cycles, v));
        break;
      end
    end
  endtask

  task wait_both_active(int max_cycles = 3000);
    wait_state(0, LK_ACTIVE, max_cycles);
    wait_state(1, LK_ACTIVE, max_cycles);
  endtask

  // Register settings of the configuration, on both blocks
  task program_regs(int s);
    apb[s].write(PAL_FL_REG_WINDOW, cfg.window);
    apb[s].write(PAL_FL_REG_REPLAY_TIMER, cfg.replay_timer);
    apb[s].write(PAL_FL_REG_NAK_RETRY, cfg.nak_retry);
    apb[s].write(PAL_FL_REG_ACK_BOUND, cfg.ack_bound);
    apb[s].write(PAL_FL_REG_REFRESH, cfg.refresh);
    apb[s].write(PAL_FL_REG_RETRAIN_THRESH, cfg.retrain_thresh);
    apb[s].write(PAL_FL_REG_RETRAIN_LIMIT, cfg.retrain_limit);
    apb[s].write(PAL_FL_REG_RETRAIN_TIMEOUT, cfg.retrain_timeout);
    apb[s].write(PAL_FL_REG_IRQ_ENABLE, 3'b111);
  endtask

  task program_both();
    fork
      program_regs(0);
      program_regs(1);
    join
  endtask

  task load(bit on);
    drv[0].enabled = on;
    drv[1].enabled = on;
  endtask

  // Stop the sources and wait for every accepted flit to be delivered and acked
  task drain(int max_cycles = 20000);
    int n;
    load(0);
    n = 0;
    while (!(drv[0].idle() && drv[1].idle() && sb.drained(
        0
    ) && sb.drained(
        1
    )) && n < max_cycles) begin
      cycles(16);
      n += 16;
    end
    cycles(fl_model::LAG + 8);
    sb.check_drained(0);
    sb.check_drained(1);
  endtask

  // Payload goodput at one side's m_axis over a number of cycles, in percent
  // of 64 bytes a cycle
  task measure_goodput(int cycles_n, output real pct[2]);
    longint base[2];
    for (int s = 0; s < 2; s++) base[s] = rxm[s].deliveries;
    cycles(cycles_n);
    for (int s = 0; s < 2; s++)
      pct[s] = 100.0 * real'(rxm[s].deliveries - base[s]) * PAL_FL_PAYLOAD_BYTES /
          (real'(cycles_n) * PAL_FL_BEAT_BYTES);
  endtask

  task final_checks();
    cycles(fl_model::LAG + 8);
    for (int s = 0; s < 2; s++)
      $display(
          "%s: %0d flits sent (%0d data, %0d replayed, %0d control), %0d delivered here",
          model.names[s],
          phy.flits[s],
          phy.data_flits[s],
          phy.replays[s],
          phy.ctrl_flits[s],
          rxm[s].deliveries
      );
    for (int s = 0; s < 2; s++) begin
      sb.check_counters(s);
      sb.check_state(s);
    end
  endtask
endclass
