// Credit, window, XOFF and admission tests

// The only flit that carries a changed class 5 total is corrupted
class pal_test_credit_only_flit_lost extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_CREDIT_ONLY_LOST, CP_CREDIT_STARVED};
  endfunction

  virtual task body();
    pal_die_monitor mon_b;
    mon_b = env.mon[1];
    program_partition(5, 3, 3);
    bring_up();
    load(0, 0);
    for (int c = 0; c < 4; c++) load_class(0, c, 100, 4);
    load_class(0, 5, 100, 2);
    load(1, 60, 4);
    cycles(1000);
    for (int k = 0; k < 6; k++) begin
      longint mark;
      pal_chan_error order;
      order = new();
      if (!order.randomize() with {
            side == 1;
            kind == ERR_FLIP;
            pick == PICK_CREDIT;
            pick_class == 5;
            count == 1;
          })
        fail("channel error failed to randomize");
      env.chan.inject(order);
      wait_damage(1);
      env.cov.hit(CP_CREDIT_ONLY_LOST);
      if (env.model[0].credit_used(5) >= 3) env.cov.hit(CP_CREDIT_STARVED);
      mark = mon_b.egress_class_beats[5];
      cycles(400);
      progress($sformatf(
               "class 5 update corrupted, %0d class 5 beats in the next 400 cycles",
               mon_b.egress_class_beats[5] - mark
               ));
      if (mon_b.egress_class_beats[5] == mark)
        fail("class 5 starved after its credit update was lost");
    end
    drain();
  endtask
endclass

// A flit near the sequence wrap corrupted, and B's NAK dropped
class pal_test_nak_lost_wrap extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_NAK_LOST, CP_TIMER_REPLAY, CP_SEQ_WRAP};
  endfunction

  virtual task body();
    int value;
    pal_chan_error order;
    if (!env.regs[0].randomize() with {replay_timer == 300;})
      fail("registers of A failed to randomize");
    env.apply_regs(0);
    bring_up();
    load(0, 100, 6);
    load(1, 5, 2);
    while (!(env.model[0].tx_next >= 10'd1000 && env.model[0].tx_next < 10'd1010)) cycles(1);
    progress($sformatf("A at sequence %0d, corrupting a flit near the wrap", env.model[0].tx_next));
    void'(inject(1, ERR_DROP, PICK_NAK, 1));
    order = new();
    if (!order.randomize() with {
          side == 0;
          kind == ERR_FLIP;
          pick == PICK_SEQ_RANGE;
          seq_low == 1018;
          seq_high == 1023;
          count == 1;
        })
      fail("channel error failed to randomize");
    env.chan.inject(order);
    wait_damage(1);
    env.cov.hit(CP_NAK_LOST);
    progress("B's NAK dropped; waiting for A's replay timer");
    cycles(2000);
    env.apb[0].read_counter(PAL_CNT_TIMER_REPLAY, value);
    if (value == 0) fail("A's replay timer never fired after the NAK was lost");
    else env.cov.hit(CP_TIMER_REPLAY);
    if (env.model[0].rewinds_at_wrap > 0) env.cov.hit(CP_REWIND_AT_WRAP);
    drain();
  endtask
endclass

