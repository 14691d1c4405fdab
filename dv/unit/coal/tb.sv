// Coalescer unit testbench

module tb;

  localparam int CLASSES = 8;
  localparam int TW = 12;
  localparam int MAX_ERRORS = 20;
  localparam logic [2:0] LK_INIT = 3'd1;
  localparam logic [2:0] LK_ACTIVE = 3'd2;
  localparam logic [2:0] LK_RETRAIN = 3'd3;
  localparam logic [2:0] LK_FAILED = 3'd4;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [ 9:0] rc_ack_local = '1;
  logic        rc_nak_req = 1'b0;
  logic        rc_dup = 1'b0;
  logic        rc_cred_valid = 1'b0;
  logic [31:0] rc_cred_field = '0;
  logic        rb_release_valid = 1'b0;
  logic [ 2:0] rb_release_class = '0;
  logic        pk_sent_valid = 1'b0;
  logic [ 2:0] pk_sent_class = '0;
  logic [ 2:0] pk_sent_cells = '0;
  logic        pk_fields_take = 1'b0;
  logic        phy_tx_flit_start = 1'b0;
  logic        phy_link_up = 1'b1;
  logic [ 2:0] lk_state = LK_ACTIVE;
  logic        lk_flush = 1'b0;
  logic [87:0] lk_cfg_credit_limit = '0;
  logic [15:0] lk_cfg_coal_bound = 16'd8;
  logic [15:0] lk_cfg_refresh = 16'd64;
  wire  [ 9:0] co_ack_seq;
  wire         co_nak;
  wire  [15:0] co_cred0;
  wire  [15:0] co_cred1;
  wire         co_ctrl_req;
  wire         co_ctrl_more;
  wire  [95:0] co_credit_avail;
  wire  [95:0] co_ledger_sent;
  wire  [95:0] co_ledger_rcvd;

  always #5 clk = ~clk;

  pal_coal u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .rc_ack_local       (rc_ack_local),
      .rc_nak_req         (rc_nak_req),
      .rc_dup             (rc_dup),
      .rc_cred_valid      (rc_cred_valid),
      .rc_cred_field      (rc_cred_field),
      .rb_release_valid   (rb_release_valid),
      .rb_release_class   (rb_release_class),
      .pk_sent_valid      (pk_sent_valid),
      .pk_sent_class      (pk_sent_class),
      .pk_sent_cells      (pk_sent_cells),
      .pk_fields_take     (pk_fields_take),
      .phy_tx_flit_start  (phy_tx_flit_start),
      .phy_link_up        (phy_link_up),
      .lk_state           (lk_state),
      .lk_flush           (lk_flush),
      .lk_cfg_credit_limit(lk_cfg_credit_limit),
      .lk_cfg_coal_bound  (lk_cfg_coal_bound),
      .lk_cfg_refresh     (lk_cfg_refresh),
      .co_ack_seq         (co_ack_seq),
      .co_nak             (co_nak),
      .co_cred0           (co_cred0),
      .co_cred1           (co_cred1),
      .co_ctrl_req        (co_ctrl_req),
      .co_ctrl_more       (co_ctrl_more),
      .co_credit_avail    (co_credit_avail),
      .co_ledger_sent     (co_ledger_sent),
      .co_ledger_rcvd     (co_ledger_rcvd)
  );

  // Reference model state, as the outputs should show it this cycle
  int    m_total[CLASSES];
  int    m_sent[CLASSES];
  int    m_age[$];
  int    m_rotate;
  int    m_ack;
  int    m_ack_sent;
  bit    m_nak;
  bit    m_dup;
  int    m_coal;
  int    m_wait[CLASSES];
  int    m_refresh;
  bit    m_req;
  bit    m_more;
  int    m_ledger_sent[CLASSES];
  int    m_ledger_rcvd[CLASSES];
  int    m_avail[CLASSES];

  // Fields bound to the header in the cycle before, taken when the PHY
  // accepts its first beat
  bit    m_bound;
  logic [15:0] b_cred0;
  logic [15:0] b_cred1;
  int    b_ack;
  bit    b_nak;
  bit    b_dup;

  // Far end: cells it has released back, never more than were sent
  int    far_total[CLASSES];
  int    since_sent[CLASSES];

  // Stimulus controls
  int    release_pct;
  logic [7:0] release_mask;
  int    take_min;
  int    take_max;
  int    take_wait;
  bit    take_off;
  bit    take_now;
  int    nak_pct;
  int    ack_pct;
  int    send_pct;
  int    cred_pct;
  int    init_pct;
  int    fall_pct;
  int    stop_pct;
  int    init_start_pct;
  bit    link_down_now;
  bit    start_off;
  bit    start_now;
  bit    last_bind;
  bit    flush_now;
  bit    reset_now;

  // Settings applied at the next cycle's inputs
  logic [ 2:0] want_state = LK_ACTIVE;
  logic [87:0] want_limit = '0;
  logic [15:0] want_bound = 16'd8;
  logic [15:0] want_refresh = 16'd64;

  int    cycle;
  int    errors;
  int    case_errors;
  int    passed;
  int    failed;
  int    takes;
  int    clamped;
  int    first_after_reset;
  int    dropped;
  int    refused;

  function automatic int mod(int v);
    return ((v % 4096) + 4096) % 4096;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endtask

  function automatic int limit_of(int c);
    return int'(lk_cfg_credit_limit[c*11+:11]);
  endfunction

  // The fields bound in the cycle before are taken when the PHY accepts the
  // header beat, at an edge with the link up
  function automatic bit took();
    return m_bound && phy_tx_flit_start && phy_link_up;
  endfunction

  function automatic int avail_of(int c);
    return int'(co_credit_avail[c*12+:12]);
  endfunction

  function automatic logic [15:0] entry(int c);
    return {1'b1, c[2:0], m_total[c][11:0]};
  endfunction

  // Entry 1 is the oldest pending class other than entry 0's
  function automatic logic [15:0] want_cred1();
    foreach (m_age[i]) if (m_age[i] != m_rotate) return entry(m_age[i]);
    return entry((m_rotate + 1) % CLASSES);
  endfunction

  task automatic model_reset();
    for (int c = 0; c < CLASSES; c++) begin
      m_total[c]       = 0;
      m_sent[c]        = 0;
      m_ledger_sent[c] = 0;
      m_ledger_rcvd[c] = 0;
      m_avail[c]       = 0;
      far_total[c]     = 0;
      since_sent[c]    = 0;
      m_wait[c]        = 0;
    end
    m_age.delete();
    m_rotate   = 0;
    m_ack      = 1023;
    m_ack_sent = 1023;
    m_nak      = 1'b0;
    m_coal     = 0;
    m_refresh  = 0;
    m_req      = 1'b0;
    m_more     = 1'b0;
    m_bound    = 1'b0;
    last_bind  = 1'b0;
  endtask

  // Compare every output with the model
  task automatic check_outputs();
    if (co_ack_seq != m_ack[9:0])
      fail($sformatf("co_ack_seq %0d, expected %0d", co_ack_seq, m_ack));
    if (co_nak != m_nak) fail($sformatf("co_nak %0d, expected %0d", co_nak, m_nak));
    if (co_cred0 != entry(m_rotate))
      fail($sformatf("co_cred0 %h, expected %h", co_cred0, entry(m_rotate)));
    if (co_cred1 != want_cred1())
      fail($sformatf("co_cred1 %h, expected %h", co_cred1, want_cred1()));
    if (co_ctrl_req != m_req) fail($sformatf("co_ctrl_req %0d, expected %0d", co_ctrl_req, m_req));
    if (co_ctrl_more != m_more)
      fail($sformatf("co_ctrl_more %0d, expected %0d", co_ctrl_more, m_more));
    for (int c = 0; c < CLASSES; c++) begin
      if (avail_of(c) != m_avail[c])
        fail($sformatf("class %0d credit %0d, expected %0d", c, avail_of(c), m_avail[c]));
      if (int'(co_ledger_sent[c*12+:12]) != m_ledger_sent[c])
        fail(
            $sformatf(
            "class %0d ledger sent %0d, expected %0d", c, co_ledger_sent[c*12+:12], m_ledger_sent[c]
            ));
      if (int'(co_ledger_rcvd[c*12+:12]) != m_ledger_rcvd[c])
        fail($sformatf(
             "class %0d ledger received %0d, expected %0d",
             c,
             co_ledger_rcvd[c*12+:12],
             m_ledger_rcvd[c]
             ));
    end
  endtask

  // Advance the model by the inputs of this cycle
  task automatic model_step();
    bit active;
    bit news;
    bit news_next;
    bit due;
    bit due_left;
    logic [15:0] next_cred1;
    bit was_pending[CLASSES];
    bit carried[CLASSES];
    int q[$];
    bit take;
    take   = took();
    active = (lk_state == LK_ACTIVE);
    news   = (m_ack != m_ack_sent) || m_dup;
    for (int c = 0; c < CLASSES; c++) begin
      was_pending[c] = 1'b0;
      carried[c] = 1'b0;
    end
    foreach (m_age[i]) was_pending[m_age[i]] = 1'b1;
    if (take) begin
      carried[b_cred0[14:12]] = 1'b1;
      carried[b_cred1[14:12]] = 1'b1;
    end

    if (lk_flush) begin
      for (int c = 0; c < CLASSES; c++) begin
        m_total[c]       = 0;
        m_sent[c]        = 0;
        m_ledger_sent[c] = 0;
        m_ledger_rcvd[c] = 0;
      end
      m_age.delete();
      m_ack_sent = 1023;
      m_nak      = 1'b0;
      m_dup      = 1'b0;
      m_rotate   = 0;
    end else begin
      // What a take carried
      if (take) begin
        m_sent[b_cred0[14:12]] = int'(b_cred0[11:0]);
        m_sent[b_cred1[14:12]] = int'(b_cred1[11:0]);
        m_ack_sent = b_ack;
        m_rotate = (m_rotate + 1) % CLASSES;
      end
      if (rb_release_valid) m_total[rb_release_class] = mod(m_total[rb_release_class] + 1);
      m_nak = rc_nak_req || (m_nak && !(take && b_nak));
      m_dup = rc_dup || (m_dup && !(take && b_dup));

      // Pending classes keep their age. New ones, and those still pending
      // after a take carried them, join at the back.
      foreach (m_age[i])
      if (m_total[m_age[i]] != m_sent[m_age[i]] && !carried[m_age[i]]) q.push_back(m_age[i]);
      for (int c = 0; c < CLASSES; c++) begin
        bit found;
        found = 1'b0;
        foreach (q[i]) if (q[i] == c) found = 1'b1;
        if (!found && m_total[c] != m_sent[c]) q.push_back(c);
      end
      m_age = q;

      // Ledger
      if (pk_sent_valid)
        m_ledger_sent[pk_sent_class] = mod(m_ledger_sent[pk_sent_class] + pk_sent_cells);
      if (rc_cred_valid) begin
        if (rc_cred_field[15]) m_ledger_rcvd[rc_cred_field[14:12]] = int'(rc_cred_field[11:0]);
        if (rc_cred_field[31]) m_ledger_rcvd[rc_cred_field[30:28]] = int'(rc_cred_field[27:16]);
      end
    end
    m_ack = int'(rc_ack_local);

    for (int c = 0; c < CLASSES; c++) begin
      int out;
      out = mod(m_ledger_sent[c] - m_ledger_rcvd[c]);
      m_avail[c] = (out > limit_of(c)) ? 0 : limit_of(c) - out;
    end

    // Control flit timers. The ack rides every flit, a total only the
    // flits that carry its class.
    if (take || lk_flush || !news) m_coal = 0;
    else if (m_coal < 65535) m_coal++;
    if (take || lk_flush || !active) m_refresh = 0;
    else if (m_refresh < 65535) m_refresh++;
    due = 1'b0;
    for (int c = 0; c < CLASSES; c++) begin
      if (lk_flush || carried[c] || !was_pending[c]) m_wait[c] = 0;
      else if (m_wait[c] < 65535) m_wait[c]++;
    end
    foreach (m_age[i]) if (m_wait[m_age[i]] >= lk_cfg_coal_bound) due = 1'b1;

    // A due total outside both entries of the next take wants one more flit
    next_cred1 = want_cred1();
    due_left = 1'b0;
    foreach (m_age[i])
    if (m_wait[m_age[i]] >= lk_cfg_coal_bound && m_age[i] != m_rotate &&
        m_age[i] != int'(next_cred1[14:12]))
      due_left = 1'b1;
    news_next = (m_ack != m_ack_sent) || m_dup;
    m_req = active && !lk_flush && (m_nak || (news_next && m_coal >= lk_cfg_coal_bound) || due ||
                                    m_refresh >= lk_cfg_refresh);
    m_more = active && !lk_flush && due_left;
  endtask

  // One cycle: drive inputs, check outputs, advance the model
  task automatic step();
    @(negedge clk);
    cycle++;

    if (reset_now) begin
      reset_now = 1'b0;
      rst_n     = 1'b0;
      model_reset();
      repeat (2) @(negedge clk);
      cycle += 2;
      rst_n = 1'b1;
      first_after_reset++;
      // Drive every input in the first cycle after reset
      rb_release_valid = 1'b1;
      rb_release_class = 3'($urandom);
      rc_nak_req       = 1'b1;
      rc_dup           = 1'b1;
      pk_fields_take   = 1'b1;
      phy_tx_flit_start = 1'b1;
    end else begin
      rb_release_valid = release_pct > 0 && ($urandom % 100) < release_pct;
      do rb_release_class = 3'($urandom); while (!release_mask[rb_release_class]);
      rc_nak_req = ($urandom % 1000) < nak_pct;
      rc_dup = ($urandom % 1000) < nak_pct;
      if (take_now) pk_fields_take = 1'b1;
      else if (take_off) pk_fields_take = 1'b0;
      else if (take_wait > 0) begin
        take_wait--;
        pk_fields_take = 1'b0;
      end else begin
        pk_fields_take = 1'b1;
        take_wait = take_min + $urandom % (take_max - take_min + 1);
      end
      // Flits are four beats long, so no header is marked right after another
      if (last_bind) pk_fields_take = 1'b0;

      // Header beat of the flit marked in the cycle before, which the packer
      // drops at a stop, and INIT flits, which bind no fields. The PHY
      // refuses a beat at an edge with the link down.
      phy_tx_flit_start = start_now || (last_bind && !start_off &&
          !(stop_pct > 0 && ($urandom % 1000) < stop_pct)) ||
          (init_start_pct > 0 && ($urandom % 1000) < init_start_pct);
    end
    last_bind = pk_fields_take;
    lk_flush  = flush_now;
    flush_now = 1'b0;
    if (($urandom % 1000) < init_pct) want_state = (want_state == LK_ACTIVE) ? LK_INIT : LK_ACTIVE;
    lk_state = want_state;

    phy_link_up = !link_down_now && !(fall_pct > 0 && ($urandom % 1000) < fall_pct);
    lk_cfg_credit_limit = want_limit;
    lk_cfg_coal_bound = want_bound;
    lk_cfg_refresh = want_refresh;
    if (($urandom % 100) < ack_pct) rc_ack_local = rc_ack_local + 10'd1;

    // Packer: new cells only against available credit
    pk_sent_valid = 1'b0;
    if (($urandom % 100) < send_pct) begin
      int c;
      c = $urandom % CLASSES;
      if (avail_of(c) > 0) begin
        pk_sent_valid = 1'b1;
        pk_sent_class = c[2:0];
        pk_sent_cells = 3'(1 + $urandom % ((avail_of(c) < 4) ? avail_of(c) : 4));
      end
    end

    // Far end: return credit for cells it has been sent
    rc_cred_valid = ($urandom % 100) < cred_pct;
    if (rc_cred_valid) begin
      for (int e = 0; e < 2; e++) begin
        int c;
        int gap;
        c   = $urandom % CLASSES;
        gap = mod(m_ledger_sent[c] - far_total[c]);
        if (gap > 0) far_total[c] = mod(far_total[c] + 1 + $urandom % gap);
        rc_cred_field[16*e+:16] = {($urandom % 10) != 0, c[2:0], far_total[c][11:0]};
      end
    end

    if (rst_n) begin
      check_outputs();
      if (m_bound && !took()) dropped++;
      if (m_bound && phy_tx_flit_start && !phy_link_up) refused++;
      if (took() && !lk_flush) begin
        takes++;
        for (int c = 0; c < CLASSES; c++) since_sent[c]++;
        since_sent[b_cred0[14:12]] = 0;
        since_sent[b_cred1[14:12]] = 0;
        for (int c = 0; c < CLASSES; c++)
        if (since_sent[c] >= 8) fail($sformatf("class %0d not sent in eight takes", c));
      end
      for (int c = 0; c < CLASSES; c++) if (avail_of(c) == 0 && limit_of(c) != 0) clamped++;
      begin
        bit bind_now;
        logic [15:0] cred0_now;
        logic [15:0] cred1_now;
        int ack_now;
        bit nak_now;
        bit dup_now;
        bind_now  = pk_fields_take && !lk_flush;
        cred0_now = entry(m_rotate);
        cred1_now = want_cred1();
        ack_now   = m_ack;
        nak_now   = m_nak && !rc_nak_req;
        dup_now   = m_dup && !rc_dup;
        model_step();
        m_bound = bind_now;
        if (pk_fields_take) begin
          b_cred0 = cred0_now;
          b_cred1 = cred1_now;
          b_ack   = ack_now;
          b_nak   = nak_now;
          b_dup   = dup_now;
        end
      end

      // Restart the eight-take guarantee with the totals at a flush
      if (lk_flush) for (int c = 0; c < CLASSES; c++) begin
        far_total[c]  = 0;
        since_sent[c] = 0;
      end
    end
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic stimulus(int rel, logic [7:0] mask, int tmin, int tmax, int nak, int ack, int send,
                          int cred, int init);
    release_pct  = rel;
    release_mask = mask;
    take_min     = tmin;
    take_max     = tmax;
    take_off     = 1'b0;
    nak_pct      = nak;
    ack_pct      = ack;
    send_pct     = send;
    cred_pct     = cred;
    init_pct     = init;
    fall_pct     = 0;
    stop_pct     = 0;
    init_start_pct = 0;
    start_off    = 1'b0;
    start_now    = 1'b0;
  endtask

  task automatic quiet();
    stimulus(0, 8'hFF, 4, 4, 0, 0, 0, 0, 0);
    take_off   = 1'b1;
    want_state = LK_ACTIVE;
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

  // Wait for a take with every total sent and the ack sent
  task automatic settle();
    quiet();
    take_off  = 1'b0;
    take_min  = 3;
    take_max  = 3;
    take_wait = 0;
    run(40);
    quiet();
    run(2);
  endtask

  initial begin
    int seed_value;
    int t0;
    int seen;
    int value5;
    int found;

    if ($value$plusargs("seed=%d", seed_value)) void'($urandom(seed_value));
    for (int c = 0; c < CLASSES; c++) want_limit[c*11+:11] = 11'd128;
    model_reset();
    stimulus(50, 8'hFF, 3, 12, 5, 20, 40, 20, 0);

    begin_case("inputs in the first cycle after reset");
    repeat (3) @(negedge clk);
    reset_now = 1'b1;
    run(300);
    if (first_after_reset != 1) fail("reset not applied");
    end_case("inputs in the first cycle after reset");

    begin_case("random traffic against the model");
    stimulus(50, 8'hFF, 3, 12, 5, 20, 40, 30, 2);
    run(8000);
    end_case("random traffic against the model");

    begin_case("rotation over many takes");
    stimulus(90, 8'h0F, 3, 3, 0, 10, 30, 30, 0);
    run(4000);
    $display("  %0d takes so far", takes);
    end_case("rotation over many takes");

    begin_case("starved class whose only update is lost");
    settle();
    // Classes 0 to 3 keep changing while class 5 changes once
    stimulus(100, 8'h0F, 3, 3, 0, 0, 0, 0, 0);
    take_off = 1'b1;
    run(5);
    release_mask = 8'h20;
    run(1);
    value5 = m_total[5];
    release_mask = 8'h0F;
    // Drop the take that carries class 5
    take_off = 1'b0;
    found = 0;
    seen = 0;
    for (int i = 0; i < 400 && seen == 0; i++) begin
      step();
      if (pk_fields_take && (co_cred0[14:12] == 3'd5 || co_cred1[14:12] == 3'd5)) begin
        if (found == 0) begin
          found = takes;
          $display("  class 5 total %0d lost at take %0d", value5, takes);
        end else if (int'(co_cred0[11:0]) == value5 && co_cred0[14:12] == 3'd5 ||
                     int'(co_cred1[11:0]) == value5 && co_cred1[14:12] == 3'd5) begin
          seen = takes;
        end
      end
    end
    if (seen == 0) fail("class 5 total never sent again");
    else if (seen - found > 8) fail($sformatf("class 5 sent again after %0d takes", seen - found));
    else $display("  class 5 total sent again %0d takes later", seen - found);
    end_case("starved class whose only update is lost");

    begin_case("coalescing bound and refresh timing");
    for (int b = 0; b < 4; b++) begin
      settle();
      want_bound   = 16'(b * 7);
      want_refresh = 16'hFFFF;
      release_mask = 8'h01;
      release_pct  = 100;
      run(1);
      t0 = cycle;
      release_pct = 0;
      while (!co_ctrl_req && cycle - t0 < 200) run(1);
      $display("  bound %0d: request %0d cycles after the release", want_bound, cycle - t0);
      if (cycle - t0 != want_bound + 1) fail("coalescing request at the wrong cycle");
      pk_fields_take = 1'b0;
    end
    for (int b = 0; b < 4; b++) begin
      settle();
      want_bound   = 16'(b * 7 + 1);
      want_refresh = 16'hFFFF;
      ack_pct      = 100;
      run(1);
      t0 = cycle;
      ack_pct = 0;
      while (!co_ctrl_req && cycle - t0 < 200) run(1);
      $display("  bound %0d: request %0d cycles after the ack advance", want_bound, cycle - t0);
      if (cycle - t0 != want_bound + 1) fail("ack coalescing request at the wrong cycle");
    end
    for (int r = 1; r < 4; r++) begin
      settle();
      want_bound = 16'hFFFF;
      want_refresh = 16'(r * 20);
      take_off = 1'b0;
      take_min = 1000;
      take_max = 1000;
      take_wait = 0;
      // Bind, then the accept that takes the fields
      run(2);
      t0 = cycle;
      while (!co_ctrl_req && cycle - t0 < 200) run(1);
      $display("  refresh %0d: request %0d cycles after the take", want_refresh, cycle - t0);
      if (cycle - t0 != want_refresh + 1) fail("refresh request at the wrong cycle");
    end
    want_bound   = 16'd8;
    want_refresh = 16'd64;
    end_case("coalescing bound and refresh timing");

    begin_case("class carried while it changes again");
    for (int i = 0; i < 8; i++) begin
      int a;
      int b;
      settle();
      a = (m_rotate + 3 + i % 3) % CLASSES;
      b = (m_rotate + 6 - i % 2) % CLASSES;
      // Class b changes before class a
      release_pct  = 100;
      release_mask = 8'h01 << b;
      step();
      release_mask = 8'h01 << a;
      step();
      release_pct = 0;
      run(2);
      if (co_cred1[14:12] != b)
        fail($sformatf("entry 1 carries class %0d, not %0d", co_cred1[14:12], b));
      // A take carries class b while it changes again
      release_pct  = 100;
      release_mask = 8'h01 << b;
      take_now     = 1'b1;
      step();
      take_now    = 1'b0;
      step();
      release_pct = 0;
      run(1);
      if (co_cred1[14:12] != a)
        fail($sformatf("after the take entry 1 carries class %0d, not the older class %0d",
                       co_cred1[14:12], a));
    end
    end_case("class carried while it changes again");

    begin_case("several totals due together");
    for (int b = 0; b < 2; b++) begin
      int bound;
      int rel[CLASSES];
      int value[CLASSES];
      int carried_at[CLASSES];
      int countdown;
      int last_take;
      int left;
      int more_cycles;
      settle();
      bound = (b == 0) ? 39 : 64;
      want_bound = 16'(bound);
      want_refresh = 16'hFFFF;
      run(2);
      for (int c = 0; c < CLASSES; c++) begin
        rel[c] = -1;
        carried_at[c] = -1;
      end

      // Release classes 2 to 5 within six cycles
      for (int k = 0; k < 6; k++) begin
        release_pct  = (k == 2 || k == 4) ? 0 : 100;
        release_mask = 8'h04 << ((k < 2) ? k : k / 2 + 1);
        step();
        if (rb_release_valid) begin
          rel[rb_release_class]   = cycle;
          value[rb_release_class] = m_total[rb_release_class];
        end
      end
      release_pct = 0;

      // Stand in for the packer: take the fields three cycles after a
      // request seen three or more cycles after the last take. A total that
      // has waited the bound must keep the request up until a flit carries it.
      countdown = 0;
      last_take = cycle;
      left = 4;
      more_cycles = 0;
      for (int i = 0; i < bound + 200 && left > 0; i++) begin
        if (co_ctrl_more) more_cycles++;
        for (int c = 2; c < 6; c++) begin
          if (carried_at[c] < 0 && cycle - rel[c] >= bound + 1 && !co_ctrl_req)
            fail($sformatf("class %0d has waited %0d cycles without a request", c, cycle - rel[c]));
        end
        take_now = 1'b0;
        if (countdown > 0) begin
          countdown--;
          take_now = (countdown == 0);
        end else if (co_ctrl_req && cycle - last_take >= 3) countdown = 3;
        step();
        if (pk_fields_take) begin
          last_take = cycle;
          for (int c = 2; c < 6; c++) begin
            if (carried_at[c] < 0 && ((co_cred0[14:12] == c && co_cred0[11:0] == value[c]) ||
                                      (co_cred1[14:12] == c && co_cred1[11:0] == value[c]))) begin
              carried_at[c] = cycle;
              left--;
            end
          end
        end
      end
      take_now = 1'b0;
      $display("  bound %0d: a further control flit asked for in %0d cycles", bound, more_cycles);
      if (more_cycles == 0) fail("four due totals never asked for a further control flit");
      for (int c = 2; c < 6; c++) begin
        if (carried_at[c] < 0) fail($sformatf("class %0d total never carried", c));
        else
          $display("  bound %0d: class %0d carried %0d cycles after its release", bound, c,
                   carried_at[c] - rel[c]);
      end
    end
    want_bound   = 16'd8;
    want_refresh = 16'd64;
    end_case("several totals due together");

    begin_case("header beat refused at the edge, dropped, or an INIT flit");
    for (int k = 0; k < 9; k++) begin
      int cls;
      int rot;
      logic [15:0] cred0;
      logic [15:0] cred1;
      logic [9:0] ack;
      settle();
      want_bound   = 16'd4;
      want_refresh = 16'hFFFF;

      // Leave a changed total outside entry 0, a NAK, a duplicate and an ack
      // advance pending
      rot = int'(co_cred0[14:12]);
      cls = (rot + 2 + k % 5) % CLASSES;
      release_pct = 100;
      release_mask = 8'h01 << cls;
      nak_pct = 1000;
      ack_pct = 100;
      step();
      quiet();
      run(6);
      @(posedge clk);
      #1;
      cred0 = co_cred0;
      cred1 = co_cred1;
      ack = co_ack_seq;
      if (co_cred1[14:12] != cls || !co_nak || !co_ctrl_req || !u_dut.dup_owed)
        fail($sformatf("setup: entry 1 class %0d, NAK %0d, request %0d, duplicate %0d",
                       co_cred1[14:12], co_nak, co_ctrl_req, u_dut.dup_owed));

      // Bind the fields with the link up. Then the PHY refuses the header
      // beat at an edge with the link down, or the packer drops the header,
      // or only an INIT flit starts, which binds nothing.
      if (k % 3 != 2) take_now = 1'b1;
      step();
      take_now = 1'b0;
      if (k % 3 == 0) link_down_now = 1'b1;
      if (k % 3 == 1) start_off = 1'b1;
      if (k % 3 == 2) start_now = 1'b1;
      step();
      link_down_now = 1'b0;
      start_off = 1'b0;
      start_now = 1'b0;
      @(posedge clk);
      #1;
      if (co_cred0 != cred0 || co_cred1 != cred1)
        fail($sformatf("fields %h %h after a header beat not sent, expected %h %h unchanged",
                       co_cred1, co_cred0, cred1, cred0));
      if (!co_nak) fail("NAK cleared by a header beat not sent");
      if (!u_dut.dup_owed) fail("owed ack cleared by a header beat not sent");
      if (u_dut.ack_sent == ack) fail("ack marked sent by a header beat not sent");
      if (!u_dut.pending[cls]) fail($sformatf("class %0d total taken by a header beat not sent", cls));
      if (!co_ctrl_req) fail("control request dropped after a header beat not sent");

      // The next header beat that the PHY accepts takes the same fields
      take_now = 1'b1;
      step();
      take_now = 1'b0;
      step();
      @(posedge clk);
      #1;
      if (co_cred0[14:12] != 3'((rot + 1) % CLASSES))
        fail($sformatf("entry 0 class %0d after the take, expected %0d", co_cred0[14:12],
                       (rot + 1) % CLASSES));
      if (co_nak || u_dut.dup_owed || u_dut.ack_sent != ack || u_dut.pending[cls])
        fail("take left the NAK, the duplicate, the ack or the total pending");
    end
    want_bound   = 16'd8;
    want_refresh = 16'd64;
    end_case("header beat refused at the edge, dropped, or an INIT flit");

    begin_case("take applies the fields bound a cycle before the accept");
    for (int k = 0; k < 6; k++) begin
      int cls;
      logic [15:0] cred1;
      logic [9:0] ack;
      settle();
      want_bound   = 16'd4;
      want_refresh = 16'hFFFF;
      cls = (int'(co_cred0[14:12]) + 2 + k % 5) % CLASSES;
      release_pct = 100;
      release_mask = 8'h01 << cls;
      step();
      quiet();
      run(6);
      @(posedge clk);
      #1;
      cred1 = co_cred1;
      ack = co_ack_seq;
      if (co_cred1[14:12] != cls || co_nak || u_dut.dup_owed)
        fail($sformatf("setup: entry 1 class %0d, NAK %0d, duplicate %0d", co_cred1[14:12],
                       co_nak, u_dut.dup_owed));

      // In the bind cycle the class changes again, the ack moves and a NAK
      // and a duplicate arrive, all after the header was formed
      take_now = 1'b1;
      release_pct = 100;
      release_mask = 8'h01 << cls;
      ack_pct = 100;
      nak_pct = 1000;
      step();
      take_now = 1'b0;
      quiet();
      step();
      @(posedge clk);
      #1;
      if (int'(u_dut.sent[cls*12+:12]) != int'(cred1[11:0]))
        fail($sformatf("class %0d marked sent at %0d, the header carried %0d", cls,
                       u_dut.sent[cls*12+:12], cred1[11:0]));
      if (!u_dut.pending[cls]) fail($sformatf("class %0d change after the bind taken", cls));
      if (u_dut.ack_sent != ack)
        fail($sformatf("ack marked sent %0d, the header carried %0d", u_dut.ack_sent, ack));
      if (!co_nak) fail("NAK requested after the bind cleared by the take");
      if (!u_dut.dup_owed) fail("duplicate after the bind cleared by the take");
    end
    want_bound   = 16'd8;
    want_refresh = 16'd64;
    end_case("take applies the fields bound a cycle before the accept");

    begin_case("random traffic with link falls and stops");
    stimulus(50, 8'hFF, 3, 12, 5, 20, 40, 30, 2);
    fall_pct = 40;
    stop_pct = 20;
    init_start_pct = 20;
    dropped  = 0;
    refused  = 0;
    run(8000);
    $display("  %0d bound headers not taken, %0d of them refused at the edge", dropped, refused);
    if (refused == 0 || dropped == refused) fail("no header beat refused or no header dropped");
    end_case("random traffic with link falls and stops");

    begin_case("NAK handling");
    for (int i = 0; i < 20; i++) begin
      quiet();
      nak_pct = 1000;
      run(1);
      nak_pct = 0;
      run(1);
      if (!co_nak || !co_ctrl_req) fail("NAK not pending at once");
      run($urandom % 20);
      if (!co_nak) fail("NAK cleared without a take");
      take_off  = 1'b0;
      take_min  = 50;
      take_max  = 50;
      take_wait = 0;
      run(3);
      if (co_nak) fail("NAK kept after a take");
    end
    stimulus(50, 8'hFF, 3, 12, 50, 20, 40, 30, 2);
    run(2000);
    end_case("NAK handling");

    begin_case("ledger bounds and clamping");
    stimulus(50, 8'hFF, 3, 12, 5, 20, 90, 10, 0);
    run(2000);
    // Lower the limit below what is outstanding, then restore it
    for (int c = 0; c < CLASSES; c++) want_limit[c*11+:11] = 11'(c * 3);
    clamped = 0;
    run(500);
    if (clamped == 0) fail("credit never clamped at zero");
    for (int c = 0; c < CLASSES; c++) want_limit[c*11+:11] = 11'd1024;
    flush_now = 1'b1;
    run(1500);
    end_case("ledger bounds and clamping");

    begin_case("flush under traffic");
    for (int c = 0; c < CLASSES; c++) want_limit[c*11+:11] = 11'(1 + $urandom % 1024);
    flush_now = 1'b1;
    stimulus(60, 8'hFF, 3, 12, 5, 20, 60, 30, 2);
    for (int i = 0; i < 20; i++) begin
      run(50 + $urandom % 200);
      flush_now = 1'b1;
    end
    run(200);
    end_case("flush under traffic");

    begin_case("reset in mid-traffic");
    for (int i = 0; i < 5; i++) begin
      run(100 + $urandom % 300);
      reset_now = 1'b1;
    end
    run(300);
    if (first_after_reset != 6) fail("reset count wrong");
    end_case("reset in mid-traffic");

    $display("%0d takes", takes);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("coal unit test FAIL");
    else $display("coal unit test PASS");
    $finish;
  end

endmodule
