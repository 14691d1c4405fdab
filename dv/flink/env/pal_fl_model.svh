// Transaction-level reference model of two flit link blocks back to back

class fl_model;
  localparam int LAG = 12;
  localparam int PASS_DELAY = 5;
  localparam int FLUSH_GRACE = 8;
  localparam int REQ_DELAY = 6;
  localparam int RPL_MARGIN = 5;
  localparam int REPLAY_BOUND = 1200;
  localparam int TIMER_SLACK = 8;
  localparam int REPEAT_WINDOW = 256;
  // An owed INIT_ACK takes the next boundary, at most four cycles on, and
  // its first beat leaves two cycles later. An INIT bound at the boundary
  // in the cycle that learns the peer tag leaves two cycles after it.
  localparam int ANSWER_BOUND = 6;
  localparam int INIT_SLACK = 2;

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
  int error_kinds[string];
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

  function void fail(int s, string msg, string kind = "check");
    errors++;
    if (!error_kinds.exists(kind)) error_kinds[kind] = 0;
    error_kinds[kind]++;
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
  // it is counted first. A CTRL.RETRAIN write waits for the flits that pass
  // in its cycle, because their acks are applied first and a new peer
  // session among them drops the request.
  function void step(longint t);
    fl_event reqs[$];
    fl_event writes[$];
    if (buckets.exists(t)) begin
      for (int i = 0; i < buckets[t].size(); i++)
      if (buckets[t][i].kind == EV_REQ) reqs.push_back(buckets[t][i]);
      else if (retrain_write(buckets[t][i])) writes.push_back(buckets[t][i]);
      else handle(buckets[t][i], t);
      buckets.delete(t);
    end
    foreach (writes[i]) handle(writes[i], t);
    for (int s = 0; s < 2; s++) timers(s, t);
    foreach (reqs[i]) handle(reqs[i], t);
  endfunction

  function bit retrain_write(fl_event e);
    return e.kind == EV_WRITE && e.addr == PAL_FL_REG_CTRL && e.data[PAL_FL_CTRL_RETRAIN_BIT] &&
        !e.data[PAL_FL_CTRL_REINIT_BIT];
  endfunction

  // Whether the events of edge t hold a fall of the link
  function bit falls_at(longint t);
    if (!buckets.exists(t)) return 0;
    foreach (buckets[t][i]) if (buckets[t][i].kind == EV_LINK && !buckets[t][i].data[0]) return 1;
    return 0;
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
      EV_REQ: if (side[e.side].state == LK_ACTIVE) request_retrain(e.side, t, 1);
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

    // Owed INIT_ACK, dropped when the block leaves INIT and ACTIVE
    if (m.answer_by >= 0) begin
      if (m.state != LK_INIT && m.state != LK_ACTIVE) m.answer_by = -1;
      else if (t > m.answer_by) begin
        fail(s, $sformatf("no INIT_ACK echoing peer tag %0d sent within %0d cycles of cycle %0d",
                          m.peer, ANSWER_BOUND, m.answer_from));
        m.answer_by = -1;
      end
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
    if (side[s].state == LK_ACTIVE) side[s].left_active = t;
    side[s].state = LK_FAILED;
    side[s].irq_status[PAL_FL_IRQ_FAILED_BIT] = 1;
    cov.hit(CP_FAILED);
    if (trace) $display("[%0d] model: %s enters FAILED", t, names[s]);
  endfunction

  // A flush decided in the cycle of a retrain request wins, and the
  // request is dropped, so a block must not then ask the PHY for one
  function void request_retrain(int s, longint t, bit seen);
    if (side[s].flush_decided == t) begin
      if (seen)
        fail(s, $sformatf("retrain requested from cycle %0d, in which a flush was decided", t));
      else if (trace) $display("[%0d] model: %s drops CTRL.RETRAIN for the flush", t, names[s]);
      return;
    end
    retrain_entry(s, t, 0);
  endfunction

  // A data flit whose first beat leaves at edge t or in the two cycles
  // after it was bound by t, and so was transmitted at an entry at t,
  // though the model takes it as sent only at its first beat. A flit bound
  // before a flush belongs to the old session.
  function bit bound_unseen(int s, longint t);
    for (longint c = t; c <= t + 2; c++) begin
      if (!buckets.exists(c)) continue;
      foreach (buckets[c][i])
      if (buckets[c][i].side == s && buckets[c][i].kind == EV_TX &&
          flit_hdr(buckets[c][i].flit).ftype == PAL_FL_TYPE_DATA &&
          longint'(buckets[c][i].data) > side[s].flush_cycle + 2)
        return 1;
    end
    return 0;
  endfunction

  // Whether the fall at edge t muted a new data flit bound at t - 1 or t,
  // which never shows on the wire. With nothing transmitted unacked no
  // replay waits, so the flit is bound at the first edge after its last
  // beat is taken, in ACTIVE, and four cycles or more after the last
  // boundary seen on the wire. An INIT or INIT_ACK still owed takes the
  // boundary first. A control flit muted at t - 1 would hold back a flit
  // whose last beat was taken at t - 1, but it cannot be seen, so that
  // flit is taken as muted.
  function bit muted_at(int s, longint t);
    fl_side m;
    longint ready;
    m = side[s];
    if (m.unacked() > 0 || m.acc.size() <= m.next_abs) return 0;
    if (m.need_init_ack || m.answer_by >= 0) return 0;
    if (buckets.exists(t))
      foreach (buckets[t][i]) if (buckets[t][i].side == s && buckets[t][i].kind == EV_TX) return 0;
    ready = m.whole_at[m.next_abs] + 1;
    if (m.last_start + 2 > ready) ready = m.last_start + 2;
    if (m.active_since + 1 > ready) ready = m.active_since + 1;
    return ready == t - 1 || ready == t;
  endfunction

  // An INIT_ACK still owed is dropped, so the flits after link-up need not
  // follow one. A new flit muted by the fall keeps its number and is
  // unacked until it leaves.
  function void retrain_entry(int s, longint t, bit fall);
    fl_side m;
    m = side[s];
    if (fall && muted_at(s, t)) begin
      m.muted_abs = m.next_abs;
      if (trace) $display("[%0d] model: %s flit %0d muted by the fall", t, names[s], m.next_abs % 1024);
    end
    m.need_init_ack = 0;
    if (m.unacked() > 0 || bound_unseen(s, t)) begin
      if (m.retrains + 1 > m.limit) begin
        enter_failed(s, t);
        return;
      end
      m.retrains++;
    end else m.retrains = 0;
    m.cnt[PAL_FL_CNT_RETRAIN]++;
    m.left_active = t;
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
        // A flit bound in the cycle of the fall or the next does not leave,
        // and the go-back binds it again, so REPLAYED may count it once more
        if (m.state == LK_ACTIVE) begin
          m.slack_hi[PAL_FL_CNT_REPLAYED]++;
          retrain_entry(s, t, 1);
        end else if (m.state == LK_INIT) m.state = LK_DOWN;
      end else if (m.state == LK_RETRAIN) begin
        // Link-up: back to ACTIVE with an uncounted go-back
        m.state = LK_ACTIVE;
        m.active_since = t;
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
    side[s].flush_decided = t;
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
    m.old_tag = m.tag;
    m.old_peer = m.peer;
    m.old_peer_valid = m.peer_valid;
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
      m.peer_valid = m.keep_peer && m.state == LK_INIT;
      if (!m.peer_valid) m.answer_by = -1;
      m.fresh = 0;
    end
    m.keep_peer = 0;
  endfunction

  // Receive side and delivery, in pal_fl_model_rx.svh
  extern function bit reinit_pending(int s, longint t);
  extern function bit uncertain(int s, longint last, longint pass);
  extern function void rx_flit(int s, flit_t f, longint last, longint t);
  extern function void use_ack(int s, bit [9:0] ack, longint t, bit unsure);
  extern function void rx_data(int s, bit [9:0] seq, payload_t p, bit unsure);
  extern function void step_e(int s);
  extern function void owe_answer(int s, longint t);
  extern function void init_rx(int s, hdr_t h, longint t);
  extern function void deliver(int s, payload_t p, longint first, longint t);

  // Transmit side and registers, in pal_fl_model_tx.svh
  extern function void first_beat(int s, longint t);
  extern function void whole_flit(int s, payload_t p, longint t);
  extern function void bad_frame(int s, longint t);
  extern function void tx_flit(int s, flit_t f, longint start, longint t);
  extern function void reg_write(int s, bit [11:0] addr, bit [31:0] data, longint t);
  extern function bit [31:0] reg_value(int s, bit [11:0] addr);
endclass
