// Reference model events and the state of one block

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
  bit keep_peer;
  longint peer_since;
  longint answer_from;
  longint answer_by;
  bit [9:0] old_tag;
  bit [9:0] old_peer;
  bit old_peer_valid;
  int last_echo;
  longint hold_end;
  longint retrain_entry;
  longint left_active;
  longint flush_decided;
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
  longint whole_at[$];
  longint next_abs;
  longint muted_abs;
  longint last_start;
  longint active_since;
  longint oldest_abs;
  bit [9:0] last_ack_sent;
  longint ack_since;
  longint ack_moves[$];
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
    whole_at.delete();
    next_abs   = 0;
    muted_abs  = -1;
    oldest_abs = 0;
    oldest_cycle.delete();
    oldest_value.delete();
    last_ack_sent = 10'h3FF;
    ack_since = -1;
    ack_moves.delete();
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
    keep_peer = 0;
    peer_since = -1;
    answer_from = -1;
    answer_by = -1;
    old_tag = 0;
    old_peer = 0;
    old_peer_valid = 0;
    last_echo = -1;
    retrains = 0;
    irq_status = 0;
    irq_enable = 0;
    frame_open = 0;
    frame_flushed = 0;
    flush_cycle = -100;
    flush_decided = -100;
    left_active = -100;
    repeat_until = -1;
    last_snak_used = -1;
    fail_grace = -100;
    last_goback = -1;
    need_init_ack = 0;
    expiry_cycle = -100;
    last_start = -100;
    active_since = -100;
    reset_regs();
    reset_seq();
    for (int i = 0; i < PAL_FL_COUNTERS; i++) begin
      cnt[i] = 0;
      slack_lo[i] = 0;
      slack_hi[i] = 0;
    end
  endfunction

  // Record a peer tag and tell whether it is new or changed
  function bit learn_peer(bit [9:0] peer_tag, longint cycle);
    bit changed;
    changed = !peer_valid || peer != peer_tag;
    if (changed) peer_since = cycle;
    peer = peer_tag;
    peer_valid = 1;
    return changed;
  endfunction

  // E moved, so that the ack reads its new value from cycle c on. The ack
  // is pending from the first such cycle in which it differs from the ack
  // of the last data or control flit that left.
  function void ack_moved(longint c);
    ack_moves.push_back(c);
    if (ack_moves.size() > 16) void'(ack_moves.pop_front());
    if (ack_since < 0 && e_abs[9:0] - 10'd1 != last_ack_sent) ack_since = c;
  endfunction

  // A data or control flit with ack a left from cycle start. It was bound
  // two cycles earlier with the ack of the cycle before that, so a move
  // from start - 2 on is still pending.
  function void ack_left(bit [9:0] a, longint start);
    last_ack_sent = a;
    ack_since = -1;
    if (e_abs[9:0] - 10'd1 == a) return;
    foreach (ack_moves[i])
    if (ack_moves[i] >= start - 2) begin
      ack_since = ack_moves[i];
      return;
    end
    ack_since = start - 2;
  endfunction

  // A new flit that a link fall muted is unacked, though it never left
  function longint unacked();
    return next_abs - oldest_abs + (muted_abs >= 0 ? 1 : 0);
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
