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
    input logic [  2:0] beat_class,
    input logic         credited,
    input logic         wr_fire,
    input logic [ 11:0] store_free_count,
    input logic [  1:0] be_state6,
    input logic [  1:0] be_state7,
    input logic [ 11:0] be_left6,
    input logic [ 11:0] be_left7,
    input logic [ 11:0] be_max,
    // Accounting
    input logic         req_take,
    input logic         req_be,
    input logic         die_found,
    input logic [  2:0] die_class,
    input logic         min_cycle,
    input logic [ 95:0] usage,
    input logic [ 95:0] min_used,
    input logic [ 95:0] pend,
    input logic [ 71:0] out_cred,
    input logic [103:0] over,
    input logic [ 95:0] over_pos,
    input logic [ 11:0] sum_used,
    input logic [ 15:0] committed,
    input logic [ 15:0] free_pool
);

  localparam int POOL = 2048;
  localparam logic [1:0] BE_PASS = 2'd1;

  // Cells held per class, from writes and frees
  int held[8];
  int freed_now[8];

  always_comb begin
    for (int c = 0; c < 8; c++) freed_now[c] = 0;
    for (int k = 0; k < 4; k++) if (rp_free_valid[k]) freed_now[rp_free_class]++;
    if (pk_free_valid) freed_now[pk_free_class]++;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 8; c++) held[c] <= 0;
    end else begin
      for (int c = 0; c < 8; c++) held[c] <= held[c] + ((wr_fire && beat_class == c) ? 1 : 0) - freed_now[c];
    end
  end

  function automatic int u_of(int c);
    return int'(usage[c*12+:12]);
  endfunction
  function automatic int m_of(int c);
    return int'(min_used[c*12+:12]);
  endfunction
  function automatic int max2(int a, int b);
    return a > b ? a : b;
  endfunction

  // Totals recomputed from the per-class state
  int sum_u;
  int sum_c;
  int held_total;
  logic usage_mismatch;
  logic over_mismatch;
  always_comb begin
    sum_u = 0;
    sum_c = 0;
    held_total = 0;
    usage_mismatch = 0;
    over_mismatch = 0;
    for (int c = 0; c < 8; c++) begin
      int res;
      int cred;
      sum_u += u_of(c);
      sum_c += max2(u_of(c), m_of(c));
      held_total += held[c];
      res = 0;
      if (c == 6 && be_state6 == BE_PASS) res = be_left6;
      if (c == 7 && be_state7 == BE_PASS) res = be_left7;
      cred = (c < 6) ? int'(out_cred[c*12+:12]) : 0;
      if (u_of(c) != held[c] + cred + res + int'(pend[c*12+:12])) usage_mismatch = 1;
      if ($signed(over[c*13+:13]) != u_of(c) - m_of(c)) over_mismatch = 1;
      if (int'(over_pos[c*12+:12]) != max2(u_of(c) - m_of(c), 0)) over_mismatch = 1;
    end
  end

  // Grant rule, evaluated again from the state of the granting cycle
  logic grant_now;
  int grant_c;
  int grant_g;
  logic grant_share_test;
  logic grant_legal;
  always_comb begin
    int u, m, f, after;
    grant_now = req_take || die_found;
    grant_c = req_take ? int'(beat_class) : int'(die_class);
    grant_g = (req_take && req_be) ? int'(be_max) : 1;
    grant_share_test = !(req_take && !req_be);
    u = u_of(grant_c);
    m = m_of(grant_c);
    f = POOL - sum_c;
    after = sum_c - max2(u, m) + max2(u + grant_g, m);
    if (u + grant_g <= m) grant_legal = sum_u + grant_g <= POOL;
    else
      grant_legal = (after <= POOL) &&
          (!grant_share_test || (f > 0 && (max2(u - m, 0) * 8 < (f << lk_cfg_alpha[grant_c*3+:3]))));
  end

  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("pal_adm: TREADY high in reset");

  a_source_holds_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(s_axis_tdata) &&
      $stable(s_axis_tid) && $stable(s_axis_tlast))
  else $error("pal_adm: ingress beat changed before TREADY");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> ##1 !die_credit_valid)
  else $error("pal_adm: die credit in the cycle of an admit grant");

  a_grant_legal :
  assert property (@(posedge clk) disable iff (!rst_n) grant_now |-> grant_legal)
  else $error("pal_adm: grant of %0d cells to class %0d breaks the admission rule", grant_g, grant_c);

  a_no_grant_on_min_change :
  assert property (@(posedge clk) disable iff (!rst_n) min_cycle |-> !grant_now)
  else $error("pal_adm: grant in a minimum update cycle");

  a_credit_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      die_found && !req_take |-> out_cred[die_class*12+:12] < lk_cfg_cap[die_class*12+:12])
  else $error("pal_adm: die credit above the cap of class %0d", die_class);

  a_credit_lossless :
  assert property (@(posedge clk) disable iff (!rst_n) die_credit_valid |-> die_credit_class < 6)
  else $error("pal_adm: die credit for a best-effort class");

  a_credited_beat_finds_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && credited |-> store_free_count != 0)
  else $error("pal_adm: credited beat of class %0d finds no free cell", beat_class);

  a_sum_exact :
  assert property (@(posedge clk) disable iff (!rst_n) sum_used == sum_u)
  else $error("pal_adm: sum of usage %0d, classes add to %0d", sum_used, sum_u);

  a_committed_exact :
  assert property (@(posedge clk) disable iff (!rst_n) committed == sum_c)
  else $error("pal_adm: committed %0d, classes add to %0d", committed, sum_c);

  a_free_pool_exact :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(free_pool) == POOL - sum_c)
  else $error("pal_adm: free pool disagrees with committed");

  a_over_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !over_mismatch)
  else $error("pal_adm: usage above minimum disagrees with usage");

  a_usage_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !usage_mismatch)
  else $error("pal_adm: usage differs from held cells, credits, reservation and pending frees");

  a_sum_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) sum_u <= POOL)
  else $error("pal_adm: usage adds to %0d", sum_u);

  a_committed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      committed > POOL |-> committed <= $past(committed) || $past(min_cycle))
  else $error("pal_adm: committed rose to %0d above the pool without a minimum change", committed);

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) store_free_count + held_total == POOL)
  else $error("pal_adm: %0d free and %0d held cells", store_free_count, held_total);

  a_deq_within_cache :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_deq_valid |-> pk_deq_count != 0 && pk_deq_count <= adm_q_count[pk_deq_class*4+:4])
  else $error("pal_adm: dequeue beyond the head cache");