// Best-effort flood with class 0 at its reserved minimum, then MIN raised
class pal_test_be_flood_min extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_BE_FLOOD_AT_MIN, CP_MIN_RAISED};
  endfunction

  virtual task body();
    longint mark;
    int value;
    pal_die_monitor mon_b;
    mon_b = env.mon[1];
    bring_up();
    load(0, 0);
    load_class(0, 6, 100, 16);
    load_class(0, 7, 100, 16);
    load_class(0, 0, 60, 4);
    load(1, 20, 4);
    xoff(1, 8'hC1);
    progress(
        "best-effort flood with classes 0, 6 and 7 held at B, so class 0 fills its reserved minimum");
    cycles(3000);
    env.cov.hit(CP_BE_FLOOD_AT_MIN);
    xoff_class(1, 0, 0);
    mark = mon_b.egress_class_beats[0];
    cycles(2000);
    progress($sformatf(
             "class 0 delivered %0d beats during the flood", mon_b.egress_class_beats[0] - mark));
    if (mon_b.egress_class_beats[0] == mark) fail("class 0 starved by the best-effort flood");
    if (!env.regs[0].randomize() with {minimum[0] == 1024;})
      fail("registers of A failed to randomize");
    env.apply_regs(0);
    env.cov.hit(CP_MIN_RAISED);
    progress("class 0 MIN raised to 1024 during the flood");
    mark = mon_b.egress_class_beats[0];
    cycles(3000);
    progress($sformatf(
             "class 0 delivered %0d beats after the raise", mon_b.egress_class_beats[0] - mark));
    if (mon_b.egress_class_beats[0] == mark) fail("class 0 starved after its MIN was raised");
    xoff(1, 0);
    cycles(1000);
    env.apb[0].read_counter(PAL_CNT_BE_DROP, value);
    progress($sformatf("A dropped %0d best-effort packets", value));
    if (value > 0) env.cov.hit(CP_BE_DROP);
    drain();
  endtask
endclass

// Credit totals beyond the allocation while class 0 is out of credit
class pal_test_credit_beyond_alloc extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_HDR_CREDIT, CP_CREDIT_STARVED};
  endfunction

  virtual task body();
    int value;
    pal_chan_error order;
    bring_up();
    load(0, 0);
    for (int c = 0; c < 4; c++) load_class(0, c, 60, 4);
    load(1, 30, 4);
    xoff_class(1, 0, 1);
    while (env.model[0].credit_used(0) < env.model[0].credit_limit[0]) cycles(1);
    progress("class 0 far-end credit spent, sending credit totals beyond the allocation");
    env.cov.hit(CP_CREDIT_STARVED);
    order = new();
    if (!order.randomize() with {
          side == 1;
          kind == ERR_CREDIT;
          credit_class == 0;
          count == 5;
        })
      fail("channel error failed to randomize");
    env.chan.inject(order);
    wait_damage(1);
    cycles(500);
    env.apb[0].read_counter(PAL_CNT_HDR_ERR, value);
    progress($sformatf("A HDR_ERR %0d, model %0d", value, env.model[0].hdr_err));
    if (value != env.model[0].hdr_err)
      fail($sformatf("A HDR_ERR %0d, model %0d", value, env.model[0].hdr_err));
    xoff_class(1, 0, 0);
    drain();
  endtask
endclass

// Acks held back until the window fills, then WINDOW clamps
class pal_test_window_full extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_WINDOW_FULL, CP_WINDOW_CLAMP};
  endfunction

  virtual task body();
    bring_up();
    load(0, 100, 6);
    load(1, 0);
    cycles(500);
    void'(inject(1, ERR_DROP, PICK_NORMAL, -1));
    progress("holding B's acks back");
    cycles(1000);
    progress($sformatf("A reached %0d unacked flits", env.model[0].max_unacked));
    if (env.model[0].max_unacked >= PAL_WINDOW_MAX) env.cov.hit(CP_WINDOW_FULL);
    else fail($sformatf("window never filled: %0d unacked at most", env.model[0].max_unacked));
    clear_damage(1);
    cycles(1500);
    set_window(0, 200, PAL_WINDOW_MAX);
    set_window(0, 97, PAL_WINDOW_MAX);
    set_window(0, 0, 1);
    set_window(0, 20, 20);
    cycles(300);
    env.model_window(0, 20);
    env.restart_unacked_peak(0);
    void'(inject(1, ERR_DROP, PICK_NORMAL, -1));
    cycles(600);
    clear_damage(1);
    progress($sformatf("with WINDOW 20, A reached %0d unacked flits", env.model[0].max_unacked));
    cycles(1500);
    set_window(0, 96, 96);
    env.model_window(0, PAL_WINDOW_MAX);
    drain();
  endtask
endclass

