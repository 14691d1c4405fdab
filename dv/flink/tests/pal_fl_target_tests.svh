// Tests of the flit link's targets, and the smoke and register tests

class fl_test_smoke extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{50, 50};
  endfunction

  virtual task body();
    run_for(3000);
    env.drain();
  endtask
endclass

// Both blocks start from a random register and memory state (the
// simulator's option for this test) and must come up clean after reset
class fl_test_random_init extends fl_test_smoke;
  function new(fl_env env, string name);
    super.new(env, name);
    random_start = 1;
  endfunction
endclass

class fl_test_goodput extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    real pct[2];
    run_for(1000);
    env.progress("measuring 20000 cycles, both directions loaded");
    env.measure_goodput(20000, pct);
    figure("goodput A to B", pct[1], 91.0, 0, "%");
    figure("goodput B to A", pct[0], 91.0, 0, "%");
    env.drain();
  endtask
endclass

// Goodput with channel errors against the error-free figure of the same run
class fl_test_error_goodput extends fl_test;
  profile_e profile;
  int one_in;
  real ratio_target;

  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    real clean[2];
    real noisy[2];
    longint replayed[2];
    longint damaged[2];
    run_for(1000);
    env.progress("error-free reference, 20000 cycles");
    env.measure_goodput(20000, clean);
    env.cfg.profile = '{profile, profile};
    env.cfg.err_one_in = '{one_in, one_in};
    env.phy.random_errors = 1;
    for (int s = 0; s < 2; s++) replayed[s] = env.model.side[s].cnt[PAL_FL_CNT_REPLAYED];
    env.cycles(500);
    env.progress($sformatf("errors in one flit of %0d each way, 20000 cycles", one_in));
    damaged = env.phy.damaged;
    env.measure_goodput(20000, noisy);
    $display("goodput error-free %0.2f%% / %0.2f%%, with errors %0.2f%% / %0.2f%%", clean[1],
             clean[0], noisy[1], noisy[0]);
    $display("flits damaged in the measured window: %0d A to B, %0d B to A",
             env.phy.damaged[0] - damaged[0], env.phy.damaged[1] - damaged[1]);
    figure("goodput ratio A to B", 100.0 * noisy[1] / clean[1], ratio_target, 0, "%");
    figure("goodput ratio B to A", 100.0 * noisy[0] / clean[0], ratio_target, 0, "%");
    if (profile == PROFILE_CORRECTABLE)
      for (int s = 0; s < 2; s++)
        expect_count(s, PAL_FL_CNT_REPLAYED, replayed[s], replayed[s], "correctable errors only");
    env.phy.random_errors = 0;
    env.drain();
  endtask
endclass

class fl_test_correctable extends fl_test_error_goodput;
  function new(fl_env env, string name);
    super.new(env, name);
    profile = PROFILE_CORRECTABLE;
    one_in = 10;
    ratio_target = 99.0;
  endfunction
endclass

class fl_test_uncorrectable extends fl_test_error_goodput;
  function new(fl_env env, string name);
    super.new(env, name);
    profile = PROFILE_UNCORR;
    one_in = 100;
    ratio_target = 95.0;
  endfunction
endclass

