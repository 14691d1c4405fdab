// Receive sequencer unit testbench

module tb;

`ifdef RX_SMALL
  localparam int SEQ_W = 6;
  localparam int SPAN_W = 3;
  localparam int DUP_SPAN = 16;
  localparam int CNT_W = 2;
  localparam int NAK_MAX = 3;
  localparam int QUEUE_W = 1;
  localparam int DATA_W = 256;
  localparam string NAME = "rx_small";
`else
  localparam int SEQ_W = 10;
  localparam int SPAN_W = 7;
  localparam int DUP_SPAN = 256;
  localparam int CNT_W = 4;
  localparam int NAK_MAX = 15;
  localparam int QUEUE_W = 3;
  localparam int DATA_W = 512;
  localparam string NAME = "rx";
`endif
  localparam int SEQS = 1 << SEQ_W;
  localparam int WINDOW = 1 << SPAN_W;
  localparam int QDEPTH = 1 << QUEUE_W;
  localparam int TIMER_W = 16;
  localparam int HELD_W = 9;

  // Flit types and NAK kinds of the interface specification
  localparam logic [2:0] T_DATA = 3'd0;
  localparam logic [2:0] T_CTRL = 3'd1;
  localparam logic [2:0] T_INIT = 3'd2;
  localparam logic [1:0] K_NONE = 2'd0;
  localparam logic [1:0] K_SEL = 2'd1;
  localparam logic [1:0] K_GOBACK = 2'd2;

  // One-way delays of the channel model, in cycles
  localparam int FWD_DELAY = 24;

  // Replay timer of the model sender, well above the NAK retry bound
  localparam int REPLAY_TIMER = 2000;
  localparam int REV_DELAY = 24;

  // Sequencer share of the receive latency: fd_rx_valid to first delivered
  // beat for an in-order flit with nothing waiting (architecture, Receive
  // timing), and the decoder's share (interface, Decoder timing)
  localparam int BYPASS_LAT = 2;
  localparam int DECODER_LAT = 5;
  localparam int LATENCY_TARGET = 12;

  // Third hole of the three-hole case, clear of the second
  localparam int HOLE3 = (WINDOW / 2 > 7) ? WINDOW / 2 : 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Inputs
  logic fk_active = 1'b1;
  logic fk_flush = 1'b0;
  logic fk_linkup = 1'b0;
  logic [TIMER_W-1:0] fk_nak_retry = 16'd200;
  logic fd_rx_valid = 1'b0;
  logic [2:0] fd_rx_type = '0;
  logic [SEQ_W-1:0] fd_rx_seq = '0;
  logic fd_beat_valid = 1'b0;
  logic [1:0] fd_beat_idx = '0;
  logic [DATA_W-1:0] fd_beat_data = '0;
  logic fe_nak_take = 1'b0;

  // Outputs
  wire m_axis_tvalid;
  wire [DATA_W-1:0] m_axis_tdata;
  wire m_axis_tlast;
  wire [SEQ_W-1:0] fq_ack;
  wire fq_nak_valid;
  wire [1:0] fq_nak_kind;
  wire [SEQ_W-1:0] fq_nak_first;
  wire [CNT_W-1:0] fq_nak_cnt;
  wire [SEQ_W-1:0] fq_expected;
  wire [SEQ_W-1:0] fq_deliver;
  wire [HELD_W-1:0] fq_held;
  wire fq_ev_dup;

  pal_fl_rx #(
      .SEQ_W(SEQ_W),
      .SPAN_W(SPAN_W),
      .DUP_SPAN(DUP_SPAN),
      .DATA_W(DATA_W),
      .CNT_W(CNT_W),
      .NAK_MAX(NAK_MAX),
      .QUEUE_W(QUEUE_W),
      .TIMER_W(TIMER_W),
      .HELD_W(HELD_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fk_active(fk_active),
      .fk_flush(fk_flush),
      .fk_linkup(fk_linkup),
      .fk_nak_retry(fk_nak_retry),
      .fd_rx_valid(fd_rx_valid),
      .fd_rx_type(fd_rx_type),
      .fd_rx_seq(fd_rx_seq),
      .fd_beat_valid(fd_beat_valid),
      .fd_beat_idx(fd_beat_idx),
      .fd_beat_data(fd_beat_data),
      .fe_nak_take(fe_nak_take),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .fq_ack(fq_ack),
      .fq_nak_valid(fq_nak_valid),
      .fq_nak_kind(fq_nak_kind),
      .fq_nak_first(fq_nak_first),
      .fq_nak_cnt(fq_nak_cnt),
      .fq_expected(fq_expected),
      .fq_deliver(fq_deliver),
      .fq_held(fq_held),
      .fq_ev_dup(fq_ev_dup)
  );

  // Flit on the channel, numbered without wrap within its session
  typedef struct {
    bit ctrl;
    int num;
    int session;
    longint due;
  } flit_t;

  // Ack and NAK on the way back to the sender
  typedef struct {
    int ack;
    logic [1:0] kind;
    int first;
    int cnt;
    longint due;
  } back_t;

  // NAK bound by the encoder model, numbers without wrap
  typedef struct {
    logic [1:0] kind;
    int first;
    int cnt;
  } nak_t;

  // Range queued by the receive rules and not yet sent
  typedef struct {
    int first;
    int cnt;
    bit retry;
  } range_t;

  longint cycle;
  int errors;
  int session;

  // Channel, driver and sender
  flit_t fwd[$];
  back_t rev[$];
  int drv_beat;
  flit_t drv_flit;
  longint last_start;
  bit drv_hold;
  bit drv_at_linkup;
  int s_next, s_oldest, s_limit, s_ptr;
  bit s_goback;
  range_t s_sel[$];
  int s_idle;
  longint s_boundary;
  int lose_first[int];
  int p_loss, p_rloss, p_gap, p_take, p_ctrl;
  int s_refresh;
  int s_timer;
  bit s_progress;
  bit s_new_ok;

  // Requests for the next cycle
  bit req_flush, req_linkup;
  bit active_req;

  // Encoder model
  longint e_boundary;
  bit enc_on;
  nak_t bound[$];
  longint shown_cycle[$];
  bit nak_was_valid;

  // Receive model: flits received this session, H, D and the NAK rules
  bit m_recv[int];
  int m_high, m_deliver, m_held, m_first_missing;
  range_t m_queue[$];
  bit m_armed, m_goback_maybe;
  bit m_dup_next;
  int m_hole_run, m_prev_e;
  int m_retry_ok[int];

  // Delivery monitor
  int mon_beat, mon_num, mon_session;

  // Checks that wait for their cycle
  longint latency_due[$];
  int latency_bad;

  // Coverage
  int n_data, n_ctrl, n_fresh, n_dup, n_deliv, n_bypass_checked, n_sel, n_goback, n_retry;
  int n_flush, n_flush_mid, n_reset, n_linkup, n_wrap, n_full_cycles, n_inactive_drop;
  int n_trim, n_ctrl_nak, max_span, n_timer_rewind, n_cancel;

  function automatic int wrap(input int s);
    return ((s % SEQS) + SEQS) % SEQS;
  endfunction

  // Number without wrap nearest above a reference
  function automatic int unwrap_from(input int ref_num, input int s);
    return ref_num + wrap(s - ref_num);
  endfunction

  function automatic bit chance(input int per_mille);
    return $urandom_range(999, 0) < per_mille;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("%s cycle %0d: %s", NAME, cycle, msg);
  endtask

  // Payload of a data flit, a fixed function of session, number and beat;
  // bytes 236 to 255 of the flit are zero
  function automatic logic [DATA_W-1:0] payload(input int sess, input int num, input int beat);
    logic [DATA_W-1:0] d;
    logic [31:0] h;
    h = 32'h9e3779b9 ^ (sess * 32'h85ebca6b) ^ (num * 32'hc2b2ae35) ^ (beat * 32'h27d4eb2f);
    for (int w = 0; w < DATA_W / 32; w++) begin
      h = h ^ (h << 13);
      h = h ^ (h >> 17);
      h = h ^ (h << 5);
      d[w*32+:32] = h;
    end
    if (beat == 3 && DATA_W == 512) d[DATA_W-1:352] = '0;
    return d;
  endfunction

  task automatic model_clear();
    m_recv.delete();
    m_high = 0;
    m_deliver = 0;
    m_held = 0;
    m_first_missing = 0;
    m_queue.delete();
    m_armed = 0;
    m_goback_maybe = 0;
    m_dup_next = 0;
    m_hole_run = 0;
    m_prev_e = 0;
    m_retry_ok.delete();
  endtask

  task automatic sender_clear();
    fwd.delete();
    rev.delete();
    s_next = 0;
    s_oldest = 0;
    s_ptr = 0;
    s_goback = 0;
    s_sel.delete();
    s_idle = 0;
    s_timer = 0;
    s_progress = 0;
    lose_first.delete();
  endtask

  // Receive rules: a data or control flit that passed every check, in ACTIVE
  task automatic model_queue_run(input int from, input int run);
    if (run == 0) return;
    if (m_armed) return;
    if (run > NAK_MAX) begin
      m_queue.delete();
      m_armed = 1;
      return;
    end
    if (m_queue.size() >= QDEPTH) m_goback_maybe = 1;
    m_queue.push_back('{first: from, cnt: run, retry: 0});
  endtask

  task automatic model_flit(input flit_t f);
    int e_abs;
    e_abs = unwrap_from(m_deliver, int'(fq_expected));
    if (!f.ctrl) begin
      n_data++;
      if (m_recv.exists(f.num)) begin
        m_dup_next = 1;
        n_dup++;
        return;
      end
      if (f.num - e_abs >= WINDOW || f.num < e_abs)
        fail($sformatf("flit %0d sent outside the receive range from %0d", f.num, e_abs));
      m_recv[f.num] = 1;
      m_held++;
      n_fresh++;
      while (m_recv.exists(m_first_missing)) m_first_missing++;
      if (f.num >= m_high) begin
        model_queue_run(m_high, f.num - m_high);
        m_high = f.num + 1;
      end
    end else begin
      n_ctrl++;
      if (f.num > m_high) begin
        n_ctrl_nak++;
        model_queue_run(m_high, f.num - m_high);
        m_high = f.num;
      end
    end
  endtask

  // Check a NAK the encoder model bound, with the ack beside it
  task automatic check_bound(input logic [1:0] kind, input int ack, input int first, input int cnt);
    int e_abs, f_abs, idx;
    e_abs = unwrap_from(m_deliver, wrap(ack + 1));
    if (kind == K_GOBACK) begin
      n_goback++;
      if (wrap(first) != wrap(ack + 1))
        fail($sformatf("go-back first %0d with ack %0d", first, ack));
      if (cnt != 0) fail($sformatf("go-back count %0d", cnt));
      if (!m_armed && !m_goback_maybe) fail("go-back NAK that no rule armed");
      m_queue.delete();
      m_armed = 0;
      m_goback_maybe = 0;
      bound.push_back('{kind: kind, first: e_abs, cnt: 0});
      return;
    end
    if (kind != K_SEL) begin
      fail($sformatf("NAK kind %0d", kind));
      return;
    end
    n_sel++;
    if (m_armed) fail("selective NAK sent while a go-back was armed");
    if (cnt < 1 || cnt > NAK_MAX) fail($sformatf("selective NAK count %0d", cnt));
    if (wrap(first - ack - 1) + cnt > WINDOW)
      fail($sformatf("NAK %0d+%0d names a number at or below ack %0d", first, cnt, ack));
    f_abs = unwrap_from(e_abs, first);
    bound.push_back('{kind: kind, first: f_abs, cnt: cnt});

    // Pop the queued range it came from, trimmed against E; ranges wholly
    // below E ahead of it were dropped
    idx = -1;
    for (int i = 0; i < m_queue.size(); i++) begin
      int lo, hi;
      lo = (m_queue[i].first > e_abs) ? m_queue[i].first : e_abs;
      hi = m_queue[i].first + m_queue[i].cnt;
      if (hi <= e_abs) continue;
      if (lo == f_abs && hi - lo == cnt) begin
        idx = i;
        if (lo != m_queue[i].first) n_trim++;
        if (m_queue[i].retry) n_retry++;
        break;
      end
      if (!m_queue[i].retry) break;
    end
    if (idx < 0) begin
      foreach (m_retry_ok[k]) begin
        if (k <= f_abs && k + m_retry_ok[k] == f_abs + cnt) begin
          n_retry++;
          m_retry_ok.delete(k);
          return;
        end
      end
    end
    if (idx < 0) begin
      fail($sformatf("selective NAK %0d+%0d matches no queued range", f_abs, cnt));
      return;
    end
    for (int i = 0; i <= idx; i++) void'(m_queue.pop_front());
  endtask

  // Hole timer of the rules, on the E seen at the port: it runs in ACTIVE
  // while E is missing below H, and restarts when E moves or it fires
  task automatic model_hole_timer(input int e_abs, input bit active_then);
    int next_held;
    bit hole;
    next_held = m_high;
    for (int n = e_abs + 1; n < m_high; n++) begin
      if (m_recv.exists(n)) begin
        next_held = n;
        break;
      end
    end
    hole = active_then && !m_recv.exists(e_abs) && e_abs < m_high;
    if (!hole || e_abs != m_prev_e) m_hole_run = 0;
    else begin
      m_hole_run++;
      if (m_hole_run >= fk_nak_retry) begin
        m_hole_run = 0;
        m_retry_ok[e_abs] = next_held - e_abs;
        if (!m_armed && m_queue.size() == 0) begin
          if (next_held - e_abs > NAK_MAX) m_goback_maybe = 1;
          else m_queue.push_back('{first: e_abs, cnt: next_held - e_abs, retry: 1});
        end else if (next_held - e_abs > NAK_MAX) m_goback_maybe = 1;
      end
    end
    m_prev_e = e_abs;
  endtask

  // An armed go-back is dropped unsent once E has reached H
  task automatic model_goback_drop(input int e_abs);
    if (e_abs == m_high) begin
      m_armed = 0;
      m_goback_maybe = 0;
    end
  endtask

  // Replay timer of the peer sender: a go-back when nothing was acked for
  // REPLAY_TIMER cycles
  task automatic sender_timer();
    if (!fk_active || s_oldest == s_next || s_progress) s_timer = 0;
    else if (++s_timer >= REPLAY_TIMER) begin
      s_timer = 0;
      s_goback = 1;
      s_ptr = s_oldest;
      s_sel.delete();
      n_timer_rewind++;
    end
    s_progress = 0;
  endtask

  // Sender of the peer: replays, new flits and control flits at its boundaries
  task automatic sender_step();
    flit_t f;
    bit have;
    if (cycle < s_boundary) return;
    have = 0;
    f.session = session;
    f.ctrl = 0;
    if (s_goback) begin
      if (s_ptr < s_oldest) s_ptr = s_oldest;
      if (s_ptr < s_next) begin
        f.num = s_ptr++;
        have  = 1;
      end else s_goback = 0;
    end
    while (!have && s_sel.size() != 0) begin
      if (s_sel[0].first < s_oldest) begin
        int cut;
        cut = s_oldest - s_sel[0].first;
        s_sel[0].first = s_oldest;
        s_sel[0].cnt -= cut;
      end
      if (s_sel[0].cnt <= 0) begin
        void'(s_sel.pop_front());
        continue;
      end
      f.num = s_sel[0].first;
      s_sel[0].first++;
      s_sel[0].cnt--;
      if (s_sel[0].cnt == 0) void'(s_sel.pop_front());
      have = 1;
    end
    if (!have && s_new_ok && s_next < s_limit && s_next - s_oldest < WINDOW) begin
      f.num = s_next++;
      have  = 1;
    end
    if (!have && s_idle >= s_refresh && s_refresh > 0) begin
      f.ctrl = 1;
      f.num  = s_next;
      have   = 1;
    end
    if (!have) begin
      s_idle++;
      s_boundary = cycle + 1;
      return;
    end
    s_idle = 0;
    s_boundary = cycle + 4;
    if (!f.ctrl && lose_first.exists(f.num) && lose_first[f.num] > 0) begin
      lose_first[f.num]--;
      return;
    end
    if (chance(p_loss)) return;
    f.due = cycle + FWD_DELAY;
    fwd.push_back(f);
  endtask

  // Acks and NAKs reaching the sender; the ack first, then the NAK
  task automatic sender_receive();
    while (rev.size() != 0 && rev[0].due <= cycle) begin
      back_t b;
      int a_abs;
      b = rev.pop_front();
      a_abs = s_oldest - 1 + wrap(b.ack - (s_oldest - 1));
      if (a_abs + 1 > s_oldest && a_abs + 1 <= s_next) begin
        s_oldest   = a_abs + 1;
        s_progress = 1;
      end
      if (b.kind == K_GOBACK) begin
        s_timer = 0;
        s_goback = 1;
        s_ptr = s_oldest;
        s_sel.delete();
      end else if (b.kind == K_SEL) begin
        int f_abs;
        f_abs = s_oldest - 1 + wrap(b.first - (s_oldest - 1));
        s_sel.push_back('{first: f_abs, cnt: b.cnt, retry: 0});
      end
    end
  endtask

  // Encoder: at each of its boundaries it sends the ack and may bind the NAK
  task automatic encoder_step();
    back_t b;
    fe_nak_take = 1'b0;
    if (!enc_on || !fk_active || fk_flush || cycle < e_boundary) return;
    e_boundary = cycle + 4 + $urandom_range(2, 0);
    b.ack = int'(fq_ack);
    b.kind = K_NONE;
    b.first = 0;
    b.cnt = 0;
    if (fq_nak_valid && chance(p_take)) begin
      fe_nak_take = 1'b1;
      b.kind = fq_nak_kind;
      b.first = int'(fq_nak_first);
      b.cnt = int'(fq_nak_cnt);
      check_bound(fq_nak_kind, int'(fq_ack), int'(fq_nak_first), int'(fq_nak_cnt));
    end
    b.due = cycle + REV_DELAY;
    if (chance(p_rloss)) return;
    rev.push_back(b);
  endtask

  // Decoder side: one flit at least every four cycles, beats on consecutive cycles
  task automatic driver_step(input bit may_start, output bit started, output flit_t f);
    started = 0;
    fd_rx_valid = 1'b0;
    fd_beat_valid = 1'b0;
    if (drv_beat > 0) begin
      fd_beat_valid = 1'b1;
      fd_beat_idx = 2'(drv_beat);
      fd_beat_data = payload(drv_flit.session, drv_flit.num, drv_beat);
      drv_beat = (drv_beat == 3) ? 0 : drv_beat + 1;
      return;
    end
    if (!may_start || drv_hold || fwd.size() == 0 || fwd[0].due > cycle || cycle - last_start < 4)
      return;
    if (chance(p_gap)) return;
    f = fwd.pop_front();
    started = 1;
    last_start = cycle;
    fd_rx_valid = 1'b1;
    fd_rx_type = f.ctrl ? T_CTRL : T_DATA;
    fd_rx_seq = SEQ_W'(wrap(f.num));
    if (!f.ctrl) begin
      drv_flit = f;
      fd_beat_valid = 1'b1;
      fd_beat_idx = 2'd0;
      fd_beat_data = payload(f.session, f.num, 0);
      drv_beat = 1;
    end
  endtask

  // Delivered beats: four on consecutive cycles, in order, each flit once
  task automatic monitor_step();
    if (mon_beat > 0) begin
      if (!m_axis_tvalid) begin
        fail($sformatf("flit %0d stopped after beat %0d", mon_num, mon_beat - 1));
        mon_beat = 0;
        return;
      end
      if (m_axis_tdata !== payload(mon_session, mon_num, mon_beat))
        fail($sformatf("flit %0d beat %0d data differs", mon_num, mon_beat));
      if (m_axis_tlast !== (mon_beat == 3))
        fail($sformatf("flit %0d TLAST on beat %0d", mon_num, mon_beat));
      mon_beat = (mon_beat == 3) ? 0 : mon_beat + 1;
      return;
    end
    if (!m_axis_tvalid) return;
    mon_num = m_deliver;
    mon_session = session;
    if (!m_recv.exists(mon_num)) fail($sformatf("flit %0d delivered but never received", mon_num));
    if (m_axis_tdata !== payload(mon_session, mon_num, 0))
      fail($sformatf("flit %0d beat 0 data differs", mon_num));
    if (m_axis_tlast) fail($sformatf("flit %0d TLAST on beat 0", mon_num));
    if (latency_due.size() != 0) begin
      if (latency_due[0] == cycle) begin
        void'(latency_due.pop_front());
        n_bypass_checked++;
      end
    end
    m_deliver++;
    m_held--;
    n_deliv++;
    if (wrap(mon_num) == SEQS - 1) n_wrap++;
    mon_beat = 1;
  endtask

  // State at the ports against the rules
  task automatic check_state();
    int e_abs, span;
    e_abs = unwrap_from(m_deliver, int'(fq_expected));
    span  = wrap(int'(fq_expected) - int'(fq_deliver));
    if (int'(fq_deliver) != wrap(m_deliver))
      fail($sformatf("D %0d, model %0d", fq_deliver, wrap(m_deliver)));
    if (int'(fq_held) != m_held) fail($sformatf("held %0d, model %0d", fq_held, m_held));
    if (fq_ev_dup !== m_dup_next)
      fail($sformatf("duplicate event %0d, model %0d", fq_ev_dup, m_dup_next));
    m_dup_next = 0;
    if (span > WINDOW) fail($sformatf("E-D is %0d", span));
    if (span > max_span) max_span = span;
    if (span == WINDOW) n_full_cycles++;
    if (e_abs > m_first_missing)
      fail($sformatf("E %0d passed missing flit %0d", e_abs, m_first_missing));
    if (fq_nak_valid && fq_nak_kind == K_SEL && wrap(
            int'(fq_nak_first) - int'(fq_ack) - 1
        ) + int'(fq_nak_cnt) > WINDOW)
      fail("presented NAK names a number at or below its ack");
    while (latency_due.size() != 0 && latency_due[0] < cycle) begin
      void'(latency_due.pop_front());
      latency_bad++;
      fail("in-order flit with nothing waiting was not delivered two cycles later");
    end
  endtask

  // Flush: the held flits are reported in the flush cycle, then dropped
  task automatic do_flush();
    if (mon_beat != 0) n_flush_mid++;
    if (int'(fq_held) != m_held)
      fail($sformatf("held %0d at the flush, model %0d", fq_held, m_held));
    fk_flush = 1'b1;
    $display("%s: flush at cycle %0d with %0d flits held", NAME, cycle, m_held);
    session++;
    model_clear();
    sender_clear();
    latency_due.delete();
    s_limit = 0;
    n_flush++;
  endtask

  // Link-up after a retrain: the NAK queue empties and the sender goes back
  task automatic do_linkup();
    active_req = 1'b1;
    fk_linkup  = 1'b1;
    m_queue.delete();
    m_armed = 0;
    m_goback_maybe = 0;
    m_retry_ok.delete();
    s_goback = 1;
    s_ptr = s_oldest;
    s_sel.delete();
    n_linkup++;
    $display("%s: link-up at cycle %0d", NAME, cycle);
  endtask

  // One cycle: look at the outputs, then drive the inputs for the next edge
  task automatic tick();
    bit started, quiet;
    flit_t f;
    bit active_then;
    @(negedge clk);
    cycle++;
    active_then = fk_active;
    fk_flush = 1'b0;
    fk_linkup = 1'b0;
    fe_nak_take = 1'b0;
    if (!rst_n) return;
    monitor_step();
    check_state();
    if (fq_nak_valid && !nak_was_valid) shown_cycle.push_back(cycle);
    nak_was_valid = fq_nak_valid;
    model_hole_timer(unwrap_from(m_deliver, int'(fq_expected)), active_then);
    quiet = req_flush || req_linkup;
    if (req_flush) do_flush();
    if (req_linkup) do_linkup();
    req_flush  = 0;
    req_linkup = 0;
    fk_active  = active_req;
    sender_receive();
    sender_timer();
    sender_step();
    if (!quiet) encoder_step();
    model_goback_drop(unwrap_from(m_deliver, int'(fq_expected)));
    driver_step(!quiet || (drv_at_linkup && !fk_flush && fk_linkup), started, f);
    if (started) begin
      bit in_order;
      in_order = !f.ctrl && wrap(f.num) == int'(fq_expected) && fq_expected == fq_deliver &&
          (mon_beat == 0 || mon_beat == 3);
      if (fk_active) model_flit(f);
      else n_inactive_drop++;
      if (in_order && fk_active) latency_due.push_back(cycle + BYPASS_LAT);
    end
  endtask

  task automatic run(input int n);
    repeat (n) tick();
  endtask

  task automatic knobs(input int loss, input int rloss, input int gap, input int take,
                       input int refresh);
    p_loss = loss;
    p_rloss = rloss;
    p_gap = gap;
    p_take = take;
    s_refresh = refresh;
  endtask

  // Let every flit sent so far arrive and be delivered
  task automatic drain(input int limit);
    int i;
    for (i = 0; i < limit; i++) begin
      tick();
      if (s_next == s_limit && s_oldest == s_next && fwd.size() == 0 && m_deliver == m_first_missing
          && m_deliver == s_next && mon_beat == 0 && drv_beat == 0)
        break;
    end
    run(20);
    if (m_deliver != s_limit)
      fail($sformatf("drain ended with %0d of %0d delivered", m_deliver, s_limit));
  endtask

  // Reset under traffic, and a flit in the first cycle after it ends
  task automatic reset_now(input int len);
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    fd_rx_valid = 1'b0;
    fd_beat_valid = 1'b0;
    fe_nak_take = 1'b0;
    drv_beat = 0;
    mon_beat = 0;
    session++;
    model_clear();
    sender_clear();
    latency_due.delete();
    s_limit = 0;
    repeat (len) begin
      @(negedge clk);
      cycle++;
      if (m_axis_tvalid) fail("m_axis_tvalid high in reset");
    end
    rst_n = 1'b1;
    n_reset++;
    $display("%s: reset released at cycle %0d", NAME, cycle);
  endtask

  task automatic first_cycle_flit();
    flit_t f;
    f.ctrl = 0;
    f.num = 0;
    f.session = session;
    f.due = 0;
    s_next = 1;
    s_limit = 1;
    fd_rx_valid = 1'b1;
    fd_rx_type = T_DATA;
    fd_rx_seq = '0;
    fd_beat_valid = 1'b1;
    fd_beat_idx = 2'd0;
    fd_beat_data = payload(session, 0, 0);
    drv_flit = f;
    drv_beat = 1;
    last_start = cycle;
    model_flit(f);
    latency_due.push_back(cycle + BYPASS_LAT);
  endtask

  // Scripted losses and their NAKs
  task automatic expect_naks(input string what, input nak_t want[$]);
    if (bound.size() != want.size()) begin
      fail($sformatf("%s: %0d NAKs bound, %0d expected", what, bound.size(), want.size()));
      foreach (bound[i])
      $display(
          "  bound %0d: kind %0d first %0d count %0d",
          i,
          bound[i].kind,
          bound[i].first,
          bound[i].cnt
      );
      return;
    end
    foreach (want[i]) begin
      if (bound[i].kind != want[i].kind || bound[i].first != want[i].first || bound[i].cnt != want[i].cnt)
        fail($sformatf(
             "%s: NAK %0d is kind %0d first %0d count %0d, expected kind %0d first %0d count %0d",
             what,
             i,
             bound[i].kind,
             bound[i].first,
             bound[i].cnt,
             want[i].kind,
             want[i].first,
             want[i].cnt
             ));
    end
  endtask

  task automatic scripted_start(input int base);
    bound.delete();
    shown_cycle.delete();
    s_limit = base;
  endtask

  initial begin
    nak_t want[$];
    int base, t0;
    int train_len[] = '{1, 2, 7, 30, 60};
    errors  = 0;
    cycle   = 0;
    session = 0;
    model_clear();
    sender_clear();
    mon_beat = 0;
    drv_beat = 0;
    last_start = -100;
    s_boundary = 0;
    e_boundary = 0;
    enc_on = 1;
    s_new_ok = 1;
    drv_hold = 0;
    drv_at_linkup = 0;
    req_flush = 0;
    req_linkup = 0;
    active_req = 1;
    latency_bad = 0;
    knobs(0, 0, 0, 1000, 64);
    fk_nak_retry = 16'd400;

    $display("%s: reset and a flit in the first cycle after it", NAME);
    reset_now(3);
    first_cycle_flit();
    run(20);
    drain(500);

    // In-order stream, every flit straight through
    $display("%s: in-order stream and the bypass latency", NAME);
    s_limit = s_next + 4 * WINDOW;
    run(4 * WINDOW * 4 + 100);
    drain(2000);
    $display("%s: %0d in-order flits delivered two cycles after fd_rx_valid, %0d later", NAME,
             n_bypass_checked, latency_bad);
    if (n_bypass_checked < 2 * WINDOW) fail("too few bypass deliveries checked");
    $display("%s: receive latency %0d + %0d = %0d cycles from the last PHY beat, target %0d", NAME,
             DECODER_LAT, BYPASS_LAT, DECODER_LAT + BYPASS_LAT, LATENCY_TARGET);

    // One hole
    $display("%s: one lost flit", NAME);
    base = s_next;
    scripted_start(base + 10);
    lose_first[base+5] = 1;
    drain(3000);
    want.delete();
    want.push_back('{kind: K_SEL, first: base + 5, cnt: 1});
    expect_naks("one hole", want);

    // Three holes in one window
    $display("%s: three holes in one window", NAME);
    base = s_next;
    scripted_start(base + HOLE3 + 4);
    lose_first[base+1] = 1;
    for (int i = 3; i < 3 + ((NAK_MAX < 3) ? NAK_MAX : 3); i++) lose_first[base+i] = 1;
    lose_first[base+HOLE3] = 1;
    drain(4000);
    want.delete();
    want.push_back('{kind: K_SEL, first: base + 1, cnt: 1});
    want.push_back('{kind: K_SEL, first: base + 3, cnt: (NAK_MAX < 3) ? NAK_MAX : 3});
    want.push_back('{kind: K_SEL, first: base + HOLE3, cnt: 1});
    expect_naks("three holes", want);

    // A run longer than the longest selective NAK
    $display("%s: a run of %0d lost flits", NAME, NAK_MAX + 1);
    base = s_next;
    scripted_start(base + NAK_MAX + 4);
    for (int i = 1; i <= NAK_MAX + 1; i++) lose_first[base+i] = 1;
    drain(4000);
    want.delete();
    want.push_back('{kind: K_GOBACK, first: base + 1, cnt: 0});
    expect_naks("long run", want);

    // More holes than the NAK queue holds, with the encoder not taking
    $display("%s: %0d holes with the NAK queue full", NAME, QDEPTH + 1);
    base = s_next;
    scripted_start(base + 2 * (QDEPTH + 1) + 2);
    for (int i = 0; i <= QDEPTH; i++) lose_first[base+1+2*i] = 1;
    p_take = 0;
    run(2 * (QDEPTH + 2) * 4 + FWD_DELAY + 20);
    if (!(fq_nak_valid && fq_nak_kind == K_GOBACK)) fail("full NAK queue did not arm a go-back");
    p_take = 1000;
    drain(4000);
    want.delete();
    want.push_back('{kind: K_GOBACK, first: base + 1, cnt: 0});
    expect_naks("queue overflow", want);

    // A lost last flit found by the next control flit
    $display("%s: control flit beyond H", NAME);
    base = s_next;
    scripted_start(base + 6);
    lose_first[base+4] = 1;
    lose_first[base+5] = 1;
    s_refresh = 30;
    drain(3000);
    want.delete();
    want.push_back('{kind: K_SEL, first: base + 4, cnt: 2});
    expect_naks("control flit", want);
    s_refresh = 64;

    // A queued range that E enters before it is sent goes out trimmed
    $display("%s: NAK trimmed against E", NAME);
    base = s_next;
    scripted_start(base + 6);
    for (int i = 1; i <= ((NAK_MAX < 3) ? NAK_MAX : 3); i++) lose_first[base+i] = 1;
    p_take = 0;
    run(FWD_DELAY + 8 * 4 + 10);
    if (!fq_nak_valid) fail("no NAK waiting before the replay");
    s_sel.push_back('{first: base + 1, cnt: 1, retry: 0});
    run(FWD_DELAY + 20);
    p_take = 1000;
    drain(3000);
    want.delete();
    want.push_back('{kind: K_SEL, first: base + 2, cnt: ((NAK_MAX < 3) ? NAK_MAX : 3) - 1});
    expect_naks("trim", want);

    // Hole timer: the NAK is lost twice on the way back
    $display("%s: hole timer expiry and its retry NAK", NAME);
    fk_nak_retry = 16'd120;
    base = s_next;
    scripted_start(base + 8);
    lose_first[base+3] = 1;
    p_rloss = 1000;
    run(FWD_DELAY + 8 * 4 + 2 * 120 + 10);
    p_rloss = 0;
    drain(3000);
    want.delete();
    for (int i = 0; i < 3; i++) want.push_back('{kind: K_SEL, first: base + 3, cnt: 1});
    if (bound.size() < 3)
      fail($sformatf("hole timer: %0d NAKs bound, at least 3 expected", bound.size()));
    else begin
      for (int i = 0; i < bound.size(); i++) begin
        if (bound[i].kind != K_SEL || bound[i].first != base + 3 || bound[i].cnt != 1)
          fail($sformatf("hole timer: NAK %0d is %0d+%0d", i, bound[i].first, bound[i].cnt));
      end
      for (int i = 2; i < shown_cycle.size(); i++) begin
        longint gap;
        gap = shown_cycle[i] - shown_cycle[i-1];
        $display("%s: hole timer retry %0d presented %0d cycles after the one before", NAME, i - 1,
                 gap);
        if (gap != 120) fail($sformatf("hole timer retries %0d cycles apart, NAK_RETRY 120", gap));
      end
      if (shown_cycle.size() < 3) fail("fewer than two hole timer retries presented");
    end
    fk_nak_retry = 16'd400;

    // Lost last flits and a lost NAK, with nothing held behind the hole
    $display("%s: hole timer with no flit held behind the hole", NAME);
    fk_nak_retry = 16'd120;
    t0 = n_timer_rewind;
    base = s_next;
    scripted_start(base + 6);
    lose_first[base+4] = 1;
    lose_first[base+5] = 1;
    s_refresh = 30;
    p_rloss = 1000;
    run(FWD_DELAY + 6 * 4 + 60);
    p_rloss = 0;
    drain(3000);
    s_refresh = 64;
    if (bound.size() < 2)
      fail($sformatf("lost NAK: %0d NAKs bound, at least 2 expected", bound.size()));
    foreach (bound[i]) begin
      if (bound[i].kind != K_SEL || bound[i].first != base + 4 || bound[i].cnt != 2)
        fail($sformatf("lost NAK: NAK %0d is %0d+%0d", i, bound[i].first, bound[i].cnt));
    end
    if (n_timer_rewind != t0) fail("lost NAK recovered by the sender's replay timer");
    fk_nak_retry = 16'd400;

    // Link-up empties the NAK queue and keeps the receive state. The NAK
    // presented in the first cycle back in ACTIVE is the one the first flit
    // would carry.
    foreach (train_len[t]) begin
      $display("%s: link-up after %0d cycles of training empties the NAK queue", NAME,
               train_len[t]);
      base = s_next;
      scripted_start(base + 12);
      lose_first[base+2] = 1;
      lose_first[base+6] = 1;
      p_take = 0;
      run(FWD_DELAY + 14 * 4 + 10);
      if (!fq_nak_valid) fail("no NAK waiting before link-up");
      active_req = 1'b0;
      run(train_len[t]);
      req_linkup = 1;
      tick();
      if (fq_nak_valid)
        fail($sformatf(
             "NAK %0d+%0d from before the retrain presented in the first cycle in ACTIVE",
             fq_nak_first,
             fq_nak_cnt
             ));
      p_take = 1000;
      drain(3000);
    end

    // A run found by a flit that passes in the first cycle back in ACTIVE
    // is queued like any other
    $display("%s: missing run found in the link-up cycle", NAME);
    base = s_next;
    scripted_start(base + 4);
    lose_first[base+2] = 1;
    while (fwd.size() == 0 || fwd[0].num != base + 3) tick();
    drv_hold = 1;
    while (fwd[0].due > cycle || cycle - last_start < 4 || drv_beat != 0) tick();
    active_req = 1'b0;
    tick();
    req_linkup = 1;
    drv_at_linkup = 1;
    drv_hold = 0;
    tick();
    drv_at_linkup = 0;
    if (!(last_start == cycle && fd_rx_valid && fd_rx_seq == SEQ_W'(wrap(base + 3))))
      fail("flit did not pass in the link-up cycle");
    drain(3000);
    want.delete();
    want.push_back('{kind: K_SEL, first: base + 2, cnt: 1});
    expect_naks("run found at link-up", want);

    // Flits that arrive outside ACTIVE are not used
    $display("%s: flits outside ACTIVE are dropped unused", NAME);
    base = s_next;
    scripted_start(base + 40);
    run(FWD_DELAY + 10 * 4);
    active_req = 1'b0;
    run(15 * 4);
    active_req = 1'b1;
    drain(6000);
    if (n_inactive_drop == 0) fail("no flit arrived outside ACTIVE");

    // E-D up to the window after a long hole
    $display("%s: long hole, then E-D up to the window", NAME);
    repeat (3) begin
      base = s_next;
      scripted_start(base + 2 * WINDOW);
      lose_first[base] = 1;
      p_rloss = 1000;
      run(WINDOW * 4 + FWD_DELAY + 40);
      p_rloss = 0;
      drain(20000);
    end
    $display("%s: E-D reached %0d of %0d, held there for %0d cycles", NAME, max_span, WINDOW,
             n_full_cycles);

    // An armed go-back dropped unsent once E reaches H: the sender's own
    // replay timer fills the run while the encoder takes nothing
    $display("%s: armed go-back dropped when E reaches H", NAME);
    base = s_next;
    scripted_start(base + NAK_MAX + 4);
    for (int i = 1; i <= NAK_MAX + 1; i++) lose_first[base+i] = 1;
    p_take = 0;
    run(FWD_DELAY + (NAK_MAX + 6) * 4 + 10);
    if (!(fq_nak_valid && fq_nak_kind == K_GOBACK)) fail("long run did not arm a go-back");
    run(REPLAY_TIMER + 200);
    if (fq_nak_valid) fail("armed go-back still presented with E at H");
    p_take = 1000;
    drain(3000);
    want.delete();
    expect_naks("go-back dropped", want);

    // Flushes in the middle of traffic
    $display("%s: flushes in the middle of traffic", NAME);
    for (int k = 0; k < 64 && (k < 16 || n_flush_mid == 0 || n_cancel == 0); k++) begin
      knobs(20, 0, 100, 1000, 40);
      s_limit = s_next + 64;
      run($urandom_range(120, 30));
      req_flush = 1;
      tick();
    end
    knobs(0, 0, 0, 1000, 40);
    s_limit = s_next + 8;
    drain(3000);
    $display("%s: %0d flushes, %0d in mid-delivery, %0d dropping a flit before its first beat left",
             NAME, n_flush, n_flush_mid, n_cancel);
    if (n_flush_mid == 0 || n_cancel == 0) fail("flush in mid-delivery not reached");

    // Random traffic with losses both ways, duplicates and sequence wraps
    $display("%s: random traffic with losses both ways", NAME);
    knobs(60, 60, 100, 700, 40);
    fk_nak_retry = 16'd160;
    s_limit = s_next + 3 * SEQS;
    run(3 * SEQS * 6);
    knobs(0, 0, 0, 1000, 40);
    drain(40000);

    // Random traffic with flushes, link-ups and resets
    $display("%s: flushes, link-ups and resets under traffic", NAME);
    repeat (12) begin
      knobs(40, 40, 100, 600, 40);
      s_limit = s_next + SEQS;
      run($urandom_range(1500, 200));
      case ($urandom_range(
          2, 0
      ))
        0: begin
          req_flush = 1;
          tick();
        end
        1: begin
          active_req = 1'b0;
          run($urandom_range(40, 4));
          req_linkup = 1;
          tick();
        end
        default: begin
          reset_now($urandom_range(4, 1));
          first_cycle_flit();
        end
      endcase
      s_limit = s_next + SEQS;
      run($urandom_range(600, 100));
    end
    knobs(0, 0, 0, 1000, 40);
    s_limit = s_next;
    drain(40000);

    $display("%s: %0d data and %0d control flits, %0d stored, %0d duplicates, %0d delivered", NAME,
             n_data, n_ctrl, n_fresh, n_dup, n_deliv);
    $display(
        "%s: %0d selective NAKs (%0d hole timer retries, %0d trimmed), %0d go-backs, %0d from control flits, %0d sender timer rewinds",
        NAME, n_sel, n_retry, n_trim, n_goback, n_ctrl_nak, n_timer_rewind);
    $display(
        "%s: %0d flushes (%0d in mid-delivery), %0d link-ups, %0d resets, %0d wraps, %0d dropped outside ACTIVE",
        NAME, n_flush, n_flush_mid, n_linkup, n_reset, n_wrap, n_inactive_drop);
    if (n_dup == 0 || n_goback == 0 || n_retry == 0 || n_wrap == 0 || n_flush == 0)
      fail("a case was not reached");
    if (n_trim == 0) fail("no NAK was trimmed against E");

    if (errors == 0) $display("PASS: pal_fl_rx unit test (%s), %0d cycles", NAME, cycle);
    else $display("FAIL: pal_fl_rx unit test (%s), %0d errors", NAME, errors);
    $finish;
  end

  // Flushes that drop a flit in the output stage, for coverage only
  always @(posedge clk) if (rst_n && dut.u_buf.cancel) n_cancel++;

  // Cycle watchdog
  initial begin
    #4000000;
    $error("%s: watchdog expired", NAME);
    $finish;
  end

endmodule
