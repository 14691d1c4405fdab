// Replay controller unit testbench

module tb;

  localparam int SEQ_W = 10;
  localparam int SEQS = 1 << SEQ_W;
  localparam int CELL_W = 11;
  localparam int CELLS = 1 << CELL_W;
  localparam int WINDOW_MAX = 96;
  localparam int HEADROOM = 32;
  localparam int RING = 128;
  localparam int ACTIVE = 2;
  localparam int RETRAIN = 3;

  // Steps from an ack, or a flush, to the first possible free of its flit
  localparam int FREE_LAT = 5;
  localparam int FLUSH_LAT = 2;

  // Longest stretch the window may stay shut behind the ack walk
  localparam int WINDOW_LAG = FREE_LAT + RING + 4;

  // Steps from a pointer move to the presentation of its descriptor
  localparam int SHOW_LAT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Inputs
  logic pk_commit_valid = 1'b0;
  logic [2:0] pk_commit_class = '0;
  logic [1:0] pk_commit_start = '0;
  logic [3:0] pk_commit_slots = '0;
  logic [3:0] pk_commit_eop = '0;
  logic [5*CELL_W-1:0] pk_commit_cells = '0;
  logic pk_rpl_take = 1'b0;
  logic rc_ack_valid = 1'b0;
  logic [SEQ_W-1:0] rc_ack_seq = '0;
  logic rc_ack_nak = 1'b0;
  logic [2:0] lk_state = ACTIVE;
  logic lk_flush = 1'b0;
  logic lk_retrain_start = 1'b0;
  logic phy_link_up = 1'b1;
  logic [6:0] lk_cfg_window = 7'd96;
  logic [15:0] lk_cfg_replay_timer = 16'd512;
  logic [7:0] lk_cfg_replay_thresh = 8'd8;

  // Outputs
  wire rp_window_open;
  wire [SEQ_W-1:0] rp_next_seq;
  wire [SEQ_W-1:0] rp_send_seq;
  wire [SEQ_W-1:0] rp_oldest;
  wire rp_rpl_valid;
  wire [SEQ_W-1:0] rp_rpl_seq;
  wire [2:0] rp_rpl_class;
  wire [1:0] rp_rpl_start;
  wire [3:0] rp_rpl_slots;
  wire [3:0] rp_rpl_eop;
  wire [5*CELL_W-1:0] rp_rpl_cells;
  wire [3:0] rp_free_valid;
  wire [4*CELL_W-1:0] rp_free_cell;
  wire [2:0] rp_free_class;
  wire [2:0] rp_lost_cnt;
  wire rp_rewind;
  wire rp_timer_replay;
  wire rp_retrain_req;
  wire rp_unacked;
  wire rp_ack_progress;
  wire rp_flush_busy;

  pal_rpl dut (
      .clk(clk),
      .rst_n(rst_n),
      .pk_commit_valid(pk_commit_valid),
      .pk_commit_class(pk_commit_class),
      .pk_commit_start(pk_commit_start),
      .pk_commit_slots(pk_commit_slots),
      .pk_commit_eop(pk_commit_eop),
      .pk_commit_cells(pk_commit_cells),
      .pk_rpl_take(pk_rpl_take),
      .rc_ack_valid(rc_ack_valid),
      .rc_ack_seq(rc_ack_seq),
      .rc_ack_nak(rc_ack_nak),
      .lk_state(lk_state),
      .lk_flush(lk_flush),
      .lk_retrain_start(lk_retrain_start),
      .phy_link_up(phy_link_up),
      .lk_cfg_window(lk_cfg_window),
      .lk_cfg_replay_timer(lk_cfg_replay_timer),
      .lk_cfg_replay_thresh(lk_cfg_replay_thresh),
      .rp_window_open(rp_window_open),
      .rp_next_seq(rp_next_seq),
      .rp_send_seq(rp_send_seq),
      .rp_oldest(rp_oldest),
      .rp_rpl_valid(rp_rpl_valid),
      .rp_rpl_seq(rp_rpl_seq),
      .rp_rpl_class(rp_rpl_class),
      .rp_rpl_start(rp_rpl_start),
      .rp_rpl_slots(rp_rpl_slots),
      .rp_rpl_eop(rp_rpl_eop),
      .rp_rpl_cells(rp_rpl_cells),
      .rp_free_valid(rp_free_valid),
      .rp_free_cell(rp_free_cell),
      .rp_free_class(rp_free_class),
      .rp_lost_cnt(rp_lost_cnt),
      .rp_rewind(rp_rewind),
      .rp_timer_replay(rp_timer_replay),
      .rp_retrain_req(rp_retrain_req),
      .rp_unacked(rp_unacked),
      .rp_ack_progress(rp_ack_progress),
      .rp_flush_busy(rp_flush_busy)
  );

  // Reference model, with flits numbered from 0 without wrap
  typedef struct {
    logic [2:0] cls;
    logic [1:0] start;
    logic [3:0] slots;
    logic [3:0] eop;
    logic [5*CELL_W-1:0] cells;
    int frees;
    bit acked;
    bit lost;
    longint deadline;
  } desc_t;

  desc_t desc[int];
  int m_next, m_oldest, m_ptr, free_head;
  bit m_flushing;
  int m_timer, m_rewinds;
  bit m_progress, m_rewind, m_timer_hit, m_retrain_req;
  longint last_deadline;
  longint step;

  // Cells: free pool, and the flit (or the packer) that holds each one
  int pool[$];
  int returned[$];
  int cell_owner[CELLS];
  localparam int OWNER_NONE = -1;
  localparam int OWNER_CARRY = -2;

  // Packer emulation
  bit carry_valid;
  logic [2:0] carry_class;
  int carry_cell, carry_off;
  longint due[$];

  // Inputs applied in the previous step
  bit a_commit, a_take, a_ack, a_nak, a_flush, a_retrain, a_link;
  int a_take_seq;

  // Packer take, decided on the flit shown in one cycle and seen in the next
  bit take_next;
  int take_seq, take_seq_next;
  int a_ack_seq, a_state, a_window, a_timer, a_thresh;

  // Knobs
  int p_check, p_ack, p_nak, p_take, p_stale, p_flush, p_retrain, p_window, p_fall;
  bit fall_next;
  bit fall_at_commit;
  int ack_jump, pipe_depth, pipe_lag;
  bit pipe_fixed;
  bit hold_acks;

  // Streaks for the bounded checks
  int shut_streak, hidden_streak, last_ptr;

  // Coverage of the cases that must be reached
  int n_commit, n_take, n_free, n_lost, n_rewind, n_timer, n_timer_wrap, n_ack_pass;
  int n_flush, n_flush_replay, n_retrain, n_reset, n_full_1, n_full_96, n_retrain_req;
  int n_stale, n_first, max_unacked, n_fall, n_fall_commit, n_fall_replay, n_fall_alone;
  int errors;

  function automatic int wrap(input int s);
    return ((s % SEQS) + SEQS) % SEQS;
  endfunction

  function automatic int window_limit(input int cfg);
    if (cfg == 0) return 1;
    if (cfg > WINDOW_MAX) return WINDOW_MAX;
    return cfg;
  endfunction

  function automatic bit chance(input int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("step %0d: %s", step, msg);
  endtask

  task automatic pool_reset();
    pool.delete();
    returned.delete();
    for (int c = 0; c < CELLS; c++) begin
      pool.push_back(c);
      cell_owner[c] = OWNER_NONE;
    end
  endtask

  function automatic int alloc_cell();
    int i, c;
    i = $urandom_range(pool.size() - 1, 0);
    c = pool[i];
    pool[i] = pool[pool.size()-1];
    void'(pool.pop_back());
    return c;
  endfunction

  // A freed cell goes back to the pool one cycle later, as in the store
  task automatic release_cell(input int c);
    cell_owner[c] = OWNER_NONE;
    returned.push_back(c);
  endtask

  task automatic model_reset();
    desc.delete();
    m_next = 0;
    m_oldest = 0;
    m_ptr = 0;
    free_head = 0;
    m_flushing = 0;
    m_timer = 0;
    m_rewinds = 0;
    m_progress = 0;
    m_rewind = 0;
    m_timer_hit = 0;
    m_retrain_req = 0;
    last_deadline = 0;
    carry_valid = 0;
    due.delete();
    shut_streak = 0;
    hidden_streak = 0;
    last_ptr = -1;
    pool_reset();
    {a_commit, a_take, a_ack, a_nak, a_flush, a_retrain} = '0;
    take_next = 0;
    a_link = 1;
    fall_next = 0;
  endtask

  // Mark flits as acked, or lost in a flush, with the step by which the walk must free them
  task automatic settle(input int from, input int upto, input bit lost, input int lat);
    for (int s = from; s < upto; s++) begin
      if (!desc.exists(s) || desc[s].acked) continue;
      desc[s].acked = 1;
      desc[s].lost = lost;
      desc[s].deadline = (step + lat > last_deadline + 1) ? step + lat : last_deadline + 1;
      last_deadline = desc[s].deadline;
    end
  endtask

  // Apply the inputs of the last cycle to the model
  task automatic model_step();
    bit ack_ok, nak_ev, run, retrain_move;
    int new_oldest, old_next, gap;

    ack_ok = 0;
    nak_ev = 0;
    new_oldest = m_oldest;
    if (a_ack && !m_flushing && !a_flush) begin
      gap = wrap(a_ack_seq + 1 - m_oldest);
      if (gap != 0 && gap <= m_next - m_oldest) begin
        ack_ok = 1;
        new_oldest = m_oldest + gap;
      end else n_stale++;
      nak_ev = a_nak;
    end

    run = (a_state == ACTIVE) && !m_flushing && (m_oldest != m_next) && !a_flush;
    m_timer_hit = run && !ack_ok && !nak_ev && (m_timer + 1 >= a_timer);
    if (!run || ack_ok || nak_ev || m_timer_hit) m_timer = 0;
    else m_timer++;
    if (m_timer_hit) begin
      n_timer++;
      if (wrap(m_oldest) >= SEQS - 8 && wrap(m_next) < wrap(m_oldest)) n_timer_wrap++;
    end

    if (ack_ok) begin
      if (m_ptr != m_next && new_oldest > m_ptr + int'(a_take && a_take_seq == wrap(m_ptr)))
        n_ack_pass++;
      settle(m_oldest, new_oldest, 0, FREE_LAT);
      m_oldest = new_oldest;
    end

    m_rewind = nak_ev || m_timer_hit;
    retrain_move = (a_retrain || (a_state == ACTIVE && !a_link)) && !m_flushing && !a_flush;
    if (m_rewind) n_rewind++;

    // Replay pointer
    if (m_rewind || retrain_move) m_ptr = m_oldest;
    else begin
      // The take counts only while the pointer still names the flit taken
      m_ptr = m_ptr + int'(a_take && a_take_seq == wrap(m_ptr));
      if (m_ptr < m_oldest) m_ptr = m_oldest;
    end

    // New flit
    old_next = m_next;
    if (a_commit) begin
      desc_t d;
      d.cls = pk_commit_class;
      d.start = pk_commit_start;
      d.slots = pk_commit_slots;
      d.eop = pk_commit_eop;
      d.cells = pk_commit_cells;
      d.frees = (int'(pk_commit_start) + int'(pk_commit_slots)) / 4;
      d.acked = 0;
      d.lost = 0;
      d.deadline = 0;
      desc[m_next] = d;
      for (int k = 0; k < d.frees; k++) cell_owner[pk_commit_cells[k*CELL_W+:CELL_W]] = m_next;
      m_next++;
      n_commit++;
      if (m_flushing) settle(old_next, m_next, 1, FLUSH_LAT + 1);
    end
    // A flit committed as the link falls is dropped by the packer and replayed
    if (m_ptr == old_next && !retrain_move) m_ptr = m_next;

    // Flush
    if (a_flush) begin
      if (!m_flushing && m_ptr != m_next) n_flush_replay++;
      settle(m_oldest, m_next, 1, FLUSH_LAT);
      m_flushing = 1;
      n_flush++;
    end
    if (m_flushing) m_ptr = m_next;

    // Rewinds since the last ack progress or entry to RETRAIN
    if (ack_ok || a_retrain) m_rewinds = 0;
    if (m_rewind && m_rewinds < 255) m_rewinds++;
    if (a_flush) m_rewinds = 0;
    m_retrain_req = m_rewinds > a_thresh;
    if (m_retrain_req) n_retrain_req++;
    m_progress = ack_ok;
  endtask

  // Check the frees of this cycle against ownership
  task automatic check_frees();
    int cnt, owner, cell_id;
    cnt = 0;
    for (int k = 0; k < 4; k++) if (rp_free_valid[k]) cnt++;
    if (cnt == 0) begin
      if (rp_lost_cnt != 0) fail($sformatf("lost count %0d without frees", rp_lost_cnt));
      return;
    end
    if (rp_free_valid != 4'b0001 && rp_free_valid != 4'b0011 && rp_free_valid != 4'b0111
        && rp_free_valid != 4'b1111)
      fail($sformatf("free valid bits %b", rp_free_valid));

    cell_id = rp_free_cell[0+:CELL_W];
    owner   = cell_owner[cell_id];
    if (owner < 0 || !desc.exists(owner)) begin
      fail($sformatf("cell %0d freed but held by no flit (%0d)", cell_id, owner));
      return;
    end
    if (!desc[owner].acked) fail($sformatf("cell %0d of unacked flit %0d freed", cell_id, owner));
    if (rp_rpl_valid && int'(rp_rpl_seq) == wrap(owner))
      fail($sformatf("cell %0d freed while flit %0d is presented", cell_id, owner));
    if (cnt != desc[owner].frees)
      fail($sformatf("flit %0d freed %0d cells, %0d expected", owner, cnt, desc[owner].frees));
    if (rp_free_class != desc[owner].cls)
      fail($sformatf("flit %0d freed with class %0d", owner, rp_free_class));
    if (rp_lost_cnt != (desc[owner].lost ? cnt : 0))
      fail($sformatf("flit %0d lost count %0d", owner, rp_lost_cnt));

    // Flits between the last free and this one must have no cells to free
    for (int s = free_head; s < owner; s++) begin
      if (desc.exists(s) && (desc[s].frees != 0 || !desc[s].acked))
        fail($sformatf("walk skipped flit %0d", s));
      desc.delete(s);
    end

    for (int k = 0; k < cnt; k++) begin
      cell_id = rp_free_cell[k*CELL_W+:CELL_W];
      if (cell_id != int'(desc[owner].cells[k*CELL_W+:CELL_W]) || cell_owner[cell_id] != owner)
        fail($sformatf("free %0d of flit %0d is cell %0d", k, owner, cell_id));
      else release_cell(cell_id);
      n_free++;
      if (desc[owner].lost) n_lost++;
    end
    desc.delete(owner);
    free_head = owner + 1;
  endtask

  // Every acked flit with cells must be freed by its deadline
  task automatic check_deadlines();
    for (int s = free_head; s < m_next; s++) begin
      if (!desc.exists(s)) continue;
      if (!desc[s].acked) break;
      if (desc[s].frees != 0) begin
        if (step > desc[s].deadline)
          fail($sformatf("flit %0d acked but not freed by step %0d", s, desc[s].deadline));
        break;
      end
    end
  endtask

  task automatic check_flush_end();
    if (!m_flushing || rp_flush_busy) return;
    if (a_commit || a_flush) fail("flush ended in a cycle with a commit or a flush");
    for (int s = free_head; s < m_next; s++) begin
      if (desc.exists(s) && desc[s].frees != 0)
        fail($sformatf("flush ended with flit %0d unfreed", s));
    end
    desc.delete();
    m_next = 0;
    m_oldest = 0;
    m_ptr = 0;
    free_head = 0;
    last_deadline = 0;
    m_flushing = 0;
  endtask

  task automatic check_outputs();
    bit m_open, m_pending;
    if (m_flushing != rp_flush_busy)
      fail($sformatf("flush busy %0d, model %0d", rp_flush_busy, m_flushing));
    if (int'(rp_next_seq) != wrap(m_next))
      fail($sformatf("next seq %0d, model %0d", rp_next_seq, wrap(m_next)));
    if (int'(rp_send_seq) != wrap(m_ptr))
      fail($sformatf("send seq %0d, model %0d", rp_send_seq, wrap(m_ptr)));
    if (!m_flushing && int'(rp_oldest) != wrap(m_oldest))
      fail($sformatf("oldest %0d, model %0d", rp_oldest, wrap(m_oldest)));
    if (rp_unacked != (!m_flushing && m_oldest != m_next)) fail("unacked flag");
    if (rp_ack_progress != m_progress) fail("ack progress pulse");
    if (rp_rewind != m_rewind) fail("rewind pulse");
    if (rp_timer_replay != m_timer_hit) fail("timer replay pulse");
    if (rp_retrain_req != m_retrain_req)
      fail($sformatf("retrain request %0d, model %0d", rp_retrain_req, m_retrain_req));

    // Window, exact when open and bounded when shut behind the walk
    m_open = !m_flushing && (m_next - m_oldest < window_limit(a_window));
    if (rp_window_open && !m_open)
      fail($sformatf("window open with %0d unacked", m_next - m_oldest));
    shut_streak = (m_open && !rp_window_open) ? shut_streak + 1 : 0;
    if (shut_streak > WINDOW_LAG) fail("window stayed shut after acks");
    if (!m_flushing && m_next - m_oldest > WINDOW_MAX + HEADROOM)
      fail("window beyond limit plus headroom");
    if (!m_flushing && m_next - m_oldest > max_unacked) max_unacked = m_next - m_oldest;
    if (!m_flushing && m_next - m_oldest == window_limit(a_window)) begin
      if (a_window == 1) n_full_1++;
      if (a_window == 96) n_full_96++;
    end

    // Replay presentation
    m_pending = !m_flushing && m_ptr != m_next;
    if (rp_rpl_valid) begin
      if (!m_pending) fail($sformatf("flit %0d presented with no replay pending", rp_rpl_seq));
      else if (int'(rp_rpl_seq) != wrap(m_ptr))
        fail($sformatf("presented %0d, model %0d", rp_rpl_seq, wrap(m_ptr)));
      else if (!desc.exists(m_ptr)) fail($sformatf("presented flit %0d unknown", m_ptr));
      else if (rp_rpl_class != desc[m_ptr].cls || rp_rpl_start != desc[m_ptr].start
               || rp_rpl_slots != desc[m_ptr].slots || rp_rpl_eop != desc[m_ptr].eop
               || rp_rpl_cells != desc[m_ptr].cells)
        fail($sformatf("presented flit %0d differs from its commit", m_ptr));
    end
    if (m_ptr != last_ptr) hidden_streak = 0;
    last_ptr = m_ptr;
    hidden_streak = (m_pending && !rp_rpl_valid) ? hidden_streak + 1 : 0;
    if (hidden_streak > SHOW_LAT) fail($sformatf("flit %0d not presented", m_ptr));
  endtask

  // Choose the inputs of the next cycle
  task automatic drive();
    int unacked;

    pk_commit_valid = 0;
    pk_rpl_take = 0;
    rc_ack_valid = 0;
    rc_ack_nak = 0;
    lk_flush = 0;
    lk_retrain_start = 0;
    phy_link_up = 1;

    // Packer: pass the window check, then commit a few cycles later
    if (rp_window_open && !rp_rpl_valid && due.size() < pipe_depth && chance(p_check)) begin
      longint at;
      at = step + (pipe_fixed ? pipe_lag : $urandom_range(pipe_lag, 0));
      if (due.size() != 0 && at <= due[$]) at = due[$] + 1;
      due.push_back(at);
    end
    if (due.size() != 0 && due[0] <= step && pool.size() > 8) begin
      int fill, touched, frees;
      void'(due.pop_front());
      pk_commit_valid = 1;
      pk_commit_start = carry_valid ? carry_off[1:0] : 2'd0;
      pk_commit_class = carry_valid ? carry_class : 3'($urandom_range(7, 0));
      pk_commit_slots = chance(50) ? 4'd15 : 4'($urandom_range(15, 1));
      fill = int'(pk_commit_start) + int'(pk_commit_slots);
      touched = (fill + 3) / 4;
      frees = fill / 4;
      pk_commit_cells = '0;
      for (int k = 0; k < touched; k++) begin
        int c;
        c = (k == 0 && carry_valid) ? carry_cell : alloc_cell();
        pk_commit_cells[k*CELL_W+:CELL_W] = c[CELL_W-1:0];
        cell_owner[c] = OWNER_CARRY;
      end
      pk_commit_eop = 4'($urandom_range(15, 0)) & 4'((1 << frees) - 1);
      carry_valid   = (fill % 4) != 0;
      if (carry_valid) begin
        carry_class = pk_commit_class;
        carry_cell  = int'(pk_commit_cells[(touched-1)*CELL_W+:CELL_W]);
        carry_off   = fill % 4;
      end
    end

    // Packer: take the presented flit after a random delay
    pk_rpl_take = take_next;
    take_seq = take_seq_next;
    take_next = 0;
    if (rp_rpl_valid && !pk_rpl_take && chance(p_take)) begin
      take_next = 1;
      take_seq_next = int'(rp_rpl_seq);
      n_take++;
    end

    // Receiver: acks inside the range, repeated, stale or jumping
    unacked = m_next - m_oldest;
    if (!hold_acks && chance(p_ack)) begin
      rc_ack_valid = 1;
      if (chance(p_stale)) rc_ack_seq = SEQ_W'(wrap(m_oldest - 1 - $urandom_range(20, 0)));
      else if (unacked == 0) rc_ack_seq = SEQ_W'(wrap(m_oldest - 1));
      else
        rc_ack_seq = SEQ_W'(wrap(
            m_oldest - 1 + $urandom_range((unacked < ack_jump) ? unacked : ack_jump, 0)
        ));
      rc_ack_nak = chance(p_nak);
    end

    // Link control events
    if (chance(p_flush) && !m_flushing) begin
      lk_flush = 1;
      if (carry_valid) release_cell(carry_cell);
      carry_valid = 0;
    end
    if (fall_next) begin
      fall_next = 0;
      lk_state = RETRAIN;
      lk_retrain_start = 1;
      n_retrain++;
    end else if (lk_state == ACTIVE && (chance(p_fall) || (fall_at_commit && pk_commit_valid))) begin
      fall_at_commit = 0;
      link_fall();
    end else if (lk_state == ACTIVE && chance(p_retrain)) begin
      lk_state = RETRAIN;
      lk_retrain_start = 1;
      n_retrain++;
    end else if (lk_state == RETRAIN && chance(5)) lk_state = ACTIVE;
    if (chance(p_window)) lk_cfg_window = 7'($urandom_range(127, 0));
  endtask

  // Drop the link for one cycle in ACTIVE. Link control enters RETRAIN in
  // the next cycle.
  task automatic link_fall();
    phy_link_up = 0;
    fall_next = 1;
    n_fall++;
    if (pk_commit_valid) n_fall_commit++;
    if (pk_commit_valid && m_oldest == m_next) n_fall_alone++;
    if (m_ptr != m_next) n_fall_replay++;
  endtask

  // Record the inputs as the clock edge samples them
  task automatic snapshot();
    a_commit = pk_commit_valid;
    a_take = pk_rpl_take;
    a_take_seq = take_seq;
    a_ack = rc_ack_valid;
    a_ack_seq = rc_ack_seq;
    a_nak = rc_ack_nak;
    a_flush = lk_flush;
    a_retrain = lk_retrain_start;
    a_link = phy_link_up;
    a_state = lk_state;
    a_window = lk_cfg_window;
    a_timer = lk_cfg_replay_timer;
    a_thresh = lk_cfg_replay_thresh;
  endtask

  // One cycle: model update, checks, next inputs
  task automatic cycle();
    @(posedge clk);
    snapshot();
    @(negedge clk);
    step++;
    while (returned.size() != 0) pool.push_back(returned.pop_front());
    model_step();
    check_frees();
    check_flush_end();
    check_outputs();
    check_deadlines();
    drive();
  endtask

  task automatic run(input int n);
    repeat (n) cycle();
  endtask

  task automatic knobs(input int check, input int ack, input int nak, input int take,
                       input int stale, input int jump);
    p_check = check;
    p_ack = ack;
    p_nak = nak;
    p_take = take;
    p_stale = stale;
    ack_jump = jump;
    p_flush = 0;
    p_retrain = 0;
    p_fall = 0;
    p_window = 0;
    hold_acks = 0;
    pipe_depth = 3;
    pipe_lag = 3;
    pipe_fixed = 0;
  endtask

  task automatic do_reset(input int len);
    @(negedge clk);
    rst_n = 0;
    {pk_commit_valid, pk_rpl_take, rc_ack_valid, lk_flush, lk_retrain_start} = '0;
    model_reset();
    repeat (len) @(negedge clk);
    if (rp_window_open || rp_rpl_valid || rp_free_valid != 0 || rp_next_seq != 0 || rp_flush_busy)
      fail("outputs not cleared in reset");
    lk_state = ACTIVE;

    // Commit and ack in the first cycle after reset
    rst_n = 1;
    knobs(100, 0, 0, 0, 0, 1);
    due.push_back(step);
    drive();
    rc_ack_valid = 1;
    rc_ack_seq   = '1;
    n_first++;
  endtask

  // Wait with acks flowing until every flit is acked and freed
  task automatic drain();
    knobs(0, 100, 0, 100, 0, 200);
    for (int i = 0; i < 3000 && (m_next != m_oldest || m_flushing || due.size() != 0); i++) cycle();
    run(20);
    if (m_next != m_oldest || m_flushing) fail("drain did not finish");
  endtask

  // Sequence state up to a given next number, acks keeping pace
  task automatic advance_to(input int target);
    knobs(100, 60, 0, 100, 0, 8);
    lk_cfg_window = 96;
    for (int i = 0; i < 20000 && wrap(m_next) != target; i++) begin
      cycle();
      if (wrap(m_next) == target) p_check = 0;
    end
    p_check = 0;
    run(10);
  endtask

  initial begin
    int rewinds_seen;
    int wait_steps;

    errors = 0;
    step = 0;
    lk_cfg_replay_timer = 16'd300;
    lk_cfg_replay_thresh = 8'd8;
    model_reset();
    knobs(0, 0, 0, 0, 0, 1);
    $display("rpl: reset and first-cycle access");
    do_reset(3);
    run(50);
    drain();

    // Mixed traffic
    $display("rpl: random traffic with NAKs, stale acks and window changes");
    knobs(70, 30, 5, 40, 10, 6);
    p_window = 1;
    run(20000);
    lk_cfg_window = 96;
    drain();

    // Window limits, including writes of 1 and 96
    $display("rpl: window limit 1");
    knobs(100, 0, 0, 100, 0, 1);
    lk_cfg_window = 1;
    hold_acks = 1;
    run(200);
    hold_acks = 0;
    p_ack = 20;
    run(2000);
    $display("rpl: window limit 96 held full, then written to 1 and 0");
    knobs(100, 0, 0, 100, 0, 1);
    lk_cfg_replay_timer = 16'd60000;
    lk_cfg_window = 96;
    hold_acks = 1;
    run(800);
    lk_cfg_window = 1;
    run(50);
    lk_cfg_window = 0;
    run(20);
    hold_acks = 0;
    p_ack = 30;
    ack_jump = 40;
    run(600);
    lk_cfg_window = 96;
    drain();

    // Deep packer pipeline with the whole headroom in flight, acks in large jumps
    $display("rpl: headroom full of flits past the window check");
    repeat (10) begin
      knobs(100, 0, 0, 100, 0, 96);
      pipe_depth = HEADROOM;
      pipe_lag   = 40;
      hold_acks  = 1;
      run(300);
      hold_acks = 0;
      p_ack = 3;
      run(300);
    end
    knobs(100, 100, 0, 100, 0, 1);
    pipe_depth = HEADROOM;
    pipe_lag = HEADROOM - 1;
    pipe_fixed = 1;
    max_unacked = 0;
    run(3000);
    drain();

    // Ring full to the headroom, then a large ack and commits at once behind the walk
    repeat (5) begin
      knobs(100, 0, 0, 100, 0, 1);
      pipe_depth = HEADROOM;
      pipe_lag   = HEADROOM - 1;
      pipe_fixed = 1;
      hold_acks  = 1;
      run(400);
      knobs(100, 0, 0, 100, 0, 1);
      pipe_lag = 0;
      hold_acks = 1;
      rc_ack_valid = 1;
      rc_ack_seq = SEQ_W'(wrap(m_oldest + 39));
      run(100);
      drain();
    end
    $display("rpl: at most %0d flits unacked", max_unacked);

    // Lost NAK, the replay timer fires with the oldest flit just below the wrap
    $display("rpl: lost NAK, replay timer across the sequence wrap");
    lk_cfg_replay_timer = 16'd80;
    advance_to(1019);
    knobs(100, 0, 0, 0, 0, 1);
    hold_acks = 1;
    run(12);
    p_check = 0;
    run(100);
    p_take = 100;
    run(150);
    drain();
    advance_to(1021);
    knobs(60, 0, 0, 60, 0, 1);
    hold_acks = 1;
    run(400);
    drain();

    // NAK, then acks passing the replay pointer during the replay
    $display("rpl: acks passing the replay pointer");
    lk_cfg_replay_timer = 16'd2000;
    repeat (20) begin
      knobs(100, 0, 0, 0, 0, 1);
      hold_acks = 1;
      run(200);
      hold_acks = 0;
      rc_ack_valid = 1;
      rc_ack_nak = 1;
      rc_ack_seq = SEQ_W'(wrap(m_oldest - 1 + $urandom_range(3, 0)));
      knobs(0, 15, 0, 15, 0, 12);
      run(150);
    end
    drain();

    // Retrain start with flits unacked
    $display("rpl: retrain start and replay after link-up");
    repeat (15) begin
      knobs(100, 0, 0, 0, 0, 1);
      hold_acks = 1;
      run(100);
      knobs(0, 0, 0, 0, 0, 1);
      hold_acks = 1;
      lk_state = RETRAIN;
      lk_retrain_start = 1;
      n_retrain++;
      run(60);
      lk_state = ACTIVE;
      knobs(0, 10, 0, 50, 0, 8);
      run(300);
    end
    drain();

    // Link fall in ACTIVE: at a commit, during a replay and with nothing unacked
    $display("rpl: link fall with a commit, during a replay and when idle");
    repeat (30) begin
      knobs(100, 0, 0, 0, 0, 1);
      pipe_lag = $urandom_range(3, 0);
      hold_acks = 1;
      run($urandom_range(40, 5));
      if (chance(50)) begin
        rc_ack_valid = 1;
        rc_ack_nak = 1;
        rc_ack_seq = SEQ_W'(wrap(m_oldest - 1 + $urandom_range(3, 0)));
        knobs(100, 0, 0, 40, 0, 1);
        hold_acks = 1;
        run($urandom_range(6, 1));
      end
      while (!pk_commit_valid && due.size() != 0) cycle();
      link_fall();
      knobs(0, 0, 0, 0, 0, 1);
      hold_acks = 1;
      run($urandom_range(30, 2));
      lk_state = ACTIVE;
      knobs(0, 20, 0, 60, 0, 8);
      run(200);
    end
    drain();
    repeat (5) begin
      knobs(0, 100, 0, 100, 0, 200);
      run(20);
      link_fall();
      run(10);
      lk_state = ACTIVE;
      run(20);
    end

    // The only unacked flit is committed as the link falls, so the replay
    // reads the descriptor written in that cycle
    repeat (5) begin
      knobs(0, 100, 0, 100, 0, 200);
      run(20);
      knobs(0, 0, 0, 0, 0, 1);
      hold_acks = 1;
      fall_at_commit = 1;
      due.push_back(step + 1);
      run(12);
      lk_state = ACTIVE;
      knobs(0, 20, 0, 60, 0, 8);
      run(100);
    end
    drain();
    $display("rpl: %0d link falls, %0d with a commit (%0d of the only unacked flit), %0d during a replay",
             n_fall, n_fall_commit, n_fall_alone, n_fall_replay);
    if (n_fall_commit == 0 || n_fall_alone == 0 || n_fall_replay == 0)
      fail("link fall at a commit or in a replay not reached");

    // Replay threshold and retrain request
    $display("rpl: rewinds past the threshold");
    lk_cfg_replay_thresh = 8'd3;
    lk_cfg_replay_timer  = 16'd40;
    knobs(100, 0, 0, 0, 0, 1);
    hold_acks = 1;
    run(100);
    knobs(0, 10, 100, 30, 100, 1);
    run(400);
    knobs(0, 0, 0, 100, 0, 1);
    hold_acks = 1;
    run(400);
    drain();

    // No acks at all: three timer rewinds pass a threshold of 2, and after
    // the retrain three more are needed before the next request
    $display("rpl: rewind count restarts on entry to RETRAIN");
    lk_cfg_replay_thresh = 8'd2;
    lk_cfg_replay_timer  = 16'd80;
    knobs(100, 0, 0, 0, 0, 1);
    hold_acks = 1;
    run(20);
    knobs(0, 0, 0, 0, 0, 1);
    hold_acks = 1;
    rewinds_seen = 0;
    for (wait_steps = 0; wait_steps < 400 && !rp_retrain_req; wait_steps++) begin
      cycle();
      if (rp_timer_replay) rewinds_seen++;
    end
    if (!rp_retrain_req || rewinds_seen != 3)
      fail($sformatf("retrain request %0d after %0d timer rewinds", rp_retrain_req, rewinds_seen));
    lk_state = RETRAIN;
    lk_retrain_start = 1;
    n_retrain++;
    run(12);
    if (rp_retrain_req) fail("retrain request held in RETRAIN");
    lk_state = ACTIVE;
    rewinds_seen = 0;
    for (wait_steps = 0; wait_steps < 400 && !rp_retrain_req; wait_steps++) begin
      cycle();
      if (rp_timer_replay) rewinds_seen++;
    end
    $display("rpl: next retrain request %0d cycles after link-up, after %0d timer rewinds",
             wait_steps, rewinds_seen);
    if (!rp_retrain_req || rewinds_seen != 3)
      fail($sformatf(
           "retrain request %0d after %0d timer rewinds in ACTIVE", rp_retrain_req, rewinds_seen));
    drain();
    lk_cfg_replay_thresh = 8'd8;
    lk_cfg_replay_timer  = 16'd300;

    // Flush in the middle of a replay, and in the middle of an ack walk
    $display("rpl: flush during replay and during the ack walk");
    repeat (20) begin
      knobs(100, 0, 0, 0, 0, 1);
      hold_acks = 1;
      run(150);
      hold_acks = 0;
      rc_ack_valid = 1;
      rc_ack_nak = 1;
      rc_ack_seq = SEQ_W'(wrap(m_oldest - 1 + $urandom_range(30, 0)));
      knobs(40, 0, 0, 30, 0, 1);
      run($urandom_range(12, 1));
      lk_flush = 1;
      if (carry_valid) release_cell(carry_cell);
      carry_valid = 0;
      run(300);
    end
    drain();

    // Everything at once, with resets under traffic
    $display("rpl: random traffic with flushes, retrains and resets");
    lk_cfg_replay_timer = 16'd150;
    repeat (6) begin
      knobs(70, 25, 4, 40, 10, 10);
      p_flush   = 1;
      p_retrain = 1;
      p_fall    = 1;
      p_window  = 1;
      run(3000);
      $display("rpl: reset under traffic at step %0d", step);
      do_reset($urandom_range(4, 1));
      n_reset++;
    end
    lk_cfg_window = 96;
    lk_state = ACTIVE;
    drain();

    // Every cell_id must be back in the pool
    run(200);
    if (pool.size() + (carry_valid ? 1 : 0) != CELLS)
      fail($sformatf("%0d cells missing at the end", CELLS - pool.size() - (carry_valid ? 1 : 0)));

    $display("rpl: %0d commits, %0d takes, %0d frees (%0d lost), %0d rewinds, %0d timer replays",
             n_commit, n_take, n_free, n_lost, n_rewind, n_timer);
    $display(
        "rpl: %0d timer replays at wrap, %0d ack passes, %0d flushes (%0d during replay), %0d retrains",
        n_timer_wrap, n_ack_pass, n_flush, n_flush_replay, n_retrain);
    $display(
        "rpl: %0d resets, window full at 1 for %0d and at 96 for %0d cycles, %0d retrain request cycles, %0d stale acks",
        n_reset, n_full_1, n_full_96, n_retrain_req, n_stale);
    if (n_timer_wrap == 0) fail("timer replay at the sequence wrap not reached");
    if (n_ack_pass == 0) fail("no ack passed the replay pointer");
    if (n_flush_replay == 0) fail("no flush during a replay");
    if (n_full_1 == 0 || n_full_96 == 0) fail("window limit 1 or 96 not reached");
    if (n_retrain_req == 0) fail("retrain request not reached");
    if (n_lost == 0 || n_reset == 0 || n_first == 0 || n_stale == 0)
      fail("flush, reset or stale ack not exercised");

    if (errors == 0) $display("PASS: pal_rpl unit test, %0d steps", step);
    else $display("FAIL: pal_rpl unit test, %0d errors", errors);
    $finish;
  end

endmodule
