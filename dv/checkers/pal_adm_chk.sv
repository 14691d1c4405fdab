// Admission checker

module pal_adm_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [511:0] s_axis_tdata,
    input logic [  2:0] s_axis_tid,
    input logic         s_axis_tlast,
    input logic         die_credit_valid,
    input logic [  2:0] die_credit_class,
    input logic [ 95:0] lk_cfg_min,
    input logic [ 23:0] lk_cfg_alpha,
    input logic [ 95:0] lk_cfg_cap,
    input logic         pk_deq_valid,
    input logic [  2:0] pk_deq_class,
    input logic [  2:0] pk_deq_count,
    input logic         pk_free_valid,
    input logic [  2:0] pk_free_class,
    input logic [  3:0] rp_free_valid,
    input logic [  2:0] rp_free_class,
    input logic [ 31:0] adm_q_count,
    // Admit stage
    input logic         beat_valid,
    input logic         beat_go,
    input logic [  2:0] beat_class,
    input logic         credited,
    input logic         wr_fire,
    input logic [ 11:0] store_free_count,
    input logic [  1:0] be_state6,
    input logic [  1:0] be_state7,
    input logic [ 11:0] be_rest6,
    input logic [ 11:0] be_rest7,
    input logic [ 11:0] be_max,
    input logic [ 11:0] be_room,
    input logic         req_valid,
    input logic         req_ok,
    input logic         req_take,
    input logic         req_be,
    input logic         ret_valid,
    input logic [ 11:0] ret_amount,
    // Accounting
    input logic         die_found,
    input logic         credit_turn,
    input logic [  2:0] die_class,
    input logic [ 95:0] usage,
    input logic [ 95:0] min_prev,
    input logic [ 71:0] out_cred,
    input logic [103:0] over,
    input logic [ 95:0] over_pos,
    input logic [ 11:0] sum_used,
    input logic [ 15:0] free_pool
);

  localparam int POOL = 2048;
  localparam int RST_MIN = 64;
  localparam int RST_ALPHA = 3;
  localparam int RST_CAP = 64;
  localparam logic [1:0] BE_PASS = 2'd1;

  // Cells held per class, from writes and frees
  int held[8];
  int freed_now[8];
  int freed_s1[8];

  always_comb begin
    for (int c = 0; c < 8; c++) freed_now[c] = 0;
    for (int k = 0; k < 4; k++) if (rp_free_valid[k]) freed_now[rp_free_class]++;
    if (pk_free_valid) freed_now[pk_free_class]++;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 8; c++) held[c] <= 0;
    end else begin
      for (int c = 0; c < 8; c++)
      held[c] <= held[c] + ((wr_fire && beat_class == c) ? 1 : 0) - freed_now[c];
    end
  end

  // The accounting applies a free one cycle after the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 8; c++) freed_s1[c] <= 0;
    end else begin
      for (int c = 0; c < 8; c++) freed_s1[c] <= freed_now[c];
    end
  end

  // Die credits outstanding, counted at the port
  int cred_port[6];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 6; c++) cred_port[c] <= 0;
    end else begin
      for (int c = 0; c < 6; c++) begin
        cred_port[c] <= cred_port[c] + ((die_credit_valid && die_credit_class == c) ? 1 : 0) -
            ((wr_fire && credited && beat_class == c) ? 1 : 0);
      end
    end
  end

  // Credits the die holds, counted from the edge that samples each one, and
  // the answer each lossless beat is owed at the edge at which it transfers
  int die_held[6];
  bit owed_credited[$];
  bit owed_known;
  bit owed_front;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 6; c++) die_held[c] = 0;
      owed_credited.delete();
    end else begin
      if (wr_fire && beat_class < 6 && owed_credited.size() > 0) void'(owed_credited.pop_front());
      if (die_credit_valid && die_credit_class < 6) die_held[die_credit_class]++;
      if (s_axis_tvalid && s_axis_tready && s_axis_tid < 6) begin
        owed_credited.push_back(die_held[s_axis_tid] > 0);
        if (die_held[s_axis_tid] > 0) die_held[s_axis_tid]--;
      end
    end
  end

  always_comb begin
    owed_known = owed_credited.size() > 0;
    owed_front = owed_known ? owed_credited[0] : 1'b0;
  end

  // Settings as the accounting takes them, one cycle after the port. A
  // minimum is staged in the cycle after that and applied one cycle later,
  // and the share test sees an alpha one cycle after it is taken.
  logic [95:0] min_seen;
  logic [95:0] min_staged;
  logic [95:0] min_applied;
  logic [23:0] alpha_seen;
  logic [23:0] alpha_applied;
  logic [95:0] cap_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 8; c++) begin
        min_seen[c*12+:12] <= 12'(RST_MIN);
        min_staged[c*12+:12] <= 12'(RST_MIN);
        min_applied[c*12+:12] <= 12'(RST_MIN);
        alpha_seen[c*3+:3] <= 3'(RST_ALPHA);
        alpha_applied[c*3+:3] <= 3'(RST_ALPHA);
        cap_seen[c*12+:12] <= 12'(RST_CAP);
      end
    end else begin
      min_seen <= lk_cfg_min;
      min_staged <= min_seen;
      min_applied <= min_staged;
      alpha_seen <= lk_cfg_alpha;
      alpha_applied <= alpha_seen;
      cap_seen <= lk_cfg_cap;
    end
  end

  function automatic int u_of(int c);
    return int'(usage[c*12+:12]);
  endfunction
  function automatic int m_of(int c);
    return int'(min_prev[c*12+:12]);
  endfunction
  function automatic int max2(int a, int b);
    return a > b ? a : b;
  endfunction

  // Totals recomputed from the per-class state
  int   sum_u;
  int   sum_c;
  int   committed;
  int   held_total;
  int   backed;
  int   min_changes;
  int   min_moving;
  logic usage_mismatch;
  logic over_mismatch;
  logic min_mismatch;
  logic cred_mismatch;
  logic [7:0] min_quiet;
  int   reserve;
  always_comb begin
    sum_u = 0;
    sum_c = 0;
    held_total = 0;
    backed = 0;
    min_changes = 0;
    min_moving = 0;
    usage_mismatch = 0;
    over_mismatch = 0;
    min_mismatch = 0;
    cred_mismatch = 0;
    reserve = 0;
    committed = POOL - int'($signed(free_pool));
    for (int c = 0; c < 8; c++) begin
      int res;
      int cred;
      sum_u += u_of(c);
      sum_c += max2(u_of(c), m_of(c));
      held_total += held[c];
      res = 0;
      if (c == 6 && be_state6 == BE_PASS) res = int'(be_rest6) + 1;
      if (c == 7 && be_state7 == BE_PASS) res = int'(be_rest7) + 1;
      cred = (c < 6) ? int'(out_cred[c*12+:12]) : 0;
      backed += cred + res;
      reserve += max2(m_of(c) - u_of(c), 0);
      if (c < 6 && cred != cred_port[c] + ((die_credit_valid && die_credit_class == c) ? 1 : 0))
        cred_mismatch = 1;
      if (u_of(c) != held[c] + freed_s1[c] + cred + res) usage_mismatch = 1;
      if ($signed(over[c*13+:13]) != u_of(c) - m_of(c)) over_mismatch = 1;
      if (int'(over_pos[c*12+:12]) != max2(u_of(c) - m_of(c), 0)) over_mismatch = 1;
      if (min_prev[c*12+:12] != min_applied[c*12+:12]) min_mismatch = 1;
      if (lk_cfg_min[c*12+:12] != min_seen[c*12+:12]) min_changes++;
      // A class takes no grant while a new minimum is seen, staged or applied
      min_quiet[c] = min_seen[c*12+:12] == min_staged[c*12+:12] &&
          min_staged[c*12+:12] == min_prev[c*12+:12];
      if (!min_quiet[c]) min_moving++;
    end
  end

  // The grant rule for class c and g cells, from the state of this cycle
  function automatic logic rule(int c, int g, logic share_test);
    int u, m, f, after;
    u = u_of(c);
    m = m_of(c);
    f = POOL - sum_c;
    after = sum_c - max2(u, m) + max2(u + g, m);
    if (u + g <= m) return sum_u + g <= POOL;
    return (after <= POOL) &&
        (!share_test || (f > 0 && (max2(u - m, 0) * 8 < (f << alpha_applied[c*3+:3]))));
  endfunction

  // Grant of this cycle and the die classes that qualify
  logic grant_now;
  int grant_c;
  int grant_g;
  logic grant_share_test;
  logic grant_legal;
  logic [5:0] die_qualify;
  logic req_rule;
  always_comb begin
    grant_now = req_take || die_found;
    grant_c = req_take ? int'(beat_class) : int'(die_class);
    grant_g = (req_take && req_be) ? int'(be_max) : 1;
    grant_share_test = !(req_take && !req_be);
    grant_legal = rule(grant_c, grant_g, grant_share_test);
    for (int c = 0; c < 6; c++) begin
      die_qualify[c] = rule(c, 1, 1'b1) && (out_cred[c*12+:12] < cap_seen[c*12+:12]) &&
          min_quiet[c];
    end
    req_rule = req_be ? rule(int'(beat_class), int'(be_max), 1'b1) :
        rule(int'(beat_class), 1, 1'b0);
  end

  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("pal_adm: TREADY high in reset");

  a_source_holds_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(s_axis_tdata) &&
      $stable(s_axis_tid) && $stable(s_axis_tlast))
  else $error("pal_adm: ingress beat changed before TREADY");

  a_min_one_class :
  assert property (@(posedge clk) disable iff (!rst_n) min_changes <= 1)
  else $error("pal_adm: minimum of %0d classes changed in one cycle", min_changes);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> ##1 !die_credit_valid)
  else $error("pal_adm: die credit in the cycle of an admit grant");

  a_grant_legal :
  assert property (@(posedge clk) disable iff (!rst_n) grant_now |-> grant_legal)
  else
    $error("pal_adm: grant of %0d cells to class %0d breaks the admission rule", grant_g, grant_c);

  a_req_exact :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_ok == req_rule)
  else $error("pal_adm: class %0d request answered %0d, the rule gives %0d", $sampled(beat_class),
              $sampled(req_ok), $sampled(req_rule));

  a_die_qualifies :
  assert property (@(posedge clk) disable iff (!rst_n) die_found |-> die_qualify[die_class] && !req_valid)
  else $error("pal_adm: die credit to class %0d, which does not qualify", die_class);

  a_die_served :
  assert property (@(posedge clk) disable iff (!rst_n) !req_valid && die_qualify != 0 |-> die_found)
  else $error("pal_adm: classes %b qualify for a die credit and none was issued", die_qualify);

  // A cycle given to die credits serves every class that qualifies
  a_credit_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_turn |-> !req_valid && (die_qualify == 0 || die_found))
  else $error("pal_adm: a cycle given to die credits issued none with classes %b qualifying",
              die_qualify);

  a_no_grant_on_min_change :
  assert property (@(posedge clk) disable iff (!rst_n) grant_now |-> min_quiet[grant_c])
  else $error("pal_adm: grant to class %0d while its minimum changes", grant_c);

  a_single_cell_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_take && req_be && ret_valid |-> ret_amount == be_max - 12'd1)
  else $error("pal_adm: one-cell packet returned %0d of %0d", ret_amount, be_max);

  a_be_room :
  assert property (@(posedge clk) disable iff (!rst_n) int'(be_room) == POOL - int'(be_max))
  else $error("pal_adm: packet limit %0d and room %0d disagree", be_max, be_room);

  a_credit_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      die_found |-> out_cred[die_class*12+:12] < cap_seen[die_class*12+:12])
  else $error("pal_adm: die credit above the cap of class %0d", die_class);

  a_credit_lossless :
  assert property (@(posedge clk) disable iff (!rst_n) die_credit_valid |-> die_credit_class < 6)
  else $error("pal_adm: die credit for a best-effort class");

  a_credit_count :
  assert property (@(posedge clk) disable iff (!rst_n) !cred_mismatch)
  else $error("pal_adm: outstanding credits disagree with the credits seen at the port");

  a_credit_at_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_fire && beat_class < 6 |-> owed_known && credited == owed_front)
  else
    $error("pal_adm: class %0d beat judged credited %0d, its transfer gives %0d",
           $sampled(beat_class), $sampled(credited), $sampled(owed_front));

  a_credited_beat_finds_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && credited |-> store_free_count != 0)
  else $error("pal_adm: credited beat of class %0d finds no free cell", beat_class);

  a_promises_backed :
  assert property (@(posedge clk) disable iff (!rst_n) int'(store_free_count) >= backed)
  else $error("pal_adm: %0d credits and reserved cells, %0d free cells", backed, store_free_count);

  // Cells below each minimum stay free while the pool is not overcommitted
  a_reserve_backed :
  assert property (@(posedge clk) disable iff (!rst_n)
      committed <= POOL |-> int'(store_free_count) >= backed + reserve)
  else $error("pal_adm: %0d free cells for %0d promised and %0d reserved", store_free_count, backed,
              reserve);

  a_min_tracks_port :
  assert property (@(posedge clk) disable iff (!rst_n) !min_mismatch)
  else $error("pal_adm: minimum in the accounting lags the port");

  a_sum_exact :
  assert property (@(posedge clk) disable iff (!rst_n) sum_used == sum_u)
  else $error("pal_adm: sum of usage %0d, classes add to %0d", sum_used, sum_u);

  a_committed_exact :
  assert property (@(posedge clk) disable iff (!rst_n) committed == sum_c)
  else $error("pal_adm: committed %0d, classes add to %0d", committed, sum_c);

  a_over_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !over_mismatch)
  else $error("pal_adm: usage above minimum disagrees with usage");

  a_usage_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !usage_mismatch)
  else $error("pal_adm: usage differs from held cells, credits and reservation");

  a_sum_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) sum_u <= POOL)
  else $error("pal_adm: usage adds to %0d", sum_u);

  a_committed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      committed > POOL |-> committed <= $past(committed) || $past(min_moving != 0))
  else $error("pal_adm: committed rose to %0d above the pool without a minimum change", committed);

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) store_free_count + held_total == POOL)
  else $error("pal_adm: %0d free and %0d held cells", store_free_count, held_total);

  a_deq_within_cache :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_deq_valid |-> pk_deq_count != 0 && pk_deq_count <= adm_q_count[pk_deq_class*4+:4])
  else $error("pal_adm: dequeue beyond the head cache");

  // Cycles in which events meet, read by the testbench and kept across resets
  int n_free_grant = 0;
  int n_free_min = 0;
  int n_grant_min = 0;
  int n_grant_alpha = 0;
  int n_two_frees = 0;
  int n_ret_die = 0;
  int n_held = 0;
  int n_four_frees = 0;
  int n_be_pair = 0;
  int n_credit_turn = 0;
  logic be_take_last = 0;
  logic [2:0] be_take_class = 0;
  always_ff @(posedge clk) begin
    be_take_last  <= rst_n && req_take && req_be;
    be_take_class <= beat_class;
    if (rst_n) begin
      if (req_take && req_be && be_take_last && be_take_class != beat_class)
        n_be_pair <= n_be_pair + 1;
      if (grant_now && freed_s1[grant_c] != 0) n_free_grant <= n_free_grant + 1;
      for (int c = 0; c < 8; c++) begin
        if (!min_quiet[c] && freed_s1[c] != 0) n_free_min <= n_free_min + 1;
      end
      if (min_moving != 0 && grant_now) n_grant_min <= n_grant_min + 1;
      if (grant_now && alpha_seen[grant_c*3+:3] != alpha_applied[grant_c*3+:3])
        n_grant_alpha <= n_grant_alpha + 1;
      if (rp_free_valid != 0 && pk_free_valid && rp_free_class != pk_free_class)
        n_two_frees <= n_two_frees + 1;
      if (ret_valid && die_found) n_ret_die <= n_ret_die + 1;
      if (beat_valid && !beat_go) n_held <= n_held + 1;
      if (rp_free_valid == 4'hF) n_four_frees <= n_four_frees + 1;
      if (credit_turn && die_found) n_credit_turn <= n_credit_turn + 1;
    end
  end

endmodule

bind pal_adm pal_adm_chk u_pal_adm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tid(s_axis_tid),
    .s_axis_tlast(s_axis_tlast),
    .die_credit_valid(die_credit_valid),
    .die_credit_class(die_credit_class),
    .lk_cfg_min(lk_cfg_min),
    .lk_cfg_alpha(lk_cfg_alpha),
    .lk_cfg_cap(lk_cfg_cap),
    .pk_deq_valid(pk_deq_valid),
    .pk_deq_class(pk_deq_class),
    .pk_deq_count(pk_deq_count),
    .pk_free_valid(pk_free_valid),
    .pk_free_class(pk_free_class),
    .rp_free_valid(rp_free_valid),
    .rp_free_class(rp_free_class),
    .adm_q_count(adm_q_count),
    .beat_valid(beat_valid),
    .beat_go(beat_go),
    .beat_class(beat_class),
    .credited(credited),
    .wr_fire(wr_fire),
    .store_free_count(store_free_count),
    .be_state6(be_state[0]),
    .be_state7(be_state[1]),
    .be_rest6(be_rest[0]),
    .be_rest7(be_rest[1]),
    .be_max(u_acct.be_max),
    .be_room(u_acct.be_room),
    .req_valid(req_valid),
    .req_ok(req_ok),
    .req_take(req_take),
    .req_be(!beat_lossless),
    .ret_valid(ret_valid),
    .ret_amount(rest_now),
    .die_found(u_acct.die_found),
    .credit_turn(u_acct.credit_turn),
    .die_class(u_acct.die_class),
    .usage({
      u_acct.usage[7],
      u_acct.usage[6],
      u_acct.usage[5],
      u_acct.usage[4],
      u_acct.usage[3],
      u_acct.usage[2],
      u_acct.usage[1],
      u_acct.usage[0]
    }),
    .min_prev({
      u_acct.min_prev[7],
      u_acct.min_prev[6],
      u_acct.min_prev[5],
      u_acct.min_prev[4],
      u_acct.min_prev[3],
      u_acct.min_prev[2],
      u_acct.min_prev[1],
      u_acct.min_prev[0]
    }),
    .out_cred({
      u_acct.out_cred[5],
      u_acct.out_cred[4],
      u_acct.out_cred[3],
      u_acct.out_cred[2],
      u_acct.out_cred[1],
      u_acct.out_cred[0]
    }),
    .over({
      u_acct.over[7],
      u_acct.over[6],
      u_acct.over[5],
      u_acct.over[4],
      u_acct.over[3],
      u_acct.over[2],
      u_acct.over[1],
      u_acct.over[0]
    }),
    .over_pos({
      u_acct.over_pos[7],
      u_acct.over_pos[6],
      u_acct.over_pos[5],
      u_acct.over_pos[4],
      u_acct.over_pos[3],
      u_acct.over_pos[2],
      u_acct.over_pos[1],
      u_acct.over_pos[0]
    }),
    .sum_used(u_acct.sum_used),
    .free_pool(u_acct.free_pool)
);
