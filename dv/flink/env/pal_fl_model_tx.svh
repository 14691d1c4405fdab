// Reference model: transmit side and registers

function void fl_model::first_beat(int s, longint t);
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

function void fl_model::whole_flit(int s, payload_t p, longint t);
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
  m.whole_at.push_back(t);
endfunction

function void fl_model::bad_frame(int s, longint t);
  fl_side m;
  m = side[s];
  if (m.frame_open && !m.frame_flushed) begin
    m.cnt[PAL_FL_CNT_FRAMING]++;
    m.irq_status[PAL_FL_IRQ_FRAMING_BIT] = 1;
  end
  m.frame_open = 0;
endfunction

function void fl_model::tx_flit(int s, flit_t f, longint start, longint t);
  fl_side m;
  fl_side rx;
  hdr_t h;
  bit grace;
  bit bound_active;
  m = side[s];
  rx = m;
  h = flit_hdr(f);
  m.last_start = start;
  grace = start - m.flush_cycle <= FLUSH_GRACE;
  // The first beat leaves two cycles after the boundary, so a flit that
  // starts up to two cycles after the block left ACTIVE was bound in ACTIVE
  bound_active = start <= m.left_active + 2;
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
    // An INIT_ACK bound before a flush leaves whole with the tags from before it
    if (start <= m.flush_cycle + 2 && h.tag != m.tag && h.tag == m.old_tag) begin
      if (h.ftype == PAL_FL_TYPE_INIT_ACK && (!m.old_peer_valid || h.echo != m.old_peer))
        fail(s, $sformatf("INIT_ACK bound before the flush echoes %0d, the peer tag then %0d",
                          h.echo, m.old_peer));
      return;
    end
    if (m.state != LK_INIT && m.state != LK_ACTIVE && !bound_active && start - link_fall > 2)
      fail(s, $sformatf("INIT or INIT_ACK sent in link state %0d", m.state));
    if (h.tag != m.tag) fail(s, $sformatf("tag %0d sent, model tag %0d", h.tag, m.tag));
    m.need_init_ack = 0;

    // INIT only while the peer tag is unknown, allowing for one bound earlier
    if (h.ftype == PAL_FL_TYPE_INIT) begin
      if (m.peer_valid && start > m.peer_since + INIT_SLACK)
        fail(s, $sformatf("INIT sent with peer tag %0d known since cycle %0d", m.peer,
                          m.peer_since));
      return;
    end

    // INIT_ACK
    if (!m.peer_valid || h.echo != m.peer)
      fail(s, $sformatf("INIT_ACK echoes %0d, recorded peer tag %0d", h.echo, m.peer));
    else if (start > m.answer_from) m.answer_by = -1;
    return;
  end
  if (m.state != LK_ACTIVE && !grace && !bound_active && start - link_fall > 2 &&
      start > m.fail_grace)
    fail(s, $sformatf("%s flit sent in link state %0d", h.ftype == 0 ? "data" : "control", m.state
         ));
  if (m.need_init_ack && m.flush_cycle >= 0 && start > m.flush_cycle + 2)
    fail(s, "flit of the new session sent ahead of its INIT or INIT_ACK");
  // A flit bound before the flush leaves whole with its old header, also
  // when a retrain then drops the owed INIT_ACK
  if (m.flush_cycle >= 0 && start <= m.flush_cycle + 2) begin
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
    m.ack_left(h.ack, start);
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
      if (m.muted_abs == a) m.muted_abs = -1;
    end else if (a < m.next_abs && a >= m.next_abs - PAL_FL_WINDOW_MAX) begin
      m.cnt[PAL_FL_CNT_REPLAYED]++;
      m.replay_due.delete(a);
      if (m.last_snak_used > m.last_goback) cov.hit(CP_REPLAY_SELECTIVE);
      // An ack that passes the replay pointer moves it up, so a replay
      // bound a few cycles after the ack was used is never below it
      if (a < m.oldest_at(start - RPL_MARGIN))
        fail(s, $sformatf(
             "flit %0d replayed after its ack (oldest %0d)", h.seq, m.oldest_at(start - RPL_MARGIN)
             ));
      if (a >= m.acc.size() || m.acc[a] != f[PAL_FL_PAYLOAD_BYTES*8-1:0])
        fail(s, $sformatf("replayed flit %0d does not carry its payload", h.seq));
    end else fail(s, $sformatf("data flit %0d outside the window (next %0d)", h.seq, m.next_abs));
    m.txhist[h.seq] = f[PAL_FL_PAYLOAD_BYTES*8-1:0];
  end
endfunction

function void fl_model::reg_write(int s, bit [11:0] addr, bit [31:0] data, longint t);
  fl_side m;
  m = side[s];
  case (addr)
    PAL_FL_REG_CTRL: begin
      // The state changes at the write and the flush follows; both are
      // taken in the flush cycle, so flits bound before it count as old
      if (data[PAL_FL_CTRL_REINIT_BIT]) schedule_flush(s, t, 0);
      else if (data[PAL_FL_CTRL_RETRAIN_BIT] && m.state == LK_ACTIVE) request_retrain(s, t, 0);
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
function bit [31:0] fl_model::reg_value(int s, bit [11:0] addr);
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
    PAL_FL_REG_TX_SEQ:
    return {6'd0, 10'(m.next_abs + (m.muted_abs >= 0 ? 1 : 0)), 6'd0, m.oldest_abs[9:0]};
    PAL_FL_REG_RX_SEQ: return {6'd0, m.d_abs[9:0], 6'd0, m.e_abs[9:0]};
    default: return 0;
  endcase
endfunction
