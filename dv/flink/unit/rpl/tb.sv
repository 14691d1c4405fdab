// Replay controller unit testbench

module tb;

  localparam int SEQ_W = 10;
  localparam int SEQS = 1 << SEQ_W;
  localparam int FLITS = 128;
  localparam int DATA_W = 512;
  localparam int QDEPTH = 8;
  localparam int TYPE_DATA = 0;
  localparam int TYPE_CTRL = 1;
  localparam int TYPE_INIT = 2;
  localparam int NAK_SEL = 1;
  localparam int NAK_GOBACK = 2;

  // Cycles a due replay may wait to be presented after its state settles
  localparam int SHOW_LAT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Inputs
  logic fk_active = 1'b1;
  logic fk_flush = 1'b0;
  logic fk_linkup = 1'b0;
  logic fk_retrain_start = 1'b0;
  logic [15:0] fk_replay_timer = 16'd400;
  logic [7:0] fk_retrain_thresh = 8'd8;
  logic [SEQ_W-1:0] ft_new_seq = '0;
  logic [95:0] ft_new_share = '0;
  logic ft_beat_valid = 1'b0;
  logic [1:0] ft_beat_idx = '0;
  logic [SEQ_W-1:0] ft_beat_seq = '0;
  logic [DATA_W-1:0] ft_beat_data = '0;
  logic fe_new_take = 1'b0;
  logic fe_rpl_take = 1'b0;
  logic fd_rx_valid = 1'b0;
  logic [2:0] fd_rx_type = '0;
  logic [SEQ_W-1:0] fd_rx_ack = '0;
  logic [1:0] fd_rx_nak = '0;
  logic [SEQ_W-1:0] fd_rx_nak_first = '0;
  logic [3:0] fd_rx_nak_cnt = '0;

  // Outputs
  wire fr_rpl_valid;
  wire [SEQ_W-1:0] fr_rpl_seq;
  wire [95:0] fr_rpl_share;
  wire fr_beat_valid;
  wire [1:0] fr_beat_idx;
  wire [DATA_W-1:0] fr_beat_data;
  wire [7:0] fr_unacked;
  wire [SEQ_W-1:0] fr_oldest;
  wire [SEQ_W-1:0] fr_next_tx;
  wire fr_retrain_req;
  wire fr_ack_progress;
  wire [7:0] fr_rewinds;
  wire fr_ev_snak_rcvd;
  wire fr_ev_gnak_rcvd;
  wire fr_ev_timer_rewind;

  pal_fl_rpl dut (
      .clk(clk),
      .rst_n(rst_n),
      .fk_active(fk_active),
      .fk_flush(fk_flush),
      .fk_retrain_start(fk_retrain_start),
      .fk_replay_timer(fk_replay_timer),
      .fk_retrain_thresh(fk_retrain_thresh),
      .ft_new_seq(ft_new_seq),
      .ft_new_share(ft_new_share),
      .ft_beat_valid(ft_beat_valid),
      .ft_beat_idx(ft_beat_idx),
      .ft_beat_seq(ft_beat_seq),
      .ft_beat_data(ft_beat_data),
      .fe_new_take(fe_new_take),
      .fe_rpl_take(fe_rpl_take),
      .fd_rx_valid(fd_rx_valid),
      .fd_rx_type(fd_rx_type),
      .fd_rx_ack(fd_rx_ack),
      .fd_rx_nak(fd_rx_nak),
      .fd_rx_nak_first(fd_rx_nak_first),
      .fd_rx_nak_cnt(fd_rx_nak_cnt),
      .fr_rpl_valid(fr_rpl_valid),
      .fr_rpl_seq(fr_rpl_seq),
      .fr_rpl_share(fr_rpl_share),
      .fr_beat_valid(fr_beat_valid),
      .fr_beat_idx(fr_beat_idx),
      .fr_beat_data(fr_beat_data),
      .fr_unacked(fr_unacked),
      .fr_oldest(fr_oldest),
      .fr_next_tx(fr_next_tx),
      .fr_retrain_req(fr_retrain_req),
      .fr_ack_progress(fr_ack_progress),
      .fr_rewinds(fr_rewinds),
      .fr_ev_snak_rcvd(fr_ev_snak_rcvd),
      .fr_ev_gnak_rcvd(fr_ev_gnak_rcvd),
      .fr_ev_timer_rewind(fr_ev_timer_rewind)
  );

  // Reference model of the sender rules, numbers counted without wrap
  typedef struct {
    longint first;
    int cnt;
  } range_t;
  range_t m_queue[$];
  longint m_oldest, m_next, m_gb_ptr, m_gb_end;
  bit m_active_q;
  int m_timer, m_fails;
  bit e_progress, e_snak, e_gnak, e_timer, e_retrain_req;

  // Flits as written: payload share and beats, by number
  logic [95:0] w_share[longint];
  // Beats are packed per flit, because Verilator stops with an internal
  // error on an unpacked array inside an associative array
  logic [3:0][DATA_W-1:0] w_beat[longint];

  // Beats the stand-ins send or expect, by step
  typedef struct {
    longint at;
    int idx;
    longint seq;
    logic [DATA_W-1:0] data;
  } beat_t;
  beat_t tx_beats [$];
  beat_t rpl_beats[$];

  // Inputs as the edge samples them. The ack and NAK of a flit are used in
  // the cycle after the decoder presents them.
  bit a_active, a_flush, a_rstart, a_new, a_rpl, a_rx, a_rpl_valid;
  int a_type, a_nak, a_cnt, a_timer, a_thresh;
  longint a_ack, a_first;
  bit d_rx;
  int d_nak, d_cnt;
  logic [SEQ_W-1:0] d_ack, d_first;
  logic [SEQ_W-1:0] a_rpl_seq;

  // Stand-in knobs and state
  int p_new, p_take, p_ack, p_snak, p_gnak, p_stale, p_ctrl, p_init, p_flush, window;
  bit hold_acks, lnk_auto, retrain_now;
  longint last_take, step;
  int gap, retrain_left;

  // Results
  int errors;
  int n_new, n_replayed, n_gb, n_timer, n_snak, n_over, n_gnak, n_progress, n_flush;
  int n_retrain, n_linkup, n_retrain_req, n_wrap, n_full_1, n_full_128, n_trim, n_gap_take;
  int n_reset, n_ahead, n_linkup_shown, n_linkup_taken, n_pass_gb, n_pass_range;

  function automatic bit chance(input int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("step %0d: %s", step, msg);
  endtask

  function automatic longint unwrap(input logic [SEQ_W-1:0] v, input longint near);
    longint d;
    d = (longint'(v) - near) % SEQS;
    if (d < 0) d += SEQS;
    if (d >= SEQS / 2) d -= SEQS;
    return near + d;
  endfunction

  task automatic model_reset();
    m_queue.delete();
    m_oldest = 0;
    m_next = 0;
    m_gb_ptr = 0;
    m_gb_end = 0;
    m_timer = 0;
    m_fails = 0;
    {e_progress, e_snak, e_gnak, e_timer, e_retrain_req} = '0;
  endtask

  // Candidate of the model state: the go-back sweep, then the queue head
  // trimmed against oldest
  function automatic bit m_cand(output longint seq, output bit from_gb);
    from_gb = 0;
    seq = 0;
    if (m_gb_ptr < m_gb_end) begin
      from_gb = 1;
      seq = m_gb_ptr;
      return 1;
    end
    if (m_queue.size() == 0) return 0;
    if (m_queue[0].first + m_queue[0].cnt <= m_oldest || m_oldest == m_next) return 0;
    seq = (m_queue[0].first < m_oldest) ? m_oldest : m_queue[0].first;
    return 1;
  endfunction

  // Apply the inputs of one cycle
  task automatic model_step();
    bit use_rx, ack_ok, gnak, snak, full, over, hit, run, rewind, counted, has;
    bit from_gb;
    longint cand, oldest_new, next_pre;
    {e_progress, e_snak, e_gnak, e_timer, e_retrain_req} = '0;
    has = m_cand(cand, from_gb);
    next_pre = m_next;

    if (a_flush) begin
      n_flush++;
      model_reset();
      m_active_q = a_active;
        return;
    end

    use_rx = a_rx;
    ack_ok = use_rx && a_ack + 1 > m_oldest && a_ack + 1 <= m_next;
    oldest_new = ack_ok ? a_ack + 1 : m_oldest;
    gnak = use_rx && a_nak == NAK_GOBACK;
    snak = use_rx && a_nak == NAK_SEL;
    full = m_queue.size() == QDEPTH;
    over = snak && full;
    run = a_active && m_active_q && m_oldest != m_next;
    hit = run && !ack_ok && !gnak && (m_timer + 1 >= a_timer);
    rewind = gnak || hit || over || a_rstart;
    counted = gnak || hit || over;

    // A take steps the source it came from
    if (a_rpl && a_rpl_valid) begin
      if (!has) fail("take with no replay due in the model");
      else if (from_gb) m_gb_ptr++;
      else begin
        m_queue[0].cnt -= int'(cand - m_queue[0].first) + 1;
        m_queue[0].first = cand + 1;
      end
    end else if (m_queue.size() != 0 && !(m_gb_ptr < m_gb_end)) begin
      // Trim the head in place
      if (m_queue[0].first < m_oldest) begin
        m_queue[0].cnt -= int'(m_oldest - m_queue[0].first);
        m_queue[0].first = m_oldest;
      end
    end

    // Drop a head with nothing left, one a cycle
    if (m_queue.size() != 0 && (m_queue[0].cnt <= 0 || m_queue[0].first + m_queue[0].cnt <= m_oldest
        || (m_oldest == m_next && m_queue[0].first >= m_oldest)))
      void'(m_queue.pop_front());

    // Ack, counting those that pass the go-back pointer or the head range
    if (ack_ok) begin
      n_progress++;
      if (m_gb_ptr < m_gb_end && m_gb_ptr < oldest_new) n_pass_gb++;
      if (m_queue.size() != 0 && m_queue[0].first < oldest_new && !(m_gb_ptr < m_gb_end))
        n_pass_range++;
      if (m_gb_ptr < m_gb_end) begin
        if (m_gb_end <= oldest_new) m_gb_ptr = m_gb_end;
        else if (m_gb_ptr < oldest_new) m_gb_ptr = oldest_new;
      end
      m_oldest = oldest_new;
    end

    // Go-back, or queue a selective range
    if (rewind) begin
      if (m_queue.size() != 0 || (m_gb_ptr < m_gb_end)) n_gb++;
      m_gb_ptr = m_oldest;
      m_gb_end = next_pre;
      m_queue.delete();
    end else if (snak) begin
      range_t r;
      r.first = a_first;
      r.cnt   = a_cnt;
      m_queue.push_back(r);
    end
    if (over) n_over++;
    if (hit) n_timer++;
    if (gnak) n_gnak++;
    if (snak) n_snak++;

    if (a_new) m_next++;

    // Failed replays
    if (ack_ok) m_fails = 0;
    if (counted && m_oldest != next_pre && !a_rstart) begin
      if (m_fails < 255) m_fails++;
      e_retrain_req = m_fails > a_thresh;
    end
    if (a_rstart || m_oldest == m_next) m_fails = 0;
    if (e_retrain_req) n_retrain_req++;

    // Replay timer
    if (!run || ack_ok || rewind) m_timer = 0;
    else m_timer++;
    m_active_q = a_active;

    e_progress = ack_ok;
    e_snak = snak;
    e_gnak = gnak;
    e_timer = hit;
    if (m_next % SEQS < m_oldest % SEQS) n_wrap++;
  endtask

  task automatic check_outputs();
    longint cand;
    bit from_gb, has;
    if (int'(fr_oldest) != m_oldest % SEQS || int'(fr_next_tx) != m_next % SEQS)
      fail($sformatf(
           "oldest %0d next %0d, model %0d %0d",
           fr_oldest,
           fr_next_tx,
           m_oldest % SEQS,
           m_next % SEQS
           ));
    if (int'(fr_unacked) != m_next - m_oldest)
      fail($sformatf("unacked %0d, model %0d", fr_unacked, m_next - m_oldest));
    if (fr_ack_progress != e_progress || fr_ev_snak_rcvd != e_snak || fr_ev_gnak_rcvd != e_gnak
        || fr_ev_timer_rewind != e_timer)
      fail($sformatf(
           "events %b, model %b",
           {
             fr_ack_progress, fr_ev_snak_rcvd, fr_ev_gnak_rcvd, fr_ev_timer_rewind
           },
           {
             e_progress, e_snak, e_gnak, e_timer
           }
           ));
    if (int'(fr_rewinds) != m_fails) fail($sformatf("rewinds %0d, model %0d", fr_rewinds, m_fails));
    if (fr_retrain_req != e_retrain_req)
      fail($sformatf("retrain request %0d, model %0d", fr_retrain_req, e_retrain_req));

    // The presented flit is the model's candidate, with its share
    has = m_cand(cand, from_gb);
    if (fr_rpl_valid) begin
      if (!has) fail($sformatf("flit %0d presented with no replay due", fr_rpl_seq));
      else if (int'(fr_rpl_seq) != cand % SEQS)
        fail($sformatf("presented %0d, model %0d", fr_rpl_seq, cand % SEQS));
      else if (fr_rpl_share !== w_share[cand]) fail($sformatf("share of replayed flit %0d", cand));
    end
    gap = (has && !fr_rpl_valid) ? gap + 1 : 0;
    if (gap > SHOW_LAT) fail($sformatf("flit %0d due but not presented", cand));
  endtask

  // Replayed beats come on the four cycles after the take
  task automatic check_beats();
    if (rpl_beats.size() != 0 && rpl_beats[0].at == step) begin
      beat_t e;
      e = rpl_beats.pop_front();
      if (!fr_beat_valid || int'(fr_beat_idx) != e.idx)
        fail($sformatf("replayed beat %0d of flit %0d missing", e.idx, e.seq));
      else if (fr_beat_data !== e.data)
        fail($sformatf("replayed beat %0d of flit %0d differs", e.idx, e.seq));
    end else if (fr_beat_valid) fail("unexpected replayed beat");
  endtask

  // Transmit side: beats of new flits, then the encoder's choice
  task automatic drive_tx();
    longint cand;
    bit from_gb, has;
    ft_beat_valid = 0;
    if (tx_beats.size() != 0 && tx_beats[0].at == step + 1) begin
      beat_t e;
      e = tx_beats.pop_front();
      ft_beat_valid = 1;
      ft_beat_idx = 2'(e.idx);
      ft_beat_seq = SEQ_W'(e.seq % SEQS);
      ft_beat_data = e.data;
    end
    fe_new_take = 0;
    fe_rpl_take = 0;
    if (step + 1 - last_take < 4 || !fk_active) return;
    has = m_cand(cand, from_gb);
    if (fr_rpl_valid) begin
      if (chance(p_take)) begin
        fe_rpl_take = 1;
        last_take   = step + 1;
        if (fk_linkup) n_linkup_taken++;
        for (int b = 0; b < 4; b++) rpl_beats.push_back('{step + 1 + b, b, cand, w_beat[cand][b]});
        n_replayed++;
      end
    end else if (chance(p_new) && m_next - m_oldest < window) begin
      if (has) begin
        n_ahead++;
        return;
      end
      fe_new_take = 1;
      last_take   = step + 1;
      ft_new_seq  = SEQ_W'(m_next % SEQS);
      for (int w = 0; w < 3; w++) ft_new_share[32*w+:32] = $urandom();
      w_share[m_next] = ft_new_share;
      for (int b = 0; b < 4; b++) begin
        for (int w = 0; w < DATA_W / 32; w++) w_beat[m_next][b][32*w+:32] = $urandom();
        tx_beats.push_back('{step + 2 + b, b, m_next, w_beat[m_next][b]});
      end
      n_new++;
      if (m_next - m_oldest + 1 == window && window == 1) n_full_1++;
      if (m_next - m_oldest + 1 == window && window == 128) n_full_128++;
    end
  endtask

  // Receive side: acks and NAKs in the sender's range, as the decoder passes them
  task automatic drive_rx();
    longint un;
    fd_rx_valid = 0;
    fd_rx_nak   = 0;
    if (hold_acks || !chance(p_ack)) return;
    un = m_next - m_oldest;
    fd_rx_valid = 1;
    fd_rx_type = chance(p_ctrl) ? TYPE_CTRL : TYPE_DATA;
    if (chance(p_init)) fd_rx_type = TYPE_INIT;
    if (chance(p_stale) || un == 0) fd_rx_ack = SEQ_W'((m_oldest - 1) % SEQS);
    else fd_rx_ack = SEQ_W'((m_oldest - 1 + $urandom_range(int'(un), 0)) % SEQS);
    if (un != 0 && chance(p_snak)) begin
      longint f;
      int n;
      f = m_oldest - 1 + $urandom_range(int'(un), 0);
      n = $urandom_range(15, 1);
      if (f - m_oldest + 1 + n - 1 > un) n = int'(un - (f - m_oldest + 1) + 1);
      if (n < 1) begin
        f = m_oldest;
        n = 1;
      end
      fd_rx_nak = NAK_SEL;
      fd_rx_nak_first = SEQ_W'(f % SEQS);
      fd_rx_nak_cnt = 4'(n);
    end else if (chance(p_gnak)) begin
      fd_rx_nak = NAK_GOBACK;
      fd_rx_nak_first = fd_rx_ack + 1'b1;
      fd_rx_nak_cnt = 0;
    end
  endtask

  // The oldest unacked flit is presented in the first ACTIVE cycle, ahead
  // of any new flit, so that it can take the first boundary
  task automatic check_linkup();
    if (m_oldest == m_next) begin
      if (fr_rpl_valid) fail($sformatf("flit %0d presented at link-up with nothing unacked", fr_rpl_seq));
      return;
    end
    if (!fr_rpl_valid) fail($sformatf("flit %0d not presented at link-up", m_oldest % SEQS));
    else if (int'(fr_rpl_seq) != m_oldest % SEQS)
      fail($sformatf("flit %0d presented at link-up, oldest %0d", fr_rpl_seq, m_oldest % SEQS));
    else n_linkup_shown++;
  endtask

  // Link control: flushes, and a retrain on request when enabled
  task automatic drive_lnk();
    fk_flush = p_flush != 0 && chance(p_flush);
    fk_retrain_start = 0;
    fk_linkup = 0;
    if (retrain_left > 0) begin
      retrain_left--;
      if (retrain_left == 0) begin
        fk_linkup = 1;
        fk_active = 1;
        n_linkup++;
        check_linkup();
      end
    end else if ((lnk_auto && fr_retrain_req) || retrain_now) begin
      fk_retrain_start = 1;
      fk_active = 0;
      retrain_left = retrain_now ? $urandom_range(80, 5) : $urandom_range(60, 10);
      retrain_now = 0;
      n_retrain++;
    end
  endtask

  task automatic snapshot();
    a_active = fk_active;
    a_flush = fk_flush;
    a_rstart = fk_retrain_start;
    a_new = fe_new_take && !fk_flush;
    a_rpl = fe_rpl_take;
    a_rpl_valid = fr_rpl_valid;
    a_rpl_seq = fr_rpl_seq;
    a_timer = fk_replay_timer;
    a_thresh = fk_retrain_thresh;
    a_rx = d_rx && !fk_flush;
    a_nak = d_nak;
    a_cnt = d_cnt;
    a_ack = unwrap(d_ack, m_oldest - 1);
    a_first = unwrap(d_first, m_oldest);
    d_rx = fd_rx_valid && fk_active && !fk_flush
        && (fd_rx_type == TYPE_DATA || fd_rx_type == TYPE_CTRL);
    if (fd_rx_valid) begin
      d_nak   = fd_rx_nak;
      d_cnt   = fd_rx_nak_cnt;
      d_ack   = fd_rx_ack;
      d_first = fd_rx_nak_first;
    end
  endtask

  task automatic cycle();
    @(posedge clk);
    snapshot();
    check_beats();
    @(negedge clk);
    step++;
    model_step();
    check_outputs();
    drive_lnk();
    drive_rx();
    drive_tx();
  endtask

  task automatic run(input int n);
    repeat (n) cycle();
  endtask

  task automatic knobs(input int nw, input int take, input int ack, input int snak, input int gnak);
    p_new = nw;
    p_take = take;
    p_ack = ack;
    p_snak = snak;
    p_gnak = gnak;
    p_stale = 20;
    p_ctrl = 20;
    p_init = 2;
    p_flush = 0;
    hold_acks = 0;
  endtask

  task automatic drain();
    knobs(0, 100, 60, 0, 0);
    p_stale = 0;
    p_init  = 0;
    for (int i = 0; i < 5000 && (m_next != m_oldest || retrain_left > 0); i++) cycle();
    run(10);
    if (m_next != m_oldest) fail("drain did not finish");
  endtask

  task automatic do_reset(input int len);
    @(negedge clk);
    rst_n = 0;
    {fe_new_take, fe_rpl_take, fd_rx_valid, fk_flush, fk_linkup, fk_retrain_start, ft_beat_valid} = '0;
    model_reset();
    d_rx = 0;
    last_take = -10;
    tx_beats.delete();
    rpl_beats.delete();
    retrain_left = 0;
    fk_active = 1;
    m_active_q = 1;
    repeat (len) @(negedge clk);
    if (fr_rpl_valid || fr_beat_valid || fr_unacked != 0 || fr_retrain_req)
      fail("outputs not cleared in reset");
    rst_n = 1;
    n_reset++;
  endtask

  // A burst of timer expiries up to a retrain request, cleared at the start
  task automatic retrain_after_burst();
    int req_at, thresh, ups;
    thresh = 3;
    ups = n_linkup;
    fk_retrain_thresh = 8'(thresh);
    fk_replay_timer = 16'd40;
    knobs(100, 100, 0, 0, 0);
    window = 16;
    run(80);
    knobs(0, 100, 0, 0, 0);
    hold_acks = 1;
    lnk_auto = 1;
    req_at = -1;
    for (int i = 0; i < 2000 && n_linkup == ups; i++) begin
      cycle();
      if (fr_retrain_req && req_at < 0) begin
        req_at = i;
        if (int'(fr_rewinds) != thresh + 1)
          fail($sformatf("retrain requested at count %0d", fr_rewinds));
      end
    end
    if (req_at < 0 || n_linkup == ups) fail("burst did not lead to a retrain");
    if (fr_rewinds != 0) fail("failed-replay count not cleared by the retrain");
    lnk_auto = 0;

    // The link-up go-back is not counted, and no new request follows at once
    for (int i = 0; i < (thresh + 1) * 40 - 5; i++) begin
      cycle();
      if (fr_retrain_req) fail("retrain requested again at once after link-up");
    end
    knobs(0, 100, 50, 0, 0);
    run(200);
    fk_replay_timer   = 16'd400;
    fk_retrain_thresh = 8'd8;
  endtask

  initial begin
    errors = 0;
    step = 0;
    last_take = -10;
    window = 128;
    lnk_auto = 0;
    retrain_now = 0;
    retrain_left = 0;
    m_active_q = 1;
    knobs(0, 0, 0, 0, 0);

    $display("rpl: reset and an access in the first cycle after it");
    do_reset(3);
    knobs(100, 100, 100, 0, 0);
    drive_tx();
    drive_rx();
    run(200);
    drain();

    $display("rpl: random traffic with acks, selective and go-back NAKs");
    knobs(70, 60, 30, 15, 3);
    run(30000);
    drain();

    $display("rpl: NAK bursts that overflow the queue");
    repeat (20) begin
      knobs(100, 0, 0, 0, 0);
      window = 128;
      run(200);
      knobs(0, 30, 90, 90, 0);
      run(60);
      knobs(0, 100, 40, 0, 0);
      run(400);
    end
    drain();

    $display("rpl: window 1 and 128");
    knobs(100, 80, 20, 10, 0);
    window = 1;
    run(2000);
    drain();
    knobs(100, 80, 0, 0, 0);
    window = 128;
    fk_replay_timer = 16'd4000;
    run(700);
    knobs(0, 80, 30, 10, 1);
    run(2000);
    drain();
    fk_replay_timer = 16'd400;

    $display("rpl: replay timer with acks held");
    knobs(100, 100, 0, 0, 0);
    fk_replay_timer = 16'd60;
    window = 40;
    run(100);
    knobs(0, 100, 0, 0, 0);
    hold_acks = 1;
    run(600);
    drain();
    fk_replay_timer = 16'd400;
    window = 128;

    $display("rpl: retrains with traffic");
    repeat (10) begin
      knobs(80, 60, 20, 10, 2);
      run(300);
      retrain_now = 1;
      run(100);
    end
    drain();

    $display("rpl: retrain after a burst of expiries");
    retrain_after_burst();
    drain();

    $display("rpl: flushes in the middle of traffic");
    knobs(70, 60, 30, 15, 3);
    p_flush = 1;
    run(20000);
    drain();

    $display("rpl: resets under traffic");
    repeat (5) begin
      knobs(70, 60, 30, 15, 3);
      run($urandom_range(3000, 500));
      do_reset($urandom_range(4, 1));
    end
    drain();

    $display(
        "rpl: %0d new, %0d replayed, %0d acks with progress, %0d selective NAKs (%0d over the queue), %0d go-back NAKs",
        n_new, n_replayed, n_progress, n_snak, n_over, n_gnak);
    $display(
        "rpl: %0d timer go-backs, %0d go-backs over a replay, %0d flushes, %0d retrains, %0d link-ups, %0d retrain requests",
        n_timer, n_gb, n_flush, n_retrain, n_linkup, n_retrain_req);
    $display(
        "rpl: window full at 1 for %0d and at 128 for %0d flits, %0d cycles across the wrap, %0d resets, %0d boundaries held for a replay not yet shown",
        n_full_1, n_full_128, n_wrap, n_reset, n_ahead);
    if (n_over == 0 || n_timer == 0 || n_gnak == 0 || n_gb == 0)
      fail("overflow, timer or go-back not exercised");
    if (n_full_1 == 0 || n_full_128 == 0 || n_wrap == 0) fail("window limits or wrap not reached");
    if (n_flush == 0 || n_linkup == 0 || n_retrain_req == 0)
      fail("flush, link-up or retrain request not exercised");
    $display("rpl: %0d link-ups with the oldest flit presented, %0d taken at the first boundary",
             n_linkup_shown, n_linkup_taken);
    $display("rpl: %0d acks passed the go-back pointer and %0d the head range", n_pass_gb,
             n_pass_range);
    if (n_pass_gb == 0 || n_pass_range == 0) fail("no ack passed the go-back pointer or a range");
    if (n_linkup_shown == 0 || n_linkup_taken == 0)
      fail("no link-up with flits to replay, or none taken at the first boundary");

    if (errors == 0) $display("PASS: pal_fl_rpl unit test, %0d steps", step);
    else $display("FAIL: pal_fl_rpl unit test, %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $error("rpl: watchdog expired");
    $finish;
  end

endmodule
