// Reference model: receive side and delivery

// A software re-init written in this cycle, still to be replayed
function bit fl_model::reinit_pending(int s, longint t);
  if (!buckets.exists(t)) return 0;
  foreach (buckets[t][i])
  if (buckets[t][i].kind == EV_WRITE && buckets[t][i].side == s &&
      buckets[t][i].addr == PAL_FL_REG_CTRL && buckets[t][i].data[PAL_FL_CTRL_REINIT_BIT])
    return 1;
  return 0;
endfunction

// The block may or may not use a flit that passes just as its link state
// changes under it
function bit fl_model::uncertain(int s, longint last, longint pass);
  if (link_fall > last && link_fall <= pass + 2) return 1;
  for (int i = req_cycles[s].size() - 1; i >= 0; i--)
  if (req_cycles[s][i] > pass - 2 && req_cycles[s][i] <= pass + 6) return 1;
  return 0;
endfunction

function void fl_model::rx_flit(int s, flit_t f, longint last, longint t);
  fl_side m;
  judge_t j;
  hdr_t h;
  bit unsure;
  bit dropped;
  longint e_before;
  m = side[s];
  if (m.in_reset) return;
  // The ranges are those of the cycle before the flit passes, and the
  // units restart their numbers in the cycle after the flush, so a flit
  // that passes in the flush cycle or the next is judged against the old
  // session. A data or control flit that passes in the flush cycle is
  // then dropped.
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
  if (t == m.flush_cycle && h.ftype < PAL_FL_TYPE_INIT) return;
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
  if (m.state == LK_DOWN && t < m.hold_end && h.ftype == PAL_FL_TYPE_INIT_ACK) m.last_echo = h.echo;
  if (h.ftype == PAL_FL_TYPE_INIT || h.ftype == PAL_FL_TYPE_INIT_ACK) begin
    init_rx(s, h, t);
    return;
  end
  if (m.state != LK_ACTIVE) return;
  unsure = uncertain(s, last, t);

  // Drop the ack and NAK when this cycle decides a flush. The transmit side
  // would take them in the flush cycle, so the NAK is not counted and the
  // flits the ack would release count in TX_LOST.
  dropped = reinit_pending(s, t) || m.flush_decided == t;
  if (dropped && fl_side::near(m.oldest_abs, h.ack + 10'd1) > m.oldest_abs)
    cov.hit(CP_FLUSH_ACK_DROPPED);
  if (dropped && trace)
    $display("[%0d] model: %s drops ack %0d and NAK %0d for the flush", t, names[s], h.ack, h.nak);

  // Ack, then NAK
  if (!dropped) use_ack(s, h.ack, t, unsure);
  if (h.nak == PAL_FL_NAK_SEL && !dropped) begin
    longint f;
    m.last_snak_used = t;
    f = fl_side::near(m.oldest_abs, h.nak_first);
    for (longint n = f; n < f + h.nak_cnt; n++)
    if (n >= m.oldest_abs && n < m.next_abs && !m.replay_due.exists(n))
      m.replay_due[n] = t + REPLAY_BOUND;
    m.cnt[PAL_FL_CNT_SNAK_RCVD]++;
    if (unsure) m.slack_lo[PAL_FL_CNT_SNAK_RCVD]++;
  end
  if (h.nak == PAL_FL_NAK_GOBACK && !dropped) begin
    m.cnt[PAL_FL_CNT_GNAK_RCVD]++;
    if (unsure) m.slack_lo[PAL_FL_CNT_GNAK_RCVD]++;
    go_back(s, t, 1);
  end

  e_before = m.e_abs;
  if (h.ftype == PAL_FL_TYPE_DATA) rx_data(s, h.seq, j.fixed[PAL_FL_PAYLOAD_BYTES*8-1:0], unsure);
  else begin
    longint a;
    a = m.e_abs + ((h.seq - m.e_abs[9:0]) & 10'h3FF);
    if (a > m.h_abs) m.h_abs = a;
  end
  step_e(s);
  if (m.e_abs != e_before) m.ack_moved(t + 1);
endfunction

// An ack the block may not have used is not taken as a bound for replays
function void fl_model::use_ack(int s, bit [9:0] ack, longint t, bit unsure);
  fl_side m;
  longint a;
  m = side[s];
  a = fl_side::near(m.oldest_abs, ack + 10'd1);
  if (a > m.next_abs) begin
    fail(s, $sformatf("model: ack %0d beyond the flits sent (next %0d)", ack, m.next_abs));
    return;
  end
  if (a <= m.oldest_abs) return;
  m.oldest_abs = a;
  if (!unsure) m.note_oldest(t);
  m.rewinds  = 0;
  m.retrains = 0;
  // A timer expiry this close to the ack may have fallen on either side of it
  if (m.rt_count + 4 >= m.replay_timer) m.slack_hi[PAL_FL_CNT_TIMER_REWIND]++;
  if (t - m.expiry_cycle <= 4) m.slack_lo[PAL_FL_CNT_TIMER_REWIND]++;
  m.rt_count = 0;
endfunction

function void fl_model::rx_data(int s, bit [9:0] seq, payload_t p, bit unsure);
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
function void fl_model::step_e(int s);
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

// An INIT_ACK that the rules ask for must leave within ANSWER_BOUND cycles
function void fl_model::owe_answer(int s, longint t);
  if (side[s].answer_by >= 0) return;
  side[s].answer_from = t;
  side[s].answer_by   = t + ANSWER_BOUND;
endfunction

// An INIT or INIT_ACK that passes in a flush cycle is taken by the state
// after the flush, as in any other cycle
function void fl_model::init_rx(int s, hdr_t h, longint t);
  fl_side m;
  m = side[s];
  // Ignore the flit when a fall of the link in its cycle wins
  if (falls_at(t) && (m.state == LK_INIT || m.state == LK_ACTIVE)) begin
    if (trace) $display("[%0d] model: %s ignores INIT or INIT_ACK at the link fall", t, names[s]);
    return;
  end
  if (h.ftype == PAL_FL_TYPE_INIT) begin
    if (m.state == LK_INIT) begin
      if (m.peer_valid && m.peer == h.tag) cov.hit(CP_INIT_REPEATED);
      if (m.learn_peer(h.tag, t)) owe_answer(s, t);
      // A re-init written in the same cycle enters INIT knowing this tag
      if (reinit_pending(s, t)) begin
        m.keep_peer  = 1;
        m.peer_since = t;
        owe_answer(s, t);
      end
    end else if (m.state == LK_ACTIVE) begin
      // A re-init written in the same cycle makes the only flush
      if (reinit_pending(s, t)) begin
        m.keep_peer  = 1;
        m.peer_since = t;
      end else if (m.peer_valid && m.peer == h.tag && t < m.repeat_until)
        cov.hit(CP_INIT_REPEATED);
      else schedule_flush(s, t, 1);
      void'(m.learn_peer(h.tag, t));
      owe_answer(s, t);
    end
    return;
  end

  // INIT_ACK. A re-init written in the same cycle judges it in INIT with
  // the new own tag, which it cannot echo, so its tag is kept and answered.
  if (reinit_pending(s, t) && (m.state == LK_INIT || m.state == LK_ACTIVE)) begin
    void'(m.learn_peer(h.tag, t));
    m.keep_peer  = 1;
    m.peer_since = t;
    owe_answer(s, t);
    return;
  end
  if (m.state == LK_INIT) begin
    if (h.echo == m.tag) begin
      void'(m.learn_peer(h.tag, t));
      m.state = LK_ACTIVE;
      m.active_since = t;
      m.rt_count = 0;
      if (!h.seq[0]) owe_answer(s, t);
      if (trace) $display("[%0d] model: %s enters ACTIVE", t, names[s]);
    end else if (m.learn_peer(h.tag, t)) owe_answer(s, t);
  end else if (m.state == LK_ACTIVE) begin
    if (!m.peer_valid || h.tag != m.peer) begin
      schedule_flush(s, t, 1);
      void'(m.learn_peer(h.tag, t));
      owe_answer(s, t);
    end else if (h.echo == m.tag && !h.seq[0]) owe_answer(s, t);
  end
endfunction

function void fl_model::deliver(int s, payload_t p, longint first, longint t);
  fl_side m;
  longint e_before;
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
  e_before = m.e_abs;
  step_e(s);
  if (m.e_abs != e_before) m.ack_moved(t + 1);
endfunction
