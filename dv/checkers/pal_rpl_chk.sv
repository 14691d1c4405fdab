// Replay controller checker

module pal_rpl_chk #(
    parameter SEQ_W = 10,
    parameter RING_W = 7,
    parameter WINDOW_MAX = 96,
    parameter HEADROOM = 32,
    parameter CELL_W = 11,
    parameter FREE_DELAY = 4
) (
    input logic clk,
    input logic rst_n,
    input logic pk_commit_valid,
    input logic [2:0] pk_commit_class,
    input logic [1:0] pk_commit_start,
    input logic [3:0] pk_commit_slots,
    input logic [5*CELL_W-1:0] pk_commit_cells,
    input logic pk_rpl_take,
    input logic rc_ack_valid,
    input logic lk_flush,
    input logic lk_retrain_start,
    input logic link_fall,
    input logic [6:0] lk_cfg_window,
    input logic rp_window_open,
    input logic [SEQ_W-1:0] rp_next_seq,
    input logic [SEQ_W-1:0] rp_send_seq,
    input logic [SEQ_W-1:0] rp_oldest,
    input logic rp_rpl_valid,
    input logic [SEQ_W-1:0] rp_rpl_seq,
    input logic [2:0] rp_rpl_class,
    input logic [1:0] rp_rpl_start,
    input logic [3:0] rp_rpl_slots,
    input logic [3:0] rp_rpl_eop,
    input logic [5*CELL_W-1:0] rp_rpl_cells,
    input logic [3:0] rp_free_valid,
    input logic [4*CELL_W-1:0] rp_free_cell,
    input logic [2:0] rp_free_class,
    input logic [2:0] rp_lost_cnt,
    input logic rp_rewind,
    input logic rp_timer_replay,
    input logic rp_flush_busy,
    input logic [SEQ_W-1:0] walk_seq,
    input logic walk_go,
    input logic [SEQ_W-1:0] walk_end
);

  localparam int RING = 1 << RING_W;
  localparam int SEQS = 1 << SEQ_W;
  localparam int CELLS = 1 << CELL_W;
  localparam int FREE_BOUND = FREE_DELAY + 3 + RING;

  typedef logic [SEQ_W-1:0] seq_t;

  function automatic seq_t off(input seq_t a, input seq_t b);
    return seq_t'(a - b);
  endfunction

  function automatic logic in_live(input seq_t s, input seq_t lo, input seq_t hi);
    return off(s, lo) < off(hi, lo);
  endfunction

  function automatic int window_limit(input logic [6:0] cfg);
    if (cfg == 0) return 1;
    if (cfg > WINDOW_MAX) return WINDOW_MAX;
    return cfg;
  endfunction

  // Shadow of cell_id ownership and ack times
  logic owned[CELLS];
  seq_t owner[CELLS];
  logic [2:0] owner_class[CELLS];
  logic owner_lost[CELLS];
  longint ack_time[SEQS];
  longint cycle;
  seq_t past_oldest;
  logic first_cycle;

  // Cell ownership rules evaluated every cycle
  logic commit_ok;
  logic free_owned_ok;
  logic free_acked_ok;
  logic free_not_shown_ok;
  logic free_one_flit_ok;
  logic free_lost_ok;
  logic progress_ok;
  int free_total;

  always_comb begin
    int   frees;
    logic have_owner;
    seq_t first_owner;
    frees = (int'(pk_commit_start) + int'(pk_commit_slots)) / 4;
    commit_ok = 1'b1;
    if (pk_commit_valid) begin
      for (int k = 0; k < frees; k++) begin
        if (owned[pk_commit_cells[k*CELL_W+:CELL_W]]) commit_ok = 1'b0;
      end
    end

    free_owned_ok = 1'b1;
    free_acked_ok = 1'b1;
    free_not_shown_ok = 1'b1;
    free_one_flit_ok = 1'b1;
    free_lost_ok = 1'b1;
    free_total = 0;
    have_owner = 1'b0;
    first_owner = '0;
    for (int k = 0; k < 4; k++) begin
      if (rp_free_valid[k]) begin
        logic [CELL_W-1:0] cell_id;
        cell_id = rp_free_cell[k*CELL_W+:CELL_W];
        free_total++;
        if (!owned[cell_id]) free_owned_ok = 1'b0;
        else begin
          if (!rp_flush_busy && in_live(owner[cell_id], rp_oldest, rp_next_seq))
            free_acked_ok = 1'b0;
          if (rp_rpl_valid && rp_rpl_seq == owner[cell_id]) free_not_shown_ok = 1'b0;
          if (owner_class[cell_id] != rp_free_class) free_one_flit_ok = 1'b0;
          if (owner_lost[cell_id] != (rp_lost_cnt != 0)) free_lost_ok = 1'b0;
          if (have_owner && owner[cell_id] != first_owner) free_one_flit_ok = 1'b0;
          have_owner  = 1'b1;
          first_owner = owner[cell_id];
        end
      end
    end

    // The descriptor at the walk must be freed within the bound once acked
    progress_ok = 1'b1;
    if (walk_seq != walk_end && (cycle - ack_time[walk_seq]) > FREE_BOUND) progress_ok = 1'b0;
  end

  // Update the shadow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CELLS; c++) owned[c] <= 1'b0;
      cycle <= 0;
      past_oldest <= '0;
      first_cycle <= 1'b1;
    end else begin
      cycle <= cycle + 1;
      past_oldest <= rp_oldest;
      first_cycle <= 1'b0;

      // Stamp descriptors as they are acked, or all of them at a flush
      if (!first_cycle && rp_oldest != past_oldest) begin
        for (seq_t s = past_oldest; s != rp_oldest; s++) ack_time[s] <= cycle;
      end
      if (lk_flush && !rp_flush_busy) begin
        for (seq_t s = rp_oldest; s != rp_next_seq; s++) ack_time[s] <= cycle;
      end
      if (pk_commit_valid && (rp_flush_busy || lk_flush)) ack_time[rp_next_seq] <= cycle;

      for (int k = 0; k < 4; k++) begin
        if (rp_free_valid[k]) owned[rp_free_cell[k*CELL_W+:CELL_W]] <= 1'b0;
      end

      // Cells of flits still unacked at a flush are lost
      if (lk_flush && !rp_flush_busy) begin
        for (int c = 0; c < CELLS; c++) begin
          if (owned[c] && in_live(owner[c], rp_oldest, rp_next_seq)) owner_lost[c] <= 1'b1;
        end
      end

      if (pk_commit_valid) begin
        for (int k = 0; k < (int'(pk_commit_start) + int'(pk_commit_slots)) / 4; k++) begin
          owner_lost[pk_commit_cells[k*CELL_W+:CELL_W]] <= rp_flush_busy || lk_flush;
          owned[pk_commit_cells[k*CELL_W+:CELL_W]] <= 1'b1;
          owner[pk_commit_cells[k*CELL_W+:CELL_W]] <= rp_next_seq;
          owner_class[pk_commit_cells[k*CELL_W+:CELL_W]] <= pk_commit_class;
        end
      end
    end
  end

  // Window
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rp_flush_busy || off(
      rp_next_seq, rp_oldest
  ) <= WINDOW_MAX + HEADROOM)
  else $error("rpl: %0d flits unacked", off(rp_next_seq, rp_oldest));

  a_window_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rp_window_open |-> !rp_flush_busy && off(
      rp_next_seq, rp_oldest
  ) < window_limit(
      $past(lk_cfg_window)
  ))
  else $error("rpl: window open beyond its limit");

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) pk_commit_valid |-> off(
      rp_next_seq, walk_seq
  ) < RING)
  else $error("rpl: commit of %0d lands on a live descriptor", rp_next_seq);

  // Replay presentation
  // A flit shown in consecutive cycles keeps its descriptor
  a_rpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_rpl_valid && $past(rp_rpl_valid) && rp_rpl_seq == $past(rp_rpl_seq) |-> $stable(
      {rp_rpl_class, rp_rpl_start, rp_rpl_slots, rp_rpl_eop, rp_rpl_cells}
  ))
  else $error("rpl: presented descriptor changed before take");

  a_rpl_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_rpl_valid && !pk_rpl_take && !rc_ack_valid && !lk_flush && !lk_retrain_start && !link_fall
          |=> rp_rpl_valid || rp_timer_replay)
  else $error("rpl: descriptor withdrawn without an ack, rewind or flush");

  a_rpl_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_rpl_valid |-> !rp_flush_busy && rp_rpl_seq == rp_send_seq
          && in_live(
      rp_rpl_seq, rp_oldest, rp_next_seq
  ))
  else $error("rpl: presented %0d outside the unacked range", rp_rpl_seq);

  a_send_range :
  assert property (@(posedge clk) disable iff (!rst_n) !rp_flush_busy |-> off(
      rp_send_seq, rp_oldest
  ) <= off(
      rp_next_seq, rp_oldest
  ))
  else $error("rpl: replay pointer outside the unacked range");

  // Replay order
  // A take names the flit shown in the cycle before it
  a_order_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_rpl_take && $past(rp_rpl_valid) && rp_rpl_valid && rp_rpl_seq == $past(rp_rpl_seq)
          && !rc_ack_valid && !lk_flush && !lk_retrain_start && !link_fall
          |=> rp_timer_replay || rp_send_seq == seq_t'($past(
      rp_rpl_seq
  ) + 1'b1) || (rp_send_seq == rp_next_seq && seq_t'($past(
      rp_rpl_seq
  ) + 1'b1) == $past(
      rp_next_seq
  )))
  else $error("rpl: replay did not step by one after a take");

  a_order_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rp_rpl_valid && pk_rpl_take) && !rc_ack_valid && !lk_flush && !lk_retrain_start && !link_fall
          && rp_send_seq != rp_next_seq && !rp_flush_busy
          |=> rp_timer_replay || rp_send_seq == $past(
      rp_send_seq
  ))
  else $error("rpl: replay pointer moved without a cause");

  a_order_rewind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_rewind |-> rp_send_seq == rp_oldest || rp_send_seq == rp_next_seq)
  else $error("rpl: rewind did not go to the oldest unacked flit");

  // Frees
  a_commit_owned :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ok)
  else $error("rpl: committed cell is still held by a live flit");

  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_owned_ok)
  else $error("rpl: freed a cell that no live flit holds");

  a_free_acked :
  assert property (@(posedge clk) disable iff (!rst_n) free_acked_ok)
  else $error("rpl: freed a cell of an unacked flit");

  a_free_not_shown :
  assert property (@(posedge clk) disable iff (!rst_n) free_not_shown_ok)
  else $error("rpl: freed a cell of the presented flit");

  a_free_one_flit :
  assert property (@(posedge clk) disable iff (!rst_n) free_one_flit_ok)
  else $error("rpl: frees of one cycle mix flits or classes");

  a_free_lost :
  assert property (@(posedge clk) disable iff (!rst_n) free_lost_ok)
  else $error("rpl: lost count does not match the flush state of the freed flit");

  a_free_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_free_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111} && free_total <= 4)
  else $error("rpl: free valid bits %b", rp_free_valid);

  a_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_lost_cnt <= free_total && (rp_lost_cnt == 0 || rp_flush_busy))
  else $error("rpl: lost count %0d with %0d frees", rp_lost_cnt, free_total);

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) progress_ok)
  else
    $error(
        "rpl: acked flit %0d not freed within %0d cycles (end %0d, oldest %0d, next %0d, acked at %0d, now %0d)",
        walk_seq,
        FREE_BOUND,
        walk_end,
        rp_oldest,
        rp_next_seq,
        ack_time[walk_seq],
        cycle
    );

  a_walk_runs :
  assert property (@(posedge clk) disable iff (!rst_n) walk_go |=> walk_seq == seq_t'($past(
      walk_seq
  ) + 1'b1) || walk_seq == 0)
  else $error("rpl: walk stalled");

endmodule

bind pal_rpl pal_rpl_chk #(
    .SEQ_W(SEQ_W),
    .RING_W(RING_W),
    .WINDOW_MAX(WINDOW_MAX),
    .HEADROOM(HEADROOM),
    .CELL_W(CELL_W),
    .FREE_DELAY(FREE_DELAY)
) u_rpl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pk_commit_valid(pk_commit_valid),
    .pk_commit_class(pk_commit_class),
    .pk_commit_start(pk_commit_start),
    .pk_commit_slots(pk_commit_slots),
    .pk_commit_cells(pk_commit_cells),
    .pk_rpl_take(pk_rpl_take),
    .rc_ack_valid(rc_ack_valid),
    .lk_flush(lk_flush),
    .lk_retrain_start(lk_retrain_start),
    .link_fall(link_fall),
    .lk_cfg_window(lk_cfg_window),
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
    .rp_flush_busy(rp_flush_busy),
    .walk_seq(walk_seq),
    .walk_go(walk_go),
    .walk_end(walk_end)
);
