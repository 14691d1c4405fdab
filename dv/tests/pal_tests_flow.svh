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
      if (sent < 0)
        fail($sformatf("COAL_BOUND %0d: class %0d total %0d never sent", bound, c, total[c]));
      else if (sent - freed[c] > bound + COAL_LATENCY_MAX)
        fail($sformatf(
             "COAL_BOUND %0d: class %0d total %0d sent %0d cycles after its cell left (limit %0d)",
             bound,
             c,
             total[c],
             sent - freed[c],
             bound + COAL_LATENCY_MAX
             ), "coalescing bound");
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

// Falls of phy_link_up for one to three cycles at each phase of the flits
// on the wire, under full load both ways and on a link idle but for
// control flits
class pal_test_fall_fields extends pal_test_base;
  localparam int BOUND = 32;
  localparam int CLASSES = 4;
  localparam int REFRESH_OFF = 65535;
  localparam int REFRESH_SETTLE = 40;

  // Round robin of entry 0 at each transmit port: the class the next
  // normal flit must name (-1 until a whole normal flit was seen), the
  // class expected of the flit on the wire, and its beats so far
  int rotation[SIDES];
  int wire_entry[SIDES];
  bit wire_normal[SIDES];
  int wire_beats[SIDES];
  longint normal_start[SIDES];
  int normal_starts[SIDES];

  // Whether the edge of the last fall held a first beat of each side, or
  // came after one and before the flit's last beat
  bit link_seen[SIDES];
  bit on_start[SIDES];
  bit cut_at_fall[SIDES];
  int landings;

  // Entry 0 of the first whole normal flit of each side after a link-up
  bit first_due[SIDES];
  int first_seen[SIDES];
  int first_want[SIDES];

  string label;
  int rotation_misses;
  int bound_misses;
  int idle_checked;

  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_LINK_LOSS};
    rotation = '{-1, -1};
    wire_entry = '{-1, -1};
    label = "bring-up";
  endfunction

  // Follow the flits at one transmit port, as sampled at this edge
  function void watch_port(int s);
    virtual pal_phy_if vif;
    bit [31:0] header;
    bit [PAL_CRED_ENTRY_W-1:0] entry;
    int cls;
    vif = env.chan.vif[s];
    if (vif.rst_n !== 1'b1) begin
      rotation[s] = -1;
      wire_beats[s] = 0;
      return;
    end

    // The PHY takes no beat at an edge that samples the link down
    if (vif.link_up !== 1'b1 && link_seen[s]) cut_at_fall[s] = wire_beats[s] != 0;
    link_seen[s] = vif.link_up === 1'b1;
    if (vif.link_up !== 1'b1 && vif.tx_valid === 1'b1 && vif.tx_start === 1'b1) begin
      on_start[s] = 1;
      landings++;
    end
    if (vif.link_up !== 1'b1 || vif.tx_valid !== 1'b1) begin
      wire_beats[s] = 0;
      return;
    end

    // First beat sent: a normal flit takes one step of the round robin
    if (vif.tx_start) begin
      header = vif.tx_data[31:0];
      wire_normal[s] = header[PAL_HDR_SLOTS_LSB+:4] != 0 ||
          header[PAL_HDR_CLASS_LSB+:3] == PAL_CTRL_NORMAL;
      wire_beats[s] = 1;
      if (wire_normal[s]) begin
        wire_entry[s] = rotation[s];
        if (rotation[s] >= 0) rotation[s] = (rotation[s] + 1) % PAL_CLASSES;
        normal_start[s] = now();
        normal_starts[s]++;
      end
      return;
    end
    if (wire_beats[s] == 0) return;
    wire_beats[s]++;
    if (wire_beats[s] < PAL_FLIT_BEATS) return;

    // Last beat: entry 0 against the round robin
    wire_beats[s] = 0;
    if (!wire_normal[s]) return;
    entry = vif.tx_data[8*(PAL_CRED_BYTE-(PAL_FLIT_BEATS-1)*PAL_BEAT_BYTES)+:PAL_CRED_ENTRY_W];
    cls = entry[PAL_CRED_CLASS_LSB+:PAL_CLASS_W];
    if (first_due[s]) begin
      first_due[s] = 0;
      first_seen[s] = cls;
      first_want[s] = wire_entry[s];
    end
    if (wire_entry[s] >= 0 && cls != wire_entry[s]) begin
      rotation_misses++;
      fail($sformatf(
           "%s: %s flit started at %0d names class %0d in entry 0, the round robin of the flits whose first beat was sent is at class %0d",
           label, env.side_name[s], normal_start[s], cls, wire_entry[s]), "entry 0 rotation");
    end
    rotation[s] = (cls + 1) % PAL_CLASSES;
  endfunction

  task watch_rotation();
    forever begin
      @(posedge env.clk_vif.clk);
      for (int s = 0; s < SIDES; s++) watch_port(s);
    end
  endtask

  // Registers of both bridges for this test
  task set_registers(int interval);
    for (int s = 0; s < SIDES; s++) begin
      if (!env.regs[s].randomize() with {
            retrain_limit == 255;
            coal_bound == BOUND;
            refresh == interval;
          })
        fail("registers failed to randomize");
      env.apply_regs(s);
    end
  endtask

  // Wait for an edge that samples a first beat at a side's transmit port
  task wait_start(int s, output longint start);
    virtual pal_phy_if vif;
    vif = env.chan.vif[s];
    do cycles(1); while (!(vif.link_up && vif.tx_valid && vif.tx_start));
    start = now();
  endtask

  // Drop the link at both ends so that edge fall is the first to sample it
  // low; returns at that edge
  task drop_link(longint fall);
    while (now() < fall - 1) cycles(1);
    on_start = '{0, 0};
    env.chan.phy_hold = 1;
    env.chan.set_link(0);
    env.cov.hit(CP_LINK_LOSS);
    cycles(1);
    if (now() != fall) fail($sformatf("%s: the link fell at edge %0d, wanted %0d", label, now(), fall));
  endtask

  // Raise the link so that edge up, length cycles after the fall, is the
  // first to sample it high
  task raise_link(int length, output longint up);
    cycles(length - 1);
    env.chan.set_link(1);
    up = now() + 1;
    env.chan.linkup_cycle = up;
    env.chan.phy_hold = 0;
    first_due = '{1, 1};
  endtask

  // Entry 0 of the first normal flit of each side after link-up
  function void report_first(longint up);
    string text[SIDES];
    for (int s = 0; s < SIDES; s++)
      if (first_due[s]) text[s] = $sformatf("%s sent no normal flit", env.side_name[s]);
      else
        text[s] = $sformatf("%s's first normal flit names class %0d (round robin at %0d)",
                            env.side_name[s], first_seen[s], first_want[s]);
    for (int s = 0; s < SIDES; s++)
      if (on_start[s]) text[s] = {text[s], " after a first beat at the fall"};
    progress($sformatf("%s: link up at %0d, %s, %s", label, up, text[0], text[1]));
  endfunction

  // Falls under full load both ways, at each phase of the flits of A and
  // of B; phase 0 is the edge at which the next flit's first beat would be
  // sampled
  task loaded_falls();
    load(0, 100, 6);
    load(1, 100, 6);
    cycles(2000);
    for (int who = 0; who < SIDES; who++)
      for (int phase = 0; phase < PAL_FLIT_BEATS; phase++)
        for (int length = 1; length <= 3; length++) begin
          longint start;
          longint up;
          wait_start(who, start);
          label = $sformatf("full load, fall %0d cycles after a first beat of %s, %0d low",
                            PAL_FLIT_BEATS + phase, env.side_name[who], length);
          drop_link(start + PAL_FLIT_BEATS + phase);
          raise_link(length, up);
          cycles(300);
          report_first(up);
        end
    load(0, 0);
    load(1, 0);
    settle();
  endtask

  // Hold one cell of each of classes 0 to 3 at B's egress, with the link
  // otherwise idle and every total on the wire
  task hold_cells();
    longint start;
    bit held;
    set_registers(REFRESH_SETTLE);
    xoff(1, 8'h0F);
    for (int c = 0; c < CLASSES; c++) begin
      env.drv[0].allow_packets(c, 1);
      load_class(0, c, 100, 1);
    end
    start = now();
    do begin
      cycles(1);
      held = 1;
      for (int c = 0; c < CLASSES; c++) if (env.model[1].acc_cell[c].size() == 0) held = 0;
    end while (!held && now() - start < 2000);
    if (!held) fail("the four cells did not reach B's receive buffer within 2000 cycles");
    for (int c = 0; c < CLASSES; c++) load_class(0, c, 0, 1);
    cycles(400);

    // Stop the refresh flits once each total has had its turn in entry 0
    set_registers(REFRESH_OFF);
    cycles(60);
    for (int s = 0; s < SIDES; s++)
      for (int c = 0; c < PAL_CLASSES; c++)
        if (env.chan.last_total_known[s][c] &&
            env.chan.last_total[s][c] != PAL_TOTAL_W'(env.model[s].delivered[c]))
          fail($sformatf("%s class %0d total %0d not sent in 400 cycles of refresh flits every %0d cycles (last sent %0d)",
                         env.side_name[s], c, env.model[s].delivered[c], REFRESH_SETTLE,
                         env.chan.last_total[s][c]), "refresh");
  endtask

  // First flit of side s from edge from on that carries a class total at
  // or past want; -1 when none did
  function longint carried(int s, int cls, int want, longint from);
    pal_phy_channel chan;
    chan = env.chan;
    for (int i = 0; i < chan.total_cycle[s].size(); i++)
      if (chan.total_cycle[s][i] >= from && chan.total_class[s][i] == cls &&
          PAL_TOTAL_W'(chan.total_value[s][i] - want) < 2048)
        return chan.total_cycle[s][i];
    return -1;
  endfunction

  // Release the four classes two cycles apart. With a fall, drop the link
  // at lead + offset cycles after the release, note the totals that
  // changed and never left in a whole flit, and check that each leaves
  // within COAL_BOUND + 12 cycles of link-up.
  task idle_episode(bit with_fall, int offset, int length, inout longint lead);
    longint released;
    longint fall;
    longint up;
    int starts;
    int want[SIDES][PAL_CLASSES];
    bit pending[SIDES][PAL_CLASSES];
    pal_phy_channel chan;
    chan = env.chan;
    hold_cells();
    for (int s = 0; s < SIDES; s++) begin
      chan.total_cycle[s].delete();
      chan.total_class[s].delete();
      chan.total_value[s].delete();
      chan.log_totals[s] = 1;
    end
    label = with_fall ?
        $sformatf("idle link, fall %0d cycles after the release (offset %0d), %0d low",
                  lead + offset, offset, length) : "idle link, no fall";
    starts = normal_starts[1];
    released = now();
    fork
      for (int c = 0; c < CLASSES; c++) begin
        xoff_class(1, c, 0);
        cycles(2);
      end
      if (with_fall) begin
        // Nothing leaves at the edge of the fall, so the totals on the
        // wire are those of the edges before it
        fall = released + lead + offset;
        drop_link(fall);
        for (int s = 0; s < SIDES; s++) begin
          for (int c = 0; c < PAL_CLASSES; c++) begin
            want[s][c] = env.model[s].delivered[c];
            pending[s][c] = chan.last_total_known[s][c] ?
                PAL_TOTAL_W'(want[s][c] - chan.last_total[s][c]) inside {[1 : 2047]} :
                want[s][c] != 0;
          end
        end
        raise_link(length, up);
      end
    join

    // Without a fall, time B's first normal flit after the release
    if (!with_fall) begin
      while (normal_starts[1] == starts && now() - released < 400) cycles(1);
      if (normal_starts[1] == starts) fail("B sent no normal flit within 400 cycles of the release");
      lead = normal_start[1] - released;
      progress($sformatf("%s: B's first normal flit started %0d cycles after the release", label,
                         lead));
      cycles(300);
      return;
    end

    // Every total that changed before the fall leaves within the bound
    cycles(BOUND + COAL_LATENCY_MAX + 200);
    report_first(up);
    for (int s = 0; s < SIDES; s++) begin
      if (cut_at_fall[s]) begin
        progress($sformatf("%s: a flit of %s was cut after its first beat, so its totals are not timed",
                           label, env.side_name[s]));
        continue;
      end
      for (int c = 0; c < PAL_CLASSES; c++) begin
        longint sent;
        if (!pending[s][c]) continue;
        idle_checked++;
        sent = carried(s, c, want[s][c], up);
        if (sent >= 0)
          progress($sformatf("%s: %s class %0d total %0d, pending at the fall, left %0d cycles after link-up (limit %0d)",
                             label, env.side_name[s], c, want[s][c], sent - up,
                             BOUND + COAL_LATENCY_MAX));
        if (sent < 0 || sent - up > BOUND + COAL_LATENCY_MAX) begin
          bound_misses++;
          fail($sformatf(
               "%s: %s class %0d total %0d changed before the fall (last sent %0d) and %s",
               label, env.side_name[s], c, want[s][c],
               chan.last_total_known[s][c] ? int'(chan.last_total[s][c]) : -1,
               sent < 0 ? $sformatf("was still unsent %0d cycles after link-up", now() - up) :
                          $sformatf("left %0d cycles after link-up, limit %0d", sent - up,
                                    BOUND + COAL_LATENCY_MAX)), "coalescing bound after a fall");
        end
      end
    end
    for (int s = 0; s < SIDES; s++) chan.log_totals[s] = 0;
    cycles(200);
  endtask

  // Falls on an idle link at offsets around the first-beat edge of the
  // control flit that carries the released totals
  task idle_falls();
    longint lead;
    load(0, 0);
    load(1, 0);
    cycles(200);
    lead = 0;
    idle_episode(0, 0, 0, lead);
    for (int offset = -2; offset <= 5; offset++)
      for (int length = 1; length <= 3; length++) idle_episode(1, offset, length, lead);
    if (idle_checked == 0) fail("no total was pending at any fall on the idle link", "sweep");
    xoff(1, 0);
  endtask

  virtual task body();
    fork
      watch_rotation();
    join_none
    set_registers(PAL_RST_REFRESH);
    loaded_falls();
    idle_falls();
    progress($sformatf("%0d falls on a first beat, %0d entry 0 misses, %0d totals timed after idle falls, %0d late",
                       landings, rotation_misses, idle_checked, bound_misses));
    if (landings == 0) fail("no fall landed on the first beat of a flit", "sweep");
    for (int s = 0; s < SIDES; s++) begin
      if (!env.regs[s].randomize()) fail("registers failed to randomize");
      env.apply_regs(s);
    end
    load(0, 30, 4);
    load(1, 30, 4);
    cycles(1000);
    drain();
  endtask
endclass