// Unloaded latency both ways, then with the control flit timers expiring
// while the flit arrives
class fl_test_latency extends fl_test;
  int tx_max;
  int rx_max;
  int samples;

  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{0, 0};
  endfunction

  // Send one flit from side s after a delay and measure both ends
  task one_flit(int s, int delay);
    fl_flit_txn t;
    longint first;
    longint start;
    longint last_rx;
    int r;
    int n;
    int count_before;
    r = 1 - s;
    env.cycles(delay);
    t = good_frame();
    count_before = env.txm[s].first_cycles.size();
    env.drv[s].push(t);
    n = 0;
    while (env.txm[s].first_cycles.size() == count_before && n < 200) begin
      env.cycles(1);
      n++;
    end
    if (n >= 200) begin
      env.model.fail(s, "latency flit not taken");
      return;
    end
    first = env.txm[s].first_cycles[count_before];
    n = 0;
    while (env.phy.last_data_start[s] < first && n < 200) begin
      env.cycles(1);
      n++;
    end
    start = env.phy.last_data_start[s];
    if (env.phy.last_ctrl_start[s] >= first - 4 && env.phy.last_ctrl_start[s] < start)
      env.cov.hit(CP_CTRL_IN_ARRIVAL);
    n = 0;
    while (env.rxm[r].first_cycle < start && n < 300) begin
      env.cycles(1);
      n++;
    end
    last_rx = env.phy.rx_data_last[r];
    if (start - first > tx_max) tx_max = int'(start - first);
    if (env.rxm[r].first_cycle - last_rx > rx_max) rx_max = int'(env.rxm[r].first_cycle - last_rx);
    samples++;
  endtask

  virtual task body();
    env.progress("unloaded flits, random spacing");
    for (int k = 0; k < 16; k++) one_flit(k % 2, 20 + $urandom_range(60));
    $display("unloaded: transmit at most %0d cycles, receive at most %0d cycles", tx_max, rx_max);

    // Control flits due during the flit's arrival: refresh first, then the
    // ack bound, at every phase across the control flit's boundary
    env.progress("refresh expiring while the flit arrives");
    for (int s = 0; s < 2; s++) env.apb[s].write(PAL_FL_REG_REFRESH, 40);
    for (int j = 0; j < 16; j++) begin
      int s;
      longint c;
      s = j % 2;
      c = env.phy.last_ctrl_start[s];
      while (env.phy.last_ctrl_start[s] == c) env.cycles(1);
      one_flit(s, 30 + j / 2);
    end
    env.progress("ack bound expiring while the flit arrives");
    for (int s = 0; s < 2; s++) begin
      env.apb[s].write(PAL_FL_REG_REFRESH, PAL_FL_RST_REFRESH);
      env.apb[s].write(PAL_FL_REG_ACK_BOUND, 6);
    end
    for (int j = 0; j < 16; j++) begin
      int s;
      s = j % 2;
      // A flit from the far side changes this side's ack
      env.drv[1-s].push(good_frame());
      one_flit(s, 48 + 5 + 4 + j);
    end
    for (int s = 0; s < 2; s++) env.apb[s].write(PAL_FL_REG_ACK_BOUND, PAL_FL_RST_ACK_BOUND);
    $display("%0d flits measured", samples);
    figure("transmit latency, first upper beat to first PHY beat", tx_max, 10, 1, " cycles");
    figure("receive latency, last PHY beat to first delivered beat", rx_max, 12, 1, " cycles");
    env.drain();
  endtask
endclass