endmodule

bind pal_adm pal_adm_chk u_pal_adm_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tdata    (s_axis_tdata),
    .s_axis_tid      (s_axis_tid),
    .s_axis_tlast    (s_axis_tlast),
    .die_credit_valid(die_credit_valid),
    .die_credit_class(die_credit_class),
    .lk_cfg_min      (lk_cfg_min),
    .lk_cfg_alpha    (lk_cfg_alpha),
    .lk_cfg_cap      (lk_cfg_cap),
    .pk_deq_valid    (pk_deq_valid),
    .pk_deq_class    (pk_deq_class),
    .pk_deq_count    (pk_deq_count),
    .pk_free_valid   (pk_free_valid),
    .pk_free_class   (pk_free_class),
    .rp_free_valid   (rp_free_valid),
    .rp_free_class   (rp_free_class),
    .adm_q_count     (adm_q_count),
    .beat_valid      (beat_valid),
    .beat_class      (beat_class),
    .credited        (credited),
    .wr_fire         (wr_fire),
    .store_free_count(store_free_count),
    .be_state6       (be_state[0]),
    .be_state7       (be_state[1]),
    .be_left6        (be_left[0]),
    .be_left7        (be_left[1]),
    .be_max          (be_max),
    .req_take        (u_acct.req_take),
    .req_be          (u_acct.req_be),
    .die_found       (u_acct.die_found),
    .die_class       (u_acct.die_class),
    .min_cycle       (u_acct.min_cycle),
    .usage           ({u_acct.usage[7], u_acct.usage[6], u_acct.usage[5], u_acct.usage[4],
                       u_acct.usage[3], u_acct.usage[2], u_acct.usage[1], u_acct.usage[0]}),
    .min_used        ({u_acct.min_used[7], u_acct.min_used[6], u_acct.min_used[5],
                       u_acct.min_used[4], u_acct.min_used[3], u_acct.min_used[2],
                       u_acct.min_used[1], u_acct.min_used[0]}),
    .pend            ({u_acct.pend[7], u_acct.pend[6], u_acct.pend[5], u_acct.pend[4],
                       u_acct.pend[3], u_acct.pend[2], u_acct.pend[1], u_acct.pend[0]}),
    .out_cred        ({u_acct.out_cred[5], u_acct.out_cred[4], u_acct.out_cred[3],
                       u_acct.out_cred[2], u_acct.out_cred[1], u_acct.out_cred[0]}),
    .over            ({u_acct.over[7], u_acct.over[6], u_acct.over[5], u_acct.over[4],
                       u_acct.over[3], u_acct.over[2], u_acct.over[1], u_acct.over[0]}),
    .over_pos        ({u_acct.over_pos[7], u_acct.over_pos[6], u_acct.over_pos[5],
                       u_acct.over_pos[4], u_acct.over_pos[3], u_acct.over_pos[2],
                       u_acct.over_pos[1], u_acct.over_pos[0]}),
    .sum_used        (u_acct.sum_used),
    .committed       (u_acct.committed),
    .free_pool       (u_acct.free_pool)
);
