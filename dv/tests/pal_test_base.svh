// Base test

class pal_test_base;
  string name;
  pal_env env;
  bit needs_link;
  bit random_start;
  cover_e need[$];

  localparam real GOODPUT_TARGET = 92.0;
  localparam int RELINK_MAX = 8;

  function new(string name, pal_env env);
    this.name = name;
    this.env = env;
    needs_link = 1;
    random_start = 0;
  endfunction

  virtual task body();
  endtask

  function void fail(string msg, string kind = "check");
    env.fail(msg, kind);
  endfunction

  function void progress(string msg);
    env.progress(msg);
  endfunction

  function longint now();
    return env.now();
  endfunction

  task cycles(int count);
    env.cycles(count);
  endtask

  // Offered load of every class of one side, or of one class
  function void load(int s, int percent, int cells = 4);
    pal_traffic_cfg traffic;
    traffic = env.drv[s].traffic;
    traffic.free_all();
    if (!traffic.randomize() with {
          foreach (rate[c]) rate[c] == percent;
          foreach (len_max[c]) len_max[c] == cells;
        })
      fail("traffic failed to randomize");
  endfunction

  function void load_class(int s, int which, int percent, int cells = 4);
    pal_traffic_cfg traffic;
    traffic = env.drv[s].traffic;
    traffic.free_only(which);
    if (!traffic.randomize() with {
          rate[which] == percent;
          len_max[which] == cells;
        })
      fail("traffic failed to randomize");
  endfunction

  // Egress backpressure of one side; the XOFF profile stays as it is
  function void ready(int s, int percent);
    pal_sink_cfg sink;
    xoff_mode_e mode;
    bit [7:0] hold;
    bit [7:0] classes;
    int shortest;
    int longest;
    sink = env.drv[s].sink;
    mode = sink.xoff_mode;
    hold = sink.xoff_hold;
    classes = sink.xoff_classes;
    shortest = sink.period_min;
    longest = sink.period_max;
    sink.c_ready_default.constraint_mode(0);
    if (!sink.randomize() with {
          ready_pct == percent;
          xoff_mode == mode;
          xoff_hold == hold;
          xoff_classes == classes;
          period_min == shortest;
          period_max == longest;
        })
      fail("sink failed to randomize");
  endfunction

  function void xoff(int s, bit [7:0] mask);
    env.drv[s].hold_xoff(mask);
  endfunction

  function void xoff_class(int s, int cls, bit value);
    env.drv[s].hold_xoff_class(cls, value);
  endfunction

  // Arm one damage order in the channel
  function pal_chan_error inject(int from, err_kind_e what, pick_e which, int flits);
    pal_chan_error order;
    order = new();
    if (!order.randomize() with {
          side == from;
          kind == what;
          pick == which;
          count == flits;
        })
      fail("channel error failed to randomize");
    env.chan.inject(order);
    return order;
  endfunction

  function void clear_damage(int side);
    env.chan.disarm(side);
  endfunction

  task wait_damage(int side);
    while (env.chan.pending(side)) cycles(1);
  endtask

  // Random bit errors in one direction, one flit in rate
  function void bit_errors(int side, int rate);
    if (!env.chan.profile[side].randomize() with {flip_rate == rate;})
      fail("error profile failed to randomize");
  endfunction

  task reset_side(int s, int length, bit access_after = 1);
    env.reset_side(s, length, access_after);
  endtask

  // Reset with a register access queued, so it starts in the first cycle after the reset
  task reset_with_access(int s, int length, bit write = 0, bit [11:0] addr = PAL_REG_WINDOW,
                         bit [31:0] wdata = 0, bit [31:0] want = PAL_RST_WINDOW);
    bit [31:0] data;
    fork
      reset_side(s, length, 1);
      begin
        cycles(1);
        if (write) env.apb[s].write(addr, wdata);
        else env.apb[s].read(addr, data);
      end
    join
    if (env.apb[s].last_start != env.rst[s].release_cycle)
      fail($sformatf(
           "%s APB access started %0d cycles after the reset ended",
           env.side_name[s],
           env.apb[s].last_start - env.rst[s].release_cycle
           ));
    if (write) begin
      env.apb[s].read(addr, data);
      env.cov.hit(CP_REG_FIRST_WRITE);
    end
    if (data != want)
      fail($sformatf(
           "%s register %03h reads %0h after the first-cycle access, expected %0h",
           env.side_name[s],
           addr,
           data,
           want
           ));
  endtask

  task wait_active(int s, int limit = 20000);
    int state;
    longint start;
    start = now();
    do begin
      cycles(20);
      env.apb[s].link_state(state);
      if (now() - start > limit) begin
        fail($sformatf("%s not ACTIVE after %0d cycles (state %0d)", env.side_name[s], limit, state
             ));
        return;
      end
    end while (state != PAL_LK_ACTIVE);
  endtask

  task wait_both_active(int limit = 20000);
    fork
      wait_active(0, limit);
      wait_active(1, limit);
    join
  endtask

  task bring_up();
    progress("link up");
    cycles(1);
    env.chan.set_link(1);
    wait_both_active();
    progress("both bridges ACTIVE");
  endtask

  // Per-class partition, written before the handshake samples it
  task program_partition(int cls, int alloc_b, int limit_a);
    if (!env.regs[1].randomize() with {rx_alloc[cls] == alloc_b;})
      fail("registers of B failed to randomize");
    env.apply_regs(1);
    if (!env.regs[0].randomize() with {credit_limit[cls] == limit_a;})
      fail("registers of A failed to randomize");
    env.apply_regs(0);
  endtask

  task set_window(int s, int value, int expect_value);
    bit [31:0] data;
    env.apb[s].write(PAL_REG_WINDOW, value);
    env.apb[s].read(PAL_REG_WINDOW, data);
    if (data[PAL_WINDOW_W-1:0] != expect_value)
      fail($sformatf(
           "%s WINDOW written %0d reads %0d, expected %0d",
           env.side_name[s],
           value,
           data,
           expect_value
           ));
    if (expect_value != value) env.cov.hit(CP_WINDOW_CLAMP);
    env.written[s].window = expect_value;
    env.regs[s].window = expect_value;
  endtask

  task sw_reinit(int s);
    env.software_reinit(s);
  endtask

  // Stop the sources at packet boundaries and wait for every packet
  task drain(int limit = 30000);
    longint start;
    longint quiet;
    longint last_beats;
    progress("draining");
    for (int s = 0; s < SIDES; s++) begin
      env.drv[s].stop = 1;
      xoff(s, 0);
      ready(s, 100);
      bit_errors(s, 0);
      env.chan.burst_left[s] = 0;
      clear_damage(s);
    end
    start = now();
    quiet = 0;
    last_beats = 0;
    while (now() - start < limit) begin
      cycles(50);
      if (env.mon[0].egress_beats + env.mon[1].egress_beats == last_beats) quiet += 50;
      else quiet = 0;
      last_beats = env.mon[0].egress_beats + env.mon[1].egress_beats;
      if (env.sb[0].owed_lossless() == 0 && env.sb[1].owed_lossless() == 0 && quiet >= 600) break;
    end
    if (env.sb[0].owed_lossless() != 0 || env.sb[1].owed_lossless() != 0)
      fail($sformatf(
           "drain: %0d and %0d lossless packets still owed after %0d cycles",
           env.sb[0].owed_lossless(),
           env.sb[1].owed_lossless(),
           limit
           ));
    for (int s = 0; s < SIDES; s++) begin
      env.sb[s].final_check();
      progress(env.sb[s].summary());
    end
  endtask

  // Goodput at one egress over a window, in percent of 64 bytes per cycle
  task measure_goodput(int s, int length, output real percent);
    longint mark;
    mark = env.mon[s].egress_beats;
    cycles(length);
    percent = 100.0 * real'(env.mon[s].egress_beats - mark) / real'(length);
  endtask

  // Compare the receive counters with the model
  task check_counters(int s, bit exact_crc = 1, bit exact_hdr = 1);
    int value;
    pal_side_model model;
    model = env.model[s];
    env.apb[s].read_counter(PAL_CNT_CRC_ERR, value);
    if (exact_crc && value != model.crc_err)
      fail($sformatf("%s CRC_ERR %0d, model %0d", env.side_name[s], value, model.crc_err));
    env.apb[s].read_counter(PAL_CNT_HDR_ERR, value);
    if (exact_hdr && value != model.hdr_err)
      fail($sformatf("%s HDR_ERR %0d, model %0d", env.side_name[s], value, model.hdr_err));
    env.apb[s].read_counter(PAL_CNT_DUP, value);
    if (exact_crc && value != model.dup)
      fail($sformatf("%s DUP %0d, model %0d", env.side_name[s], value, model.dup));
    env.apb[s].read_counter(PAL_CNT_SEQ_ERR, value);
    if (exact_crc && value != model.seq_err)
      fail($sformatf("%s SEQ_ERR %0d, model %0d", env.side_name[s], value, model.seq_err));
  endtask

  // Time from link-up to the first data flit of a side
  task check_relink(int s, int mark);
    longint limit_cycle;
    pal_phy_channel chan;
    chan = env.chan;
    limit_cycle = chan.linkup_cycle + 200;
    while (chan.data_start_count[s] == mark && now() < limit_cycle) cycles(1);
    if (chan.data_start_count[s] == mark) begin
      progress($sformatf("%s sent no data flit within 200 cycles of link-up", env.side_name[s]));
      return;
    end
    progress($sformatf(
             "%s first data flit %0d cycles after link-up (limit %0d), seq %0d",
             env.side_name[s],
             chan.data_start_cycle[s] - chan.linkup_cycle,
             RELINK_MAX,
             chan.data_start_header[s][9:0]
             ));
    if (chan.data_start_cycle[s] - chan.linkup_cycle > RELINK_MAX)
      fail($sformatf(
           "%s first replayed flit %0d cycles after link-up",
           env.side_name[s],
           chan.data_start_cycle[s] - chan.linkup_cycle
           ));
  endtask

  task retrain_by_software(int s, int time_cycles, bit check_first = 1);
    int before0;
    int before1;
    env.chan.train_time = time_cycles;
    env.apb[s].write(PAL_REG_CTRL, 1 << PAL_CTRL_RETRAIN_BIT);
    progress($sformatf("retrain requested on %s, training %0d cycles", env.side_name[s], time_cycles
             ));
    while (!env.chan.training) cycles(1);
    while (env.chan.training) cycles(1);
    before0 = env.chan.data_start_count[0];
    before1 = env.chan.data_start_count[1];
    if (check_first)
      fork
        check_relink(0, before0);
        check_relink(1, before1);
      join
  endtask

  // Compare LOST_CELLS with the cells the model says each flush freed. A
  // flit committed but never sent, because the link stopped under it, is
  // invisible at the ports, and so is the rest of a packet it started,
  // which the flush also drops. A caller that stopped the link under load
  // passes that as slack.
  task check_lost(int s, int slack = 0);
    int value;
    int want;
    env.apb[s].read_counter(PAL_CNT_LOST_CELLS, value);
    want = env.lost_expected(s);
    progress($sformatf(
             "%s LOST_CELLS %0d, expected %0d to %0d", env.side_name[s], value, want, want + slack
             ));
    if (value < want || value > want + slack)
      fail($sformatf(
           "%s LOST_CELLS %0d, expected %0d to %0d", env.side_name[s], value, want, want + slack));
    if (value > 0) env.cov.hit(CP_LOST_CELLS);
  endtask

  // Wait for a side to report FAILED; the model must agree or be one
  // invisible retrain entry short of it
  task wait_failed(int s, int limit);
    int state;
    longint start;
    pal_side_model model;
    model = env.model[s];
    start = now();
    do begin
      cycles(20);
      env.apb[s].link_state(state);
    end while (state != PAL_LK_FAILED && now() - start < limit);
    progress($sformatf(
             "%s in state %0d, model %s, %0d retrains without ack progress",
             env.side_name[s],
             state,
             model.state.name(),
             model.retrains_pending
             ));
    if (state != PAL_LK_FAILED) begin
      fail($sformatf("%s not FAILED after %0d cycles", env.side_name[s], limit));
      return;
    end
    if (!env.accept_failed(s))
      fail($sformatf("%s FAILED where the model is in %s", env.side_name[s], model.state.name()));
  endtask

  // Both ends agree on the session tags, and the model knows them
  task check_tags();
    bit [31:0] tags[SIDES];
    for (int s = 0; s < SIDES; s++) env.apb[s].read(PAL_REG_TAGS, tags[s]);
    progress($sformatf(
             "TAGS: A %08h (own %0d peer %0d valid %0d), B %08h (own %0d peer %0d valid %0d)",
             tags[0],
             tags[0][9:0],
             tags[0][25:16],
             tags[0][31],
             tags[1],
             tags[1][9:0],
             tags[1][25:16],
             tags[1][31]
             ));
    for (int s = 0; s < SIDES; s++) begin
      if (!tags[s][31]) fail($sformatf("%s TAGS.PEER_VALID clear in ACTIVE", env.side_name[s]));
      if (tags[s][9:0] != tags[1-s][25:16])
        fail($sformatf(
             "%s own tag %0d, but %s records peer tag %0d",
             env.side_name[s],
             tags[s][9:0],
             env.side_name[1-s],
             tags[1-s][25:16]
             ));
      if (tags[s][9:0] != env.model[s].own_tag)
        fail($sformatf(
             "%s own tag %0d, its last INIT or INIT_ACK carried %0d",
             env.side_name[s],
             tags[s][9:0],
             env.model[s].own_tag
             ));
    end
  endtask

  // Stop the sources and wait until every lossless packet has arrived
  task settle(int limit = 20000);
    longint start;
    for (int s = 0; s < SIDES; s++) env.drv[s].stop = 1;
    start = now();
    while ((env.sb[0].owed_lossless() != 0 || env.sb[1].owed_lossless() != 0) &&
           now() - start < limit)
      cycles(50);
    if (env.sb[0].owed_lossless() != 0 || env.sb[1].owed_lossless() != 0)
      fail($sformatf(
           "%0d and %0d lossless packets still owed after %0d cycles",
           env.sb[0].owed_lossless(),
           env.sb[1].owed_lossless(),
           limit
           ));
    cycles(200);
    for (int s = 0; s < SIDES; s++) env.drv[s].stop = 0;
  endtask

  // Take the link down, reset both bridges and raise the link again
  task restart_both();
    progress("link down, both bridges reset");
    env.chan.set_link(0);
    fork
      reset_side(0, 20, 0);
      reset_side(1, 20, 0);
    join
    for (int s = 0; s < SIDES; s++) env.clear_lost(s);
    cycles(20);
    env.chan.set_link(1);
  endtask

  task wait_model_state(int s, link_state_e state, int limit);
    longint start;
    start = now();
    while (env.model[s].state != state && now() - start < limit) cycles(1);
    if (env.model[s].state != state)
      fail($sformatf("%s not in %s after %0d cycles", env.side_name[s], state.name(), limit));
  endtask

  // Every register at its reset value, with the link down
  task check_reset_values(int s);
    pal_apb_agent apb;
    apb = env.apb[s];
    progress($sformatf("reset values on %s", env.side_name[s]));
    apb.expect_value(PAL_REG_CTRL, 0);
    apb.expect_value(PAL_REG_STATUS, 0);
    apb.expect_value(PAL_REG_IRQ_STATUS, 0);
    apb.expect_value(PAL_REG_IRQ_ENABLE, 0);
    apb.expect_value(PAL_REG_BE_MAX, PAL_RST_BE_MAX);
    apb.expect_value(PAL_REG_WINDOW, PAL_RST_WINDOW);
    apb.expect_value(PAL_REG_REPLAY_TIMER, PAL_RST_REPLAY_TIMER);
    apb.expect_value(PAL_REG_COAL_BOUND, PAL_RST_COAL_BOUND);
    apb.expect_value(PAL_REG_REFRESH, PAL_RST_REFRESH);
    apb.expect_value(PAL_REG_REPLAY_THRESH, PAL_RST_REPLAY_THRESH);
    apb.expect_value(PAL_REG_RETRAIN_LIMIT, PAL_RST_RETRAIN_LIMIT);
    apb.expect_value(PAL_REG_RETRAIN_TIMEOUT, PAL_RST_RETRAIN_TIMEOUT);
    apb.expect_value(PAL_REG_TAGS, 0);
    for (int c = 0; c < PAL_CLASSES; c++) begin
      apb.expect_value(PAL_REG_MIN + 12'(4 * c), PAL_RST_MIN);
      apb.expect_value(PAL_REG_ALPHA + 12'(4 * c), PAL_RST_ALPHA);
      apb.expect_value(PAL_REG_CREDIT_CAP + 12'(4 * c), PAL_RST_CREDIT_CAP);
      apb.expect_value(PAL_REG_QUANTUM + 12'(4 * c), PAL_RST_QUANTUM);
      apb.expect_value(PAL_REG_RX_ALLOC + 12'(4 * c), PAL_RST_RX_ALLOC);
      apb.expect_value(PAL_REG_CREDIT_LIMIT + 12'(4 * c), PAL_RST_CREDIT_LIMIT);
    end
    for (int i = 0; i < PAL_COUNTERS; i++) apb.expect_value(PAL_REG_COUNTERS + 12'(4 * i), 0);
  endtask

  // Cover points the test must reach, then the report
  task finish();
    int model_errors;
    int sb_errors;
    foreach (need[i])
      if (!env.cov.reached(need[i]))
        fail($sformatf("cover point %s never reached", need[i].name()));
    for (int s = 0; s < SIDES; s++) begin
      pal_phy_channel chan;
      chan = env.chan;
      $display(
          "%s: %s sent %0d flits (%0d rewinds, %0d replayed, %0d with NAK); channel flipped %0d, picked %0d, rewrote %0d headers",
          name, env.side_name[s], chan.tx_flits[s], env.model[s].rewinds, env.model[s].replays,
          env.model[s].nak_flits_sent, chan.flips[s], chan.picked[s], chan.hdr_injected[s]);
      $display(
          "%s: %s received %0d accepted, %0d duplicate, %0d ahead, %0d CRC, %0d type, %0d header, %0d ignored, %0d cut, %0d NAKs used",
          name, env.side_name[s], chan.rx_results[s][RX_ACCEPT], chan.rx_results[s][RX_DUP],
          chan.rx_results[s][RX_AHEAD], chan.rx_results[s][RX_CRC], chan.rx_results[s][RX_TYPE],
          chan.rx_results[s][RX_HDR], chan.rx_results[s][RX_IGNORED], chan.cuts[s],
          env.model[s].naks_rcvd);
    end
    $display("%s: %0d retrains by the PHY model", name, env.chan.retrains);
    $display("%s: %s", name, env.cov.cross_summary());
    $display("%s: cover points reached:%s", name, env.cov.reached_list());
    model_errors = env.model[0].errors + env.model[1].errors;
    sb_errors = env.sb[0].errors + env.sb[1].errors;
    $display("%s: %0d testbench, %0d model and %0d scoreboard errors, %0d cycles", name,
             env.errors, model_errors, sb_errors, now());
    if (env.errors + model_errors + sb_errors == 0) begin
      $display("%s: PASS", name);
      $finish;
    end else begin
      string kinds;
      kinds = "";
      foreach (env.error_kinds[k]) kinds = {kinds, " ", k};
      if (model_errors != 0) kinds = {kinds, " model"};
      if (sb_errors != 0) kinds = {kinds, " scoreboard"};
      $display("%s: FAIL", name);
      $display("failures of:%s", kinds);
      $fatal(1, "%s failed", name);
    end
  endtask
endclass
