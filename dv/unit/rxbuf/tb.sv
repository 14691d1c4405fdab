// Receive buffer unit testbench



module tb;

  localparam int CLASSES = 8;
  localparam int CELLS = 1024;
  localparam int ALLOC_W = 11;
  localparam int XOFF_FOLLOW = 5;
  localparam int LATENCY_BUDGET = 8;
  localparam int MAX_ERRORS = 20;

  typedef struct packed {
    logic         eop;
    logic [511:0] data;
  } cell_t;

  // Clock and ports
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          rc_acc_valid = 1'b0;
  logic [   2:0] rc_acc_class = '0;
  logic [   3:0] rc_acc_slots = '0;
  logic [   3:0] rc_acc_eop = '0;
  logic [1919:0] rc_acc_payload = '0;
  logic          lk_flush = 1'b0;
  logic          m_axis_tready = 1'b0;
  logic [   7:0] m_xoff = '0;
  wire           m_axis_tvalid;
  wire  [ 511:0] m_axis_tdata;
  wire  [   2:0] m_axis_tid;
  wire           m_axis_tlast;
  wire           m_axis_tuser;
  wire           rb_release_valid;
  wire  [   2:0] rb_release_class;
  wire  [  87:0] rb_used;

  always #5 clk = ~clk;

  pal_rxbuf u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rc_acc_valid    (rc_acc_valid),
      .rc_acc_class    (rc_acc_class),
      .rc_acc_slots    (rc_acc_slots),
      .rc_acc_eop      (rc_acc_eop),
      .rc_acc_payload  (rc_acc_payload),
      .lk_flush        (lk_flush),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tid      (m_axis_tid),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tuser    (m_axis_tuser),
      .m_xoff          (m_xoff),
      .rb_release_valid(rb_release_valid),
      .rb_release_class(rb_release_class),
      .rb_used         (rb_used)
  );

  // Sender side: cells being cut into flits, per class
  cell_t gen_q  [CLASSES][$];
  int    part_slots[CLASSES];
  int    pkt_left[CLASSES];
  int    cell_seq[CLASSES];

  // Receiver side: cells expected at egress, and cells that may still
  // leave after a flush
  cell_t exp_q  [CLASSES][$];
  cell_t maybe_q[CLASSES][$];
  bit    egress_open[CLASSES];
  int    open_epoch[CLASSES];
  int    acc_cells[CLASSES];
  int    rel_cells[CLASSES];
  int    rel_total[CLASSES];
  int    beat_total[CLASSES];
  int    alloc[CLASSES];
  int    follow[CLASSES];
  bit    xoff_prev[CLASSES];
  int    xoff_hold[CLASSES];
  int    epoch;

  // Latency probes
  int    lat_seq[CLASSES];
  int    lat_start[CLASSES];
  int    lat_max;
  bit    lat_probe;
  bit    last_eop[CLASSES];
  int    lat_count;

  // Run controls
  bit    gen_on;
  bit    finish;
  int    flit_pct;
  bit    slot_full;
  logic [7:0] class_mask;
  int    pkt_min;
  int    pkt_max;
  int    tready_pct;
  int    tready_low_run;
  int    xoff_mode;
  logic [7:0] xoff_fixed;
  bit    flush_now;
  bit    reset_now;

  // Statistics
  int    cycle;
  int    last_flit;
  int    errors;
  int    passed;
  int    failed;
  int    aborts;
  int    follow_max;
  int    min_free;
  int    refused;
  int    flits;
  int    beats;
  int    case_errors;
  bit    first_after_reset;
  int    flits_after_reset;
  bit    abort_guard[CLASSES];

  function automatic int used_of(int c);
    return int'(rb_used[c*ALLOC_W+:ALLOC_W]);
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endtask

  // Make the next cell of a class, starting a packet when needed
  function automatic cell_t new_cell(int c);
    cell_t nc;
    if (pkt_left[c] == 0) pkt_left[c] = pkt_min + int'($urandom % (pkt_max - pkt_min + 1));
    for (int w = 0; w < 16; w++) nc.data[32*w+:32] = $urandom;
    nc.data[31:0] = {epoch[7:0], c[2:0], cell_seq[c][20:0]};
    cell_seq[c]++;
    pkt_left[c]--;
    nc.eop = (pkt_left[c] == 0);
    return nc;
  endfunction

  // Clear the sender and receiver models
  task automatic model_restart(bit keep_maybe);
    epoch++;
    for (int c = 0; c < CLASSES; c++) begin
      gen_q[c].delete();
      part_slots[c] = 0;
      pkt_left[c]   = 0;
      last_eop[c]   = 1'b1;
      if (keep_maybe) maybe_q[c] = exp_q[c];
      else maybe_q[c].delete();
      exp_q[c].delete();
      acc_cells[c] = 0;
      rel_cells[c] = 0;
      lat_seq[c]   = -1;
      if (!keep_maybe) begin
        egress_open[c] = 1'b0;
        rel_total[c]   = 0;
        beat_total[c]  = 0;
      end
    end
  endtask

  // Build one accepted flit from the model, or return 0 when none fits
  function automatic bit make_flit(output logic [2:0] f_class, output logic [3:0] f_slots,
                                   output logic [3:0] f_eop, output logic [1919:0] f_payload);
    int c;
    int p;
    int room;
    int smax;
    int s;
    int n;
    int cand  [$];
    int avail;
    c = -1;
    for (int k = 0; k < CLASSES; k++) if (part_slots[k] != 0) c = k;
    if (c < 0) begin
      for (int k = 0; k < CLASSES; k++) begin
        if (!class_mask[k]) continue;
        if (finish && pkt_left[k] == 0 && gen_q[k].size() == 0) continue;
        if (alloc[k] - used_of(k) > 0) cand.push_back(k);
      end
      if (cand.size() == 0) return 1'b0;
      c = cand[$urandom%cand.size()];
    end
    p    = part_slots[c];
    room = alloc[c] - used_of(c);
    smax = 15;
    // The sender starts a cell only with credit for it, so the partly sent
    // cell already counts against the allocation
    if (4 * room - p < smax) smax = 4 * room - p;
    if (finish) begin
      avail = (gen_q[c].size() + pkt_left[c]) * 4 - p;
      if (avail < smax) smax = avail;
    end
    if (smax < 1) return 1'b0;
    s = slot_full ? smax : 1 + int'($urandom % smax);
    while (gen_q[c].size() * 4 < p + s) gen_q[c].push_back(new_cell(c));
    f_payload = '0;
    for (int j = 0; j < s; j++) begin
      f_payload[128*j+:128] = gen_q[c][(p+j)/4].data[128*((p+j)%4)+:128];
    end
    n = (p + s) / 4;
    f_eop = '0;
    for (int k = 0; k < n; k++) begin
      f_eop[k] = gen_q[c][0].eop;
      if (k == 0 && lat_probe && last_eop[c] && lat_seq[c] < 0) begin
        lat_seq[c]   = int'(gen_q[c][0].data[20:0]);
        lat_start[c] = cycle;
      end
      last_eop[c] = gen_q[c][0].eop;
      exp_q[c].push_back(gen_q[c].pop_front());
    end
    part_slots[c] = (p + s) % 4;
    acc_cells[c] += n;
    f_class = c[2:0];
    f_slots = s[3:0];
    return 1'b1;
  endfunction

  // Check one egress beat against the model
  task automatic check_beat();
    int    c;
    cell_t got;
    cell_t want;
    c = int'(m_axis_tid);
    beats++;
    if (m_axis_tuser) begin
      if (abort_guard[c]) fail($sformatf("class %0d abort beat under XOFF", c));
      if (!m_axis_tlast || m_axis_tdata != '0) fail($sformatf("class %0d abort beat malformed", c));
      if (!egress_open[c]) fail($sformatf("class %0d abort beat with no open packet", c));
      // An abort beat owed by an earlier flush can still be queued at a later
      // one, ahead of the cells read in between, so those may still follow
      if (maybe_q[c].size() != 0 && int'(maybe_q[c][0].data[31:24]) == open_epoch[c])
        maybe_q[c].delete();
      egress_open[c] = 1'b0;
      aborts++;
      return;
    end
    got.eop  = m_axis_tlast;
    got.data = m_axis_tdata;
    beat_total[c]++;
    if (egress_open[c] && int'(got.data[31:24]) != open_epoch[c])
      fail($sformatf("class %0d new packet before the abort beat", c));
    if (maybe_q[c].size() != 0 && maybe_q[c][0] == got) begin
      void'(maybe_q[c].pop_front());
    end else begin
      maybe_q[c].delete();
      if (exp_q[c].size() == 0) begin
        fail($sformatf("class %0d unexpected beat %h", c, got.data[31:0]));
      end else begin
        want = exp_q[c].pop_front();
        if (want != got)
          fail($sformatf(
               "class %0d beat %h last %0d, expected %h last %0d",
               c,
               got.data[31:0],
               got.eop,
               want.data[31:0],
               want.eop
               ));
        if (lat_seq[c] >= 0 && int'(want.data[20:0]) == lat_seq[c]) begin
          if (cycle - lat_start[c] > lat_max) lat_max = cycle - lat_start[c];
          lat_count++;
          if (cycle - lat_start[c] > LATENCY_BUDGET)
            fail($sformatf("class %0d latency %0d cycles", c, cycle - lat_start[c]));
          lat_seq[c] = -1;
        end
      end
    end
    egress_open[c] = !got.eop;
    open_epoch[c]  = int'(got.data[31:24]);
  endtask

  // One clock cycle: drive this cycle's inputs, then observe
  task automatic step();
    logic [   2:0] f_class;
    logic [   3:0] f_slots;
    logic [   3:0] f_eop;
    logic [1919:0] f_payload;
    bit            send;
    @(negedge clk);
    cycle++;

    // Reset in mid-traffic
    if (reset_now) begin
      reset_now = 1'b0;
      rst_n = 1'b0;
      rc_acc_valid = 1'b0;
      lk_flush = 1'b0;
      model_restart(1'b0);
      repeat (3) @(negedge clk);
      cycle += 3;
      rst_n = 1'b1;
      last_flit = cycle - 4;
      first_after_reset = 1'b1;
    end

    // Held cells count every flit before this cycle and every release so far
    if (rst_n) begin
      for (int c = 0; c < CLASSES; c++) begin
        int want;
        want = acc_cells[c] - rel_cells[c] - ((rb_release_valid && rb_release_class == c) ? 1 : 0);
        if (used_of(c) != want)
          fail($sformatf("class %0d rb_used %0d, expected %0d", c, used_of(c), want));
      end
      if (rb_release_valid) begin
        rel_cells[rb_release_class]++;
        rel_total[rb_release_class]++;
      end
    end

    // Egress backpressure
    if (tready_low_run > 0) begin
      tready_low_run--;
      m_axis_tready = 1'b0;
    end else begin
      m_axis_tready = ($urandom % 100) < tready_pct;
      if (tready_pct < 100 && ($urandom % 64) == 0) tready_low_run = 10 + $urandom % 60;
    end

    // XOFF
    if (xoff_mode == 0) begin
      m_xoff = xoff_fixed;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        if (xoff_hold[c] > 0) xoff_hold[c]--;
        else begin
          m_xoff[c] = ($urandom % 100) < 30;
          xoff_hold[c] = 1 + $urandom % 40;
        end
      end
    end

    // Flush and flits
    lk_flush = flush_now;
    send = 1'b0;
    if (gen_on && rst_n && cycle - last_flit >= 4 && ($urandom % 100) < flit_pct) begin
      if (flush_now) begin
        f_class = 3'($urandom);
        f_slots = 4'(1 + $urandom % 15);
        f_eop   = '0;
        for (int w = 0; w < 60; w++) f_payload[32*w+:32] = $urandom;
        send = 1'b1;
      end else begin
        send = make_flit(f_class, f_slots, f_eop, f_payload);
      end
    end
    rc_acc_valid = send;
    if (first_after_reset) begin
      first_after_reset = 1'b0;
      if (send) flits_after_reset++;
    end
    if (send) begin
      rc_acc_class   = f_class;
      rc_acc_slots   = f_slots;
      rc_acc_eop     = f_eop;
      rc_acc_payload = f_payload;
      last_flit      = cycle;
      flits++;
    end else begin
      rc_acc_class = 3'($urandom);
      rc_acc_slots = 4'($urandom);
      rc_acc_eop   = 4'($urandom);
    end

    // Observe this cycle
    if (rst_n) begin
      if (m_axis_tvalid && m_axis_tready) check_beat();
      for (int c = 0; c < CLASSES; c++) begin
        if (!xoff_prev[c]) follow[c] = 0;
        else if (m_axis_tvalid && m_axis_tready && m_axis_tid == c) follow[c]++;
        if (follow[c] > follow_max) follow_max = follow[c];
        if (follow[c] > XOFF_FOLLOW)
          fail($sformatf("class %0d: %0d beats after XOFF", c, follow[c]));
        xoff_prev[c] = m_xoff[c];
      end
      if (int'(u_dut.store_free_count) < min_free) min_free = int'(u_dut.store_free_count);
      if (u_dut.store_rd_valid && !u_dut.store_rd_ready) refused++;
    end

    for (int c = 0; c < CLASSES; c++) if (!m_xoff[c]) abort_guard[c] = 1'b0;
    if (flush_now) begin
      flush_now = 1'b0;
      // An abort beat owed since an earlier flush may be in flight when XOFF
      // rises, and may then leave as one of the beats that follow XOFF
      for (int c = 0; c < CLASSES; c++)
      if (!egress_open[c] || open_epoch[c] == (epoch & 8'hFF)) abort_guard[c] = m_xoff[c];
      model_restart(1'b1);
    end
  endtask

  function automatic bit sender_done();
    for (int c = 0; c < CLASSES; c++)
    if (part_slots[c] != 0 || gen_q[c].size() != 0 || pkt_left[c] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit receiver_done();
    if (m_axis_tvalid) return 1'b0;
    for (int c = 0; c < CLASSES; c++) if (exp_q[c].size() != 0 || egress_open[c]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Finish every packet, open XOFF and TREADY, and wait for the buffer to empty
  task automatic drain();
    int quiet;
    int guard;
    quiet          = 0;
    guard          = 0;
    finish         = 1'b1;
    gen_on         = 1'b1;
    flit_pct       = 100;
    xoff_mode      = 0;
    xoff_fixed     = '0;
    tready_pct     = 100;
    tready_low_run = 0;
    while (quiet < 30) begin
      step();
      guard++;
      if (sender_done() && receiver_done()) quiet++;
      else quiet = 0;
      if (guard > 30000) begin
        fail("drain timed out");
        for (int c = 0; c < CLASSES; c++)
        $display(
            "  class %0d: expected %0d open %0d used %0d part %0d gen %0d left %0d",
            c,
            exp_q[c].size(),
            egress_open[c],
            used_of(
                c
            ),
            part_slots[c],
            gen_q[c].size(),
            pkt_left[c]
        );
        break;
      end
    end
    finish = 1'b0;
    gen_on = 1'b0;
    for (int c = 0; c < CLASSES; c++) begin
      if (used_of(c) != 0) fail($sformatf("class %0d rb_used %0d after drain", c, used_of(c)));
      if (rel_total[c] != beat_total[c])
        fail($sformatf("class %0d released %0d cells, delivered %0d", c, rel_total[c], beat_total[c]
             ));
    end
    if (int'(u_dut.store_free_count) != CELLS)
      fail($sformatf("store holds %0d cells after drain", CELLS - int'(u_dut.store_free_count)));
  endtask

  task automatic traffic(int pct, bit full, int pmin, int pmax, int tready, int xmode,
                         logic [7:0] xfixed, logic [7:0] mask);
    gen_on     = 1'b1;
    finish     = 1'b0;
    flit_pct   = pct;
    slot_full  = full;
    pkt_min    = pmin;
    pkt_max    = pmax;
    tready_pct = tready;
    xoff_mode  = xmode;
    xoff_fixed = xfixed;
    class_mask = mask;
  endtask

  task automatic begin_case(string name);
    case_errors = errors;
    $display("[cycle %0d] %s", cycle, name);
  endtask

  task automatic end_case(string name);
    if (errors == case_errors) begin
      passed++;
      $display("[cycle %0d]   PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[cycle %0d]   FAIL %s", cycle, name);
    end
  endtask

  // Fill one class under XOFF until it holds at least n cells, then stop the flits
  task automatic fill_class(int c, int n, int pmax);
    traffic(100, 1'b1, 1, pmax, 100, 0, 8'hFF, 8'(1 << c));
    while (used_of(c) < n) step();
    gen_on = 1'b0;
    run(8);
  endtask

  // Release a class's backlog and count the cycles with TREADY high that
  // carry none of its beats once the first has left
  task automatic drain_backlog(int c, int tready, output int gaps, output int moved);
    int waiting;
    bit started;
    gaps           = 0;
    moved          = 0;
    started        = 1'b0;
    tready_pct     = tready;
    tready_low_run = 0;
    xoff_fixed[c]  = 1'b0;
    while (exp_q[c].size() != 0 && moved < CELLS) begin
      waiting = exp_q[c].size();
      step();
      if (exp_q[c].size() != waiting) begin
        started = 1'b1;
        moved++;
      end else if (started && m_axis_tready) begin
        gaps++;
      end
    end
  endtask

  // Test sequence
  initial begin
    int seed_value;
    int mark;
    int start_beats;
    int start_cycle;
    int open_class;
    int most_held;
    int most_follow;
    int gaps;
    int moved;

    if ($value$plusargs("seed=%d", seed_value)) void'($urandom(seed_value));
    for (int c = 0; c < CLASSES; c++) alloc[c] = CELLS / CLASSES;
    min_free  = CELLS;
    last_flit = -100;
    epoch     = 0;
    model_restart(1'b0);
    traffic(0, 1'b0, 1, 4, 100, 0, '0, 8'hFF);

    begin_case("flit in the first cycle after reset");
    repeat (4) @(negedge clk);
    traffic(100, 1'b0, 1, 4, 100, 0, '0, 8'hFF);
    reset_now = 1'b1;
    run(200);
    drain();
    if (flits_after_reset != 1) fail("no flit in the first cycle after reset");
    end_case("flit in the first cycle after reset");

    begin_case("latency in an idle buffer");
    mark = lat_count;
    for (int i = 0; i < 16; i++) begin
      traffic(100, 1'b1, 1, 3, 100, 0, '0, 8'hFF);
      lat_probe = 1'b1;
      while (rc_acc_valid == 1'b0) step();
      gen_on    = 1'b0;
      lat_probe = 1'b0;
      run(20);
      drain();
    end
    if (lat_count - mark != 16) fail($sformatf("%0d of 16 latency probes seen", lat_count - mark));
    $display("  worst latency %0d cycles from accepted flit to first beat (budget %0d)", lat_max,
             LATENCY_BUDGET);
    end_case("latency in an idle buffer");

    begin_case("random flits, TREADY and XOFF");
    traffic(60, 1'b0, 1, 12, 70, 1, '0, 8'hFF);
    run(6000);
    drain();
    end_case("random flits, TREADY and XOFF");

    begin_case("full rate, all classes");
    traffic(100, 1'b1, 1, 20, 100, 0, '0, 8'hFF);
    run(500);
    start_beats = beats;
    start_cycle = cycle;
    run(3000);
    $display("  egress %0d beats in %0d cycles, %0d flits", beats - start_beats,
             cycle - start_cycle, flits);
    if ((beats - start_beats) * 100 < (cycle - start_cycle) * 90)
      fail("egress below 90 percent of cycles at full rate");
    drain();
    end_case("full rate, all classes");

    begin_case("one class at full rate");
    traffic(100, 1'b1, 1, 20, 100, 0, '0, 8'h04);
    run(500);
    start_beats = beats;
    start_cycle = cycle;
    mark        = acc_cells[2];
    most_held   = 0;
    repeat (2000) begin
      step();
      if (used_of(2) > most_held) most_held = used_of(2);
    end
    $display("  egress %0d beats in %0d cycles for one class, %0d cells arrived, at most %0d held",
             beats - start_beats, cycle - start_cycle, acc_cells[2] - mark, most_held);
    // Flits bring 15 cells in 16 cycles, so a class that leaves at one
    // beat per cycle never builds up a backlog
    if (most_held > 16) fail($sformatf("class 2 built up %0d cells at full rate", most_held));
    if (beats - start_beats < acc_cells[2] - mark - 16) fail("egress fell behind the flits");
    drain();
    end_case("one class at full rate");

    begin_case("one class backlog at one beat per cycle");
    for (int i = 0; i < 6; i++) begin
      int c;
      c = i % CLASSES;
      fill_class(c, 100, 20);
      drain_backlog(c, (i < 3) ? 100 : 60, gaps, moved);
      $display("  class %0d: %0d beats, %0d cycles with TREADY high and no beat", c, moved, gaps);
      if (moved < 100) fail($sformatf("class %0d backlog of %0d beats", c, moved));
      if (gaps != 0) fail($sformatf("class %0d left a cycle with TREADY high unused", c));
      drain();
    end
    end_case("one class backlog at one beat per cycle");

    begin_case("XOFF rising on every pipeline position");
    most_follow = 0;
    for (int k = 0; k < 20; k++) begin
      follow_max = 0;
      fill_class(5, 60, 20);
      tready_pct     = 100;
      tready_low_run = 0;
      xoff_fixed[5]  = 1'b0;
      run(1 + k % 10);
      xoff_fixed[5] = 1'b1;
      // Second pass: TREADY low from the rise, so the beats in flight wait at
      // the port and leave only after XOFF is high
      if (k >= 10) tready_pct = 0;
      run(12);
      tready_pct     = 100;
      tready_low_run = 0;
      run(20);
      $display("  XOFF after %0d cycles low%s: %0d beats followed", 1 + k % 10,
               (k >= 10) ? ", TREADY low" : "", follow_max);
      if (follow_max > most_follow) most_follow = follow_max;
      drain();
    end
    if (most_follow != XOFF_FOLLOW)
      fail($sformatf(
           "at most %0d beats followed an XOFF, never the bound of %0d", most_follow, XOFF_FOLLOW));
    end_case("XOFF rising on every pipeline position");

    begin_case("flush with beats in flight");
    mark = aborts;
    for (int k = 0; k < 20; k++) begin
      fill_class(3, 60, 20);
      tready_pct     = (k >= 10) ? 70 : 100;
      tready_low_run = 0;
      xoff_fixed[3]  = 1'b0;
      run(k % 10);
      flush_now = 1'b1;
      run(40);
      drain();
      // The class must come back at full rate with nothing left in flight
      fill_class(3, 40, 20);
      drain_backlog(3, 100, gaps, moved);
      if (gaps != 0)
        fail($sformatf("after a flush %0d cycles after release, %0d gaps", k % 10, gaps));
      drain();
    end
    $display("  %0d abort beats", aborts - mark);
    if (aborts == mark) fail("no flush caught an open packet");
    end_case("flush with beats in flight");

    begin_case("seven classes under XOFF, one streaming");
    min_free = CELLS;
    refused  = 0;
    traffic(100, 1'b1, 1, 16, 100, 0, 8'hFE, 8'hFF);
    run(5000);
    for (int c = 1; c < CLASSES; c++)
    if (used_of(c) != alloc[c])
      fail($sformatf("class %0d holds %0d cells, not full", c, used_of(c)));
    $display("  fewest free cells %0d, reads refused for a write %0d", min_free, refused);
    if (min_free > CELLS / CLASSES) fail("store never filled");
    drain();
    end_case("seven classes under XOFF, one streaming");

    begin_case("XOFF under TREADY backpressure");
    follow_max = 0;
    traffic(80, 1'b0, 4, 16, 30, 1, '0, 8'h0F);
    run(6000);
    $display("  most beats after a sampled XOFF %0d (limit %0d)", follow_max, XOFF_FOLLOW);
    if (follow_max == 0) fail("no beat followed an XOFF");
    drain();
    end_case("XOFF under TREADY backpressure");

    begin_case("flush with open packets and XOFF high");
    mark = aborts;
    for (int i = 0; i < 12; i++) begin
      traffic(80, 1'b0, 6, 20, 80, 0, '0, 8'hFF);
      run(150 + $urandom % 100);
      open_class = -1;
      for (int c = 0; c < CLASSES; c++) if (egress_open[c]) open_class = c;
      if (open_class >= 0) xoff_fixed[open_class] = 1'b1;
      run(2);
      flush_now = 1'b1;
      run(200);
      xoff_fixed = '0;
      run(100);
      drain();
    end
    $display("  %0d abort beats", aborts - mark);
    if (aborts == mark) fail("no abort beat seen");
    end_case("flush with open packets and XOFF high");

    begin_case("random flushes under traffic");
    traffic(60, 1'b0, 1, 12, 70, 1, '0, 8'hFF);
    for (int i = 0; i < 20; i++) begin
      run(100 + $urandom % 300);
      flush_now = 1'b1;
    end
    run(100);
    drain();
    end_case("random flushes under traffic");

    begin_case("reset in mid-traffic");
    mark = flits_after_reset;
    for (int i = 0; i < 4; i++) begin
      traffic(100, 1'b0, 1, 12, 70, 1, '0, 8'hFF);
      run(200 + $urandom % 300);
      reset_now = 1'b1;
      flit_pct  = 100;
      run(1);
    end
    traffic(60, 1'b0, 1, 12, 70, 1, '0, 8'hFF);
    run(500);
    drain();
    if (flits_after_reset - mark != 4) fail("a first cycle after reset had no flit");
    end_case("reset in mid-traffic");

    $display("%0d flits, %0d beats, %0d abort beats", flits, beats, aborts);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("rxbuf unit test FAIL");
    else $display("rxbuf unit test PASS");
    $finish;
  end

endmodule
