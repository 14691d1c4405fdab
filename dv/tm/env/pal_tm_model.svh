// Reference model and scoreboard

class tm_model;
  tm_cfg cfg;
  tm_cov cov;
  int errors;
  int error_kinds[string];
  int verbose_limit = 20;

  // Expected packets of each queue, in arrival order
  tm_pkt expect_q[64][$];

  // Class contexts
  tm_pkt open_pkt[8];
  bit reset_discard[8];
  bit enabled = 1;
  longint pkt_ids;

  // Accounting units: lossless class c is unit c, lossy queue q is unit 8 + q
  int charged[72];
  int charged_either[72];
  int freed[72];
  int cut_held[72];

  // Expected counters, as ranges where admission may go either way
  longint taken_lo[8], taken_hi[8];
  longint dropped_lo[8], dropped_hi[8];
  longint answered[8];
  longint cut_exp[PAL_TM_CUT_COUNTERS];
  longint cut_either[PAL_TM_CUT_COUNTERS];
  longint lossless_cut_allowed;
  longint sent_pkts[8];
  longint sent_bytes[8];
  longint sent_class[8];
  longint sent_qbytes[64];
  longint lossless_missing;
  longint dropped_seen[8];
  int age_slack = 6;
  longint answers_take, answers_drop, answers_either;

  // Port state
  tm_pkt port_pkt[8];
  int port_word[8];
  bit port_started[8];
  bit port_held[8];
  bit [63:0] held_data[8];
  bit [7:0] held_keep[8];
  bit held_last[8];
  longint pause_since[64];
  longint pause_low_ready[64];

  // Figures
  longint latency_worst;
  longint latency_count;
  longint latency_sum;
  bit record_latency;
  int pause_late_bound = 32;

  function new(tm_cfg cfg, tm_cov cov);
    this.cfg = cfg;
    this.cov = cov;
    for (int i = 0; i < 64; i++) pause_since[i] = -1;
  endfunction

  function void fail(string kind, string msg);
    errors++;
    if (!error_kinds.exists(kind)) error_kinds[kind] = 0;
    error_kinds[kind]++;
    if (error_kinds[kind] <= verbose_limit) $display("ERROR [%s] %s", kind, msg);
  endfunction

  function void check(bit ok, string kind, string msg);
    if (!ok) fail(kind, msg);
  endfunction

  function int unit_of(tm_pkt p);
    return cfg.lossless[p.cls] ? p.cls : 8 + p.queue;
  endfunction

  // Cells charged to a unit, as a range
  function void use_range(int u, output int lo, output int hi);
    int slack;
    slack = 5 * ports_of(u);
    lo = charged[u] - freed[u] - slack - cut_held[u];
    if (lo < 0) lo = 0;
    hi = charged[u] + charged_either[u] - freed[u];
  endfunction

  // Ports that may hold read cells of a unit: each holds at most 4, and one more may return before the answer
  function int ports_of(int u);
    int n;
    n = 0;
    for (int p = 0; p < 8; p++) begin
      bit any;
      any = port_pkt[p] != null && unit_of(port_pkt[p]) == u;
      if (u < 8) any |= expect_q[8*p+u].size() > 0;
      else any |= (u - 8) / 8 == p && expect_q[u-8].size() > 0;
      if (any) n++;
    end
    return n;
  endfunction

  // Threshold of a class from a shared-use range
  function void threshold_range(int c, output longint lo, output longint hi);
    int used_lo, used_hi, u_lo, u_hi, a;
    longint free_lo, free_hi;
    used_lo = 0;
    used_hi = 0;
    for (int u = 0; u < 72; u++) begin
      int minimum, over_lo, over_hi;
      if (u < 8 && !cfg.lossless[u]) continue;
      if (u >= 8 && cfg.lossless[(u-8)%8]) continue;
      use_range(u, u_lo, u_hi);
      minimum = u < 8 ? cfg.min_cells[u] : cfg.min_cells[(u-8)%8];
      over_lo = u_lo - minimum - (u < 8 ? cfg.headroom[u] : 0);
      over_hi = u_hi - minimum;
      used_lo += over_lo > 0 ? over_lo : 0;
      used_hi += over_hi > 0 ? over_hi : 0;
    end
    free_lo = cfg.shared - used_hi - age_slack;
    free_hi = cfg.shared - used_lo + age_slack;
    if (free_lo < 0) free_lo = 0;
    if (free_hi < 0) free_hi = 0;
    a = cfg.alpha[c] > 9 ? 9 : cfg.alpha[c];
    lo = a >= 6 ? free_lo << (a - 6) : free_lo >> (6 - a);
    hi = a >= 6 ? free_hi << (a - 6) : free_hi >> (6 - a);
  endfunction

  // Admission of a lossy first beat
  function pkt_fate_e lossy_answer(tm_pkt p);
    int u, lo, hi;
    longint t_lo, t_hi;
    bit may_take, may_drop;
    u = 8 + p.queue;
    use_range(u, lo, hi);
    threshold_range(p.cls, t_lo, t_hi);
    may_take = lo < cfg.min_cells[p.cls] + t_hi;
    may_drop = hi >= cfg.min_cells[p.cls] + t_lo;
    if (may_take && may_drop) begin
      answers_either++;
      return FATE_EITHER;
    end
    if (may_take) begin
      answers_take++;
      return FATE_TAKE;
    end
    answers_drop++;
    return FATE_DISCARD;
  endfunction

  // A beat taken by the ingress
  function void ingress_beat(tm_pkt p, int b, longint now);
    bit last;
    int c;
    c = p.cls;
    last = b == p.nbeats - 1;
    if (b == 0) begin
      p.id = int'(pkt_ids++);
      p.first_cycle = now;
      p.queue = 8 * p.port + p.cls;
      p.lossless = cfg.lossless[c];
      cov.sample_packet(p);
      if (reset_discard[c]) p.fate = FATE_DISCARD;
      else if (p.kind == PKT_ABORT && p.cut_beat == 0) begin
        cut_exp[PAL_TM_CNT_ABORT]++;
        p.fate = FATE_DISCARD;
      end
      else if (cut_cause(p, 0) >= 0) begin
        cut_exp[cut_cause(p, 0)]++;
        cov.sample_cut(cut_cause(p, 0));
        p.fate = FATE_DISCARD;
      end
      else begin
        answered[c]++;
        if (!enabled) p.fate = FATE_DISCARD;
        else if (p.lossless) p.fate = FATE_TAKE;
        else p.fate = lossy_answer(p);
        case (p.fate)
          FATE_TAKE: begin
            taken_lo[c]++;
            taken_hi[c]++;
          end
          FATE_EITHER: begin
            taken_hi[c]++;
            dropped_hi[c]++;
          end
          default: begin
            dropped_lo[c]++;
            dropped_hi[c]++;
            cov.sample_drop(c);
          end
        endcase
        if (p.fate != FATE_DISCARD) expect_q[p.queue].push_back(p);
        p.start_cycle = -1;
      end
      open_pkt[c] = p;
    end

    // Cut, or charge a taken beat
    if (p.fate == FATE_TAKE || p.fate == FATE_EITHER) begin
      int cause;
      cause = cut_cause(p, b);
      if (cause >= 0) cut(p, b, cause);
      else if (p.fate == FATE_TAKE) charged[unit_of(p)]++;
      else charged_either[unit_of(p)]++;
    end

    if (last) begin
      p.last_cycle = now;
      if (reset_discard[c]) begin
        reset_discard[c] = 0;
        cut_exp[PAL_TM_CNT_RESET_DROP]++;
      end
      open_pkt[c] = null;
    end
  endfunction

  // Cause of a cut at beat b, or -1
  function int cut_cause(tm_pkt p, int b);
    int bytes;
    if (p.kind == PKT_ABORT && b == p.cut_beat) return PAL_TM_CNT_ABORT;
    if (p.kind == PKT_KEEP_FAULT && b == p.cut_beat) return PAL_TM_CNT_KEEP_FAULT;
    bytes = b == p.nbeats - 1 ? p.len : 64 * (b + 1);
    if (bytes > p.max_len) return PAL_TM_CNT_OVERSIZE;
    return -1;
  endfunction

  // A cut of a taken packet: its cells go to the walker
  function void cut(tm_pkt p, int b, int cause);
    int u;
    u = unit_of(p);
    // The cause counts only if admission took the packet
    if (p.fate == FATE_EITHER) cut_either[cause]++;
    else cut_exp[cause]++;
    cov.sample_cut(cause);
    cut_held[u] += b;
    p.fate = FATE_DISCARD;
    for (int i = 0; i < expect_q[p.queue].size(); i++)
      if (expect_q[p.queue][i] == p) begin
        expect_q[p.queue].delete(i);
        break;
      end
  endfunction

  // Packets in progress and queued are lost in a reset
  function void block_reset();
    for (int q = 0; q < 64; q++) begin
      for (int i = 0; i < expect_q[q].size(); i++) expect_q[q][i].fate = FATE_DISCARD;
      expect_q[q].delete();
    end
    for (int c = 0; c < 8; c++) begin
      reset_discard[c] = 1;
      if (open_pkt[c] != null) open_pkt[c].fate = FATE_DISCARD;
    end
    for (int u = 0; u < 72; u++) begin
      charged[u] = 0;
      charged_either[u] = 0;
      freed[u] = 0;
      cut_held[u] = 0;
    end
    for (int p = 0; p < 8; p++) begin
      port_pkt[p] = null;
      port_started[p] = 0;
      port_held[p] = 0;
    end
    for (int i = 0; i < PAL_TM_CUT_COUNTERS; i++) begin
      cut_exp[i] = 0;
      cut_either[i] = 0;
    end
    for (int c = 0; c < 8; c++) begin
      taken_lo[c] = 0;
      taken_hi[c] = 0;
      dropped_lo[c] = 0;
      dropped_hi[c] = 0;
      answered[c] = 0;
      sent_class[c] = 0;
    end
    for (int p = 0; p < 8; p++) begin
      sent_pkts[p]  = 0;
      sent_bytes[p] = 0;
    end
    for (int i = 0; i < 64; i++) pause_since[i] = -1;
  endfunction

  // The packet a port starts: the first whose first word matches, in order within each queue
  function tm_pkt identify(int port, bit [63:0] w, bit [7:0] keep, longint now);
    for (int c = 0; c < 8; c++) begin
      int q;
      q = 8 * port + c;
      for (int i = 0; i < expect_q[q].size(); i++) begin
        tm_pkt p;
        bit [63:0] mask;
        p = expect_q[q][i];
        mask = '1;
        if (p.words() == 1) for (int k = 0; k < 8; k++) mask[8*k+:8] = {8{keep[k]}};
        if (p.fate == FATE_TAKE || p.fate == FATE_EITHER) begin
          if ((p.word(0) & mask) == (w & mask) && p.last_cycle >= 0) begin
            // Packets skipped ahead of it were dropped, or cut as overruns
            for (int k = 0; k < i; k++) begin
              tm_pkt s;
              s = expect_q[q].pop_front();
              if (s.fate == FATE_EITHER) begin
                dropped_seen[c]++;
                charged_either[unit_of(s)] -= s.cells;
              end
              else begin
                lossless_missing++;
                charged[unit_of(s)] -= s.cells;
              end
              s.fate = FATE_DISCARD;
            end
            if (p.fate == FATE_EITHER) begin
              p.fate = FATE_TAKE;
              charged_either[unit_of(p)] -= p.cells;
              charged[unit_of(p)] += p.cells;
            end
            return p;
          end
          if (p.fate == FATE_TAKE && !(p.lossless && lossless_cut_allowed != 0)) break;
        end
      end
    end
    return null;
  endfunction

  // One edge of one port
  function void port_edge(int port, longint now, bit valid, bit ready, bit [63:0] data,
                          bit [7:0] keep, bit last);
    tm_pkt p;
    bit took;
    took = valid && ready;

    // Held beat stays unchanged
    if (port_held[port])
      check(valid && data == held_data[port] && keep == held_keep[port] && last == held_last[port],
            "hold", $sformatf("port %0d changed a beat held by TREADY low at cycle %0d", port, now));
    port_held[port] = valid && !ready;
    held_data[port] = data;
    held_keep[port] = keep;
    held_last[port] = last;

    // Pause history
    for (int c = 0; c < 8; c++) begin
      int i;
      i = 8 * port + c;
      if (pause_since[i] >= 0 && !ready) pause_low_ready[i]++;
    end

    if (port_started[port] && !valid) begin
      fail("gap", $sformatf("port %0d dropped TVALID inside %s at cycle %0d", port,
                            port_pkt[port] == null ? "a packet" : port_pkt[port].describe(), now));
      port_started[port] = 0;
      port_pkt[port] = null;
    end
    if (!valid) return;

    if (!port_started[port]) begin
      port_started[port] = 1;
      port_word[port] = 0;
      p = identify(port, data, keep, now);
      port_pkt[port] = p;
      if (p == null) begin
        fail("unexpected", $sformatf("port %0d started a packet that matches no queue head (word %016h) at cycle %0d",
                                     port, data, now));
      end
      else begin
        int i;
        p.start_cycle = now;
        if (record_latency) begin
          longint l;
          l = now - p.last_cycle;
          latency_count++;
          latency_sum += l;
          if (l > latency_worst) latency_worst = l;
          if (l > 12)
            $display("latency: %s took %0d cycles, last ingress beat at %0d, first port beat at %0d",
                     p.describe(), l, p.last_cycle, now);
        end
        i = 8 * port + p.cls;
        if (pause_since[i] >= 0 && now > pause_since[i] + pause_late_bound + pause_low_ready[i])
          fail("pause", $sformatf("%s started on port %0d at cycle %0d, %0d cycles after its pause",
                                  p.describe(), port, now, now - pause_since[i]));
      end
    end
    p = port_pkt[port];
    if (!took) return;

    // Word check
    sent_bytes[port] += $countones(keep);
    if (p != null) begin
      int k;
      bit [7:0] want_keep;
      bit [63:0] mask;
      k = port_word[port];
      want_keep = k == p.words() - 1 ? 8'hFF >> (8 * p.words() - p.len) : 8'hFF;
      mask = '0;
      for (int b = 0; b < 8; b++) mask[8*b+:8] = {8{want_keep[b]}};
      check(keep == want_keep, "keep", $sformatf("%s word %0d on port %0d has TKEEP %02h, expected %02h",
                                                p.describe(), k, port, keep, want_keep));
      check((data & mask) == (p.word(k) & mask), "data", $sformatf(
            "%s word %0d on port %0d is %016h, expected %016h", p.describe(), k, port, data,
            p.word(k)));
      check(last == (k == p.words() - 1), "last", $sformatf(
            "%s word %0d on port %0d has TLAST %0b", p.describe(), k, port, last));
      check(p.port == port, "port", $sformatf("%s sent on port %0d", p.describe(), port));
      if (k % 8 == 0) freed[unit_of(p)]++;
      sent_qbytes[p.queue] += $countones(keep);
    end
    port_word[port]++;
    if (last) begin
      sent_pkts[port]++;
      port_started[port] = 0;
      if (p != null) begin
        int q;
        q = p.queue;
        sent_class[p.cls]++;
        p.fate = FATE_SENT;
        charged[unit_of(p)] -= p.cells;
        freed[unit_of(p)] -= p.cells;
        for (int i = 0; i < expect_q[q].size(); i++)
          if (expect_q[q][i] == p) begin
            expect_q[q].delete(i);
            break;
          end
      end
      port_pkt[port] = null;
    end
  endfunction

  // Pause level of one class on one port
  function void pause_edge(int i, bit level, longint now);
    if (level && pause_since[i] < 0) begin
      pause_since[i] = now;
      pause_low_ready[i] = 0;
    end
    if (!level) pause_since[i] = -1;
  endfunction

  // Packets still owed by the block
  function int owed();
    int n;
    n = 0;
    for (int q = 0; q < 64; q++)
      for (int i = 0; i < expect_q[q].size(); i++)
        if (expect_q[q][i].fate == FATE_TAKE && !(expect_q[q][i].lossless && lossless_cut_allowed != 0))
          n++;
    return n;
  endfunction

  function void summary();
    string kinds;
    if (errors == 0) begin
      $display("PASS");
      return;
    end
    kinds = "";
    foreach (error_kinds[k]) kinds = {kinds, " ", k};
    $display("%0d checks failed", errors);
    $display("failures of:%s", kinds);
  endfunction

  // End of test: what was never sent
  function void final_owed();
    for (int q = 0; q < 64; q++)
      for (int i = 0; i < expect_q[q].size(); i++) begin
        tm_pkt p;
        p = expect_q[q][i];
        if (p.fate == FATE_TAKE) begin
          if (p.lossless && lossless_cut_allowed != 0) begin
            lossless_missing++;
            continue;
          end
          fail("lost", $sformatf("%s was taken and never sent", p.describe()));
        end
        if (p.fate == FATE_EITHER) dropped_seen[p.cls]++;
      end
  endfunction
endclass
