// Replay controller proof harness

module pal_rpl_fv (
    input logic clk,
    input logic pk_commit_valid,
    input logic [2:0] pk_commit_class,
    input logic [1:0] pk_commit_start,
    input logic [3:0] pk_commit_slots,
    input logic [3:0] pk_commit_eop,
    input logic [5*3-1:0] pk_commit_cells,
    input logic pk_rpl_take,
    input logic rc_ack_valid,
    input logic [3:0] rc_ack_seq,
    input logic rc_ack_nak,
    input logic [2:0] lk_state,
    input logic lk_flush,
    input logic lk_retrain_start,
    input logic phy_link_up,
    input logic [6:0] lk_cfg_window,
    input logic [15:0] lk_cfg_replay_timer,
    input logic [7:0] lk_cfg_replay_thresh,
    input logic [2:0] tracked_cell
);

  localparam int SEQ_W = 4;
  localparam int RING_W = 3;
  localparam int RING = 1 << RING_W;
  localparam int WINDOW_MAX = 6;
  localparam int HEADROOM = 2;
  localparam int CELL_W = 3;

  // An acked flit is freed within this many cycles: four in the ack delay
  // line, two in the walk read and one per descriptor ahead of it
  localparam int FREE_BOUND = 4 + 2 + RING;

  typedef logic [SEQ_W-1:0] seq_t;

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

  // Reset in the first cycle only
  logic init = 1'b1;
  wire rst_n = !init;
  always @(posedge clk) init <= 1'b0;

  pal_rpl #(
      .SEQ_W(SEQ_W),
      .RING_W(RING_W),
      .WINDOW_MAX(WINDOW_MAX),
      .HEADROOM(HEADROOM),
      .CELL_W(CELL_W)
  ) u_dut (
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

  function automatic seq_t off(input seq_t a, input seq_t b);
    return seq_t'(a - b);
  endfunction

  function automatic logic in_live(input seq_t s, input seq_t lo, input seq_t hi);
    return off(s, lo) < off(hi, lo);
  endfunction

  function automatic int window_limit(input logic [6:0] cfg);
    if (cfg == 0) return 1;
    if (cfg > WINDOW_MAX) return WINDOW_MAX;
    return int'(cfg);
  endfunction

  // Cells of a commit whose last slot it holds
  wire [4:0] commit_end = {1'b0, pk_commit_slots} + {3'b000, pk_commit_start};
  wire [2:0] commit_frees = commit_end[4:2];

  logic commit_holds_tracked;
  logic free_of_tracked;
  logic frees_distinct;
  always_comb begin
    commit_holds_tracked = 1'b0;
    frees_distinct = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (k < int'(commit_frees)) begin
        if (pk_commit_cells[k*CELL_W+:CELL_W] == tracked_cell) commit_holds_tracked = 1'b1;
        for (int j = 0; j < k; j++) begin
          if (pk_commit_cells[j*CELL_W+:CELL_W] == pk_commit_cells[k*CELL_W+:CELL_W])
            frees_distinct = 1'b0;
        end
      end
    end
    free_of_tracked = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (rp_free_valid[k] && rp_free_cell[k*CELL_W+:CELL_W] == tracked_cell)
        free_of_tracked = 1'b1;
    end
  end

  // Shadow of the tracked cell and of the packer pipeline
  logic owned = 1'b0;
  seq_t own_seq = '0;
  logic own_lost = 1'b0;
  logic [4:0] own_wait = '0;
  logic [1:0] closed_commits = '0;
  logic p_take = 1'b0;
  logic p_ack = 1'b0;
  logic p_flush = 1'b0;
  logic p_retrain = 1'b0;
  logic p_busy = 1'b0;
  logic p_valid = 1'b0;
  seq_t p_rpl_seq = '0;
  seq_t p_send = '0;
  seq_t p_next = '0;
  logic [6:0] p_window = '0;
  logic [3+2+4+4+5*CELL_W-1:0] p_fields = '0;
  wire own_acked = owned && (rp_flush_busy || !in_live(own_seq, rp_oldest, rp_next_seq));

  // Track one cell, chosen freely and then held
  logic [CELL_W-1:0] tracked_prev = '0;
  always @(posedge clk) tracked_prev <= tracked_cell;
  assume property (@(posedge clk) init || tracked_cell == tracked_prev);

  // The packer commits legal layouts, a held cell never again, and at most
  // the headroom of flits after the window shuts
  assume property (@(posedge clk) !pk_commit_valid || (pk_commit_slots != 0 && frees_distinct));
  assume property (@(posedge clk) !(pk_commit_valid && commit_holds_tracked && owned));
  assume property (@(posedge clk) !pk_commit_valid || rp_window_open || closed_commits < HEADROOM);

  always @(posedge clk) begin
    if (init) begin
      owned <= 1'b0;
      own_wait <= '0;
      closed_commits <= '0;
    end else begin
      if (rp_window_open) closed_commits <= '0;
      else if (pk_commit_valid) closed_commits <= closed_commits + 1'b1;

      if (free_of_tracked) owned <= 1'b0;
      if (lk_flush && owned && in_live(own_seq, rp_oldest, rp_next_seq)) own_lost <= 1'b1;
      if (pk_commit_valid && commit_holds_tracked) begin
        owned <= 1'b1;
        own_seq <= rp_next_seq;
        own_lost <= rp_flush_busy || lk_flush;
      end

      own_wait <= (own_acked && !free_of_tracked && own_wait != 5'h1f) ? own_wait + 1'b1 : '0;
    end
    // A take counts for the flit shown in the cycle before, while it is
    // still shown
    p_take <= pk_rpl_take && p_valid && rp_rpl_valid && rp_rpl_seq == p_rpl_seq;
    p_ack <= rc_ack_valid;
    p_flush <= lk_flush;
    p_retrain <= lk_retrain_start || (lk_state == 3'd2 && !phy_link_up);
    p_busy <= rp_flush_busy;
    p_valid <= rp_rpl_valid;
    p_rpl_seq <= rp_rpl_seq;
    p_send <= rp_send_seq;
    p_next <= rp_next_seq;
    p_window <= lk_cfg_window;
    p_fields <= {rp_rpl_class, rp_rpl_start, rp_rpl_slots, rp_rpl_eop, rp_rpl_cells};
  end

  // Ring entries whose freed cells include the tracked one. The lemma ties
  // this shadow to the walk ring contents, which the proof engine does not
  // find unaided.
  logic [RING-1:0] ring_written = '0;
  logic [RING-1:0] ring_holds = '0;
  logic ring_holds_ok;

  always @(posedge clk) begin
    if (init) ring_written <= '0;
    else if (pk_commit_valid) begin
      ring_written[rp_next_seq[RING_W-1:0]] <= 1'b1;
      ring_holds[rp_next_seq[RING_W-1:0]]   <= commit_holds_tracked;
    end
  end

  always_comb begin
    ring_holds_ok = 1'b1;
    for (int i = 0; i < RING; i++) begin
      logic has;
      logic [3+4*CELL_W-1:0] entry;
      entry = u_dut.u_walk_ring.g_flop.mem[i][3+4*CELL_W-1:0];
      has   = 1'b0;
      for (int k = 0; k < 4; k++) begin
        if (k < int'(entry[4*CELL_W+:3]) && entry[k*CELL_W+:CELL_W] == tracked_cell) has = 1'b1;
      end
      if (ring_written[i] && ring_holds[i] != has) ring_holds_ok = 1'b0;
    end
  end

  assume property (@(posedge clk) !init || !pk_commit_valid);

  // Seq of the flit whose frees are on the outputs
  seq_t out_seq = '0;
  always @(posedge clk) out_seq <= seq_t'(u_dut.walk_seq - 1'b1);

  function automatic logic has_tracked(input logic [3+4*CELL_W-1:0] entry);
    logic has;
    has = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (k < int'(entry[4*CELL_W+:3]) && entry[k*CELL_W+:CELL_W] == tracked_cell) has = 1'b1;
    end
    return has;
  endfunction

  wire seq_t walk = u_dut.walk_seq;
  wire seq_t next = u_dut.next_seq;
  wire seq_t oldest = u_dut.oldest;
  wire flushing = u_dut.flushing;
  wire read_valid = u_dut.walk_valid_s1;
  wire read_lost = u_dut.walk_lost_s1;
  wire read_tracked = read_valid && has_tracked(u_dut.u_walk_ring.rdata[3+4*CELL_W-1:0]);
  wire seq_t read_seq = seq_t'(walk - 1'b1);
  wire own_in_ring = owned && off(own_seq, walk) < off(next, walk);

  logic ownership_ok;
  logic invariants_ok;
  always_comb begin
    ownership_ok = 1'b1;
    if (pk_commit_valid && owned && rp_next_seq[RING_W-1:0] == own_seq[RING_W-1:0] && own_in_ring)
      ownership_ok = 1'b0;
    if (free_of_tracked) begin
      if (!owned) ownership_ok = 1'b0;
      if (!rp_flush_busy && in_live(own_seq, rp_oldest, rp_next_seq)) ownership_ok = 1'b0;
      if (rp_rpl_valid && rp_rpl_seq == own_seq) ownership_ok = 1'b0;
      if ((rp_lost_cnt != 0) != own_lost) ownership_ok = 1'b0;
    end

    invariants_ok = 1'b1;

    // Ring pointers keep their order, and the ring has room for the flits past the check
    if (off(next, walk) > RING || off(next, oldest) > RING) invariants_ok = 1'b0;
    if (rp_window_open && (flushing || off(next, walk) >= RING - HEADROOM)) invariants_ok = 1'b0;
    if (!rp_window_open && int'(off(next, walk)) > RING - HEADROOM + int'(closed_commits))
      invariants_ok = 1'b0;
    if (rp_window_open && off(next, oldest) >= WINDOW_MAX) invariants_ok = 1'b0;
    if (!rp_window_open && int'(off(next, oldest)) > WINDOW_MAX + int'(closed_commits))
      invariants_ok = 1'b0;
    if (flushing && off(oldest, walk) > off(next, walk) && off(walk, oldest) > off(next, oldest))
      invariants_ok = 1'b0;
    if (u_dut.ack_line[0+:SEQ_W] != oldest) invariants_ok = 1'b0;
    if (!flushing) begin
      if (off(oldest, walk) > off(next, walk)) invariants_ok = 1'b0;
      if (off(u_dut.ack_line[0+:SEQ_W], walk) > off(oldest, walk)) invariants_ok = 1'b0;
      for (int k = 1; k < 4; k++) begin
        if (off(
                u_dut.ack_line[k*SEQ_W+:SEQ_W], walk
            ) > off(
                u_dut.ack_line[(k-1)*SEQ_W+:SEQ_W], walk
            ))
          invariants_ok = 1'b0;
      end
    end

    // Live entries are written, and the one holding the tracked cell is its owner
    for (int d = 0; d < RING; d++) begin
      if (d < int'(off(next, walk))) begin
        seq_t s;
        s = seq_t'(walk + d[SEQ_W-1:0]);
        if (!ring_written[s[RING_W-1:0]]) invariants_ok = 1'b0;
        if (ring_holds[s[RING_W-1:0]] && !(owned && own_seq == s)) invariants_ok = 1'b0;
      end
    end

    // An owned cell sits in the ring, in the walk read or on the free outputs
    if (owned && !(own_in_ring && ring_holds[own_seq[RING_W-1:0]])
        && !(read_tracked && own_seq == read_seq) && !(free_of_tracked && own_seq == out_seq))
      invariants_ok = 1'b0;
    if (read_tracked && !(owned && own_seq == read_seq)) invariants_ok = 1'b0;
    if (free_of_tracked && own_seq != out_seq) invariants_ok = 1'b0;

    // Walked flits were acked, or are being flushed
    if (read_valid && !flushing && in_live(read_seq, oldest, next)) invariants_ok = 1'b0;
    if (free_of_tracked && !flushing && in_live(out_seq, oldest, next)) invariants_ok = 1'b0;

    // Lost marks follow the flush
    if (owned && !flushing && own_lost) invariants_ok = 1'b0;
    if (own_in_ring && flushing && own_lost != in_live(own_seq, oldest, next)) invariants_ok = 1'b0;
    if (read_tracked && read_lost != own_lost) invariants_ok = 1'b0;
    if (read_valid && !flushing) invariants_ok = invariants_ok && !read_lost;

    // Outputs copy the state, and the presented flit is the unacked one at the pointer
    if (rp_next_seq != next || rp_oldest != oldest || rp_flush_busy != flushing)
      invariants_ok = 1'b0;
    if (u_dut.rd_seq_s1 != u_dut.rpl_ptr) invariants_ok = 1'b0;
    if (u_dut.rd_valid_s1 != (!flushing && u_dut.rpl_ptr != next)) invariants_ok = 1'b0;
    if (!flushing && off(u_dut.rpl_ptr, oldest) > off(next, oldest)) invariants_ok = 1'b0;
    if (rp_rpl_valid && (flushing || rp_rpl_seq != u_dut.rpl_ptr || u_dut.rpl_ptr == next))
      invariants_ok = 1'b0;
    if (u_dut.take_ok_s1 && (flushing || u_dut.rpl_ptr == next)) invariants_ok = 1'b0;
  end

  // Cycles the tracked cell still needs before it is freed
  logic [4:0] delay_left;
  logic progress_ok;
  always_comb begin
    delay_left = 5'd3;
    for (int k = 0; k < 4; k++) begin
      if (off(own_seq, walk) < off(u_dut.ack_line[k*SEQ_W+:SEQ_W], walk)) delay_left = 5'(3 - k);
    end
    if (flushing) delay_left = 5'd0;
    progress_ok = 1'b1;
    if (own_acked && own_in_ring && int'(own_wait) + int'(delay_left) + int'(off(
            own_seq, walk
        )) + 2 > FREE_BOUND)
      progress_ok = 1'b0;
    if (own_acked && read_tracked && int'(own_wait) + 1 > FREE_BOUND) progress_ok = 1'b0;
  end

  logic checking = 1'b0;
  always @(posedge clk) checking <= !init;

`ifdef PROVE_ORDER
  // Window
  a_window_bound :
  assert property (@(posedge clk) !checking || rp_flush_busy || off(
      rp_next_seq, rp_oldest
  ) <= WINDOW_MAX + HEADROOM);

  a_window_limit :
  assert property (@(posedge clk) !checking || !rp_window_open || (!rp_flush_busy && int'(off(
      rp_next_seq, rp_oldest
  )) < window_limit(
      p_window
  )));

  // Exclusive ownership
  a_no_overwrite :
  assert property (@(posedge clk) !checking || !pk_commit_valid || int'(off(
      rp_next_seq, u_dut.walk_seq
  )) < RING);

`endif

`ifdef PROVE_LEMMA
  a_ring_holds :
  assert property (@(posedge clk) ring_holds_ok);
`endif

`ifdef PROVE_OWNERSHIP
  // Proved on its own in the lemma task
  assume property (@(posedge clk) ring_holds_ok);

  // The ownership properties are proved as one conjunction together with the
  // invariants that make them inductive, because the engine proves separate
  // outputs without sharing what it learns.
  a_ownership :
  assert property (@(posedge clk) init || (ownership_ok && invariants_ok));
`endif

`ifdef PROVE_PROGRESS
  // Proved in the lemma and ownership tasks
  assume property (@(posedge clk) ring_holds_ok);
  assume property (@(posedge clk) init || (ownership_ok && invariants_ok));

  // Nothing lost: an acked or flushed cell is freed within the bound. The
  // wait plus the cycles still needed (delay line, walk distance, read and
  // output) never exceeds the bound, which makes the property inductive.
  a_progress :
  assert property (@(posedge clk) init || (own_wait <= FREE_BOUND && progress_ok));
`endif

`ifdef PROVE_ORDER
  // Ordering of the replay
  a_rpl_range :
  assert property (@(posedge clk) !checking || !rp_rpl_valid
      || (!rp_flush_busy && rp_rpl_seq == rp_send_seq && in_live(
      rp_rpl_seq, rp_oldest, rp_next_seq
  )));

  a_send_range :
  assert property (@(posedge clk) !checking || rp_flush_busy || off(
      rp_send_seq, rp_oldest
  ) <= off(
      rp_next_seq, rp_oldest
  ));

  a_order_step :
  assert property (@(posedge clk) !checking || !(p_take && !p_ack && !p_flush && !p_retrain)
      || rp_timer_replay || rp_send_seq == seq_t'(p_rpl_seq + 1'b1)
      || (rp_send_seq == rp_next_seq && seq_t'(p_rpl_seq + 1'b1) == p_next));

  a_order_hold :
  assert property (@(posedge clk) !checking
      || !(!p_take && !p_ack && !p_flush && !p_retrain && !p_busy && p_send != p_next)
      || rp_timer_replay || rp_send_seq == p_send);

  a_order_rewind :
  assert property (@(posedge clk) !checking || !rp_rewind
      || rp_send_seq == rp_oldest || rp_send_seq == rp_next_seq);

`endif

`ifdef PROVE_STABLE
  // A flit shown in consecutive cycles keeps its descriptor
  a_rpl_stable :
  assert property (@(posedge clk) !checking || !(p_valid && rp_rpl_valid && rp_rpl_seq == p_rpl_seq)
      || {rp_rpl_class, rp_rpl_start, rp_rpl_slots, rp_rpl_eop, rp_rpl_cells} == p_fields);
`endif

endmodule