// Retrains under load over a sweep of training lengths, requested by A, by
// B and by both, and by link loss
class fl_test_retrain extends fl_test;
  localparam int GOBACK_MAX = 8;
  int lengths[$];
  int runs;
  int worst;
  string worst_run;

  function new(fl_env env, string name);
    super.new(env, name);
    lengths = '{1, 2, 3, 4, 5, 8, 9, 16, 100, 2000};
  endfunction

  function string cause_name(int cause);
    case (cause)
      0: return "requested by A";
      1: return "requested by B";
      2: return "requested by A and B";
      default: return "link lost";
    endcase
  endfunction

  // Judge the first flit of the go-back at side s
  function string judge_goback(int s, string label, longint up, output int latency);
    fl_phy phy;
    fl_side m;
    longint seq_abs;
    longint low;
    longint high;
    string note;
    phy = env.phy;
    m = env.model.side[s];
    latency = int'(phy.first_replay_after_up[s] - up);
    if (phy.first_replay_after_up[s] < 0) begin
      env.model.fail(s, $sformatf("%s: no go-back flit within 40 cycles of link-up", label));
      latency = 40;
      return $sformatf("%s no go-back flit", env.model.names[s]);
    end
    note = $sformatf("%s go-back at %0d cycles", env.model.names[s], latency);
    if (latency > GOBACK_MAX)
      env.model.fail(s, $sformatf("%s: first go-back flit %0d cycles after link-up", label,
                                  latency));
    if (!phy.first_after_up_replay[s]) begin
      note = $sformatf("%s after new flit %0d at %0d", note, phy.first_seq_after_up[s],
                       phy.first_data_after_up[s] - up);
      env.model.fail(s, $sformatf("%s: new flit %0d left %0d cycles after link-up, ahead of the go-back",
                                  label, phy.first_seq_after_up[s],
                                  phy.first_data_after_up[s] - up));
      return note;
    end

    // The model keeps no history of an ack that passed next to the retrain
    // request, because the block may or may not have used it, so the go-back
    // may start anywhere from the last sure oldest up to the model's oldest.
    // No flit from after link-up has reached the block yet.
    seq_abs = fl_side::near(m.next_abs, phy.first_seq_after_up[s]);
    low = m.oldest_at(up - fl_model::RPL_MARGIN);
    high = m.oldest_abs;
    note = $sformatf("%s from flit %0d (oldest %0d to %0d)", note, seq_abs % 1024, low % 1024,
                     high % 1024);
    if (seq_abs < low || seq_abs > high)
      env.model.fail(s, $sformatf("%s: go-back starts at flit %0d, oldest was %0d to %0d", label,
                                  seq_abs % 1024, low % 1024, high % 1024));
    return note;
  endfunction

  task one_retrain(int cause, int length);
    string label;
    string note[2];
    int latency[2];
    longint up_before;
    longint up;
    runs++;
    label = $sformatf("retrain %0d, %s, training %0d", runs, cause_name(cause), length);
    env.phy.train_len = length;
    up_before = env.phy.linkup_cycle;
    case (cause)
      0: env.apb[0].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_RETRAIN_BIT);
      1: env.apb[1].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_RETRAIN_BIT);
      2:
      fork
        env.apb[0].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_RETRAIN_BIT);
        env.apb[1].write(PAL_FL_REG_CTRL, 1 << PAL_FL_CTRL_RETRAIN_BIT);
      join
      default: env.phy.link_drop(length);
    endcase
    for (int n = 0; env.phy.linkup_cycle == up_before && n < 10000; n++) env.cycles(1);
    up = env.phy.linkup_cycle;
    if (up == up_before) begin
      env.model.fail(0, $sformatf("%s: the link did not come back", label));
      return;
    end

    // Judge both sides once the model has seen the first flits
    env.cycles(40);
    for (int s = 0; s < 2; s++) begin
      note[s] = judge_goback(s, label, up, latency[s]);
      if (latency[s] > worst) begin
        worst = latency[s];
        worst_run = label;
      end
    end
    $display("%s: link-up at %0d, %s, %s", label, up, note[0], note[1]);
    env.cycles(600);
  endtask

  virtual task body();
    worst = 0;
    run_for(1500);
    for (int cause = 0; cause < 4; cause++) foreach (lengths[i]) one_retrain(cause, lengths[i]);
    $display("worst first go-back flit after link-up: %0d cycles, %s", worst, worst_run);
    figure("first go-back flit after link-up", worst, GOBACK_MAX, 1, " cycles");
    env.drain();
  endtask
endclass

