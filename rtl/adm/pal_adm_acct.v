// Admission accounting and die credits

module pal_adm_acct (
    clk,
    rst_n,
    cfg_min,
    cfg_alpha,
    cfg_cap,
    cfg_be_max,
    be_max_less,
    req_valid,
    req_class,
    req_be,
    req_hold,
    credit_turn,
    req_ok,
    req_ready,
    use_valid,
    use_class,
    ret_pass,
    ret_first,
    ret_amount,
    rp_free_valid,
    rp_free_class,
    pk_free_valid,
    pk_free_class,
    die_credit_valid,
    die_credit_class
);

  `include "pal_params.vh"
  `include "pal_regs.vh"

  localparam RP_FREES = 4;

  input wire clk;
  input wire rst_n;
  input wire [PAL_CLASSES*PAL_COUNT_W-1:0] cfg_min;
  input wire [PAL_CLASSES*PAL_ALPHA_W-1:0] cfg_alpha;
  // Best-effort classes take no die credits, so their caps are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PAL_CLASSES*PAL_COUNT_W-1:0] cfg_cap;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PAL_COUNT_W-1:0] cfg_be_max;
  output reg [PAL_COUNT_W-1:0] be_max_less;
  input wire req_valid;
  input wire [PAL_CLASS_W-1:0] req_class;
  input wire req_be;
  output wire req_hold;
  output reg credit_turn;
  output wire req_ok;
  input wire req_ready;
  input wire use_valid;
  input wire [PAL_CLASS_W-1:0] use_class;
  input wire ret_pass;
  input wire ret_first;
  input wire [(PAL_CLASSES-PAL_LOSSLESS)*PAL_COUNT_W-1:0] ret_amount;
  input wire [RP_FREES-1:0] rp_free_valid;
  input wire [PAL_CLASS_W-1:0] rp_free_class;
  input wire pk_free_valid;
  input wire [PAL_CLASS_W-1:0] pk_free_class;
  output reg die_credit_valid;
  output reg [PAL_CLASS_W-1:0] die_credit_class;

  localparam UW = PAL_COUNT_W;
  localparam OW = PAL_COUNT_W + 1;
  localparam TW = 16;
  localparam KW = 3;
  localparam NW = UW + PAL_ALPHA_W;
  localparam BE_CLASSES = PAL_CLASSES - PAL_LOSSLESS;
  localparam integer POOL_I = PAL_TX_CELLS;
  localparam integer FREE_RST_I = POOL_I - PAL_CLASSES * PAL_RST_MIN;
  localparam [UW-1:0] POOL = POOL_I[UW-1:0];
  localparam [UW-1:0] ONE = {{(UW - 1) {1'b0}}, 1'b1};
  localparam [TW-1:0] FREE_RST = FREE_RST_I[TW-1:0];
  localparam [OW-1:0] OVER_RST = {1'b0, {UW{1'b0}}} - {1'b0, PAL_RST_MIN};

  // Alpha of a share equal to the free pool
  localparam [PAL_ALPHA_W-1:0] ALPHA_UNITY = 3'd3;

  // Share threshold of a usage above the minimum
  function [NW-1:0] need_of;
    input [OW-1:0] over_value;
    input [PAL_ALPHA_W-1:0] alpha;
    reg [NW-1:0] pos_wide;
    begin
      if (over_value[OW-1]) pos_wide = {NW{1'b0}};
      else pos_wide = {{(NW - UW) {1'b0}}, over_value[UW-1:0]};
      if (alpha >= ALPHA_UNITY) need_of = pos_wide >> (alpha - ALPHA_UNITY);
      else need_of = pos_wide << (ALPHA_UNITY - alpha);
    end
  endfunction

  // Compare the free pool with a count in two halves, so a test on the
  // grant path is not one long carry chain
  localparam HW = (TW - 1) / 2;
  function pool_covers;
    input [TW-1:0] pool;
    input [TW-2:0] value;
    input strict;
    reg hi_gt;
    reg hi_eq;
    reg lo_ok;
    begin
      hi_gt = pool[TW-2:HW] > value[TW-2:HW];
      hi_eq = pool[TW-2:HW] == value[TW-2:HW];
      lo_ok = strict ? (pool[HW-1:0] > value[HW-1:0]) : (pool[HW-1:0] >= value[HW-1:0]);
      pool_covers = !pool[TW-1] && (hi_gt || (hi_eq && lo_ok));
    end
  endfunction

  // Accounting state
  reg [UW-1:0] usage[0:PAL_CLASSES-1];
  reg [OW-1:0] over[0:PAL_CLASSES-1];
  reg [UW-1:0] over_pos[0:PAL_CLASSES-1];
  reg [NW-1:0] need[0:PAL_CLASSES-1];
  reg [UW-1:0] min_prev[0:PAL_CLASSES-1];
  reg [UW-1:0] out_cred[0:PAL_LOSSLESS-1];
  reg [UW-1:0] sum_used;
  reg [TW-1:0] free_pool;

  genvar g;
  genvar k;
  integer c;

  // Frees, minimums, alphas and credit caps are registered at the ports and
  // applied one cycle later, a minimum after one more stage, so the totals
  // and every grant test start from flops. A free or a write counts from the
  // cycle it is applied, in every total at once.
  reg [KW-1:0] frees[0:PAL_CLASSES-1];
  reg [KW-1:0] sum_frees;
  reg [UW-1:0] min_s1[0:PAL_CLASSES-1];
  reg [PAL_ALPHA_W-1:0] alpha_s1[0:PAL_CLASSES-1];
  reg [UW-1:0] cap_s1[0:PAL_LOSSLESS-1];

  reg [KW-1:0] rp_count_in;

  always @(*) begin
    rp_count_in = {KW{1'b0}};
    for (c = 0; c < RP_FREES; c = c + 1) begin
      rp_count_in = rp_count_in + {{(KW - 1) {1'b0}}, rp_free_valid[c]};
    end
  end

  // Count the frees of each class
  wire [KW-1:0] pk_count_in = {{(KW - 1) {1'b0}}, pk_free_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sum_frees <= {KW{1'b0}};
    else sum_frees <= rp_count_in + pk_count_in;
  end

  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_frees
      wire [PAL_CLASS_W-1:0] cls = g[PAL_CLASS_W-1:0];
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) frees[g] <= {KW{1'b0}};
        else
          frees[g] <= ((rp_free_class == cls) ? rp_count_in : {KW{1'b0}}) +
              ((pk_free_class == cls) ? pk_count_in : {KW{1'b0}});
      end
    end

    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_min_in
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) min_s1[g] <= PAL_RST_MIN;
        else min_s1[g] <= cfg_min[g*UW+:UW];
      end
    end

    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_alpha_in
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) alpha_s1[g] <= PAL_RST_ALPHA;
        else alpha_s1[g] <= cfg_alpha[g*PAL_ALPHA_W+:PAL_ALPHA_W];
      end
    end

    for (g = 0; g < PAL_LOSSLESS; g = g + 1) begin : g_cap_in
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) cap_s1[g] <= PAL_RST_CREDIT_CAP;
        else cap_s1[g] <= cfg_cap[g*UW+:UW];
      end
    end
  endgenerate

  // Packet limit, clamped and registered once so the reservation and the
  // cell count of a packet always use the same value
  wire [UW-1:0] be_max_in = (cfg_be_max == {UW{1'b0}}) ? ONE :
      (cfg_be_max > POOL) ? POOL : cfg_be_max;
  reg [UW-1:0] be_max;
  reg [UW-1:0] be_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_max      <= PAL_RST_BE_MAX;
      be_max_less <= PAL_RST_BE_MAX - ONE;
      be_room     <= POOL - PAL_RST_BE_MAX;
    end else begin
      be_max      <= be_max_in;
      be_max_less <= be_max_in - ONE;
      be_room     <= POOL - be_max_in;
    end
  end

  // Classes whose minimum waits to be staged, kept in a register so the
  // pick below starts from flops
  reg  [PAL_CLASSES-1:0] min_diff;

  // Minimum change staged for the next cycle: its class as a one-hot, the
  // new value, the class's usage over it and the change to the free pool
  reg  [PAL_CLASSES-1:0] min_apply;
  reg  [         UW-1:0] min_value_s2;
  reg  [         OW-1:0] min_gap_s2;
  reg  [         UW-1:0] min_gap_pos_s2;
  reg  [         TW-1:0] min_delta_s2;

  // Frees that reach the staged class in the cycle it is applied, taken
  // from the ports as the free counts are loaded
  reg  [         KW-1:0] min_cut_s2;

  // Pick the lowest differing class as a one-hot
  wire [PAL_CLASSES-1:0] min_pick = min_diff & (~min_diff + {{(PAL_CLASSES - 1) {1'b0}}, 1'b1});

  // A class whose minimum is staged or applied takes no grant and no return
  wire [PAL_CLASSES-1:0] min_busy = min_diff | min_apply;
  assign req_hold = min_busy[req_class];

  // Test the pool for every class
  wire pool_pos = !free_pool[TW-1] && (free_pool != {TW{1'b0}});
  wire sum_room = sum_used < POOL;
  wire sum_be_room = sum_used <= be_room;

  // Share test as a threshold on the free pool, so no multiply is needed.
  // The threshold is kept in a register beside the usage and formed from the
  // registered alpha, so the test sees an alpha write two cycles after it
  // reaches the port.
  wire [PAL_CLASSES-1:0] within_one;
  wire [PAL_CLASSES-1:0] share_ok;
  wire [PAL_CLASSES-1:0] take_ok;
  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_test
      assign share_ok[g]   = pool_covers(free_pool, need[g], 1'b1);
      assign within_one[g] = over[g][OW-1];
      assign take_ok[g]    = within_one[g] ? sum_room : pool_pos;
    end
  endgenerate

  // Test a best-effort reservation for both classes, so the beat's class
  // only selects a finished answer. The pool is compared with both costs,
  // and the sign of the usage above the minimum picks one.
  wire [BE_CLASSES-1:0] be_ok;
  generate
    for (g = 0; g < BE_CLASSES; g = g + 1) begin : g_be_test
      localparam integer CLS = PAL_LOSSLESS + g;
      wire [OW-1:0] class_over = over[CLS];
      wire [OW:0] over_be = {class_over[OW-1], class_over} + {2'b00, be_max};
      wire be_within = over_be[OW] || (over_be == {(OW + 1) {1'b0}});
      wire [  TW:0] fit_left = {free_pool[TW-1], free_pool} -
          {{(TW - OW + 1) {class_over[OW-1]}}, class_over} - {{(TW - UW + 1) {1'b0}}, be_max};
      wire fit_all = pool_covers(free_pool, {{(TW - 1 - UW) {1'b0}}, be_max}, 1'b0);
      wire be_fit = class_over[OW-1] ? !fit_left[TW] : fit_all;
      assign be_ok[g] = be_within ? sum_be_room : (be_fit && share_ok[CLS]);
    end
  endgenerate

  wire be_pick = req_class[0];

  assign req_ok = req_be ? be_ok[be_pick] : take_ok[req_class];

  // Pick die credits round robin
  wire [PAL_LOSSLESS-1:0] die_want;
  wire [PAL_LOSSLESS-1:0] die_pick;
  wire                    die_any;
  wire [PAL_LOSSLESS-1:0] die_grant;
  wire                    die_found;
  reg  [ PAL_CLASS_W-1:0] die_class;

  generate
    for (g = 0; g < PAL_LOSSLESS; g = g + 1) begin : g_die
      wire die_ok = within_one[g] ? sum_room : share_ok[g];
      assign die_want[g] = !min_busy[g] && die_ok && (out_cred[g] < cap_s1[g]);
    end
  endgenerate

  // Arbitrate on the wanting classes alone and drop the grant under a
  // request. The pointer moves only when a credit is issued, as it would
  // with the request folded into the arbiter's inputs, and the pick stays
  // free of the beat's class.
  pal_rr_arb #(
      .N(PAL_LOSSLESS)
  ) u_die_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (die_want),
      .advance    (!req_valid),
      .grant      (die_pick),
      .grant_valid(die_any)
  );

  assign die_found = die_any && !req_valid;
  assign die_grant = die_pick & {PAL_LOSSLESS{!req_valid}};

  // Give die credits the next cycle after a request blocked one, so a run
  // of best-effort first beats or beats without credit cannot starve the
  // lossless classes of credit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_turn <= 1'b0;
    else credit_turn <= req_valid && (|die_want) && !credit_turn;
  end

  always @(*) begin
    die_class = {PAL_CLASS_W{1'b0}};
    for (c = 0; c < PAL_LOSSLESS; c = c + 1) begin
      if (die_grant[c]) die_class = c[PAL_CLASS_W-1:0];
    end
  end

  // Apply frees
  wire [OW-1:0] over_freed[0:PAL_CLASSES-1];
  wire [UW-1:0] usage_freed[0:PAL_CLASSES-1];
  wire [OW-1:0] over_min[0:PAL_CLASSES-1];
  wire [PAL_CLASSES-1:0] freed_pos;
  wire [PAL_CLASSES-1:0] free_drop_one;
  wire [KW-1:0] free_drop[0:PAL_CLASSES-1];
  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_freed
      wire [UW-1:0] cut = {{(UW - KW) {1'b0}}, frees[g]};
      assign over_freed[g] = over[g] - {1'b0, cut};
      assign usage_freed[g] = usage[g] - cut;
      assign over_min[g] = {1'b0, usage[g]} - {1'b0, min_s1[g]} - {1'b0, cut};
      assign freed_pos[g] = !over[g][OW-1] && (over_pos[g] >= cut);
      // Drop the committed total by shared frees
      assign free_drop_one[g] = over_pos[g] != {UW{1'b0}};
      assign free_drop[g] = (over_pos[g] < cut) ? over_pos[g][KW-1:0] : frees[g];
    end
  endgenerate

  // Alpha of the class whose staged minimum is applied
  reg [PAL_ALPHA_W-1:0] min_alpha;
  always @(*) begin
    min_alpha = {PAL_ALPHA_W{1'b0}};
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      min_alpha = min_alpha | (alpha_s1[c] & {PAL_ALPHA_W{min_apply[c]}});
    end
  end

  wire [OW-1:0] over_staged = min_gap_s2 - {{(OW - KW) {1'b0}}, min_cut_s2};
  wire [NW-1:0] need_staged = need_of(over_staged, min_alpha);
  wire [KW-1:0] min_drop = (min_gap_pos_s2 < {{(UW - KW) {1'b0}}, min_cut_s2}) ?
      min_gap_pos_s2[KW-1:0] : min_cut_s2;

  // Stage the picked minimum. The class takes no grant in this cycle or
  // the next, so its usage after this cycle's frees is its usage when the
  // change is applied, and the pool change is formed here from flops. A
  // class whose change is being applied is taken at its staged values.
  wire [TW-1:0] min_delta[0:PAL_CLASSES-1];
  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_min_stage
      wire [OW-1:0] over_old = min_apply[g] ? over_staged : over_freed[g];
      wire [UW-1:0] min_old = min_apply[g] ? min_value_s2 : min_prev[g];
      wire [UW-1:0] keep_old = over_old[OW-1] ? min_old : usage_freed[g];
      wire [UW-1:0] keep_new = over_min[g][OW-1] ? min_s1[g] : usage_freed[g];
      assign min_delta[g] = {{(TW - UW) {1'b0}}, keep_old} - {{(TW - UW) {1'b0}}, keep_new};
    end
  endgenerate

  wire min_rp_in = min_pick[rp_free_class];
  wire min_pk_in = pk_free_valid && min_pick[pk_free_class];

  // Classes whose frees drop the committed total next cycle, as one-hots of
  // the two free ports. The class whose minimum is applied then is left out,
  // and so is the packer's free when it shares the class of the others.
  wire [PAL_CLASSES-1:0] rp_hot_in = {{(PAL_CLASSES - 1) {1'b0}}, 1'b1} << rp_free_class;
  wire [PAL_CLASSES-1:0] pk_hot_in = {{(PAL_CLASSES - 1) {1'b0}}, pk_free_valid} << pk_free_class;
  reg [PAL_CLASSES-1:0] rp_drop_hot;
  reg [PAL_CLASSES-1:0] pk_drop_hot;

  reg [UW-1:0] pick_value;
  reg [OW-1:0] pick_gap;
  reg [TW-1:0] pick_delta;
  always @(*) begin
    pick_value = {UW{1'b0}};
    pick_gap   = {OW{1'b0}};
    pick_delta = {TW{1'b0}};
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      pick_value = pick_value | (min_s1[c] & {UW{min_pick[c]}});
      pick_gap   = pick_gap | (over_min[c] & {OW{min_pick[c]}});
      pick_delta = pick_delta | (min_delta[c] & {TW{min_pick[c]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_apply      <= {PAL_CLASSES{1'b0}};
      min_value_s2   <= {UW{1'b0}};
      min_gap_s2     <= {OW{1'b0}};
      min_gap_pos_s2 <= {UW{1'b0}};
      min_delta_s2   <= {TW{1'b0}};
      rp_drop_hot    <= {PAL_CLASSES{1'b0}};
      pk_drop_hot    <= {PAL_CLASSES{1'b0}};
      min_cut_s2     <= {KW{1'b0}};
    end else begin
      min_apply      <= min_pick;
      min_value_s2   <= pick_value;
      min_gap_s2     <= pick_gap;
      min_gap_pos_s2 <= pick_gap[OW-1] ? {UW{1'b0}} : pick_gap[UW-1:0];
      min_delta_s2   <= pick_delta;
      rp_drop_hot    <= rp_hot_in & ~min_pick;
      pk_drop_hot    <= pk_hot_in & ~rp_hot_in & ~min_pick;
      min_cut_s2     <= (min_rp_in ? rp_count_in : {KW{1'b0}}) + {{(KW - 1) {1'b0}}, min_pk_in};
    end
  end

  // Committed change of the two free classes; the class whose minimum is
  // applied is counted in the minimum terms instead
  reg [KW-1:0] drop_a;
  always @(*) begin
    drop_a = {KW{1'b0}};
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      drop_a = drop_a | (free_drop[c] & {KW{rp_drop_hot[c]}});
    end
  end
  wire drop_b = |(free_drop_one & pk_drop_hot);

  // Grant and return events of this cycle, formed for both answers to the
  // request (index 1 when granted), so the answer comes last and only picks
  // between finished selects. A best-effort packet of one cell takes its
  // reservation and returns all but one cell at once, so it counts as a
  // single cell.
  wire [1:0] req_big;
  wire [1:0] req_one;
  wire [1:0] req_ret;
  wire [1:0] req_changes;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_answer
      wire take = req_ready && (k == 1);
      wire back = ret_pass || (ret_first && (k == 1));
      assign req_big[k] = take && req_be && !back;
      assign req_one[k] = take && (!req_be || back);
      assign req_ret[k] = back && !take;
      assign req_changes[k] = req_big[k] || req_one[k] || req_ret[k];
    end
  endgenerate
  wire req_rise = freed_pos[req_class];
  wire die_rise = |(die_pick & freed_pos[PAL_LOSSLESS-1:0]);
  wire die_less = die_found && die_rise;

  // Free pool and usage sum after the frees and the staged minimum
  wire [TW-1:0] pool_base = free_pool + min_delta_s2 + {{(TW - KW) {1'b0}}, drop_a} +
      {{(TW - 1) {1'b0}}, drop_b} + {{(TW - KW) {1'b0}}, min_drop};
  wire [TW-1:0] pool_less = pool_base - {{(TW - 1) {1'b0}}, 1'b1};
  wire [UW-1:0] sum_base = sum_used - {{(UW - KW) {1'b0}}, sum_frees};
  wire [UW-1:0] sum_more = sum_base + {{(UW - 1) {1'b0}}, 1'b1};
  wire [UW-1:0] sum_big = sum_base + be_max;

  // Reservations and returns concern the best-effort classes alone. Every
  // total they can lead to is formed, with the clamps at the minimum taken
  // as selects, so no carry chain follows a sign or the class decode.
  wire [TW-1:0] pool_big[0:BE_CLASSES-1];
  wire [TW-1:0] pool_ret[0:BE_CLASSES-1];
  wire [TW-1:0] pool_ret_less[0:BE_CLASSES-1];
  wire [UW-1:0] sum_ret[0:BE_CLASSES-1];
  wire [UW-1:0] sum_ret_more[0:BE_CLASSES-1];
  generate
    for (g = 0; g < BE_CLASSES; g = g + 1) begin : g_be_change
      localparam integer CLS = PAL_LOSSLESS + g;
      wire [UW-1:0] cut = {{(UW - KW) {1'b0}}, frees[CLS]};
      wire [UW-1:0] amount = ret_amount[g*UW+:UW];
      wire [OW:0] over_be_freed = {over[CLS][OW-1], over[CLS]} + {2'b00, be_max} - {2'b00, cut};
      wire [UW-1:0] top = over_freed[CLS][UW-1:0];
      // Count the reservation above the minimum
      wire [TW-1:0] big_all = pool_base - {{(TW - UW) {1'b0}}, be_max};
      wire [TW-1:0] big_part = pool_base - {{(TW - UW) {1'b0}}, over_be_freed[UW-1:0]};
      // Limit a return to the part above the minimum
      wire ret_short = amount < top;
      wire [TW-1:0] ret_amount_pool = pool_base + {{(TW - UW) {1'b0}}, amount};
      wire [TW-1:0] ret_top_pool = pool_base + {{(TW - UW) {1'b0}}, top};
      wire [TW-1:0] ret_amount_less = ret_amount_pool - {{(TW - 1) {1'b0}}, 1'b1};
      wire [TW-1:0] ret_top_less = ret_top_pool - {{(TW - 1) {1'b0}}, 1'b1};
      assign pool_big[g] = freed_pos[CLS] ? big_all : over_be_freed[OW] ? pool_base : big_part;
      assign pool_ret[g] = !freed_pos[CLS] ? pool_base : ret_short ? ret_amount_pool : ret_top_pool;
      assign pool_ret_less[g] = !freed_pos[CLS] ? pool_less :
          ret_short ? ret_amount_less : ret_top_less;
      assign sum_ret[g] = sum_base - amount;
      assign sum_ret_more[g] = sum_more - amount;
    end
  endgenerate

  // Pick the totals. A die credit is issued only in a cycle without a
  // request, so it meets a return or nothing. The events are exclusive and
  // pick with an AND-OR, which keeps the adders ahead of the late select.
  localparam SEL_BIG = 9;
  localparam SEL_RET_LESS = 8;
  localparam SEL_RET_KEEP = 7;
  localparam SEL_STEP_LESS = 6;
  localparam SEL_STEP_BASE = 5;
  localparam SEL_SUM_BIG = 4;
  localparam SEL_SUM_RET_MORE = 3;
  localparam SEL_SUM_RET_KEEP = 2;
  localparam SEL_SUM_STEP = 1;
  localparam SEL_SUM_KEEP = 0;
  localparam SELS = 10;
  wire [SELS-1:0] total_sel[0:1];
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_total_sel
      wire idle = !req_big[k] && !req_ret[k];
      wire step_less = req_one[k] ? req_rise : (idle && die_less);
      wire sum_step = req_one[k] || (idle && die_found);
      assign total_sel[k] = {
        req_big[k],
        req_ret[k] && die_less,
        req_ret[k] && !die_less,
        step_less,
        idle && !step_less,
        req_big[k],
        req_ret[k] && die_found,
        req_ret[k] && !die_found,
        sum_step,
        idle && !sum_step
      };
    end
  endgenerate

  // Pick by a grant that is known in every cycle. With no request both
  // answers give the same selects, and the request's class and answer may
  // still be unknown after reset in a gate-level run.
  wire granted = req_valid && req_ok;
  wire [SELS-1:0] sel = granted ? total_sel[1] : total_sel[0];
  wire big_sel = sel[SEL_BIG];
  wire ret_less = sel[SEL_RET_LESS];
  wire ret_keep = sel[SEL_RET_KEEP];
  wire step_less = sel[SEL_STEP_LESS];
  wire step_base = sel[SEL_STEP_BASE];
  wire sum_big_sel = sel[SEL_SUM_BIG];
  wire ret_sum_more = sel[SEL_SUM_RET_MORE];
  wire ret_sum_keep = sel[SEL_SUM_RET_KEEP];
  wire sum_step = sel[SEL_SUM_STEP];
  wire sum_keep = sel[SEL_SUM_KEEP];

  wire [TW-1:0] pool_next = (pool_big[be_pick] & {TW{big_sel}}) |
      (pool_ret_less[be_pick] & {TW{ret_less}}) | (pool_ret[be_pick] & {TW{ret_keep}}) |
      (pool_less & {TW{step_less}}) | (pool_base & {TW{step_base}});
  wire [UW-1:0] sum_next = (sum_big & {UW{sum_big_sel}}) |
      (sum_ret_more[be_pick] & {UW{ret_sum_more}}) | (sum_ret[be_pick] & {UW{ret_sum_keep}}) |
      (sum_more & {UW{sum_step}}) | (sum_base & {UW{sum_keep}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_used  <= {UW{1'b0}};
      free_pool <= FREE_RST;
    end else begin
      sum_used  <= sum_next;
      free_pool <= pool_next;
    end
  end

  // Update each class. Every outcome and its share threshold are formed
  // ahead of the select, so no adder or shift follows the beat's class
  // decode.
  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_class
      wire [PAL_CLASS_W-1:0] cls = g[PAL_CLASS_W-1:0];
      wire min_here = min_apply[g];
      wire class_here = req_class == cls;
      wire [PAL_ALPHA_W-1:0] alpha = alpha_s1[g];
      wire [OW-1:0] over_one = over_freed[g] + {{UW{1'b0}}, 1'b1};
      wire [UW-1:0] usage_one = usage_freed[g] + {{(UW - 1) {1'b0}}, 1'b1};
      wire [NW-1:0] need_freed = need_of(over_freed[g], alpha);
      wire [NW-1:0] need_one = need_of(over_one, alpha);
      wire [OW-1:0] over_next;
      wire [UW-1:0] usage_next;
      wire [NW-1:0] need_next;
      wire [UW-1:0] pos_next = over_next[OW-1] ? {UW{1'b0}} : over_next[UW-1:0];

      if (g < PAL_LOSSLESS) begin : g_lossless
        wire die_here = die_found && die_pick[g];
        wire one_if_ok = !min_here && (die_here || (class_here && req_one[1]));
        wire one_if_no = !min_here && (die_here || (class_here && req_one[0]));
        wire one_here = granted ? one_if_ok : one_if_no;
        wire keep_here = granted ? (!min_here && !one_if_ok) : (!min_here && !one_if_no);

        assign over_next = (over_staged & {OW{min_here}}) | (over_one & {OW{one_here}}) |
            (over_freed[g] & {OW{keep_here}});
        assign usage_next = (usage_freed[g] & {UW{!one_here}}) | (usage_one & {UW{one_here}});
        assign need_next = (need_staged & {NW{min_here}}) | (need_one & {NW{one_here}}) |
            (need_freed & {NW{keep_here}});
      end else begin : g_be
        wire [UW-1:0] amount = ret_amount[(g-PAL_LOSSLESS)*UW+:UW];
        wire [OW-1:0] over_big = over_freed[g] + {1'b0, be_max};
        wire [OW-1:0] over_ret = over_freed[g] - {1'b0, amount};
        wire [UW-1:0] usage_big = usage_freed[g] + be_max;
        wire [UW-1:0] usage_ret = usage_freed[g] - amount;
        wire [NW-1:0] need_big = need_of(over_big, alpha);
        wire [NW-1:0] need_ret = need_of(over_ret, alpha);

        wire take_here = !min_here && class_here;
        wire big_here = take_here && (granted ? req_big[1] : req_big[0]);
        wire ret_here = take_here && (granted ? req_ret[1] : req_ret[0]);
        wire one_here = take_here && (granted ? req_one[1] : req_one[0]);
        wire keep_here = !min_here && !(class_here && (granted ? req_changes[1] : req_changes[0]));

        assign over_next = (over_staged & {OW{min_here}}) | (over_big & {OW{big_here}}) |
            (over_ret & {OW{ret_here}}) | (over_one & {OW{one_here}}) |
            (over_freed[g] & {OW{keep_here}});
        assign usage_next = (usage_big & {UW{big_here}}) | (usage_ret & {UW{ret_here}}) |
            (usage_one & {UW{one_here}}) | (usage_freed[g] & {UW{min_here || keep_here}});
        assign need_next = (need_staged & {NW{min_here}}) | (need_big & {NW{big_here}}) |
            (need_ret & {NW{ret_here}}) | (need_one & {NW{one_here}}) |
            (need_freed & {NW{keep_here}});
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          usage[g]    <= {UW{1'b0}};
          over[g]     <= OVER_RST;
          over_pos[g] <= {UW{1'b0}};
          need[g]     <= {NW{1'b0}};
          min_prev[g] <= PAL_RST_MIN;
          min_diff[g] <= 1'b0;
        end else begin
          usage[g]    <= usage_next;
          over[g]     <= over_next;
          over_pos[g] <= pos_next;
          need[g]     <= need_next;
          if (min_here) min_prev[g] <= min_value_s2;
          min_diff[g] <= cfg_min[g*UW+:UW] !=
              (min_pick[g] ? min_s1[g] : min_here ? min_value_s2 : min_prev[g]);
        end
      end
    end

    // Count each die credit from its grant until its beat is written. The
    // count runs ahead of the die's own, which starts at the sampling edge,
    // so the cap bounds the credits the die holds.
    for (g = 0; g < PAL_LOSSLESS; g = g + 1) begin : g_cred
      wire [PAL_CLASS_W-1:0] cls = g[PAL_CLASS_W-1:0];
      wire issue = die_found && die_grant[g];
      wire spend = use_valid && (use_class == cls);
      wire [UW-1:0] cred_more = out_cred[g] + {{(UW - 1) {1'b0}}, 1'b1};
      wire [UW-1:0] cred_less = out_cred[g] - {{(UW - 1) {1'b0}}, 1'b1};
      wire [UW-1:0] cred_next = (cred_more & {UW{issue && !spend}}) |
          (cred_less & {UW{spend && !issue}}) | (out_cred[g] & {UW{issue == spend}});
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) out_cred[g] <= {UW{1'b0}};
        else out_cred[g] <= cred_next;
      end
    end
  endgenerate

  // Register the die credit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      die_credit_valid <= 1'b0;
      die_credit_class <= {PAL_CLASS_W{1'b0}};
    end else begin
      die_credit_valid <= die_found;
      die_credit_class <= die_class;
    end
  end

endmodule
