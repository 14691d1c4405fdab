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
    req_take,
    use_valid,
    use_class,
    cred_avail,
    ret_valid,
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
  input wire req_take;
  input wire use_valid;
  input wire [PAL_CLASS_W-1:0] use_class;
  output wire [PAL_LOSSLESS-1:0] cred_avail;
  input wire ret_valid;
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
  integer c;

  // Frees, minimums and credit caps are registered at the ports and applied
  // one cycle later, so the totals and every grant test start from flops. A
  // free or a write counts from the cycle it is applied, in every total at once.
  reg [KW-1:0] rp_count;
  reg [PAL_CLASS_W-1:0] rp_class;
  reg pk_valid;
  reg [PAL_CLASS_W-1:0] pk_class;
  reg [UW-1:0] min_s1[0:PAL_CLASSES-1];
  reg [UW-1:0] cap_s1[0:PAL_LOSSLESS-1];

  reg [KW-1:0] rp_count_in;

  always @(*) begin
    rp_count_in = {KW{1'b0}};
    for (c = 0; c < RP_FREES; c = c + 1) begin
      rp_count_in = rp_count_in + {{(KW - 1) {1'b0}}, rp_free_valid[c]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_count <= {KW{1'b0}};
      rp_class <= {PAL_CLASS_W{1'b0}};
      pk_valid <= 1'b0;
      pk_class <= {PAL_CLASS_W{1'b0}};
    end else begin
      rp_count <= rp_count_in;
      rp_class <= rp_free_class;
      pk_valid <= pk_free_valid;
      pk_class <= pk_free_class;
    end
  end

  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_min_in
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) min_s1[g] <= PAL_RST_MIN;
        else min_s1[g] <= cfg_min[g*UW+:UW];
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

  // Count the frees of each class
  wire pk_same = pk_class == rp_class;
  wire [KW-1:0] pk_one = {{(KW - 1) {1'b0}}, pk_valid};
  wire [UW-1:0] sum_frees = {{(UW - KW) {1'b0}}, rp_count} + {{(UW - KW) {1'b0}}, pk_one};

  wire [KW-1:0] frees[0:PAL_CLASSES-1];
  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_frees
      wire [PAL_CLASS_W-1:0] cls = g[PAL_CLASS_W-1:0];
      assign frees[g] = ((rp_class == cls) ? rp_count : {KW{1'b0}}) +
          ((pk_valid && (pk_class == cls)) ? pk_one : {KW{1'b0}});
    end
  endgenerate

  // Classes whose minimum waits to be applied, kept in a register so the
  // pick below starts from flops
  reg  [PAL_CLASSES-1:0] min_diff;

  // Pick the lowest differing class as a one-hot
  wire [PAL_CLASSES-1:0] min_pick = min_diff & (~min_diff + {{(PAL_CLASSES - 1) {1'b0}}, 1'b1});

  // A class whose minimum is changing takes no grant and no return this cycle
  assign req_hold = min_diff[req_class];

  // Test the pool for every class
  wire pool_pos = !free_pool[TW-1] && (free_pool != {TW{1'b0}});
  wire sum_room = sum_used < POOL;
  wire sum_be_room = sum_used <= be_room;

  // Share test as a threshold on the free pool, so no multiply is needed.
  // The threshold is kept in a register beside the usage, which applies an
  // alpha write one cycle after it reaches the port.
  wire [PAL_CLASSES-1:0] within_one;
  wire [PAL_CLASSES-1:0] share_ok;
  wire [PAL_CLASSES-1:0] take_ok;
  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_test
      assign share_ok[g]   = $signed(free_pool) > $signed({{(TW - NW) {1'b0}}, need[g]});
      assign within_one[g] = over[g][OW-1];
      assign take_ok[g]    = within_one[g] ? sum_room : pool_pos;
    end
  endgenerate

  // Test a best-effort reservation for both classes, so the beat's class
  // only selects a finished answer
  wire [BE_CLASSES-1:0] be_ok;
  generate
    for (g = 0; g < BE_CLASSES; g = g + 1) begin : g_be_test
      localparam integer CLS = PAL_LOSSLESS + g;
      wire [OW-1:0] class_over = over[CLS];
      wire [  OW:0] over_be = {class_over[OW-1], class_over} + {2'b00, be_max};
      wire          be_within = over_be[OW] || (over_be == {(OW + 1) {1'b0}});
      wire [  UW:0] be_cost = !class_over[OW-1] ? {1'b0, be_max} : over_be[UW:0];
      wire          be_fit = $signed(free_pool) >= $signed({{(TW - UW - 1) {1'b0}}, be_cost});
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
      assign die_want[g]   = !min_diff[g] && die_ok && (out_cred[g] < cap_s1[g]);
      assign cred_avail[g] = out_cred[g] != {UW{1'b0}};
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

  // Apply frees and minimum changes
  wire [OW-1:0] over_freed[0:PAL_CLASSES-1];
  wire [UW-1:0] usage_freed[0:PAL_CLASSES-1];
  wire [OW-1:0] over_min[0:PAL_CLASSES-1];
  wire [OW-1:0] min_gap[0:PAL_CLASSES-1];
  wire [PAL_CLASSES-1:0] freed_pos;
  wire [PAL_CLASSES-1:0] free_drop_one;
  wire [KW-1:0] free_drop[0:PAL_CLASSES-1];
  wire [KW-1:0] min_drop[0:PAL_CLASSES-1];
  wire [UW-1:0] min_gap_pos[0:PAL_CLASSES-1];
  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_freed
      wire [UW-1:0] cut = {{(UW - KW) {1'b0}}, frees[g]};
      assign over_freed[g] = over[g] - {1'b0, cut};
      assign usage_freed[g] = usage[g] - cut;
      assign min_gap[g] = {1'b0, usage[g]} - {1'b0, min_s1[g]};
      assign over_min[g] = min_gap[g] - {1'b0, cut};
      assign min_gap_pos[g] = min_gap[g][OW-1] ? {UW{1'b0}} : min_gap[g][UW-1:0];
      assign freed_pos[g] = !over[g][OW-1] && (over_pos[g] >= cut);
      // Drop the committed total by shared frees
      assign free_drop_one[g] = over_pos[g] != {UW{1'b0}};
      assign free_drop[g] = (over_pos[g] < cut) ? over_pos[g][KW-1:0] : frees[g];
      assign min_drop[g] = (min_gap_pos[g] < cut) ? min_gap_pos[g][KW-1:0] : frees[g];
    end
  endgenerate

  // Committed change of the two free classes; a class whose minimum changes
  // is counted whole in the minimum term instead
  wire a_in_min = min_pick[rp_class];
  wire b_in_min = min_pick[pk_class];
  wire [KW-1:0] drop_a = a_in_min ? {KW{1'b0}} : free_drop[rp_class];
  wire drop_b = pk_valid && !pk_same && !b_in_min && free_drop_one[pk_class];

  // Committed change of the class whose minimum changes, taken at the new
  // minimum before its frees so the frees only cost a small correction
  reg [UW-1:0] min_old;
  reg [UW-1:0] min_old_pos;
  reg [UW-1:0] min_new;
  reg [UW-1:0] min_new_pos;
  reg [KW-1:0] min_new_drop;
  always @(*) begin
    min_old = {UW{1'b0}};
    min_old_pos = {UW{1'b0}};
    min_new = {UW{1'b0}};
    min_new_pos = {UW{1'b0}};
    min_new_drop = {KW{1'b0}};
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      min_old = min_old | (min_prev[c] & {UW{min_pick[c]}});
      min_old_pos = min_old_pos | (over_pos[c] & {UW{min_pick[c]}});
      min_new = min_new | (min_s1[c] & {UW{min_pick[c]}});
      min_new_pos = min_new_pos | (min_gap_pos[c] & {UW{min_pick[c]}});
      min_new_drop = min_new_drop | (min_drop[c] & {KW{min_pick[c]}});
    end
  end

  // Grant and return events of this cycle. A best-effort packet of one
  // cell takes its reservation and returns all but one cell at once, so it
  // counts as a single cell.
  wire req_big = req_take && req_be && !ret_valid;
  wire req_one = req_take && (!req_be || ret_valid);
  wire req_ret = ret_valid && !req_take;
  wire req_changes = req_big || req_one || req_ret;
  wire req_rise = freed_pos[req_class];
  wire die_rise = |(die_pick & freed_pos[PAL_LOSSLESS-1:0]);
  wire die_less = die_found && die_rise;

  // Free pool and usage sum after the frees and minimum changes
  wire [TW-1:0] pool_base = free_pool + {{(TW - KW) {1'b0}}, drop_a} +
      {{(TW - 1) {1'b0}}, drop_b} + {{(TW - UW) {1'b0}}, min_old} +
      {{(TW - UW) {1'b0}}, min_old_pos} + {{(TW - KW) {1'b0}}, min_new_drop} -
      {{(TW - UW) {1'b0}}, min_new} - {{(TW - UW) {1'b0}}, min_new_pos};
  wire [TW-1:0] pool_less = pool_base - {{(TW - 1) {1'b0}}, 1'b1};
  wire [UW-1:0] sum_base = sum_used - sum_frees;
  wire [UW-1:0] sum_more = sum_base + {{(UW - 1) {1'b0}}, 1'b1};
  wire [UW-1:0] sum_big = sum_base + be_max;

  // Reservations and returns concern the best-effort classes alone. Both
  // classes form every total they can lead to, and the beat's class and
  // events pick one at the end, so no carry chain follows the class decode.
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
      wire [UW-1:0] top = freed_pos[CLS] ? over_freed[CLS][UW-1:0] : {UW{1'b0}};
      // Count the reservation above the minimum
      wire [UW-1:0] rise = freed_pos[CLS] ? be_max :
          over_be_freed[OW] ? {UW{1'b0}} : over_be_freed[UW-1:0];
      // Limit a return to the part above the minimum
      wire [UW-1:0] fall = (amount < top) ? amount : top;
      assign pool_big[g] = pool_base - {{(TW - UW) {1'b0}}, rise};
      assign pool_ret[g] = pool_base + {{(TW - UW) {1'b0}}, fall};
      assign pool_ret_less[g] = pool_base + {{(TW - UW) {1'b0}}, fall} - {{(TW - 1) {1'b0}}, 1'b1};
      assign sum_ret[g] = sum_base - amount;
      assign sum_ret_more[g] = sum_more - amount;
    end
  endgenerate

  // Pick the totals. A die credit is issued only in a cycle without a
  // request, so it meets a return or nothing.
  reg [TW-1:0] pool_next;
  reg [UW-1:0] sum_next;
  always @(*) begin
    if (req_big) begin
      pool_next = pool_big[be_pick];
      sum_next  = sum_big;
    end else if (req_ret) begin
      pool_next = die_less ? pool_ret_less[be_pick] : pool_ret[be_pick];
      sum_next  = die_found ? sum_ret_more[be_pick] : sum_ret[be_pick];
    end else if (req_one) begin
      pool_next = req_rise ? pool_less : pool_base;
      sum_next  = sum_more;
    end else begin
      pool_next = die_less ? pool_less : pool_base;
      sum_next  = die_found ? sum_more : sum_base;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_used  <= {UW{1'b0}};
      free_pool <= FREE_RST;
    end else begin
      sum_used  <= sum_next;
      free_pool <= pool_next;
    end
  end

  // Update each class. The share threshold of every outcome is formed ahead
  // of the select, so the shift does not follow the beat's class decode.
  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_class
      wire [PAL_CLASS_W-1:0] cls = g[PAL_CLASS_W-1:0];
      wire min_here = min_pick[g];
      wire req_here = req_changes && (req_class == cls);
      wire [PAL_ALPHA_W-1:0] alpha = cfg_alpha[g*PAL_ALPHA_W+:PAL_ALPHA_W];
      wire [OW-1:0] over_one = over_freed[g] + {{UW{1'b0}}, 1'b1};
      wire [NW-1:0] need_min = need_of(over_min[g], alpha);
      wire [NW-1:0] need_freed = need_of(over_freed[g], alpha);
      wire [NW-1:0] need_one = need_of(over_one, alpha);
      reg [OW-1:0] over_next;
      reg [UW-1:0] usage_next;
      reg [NW-1:0] need_next;
      wire [UW-1:0] pos_next = over_next[OW-1] ? {UW{1'b0}} : over_next[UW-1:0];

      if (g < PAL_LOSSLESS) begin : g_lossless
        wire one_here = (die_found && die_pick[g]) || (req_here && req_one);

        always @(*) begin
          if (min_here) begin
            over_next  = over_min[g];
            usage_next = usage_freed[g];
            need_next  = need_min;
          end else if (one_here) begin
            over_next  = over_one;
            usage_next = usage_freed[g] + {{(UW - 1) {1'b0}}, 1'b1};
            need_next  = need_one;
          end else begin
            over_next  = over_freed[g];
            usage_next = usage_freed[g];
            need_next  = need_freed;
          end
        end
      end else begin : g_be
        wire [UW-1:0] amount = ret_amount[(g-PAL_LOSSLESS)*UW+:UW];
        wire [OW-1:0] over_big = over_freed[g] + {1'b0, be_max};
        wire [OW-1:0] over_ret = over_freed[g] - {1'b0, amount};
        wire [NW-1:0] need_big = need_of(over_big, alpha);
        wire [NW-1:0] need_ret = need_of(over_ret, alpha);

        always @(*) begin
          if (min_here) begin
            over_next  = over_min[g];
            usage_next = usage_freed[g];
            need_next  = need_min;
          end else if (req_here && req_big) begin
            over_next  = over_big;
            usage_next = usage_freed[g] + be_max;
            need_next  = need_big;
          end else if (req_here && req_ret) begin
            over_next  = over_ret;
            usage_next = usage_freed[g] - amount;
            need_next  = need_ret;
          end else if (req_here && req_one) begin
            over_next  = over_one;
            usage_next = usage_freed[g] + {{(UW - 1) {1'b0}}, 1'b1};
            need_next  = need_one;
          end else begin
            over_next  = over_freed[g];
            usage_next = usage_freed[g];
            need_next  = need_freed;
          end
        end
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
          if (min_here) min_prev[g] <= min_s1[g];
          min_diff[g] <= cfg_min[g*UW+:UW] != (min_here ? min_s1[g] : min_prev[g]);
        end
      end
    end

    // Count outstanding die credits
    for (g = 0; g < PAL_LOSSLESS; g = g + 1) begin : g_cred
      wire [PAL_CLASS_W-1:0] cls = g[PAL_CLASS_W-1:0];
      wire issue = die_found && die_grant[g];
      wire spend = use_valid && (use_class == cls);
      wire [UW-1:0] cred_more = out_cred[g] + {{(UW - 1) {1'b0}}, 1'b1};
      wire [UW-1:0] cred_less = out_cred[g] - {{(UW - 1) {1'b0}}, 1'b1};
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) out_cred[g] <= {UW{1'b0}};
        else if (issue && !spend) out_cred[g] <= cred_more;
        else if (spend && !issue) out_cred[g] <= cred_less;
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
