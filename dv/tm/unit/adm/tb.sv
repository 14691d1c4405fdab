// Traffic manager admission unit testbench

`timescale 1ns / 1ps

module tb;

  localparam int CLASSES = 8;
  localparam int QUEUES = 64;
  localparam int CNT_W = 13;
  localparam int ANS_TAKE = 0;
  localparam int ANS_DROP = 1;
  localparam int ANS_CUT = 2;
  localparam int HIST = 4;
  localparam int MAX_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // Unit inputs
  logic ti_adm_valid_s1 = 1'b0;
  logic ti_adm_first_s1 = 1'b0;
  logic [5:0] ti_adm_queue_s1 = '0;
  logic tb_alloc_valid = 1'b1;
  logic tb_free0_valid = 1'b0;
  logic [5:0] tb_free0_queue = '0;
  logic tb_free1_valid = 1'b0;
  logic [5:0] tb_free1_queue = '0;
  logic tb_free2_valid = 1'b0;
  logic [5:0] tb_free2_queue = '0;
  logic tr_enable;
  logic [CNT_W-1:0] tr_shared;
  logic [7:0] tr_lossless;
  logic [CLASSES*CNT_W-1:0] tr_min;
  logic [CLASSES*4-1:0] tr_alpha;
  logic [CLASSES*CNT_W-1:0] tr_headroom;
  logic [CLASSES*CNT_W-1:0] tr_xon_delta;

  // Unit outputs
  logic [7:0] xoff;
  logic ta_ans_valid_s2;
  logic [1:0] ta_ans_s2;
  logic [7:0] ta_xoff;
  logic [CNT_W-1:0] ta_shared_used;
  logic [CLASSES*CNT_W-1:0] ta_class_cells;
  logic [CLASSES*CNT_W-1:0] ta_class_headroom;

  pal_tm_adm u_adm (
      .clk              (clk),
      .rst_n            (rst_n),
      .ti_adm_valid_s1  (ti_adm_valid_s1),
      .ti_adm_first_s1  (ti_adm_first_s1),
      .ti_adm_queue_s1  (ti_adm_queue_s1),
      .tb_alloc_valid   (tb_alloc_valid),
      .tb_free0_valid   (tb_free0_valid),
      .tb_free0_queue   (tb_free0_queue),
      .tb_free1_valid   (tb_free1_valid),
      .tb_free1_queue   (tb_free1_queue),
      .tb_free2_valid   (tb_free2_valid),
      .tb_free2_queue   (tb_free2_queue),
      .tr_enable        (tr_enable),
      .tr_shared        (tr_shared),
      .tr_lossless      (tr_lossless),
      .tr_min           (tr_min),
      .tr_alpha         (tr_alpha),
      .tr_headroom      (tr_headroom),
      .tr_xon_delta     (tr_xon_delta),
      .xoff             (xoff),
      .ta_ans_valid_s2  (ta_ans_valid_s2),
      .ta_ans_s2        (ta_ans_s2),
      .ta_xoff          (ta_xoff),
      .ta_shared_used   (ta_shared_used),
      .ta_class_cells   (ta_class_cells),
      .ta_class_headroom(ta_class_headroom)
  );

  // Settings as the registers hold them
  typedef struct {
    bit enable;
    int shared;
    bit [7:0] lossless;
    int min[CLASSES];
    int alpha[CLASSES];
    int headroom[CLASSES];
    int xon_delta[CLASSES];
  } settings_t;

  settings_t cfg;
  settings_t cfg_hist[HIST];

  // Accounting state of the reference model
  class acct;
    int mu[CLASSES];
    int su[CLASSES];
    int hu[CLASSES];
    int qm[QUEUES];
    int qs[QUEUES];
    int used;
    bit xoff[CLASSES];
    bit xoff_may[CLASSES];
    bit xoff_must[CLASSES];

    function acct copy();
      acct c = new();
      c.mu = mu;
      c.su = su;
      c.hu = hu;
      c.qm = qm;
      c.qs = qs;
      c.used = used;
      c.xoff = xoff;
      c.xoff_may = xoff_may;
      c.xoff_must = xoff_must;
      return c;
    endfunction

    function void clear();
      foreach (mu[i]) begin
        mu[i] = 0;
        su[i] = 0;
        hu[i] = 0;
        xoff[i] = 0;
        xoff_may[i] = 0;
        xoff_must[i] = 0;
      end
      foreach (qm[i]) begin
        qm[i] = 0;
        qs[i] = 0;
      end
      used = 0;
    endfunction

    function int class_cells(int c, bit lossless);
      int n = 0;
      if (lossless) return mu[c] + su[c] + hu[c];
      for (int p = 0; p < 8; p++) n += qm[8*p+c] + qs[8*p+c];
      return n;
    endfunction
  endclass

  acct model;
  acct cand[$];
  int used_hist[HIST];

  // Source contexts, one per class
  bit ctx_open[CLASSES];
  int ctx_queue[CLASSES];
  int ctx_left[CLASSES];
  int ctx_budget[CLASSES];
  int held[QUEUES];

  // Traffic profile
  bit src_on[CLASSES];
  bit src_honour[CLASSES];
  int src_port_lo[CLASSES];
  int src_port_hi[CLASSES];
  int src_len_lo[CLASSES];
  int src_len_hi[CLASSES];
  int src_pkts[CLASSES];
  int src_prio;
  int p_req;
  int p_free[QUEUES];
  bit free_on[QUEUES];
  int p_alloc_low;
  int three_class;

  // Request in flight to the unit
  bit prev_valid;
  bit prev_first;
  int prev_queue;

  // Results
  int errors = 0;
  int cycle = 0;
  int n_take[CLASSES];
  int n_drop[CLASSES];
  int n_cut[CLASSES];
  int n_first_drop_later;
  int n_three;
  int n_xoff_rise;
  int n_amb;
  bit xoff_was[CLASSES];
  int msgs = 0;

  task automatic fail(input string msg);
    errors++;
    if (msgs < 40) $error("adm cycle %0d: %s", cycle, msg);
    msgs++;
  endtask

  function automatic int fld(input logic [CLASSES*CNT_W-1:0] bus, input int c);
    return int'(bus[c*CNT_W+:CNT_W]);
  endfunction

  // Drive the register buses from the settings
  task automatic drive_cfg();
    tr_enable = cfg.enable;
    tr_shared = CNT_W'(cfg.shared);
    tr_lossless = cfg.lossless;
    for (int c = 0; c < CLASSES; c++) begin
      tr_min[c*CNT_W+:CNT_W] = CNT_W'(cfg.min[c]);
      tr_alpha[c*4+:4] = 4'(cfg.alpha[c]);
      tr_headroom[c*CNT_W+:CNT_W] = CNT_W'(cfg.headroom[c]);
      tr_xon_delta[c*CNT_W+:CNT_W] = CNT_W'(cfg.xon_delta[c]);
    end
  endtask

  task automatic cfg_reset_values();
    cfg.enable = 1;
    cfg.shared = 2808;
    cfg.lossless = 8'h3F;
    for (int c = 0; c < CLASSES; c++) begin
      cfg.min[c] = (c < 6) ? 144 : 16;
      cfg.alpha[c] = 6;
      cfg.headroom[c] = 16;
      cfg.xon_delta[c] = 16;
    end
  endtask

  function automatic int thresh(input int free_shared, input int code);
    int a = (code > 9) ? 9 : code;
    if (free_shared < 0) free_shared = 0;
    if (a >= 6) return free_shared << (a - 6);
    return free_shared >> (6 - a);
  endfunction

  // Thresholds an answer of this cycle may use: pool of this cycle or the two before
  function automatic void tset(input int c, output int ts[$]);
    ts = {};
    for (int age = 0; age < 3; age++)
      for (int sa = age; sa < age + 2 && sa < HIST; sa++)
        for (int aa = 0; aa < 3; aa++) begin
          int t = thresh(cfg_hist[sa].shared - used_hist[age], cfg_hist[aa].alpha[c]);
          if (!(t inside {ts})) ts.push_back(t);
        end
  endfunction

  // Outcome of one request under one settings age and threshold: answer and
  // counter (0 none, 1 MU/QM, 2 SU/QS, 3 HU)
  function automatic void decide(input acct m, input bit first, input int q, input int sa,
                                 input int t, input bit alloc, output int ans, output int ctr);
    int c = q % 8;
    settings_t s = cfg_hist[sa];
    ans = ANS_TAKE;
    ctr = 0;
    if (first && !s.enable) begin
      ans = ANS_DROP;
      return;
    end
    if (s.lossless[c]) begin
      if (m.mu[c] < s.min[c]) ctr = 1;
      else if (m.used < s.shared && m.su[c] < t) ctr = 2;
      else if (m.hu[c] < s.headroom[c]) ctr = 3;
      else ans = ANS_CUT;
    end else begin
      if (first && !(m.qm[q] < s.min[c] || m.qs[q] < t)) begin
        ans = ANS_DROP;
        return;
      end
      if (m.qm[q] < s.min[c]) ctr = 1;
      else if (m.used < s.shared) ctr = 2;
      else ans = ANS_CUT;
    end
    if (ans == ANS_TAKE && !alloc) begin
      ans = ANS_CUT;
      ctr = 0;
    end
  endfunction

  function automatic void charge(acct m, int q, int ctr, bit lossless);
    int c = q % 8;
    if (ctr == 0) return;
    if (lossless) begin
      if (ctr == 1) m.mu[c]++;
      if (ctr == 2) begin
        m.su[c]++;
        m.used++;
      end
      if (ctr == 3) m.hu[c]++;
    end else begin
      if (ctr == 1) m.qm[q]++;
      if (ctr == 2) begin
        m.qs[q]++;
        m.used++;
      end
    end
  endfunction

  function automatic void free_one(acct m, int q, bit lossless);
    int c = q % 8;
    if (lossless) begin
      if (m.hu[c] != 0) m.hu[c]--;
      else if (m.su[c] != 0) begin
        m.su[c]--;
        m.used--;
      end else m.mu[c]--;
    end else begin
      if (m.qs[q] != 0) begin
        m.qs[q]--;
        m.used--;
      end else m.qm[q]--;
    end
  endfunction

  // Pick the candidate state that the unit's counts and XOFF show
  task automatic resolve();
    int pick = -1;
    string why;
    if (cand.size() == 0) return;
    foreach (cand[i]) begin
      bit ok = (int'(ta_shared_used) == cand[i].used);
      for (int c = 0; c < CLASSES; c++) begin
        bit ll = cfg_hist[1].lossless[c];
        if (fld(ta_class_cells, c) != cand[i].class_cells(c, ll)) ok = 0;
        if (fld(ta_class_headroom, c) != (ll ? cand[i].hu[c] : 0)) ok = 0;
        if (ta_xoff[c] && !cand[i].xoff_may[c]) ok = 0;
        if (!ta_xoff[c] && cand[i].xoff_must[c]) ok = 0;
      end
      if (ok && pick < 0) pick = i;
    end
    if (cand.size() > 1) n_amb++;
    if (pick < 0) begin
      why = $sformatf("counts or XOFF off the model: shared used %0d (model %0d), xoff %02h",
                      ta_shared_used, cand[0].used, ta_xoff);
      for (int c = 0; c < CLASSES; c++) begin
        bit ll = cfg_hist[1].lossless[c];
        why = {
          why,
          $sformatf(
              "; c%0d cells %0d/%0d hr %0d/%0d xoff may %0b must %0b",
              c,
              fld(
                  ta_class_cells, c
              ),
              cand[0].class_cells(
                  c, ll
              ),
              fld(
                  ta_class_headroom, c
              ),
              ll ? cand[0].hu[c] : 0,
              cand[0].xoff_may[c],
              cand[0].xoff_must[c]
          )
        };
      end
      fail(why);
      pick = 0;
    end
    model = cand[pick];
    for (int c = 0; c < CLASSES; c++) model.xoff[c] = ta_xoff[c];
    if (xoff !== ta_xoff) fail($sformatf("xoff pin %02h differs from ta_xoff %02h", xoff, ta_xoff));
    cand = {};
  endtask

  // Check this cycle's answer and form the states that may follow it
  task automatic model_cycle(input bit fv[3], input int fq[3]);
    int ans_obs;
    int ctrs[$];
    bit any_match = 0;
    int c = prev_queue % 8;
    bit ll;

    if (ta_ans_valid_s2 !== prev_valid) fail("answer valid out of step with the request");
    ans_obs = int'(ta_ans_s2);
    ll = cfg_hist[0].lossless[c];

    if (prev_valid) begin
      int ts[$];
      tset(c, ts);
      for (int sa = 0; sa < 2; sa++)
        foreach (ts[k]) begin
          int a, r;
          decide(model, prev_first, prev_queue, sa, ts[k], tb_alloc_valid, a, r);
          if (a == ans_obs) begin
            any_match = 1;
            if (!(r inside {ctrs})) ctrs.push_back(r);
          end
        end
      if (!any_match) begin
        int a, r;
        decide(model, prev_first, prev_queue, 0, ts[0], tb_alloc_valid, a, r);
        fail($sformatf(
             "queue %0d %s beat: answer %0d, model %0d (mu %0d su %0d hu %0d qm %0d qs %0d used %0d T %0d alloc %0b)",
             prev_queue, prev_first ? "first" : "later", ans_obs, a, model.mu[c], model.su[c],
             model.hu[c], model.qm[prev_queue], model.qs[prev_queue], model.used, ts[0],
             tb_alloc_valid));
        ctrs.push_back(r);
      end
      if (ans_obs == ANS_TAKE) n_take[c]++;
      if (ans_obs == ANS_DROP) n_drop[c]++;
      if (ans_obs == ANS_CUT) n_cut[c]++;
    end else ctrs.push_back(0);

    // Frees before or after the charge, either order
    foreach (ctrs[k])
      for (int order = 0; order < 2; order++) begin
        acct m = model.copy();
        bit same = 0;
        if (order == 0 && prev_valid && ans_obs == ANS_TAKE) charge(m, prev_queue, ctrs[k], ll);
        for (int i = 0; i < 3; i++)
          if (fv[i]) free_one(m, fq[i], cfg_hist[0].lossless[fq[i]%8]);
        if (order == 1 && prev_valid && ans_obs == ANS_TAKE) charge(m, prev_queue, ctrs[k], ll);

        // XOFF after this cycle
        for (int x = 0; x < CLASSES; x++) begin
          int ts[$];
          bit clr_any = 0, clr_all = 1;
          bit hr_charge = prev_valid && ans_obs == ANS_TAKE && ll && ctrs[k] == 3 && x == c;
          tset(x, ts);
          foreach (ts[j]) begin
            bit clr = 0;
            for (int sa = 0; sa < 2; sa++)
              if (m.hu[x] == 0 && (m.su[x] == 0 || m.su[x] + cfg_hist[sa].xon_delta[x] <= ts[j]))
                clr = 1;
            clr_any |= clr;
            clr_all &= clr;
          end
          if (!cfg_hist[0].lossless[x]) begin
            m.xoff_may[x] = 0;
            m.xoff_must[x] = 0;
          end else if (hr_charge) begin
            m.xoff_may[x] = 1;
            m.xoff_must[x] = 1;
          end else if (model.xoff[x]) begin
            m.xoff_may[x] = !clr_all;
            m.xoff_must[x] = !clr_any;
          end else begin
            m.xoff_may[x] = 0;
            m.xoff_must[x] = 0;
          end
        end

        foreach (cand[j])
          if (cand[j].used == m.used && cand[j].mu == m.mu && cand[j].su == m.su &&
              cand[j].hu == m.hu && cand[j].qm == m.qm && cand[j].qs == m.qs &&
              cand[j].xoff_may == m.xoff_may && cand[j].xoff_must == m.xoff_must)
            same = 1;
        if (!same) cand.push_back(m);
      end

    // Source view of the answer
    if (prev_valid) begin
      if (ans_obs == ANS_TAKE) begin
        held[prev_queue]++;
        ctx_left[c]--;
        if (ctx_left[c] == 0) ctx_open[c] = 0;
      end else begin
        if (ans_obs == ANS_DROP && !prev_first) n_first_drop_later++;
        ctx_open[c] = 0;
      end
    end
  endtask

  // Pick the frees of this cycle from cells the unit holds
  task automatic pick_frees(output bit fv[3], output int fq[3]);
    int n = 0;
    int want[$];
    int pending[QUEUES];
    foreach (pending[q]) pending[q] = held[q];
    for (int i = 0; i < 3; i++) begin
      fv[i] = 0;
      fq[i] = 0;
    end
    if (three_class >= 0 && prev_valid && prev_queue % 8 == three_class) begin
      for (int p = 0; p < 8 && n < 3; p++) begin
        int q = 8 * p + three_class;
        while (pending[q] > 0 && n < 3) begin
          fv[n] = 1;
          fq[n] = q;
          pending[q]--;
          n++;
        end
      end
      if (n == 3) n_three++;
      return;
    end
    foreach (pending[q]) if (free_on[q] && pending[q] > 0) want.push_back(q);
    for (int i = 0; i < 3 && want.size() > 0; i++) begin
      int q = want[$urandom_range(want.size() - 1)];
      if (pending[q] > 0 && $urandom_range(99) < p_free[q]) begin
        fv[n] = 1;
        fq[n] = q;
        pending[q]--;
        n++;
      end
    end
  endtask

  // Choose the request of this cycle as the ingress would present it
  task automatic pick_request();
    int c = -1;
    int tries = 0;
    ti_adm_valid_s1 = 0;
    ti_adm_first_s1 = 0;
    prev_valid = 0;
    if ($urandom_range(99) >= p_req) return;
    if (src_prio >= 0 && src_on[src_prio] && ctx_budget[src_prio] != 0 &&
        (ctx_open[src_prio] || src_pkts[src_prio] != 0))
      c = src_prio;
    while (c < 0 && tries < 16) begin
      int k = $urandom_range(CLASSES - 1);
      if (src_on[k] && ctx_budget[k] != 0 && (ctx_open[k] || src_pkts[k] != 0)) c = k;
      tries++;
    end
    if (c < 0) return;
    if (!ctx_open[c]) begin
      ctx_open[c] = 1;
      ctx_queue[c] = 8 * $urandom_range(src_port_hi[c], src_port_lo[c]) + c;
      ctx_left[c] = $urandom_range(src_len_hi[c], src_len_lo[c]);
      if (src_pkts[c] > 0) src_pkts[c]--;
      prev_first = 1;
    end else prev_first = 0;
    if (ctx_budget[c] > 0) ctx_budget[c]--;
    prev_valid = 1;
    prev_queue = ctx_queue[c];
    ti_adm_valid_s1 = 1;
    ti_adm_first_s1 = prev_first;
    ti_adm_queue_s1 = 6'(prev_queue);
  endtask

  int trace_from = 0;

  // Print the cycle's request, answer, frees and the states that may follow
  task automatic trace_cycle(input bit fv[3], input int fq[3]);
    $display("trace %0d: ans %0b/%0d for queue %0d first %0b, frees %0b:%0d %0b:%0d %0b:%0d",
             cycle, ta_ans_valid_s2, ta_ans_s2, prev_queue, prev_first, fv[0], fq[0], fv[1], fq[1],
             fv[2], fq[2]);
    for (int c = 0; c < CLASSES; c++)
      $display("trace   c%0d ll %0b min %0d/%0d mu %0d su %0d hu %0d", c, cfg_hist[0].lossless[c],
               cfg_hist[0].min[c], cfg_hist[1].min[c], model.mu[c], model.su[c], model.hu[c]);
    foreach (fq[i])
      if (fv[i])
        $display("trace   q%0d qm %0d qs %0d", fq[i], model.qm[fq[i]], model.qs[fq[i]]);
    if (prev_valid)
      $display("trace   q%0d qm %0d qs %0d", prev_queue, model.qm[prev_queue], model.qs[prev_queue]);
    foreach (cand[i]) $display("trace   candidate %0d used %0d", i, cand[i].used);
    for (int q = 0; q < QUEUES; q++)
      if (!cfg_hist[0].lossless[q%8] && model.qm[q] + model.qs[q] > 0)
        $display("trace   lossy q%0d qm %0d qs %0d", q, model.qm[q], model.qs[q]);
  endtask

  // One cycle: inputs set at the falling edge, outputs read after them
  task automatic cycle_step();
    bit fv[3];
    int fq[3];
    if (cycle + 1 > MAX_CYCLES) $fatal(1, "adm: cycle watchdog expired at cycle %0d", cycle + 1);

    for (int i = HIST - 1; i > 0; i--) begin
      cfg_hist[i] = cfg_hist[i-1];
      used_hist[i] = used_hist[i-1];
    end
    drive_cfg();
    cfg_hist[0] = cfg;

    tb_alloc_valid = ($urandom_range(999) >= p_alloc_low);
    pick_frees(fv, fq);
    tb_free0_valid = fv[0];
    tb_free0_queue = 6'(fq[0]);
    tb_free1_valid = fv[1];
    tb_free1_queue = 6'(fq[1]);
    tb_free2_valid = fv[2];
    tb_free2_queue = 6'(fq[2]);
    for (int i = 0; i < 3; i++) if (fv[i]) held[fq[i]]--;
    #0.1;

    xoff_was = model.xoff;
    resolve();
    used_hist[0] = model.used;

    // XOFF as the source samples it
    for (int c = 0; c < CLASSES; c++) begin
      if (!src_honour[c] || !ta_xoff[c]) ctx_budget[c] = -1;
      else if (ctx_budget[c] < 0) ctx_budget[c] = 7;
      if (ta_xoff[c] && !xoff_was[c]) n_xoff_rise++;
    end

    model_cycle(fv, fq);
    if (trace_from > 0 && cycle >= trace_from && cycle < trace_from + 10)
      trace_cycle(fv, fq);
    pick_request();
    cycles_done++;
  endtask

  // Run every cycle from this one process. Verilator copies a task into each
  // place that calls it, and the model called from every phase would not compile.
  bit stepping = 0;
  int cycles_done = 0;

  initial
    forever begin
      @(negedge clk);
      if (stepping) begin
        cycle++;
        cycle_step();
      end
    end

  task automatic run(input int n);
    int target;
    target = cycles_done + n;
    wait (cycles_done >= target);
  endtask

  task automatic step();
    run(1);
  endtask

  task automatic quiet();
    for (int c = 0; c < CLASSES; c++) begin
      src_on[c] = 0;
      src_honour[c] = 1;
      src_port_lo[c] = 0;
      src_port_hi[c] = 7;
      src_len_lo[c] = 1;
      src_len_hi[c] = 8;
      src_pkts[c] = -1;
    end
    foreach (free_on[q]) begin
      free_on[q] = 0;
      p_free[q] = 0;
    end
    src_prio = -1;
    p_req = 100;
    p_alloc_low = 0;
    three_class = -1;
  endtask

  // Stop the source and let every open packet finish
  task automatic finish_packets();
    bit open;
    int guard = 0;
    for (int c = 0; c < CLASSES; c++) src_on[c] = ctx_open[c];
    do begin
      step();
      open = 0;
      for (int c = 0; c < CLASSES; c++) begin
        if (!ctx_open[c]) src_on[c] = 0;
        open |= ctx_open[c];
      end
      guard++;
    end while ((open || prev_valid) && guard < 20000);
    if (open) fail("packets did not finish");
    for (int c = 0; c < CLASSES; c++) src_on[c] = 0;
    run(2);
  endtask

  // Return every held cell
  task automatic drain();
    int left;
    int guard = 0;
    foreach (free_on[q]) begin
      free_on[q] = 1;
      p_free[q] = 100;
    end
    finish_packets();
    do begin
      step();
      left = 0;
      foreach (held[q]) left += held[q];
      guard++;
    end while (left > 0 && guard < 20000);
    run(4);
    if (ta_shared_used != 0) fail($sformatf("shared use %0d after the drain", ta_shared_used));
    for (int c = 0; c < CLASSES; c++)
      if (fld(ta_class_cells, c) != 0) fail($sformatf("class %0d holds cells after the drain", c));
    foreach (free_on[q]) free_on[q] = 0;
  endtask

  task automatic do_reset(input int hold);
    stepping = 0;
    @(negedge clk);
    rst_n = 0;
    ti_adm_valid_s1 = 0;
    prev_valid = 0;
    repeat (hold) @(negedge clk);
    if (ta_ans_valid_s2 !== 1'b0 || xoff !== 8'h00) fail("answer or XOFF in reset");
    if (ta_shared_used !== '0) fail("shared use not cleared by reset");

    // Release between edges, so the next step is the first cycle after reset
    @(posedge clk);
    #0.5 rst_n = 1;
    stepping = 1;
    model.clear();
    cand = {};
    foreach (held[q]) held[q] = 0;
    for (int c = 0; c < CLASSES; c++) begin
      ctx_open[c] = 0;
      ctx_budget[c] = -1;
    end
    for (int i = 0; i < HIST; i++) begin
      cfg_hist[i] = cfg;
      used_hist[i] = 0;
    end
  endtask

  function automatic int class_use(input int c);
    return fld(ta_class_cells, c);
  endfunction

  // Phase results
  int base_take[CLASSES], base_drop[CLASSES], base_cut[CLASSES];

  task automatic mark();
    base_take = n_take;
    base_drop = n_drop;
    base_cut = n_cut;
  endtask

  function automatic int cuts(input int c);
    return n_cut[c] - base_cut[c];
  endfunction

  function automatic int drops(input int c);
    return n_drop[c] - base_drop[c];
  endfunction

  // One congested lossy queue settles at ALPHA/(1+ALPHA) of the pool
  task automatic phase_settle(input int code);
    int q = 8 * 2 + 6;
    int shared_use;
    real alpha, target;
    int since_drop = 0;
    int guard = 0;
    $display("adm: settling of one lossy queue at ALPHA code %0d", code);
    do_reset(3);
    quiet();
    cfg.alpha[6] = code;
    src_on[6] = 1;
    src_port_lo[6] = 2;
    src_port_hi[6] = 2;
    src_len_lo[6] = 144;
    src_len_hi[6] = 144;
    mark();
    while (guard < 60000) begin
      int d = drops(6);
      step();
      guard++;
      if (drops(6) > d) since_drop++;
      if (since_drop >= 20) break;
    end
    finish_packets();
    shared_use = int'(ta_shared_used);
    alpha = 2.0 ** (code - 6);
    target = 2808.0 * alpha / (1.0 + alpha);
    $display("adm: ALPHA code %0d settled at %0d shared cells, target %0.1f, %0d cuts", code,
             shared_use, target, cuts(6));
    if (since_drop < 20) fail("queue never reached its threshold");
    if (shared_use != model.qs[q]) fail("settled count is off the model");
    if (real'(shared_use) < target - 1.0 || real'(shared_use) > target + 144.0 + 2.0)
      fail($sformatf("ALPHA code %0d settled at %0d, outside one packet of %0.1f", code,
                     shared_use, target));
    if (cuts(6) != 0) fail("settling queue was cut");
    cfg.alpha[6] = 6;
    drain();
  endtask

  // Congest the lossy classes on some ports
  task automatic congest(input int lo, input int hi, input int len);
    for (int c = 6; c < 8; c++) begin
      src_on[c] = 1;
      src_port_lo[c] = lo;
      src_port_hi[c] = hi;
      src_len_lo[c] = len;
      src_len_hi[c] = len;
    end
  endtask

  // A jumbo lossless packet stopped by XOFF completes from its minimum
  task automatic phase_jumbo();
    int q = 8 * 1 + 0;
    int cut0;
    int stall = 0;
    int jumbo_taken;
    int shared_wait = 0;
    bit saw_xoff = 0;
    int guard = 0;
    $display("adm: jumbo lossless packet stopped by XOFF at ALPHA code 0, lossy queues congested");
    do_reset(2);
    quiet();
    cfg.alpha[0] = 0;
    cfg.headroom[0] = 9;
    mark();
    congest(0, 3, 64);
    run(6000);
    $display("adm: lossy pool use %0d, free shared %0d", ta_shared_used, 2808 - ta_shared_used);

    // Fill the minimum with one held packet
    src_prio = 0;
    src_on[0] = 1;
    src_port_lo[0] = 1;
    src_port_hi[0] = 1;
    src_len_lo[0] = 144;
    src_len_hi[0] = 144;
    src_pkts[0] = 1;
    do begin
      step();
      guard++;
    end while ((ctx_open[0] || src_pkts[0] != 0 || prev_valid) && guard < 5000);
    $display("adm: first packet held, class 0 uses %0d cells", class_use(0));

    // Jumbo until XOFF stops it, then hold the port
    foreach (free_on[qq]) begin
      free_on[qq] = (qq % 8 >= 6);
      p_free[qq] = 3;
    end
    jumbo_taken = held[q];
    src_pkts[0] = 1;
    guard = 0;
    while (!(ctx_open[0] && ctx_budget[0] == 0) && guard < 5000) begin
      step();
      guard++;
      saw_xoff |= ta_xoff[0];
    end
    src_on[0] = 1;
    run(300);
    if (!ta_xoff[0]) fail("XOFF low while the jumbo packet is stopped");
    if (!ctx_open[0]) fail("jumbo packet finished without XOFF in its middle");
    $display("adm: jumbo stopped after %0d cells, headroom %0d of %0d", held[q] - jumbo_taken,
             fld(ta_class_headroom, 0), cfg.headroom[0]);

    // Release the held packet; the jumbo completes
    free_on[q] = 1;
    p_free[q] = 30;
    guard = 0;
    while (ctx_open[0] && guard < 20000) begin
      step();
      guard++;
      if (ta_xoff[0] && fld(ta_class_headroom, 0) == 0) shared_wait++;
    end
    src_on[0] = 0;
    $display("adm: %0d cycles with headroom empty and XOFF held for shared use", shared_wait);
    if (shared_wait == 0) fail("XOFF never waited on shared use with the headroom empty");
    if (ctx_open[0]) fail("jumbo packet did not complete after XON");
    if (cuts(0) != 0) fail($sformatf("%0d lossless cuts in the jumbo phase", cuts(0)));
    if (drops(0) != 0) fail("lossless packet dropped");
    if (!saw_xoff) fail("XOFF never rose");
    src_prio = -1;
    cfg.alpha[0] = 6;
    cfg.headroom[0] = 16;
    drain();
  endtask

  // XOFF stays up while the paused port holds the headroom full
  task automatic phase_xon_hold();
    int q = 8 * 1 + 1;
    int held_cycles = 0;
    int guard = 0;
    bit dropped_ok = 0;
    $display("adm: XOFF held while a paused port keeps the headroom full");
    do_reset(2);
    quiet();
    mark();
    congest(2, 5, 64);
    run(5000);

    // Class 1 fills its minimum, shared share and headroom; its port is paused
    src_prio = 1;
    src_on[1] = 1;
    src_port_lo[1] = 1;
    src_port_hi[1] = 1;
    src_len_lo[1] = 64;
    src_len_hi[1] = 64;
    while (!(ta_xoff[1] && ctx_budget[1] == 0) && guard < 20000) begin
      step();
      guard++;
    end
    run(50);
    if (!ta_xoff[1]) fail("class 1 never raised XOFF");
    $display("adm: class 1 XOFF with %0d cells, headroom %0d", class_use(1),
             fld(ta_class_headroom, 1));

    // Flood stops and its cells leave, so the threshold rises past class 1's use
    src_on[6] = 0;
    src_on[7] = 0;
    foreach (free_on[qq]) begin
      free_on[qq] = (qq % 8 >= 6);
      p_free[qq] = 100;
    end
    repeat (3000) begin
      int ts[$];
      step();
      tset(1, ts);
      if (fld(ta_class_headroom, 1) != 0 && model.su[1] + cfg.xon_delta[1] <= ts[0]) begin
        held_cycles++;
        if (!ta_xoff[1]) fail("XOFF dropped with headroom in use");
      end
    end
    $display("adm: %0d cycles with the threshold above use and headroom still full", held_cycles);
    if (held_cycles < 100) fail("threshold never rose past the held class");

    // Port resumes; XON only at zero headroom
    free_on[q] = 1;
    p_free[q] = 20;
    guard = 0;
    while (ta_xoff[1] && guard < 20000) begin
      step();
      guard++;
      if (!ta_xoff[1]) begin
        int ts[$];
        tset(1, ts);
        dropped_ok = (model.hu[1] == 0);
      end
    end
    if (ta_xoff[1]) fail("XOFF never dropped");
    else if (!dropped_ok) fail("XOFF dropped with headroom in use");

    // Next crossing finds its headroom
    free_on[q] = 0;
    run(3000);
    if (cuts(1) != 0) fail($sformatf("%0d overruns of class 1 with a compliant source", cuts(1)));
    src_prio = -1;
    drain();
  endtask

  // Cuts that admission decides
  task automatic phase_cuts();
    $display("adm: lossy cut with the pool used up in the middle of a packet");
    do_reset(2);
    quiet();
    mark();
    cfg.shared = 300;
    cfg.alpha[7] = 9;
    src_on[7] = 1;
    src_port_lo[7] = 0;
    src_port_hi[7] = 7;
    src_len_lo[7] = 144;
    src_len_hi[7] = 144;
    run(1500);
    $display("adm: %0d lossy cuts, %0d drops", cuts(7), drops(7));
    if (cuts(7) == 0) fail("no lossy cut");
    drain();

    $display("adm: lossless overrun with a source that ignores XOFF");
    mark();
    src_on[2] = 1;
    src_honour[2] = 0;
    src_len_lo[2] = 144;
    src_len_hi[2] = 144;
    run(1500);
    $display("adm: %0d overruns", cuts(2));
    if (cuts(2) == 0) fail("no overrun");
    if (drops(2) != 0) fail("lossless packet dropped");
    drain();
    cfg.shared = 2808;
    cfg.alpha[7] = 6;

    $display("adm: charges with no free cell in the buffer");
    mark();
    for (int c = 0; c < CLASSES; c++) src_on[c] = 1;
    p_alloc_low = 150;
    foreach (free_on[q]) begin
      free_on[q] = 1;
      p_free[q] = 20;
    end
    run(3000);
    p_alloc_low = 0;
    begin
      int total = 0;
      for (int c = 0; c < CLASSES; c++) total += cuts(c);
      $display("adm: %0d cuts for want of a cell", total);
      if (total == 0) fail("no cut with the allocator empty");
    end
    drain();
  endtask

  // Three frees and a charge on one class in one cycle
  task automatic phase_three_frees();
    $display("adm: three frees and a charge on one class in one cycle");
    do_reset(2);
    quiet();
    cfg.shared = 400;
    src_on[3] = 1;
    src_len_lo[3] = 40;
    src_len_hi[3] = 80;
    src_on[6] = 1;
    src_len_lo[6] = 20;
    src_len_hi[6] = 60;
    run(800);
    foreach (free_on[q]) begin
      free_on[q] = 1;
      p_free[q] = 30;
    end
    p_req = 60;
    n_three = 0;
    for (int k = 0; k < 2; k++) begin
      three_class = k ? 6 : 3;
      run(2000);
    end
    three_class = -1;
    $display("adm: %0d cycles with three frees and an answer on one class", n_three);
    if (n_three < 50) fail("too few cycles with three frees and a charge on one class");
    cfg.shared = 2808;
    drain();
  endtask

  // ENABLE low: every first beat is dropped, open packets finish
  task automatic phase_disable();
    int takes_before[CLASSES];
    $display("adm: CTRL.ENABLE low under traffic");
    do_reset(2);
    quiet();
    mark();
    for (int c = 0; c < CLASSES; c++) begin
      src_on[c] = 1;
      src_len_lo[c] = 4;
      src_len_hi[c] = 30;
    end
    foreach (free_on[q]) begin
      free_on[q] = 1;
      p_free[q] = 30;
    end
    run(500);
    cfg.enable = 0;
    run(2000);
    begin
      int d = 0;
      for (int c = 0; c < CLASSES; c++) d += drops(c);
      $display("adm: %0d first beats dropped while disabled", d);
      if (d == 0) fail("nothing dropped while disabled");
    end
    cfg.enable = 1;
    run(500);
    drain();
  endtask

  // Random traffic, settings rewritten under it
  task automatic phase_random(input bit rewrite, input int cycles);
    $display("adm: random traffic%s", rewrite ? " with thresholds and LOSSLESS rewritten" : "");
    do_reset($urandom_range(4, 1));
    quiet();
    mark();

    // Change LOSSLESS only while disabled and empty
    cfg.enable = 0;
    run(3);
    cfg.lossless = rewrite ? 8'($urandom) : 8'h3F;
    run(3);
    cfg.enable = 1;
    cfg.shared = $urandom_range(2808, 200);
    for (int c = 0; c < CLASSES; c++) begin
      src_on[c] = 1;
      src_honour[c] = ($urandom_range(9) != 0);
      src_len_lo[c] = 1;
      src_len_hi[c] = $urandom_range(144, 2);
      cfg.alpha[c] = $urandom_range(15);
    end
    foreach (free_on[q]) begin
      free_on[q] = $urandom_range(3) != 0;
      p_free[q] = $urandom_range(40, 5);
    end
    p_req = $urandom_range(100, 50);
    p_alloc_low = $urandom_range(3) == 0 ? 10 : 0;
    for (int k = 0; k < cycles / 100; k++) begin
      run(100);
      if (rewrite) begin
        int c = $urandom_range(7);
        case ($urandom_range(4))
          0: cfg.alpha[c] = $urandom_range(15);
          1: cfg.min[c] = (cfg.lossless[c]) ? $urandom_range(200, 100) : $urandom_range(40);
          2: cfg.headroom[c] = $urandom_range(30, 9);
          3: cfg.xon_delta[c] = $urandom_range(64);
          default: cfg.shared = $urandom_range(2808, 100);
        endcase
      end
      if ($urandom_range(9) == 0)
        foreach (free_on[q]) free_on[q] = $urandom_range(3) != 0;
    end
    begin
      bit [7:0] lossless = cfg.lossless;
      cfg_reset_values();
      cfg.lossless = lossless;
    end
    drain();
    cfg.enable = 0;
    run(3);
    cfg.lossless = 8'h3F;
    run(3);
    cfg.enable = 1;
  endtask

  // Reset in the middle of traffic, a request in the first cycle after it
  task automatic phase_reset_traffic();
    $display("adm: resets under traffic");
    for (int k = 0; k < 4; k++) begin
      quiet();
      for (int c = 0; c < CLASSES; c++) begin
        src_on[c] = 1;
        src_len_hi[c] = 100;
      end
      foreach (free_on[q]) begin
        free_on[q] = 1;
        p_free[q] = 20;
      end
      cfg.shared = 500;
      run($urandom_range(1500, 300));
      do_reset($urandom_range(3, 1));
      if (ta_xoff !== 8'h00) fail("XOFF high in the first cycle after reset");
      run(500);
    end
    cfg_reset_values();
    drain();
  endtask

  initial begin
    rst_n = 1'b0;
    void'($value$plusargs("trace_from=%d", trace_from));
    model = new();
    model.clear();
    cfg_reset_values();
    drive_cfg();
    quiet();
    foreach (held[q]) held[q] = 0;
    prev_valid = 0;
    n_first_drop_later = 0;

    $display("adm: reset and a request in the first cycle after it");
    do_reset(3);
    src_on[0] = 1;
    src_on[6] = 1;
    run(200);
    drain();

    phase_settle(4);
    phase_settle(6);
    phase_settle(7);
    phase_settle(9);
    phase_jumbo();
    phase_xon_hold();
    phase_cuts();
    phase_three_frees();
    phase_disable();
    phase_random(0, 6000);
    phase_random(1, 6000);
    phase_random(1, 6000);
    phase_reset_traffic();

    $display("adm: %0d cycles, %0d cycles with several allowed outcomes, %0d XOFF rises", cycle,
             n_amb, n_xoff_rise);
    for (int c = 0; c < CLASSES; c++)
      $display("adm: class %0d taken %0d, dropped %0d, cut %0d", c, n_take[c], n_drop[c],
               n_cut[c]);
    if (n_first_drop_later != 0) fail("drops of later beats");
    if (errors == 0) $display("PASS: pal_tm_adm unit test, %0d cycles", cycle);
    else $fatal(1, "FAIL: pal_tm_adm unit test, %0d errors", errors);
    $finish;
  end

endmodule
