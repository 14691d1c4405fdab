// Transaction-level reference model of two flit link blocks back to back

typedef enum int {
  EV_RESET,
  EV_RESET_END,
  EV_LINK,
  EV_RX,
  EV_CUT,
  EV_REQ,
  EV_WRITE,
  EV_FIRST,
  EV_WHOLE,
  EV_BAD,
  EV_TX,
  EV_DELIVER,
  EV_FLUSH
} ev_e;

class fl_event;
  ev_e kind;
  int side;
  longint cycle;
  flit_t flit;
  payload_t payload;
  bit [11:0] addr;
  bit [31:0] data;
endclass

typedef enum int {
  LK_DOWN = 0,
  LK_INIT = 1,
  LK_ACTIVE = 2,
  LK_RETRAIN = 3,
  LK_FAILED = 4
} lk_e;

// What one block must hold and show
class fl_side;
  int id;
  lk_e state;
  bit in_reset;
  bit fresh;
  bit [9:0] tag;
  bit [9:0] peer;
  bit peer_valid;
  int last_echo;
  longint hold_end;
  longint retrain_entry;
  int retrains;
  int rewinds;
  bit [2:0] irq_status;
  bit [2:0] irq_enable;

  // Settings
  int window;
  int replay_timer;
  int nak_retry;
  int ack_bound;
  int refresh;
  int thresh;
  int limit;
  int timeout;

  // Sender
  payload_t acc[$];
  longint next_abs;
  longint oldest_abs;
  bit [9:0] last_ack_sent;
  bit frame_open;
  bit frame_flushed;
  longint rt_count;
  longint expiry_cycle;
  longint flush_cycle;
  longint repeat_until;
  longint last_snak_used;
  longint fail_grace;
  longint acc_at_flush;
  payload_t old_acc[$];
  range_t pre_flush;
  longint lost_slack;
  longint old_next;
  longint flushes;
  longint replay_due[longint];
  longint last_goback;
  bit need_init_ack;
  longint oldest_cycle[$];
  longint oldest_value[$];
  payload_t txhist[1024];

  // Receiver
  longint e_abs;
  longint d_abs;
  longint h_abs;
  bit held[longint];
  bit maybe[longint];
  payload_t store[longint];
  int ed_max;

  // Counters: expected value and the slack allowed below and above it
  longint cnt[PAL_FL_COUNTERS];
  longint slack_lo[PAL_FL_COUNTERS];
  longint slack_hi[PAL_FL_COUNTERS];
  longint lost_tx_flushes;

  function new(int id);
    this.id = id;
    reset_all();
  endfunction

  function void reset_regs();
    window = PAL_FL_RST_WINDOW;
    replay_timer = PAL_FL_RST_REPLAY_TIMER;
    nak_retry = PAL_FL_RST_NAK_RETRY;
    ack_bound = PAL_FL_RST_ACK_BOUND;
    refresh = PAL_FL_RST_REFRESH;
    thresh = PAL_FL_RST_RETRAIN_THRESH;
    limit = PAL_FL_RST_RETRAIN_LIMIT;
    timeout = PAL_FL_RST_RETRAIN_TIMEOUT;
  endfunction

  function void reset_seq();
    acc.delete();
    next_abs   = 0;
    oldest_abs = 0;
    oldest_cycle.delete();
    oldest_value.delete();
    last_ack_sent = 10'h3FF;
    rt_count = 0;
    rewinds = 0;
    e_abs = 0;
    d_abs = 0;
    h_abs = 0;
    held.delete();
    maybe.delete();
    store.delete();
    replay_due.delete();
  endfunction

  function void reset_all();
    state = LK_DOWN;
    in_reset = 1;
    fresh = 1;
    tag = 0;
    peer = 0;
    peer_valid = 0;
    last_echo = -1;
    retrains = 0;
    irq_status = 0;
    irq_enable = 0;
    frame_open = 0;
    frame_flushed = 0;
    flush_cycle = -100;
    repeat_until = -1;
    last_snak_used = -1;
    fail_grace = -100;
    last_goback = -1;
    need_init_ack = 0;
    expiry_cycle = -100;
    reset_regs();
    reset_seq();
    for (int i = 0; i < PAL_FL_COUNTERS; i++) begin
      cnt[i] = 0;
      slack_lo[i] = 0;
      slack_hi[i] = 0;
    end
  endfunction

  function longint unacked();
    return next_abs - oldest_abs;
  endfunction

  // The oldest unacked number as it was at a past cycle
  function longint oldest_at(longint cycle);
    for (int i = oldest_cycle.size() - 1; i >= 0; i--)
    if (oldest_cycle[i] <= cycle) return oldest_value[i];
    return 0;
  endfunction

  function void note_oldest(longint cycle);
    oldest_cycle.push_back(cycle);
    oldest_value.push_back(oldest_abs);
    if (oldest_cycle.size() > 64) begin
      void'(oldest_cycle.pop_front());
      void'(oldest_value.pop_front());
    end
  endfunction

  // Absolute number with low bits s nearest to ref_abs
  static function longint near(longint ref_abs, bit [9:0] s);
    longint base;
    base = ref_abs - 512;
    return base + ((longint'(s) - base) % 1024 + 1024) % 1024;
  endfunction

  function range_t ranges();
    range_t r;
    r.oldest   = oldest_abs[9:0];
    r.next_tx  = next_abs[9:0];
    r.expected = e_abs[9:0];
    return r;
  endfunction
endclass

class fl_model;
  localparam int LAG = 12;
  localparam int PASS_DELAY = 5;
  localparam int FLUSH_GRACE = 8;
  localparam int REQ_DELAY = 6;
  localparam int RPL_MARGIN = 5;
  localparam int REPLAY_BOUND = 1200;
  localparam int TIMER_SLACK = 8;
  localparam int REPEAT_WINDOW = 256;

  fl_side side[2];
  fl_cov cov;
  fl_event buckets[longint][$];
  longint now;
  longint model_time;
  bit link;
  longint link_fall;
  longint link_rise;
  longint req_cycles[2][$];
  int errors;
  int max_errors;
  bit trace;
  string names[2];

  // Delivery record for the scoreboard and the figures
  longint delivered[2];
  longint delivered_in_window[2];
  longint deliver_cycles[2][$];

  function new(fl_cov cov);
    this.cov = cov;
    side[0] = new(0);
    side[1] = new(1);
    names = '{"A", "B"};
    link = 1;
    link_fall = -1000;
    link_rise = 0;
    max_errors = 20;
  endfunction

  function void fail(int s, string msg);
    errors++;
    if (errors <= max_errors) $error("[%0d] side %s: %s", now, names[s], msg);
    if (errors == max_errors) $display("further errors are counted, not printed");
  endfunction

  // ---------------------------------------------------------------------------
  // Observations, timestamped and replayed in order LAG cycles later
  // ---------------------------------------------------------------------------

  function fl_event post(ev_e kind, int s, longint cycle);
    fl_event e;
    e = new();
    e.kind = kind;
    e.side = s;
    e.cycle = cycle;
    buckets[cycle].push_back(e);
    return e;
  endfunction

  function void post_reset(int s, longint cycle);
    void'(post(EV_RESET, s, cycle));
  endfunction

  function void post_reset_end(int s, longint cycle);
    void'(post(EV_RESET_END, s, cycle));
  endfunction

  function void post_link(bit up, longint cycle);
    fl_event e;
    e = post(EV_LINK, 0, cycle);
    e.data = up;
    if (up) link_rise = cycle;
    else link_fall = cycle;
  endfunction

  // The block raises its request in its sixth cycle in RETRAIN, so the
  // entry is replayed six cycles before the request is seen
  function void post_req(int s, longint cycle);
    void'(post(EV_REQ, s, cycle - REQ_DELAY));
    req_cycles[s].push_back(cycle - REQ_DELAY);
  endfunction

  // A received flit passes or fails five cycles after its last beat
  function void post_rx(int s, flit_t f, longint last);
    fl_event e;
    e = post(EV_RX, s, last + PASS_DELAY);
    e.flit = f;
    e.data = 32'(last);
  endfunction

  function void post_cut(int s, longint cycle);
    void'(post(EV_CUT, s, cycle));
  endfunction

  function void post_write(int s, bit [11:0] addr, bit [31:0] data, longint cycle);
    fl_event e;
    e = post(EV_WRITE, s, cycle);
    e.addr = addr;
    e.data = data;
  endfunction

  function void post_first(int s, longint cycle);
    void'(post(EV_FIRST, s, cycle));
  endfunction

  function void post_whole(int s, payload_t p, longint cycle);
    fl_event e;
    e = post(EV_WHOLE, s, cycle);
    e.payload = p;
  endfunction

  function void post_bad(int s, longint cycle);
    void'(post(EV_BAD, s, cycle));
  endfunction

  function void post_tx(int s, flit_t f, longint start);
    fl_event e;
    e = post(EV_TX, s, start);
    e.flit = f;
    e.data = 32'(start);
  endfunction

  function void post_deliver(int s, payload_t p, longint first);
    fl_event e;
    e = post(EV_DELIVER, s, first);
    e.payload = p;
    e.data = 32'(first);
    delivered[s]++;
    delivered_in_window[s]++;
    deliver_cycles[s].push_back(first);
  endfunction

  // Advance the observation clock and replay what is LAG cycles old
  function void tick(longint cycle);
    now = cycle;
    while (model_time <= now - LAG) begin
      step(model_time);
      model_time++;
    end
  endfunction

  // Replay everything, for the end of a test
  function void flush_all();
    while (model_time <= now + 8) begin
      step(model_time);
      model_time++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Model time
  // ---------------------------------------------------------------------------

  // A request is handled after the timers, so that the expiry that raised
  // it is counted first
  function void step(longint t);
    fl_event reqs[$];
    if (buckets.exists(t)) begin
      for (int i = 0; i < buckets[t].size(); i++)
      if (buckets[t][i].kind == EV_REQ) reqs.push_back(buckets[t][i]);
      else handle(buckets[t][i], t);
      buckets.delete(t);
    end
    for (int s = 0; s < 2; s++) timers(s, t);
    foreach (reqs[i]) handle(reqs[i], t);
  endfunction

  function void handle(fl_event e, longint t);
    case (e.kind)
      EV_RESET: begin
        side[e.side].reset_all();
        if (trace) $display("[%0d] model: %s in reset", t, names[e.side]);
      end
      EV_RESET_END: begin
        side[e.side].in_reset = 0;
        side[e.side].hold_end = t + 256;
      end
      EV_LINK: link_event(e.data[0], t);
      EV_RX: rx_flit(e.side, e.flit, longint'(e.data), t);
      EV_CUT: if (!side[e.side].in_reset) side[e.side].cnt[PAL_FL_CNT_CUT]++;
      EV_REQ: if (side[e.side].state == LK_ACTIVE) retrain_entry(e.side, t);
      EV_WRITE: reg_write(e.side, e.addr, e.data, t);
      EV_FIRST: first_beat(e.side, t);
      EV_WHOLE: whole_flit(e.side, e.payload, t);
      EV_BAD: bad_frame(e.side, t);
      EV_TX: tx_flit(e.side, e.flit, longint'(e.data), t);
      EV_FLUSH: flush(e.side, t, e.data[0]);
      default: deliver(e.side, e.payload, longint'(e.data), t);
    endcase
  endfunction

  // Link state, timers and the failed-replay count
  function void timers(int s, longint t);
    fl_side m;
    m = side[s];
    if (m.in_reset) return;
    if (m.state == LK_DOWN && t >= m.hold_end && link) begin
      m.state = LK_INIT;
      if (m.fresh) m.tag = m.last_echo >= 0 ? 10'(m.last_echo + 1) : 10'd1;
      else m.tag = m.tag + 1;
      m.fresh = 0;
      m.peer_valid = 0;
      if (trace) $display("[%0d] model: %s enters INIT with tag %0d", t, names[s], m.tag);
    end
    if (m.state == LK_RETRAIN && !link && t - m.retrain_entry > m.timeout) begin
      enter_failed(s, t);
      cov.hit(CP_FAILED_TIMEOUT);
    end
    if (m.state != LK_ACTIVE) begin
      // Deadlines restart when the link is back
      foreach (m.replay_due[n]) m.replay_due[n] = t + REPLAY_BOUND;
      return;
    end
    begin
      longint gone[$];
      foreach (m.replay_due[n]) begin
        if (n < m.oldest_abs) gone.push_back(n);
        else if (m.replay_due[n] < t) begin
          fail(s, $sformatf(
               "flit %0d, named by a selective NAK, not replayed in %0d cycles",
               n % 1024,
               REPLAY_BOUND
               ));
          gone.push_back(n);
        end
      end
      foreach (gone[i]) m.replay_due.delete(gone[i]);
    end
    if (m.unacked() > 0) begin
      m.rt_count++;
      if (m.rt_count >= m.replay_timer) begin
        m.cnt[PAL_FL_CNT_TIMER_REWIND]++;
        m.expiry_cycle = t;
        if (trace) $display("[%0d] model: %s replay timer expires", t, names[s]);
        cov.hit(CP_TIMER_REWIND);
        go_back(s, t, 1);
      end
    end else m.rt_count = 0;
  endfunction

  function void go_back(int s, longint t, bit counted);
    fl_side m;
    m = side[s];
    cov.hit(CP_GOBACK);
    m.last_goback = t;
    m.rt_count = 0;
    if (!counted || m.unacked() == 0) return;
    if (m.rewinds < 255) m.rewinds++;
    // The request itself is seen at the PHY; only the limit is decided here
    if (m.rewinds > m.thresh) begin
      m.rewinds = 0;
      if (m.retrains + 1 > m.limit) begin
        // The expiry is predicted within a few cycles, so the block may
        // still send and take flits that long
        enter_failed(s, t);
        m.fail_grace = t + TIMER_SLACK;
      end
    end
  endfunction

  function void enter_failed(int s, longint t);
    side[s].state = LK_FAILED;
    side[s].irq_status[PAL_FL_IRQ_FAILED_BIT] = 1;
    cov.hit(CP_FAILED);
    if (trace) $display("[%0d] model: %s enters FAILED", t, names[s]);
  endfunction

  function void retrain_entry(int s, longint t);
    fl_side m;
    m = side[s];
    if (m.unacked() > 0) begin
      if (m.retrains + 1 > m.limit) begin
        enter_failed(s, t);
        return;
      end
      m.retrains++;
    end else m.retrains = 0;
    m.cnt[PAL_FL_CNT_RETRAIN]++;
    m.state = LK_RETRAIN;
    m.rewinds = 0;
    m.retrain_entry = t;
    if (trace) $display("[%0d] model: %s enters RETRAIN", t, names[s]);
  endfunction

  function void link_event(bit up, longint t);
    link = up;
    for (int s = 0; s < 2; s++) begin
      fl_side m;
      m = side[s];
      if (m.in_reset) continue;
      if (!up) begin
        if (m.state == LK_ACTIVE) retrain_entry(s, t);
        else if (m.state == LK_INIT) m.state = LK_DOWN;
      end else if (m.state == LK_RETRAIN) begin
        // Link-up: back to ACTIVE with an uncounted go-back
        m.state = LK_ACTIVE;
        go_back(s, t, 0);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------

  // A flush decided at edge t is counted in the next cycle, ahead of the
  // other observations of that cycle
  function void schedule_flush(int s, longint t, bit by_peer);
    fl_event e;
    e = new();
    e.kind = EV_FLUSH;
    e.side = s;
    e.cycle = t + 1;
    e.data = by_peer;
    buckets[t+1].push_front(e);
  endfunction

  function void flush(int s, longint t, bit by_peer);
    fl_side m;
    longint lost_tx;
    longint lost_rx;
    m = side[s];
    lost_tx = longint'(m.acc.size()) - m.oldest_abs;
    if (trace)
      $display(
          "[%0d] model: %s flush: %0d accepted, oldest %0d, next %0d, frame open %b flushed %b",
          t,
          names[s],
          m.acc.size(),
          m.oldest_abs,
          m.next_abs,
          m.frame_open,
          m.frame_flushed
      );
    m.acc_at_flush = m.acc.size() + ((m.frame_open && !m.frame_flushed) ? 1 : 0);
    m.old_acc = m.acc;
    m.old_next = m.next_abs;
    m.pre_flush = m.ranges();
    m.flushes++;
    if (m.frame_open && !m.frame_flushed) begin
      lost_tx++;
      m.frame_flushed = 1;
      cov.hit(CP_FRAME_FLUSHED);
    end
    lost_rx = 0;
    foreach (m.store[k]) if (k >= m.d_abs) lost_rx++;
    m.cnt[PAL_FL_CNT_TX_LOST] += lost_tx;
    m.slack_hi[PAL_FL_CNT_TX_LOST] += m.lost_slack;
    m.lost_slack = 0;
    m.cnt[PAL_FL_CNT_RX_LOST] += lost_rx;
    if (lost_tx > 0) cov.hit(CP_LOST_TX);
    if (lost_rx > 0) cov.hit(CP_LOST_RX);
    if (lost_tx + lost_rx > 0) m.irq_status[PAL_FL_IRQ_LOST_BIT] = 1;
    cov.hit(by_peer ? CP_FLUSH_PEER_INIT : CP_FLUSH_REINIT);
    if (trace)
      $display(
          "[%0d] model: %s flushes, %0d lost on transmit, %0d on receive",
          t,
          names[s],
          lost_tx,
          lost_rx
      );
    m.reset_seq();
    m.flush_cycle = t;
    m.retrains = 0;
    m.need_init_ack = 1;
    // A new peer session keeps the block ACTIVE with a renewed tag; a
    // software re-init enters INIT, or DOWN with the link down or in the
    // reset hold
    if (by_peer) begin
      m.tag = m.tag + 1;
      m.repeat_until = t + REPEAT_WINDOW;
    end else begin
      if (link && t >= m.hold_end) begin
        m.state = LK_INIT;
        m.tag   = m.tag + 1;
      end else m.state = LK_DOWN;
      m.peer_valid = 0;
      m.fresh = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Receive side
  // ---------------------------------------------------------------------------

  // A software re-init written in this cycle, still to be replayed
  function bit reinit_pending(int s, longint t);
    if (!buckets.exists(t)) return 0;
    foreach (buckets[t][i])
    if (buckets[t][i].kind == EV_WRITE && buckets[t][i].side == s &&
        buckets[t][i].addr == PAL_FL_REG_CTRL && buckets[t][i].data[PAL_FL_CTRL_REINIT_BIT])
      return 1;
    return 0;
  endfunction

  // The block may or may not use a flit that passes just as its link state
  // changes under it
  function bit uncertain(int s, longint last, longint pass);
    if (link_fall > last && link_fall <= pass + 2) return 1;
    for (int i = req_cycles[s].size() - 1; i >= 0; i--)
    if (req_cycles[s][i] > pass - 2 && req_cycles[s][i] <= pass + 6) return 1;
    return 0;
  endfunction

  function void rx_flit(int s, flit_t f, longint last, longint t);
    fl_side m;
    judge_t j;
    hdr_t h;
    bit unsure;
    m = side[s];
    if (m.in_reset) return;
    // The ranges are those of the cycle before the flit passes, and the
    // units restart their numbers in the cycle after the flush, so a flit
    // that passes in the flush cycle or the next is judged against the old
    // session. One that passes in the flush cycle is then dropped.
    j = judge(f, (t >= m.flush_cycle && t <= m.flush_cycle + 1) ? m.pre_flush : m.ranges());
    h = j.hdr;
    cov.cg_rx.sample(j.verdict, j.corr_bytes, h.ftype);
    if (j.verdict == V_UNCORR) begin
      m.cnt[PAL_FL_CNT_UNCORR]++;
      cov.hit(CP_UNCORR);
      return;
    end
    m.cnt[PAL_FL_CNT_CORR_BYTES] += j.corr_bytes;
    if (j.corr_bytes > 0) begin
      m.cnt[PAL_FL_CNT_CORR_FLITS]++;
      cov.hit(CP_CORRECTED);
      if (j.corr_bytes == 4) cov.hit(CP_CORRECTED_4);
    end
    if (j.verdict == V_CRC) begin
      m.cnt[PAL_FL_CNT_CRC_ERR]++;
      cov.hit(CP_CRC_ERR);
      return;
    end
    if (j.verdict == V_HDR) begin
      if (trace)
        $display(
            "[%0d] model: %s header error, type %0d seq %0d ack %0d nak %0d/%0d+%0d, oldest %0d next %0d E %0d state %0d",
            t,
            names[s],
            h.ftype,
            h.seq,
            h.ack,
            h.nak,
            h.nak_first,
            h.nak_cnt,
            m.oldest_abs[9:0],
            m.next_abs[9:0],
            m.e_abs[9:0],
            m.state
        );
      m.cnt[PAL_FL_CNT_HDR_ERR]++;
      cov.hit(CP_HDR_ERR);
      return;
    end
    if (t == m.flush_cycle) return;
    if (trace)
      $display(
          "[%0d] model: %s passes type %0d seq %0d ack %0d nak %0d/%0d+%0d state %0d",
          t,
          names[s],
          h.ftype,
          h.seq,
          h.ack,
          h.nak,
          h.nak_first,
          h.nak_cnt,
          m.state
      );

    // Echo noting in the reset hold
    if (m.state == LK_DOWN && t < m.hold_end && h.ftype == PAL_FL_TYPE_INIT_ACK)
      m.last_echo = h.echo;
    if (h.ftype == PAL_FL_TYPE_INIT || h.ftype == PAL_FL_TYPE_INIT_ACK) begin
      init_rx(s, h, t);
      return;
    end
    if (m.state != LK_ACTIVE) return;
    unsure = uncertain(s, last, t);

    // Ack, then NAK
    use_ack(s, h.ack, t, unsure);
    if (h.nak == PAL_FL_NAK_SEL) begin
      longint f;
      m.last_snak_used = t;
      f = fl_side::near(m.oldest_abs, h.nak_first);
      for (longint n = f; n < f + h.nak_cnt; n++)
      if (n >= m.oldest_abs && n < m.next_abs && !m.replay_due.exists(n))
        m.replay_due[n] = t + REPLAY_BOUND;
      m.cnt[PAL_FL_CNT_SNAK_RCVD]++;
      if (unsure) m.slack_lo[PAL_FL_CNT_SNAK_RCVD]++;
    end
    if (h.nak == PAL_FL_NAK_GOBACK) begin
      m.cnt[PAL_FL_CNT_GNAK_RCVD]++;
      if (unsure) m.slack_lo[PAL_FL_CNT_GNAK_RCVD]++;
      go_back(s, t, 1);
    end

    if (h.ftype == PAL_FL_TYPE_DATA) rx_data(s, h.seq, j.fixed[PAL_FL_PAYLOAD_BYTES*8-1:0], unsure);
    else begin
      longint a;
      a = m.e_abs + ((h.seq - m.e_abs[9:0]) & 10'h3FF);
      if (a > m.h_abs) m.h_abs = a;
    end
    step_e(s);
  endfunction

  // An ack the block may not have used is not taken as a bound for replays
  function void use_ack(int s, bit [9:0] ack, longint t, bit unsure);
    fl_side m;
    longint a;
    m = side[s];
    a = fl_side::near(m.oldest_abs, ack + 10'd1);
    if (a > m.next_abs) begin
      fail(s, $sformatf("model: ack %0d beyond the flits sent (next %0d)", ack, m.next_abs));
      return;
    end
    if (a <= m.oldest_abs) return;
    // The specification does not say whether a flit that passes in the
    // cycle of a re-init write is used, so its ack may be lost to the flush
    if (reinit_pending(s, t)) m.lost_slack += a - m.oldest_abs;
    m.oldest_abs = a;
    if (!unsure) m.note_oldest(t);
    m.rewinds  = 0;
    m.retrains = 0;
    // A timer expiry this close to the ack may have fallen on either side of it
    if (m.rt_count + 4 >= m.replay_timer) m.slack_hi[PAL_FL_CNT_TIMER_REWIND]++;
    if (t - m.expiry_cycle <= 4) m.slack_lo[PAL_FL_CNT_TIMER_REWIND]++;
    m.rt_count = 0;
  endfunction

  function void rx_data(int s, bit [9:0] seq, payload_t p, bit unsure);
    fl_side m;
    fl_side peer;
    int o;
    longint a;
    m = side[s];
    peer = side[1-s];
    o = (seq - m.e_abs[9:0]) & 10'h3FF;
    if (o >= PAL_FL_RX_SPAN) begin
      m.cnt[PAL_FL_CNT_DUP]++;
      if (m.maybe.exists(m.e_abs - (1024 - o))) m.slack_lo[PAL_FL_CNT_DUP]++;
      cov.hit(CP_DUP);
      return;
    end
    a = m.e_abs + o;
    if (m.store.exists(a) || a < m.d_abs) begin
      if (trace)
        $display("[%0d] model: %s duplicate %0d, maybe %b", now, names[s], seq, m.maybe.exists(a));
      m.cnt[PAL_FL_CNT_DUP]++;
      if (m.maybe.exists(a)) m.slack_lo[PAL_FL_CNT_DUP]++;
      cov.hit(CP_DUP);
      return;
    end
    if (p != peer.txhist[seq])
      fail(s, $sformatf("model: passing flit %0d differs from the one sent", seq));
    m.store[a] = p;
    m.held[a]  = 1;
    if (unsure) m.maybe[a] = 1;
    if (a >= m.h_abs) m.h_abs = a + 1;
  endfunction

  // E steps over held flits while E - D is below 128
  function void step_e(int s);
    fl_side m;
    int holes;
    m = side[s];
    while (m.held.exists(
        m.e_abs
    ) && m.e_abs - m.d_abs < PAL_FL_RX_SPAN) begin
      m.held.delete(m.e_abs);
      m.e_abs++;
    end
    if (m.e_abs - m.d_abs == PAL_FL_RX_SPAN) cov.hit(CP_ED_128);
    if (trace && m.e_abs - m.d_abs > 100)
      $display("[%0d] model: %s E %0d D %0d H %0d", now, names[s], m.e_abs, m.d_abs, m.h_abs);
    holes = 0;
    for (longint k = m.e_abs; k < m.h_abs; k++)
    if (!m.held.exists(k) && (k == m.e_abs || m.held.exists(k - 1))) holes++;
    if (holes >= 3) cov.hit(CP_THREE_HOLES);
  endfunction

  function void init_rx(int s, hdr_t h, longint t);
    fl_side m;
    m = side[s];
    if (h.ftype == PAL_FL_TYPE_INIT) begin
      if (m.state == LK_INIT) begin
        if (m.peer_valid && m.peer == h.tag) cov.hit(CP_INIT_REPEATED);
        m.peer = h.tag;
        m.peer_valid = 1;
      end else if (m.state == LK_ACTIVE) begin
        if (m.peer_valid && m.peer == h.tag && t < m.repeat_until) cov.hit(CP_INIT_REPEATED);
        else begin
          schedule_flush(s, t, 1);
          m.peer = h.tag;
          m.peer_valid = 1;
        end
      end
      return;
    end
    if (m.state == LK_INIT) begin
      m.peer = h.tag;
      m.peer_valid = 1;
      if (h.echo == m.tag) begin
        m.state = LK_ACTIVE;
        m.rt_count = 0;
        if (trace) $display("[%0d] model: %s enters ACTIVE", t, names[s]);
      end
    end else if (m.state == LK_ACTIVE && (!m.peer_valid || h.tag != m.peer)) begin
      schedule_flush(s, t, 1);
      m.peer = h.tag;
      m.peer_valid = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Delivery
  // ---------------------------------------------------------------------------

  function void deliver(int s, payload_t p, longint first, longint t);
    fl_side m;
    m = side[s];
    if (m.in_reset) return;
    // A flit whose delivery started as the flush took effect was counted lost
    // by the model's flush, which is placed at the earliest cycle
    if (first == m.flush_cycle) begin
      if (m.cnt[PAL_FL_CNT_RX_LOST] > 0) m.cnt[PAL_FL_CNT_RX_LOST]--;
      return;
    end
    if (m.d_abs >= m.e_abs) begin
      fail(s, $sformatf("delivered a flit beyond E (D %0d, E %0d)", m.d_abs, m.e_abs));
      return;
    end
    if (!m.store.exists(m.d_abs)) fail(s, $sformatf("no held flit at D %0d", m.d_abs));
    else if (m.store[m.d_abs] != p)
      fail(s, $sformatf("delivered flit %0d out of order or corrupted", m.d_abs));
    m.store.delete(m.d_abs);
    m.d_abs++;
    step_e(s);
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit side
  // ---------------------------------------------------------------------------

  function void first_beat(int s, longint t);
    fl_side m;
    m = side[s];
    if (trace)
      $display(
          "[%0d] model: %s first beat, state %0d, %0d accepted, oldest %0d",
          t,
          names[s],
          m.state,
          m.acc.size(),
          m.oldest_abs
      );
    if (m.state != LK_ACTIVE && t - link_fall > 3 && t > m.fail_grace) begin
      if (t - m.flush_cycle <= FLUSH_GRACE && m.flush_cycle >= 0) begin
        m.frame_open = 1;
        m.frame_flushed = 1;
        m.cnt[PAL_FL_CNT_TX_LOST]++;
        m.irq_status[PAL_FL_IRQ_LOST_BIT] = 1;
        return;
      end
      fail(s, $sformatf("first beat taken in link state %0d", m.state));
    end
    if (longint'(m.acc.size()) - m.oldest_abs >= m.window) begin
      fail(s, $sformatf(
           "first beat taken with %0d flits in the window of %0d",
           longint'(m.acc.size()) - m.oldest_abs,
           m.window
           ));
    end
    if (longint'(m.acc.size()) - m.oldest_abs == m.window - 1) cov.hit(CP_WINDOW_FULL);
    m.frame_open = 1;
    m.frame_flushed = 0;
  endfunction

  function void whole_flit(int s, payload_t p, longint t);
    fl_side m;
    m = side[s];
    if (trace)
      $display(
          "[%0d] model: %s whole frame, open %b flushed %b, %0d accepted",
          t,
          names[s],
          m.frame_open,
          m.frame_flushed,
          m.acc.size()
      );
    if (!m.frame_open) return;
    m.frame_open = 0;
    if (m.frame_flushed) return;
    m.acc.push_back(p);
  endfunction

  function void bad_frame(int s, longint t);
    fl_side m;
    m = side[s];
    if (m.frame_open && !m.frame_flushed) begin
      m.cnt[PAL_FL_CNT_FRAMING]++;
      m.irq_status[PAL_FL_IRQ_FRAMING_BIT] = 1;
    end
    m.frame_open = 0;
  endfunction

  function void tx_flit(int s, flit_t f, longint start, longint t);
    fl_side m;
    fl_side rx;
    hdr_t h;
    bit grace;
    m = side[s];
    rx = m;
    h = flit_hdr(f);
    grace = start - m.flush_cycle <= FLUSH_GRACE;
    if (trace)
      $display(
          "[%0d] model: %s sends type %0d seq %0d ack %0d nak %0d/%0d+%0d",
          t,
          names[s],
          h.ftype,
          h.seq,
          h.ack,
          h.nak,
          h.nak_first,
          h.nak_cnt
      );
    if (h.ftype == PAL_FL_TYPE_INIT || h.ftype == PAL_FL_TYPE_INIT_ACK) begin
      if (m.state != LK_INIT && m.state != LK_ACTIVE)
        fail(s, $sformatf("INIT or INIT_ACK sent in link state %0d", m.state));
      if (h.tag != m.tag) fail(s, $sformatf("tag %0d sent, model tag %0d", h.tag, m.tag));
      if (h.ftype == PAL_FL_TYPE_INIT_ACK && (!m.peer_valid || h.echo != m.peer))
        fail(s, $sformatf("INIT_ACK echoes %0d, recorded peer tag %0d", h.echo, m.peer));
      m.need_init_ack = 0;
      return;
    end
    if (m.state != LK_ACTIVE && !grace && start - link_fall > 2 && start > m.fail_grace)
      fail(s, $sformatf("%s flit sent in link state %0d", h.ftype == 0 ? "data" : "control", m.state
           ));
    if (m.need_init_ack && m.flush_cycle >= 0 && start > m.flush_cycle + 2)
      fail(s, "flit of the new session sent ahead of its INIT or INIT_ACK");
    // A flit bound before the flush leaves whole with its old header; the
    // new session starts with INIT or INIT_ACK
    if (m.need_init_ack && start <= m.flush_cycle + 2) begin
      if (h.nak == PAL_FL_NAK_SEL) m.cnt[PAL_FL_CNT_SNAK_SENT]++;
      if (h.nak == PAL_FL_NAK_GOBACK) m.cnt[PAL_FL_CNT_GNAK_SENT]++;
      if (h.ftype == PAL_FL_TYPE_DATA) begin
        longint a;
        a = fl_side::near(m.old_next, h.seq);
        m.slack_hi[PAL_FL_CNT_REPLAYED]++;
        if (a >= m.old_acc.size() || m.old_acc[a] != f[PAL_FL_PAYLOAD_BYTES*8-1:0])
          fail(s, $sformatf(
               "flit %0d left after the flush without a payload of the old session", h.seq));
        m.txhist[h.seq] = f[PAL_FL_PAYLOAD_BYTES*8-1:0];
      end
      return;
    end

    // Ack and NAK fields
    begin
      int moved;
      int room;
      moved = (h.ack - m.last_ack_sent) & 10'h3FF;
      room  = (rx.e_abs[9:0] - 10'd1 - m.last_ack_sent) & 10'h3FF;
      if (moved > room)
        fail(s, $sformatf("ack %0d sent, last %0d, E %0d", h.ack, m.last_ack_sent, rx.e_abs[9:0]));
      m.last_ack_sent = h.ack;
    end
    if (h.nak == PAL_FL_NAK_SEL) begin
      int lead;
      longint last_named;
      m.cnt[PAL_FL_CNT_SNAK_SENT]++;
      lead = (h.nak_first - h.ack) & 10'h3FF;
      last_named = rx.e_abs + ((h.nak_first + h.nak_cnt - 10'd1 - rx.e_abs[9:0]) & 10'h3FF);
      if (lead == 0 || lead > PAL_FL_RX_SPAN)
        fail(s, $sformatf("selective NAK %0d+%0d with ack %0d", h.nak_first, h.nak_cnt, h.ack));
      else if (last_named >= rx.h_abs && last_named - rx.e_abs < PAL_FL_RX_SPAN)
        fail(s, $sformatf(
             "selective NAK %0d+%0d names a number never missing (H %0d)",
             h.nak_first,
             h.nak_cnt,
             rx.h_abs[9:0]
             ));
    end
    if (h.nak == PAL_FL_NAK_GOBACK) m.cnt[PAL_FL_CNT_GNAK_SENT]++;

    if (h.ftype == PAL_FL_TYPE_CTRL) begin
      if (h.seq != m.next_abs[9:0])
        fail(s, $sformatf("control flit SEQ %0d, next %0d", h.seq, m.next_abs[9:0]));
      return;
    end

    // Data: new or replayed
    begin
      longint a;
      a = fl_side::near(m.next_abs, h.seq);
      if (a == m.next_abs) begin
        if (a >= m.acc.size())
          fail(s, $sformatf(
               "flit %0d (number %0d) sent before it was accepted (%0d accepted)",
               h.seq,
               a,
               m.acc.size()
               ));
        else if (m.acc[a] != f[PAL_FL_PAYLOAD_BYTES*8-1:0])
          fail(s, $sformatf("new flit %0d does not carry the accepted payload", h.seq));
        if (a - m.oldest_abs >= PAL_FL_WINDOW_MAX)
          fail(s, $sformatf("flit %0d numbered %0d past the oldest unacked", h.seq, a - m.oldest_abs
               ));
        m.next_abs++;
      end else if (a < m.next_abs && a >= m.next_abs - PAL_FL_WINDOW_MAX) begin
        m.cnt[PAL_FL_CNT_REPLAYED]++;
        m.replay_due.delete(a);
        if (m.last_snak_used > m.last_goback) cov.hit(CP_REPLAY_SELECTIVE);
        // An ack that passes the replay pointer moves it up, so a replay
        // bound a few cycles after the ack was used is never below it
        if (a < m.oldest_at(start - RPL_MARGIN))
          fail(
              s, $sformatf(
              "flit %0d replayed after its ack (oldest %0d)", h.seq, m.oldest_at(start - RPL_MARGIN)
              ));
        if (a >= m.acc.size() || m.acc[a] != f[PAL_FL_PAYLOAD_BYTES*8-1:0])
          fail(s, $sformatf("replayed flit %0d does not carry its payload", h.seq));
      end else fail(s, $sformatf("data flit %0d outside the window (next %0d)", h.seq, m.next_abs));
      m.txhist[h.seq] = f[PAL_FL_PAYLOAD_BYTES*8-1:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  function void reg_write(int s, bit [11:0] addr, bit [31:0] data, longint t);
    fl_side m;
    m = side[s];
    case (addr)
      PAL_FL_REG_CTRL: begin
        // The state changes at the write and the flush follows; both are
        // taken in the flush cycle, so flits bound before it count as old
        if (data[PAL_FL_CTRL_REINIT_BIT]) schedule_flush(s, t, 0);
        else if (data[PAL_FL_CTRL_RETRAIN_BIT] && m.state == LK_ACTIVE) retrain_entry(s, t);
      end
      PAL_FL_REG_IRQ_STATUS: m.irq_status &= ~data[2:0];
      PAL_FL_REG_IRQ_ENABLE: m.irq_enable = data[2:0];
      PAL_FL_REG_WINDOW:
      m.window = data == 0 ? 1 : (data > PAL_FL_WINDOW_MAX ? PAL_FL_WINDOW_MAX : int'(data));
      PAL_FL_REG_REPLAY_TIMER: m.replay_timer = data[15:0];
      PAL_FL_REG_NAK_RETRY: m.nak_retry = data[15:0];
      PAL_FL_REG_ACK_BOUND: m.ack_bound = data[15:0];
      PAL_FL_REG_REFRESH: m.refresh = data[15:0];
      PAL_FL_REG_RETRAIN_THRESH: m.thresh = data[7:0];
      PAL_FL_REG_RETRAIN_LIMIT: m.limit = data[7:0];
      PAL_FL_REG_RETRAIN_TIMEOUT: m.timeout = data[19:0];
      default:
      if (addr >= PAL_FL_REG_COUNTERS && addr < PAL_FL_REG_COUNTERS + 4 * PAL_FL_COUNTERS)
        m.cnt[(addr-PAL_FL_REG_COUNTERS)/4] = 0;
    endcase
  endfunction

  // Register value the model expects, for read-back checks
  function bit [31:0] reg_value(int s, bit [11:0] addr);
    fl_side m;
    m = side[s];
    case (addr)
      PAL_FL_REG_STATUS:
      return {8'd0, 8'(m.retrains), 8'(m.rewinds), 2'd0, 1'b0, link, 1'b0, 3'(m.state)};
      PAL_FL_REG_IRQ_STATUS: return {29'd0, m.irq_status};
      PAL_FL_REG_IRQ_ENABLE: return {29'd0, m.irq_enable};
      PAL_FL_REG_WINDOW: return m.window;
      PAL_FL_REG_REPLAY_TIMER: return m.replay_timer;
      PAL_FL_REG_NAK_RETRY: return m.nak_retry;
      PAL_FL_REG_ACK_BOUND: return m.ack_bound;
      PAL_FL_REG_REFRESH: return m.refresh;
      PAL_FL_REG_RETRAIN_THRESH: return m.thresh;
      PAL_FL_REG_RETRAIN_LIMIT: return m.limit;
      PAL_FL_REG_RETRAIN_TIMEOUT: return m.timeout;
      PAL_FL_REG_TAGS: return {m.peer_valid, 5'd0, m.peer, 6'd0, m.tag};
      PAL_FL_REG_TX_SEQ: return {6'd0, m.next_abs[9:0], 6'd0, m.oldest_abs[9:0]};
      PAL_FL_REG_RX_SEQ: return {6'd0, m.d_abs[9:0], 6'd0, m.e_abs[9:0]};
      default: return 0;
    endcase
  endfunction
endclass