// Class 0 out of credit with a partly sent cell, held by XOFF at B
class pal_test_xoff_mid_cell extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_XOFF_MID_CELL};
  endfunction

  virtual task body();
    longint mark;
    pal_die_monitor mon_b;
    mon_b = env.mon[1];
    program_partition(0, 4, 4);
    bring_up();
    load(0, 80, 5);
    load(1, 30, 4);
    cycles(1000);

    // Hold class 0 at B until A is caught with a partly sent class 0 cell
    // and no credit left. The timing depends on the random stimulus, so
    // the episode is repeated a bounded number of times.
    for (int attempt = 0; attempt < 8 && !env.cov.reached(CP_XOFF_MID_CELL); attempt++) begin
      xoff_class(1, 0, 1);
      progress($sformatf("class 0 held by XOFF at B, attempt %0d", attempt));
      fork
        begin
          longint start;
          start = now();
          while (now() - start < 3000) begin
            if (env.model[0].tx_part_cls == 0 && env.model[0].credit_used(0) >= 4) begin
              env.cov.hit(CP_XOFF_MID_CELL);
              break;
            end
            cycles(1);
          end
        end
      join_none
      mark = mon_b.egress_beats - mon_b.egress_class_beats[0];
      cycles(3000);
      progress($sformatf(
               "other classes delivered %0d beats while class 0 was held",
               mon_b.egress_beats - mon_b.egress_class_beats[0] - mark
               ));
      if (mon_b.egress_beats - mon_b.egress_class_beats[0] - mark < 1000)
        fail("other classes stalled while class 0 was held mid-cell");
      xoff_class(1, 0, 0);
      cycles(200 + $urandom_range(400));
    end
    drain();
  endtask
endclass

