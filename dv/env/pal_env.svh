// Two bridges, their dies, the PHY and channel, models and scoreboards

class pal_env;
  string side_name[SIDES];
  string test_name;
  bit trace;
  bit pre_reset;
  int errors;
  int error_kinds[string];

  virtual pal_clk_if clk_vif;

  // Components
  pal_reset_agent rst[SIDES];
  pal_apb_agent apb[SIDES];
  pal_die_driver drv[SIDES];
  pal_die_monitor mon[SIDES];
  pal_phy_channel chan;
  pal_coverage cov;

  // Reference model per side, and a scoreboard per direction, named by the
  // sending side
  pal_side_model model[SIDES];
  pal_scoreboard sb[SIDES];

  // Configurations, and the register values last written
  pal_reg_cfg regs[SIDES];
  pal_reg_cfg written[SIDES];

  // Next lossless cell each egress must deliver, when fully determined
  bit exp_valid[SIDES][PAL_CLASSES];
  cell_t exp_data[SIDES][PAL_CLASSES];

  // Flush bookkeeping: a second mark after the flush, and the cells each
  // side must count in LOST_CELLS
  int flush_remark;
  int lost_fixed[SIDES];
  pal_packet lost_open_packet[SIDES][$];
  int lost_open_index[SIDES][$];

  function new(string test_name, virtual pal_clk_if clk_vif, virtual pal_die_if die_vif[SIDES],
               virtual pal_phy_if phy_vif[SIDES], virtual pal_apb_if apb_vif[SIDES]);
    this.test_name = test_name;
    this.clk_vif = clk_vif;
    side_name = '{"A", "B"};
    trace = $test$plusargs("trace");
    cov = new();
    for (int s = 0; s < SIDES; s++) begin
      model[s] = new(side_name[s]);
      sb[s] = new($sformatf("%s to %s", side_name[s], side_name[1-s]));
      rst[s] = new(s, die_vif[s]);
      apb[s] = new(this, s, side_name[s], apb_vif[s], rst[s]);
      drv[s] = new(this, s, side_name[s], die_vif[s], rst[s]);
      mon[s] = new(this, s, side_name[s], die_vif[s], apb_vif[s], rst[s]);
      regs[s] = new();
      written[s] = new();
    end
    chan = new(this, phy_vif);
  endfunction

  function longint now();
    return clk_vif.cycle;
  endfunction

  function void fail(string msg, string kind = "check");
    errors++;
    if (!error_kinds.exists(kind)) error_kinds[kind] = 0;
    error_kinds[kind]++;
    $error("[%0d] %s", now(), msg);
  endfunction

  function void progress(string msg);
    $display("[%0d] %s: %s", now(), test_name, msg);
  endfunction

  task cycles(int count);
    repeat (count) @(posedge clk_vif.clk);
  endtask

  // Start every component
  task start();
    fork
      run_dies();
      rst[0].run();
      rst[1].run();
      chan.run();
    join_none
  endtask

  // Die side of both bridges at each rising edge: reset, monitor, driver
  // and register port, in that order
  task run_dies();
    forever begin
      @(posedge clk_vif.clk);
      for (int s = 0; s < SIDES; s++) begin
        rst[s].step(now());
        if (rst[s].held()) begin
          drv[s].on_reset();
          mon[s].on_reset();
          apb[s].on_reset();
          continue;
        end
        mon[s].track_rise(now());
        if (pre_reset) continue;
        mon[s].step(now());
        drv[s].step();
        apb[s].step(now());
      end
    end
  endtask

  // Lossless expectations for the order assertion
  function void update_expect(int s);
    for (int c = 0; c < PAL_CLASSES; c++) exp_valid[s][c] = sb[1-s].expect_next(c, exp_data[s][c]);
  endfunction

  // A flush: packets already on the link may be lost, and cells in the
  // receive pipelines need not match the receiver model
  function void flush_event();
    for (int s = 0; s < SIDES; s++) begin
      sb[s].mark_flush(FLUSH_MARGIN_CELLS);
      mon[s].model_grace = 300;
      update_expect(s);
    end
    flush_remark = 12;
  endfunction

  function void flush_step();
    if (flush_remark > 0) begin
      flush_remark--;
      if (flush_remark == 0) for (int s = 0; s < SIDES; s++) sb[s].mark_flush(FLUSH_MARGIN_CELLS);
    end
  endfunction

  // Cells a flush of side s frees as lost: those the model counted at the
  // flush, and the rest of each packet whose start was sent
  function void note_flush_loss(int s);
    lost_fixed[s] += model[s].flush_lost;
    for (int c = 0; c < PAL_CLASSES; c++)
    if (model[s].flush_head_valid[c]) begin
      cell_t head;
      head = '0;
      head[PAL_SLOT_BITS-1:0] = model[s].flush_head[c];
      if (trace)
        $display(
            "[%0d] %s flush: class %0d sent %0d slots, acked %0d, last cell started packet %0d cell %0d",
            now(),
            side_name[s],
            c,
            model[s].stream_sent[c],
            model[s].stream_acked[c],
            cell_id(
                head
            ),
            cell_index(
                head
            )
        );
      if (sb[s].every_id.exists(cell_id(head))) begin
        lost_open_packet[s].push_back(sb[s].every_id[cell_id(head)]);
        lost_open_index[s].push_back(cell_index(head));
      end
    end
    if (trace)
      $display(
          "[%0d] %s flush frees %0d cells held by unacked flits",
          now(),
          side_name[s],
          model[s].flush_lost
      );
  endfunction

  function int lost_expected(int s);
    int n;
    n = lost_fixed[s];
    for (int i = 0; i < lost_open_packet[s].size(); i++) begin
      int rest;
      rest = lost_open_packet[s][i].cells.size() - 1 - lost_open_index[s][i];
      if (trace)
        $display(
            "%s flush: packet %0d class %0d has %0d cells, %0d after the last one started",
            side_name[s],
            lost_open_packet[s][i].id,
            lost_open_packet[s][i].cls,
            lost_open_packet[s][i].cells.size(),
            rest
        );
      if (rest > 0) begin
        n += rest;
        cov.hit(CP_LOST_OPEN_PACKET);
      end
    end
    return n;
  endfunction

  // Forget the LOST_CELLS expectation of a side whose counters were reset
  function void clear_lost(int s);
    lost_fixed[s] = 0;
    lost_open_packet[s].delete();
    lost_open_index[s].delete();
  endfunction

  // Write the registers whose configured value differs from the last one
  // written. Receive allocations are lowered before any is raised, because
  // a write that takes their sum past 1,024 is refused.
  task apply_regs(int s);
    pal_reg_cfg want;
    pal_reg_cfg have;
    want = regs[s];
    have = written[s];
    if (want.be_max != have.be_max) begin
      apb[s].write(PAL_REG_BE_MAX, want.be_max);
      sb[s].be_max = want.be_max;
    end
    if (want.window != have.window) apb[s].write(PAL_REG_WINDOW, want.window);
    if (want.replay_timer != have.replay_timer)
      apb[s].write(PAL_REG_REPLAY_TIMER, want.replay_timer);
    if (want.coal_bound != have.coal_bound) apb[s].write(PAL_REG_COAL_BOUND, want.coal_bound);
    if (want.refresh != have.refresh) apb[s].write(PAL_REG_REFRESH, want.refresh);
    if (want.replay_thresh != have.replay_thresh)
      apb[s].write(PAL_REG_REPLAY_THRESH, want.replay_thresh);
    if (want.retrain_limit != have.retrain_limit) begin
      apb[s].write(PAL_REG_RETRAIN_LIMIT, want.retrain_limit);
      model[s].retrain_limit = want.retrain_limit;
    end
    if (want.retrain_timeout != have.retrain_timeout) begin
      apb[s].write(PAL_REG_RETRAIN_TIMEOUT, want.retrain_timeout);
      model[s].retrain_timeout = want.retrain_timeout;
    end
    if (want.irq_enable != have.irq_enable) apb[s].write(PAL_REG_IRQ_ENABLE, want.irq_enable);
    for (int c = 0; c < PAL_CLASSES; c++) begin
      bit [11:0] offset;
      offset = 12'(4 * c);
      if (want.minimum[c] != have.minimum[c]) apb[s].write(PAL_REG_MIN + offset, want.minimum[c]);
      if (want.alpha[c] != have.alpha[c]) apb[s].write(PAL_REG_ALPHA + offset, want.alpha[c]);
      if (want.credit_cap[c] != have.credit_cap[c]) begin
        apb[s].write(PAL_REG_CREDIT_CAP + offset, want.credit_cap[c]);
        if (want.credit_cap[c] > drv[s].cap_limit[c]) drv[s].cap_limit[c] = want.credit_cap[c];
      end
      if (want.quantum[c] != have.quantum[c])
        apb[s].write(PAL_REG_QUANTUM + offset, want.quantum[c]);
      if (want.credit_limit[c] != have.credit_limit[c]) begin
        apb[s].write(PAL_REG_CREDIT_LIMIT + offset, want.credit_limit[c]);
        model[s].credit_limit[c] = want.credit_limit[c];
      end
    end
    for (int c = 0; c < PAL_CLASSES; c++)
      if (want.rx_alloc[c] < have.rx_alloc[c])
        apb[s].write(PAL_REG_RX_ALLOC + 12'(4 * c), want.rx_alloc[c]);
    for (int c = 0; c < PAL_CLASSES; c++)
      if (want.rx_alloc[c] > have.rx_alloc[c])
        apb[s].write(PAL_REG_RX_ALLOC + 12'(4 * c), want.rx_alloc[c]);
    written[s] = want.copy();
  endtask

  // Hold a bridge in reset for a number of cycles. The model and the
  // scoreboards learn of it at once, and the registers return to their
  // reset values.
  task reset_side(int s, int length, bit access_after = 1);
    @(posedge clk_vif.clk);
    rst[s].start(length, access_after);
    model[s].reset();
    sb[s].mark_loss();
    flush_event();
    written[s].reset_values();
    regs[s].reset_values();
    sb[s].be_max = PAL_RST_BE_MAX;
    progress($sformatf("reset %s for %0d cycles", side_name[s], length));
    while (rst[s].left > 1) @(posedge clk_vif.clk);
  endtask

  // Software re-init; the model enters INIT at the write
  task software_reinit(int s);
    apb[s].write(PAL_REG_CTRL, 1 << PAL_CTRL_REINIT_BIT);
    model[s].enter_init(1);
    model[s].tag_unsure   = 1;
    model[s].flushes_seen = model[s].flushes;
    note_flush_loss(s);
    flush_event();
    progress($sformatf("software re-init of %s", side_name[s]));
  endtask

  // The window the model checks against, once flits sent under the old one
  // have been acked
  function void model_window(int s, int window);
    model[s].window = window;
  endfunction

  // Start a new count of the most flits unacked at once
  function void restart_unacked_peak(int s);
    model[s].max_unacked = 0;
  endfunction

  // The bridge reports FAILED that the model did not see enter. Accept it
  // when the model is one invisible retrain entry short, exactly
  // RETRAIN_LIMIT retrains without ack progress.
  function bit accept_failed(int s);
    if (model[s].state == M_FAILED) return 1;
    if (model[s].state == M_ACTIVE && model[s].retrains_pending == model[s].retrain_limit) begin
      model[s].state = M_FAILED;
      model[s].failed_by_count++;
      return 1;
    end
    return 0;
  endfunction
endclass
