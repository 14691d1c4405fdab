// Link fall at the commit of a lone data flit

// Where the fall met the cell of a trial: before the cell entered A,
// after it entered and before a beat of its flit was sent, or after the
// flit's first beat was sent
typedef enum int {
  PLACE_OUTSIDE,
  PLACE_INSIDE,
  PLACE_ON_WIRE
} fall_place_e;

// One fall and what bridge A showed
class pal_fall_trial;
  string label;
  int offset;
  longint ingress;
  longint fall;
  fall_place_e place;
  bit numbered;
  string number_basis;
  int state;
  int retrains;
  bit failed_irq;
  int retrain_count;
  bit request;
  int final_state;
  bit final_irq;
  int lost;
  bit lost_irq;
  int delivered;

  function string describe();
    string where;
    string text;
    case (place)
      PLACE_OUTSIDE: where = "cell not yet in A";
      PLACE_INSIDE: where = "cell in A, no beat sent";
      default: where = "first beat sent";
    endcase
    text = $sformatf(
        "fall at ingress%s%0d (edges %0d and %0d, %s): STATUS.STATE %0d RETRAINS %0d, IRQ_STATUS.FAILED %0d, RETRAIN +%0d, request %0d",
        offset < 0 ? "" : "+", offset, ingress, fall, where, state, retrains, failed_irq,
        retrain_count, request);
    if (lost >= 0) text = {text, $sformatf(", LOST_CELLS +%0d after the re-init", lost)};
    text = {text, $sformatf(", cells at B %0d, %s at entry (%s)", delivered,
                            numbered ? "numbered" : "no number", number_basis)};
    return text;
  endfunction
endclass