// Lossless beats without credit, with the link down so that the store fills
class pal_test_credit_err extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_CREDIT_ERR, CP_CREDIT_ERR_HELD};
  endfunction

  // Send class 0 with or without credit
  function void send_uncredited(bit value);
    pal_traffic_cfg traffic;
    traffic = env.drv[0].traffic;
    traffic.free_only(0);
    traffic.free_credit = 1;
    if (!traffic.randomize() with {uncredited[0] == value;}) fail("traffic failed to randomize");
    traffic.free_credit = 0;
  endfunction

  virtual task body();
    int value;
    int taken;
    int want;
    bit [31:0] data;
    longint last_beats;
    pal_die_monitor mon_a;
    pal_die_driver drv_a;
    mon_a = env.mon[0];
    drv_a = env.drv[0];
    if (!env.regs[0].randomize() with {credit_cap[0] == 0;})
      fail("registers of A failed to randomize");
    env.apply_regs(0);
    load(0, 0);
    load(1, 0);
    cycles(20);
    send_uncredited(1);
    load_class(0, 0, 100, 8);
    progress("class 0 sent without credit while the link is down");
    last_beats = -1;
    while (mon_a.ingress_beats != last_beats) begin
      last_beats = mon_a.ingress_beats;
      cycles(200);
    end
    taken = mon_a.uncredited_taken[0];
    progress($sformatf(
             "store full after %0d beats, %0d of them without credit; the next beat is held",
             mon_a.ingress_beats,
             taken
             ));
    // A beat without credit takes only an uncommitted cell: the other
    // classes keep the larger of their outstanding credits and their MIN,
    // and class 0's own outstanding credits count against it too. Up to two
    // beats may wait in the ingress buffer beyond the stored cells.
    want = PAL_TX_CELLS - int'(drv_a.credit[0]);
    for (int c = 1; c < PAL_CLASSES; c++)
      want -= (drv_a.credit[c] > int'(PAL_RST_MIN)) ? drv_a.credit[c] : int'(PAL_RST_MIN);
    if (mon_a.ingress_beats < want || mon_a.ingress_beats > want + 2)
      fail($sformatf(
           "A took %0d cells before holding the ingress, expected %0d to %0d",
           mon_a.ingress_beats,
           want,
           want + 2
           ));
    if (mon_a.uncredited_wait < 100) fail("A's ingress is not holding the uncredited beat");
    env.apb[0].read_counter(PAL_CNT_CREDIT_ERR, value);
    if (value > taken || value < taken - 2)
      fail($sformatf("A CREDIT_ERR %0d, expected %0d to %0d", value, taken - 2, taken));
    env.apb[0].read(PAL_REG_IRQ_STATUS, data);
    if (!data[PAL_IRQ_CREDIT_ERR_BIT]) fail("A IRQ_STATUS.CREDIT_ERR clear after uncredited beats");

    // The link drains the store and the held beat goes in
    bring_up();
    cycles(3000);
    send_uncredited(0);
    if (!env.regs[0].randomize()) fail("registers of A failed to randomize");
    env.apply_regs(0);
    load(0, 30, 4);
    load(1, 30, 4);
    cycles(2000);
    drain();
    env.apb[0].read_counter(PAL_CNT_CREDIT_ERR, value);
    progress($sformatf("A CREDIT_ERR %0d, expected %0d", value, mon_a.uncredited_taken[0]));
    if (value != mon_a.uncredited_taken[0])
      fail($sformatf("A CREDIT_ERR %0d, expected %0d", value, mon_a.uncredited_taken[0]));
    env.apb[1].read_counter(PAL_CNT_CREDIT_ERR, value);
    if (value != 0) fail($sformatf("B CREDIT_ERR %0d, expected 0", value));
    check_counters(0);
    check_counters(1);
  endtask
endclass

// A one-cell class 1 packet offered from the first edge after reset,
// before the bridge has issued any class 1 credit
class pal_test_credit_first_edge extends pal_test_base;
  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_CREDIT_ERR, CP_RESET_FIRST_CYCLE};
  endfunction

  virtual task body();
    int value;
    int taken;
    bit [31:0] data;
    pal_die_monitor mon_a;
    mon_a = env.mon[0];
    load(0, 0);
    load(1, 0);
    load_class(0, 1, 0, 1);
    env.drv[0].first_class = 1;
    reset_side(0, 20, 1);
    cycles(600);
    env.drv[0].first_class = PAL_LOSSLESS;
    taken = mon_a.uncredited_taken[1];
    progress($sformatf(
             "class 1 beat taken %0d cycles after the reset ended, %0d taken without credit",
             mon_a.ingress_cycle - env.rst[0].release_cycle,
             taken
             ));
    if (mon_a.ingress_beats != 1) fail($sformatf("A took %0d beats, expected 1", mon_a.ingress_beats));
    if (taken != 1) fail("the class 1 beat was not taken ahead of the first class 1 credit");

    // CREDIT_ERR and its interrupt bit, against the credits the die had
    env.apb[0].read_counter(PAL_CNT_CREDIT_ERR, value);
    env.apb[0].read(PAL_REG_IRQ_STATUS, data);
    progress($sformatf("A CREDIT_ERR %0d, IRQ_STATUS %02h, expected %0d", value, data, taken));
    if (value != taken) fail($sformatf("A CREDIT_ERR %0d, expected %0d", value, taken));
    if (data[PAL_IRQ_CREDIT_ERR_BIT] != (taken > 0))
      fail($sformatf("A IRQ_STATUS.CREDIT_ERR %0d, expected %0d", data[PAL_IRQ_CREDIT_ERR_BIT],
                     taken > 0));

    // Every lossless class holds exactly CREDIT_CAP credits at the die
    for (int c = 0; c < PAL_LOSSLESS; c++) begin
      if (c == 1)
        progress($sformatf(
                 "class 1: %0d credits outstanding at the die, cap %0d",
                 mon_a.outstanding[c],
                 PAL_RST_CREDIT_CAP
                 ));
      if (mon_a.outstanding[c] != PAL_RST_CREDIT_CAP)
        fail($sformatf(
             "class %0d: %0d credits outstanding at the die, expected CREDIT_CAP %0d",
             c,
             mon_a.outstanding[c],
             PAL_RST_CREDIT_CAP
             ));
    end
    bring_up();
    drain();
  endtask
endclass

