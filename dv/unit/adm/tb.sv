// Admission unit test

`timescale 1ns / 1ps

module tb;

  localparam int CLASSES = 8;
  localparam int LOSSLESS = 6;
  localparam int CELL_W = 11;
  localparam int POOL = 2048;

  logic clk = 0;
  always #1 clk = ~clk;

  logic                        rst_n;
  logic                        s_axis_tvalid;
  logic                        s_axis_tready;
  logic [               511:0] s_axis_tdata;
  logic [                 2:0] s_axis_tid;
  logic                        s_axis_tlast;
  logic                        die_credit_valid;
  logic [                 2:0] die_credit_class;
  logic [                95:0] lk_cfg_min;
  logic [                23:0] lk_cfg_alpha;
  logic [                95:0] lk_cfg_cap;
  logic [                11:0] lk_cfg_be_max;
  logic                        pk_deq_valid;
  logic [                 2:0] pk_deq_class;
  logic [                 2:0] pk_deq_count;
  logic                        pk_rd_valid;
  logic [          CELL_W-1:0] pk_rd_cell;
  logic                        pk_free_valid;
  logic [          CELL_W-1:0] pk_free_cell;
  logic [                 2:0] pk_free_class;
  logic [                 3:0] rp_free_valid;
  logic [        4*CELL_W-1:0] rp_free_cell;
  logic [                 2:0] rp_free_class;
  logic [                31:0] adm_q_count;
  logic [CLASSES*4*CELL_W-1:0] adm_q_cell;
  logic [                31:0] adm_q_eop;
  logic [               511:0] adm_rd_data;
  logic                        adm_be_drop;
  logic                        adm_oversize;
  logic                        adm_credit_err;

  pal_adm u_adm (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tid      (s_axis_tid),
      .s_axis_tlast    (s_axis_tlast),
      .die_credit_valid(die_credit_valid),
      .die_credit_class(die_credit_class),
      .lk_cfg_min      (lk_cfg_min),
      .lk_cfg_alpha    (lk_cfg_alpha),
      .lk_cfg_cap      (lk_cfg_cap),
      .lk_cfg_be_max   (lk_cfg_be_max),
      .pk_deq_valid    (pk_deq_valid),
      .pk_deq_class    (pk_deq_class),
      .pk_deq_count    (pk_deq_count),
      .pk_rd_valid     (pk_rd_valid),
      .pk_rd_cell      (pk_rd_cell),
      .pk_free_valid   (pk_free_valid),
      .pk_free_cell    (pk_free_cell),
      .pk_free_class   (pk_free_class),
      .rp_free_valid   (rp_free_valid),
      .rp_free_cell    (rp_free_cell),
      .rp_free_class   (rp_free_class),
      .adm_q_count     (adm_q_count),
      .adm_q_cell      (adm_q_cell),
      .adm_q_eop       (adm_q_eop),
      .adm_rd_data     (adm_rd_data),
      .adm_be_drop     (adm_be_drop),
      .adm_oversize    (adm_oversize),
      .adm_credit_err  (adm_credit_err)
  );

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("adm: %s at cycle %0d", what, cycle);
    end
  endtask

  // Cell contents follow from class, packet and beat, so nothing is stored
  function automatic logic [511:0] cell_data(int c, int pkt, int beat);
    logic [511:0] d;
    logic [ 31:0] h;
    h = 32'h9E3779B9 * (c + 1) ^ (pkt * 32'h85EBCA6B) ^ (beat * 32'hC2B2AE35);
    d[31:0] = c;
    d[63:32] = pkt;
    d[95:64] = beat;
    for (int i = 3; i < 16; i++) begin
      h = h ^ (h << 13);
      h = h ^ (h >> 17);
      h = h ^ (h << 5);
      d[32*i+:32] = h;
    end
    return d;
  endfunction

  // Die side source, one packet stream per class
  int         src_pkt       [CLASSES];
  int         src_beat      [CLASSES];
  int         src_len       [CLASSES];
  int         src_rate      [CLASSES];
  int         src_max_len   [CLASSES];
  int         die_credits   [CLASSES];
  bit         src_uncredited[CLASSES];
  int         gap_rate;
  bit         src_hold;
  int         beats_in      [CLASSES];
  int         credit_total  [CLASSES];
  bit         beat_pending;
  int         pending_class;

  // Expected delivery per class
  int         exp_pkt       [CLASSES] [$];
  int         exp_len       [CLASSES] [$];
  int         exp_limit     [CLASSES] [$];
  int         next_beat     [CLASSES];
  int         drops_seen;
  int         cuts_seen;
  int         drops_counted;
  int         cuts_counted;
  int         credit_errs;
  int         delivered     [CLASSES];

  // Credits the die holds, and the credit errors they imply, judged at the
  // edge of each transfer with a credit sampled at that edge counted
  int         die_held      [CLASSES];
  int         exp_credit_errs;

  // Packer model
  bit         pk_run;
  logic [7:0] pk_mask;
  int         pk_rate;
  int         pk_mode;
  int         pk_focus;
  int         pk_wait;
  int         last_deq;
  int         deq_short;
  int         deq_loaded;
  int         rd_cell_q     [      $];
  int         rd_class_q    [      $];
  bit         rd_eop_q      [      $];
  int         fly_cell      [      $];
  int         fly_class     [      $];
  bit         fly_eop       [      $];
  int         fly_due       [      $];
  int         free_cell_q   [      $];
  int         free_class_q  [      $];
  int         free_due_q    [      $];
  int         free_delay;
  bit         deq_pending;

  task automatic reset_models();
    for (int c = 0; c < CLASSES; c++) begin
      src_pkt[c] = 0;
      src_beat[c] = 0;
      src_len[c] = 0;
      die_credits[c] = 0;
      die_held[c] = 0;
      exp_pkt[c].delete();
      exp_len[c].delete();
      exp_limit[c].delete();
      next_beat[c] = 0;
    end
    beat_pending = 0;
    exp_credit_errs = 0;
    rd_cell_q.delete();
    rd_class_q.delete();
    rd_eop_q.delete();
    fly_cell.delete();
    fly_class.delete();
    fly_eop.delete();
    fly_due.delete();
    free_cell_q.delete();
    free_class_q.delete();
    free_due_q.delete();
    last_deq = -1;
    deq_pending = 0;
  endtask

  function automatic int be_limit();
    return lk_cfg_be_max == 0 ? 1 : int'(lk_cfg_be_max);
  endfunction

  // Start the next beat of a class
  task automatic present(int c);
    if (src_beat[c] == 0) src_len[c] = $urandom_range(src_max_len[c] - 1) + 1;
    s_axis_tvalid <= 1'b1;
    s_axis_tid <= c[2:0];
    s_axis_tdata <= cell_data(c, src_pkt[c], src_beat[c]);
    s_axis_tlast <= (src_beat[c] == src_len[c] - 1);
    beat_pending  = 1;
    pending_class = c;
    if (c < LOSSLESS && die_credits[c] > 0) die_credits[c]--;
  endtask

  // A delivered cell must be the next one its class is owed
  task automatic take_delivery(int c, logic [511:0] data, bit eop);
    int pkt = data[63:32];
    int beat = data[95:64];
    check(data[31:0] == c, $sformatf("class %0d got a cell of class %0d", c, data[31:0]));
    if (c >= LOSSLESS) begin
      while (exp_pkt[c].size() > 0 && exp_pkt[c][0] != pkt && next_beat[c] == 0) begin
        drops_seen++;
        void'(exp_pkt[c].pop_front());
        void'(exp_len[c].pop_front());
        void'(exp_limit[c].pop_front());
      end
    end
    if (exp_pkt[c].size() == 0) begin
      check(0, $sformatf("class %0d delivered packet %0d beat %0d unexpectedly", c, pkt, beat));
      return;
    end
    check(pkt == exp_pkt[c][0] && beat == next_beat[c], $sformatf(
          "class %0d delivered packet %0d beat %0d, expected packet %0d beat %0d",
          c,
          pkt,
          beat,
          exp_pkt[c][0],
          next_beat[c]
          ));
    check(data === cell_data(c, pkt, beat), $sformatf("class %0d cell data corrupted", c));
    begin
      int last = (exp_len[c][0] < exp_limit[c][0] ? exp_len[c][0] : exp_limit[c][0]) - 1;
      check(eop == (beat == last), $sformatf(
            "class %0d packet %0d beat %0d EOP %0d", c, pkt, beat, eop));
      if (beat == last) begin
        if (exp_len[c][0] > exp_limit[c][0]) cuts_seen++;
        void'(exp_pkt[c].pop_front());
        void'(exp_len[c].pop_front());
        void'(exp_limit[c].pop_front());
        next_beat[c] = 0;
      end else begin
        next_beat[c]++;
      end
    end
    delivered[c]++;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
      pk_deq_valid  <= 1'b0;
      pk_rd_valid   <= 1'b0;
      pk_free_valid <= 1'b0;
      rp_free_valid <= '0;
    end else begin
      // Die credits and counted events
      if (die_credit_valid) begin
        die_credits[die_credit_class]++;
        die_held[die_credit_class]++;
        credit_total[die_credit_class]++;
      end
      if (adm_be_drop) drops_counted++;
      if (adm_oversize) cuts_counted++;
      if (adm_credit_err) credit_errs++;

      // Ingress handshake
      if (s_axis_tvalid && s_axis_tready) begin
        automatic int c = s_axis_tid;
        if (c < LOSSLESS && die_held[c] > 0) die_held[c]--;
        else if (c < LOSSLESS) exp_credit_errs++;
        if (src_beat[c] == 0) begin
          exp_pkt[c].push_back(src_pkt[c]);
          exp_len[c].push_back(src_len[c]);
          exp_limit[c].push_back(c >= LOSSLESS ? be_limit() : 1 << 30);
        end
        beats_in[c]++;
        beat_pending = 0;
        if (s_axis_tlast) begin
          src_pkt[c]++;
          src_beat[c] = 0;
        end else begin
          src_beat[c]++;
        end
      end

      // Dequeue of the cycle just ended takes the cells shown in it
      if (pk_deq_valid) begin
        for (int k = 0; k < pk_deq_count; k++) begin
          rd_cell_q.push_back(adm_q_cell[(pk_deq_class*4+k)*CELL_W+:CELL_W]);
          rd_class_q.push_back(pk_deq_class);
          rd_eop_q.push_back(adm_q_eop[pk_deq_class*4+k]);
        end
      end

      // Read issued in the cycle just ended
      if (pk_rd_valid) begin
        fly_due.push_back(cycle + 3);
      end

      // Read data
      if (fly_due.size() > 0 && fly_due[0] == cycle) begin
        take_delivery(fly_class[0], adm_rd_data, fly_eop[0]);
        free_cell_q.push_back(fly_cell[0]);
        free_class_q.push_back(fly_class[0]);
        free_due_q.push_back(cycle + $urandom_range(free_delay));
        void'(fly_due.pop_front());
        void'(fly_cell.pop_front());
        void'(fly_class.pop_front());
        void'(fly_eop.pop_front());
      end

      drive_ingress();
      drive_packer();
    end
  end

  task automatic drive_ingress();
    int choices[$];
    if (beat_pending) return;
    s_axis_tvalid <= 1'b0;
    if ($urandom_range(99) < gap_rate) return;
    for (int c = 0; c < CLASSES; c++) begin
      bit allowed = (src_rate[c] > 0) && ($urandom_range(99) < src_rate[c]);
      if (src_hold && src_beat[c] == 0) allowed = 0;
      // A lossless class sends only against a credit unless told otherwise
      if (c < LOSSLESS && die_credits[c] == 0 && !src_uncredited[c]) allowed = 0;
      // Keep a started packet going ahead of new ones
      if (src_beat[c] != 0 && c < LOSSLESS && die_credits[c] == 0 && !src_uncredited[c])
        allowed = 0;
      if (allowed) choices.push_back(c);
    end
    if (choices.size() > 0) present(choices[$urandom_range(choices.size()-1)]);
  endtask

  task automatic drive_packer();
    pk_deq_valid  <= 1'b0;
    pk_rd_valid   <= 1'b0;
    pk_free_valid <= 1'b0;
    rp_free_valid <= '0;

    // Dequeue from the head caches as the packer would
    if (pk_run) begin
      int c = -1;
      if (pk_mode == 0) begin
        if ($urandom_range(99) < pk_rate) begin
          int start = $urandom_range(CLASSES - 1);
          for (int i = 0; i < CLASSES; i++) begin
            int k = (start + i) % CLASSES;
            if (k != last_deq && pk_mask[k] && adm_q_count[k*4+:4] != 0) begin
              c = k;
              break;
            end
          end
        end
      end else begin
        // Loaded: four cells every four cycles
        pk_wait++;
        if (pk_wait >= 4) begin
          pk_wait = 0;
          c = (pk_mode == 1) ? pk_focus : (last_deq + 1 + CLASSES) % CLASSES;
          if (beats_in[c] - delivered[c] - rd_cell_q.size() - fly_cell.size() >= 16) begin
            deq_loaded++;
            if (adm_q_count[c*4+:4] < 4) begin
              deq_short++;
              check(0, $sformatf(
                    "class %0d head cache has %0d cells under load", c, adm_q_count[c*4+:4]));
            end
          end
          if (adm_q_count[c*4+:4] == 0) c = -1;
        end
      end
      if (c >= 0) begin
        int most = adm_q_count[c*4+:4] < 4 ? adm_q_count[c*4+:4] : 4;
        pk_deq_valid <= 1'b1;
        pk_deq_class <= c[2:0];
        pk_deq_count <= (pk_mode == 0) ? 3'($urandom_range(most - 1) + 1) : 3'(most);
        last_deq = c;
      end else begin
        last_deq = -1;
      end
    end

    // One read per cycle
    if (rd_cell_q.size() > 0) begin
      pk_rd_valid <= 1'b1;
      pk_rd_cell  <= rd_cell_q[0][CELL_W-1:0];
      fly_cell.push_back(rd_cell_q[0]);
      fly_class.push_back(rd_class_q[0]);
      fly_eop.push_back(rd_eop_q[0]);
      void'(rd_cell_q.pop_front());
      void'(rd_class_q.pop_front());
      void'(rd_eop_q.pop_front());
    end

    // Frees: up to four of one class from the replay side, one from the packer
    if (free_cell_q.size() > 0 && free_due_q[0] <= cycle) begin
      int c = free_class_q[0];
      int n = 0;
      rp_free_class <= c[2:0];
      while (n < 4 && free_cell_q.size() > 0 && free_due_q[0] <= cycle && free_class_q[0] == c) begin
        rp_free_valid[n] <= 1'b1;
        rp_free_cell[n*CELL_W+:CELL_W] <= free_cell_q[0][CELL_W-1:0];
        void'(free_cell_q.pop_front());
        void'(free_class_q.pop_front());
        void'(free_due_q.pop_front());
        n++;
      end
      if (free_cell_q.size() > 0 && free_due_q[0] <= cycle && $urandom_range(1) == 0) begin
        pk_free_valid <= 1'b1;
        pk_free_cell  <= free_cell_q[0][CELL_W-1:0];
        pk_free_class <= free_class_q[0][2:0];
        void'(free_cell_q.pop_front());
        void'(free_class_q.pop_front());
        void'(free_due_q.pop_front());
      end
    end
  endtask

  // Phase changes happen away from the clock edge
  task automatic cycles(int n);
    repeat (n) @(posedge clk);
    @(negedge clk);
  endtask

  // Minimums change one class per cycle, as register writes do
  task automatic set_min(int c, int v);
    @(negedge clk);
    lk_cfg_min[c*12+:12] = v[11:0];
  endtask

  task automatic set_alpha(int c, int v);
    @(negedge clk);
    lk_cfg_alpha[c*3+:3] = v[2:0];
  endtask

  function automatic int class_usage(int c);
    return u_adm.u_pal_adm_chk.held[c] + die_credits[c];
  endfunction

  // Wait for a class to hold at least n cells, counting credits at the die
  task automatic wait_usage(int c, int n, int limit, string what);
    int t0 = cycle;
    while (class_usage(c) < n && cycle - t0 < limit) @(negedge clk);
    $display("adm: %s: class %0d holds %0d cells after %0d cycles", what, c, class_usage(c),
             cycle - t0);
    check(class_usage(c) >= n, $sformatf(
          "%s: class %0d reached %0d of %0d cells", what, c, class_usage(c), n));
  endtask

  function automatic bit src_idle(int c);
    return src_beat[c] == 0 && !(beat_pending && pending_class == c);
  endfunction

  // Stop the sources at packet ends and let the packer empty the store
  task automatic drain(int cycles);
    src_hold = 1;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    for (int c = 0; c < CLASSES; c++) begin
      check(src_idle(c), $sformatf("class %0d source still inside a packet after the drain", c));
      src_rate[c] = 0;
    end
    src_hold = 0;
  endtask

  task automatic settle_drops();
    // Packets never delivered after a drain were dropped whole
    for (int c = LOSSLESS; c < CLASSES; c++) begin
      if (next_beat[c] == 0) begin
        drops_seen += exp_pkt[c].size();
        exp_pkt[c].delete();
        exp_len[c].delete();
        exp_limit[c].delete();
      end
    end
  endtask

  task automatic check_drained(string phase);
    for (int c = 0; c < CLASSES; c++) begin
      check(exp_pkt[c].size() == 0 && next_beat[c] == 0, $sformatf(
            "%s: class %0d still owes %0d packets (next beat %0d, source beat %0d, %0d credits, %0d cached)",
            phase,
            c,
            exp_pkt[c].size(),
            next_beat[c],
            src_beat[c],
            die_credits[c],
            adm_q_count[c*4+:4]
            ));
    end
    check(drops_seen == drops_counted, $sformatf(
          "%s: %0d packets dropped, %0d drop events", phase, drops_seen, drops_counted));
    check(cuts_seen == cuts_counted, $sformatf(
          "%s: %0d packets cut, %0d oversize events", phase, cuts_seen, cuts_counted));
    check(credit_errs == exp_credit_errs, $sformatf(
          "%s: %0d credit errors, the die's credits give %0d", phase, credit_errs, exp_credit_errs));
    check(u_adm.store_free_count == POOL - u_adm.u_pal_adm_chk.held_total,
          "free count after drain");
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 0;
    s_axis_tvalid = 0;
    pk_deq_valid = 0;
    pk_rd_valid = 0;
    pk_free_valid = 0;
    rp_free_valid = 0;
    reset_models();
    drops_seen = 0;
    cuts_seen = 0;
    drops_counted = 0;
    cuts_counted = 0;
    credit_errs = 0;
    repeat (2) @(negedge clk);
    rst_n = 1;
  endtask

  initial begin
    void'($urandom(7));
    rst_n = 0;
    s_axis_tvalid = 0;
    s_axis_tdata = '0;
    s_axis_tid = 0;
    s_axis_tlast = 0;
    pk_deq_valid = 0;
    pk_deq_class = 0;
    pk_deq_count = 0;
    pk_rd_valid = 0;
    pk_rd_cell = 0;
    pk_free_valid = 0;
    pk_free_cell = 0;
    pk_free_class = 0;
    rp_free_valid = 0;
    rp_free_cell = 0;
    rp_free_class = 0;
    for (int c = 0; c < CLASSES; c++) begin
      lk_cfg_min[c*12+:12] = 12'd64;
      lk_cfg_alpha[c*3+:3] = 3'd3;
      lk_cfg_cap[c*12+:12] = 12'd64;
      src_rate[c] = 0;
      src_max_len[c] = 8;
      src_uncredited[c] = 0;
      beats_in[c] = 0;
      credit_total[c] = 0;
      delivered[c] = 0;
    end
    lk_cfg_be_max = 12'd32;
    gap_rate = 20;
    src_hold = 0;
    pk_run = 1;
    pk_mask = 8'hFF;
    pk_rate = 80;
    pk_mode = 0;
    pk_focus = 0;
    pk_wait = 0;
    free_delay = 40;
    drops_seen = 0;
    cuts_seen = 0;
    drops_counted = 0;
    cuts_counted = 0;
    credit_errs = 0;
    deq_short = 0;
    deq_loaded = 0;
    reset_models();
    cycles(3);

    // A best-effort beat waits at the port in the first cycle after reset
    $display("adm: beat in the first cycle after reset");
    @(negedge clk);
    rst_n = 1;
    s_axis_tvalid = 1;
    s_axis_tid = 3'd6;
    s_axis_tlast = 1;
    s_axis_tdata = cell_data(6, 0, 0);
    src_len[6] = 1;
    beat_pending = 1;
    pending_class = 6;
    begin
      automatic int t0 = cycle;
      wait (adm_q_count[6*4+:4] != 0);
      $display("adm: first beat visible %0d cycles after reset", cycle - t0);
      check(cycle - t0 <= 5, "first beat after reset slow to reach the head cache");
    end
    cycles(20);

    // A lossless beat offered from E1 on transfers before its class's first
    // credit is sampled, so it counts one credit error and uses no credit
    $display("adm: lossless beat offered from the first edge after reset");
    begin
      int issued[CLASSES];
      int t_xfer;
      int t_first;
      for (int c = 0; c < CLASSES; c++) issued[c] = credit_total[c];
      do_reset();
      s_axis_tvalid = 1;
      s_axis_tid = 3'd1;
      s_axis_tlast = 1;
      s_axis_tdata = cell_data(1, 0, 0);
      src_len[1] = 1;
      beat_pending = 1;
      pending_class = 1;
      t_xfer = -1;
      t_first = -1;
      while (t_xfer < 0 || t_first < 0) begin
        @(posedge clk);
        if (s_axis_tvalid && s_axis_tready && t_xfer < 0) t_xfer = cycle;
        if (die_credit_valid && die_credit_class == 1 && t_first < 0) t_first = cycle;
      end
      $display("adm: class 1 beat transferred at edge %0d, first class 1 credit sampled at %0d",
               t_xfer, t_first);
      cycles(600);
      check(credit_errs == 1, $sformatf("%0d credit errors for the early beat", credit_errs));
      check(credit_total[1] - issued[1] == 64, $sformatf(
            "%0d class 1 credits issued after reset, the cap is 64", credit_total[1] - issued[1]));
      check(die_held[1] == 64, $sformatf("die holds %0d class 1 credits, the cap is 64",
                                         die_held[1]));
    end
    check_drained("early lossless beat");

    // Unloaded latency, ingress handshake to head cache
    $display("adm: ingress to head cache latency");
    cycles(10);
    begin
      int t0;
      int lat;
      pk_run = 0;
      @(negedge clk);
      s_axis_tvalid = 1;
      s_axis_tid = 3'd7;
      s_axis_tlast = 1;
      s_axis_tdata = cell_data(7, 0, 0);
      src_len[7] = 1;
      beat_pending = 1;
      pending_class = 7;
      @(posedge clk);
      while (!s_axis_tready) @(posedge clk);
      t0 = cycle;
      wait (adm_q_count[7*4+:4] != 0);
      @(posedge clk);
      lat = cycle - t0;
      $display("adm: beat accepted in cycle %0d is in the head cache %0d cycles later", t0, lat);
      check(lat <= 4, $sformatf("ingress to head cache took %0d cycles", lat));
      pk_run = 1;
    end
    drain(200);
    settle_drops();
    check_drained("latency");

    $display("adm: mixed traffic, credits honoured");
    for (int c = 0; c < CLASSES; c++) src_rate[c] = 40;
    src_max_len[6] = 40;
    src_max_len[7] = 40;
    cycles(6000);
    drain(1500);
    settle_drops();
    check_drained("mixed traffic");
    $display("adm: %0d drops, %0d cuts so far", drops_counted, cuts_counted);

    $display("adm: best-effort flood with the packer stalled");
    pk_run = 0;
    src_rate[6] = 100;
    src_rate[7] = 100;
    src_max_len[6] = 40;
    src_max_len[7] = 40;
    gap_rate = 0;
    cycles(3000);
    check(drops_counted > 0, "flood into a stalled packer dropped nothing");
    $display("adm: lossless class 0 at its minimum during the flood");
    begin
      automatic int start_in = beats_in[0];
      automatic int start_held = u_adm.u_pal_adm_chk.held[0];
      src_rate[0] = 100;
      cycles(400);
      $display("adm: class 0 sent %0d beats into the flooded store, its minimum is 64",
               beats_in[0] - start_in);
      check(start_held + beats_in[0] - start_in >= 64,
            "class 0 could not fill its minimum during the flood");
    end
    pk_run = 1;
    cycles(1500);

    $display("adm: minimum of class 0 raised to 1024 during the flood");
    set_min(0, 1024);
    cycles(3000);
    pk_run = 0;
    cycles(1000);
    pk_run = 1;
    cycles(2000);
    set_min(0, 64);
    gap_rate = 20;
    drain(3000);
    settle_drops();
    check_drained("flood");

    $display("adm: oversize best-effort packets");
    lk_cfg_be_max = 12'd5;
    src_max_len[6] = 12;
    src_max_len[7] = 12;
    src_rate[6] = 60;
    src_rate[7] = 60;
    cycles(3000);
    drain(1500);
    settle_drops();
    check_drained("oversize");
    check(cuts_counted > 0, "no packet was cut");
    $display("adm: %0d oversize events", cuts_counted);
    lk_cfg_be_max = 12'd32;

    $display("adm: uncredited lossless beats");
    begin
      int before_in;
      int credits_at_die;
      int before_err;
      lk_cfg_cap[2*12+:12] = 0;
      cycles(20);
      credits_at_die = die_credits[2];
      before_in = beats_in[2];
      before_err = credit_errs;
      src_uncredited[2] = 1;
      src_rate[2] = 50;
      cycles(500);
      drain(1000);
      src_uncredited[2] = 0;
      check(credit_errs - before_err == (beats_in[2] - before_in) - credits_at_die, $sformatf(
            "%0d credit errors for %0d beats against %0d credits",
            credit_errs - before_err,
            beats_in[2] - before_in,
            credits_at_die
            ));
      $display("adm: %0d credit errors", credit_errs - before_err);
      lk_cfg_cap[2*12+:12] = 64;
      settle_drops();
      check_drained("uncredited");
    end

    // A beat without credit that waits for its grant must not take a credit
    // issued to its class while it waits
    $display("adm: uncredited lossless beats while credits flow");
    begin
      automatic int err0 = credit_errs;
      automatic int exp0 = exp_credit_errs;
      gap_rate = 0;
      lk_cfg_cap[2*12+:12] = 1;
      src_uncredited[2] = 1;
      src_rate[2] = 100;
      cycles(1000);
      drain(1000);
      src_uncredited[2] = 0;
      lk_cfg_cap[2*12+:12] = 64;
      gap_rate = 20;
      $display("adm: %0d credit errors, the die's credits give %0d", credit_errs - err0,
               exp_credit_errs - exp0);
      check(credit_errs - err0 == exp_credit_errs - exp0, $sformatf(
            "%0d credit errors while credits flow, the die's credits give %0d",
            credit_errs - err0,
            exp_credit_errs - exp0
            ));
      check(exp_credit_errs > exp0, "no beat went without credit while credits flowed");
      settle_drops();
      check_drained("uncredited with credits");
    end

    $display("adm: one class loaded, four cells every four cycles");
    pk_run = 0;
    src_rate[0] = 100;
    lk_cfg_cap[0*12+:12] = 12'd512;
    set_min(0, 1024);
    gap_rate = 0;
    cycles(600);
    pk_mode  = 1;
    pk_focus = 0;
    pk_wait  = 0;
    pk_run   = 1;
    cycles(3000);
    pk_mode = 0;
    drain(5000);
    settle_drops();
    check_drained("one class loaded");
    set_min(0, 64);
    lk_cfg_cap[0*12+:12] = 12'd64;

    $display("adm: all classes loaded, four cells every four cycles");
    pk_run = 0;
    lk_cfg_be_max = 12'd64;
    for (int c = 0; c < CLASSES; c++) begin
      set_min(c, 200);
      src_rate[c] = 100;
      src_max_len[c] = 8;
    end
    cycles(1600);
    pk_mode = 2;
    pk_wait = 0;
    pk_run  = 1;
    cycles(3000);
    pk_mode = 0;
    drain(6000);
    settle_drops();
    check_drained("all classes loaded");
    $display("adm: %0d loaded dequeues, %0d short", deq_loaded, deq_short);
    for (int c = 0; c < CLASSES; c++) set_min(c, 64);
    lk_cfg_be_max = 12'd32;
    gap_rate = 20;

    $display("adm: minimum writes under traffic, frees in the same cycles");
    free_delay = 6;
    gap_rate   = 5;
    for (int c = 0; c < CLASSES; c++) src_rate[c] = 50;
    src_max_len[6] = 20;
    src_max_len[7] = 20;
    repeat (1500) begin
      automatic int c = $urandom_range(CLASSES - 1);
      set_min(c, ($urandom_range(3) == 0) ? 0 : $urandom_range(300));
      cycles($urandom_range(3));
    end
    for (int c = 0; c < CLASSES; c++) set_min(c, 64);
    drain(3000);
    settle_drops();
    check_drained("minimum writes");
    $display(
        "adm: %0d cycles with a free and a grant of one class, %0d with a free and a minimum write",
        u_adm.u_pal_adm_chk.n_free_grant, u_adm.u_pal_adm_chk.n_free_min);
    check(u_adm.u_pal_adm_chk.n_free_grant > 0, "no free met a grant of its class");
    check(u_adm.u_pal_adm_chk.n_free_min > 0, "no free met a minimum write of its class");
    check(u_adm.u_pal_adm_chk.n_grant_min > 0, "no grant met a minimum write");

    $display("adm: alpha writes under traffic, classes above their minimums");
    free_delay = 40;
    gap_rate = 0;
    pk_rate = 5;
    for (int c = 0; c < CLASSES; c++) begin
      src_rate[c] = 100;
      src_uncredited[c] = 1;
      set_min(c, 8);
    end
    repeat (1500) begin
      automatic int c = $urandom_range(CLASSES - 1);
      set_alpha(c, $urandom_range(7));
      cycles($urandom_range(3));
    end
    for (int c = 0; c < CLASSES; c++) begin
      set_alpha(c, 3);
      set_min(c, 64);
      src_uncredited[c] = 0;
    end
    pk_rate = 80;
    gap_rate = 20;
    drain(3000);
    settle_drops();
    check_drained("alpha writes");
    $display("adm: %0d grants to a class whose alpha write was in flight",
             u_adm.u_pal_adm_chk.n_grant_alpha);
    check(u_adm.u_pal_adm_chk.n_grant_alpha > 0, "no grant met an alpha write of its class");

    $display("adm: minimum of class 0 raised and lowered under a best-effort flood");
    gap_rate = 0;
    pk_mask = 8'hC0;
    src_rate[0] = 100;
    src_rate[6] = 100;
    src_rate[7] = 100;
    src_max_len[6] = 40;
    src_max_len[7] = 40;
    lk_cfg_cap[0*12+:12] = 12'd128;
    wait_usage(0, 64, 3000, "flood, minimum 64");
    set_min(0, 1024);
    wait_usage(0, 1024, 12000, "flood, minimum raised to 1024");
    set_min(0, 16);
    cycles(1500);
    set_min(0, 1536);
    wait_usage(0, 1536, 12000, "flood, minimum raised to 1536");
    set_min(0, 0);
    cycles(1500);
    set_min(0, 64);
    pk_mask = 8'hFF;
    lk_cfg_cap[0*12+:12] = 12'd64;
    gap_rate = 20;
    drain(6000);
    settle_drops();
    check_drained("minimum under flood");

    $display("adm: best-effort flood while class 0 sits at its minimum");
    set_min(0, 256);
    for (int c = 1; c < CLASSES; c++) set_min(c, 0);
    lk_cfg_alpha[6*3+:3] = 3'd7;
    lk_cfg_alpha[7*3+:3] = 3'd7;
    lk_cfg_be_max = 12'd64;
    gap_rate = 0;
    pk_mask = 8'hC0;
    pk_rate = 30;
    src_rate[0] = 100;
    src_rate[6] = 100;
    src_rate[7] = 100;
    wait_usage(0, 256, 4000, "class 0 fills its minimum");
    src_rate[0] = 0;
    begin
      automatic int pairs = u_adm.u_pal_adm_chk.n_be_pair;
      automatic int t0 = cycle;
      cycles(2000);
      // Pairs depend on where frees fall, so wait a bounded time for one
      while (u_adm.u_pal_adm_chk.n_be_pair == pairs && cycle - t0 < 8000) @(negedge clk);
      $display("adm: %0d reservations by one best-effort class right after the other in %0d cycles",
               u_adm.u_pal_adm_chk.n_be_pair - pairs, cycle - t0);
      check(u_adm.u_pal_adm_chk.n_be_pair > pairs, "no back-to-back reservations in the flood");
    end
    pk_mask = 8'hC1;
    begin
      automatic int t0 = cycle;
      while (u_adm.u_pal_adm_chk.held[0] != 0 && cycle - t0 < 4000) @(negedge clk);
      check(u_adm.u_pal_adm_chk.held[0] == 0, "class 0 did not drain");
    end
    pk_mask = 8'hC0;
    src_rate[0] = 100;
    wait_usage(0, 256, 2500, "class 0 refills its minimum against the flood");
    for (int c = 0; c < CLASSES; c++) set_min(c, 64);
    lk_cfg_alpha[6*3+:3] = 3'd3;
    lk_cfg_alpha[7*3+:3] = 3'd3;
    pk_mask = 8'hFF;
    pk_rate = 80;
    gap_rate = 20;
    drain(6000);
    settle_drops();
    check_drained("flood at the minimum");
    lk_cfg_be_max = 12'd32;

    $display("adm: reset in mid-traffic");
    for (int c = 0; c < CLASSES; c++) src_rate[c] = 60;
    src_max_len[6] = 40;
    src_max_len[7] = 40;
    cycles(1500);
    do_reset();
    for (int c = 0; c < CLASSES; c++) src_rate[c] = 60;
    cycles(3000);
    drain(2000);
    settle_drops();
    check_drained("after reset");

    $display("adm: events met: %0d free and grant, %0d free and minimum, %0d grant and minimum",
             u_adm.u_pal_adm_chk.n_free_grant, u_adm.u_pal_adm_chk.n_free_min,
             u_adm.u_pal_adm_chk.n_grant_min);
    $display(
        "adm: %0d two-class frees, %0d four-cell frees, %0d returns with a die credit, %0d held beats",
        u_adm.u_pal_adm_chk.n_two_frees, u_adm.u_pal_adm_chk.n_four_frees,
        u_adm.u_pal_adm_chk.n_ret_die, u_adm.u_pal_adm_chk.n_held);
    check(u_adm.u_pal_adm_chk.n_two_frees > 0, "no cycle freed cells of two classes");
    check(u_adm.u_pal_adm_chk.n_four_frees > 0, "no cycle freed four cells of one class");
    check(u_adm.u_pal_adm_chk.n_ret_die > 0, "no return met a die credit");
    check(u_adm.u_pal_adm_chk.n_held > 0, "no beat waited for a minimum change");
    $display("adm: %0d die credits issued in cycles taken from grant requests",
             u_adm.u_pal_adm_chk.n_credit_turn);
    check(u_adm.u_pal_adm_chk.n_credit_turn > 0, "no request ever yielded a cycle to die credits");
    for (int c = 0; c < CLASSES; c++)
    $display(
        "adm: class %0d, %0d beats in, %0d delivered, %0d credits",
        c,
        beats_in[c],
        delivered[c],
        credit_total[c]
    );
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #1000000;
    $fatal(1, "adm test timed out");
  end

endmodule