// One single-cell packet from an idle ACTIVE pair, with phy_link_up falling
// at each edge from two before the cell's ingress beat to two after its
// flit's first PHY beat, at RETRAIN_LIMIT 255 and 0
class pal_test_retrain_at_commit extends pal_test_base;
  localparam int CELL_CLASS = 0;
  localparam int TRAINING = 40;
  localparam int TIMEOUT = 30;
  localparam int STATUS_DELAY = 10;
  localparam int LEAD = 4;
  localparam int EARLY = 2;
  localparam int LATE = 2;
  localparam int REFRESH_OFF = 65535;
  localparam int DELIVERY_WAIT = 300;

  bit request_seen;
  string pass_label;
  pal_fall_trial trials[$];
  int number_edge;
  bit edge_known;

  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_LINK_LOSS, CP_LOST_CELLS};
  endfunction

  function void trial_fail(pal_fall_trial trial, string msg);
    fail($sformatf("%s: %s: %s", pass_label, trial.label, msg), "retrain at commit");
  endfunction

  task watch_request();
    forever begin
      @(posedge env.clk_vif.clk);
      if (env.chan.vif[0].retrain_req === 1'b1) request_seen = 1;
    end
  endtask

  // Return at the falling edge before the given edge, so that the edge
  // samples what is set next
  task before_edge(longint target);
    while (now() < target) @(negedge env.clk_vif.clk);
  endtask

  task set_registers(int want_limit, int want_timeout);
    if (!env.regs[0].randomize() with {
          retrain_limit == want_limit;
          retrain_timeout == want_timeout;
          refresh == REFRESH_OFF;
        })
      fail("registers of A failed to randomize");
    env.apply_regs(0);
    if (!env.regs[1].randomize() with {refresh == REFRESH_OFF;})
      fail("registers of B failed to randomize");
    env.apply_regs(1);
  endtask

  // Wait until A has nothing unacked and the link is quiet
  task settle_idle(string label);
    bit [31:0] status;
    longint start;
    start = now();
    while ((env.model[0].unacked() != 0 || env.model[0].state != M_ACTIVE ||
            env.model[1].state != M_ACTIVE) && now() - start < 3000)
      cycles(10);
    cycles(200);
    while (env.drv[0].credit[CELL_CLASS] == 0 && now() - start < 4000) cycles(1);
    env.apb[0].read(PAL_REG_STATUS, status);
    if (status[PAL_STATUS_STATE_LSB+:PAL_LK_W] != PAL_LK_ACTIVE ||
        status[PAL_STATUS_RETRAINS_LSB+:8] != 0 || status[PAL_STATUS_FLUSH_BIT] ||
        env.model[0].unacked() != 0 || env.drv[0].credit[CELL_CLASS] == 0)
      fail($sformatf(
           "%s: %s: A not idle before the trial (STATUS %08h, %0d unacked, %0d class %0d credits)",
           pass_label, label, status, env.model[0].unacked(), env.drv[0].credit[CELL_CLASS],
           CELL_CLASS));
  endtask

  // Offer one cell at the next edges and return the edge that takes it
  task plan_cell(output longint ingress);
    @(negedge env.clk_vif.clk);
    ingress = now() + LEAD;
  endtask

  task offer_cell(longint ingress);
    before_edge(ingress - 1);
    env.drv[0].allow_packets(CELL_CLASS, 1);
  endtask

  // Ingress beat to first PHY beat of the flit, with no fall
  task calibrate(output int latency);
    longint ingress;
    longint beats;
    int starts;
    int cells;
    settle_idle("calibration");
    starts = env.chan.data_start_count[0];
    beats = env.mon[0].ingress_beats;
    cells = env.mon[1].egress_class_beats[CELL_CLASS];
    plan_cell(ingress);
    offer_cell(ingress);
    while (env.chan.data_start_count[0] == starts && now() < ingress + 100) cycles(1);
    latency = int'(env.chan.data_start_cycle[0] - ingress);
    if (env.mon[0].ingress_beats != beats + 1 || env.mon[0].ingress_cycle != ingress)
      fail($sformatf("%s: calibration cell taken at edge %0d, planned %0d", pass_label,
                     env.mon[0].ingress_cycle, ingress));
    if (env.chan.data_start_count[0] != starts + 1) begin
      fail($sformatf("%s: calibration flit not sent within 100 cycles", pass_label));
      latency = 12;
    end
    cycles(DELIVERY_WAIT);
    if (env.mon[1].egress_class_beats[CELL_CLASS] != cells + 1)
      fail($sformatf("%s: calibration cell delivered %0d times at B", pass_label,
                     env.mon[1].egress_class_beats[CELL_CLASS] - cells));
    progress($sformatf("%s: first PHY beat %0d cycles after the ingress beat", pass_label,
                       latency));
  endtask

  // Decide whether the flit was numbered at the entry, then hold the bridge
  // to it
  function void judge(pal_fall_trial trial, int limit, bit flush, int latency);
    bit failed_now;

    // Take the number at entry from the place, the flush or the flush sweeps' edge
    case (trial.place)
      PLACE_OUTSIDE: begin
        trial.numbered = 0;
        trial.number_basis = "cell entered at or after the fall";
      end
      PLACE_ON_WIRE: begin
        trial.numbered = 1;
        trial.number_basis = "first beat sent before the fall";
      end
      default:
        if (flush) begin
          trial.numbered = trial.lost > 0;
          trial.number_basis = "LOST_CELLS after the flush";
        end else begin
          trial.numbered = edge_known && trial.offset - latency >= number_edge;
          trial.number_basis = $sformatf(
              "the flush sweeps find a number from %0d edges before the first beat", -number_edge);
        end
    endcase
    failed_now = trial.state == PAL_LK_FAILED;

    // Never a request for a fall
    if (trial.request) trial_fail(trial, "phy_retrain_req raised for a fall of phy_link_up");

    // Retrain at the limit of 255, count by the number at entry
    if (limit != 0) begin
      if (trial.state != PAL_LK_RETRAIN)
        trial_fail(trial, $sformatf("STATUS.STATE %0d, expected RETRAIN", trial.state));
      if (trial.retrain_count != 1)
        trial_fail(trial, $sformatf("RETRAIN grew by %0d, expected 1", trial.retrain_count));
      if (trial.numbered && trial.retrains != 1)
        trial_fail(trial, $sformatf(
                   "STATUS.RETRAINS %0d with the flit unacked at entry, expected 1",
                   trial.retrains));
      if (!trial.numbered && trial.retrains != 0)
        trial_fail(trial, $sformatf(
                   "STATUS.RETRAINS %0d with nothing unacked at entry, expected 0",
                   trial.retrains));
    end

    // FAILED at the limit of 0 by the number at entry, else a retrain
    if (limit == 0) begin
      if (trial.numbered && !failed_now)
        trial_fail(trial, $sformatf(
                   "STATUS.STATE %0d RETRAINS %0d with the flit unacked at entry, expected FAILED",
                   trial.state, trial.retrains));
      if (!trial.numbered && failed_now)
        trial_fail(trial, "FAILED with nothing unacked at entry, expected a retrain");
      if (failed_now && (!trial.failed_irq || trial.retrain_count != 0))
        trial_fail(trial, $sformatf(
                   "FAILED by the limit with IRQ_STATUS.FAILED %0d and RETRAIN +%0d, expected 1 and +0",
                   trial.failed_irq, trial.retrain_count));
      if (!failed_now && (trial.state != PAL_LK_RETRAIN || trial.retrains != 0 ||
                          trial.failed_irq || trial.retrain_count != 1))
        trial_fail(trial, $sformatf(
                   "STATUS.STATE %0d RETRAINS %0d, IRQ_STATUS.FAILED %0d, RETRAIN +%0d, expected RETRAIN with RETRAINS 0, no FAILED and RETRAIN +1",
                   trial.state, trial.retrains, trial.failed_irq, trial.retrain_count));
    end

    // After the retrain: FAILED by time-out and a flush, or link-up
    if (flush) begin
      if (trial.final_state != PAL_LK_FAILED || !trial.final_irq)
        trial_fail(trial, $sformatf(
                   "STATUS.STATE %0d and IRQ_STATUS.FAILED %0d after RETRAIN_TIMEOUT, expected FAILED and 1",
                   trial.final_state, trial.final_irq));
      if (trial.lost < 0 || trial.lost > 1)
        trial_fail(trial, $sformatf("LOST_CELLS grew by %0d for a lone cell", trial.lost));
      if (trial.numbered && trial.lost != 1)
        trial_fail(trial, $sformatf(
                   "LOST_CELLS grew by %0d, expected 1 for the flit sent before the fall",
                   trial.lost));

      // No data flit takes a number in RETRAIN or FAILED, so a cell that
      // entered at or after the fall cannot be lost
      if (!trial.numbered && trial.lost != 0)
        trial_fail(trial, $sformatf(
                   "LOST_CELLS grew by %0d for a cell that entered at or after the fall, expected 0",
                   trial.lost));
      if (trial.lost_irq != (trial.lost > 0))
        trial_fail(trial, $sformatf("IRQ_STATUS.LOST %0d with LOST_CELLS +%0d", trial.lost_irq,
                                    trial.lost));
      if (trial.delivered != (trial.lost == 0 ? 1 : 0))
        trial_fail(trial, $sformatf("the cell reached B %0d times with LOST_CELLS +%0d",
                                    trial.delivered, trial.lost));
    end else begin
      if (trial.final_state != PAL_LK_ACTIVE)
        trial_fail(trial, $sformatf("STATUS.STATE %0d after link-up, expected ACTIVE",
                                    trial.final_state));
      if (trial.delivered != 1)
        trial_fail(trial, $sformatf("the cell reached B %0d times after link-up, expected once",
                                    trial.delivered));
    end
    if (trial.lost > 0) env.cov.hit(CP_LOST_CELLS);
  endfunction

  // One fall at edge ingress + offset
  task one_trial(int limit, bit flush, int offset, int latency);
    pal_fall_trial trial;
    longint ingress;
    longint fall;
    longint beats;
    int count_before;
    int lost_before;
    int starts;
    int cells;
    int value;
    bit sent;
    bit [31:0] data;
    trial = new();
    trial.offset = offset;
    trial.label = $sformatf("fall at ingress%s%0d", offset < 0 ? "" : "+", offset);
    trial.lost = -1;

    // Idle pair, cleared interrupts and counts before
    settle_idle(trial.label);
    env.apb[0].write(PAL_REG_IRQ_STATUS, (1 << PAL_IRQ_W) - 1);
    env.apb[0].read_counter(PAL_CNT_RETRAIN, count_before);
    env.apb[0].read_counter(PAL_CNT_LOST_CELLS, lost_before);
    starts = env.chan.data_start_count[0];
    beats = env.mon[0].ingress_beats;
    cells = env.mon[1].egress_class_beats[CELL_CLASS];
    request_seen = 0;

    // Offer the cell and drop the link at both ends
    plan_cell(ingress);
    fall = ingress + offset;
    trial.ingress = ingress;
    trial.fall = fall;
    env.chan.phy_hold = 1;
    fork
      offer_cell(ingress);
      begin
        before_edge(fall);
        sent = env.chan.data_start_count[0] != starts;
        env.chan.set_link(0);
        env.cov.hit(CP_LINK_LOSS);
      end
    join

    // Read the retrain state, then raise the link after the training
    fork
      begin
        before_edge(fall + STATUS_DELAY);
        env.apb[0].read(PAL_REG_STATUS, data);
        trial.state = data[PAL_STATUS_STATE_LSB+:PAL_LK_W];
        trial.retrains = data[PAL_STATUS_RETRAINS_LSB+:8];
        env.apb[0].read(PAL_REG_IRQ_STATUS, data);
        trial.failed_irq = data[PAL_IRQ_FAILED_BIT];
        env.apb[0].read_counter(PAL_CNT_RETRAIN, value);
        trial.retrain_count = value - count_before;
      end
      begin
        before_edge(fall + TRAINING);
        env.chan.set_link(1);
        env.chan.linkup_cycle = fall + TRAINING;
        env.chan.phy_hold = 0;
      end
    join
    if (env.mon[0].ingress_beats != beats + 1 || env.mon[0].ingress_cycle != ingress)
      fail($sformatf("%s: %s: cell taken at edge %0d, planned %0d", pass_label, trial.label,
                     env.mon[0].ingress_cycle, ingress));
    if (ingress >= fall) trial.place = PLACE_OUTSIDE;
    else if (sent) trial.place = PLACE_ON_WIRE;
    else trial.place = PLACE_INSIDE;

    // Flush out of FAILED and count the lost cells, or wait for link-up
    if (flush) begin
      before_edge(fall + TRAINING + 5);
      env.apb[0].link_state(trial.final_state);
      env.apb[0].read(PAL_REG_IRQ_STATUS, data);
      trial.final_irq = data[PAL_IRQ_FAILED_BIT];
      sw_reinit(0);
      wait_both_active(HANDSHAKE_MAX + 400);
      for (int polls = 0; polls < 100; polls++) begin
        env.apb[0].read(PAL_REG_STATUS, data);
        if (!data[PAL_STATUS_FLUSH_BIT]) break;
      end
      if (data[PAL_STATUS_FLUSH_BIT])
        trial_fail(trial, "STATUS.FLUSH still high 100 reads after the re-init");
      env.apb[0].read_counter(PAL_CNT_LOST_CELLS, value);
      trial.lost = value - lost_before;
      env.apb[0].read(PAL_REG_IRQ_STATUS, data);
      trial.lost_irq = data[PAL_IRQ_LOST_BIT];
    end else begin
      wait_active(0, 1000);
      env.apb[0].link_state(trial.final_state);
    end
    cycles(DELIVERY_WAIT);
    trial.delivered = env.mon[1].egress_class_beats[CELL_CLASS] - cells;
    trial.request = request_seen;
    judge(trial, limit, flush, latency);
    progress($sformatf("%s: %s", pass_label, trial.describe()));
    trials.push_back(trial);
  endtask

  // A sweep of falls at one setting, and the trials it must hold
  task one_pass(int limit, bit flush);
    int latency;
    int first;
    int places[3];
    int first_numbered;
    int found_edge;
    string first_count;
    pass_label = $sformatf("RETRAIN_LIMIT %0d, %s", limit,
                           flush ? $sformatf("RETRAIN_TIMEOUT %0d", TIMEOUT) : "link-up");
    set_registers(limit, flush ? TIMEOUT : PAL_RST_RETRAIN_TIMEOUT);
    calibrate(latency);

    // Skip a link-up sweep that has no edge to judge its count by, and fail
    if (!flush && !edge_known) begin
      fail($sformatf("%s: no flush sweep found where the flit takes its number", pass_label),
           "fall sweep");
      return;
    end
    first = trials.size();
    for (int offset = -EARLY; offset <= latency + LATE; offset++)
      one_trial(limit, flush, offset, latency);

    // Count the places reached, and find where the number and the count start
    places = '{0, 0, 0};
    first_numbered = -1;
    first_count = "none";
    for (int i = trials.size() - 1; i >= first; i--) begin
      pal_fall_trial trial;
      trial = trials[i];
      places[trial.place]++;
      if (trial.lost > 0) first_numbered = i;
      if ((limit == 0 && trial.state == PAL_LK_FAILED) || (limit != 0 && trial.retrains != 0))
        first_count = trial.label;
    end
    progress($sformatf(
             "%s: %0d falls before the cell entered, %0d with the cell in A and no beat sent, %0d after the first beat",
             pass_label, places[PLACE_OUTSIDE], places[PLACE_INSIDE], places[PLACE_ON_WIRE]));
    if (flush)
      progress($sformatf("%s: first trial with the flit numbered at the flush: %s", pass_label,
                         first_numbered < 0 ? "none" : trials[first_numbered].label));
    progress($sformatf("%s: first trial whose entry counts the flit: %s", pass_label,
                       first_count));
    if (places[PLACE_OUTSIDE] == 0 || places[PLACE_INSIDE] == 0 || places[PLACE_ON_WIRE] == 0)
      fail($sformatf("%s: the sweep missed a place of the fall", pass_label), "fall sweep");
    if (!flush) return;

    // Require the edge at which the flit takes its number with no beat sent,
    // one edge after a trial that found none
    if (first_numbered <= first || trials[first_numbered].place != PLACE_INSIDE ||
        trials[first_numbered - 1].offset != trials[first_numbered].offset - 1) begin
      fail($sformatf(
           "%s: the sweep missed the fall that first meets the flit numbered before its first beat",
           pass_label), "fall sweep");
      return;
    end

    // Hold both flush sweeps to one edge, counted back from the first beat
    found_edge = trials[first_numbered].offset - latency;
    if (edge_known && found_edge != number_edge)
      fail($sformatf(
           "%s: the flit is first numbered %0d edges before its first beat, %0d in the earlier sweep",
           pass_label, -found_edge, -number_edge), "fall sweep");
    number_edge = found_edge;
    edge_known = 1;
  endtask

  function int numbered_count();
    numbered_count = 0;
    foreach (trials[i]) if (trials[i].numbered) numbered_count++;
  endfunction

  virtual task body();
    fork
      watch_request();
    join_none
    env.chan.train_time = TRAINING;
    load(0, 0);
    load(1, 0);
    env.drv[0].allow_packets(CELL_CLASS, 0);
    load_class(0, CELL_CLASS, 100, 1);
    one_pass(255, 1);
    one_pass(0, 1);
    one_pass(255, 0);
    progress($sformatf("%0d trials, %0d of them with the flit numbered at entry",
                       trials.size(), numbered_count()));
    env.drv[0].allow_packets(CELL_CLASS, -1);
    drain();
  endtask
endclass