// Four released totals of B change within six cycles on a link idle but
// for control flits, for three values of COAL_BOUND
class pal_test_coal_due extends pal_test_base;
  localparam int CLASSES = 4;

  function new(string name, pal_env env);
    super.new(name, env);
  endfunction

  // Cycle of B's first flit that carries a class total of at least a value,
  // from a cycle on; -1 when none did
  function longint carried(int cls, int total, longint from);
    pal_phy_channel chan;
    chan = env.chan;
    for (int i = 0; i < chan.total_cycle[1].size(); i++)
    if (chan.total_cycle[1][i] >= from && chan.total_class[1][i] == cls &&
        PAL_TOTAL_W'(chan.total_value[1][i] - total) < 2048)
      return chan.total_cycle[1][i];
    return -1;
  endfunction

  task one_round(int bound);
    longint freed[CLASSES];
    int total[CLASSES];
    longint start;
    longint released;
    longint sent;
    int worst;
    if (!env.regs[1].randomize() with {coal_bound == bound;})
      fail("registers of B failed to randomize");
    env.apply_regs(1);

    // Hold one cell of each class at B's egress
    xoff(1, 8'h0F);
    for (int c = 0; c < CLASSES; c++) begin
      env.drv[0].allow_packets(c, 1);
      load_class(0, c, 100, 1);
    end
    start = now();
    while (now() - start < 2000 && !(env.model[1].acc_cell[0].size() > 0 &&
           env.model[1].acc_cell[1].size() > 0 && env.model[1].acc_cell[2].size() > 0 &&
           env.model[1].acc_cell[3].size() > 0))
      cycles(1);
    for (int c = 0; c < CLASSES; c++) load_class(0, c, 0, 1);
    cycles(400);

    // Release the four classes within six cycles and note each egress beat
    env.chan.total_cycle[1].delete();
    env.chan.total_class[1].delete();
    env.chan.total_value[1].delete();
    env.chan.log_totals[1] = 1;
    released = now();
    for (int c = 0; c < CLASSES; c++) begin
      freed[c] = -1;
      total[c] = env.model[1].delivered[c] + 1;
    end
    fork
      for (int c = 0; c < CLASSES; c++) begin
        xoff_class(1, c, 0);
        cycles(2);
      end
      begin
        start = now();
        while (now() - start < 200) begin
          for (int c = 0; c < CLASSES; c++)
          if (freed[c] < 0 && env.model[1].delivered[c] == total[c]) freed[c] = now();
          cycles(1);
        end
      end
    join
    cycles(4 * (bound + COAL_LATENCY_MAX));
    env.chan.log_totals[1] = 0;

    // Each new total in a flit of B within COAL_BOUND plus 12 cycles
    worst = 0;
    for (int c = 0; c < CLASSES; c++) begin
      if (freed[c] < 0) begin
        fail($sformatf("COAL_BOUND %0d: class %0d cell never left B", bound, c));
        continue;
      end
      sent = carried(c, total[c], released);
      progress($sformatf(
               "COAL_BOUND %0d: class %0d total %0d, cell left at %0d, total sent at %0d",
               bound,
               c,
               total[c],
               freed[c],
               sent
               ));
      if (sent >= 0 && sent - freed[c] > worst) worst = int'(sent - freed[c]);
      if (sent < 0 || sent - freed[c] > bound + COAL_LATENCY_MAX)
        fail($sformatf(
             "COAL_BOUND %0d: class %0d total %0d sent %0d cycles after its cell left (limit %0d)",
             bound,
             c,
             total[c],
             sent < 0 ? -1 : sent - freed[c],
             bound + COAL_LATENCY_MAX
             ));
    end
    progress($sformatf("COAL_BOUND %0d: last new total sent %0d cycles after its cell left (limit %0d)", bound, worst, bound + COAL_LATENCY_MAX));
  endtask

  virtual task body();
    int bounds[3] = '{39, 48, 64};
    load(0, 0);
    load(1, 0);
    cycles(200);
    foreach (bounds[i]) begin
      one_round(bounds[i]);
      cycles(300);
    end
    if (!env.regs[1].randomize()) fail("registers of B failed to randomize");
    env.apply_regs(1);
    drain();
  endtask
endclass