// Reset values, read-back, clamps, refusals and the interrupt
class fl_test_regs extends fl_test;
  function new(fl_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    env.cfg.set_defaults();
    env.cfg.load_pct = '{30, 30};
  endfunction

  task expect_reg(int s, bit [11:0] addr, bit [31:0] want, string what);
    bit [31:0] v;
    env.apb[s].read(addr, v);
    if (v != want)
      env.model.fail(s, $sformatf("%s: register %03h reads %08h, expected %08h", what, addr, v, want
                     ));
  endtask

  task expect_refused(int s, bit [11:0] addr, bit write);
    bit [31:0] v;
    bit err;
    env.apb[s].transfer(write, addr, 32'hFFFF_FFFF, v, err);
    if (!err || (!write && v != 0))
      env.model.fail(s, $sformatf("access to %03h: PSLVERR %b, data %08h", addr, err, v));
  endtask

  task write_back(int s, bit [11:0] addr, bit [31:0] value, bit [31:0] want);
    env.apb[s].write(addr, value);
    expect_reg(s, addr, want, $sformatf("after writing %08h", value));
  endtask

  task reset_values(int s);
    expect_reg(s, PAL_FL_REG_CTRL, 0, "reset");
    expect_reg(s, PAL_FL_REG_STATUS, 32'h10, "reset, link up, DOWN");
    expect_reg(s, PAL_FL_REG_IRQ_STATUS, 0, "reset");
    expect_reg(s, PAL_FL_REG_IRQ_ENABLE, 0, "reset");
    expect_reg(s, PAL_FL_REG_WINDOW, PAL_FL_RST_WINDOW, "reset");
    expect_reg(s, PAL_FL_REG_REPLAY_TIMER, PAL_FL_RST_REPLAY_TIMER, "reset");
    expect_reg(s, PAL_FL_REG_NAK_RETRY, PAL_FL_RST_NAK_RETRY, "reset");
    expect_reg(s, PAL_FL_REG_ACK_BOUND, PAL_FL_RST_ACK_BOUND, "reset");
    expect_reg(s, PAL_FL_REG_REFRESH, PAL_FL_RST_REFRESH, "reset");
    expect_reg(s, PAL_FL_REG_RETRAIN_THRESH, PAL_FL_RST_RETRAIN_THRESH, "reset");
    expect_reg(s, PAL_FL_REG_RETRAIN_LIMIT, PAL_FL_RST_RETRAIN_LIMIT, "reset");
    expect_reg(s, PAL_FL_REG_RETRAIN_TIMEOUT, PAL_FL_RST_RETRAIN_TIMEOUT, "reset");
    expect_reg(s, PAL_FL_REG_TAGS, 0, "reset");
    expect_reg(s, PAL_FL_REG_TX_SEQ, 0, "reset");
    expect_reg(s, PAL_FL_REG_RX_SEQ, 0, "reset");
    for (int i = 0; i < PAL_FL_COUNTERS; i++)
      expect_reg(s, PAL_FL_REG_COUNTERS + 12'(4 * i), 0, "reset");
  endtask

  task read_back(int s);
    write_back(s, PAL_FL_REG_WINDOW, 77, 77);
    write_back(s, PAL_FL_REG_WINDOW, 0, 1);
    write_back(s, PAL_FL_REG_WINDOW, 129, 128);
    write_back(s, PAL_FL_REG_WINDOW, 32'h100, 128);
    write_back(s, PAL_FL_REG_WINDOW, 32'h8000_0001, 128);
    write_back(s, PAL_FL_REG_WINDOW, 128, 128);
    write_back(s, PAL_FL_REG_REPLAY_TIMER, 32'hABCD_1234, 32'h1234);
    write_back(s, PAL_FL_REG_REPLAY_TIMER, PAL_FL_RST_REPLAY_TIMER, PAL_FL_RST_REPLAY_TIMER);
    write_back(s, PAL_FL_REG_NAK_RETRY, 32'h5_0155, 32'h0155);
    write_back(s, PAL_FL_REG_NAK_RETRY, PAL_FL_RST_NAK_RETRY, PAL_FL_RST_NAK_RETRY);
    write_back(s, PAL_FL_REG_ACK_BOUND, 32'h1_0007, 7);
    write_back(s, PAL_FL_REG_ACK_BOUND, PAL_FL_RST_ACK_BOUND, PAL_FL_RST_ACK_BOUND);
    write_back(s, PAL_FL_REG_REFRESH, 32'hFFFF_0500, 32'h0500);
    write_back(s, PAL_FL_REG_REFRESH, PAL_FL_RST_REFRESH, PAL_FL_RST_REFRESH);
    write_back(s, PAL_FL_REG_RETRAIN_THRESH, 32'h1FF, 32'hFF);
    write_back(s, PAL_FL_REG_RETRAIN_THRESH, PAL_FL_RST_RETRAIN_THRESH, PAL_FL_RST_RETRAIN_THRESH);
    write_back(s, PAL_FL_REG_RETRAIN_LIMIT, 32'h305, 5);
    write_back(s, PAL_FL_REG_RETRAIN_LIMIT, PAL_FL_RST_RETRAIN_LIMIT, PAL_FL_RST_RETRAIN_LIMIT);
    write_back(s, PAL_FL_REG_RETRAIN_TIMEOUT, 32'hFFF1_2345, 32'h1_2345);
    write_back(s, PAL_FL_REG_RETRAIN_TIMEOUT, PAL_FL_RST_RETRAIN_TIMEOUT,
               PAL_FL_RST_RETRAIN_TIMEOUT);
    write_back(s, PAL_FL_REG_IRQ_ENABLE, 32'hFF, 7);

    // Read-only registers ignore writes without an error
    begin
      bit [31:0] tags_before;
      env.apb[s].read(PAL_FL_REG_TAGS, tags_before);
      env.apb[s].write(PAL_FL_REG_TAGS, ~tags_before);
      expect_reg(s, PAL_FL_REG_TAGS, tags_before, "read-only TAGS after a write");
    end
    expect_reg(s, PAL_FL_REG_CTRL, 0, "CTRL reads zero");

    // Unmapped and misaligned addresses
    expect_refused(s, 12'h03C, 0);
    expect_refused(s, 12'h0FC, 0);
    expect_refused(s, 12'h144, 0);
    expect_refused(s, 12'hFFC, 0);
    expect_refused(s, 12'h011, 0);
    expect_refused(s, 12'h102, 0);
    expect_refused(s, 12'h800, 1);
    expect_refused(s, 12'h013, 1);
    expect_reg(s, PAL_FL_REG_WINDOW, 128, "after refused writes");
  endtask

  virtual task bring_up();
    env.power_up();
    env.progress("reset values");
    for (int s = 0; s < 2; s++) reset_values(s);
    env.wait_both_active();
    env.progress("read-back");
  endtask

  virtual task body();
    for (int s = 0; s < 2; s++) read_back(s);

    // Counters count under traffic and a write clears them
    env.progress("counters and the interrupt");
    env.cfg.profile = '{PROFILE_CORRECTABLE, PROFILE_CORRECTABLE};
    env.cfg.err_one_in = '{5, 5};
    env.phy.random_errors = 1;
    run_for(2000);
    env.phy.random_errors = 0;
    env.drain();
    env.cycles(fl_model::LAG + 8);
    for (int s = 0; s < 2; s++) begin
      env.sb.check_counters(s);
      if (env.sb.last_counters[s][PAL_FL_CNT_CORR_FLITS] == 0)
        env.model.fail(s, "no corrected flit counted");
      env.apb[s].write(PAL_FL_REG_COUNTERS + 4 * PAL_FL_CNT_CORR_FLITS, 32'h1234);
      expect_reg(s, PAL_FL_REG_COUNTERS + 4 * PAL_FL_CNT_CORR_FLITS, 0, "counter after a write");
    end

    // A framing error raises the interrupt; write-one-to-clear drops it
    env.drv[0].push(bad_frame(FRAME_EARLY, 2));
    env.drv[0].push(good_frame());
    env.cycles(40 + fl_model::LAG);
    if (env.vif[0].irq !== 1'b1) env.model.fail(0, "irq low after a framing error");
    expect_reg(0, PAL_FL_REG_IRQ_STATUS, 3'b100, "framing error");
    env.apb[0].write(PAL_FL_REG_IRQ_STATUS, 3'b100);
    env.cycles(2);
    if (env.vif[0].irq !== 1'b0) env.model.fail(0, "irq high after its status was cleared");
    expect_reg(0, PAL_FL_REG_IRQ_STATUS, 0, "after write-one-to-clear");
    env.drain();
  endtask
endclass
