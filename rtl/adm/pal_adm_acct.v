// Admission accounting and die credits

module pal_adm_acct (
    clk,
    rst_n,
    cfg_min,
    cfg_alpha,
    cfg_cap,
    cfg_be_max,
    req_valid,
    req_class,
    req_be,
    req_ok,
    req_take,
    use_valid,
    use_class,
    cred_avail,
    ret_valid,
    ret_class,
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

  input wire clk;
  input wire rst_n;
  input wire [PAL_CLASSES*PAL_COUNT_W-1:0] cfg_min;
  input wire [PAL_CLASSES*PAL_ALPHA_W-1:0] cfg_alpha;
  // Best-effort classes take no die credits, so their caps are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PAL_CLASSES*PAL_COUNT_W-1:0] cfg_cap;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PAL_COUNT_W-1:0] cfg_be_max;
  input wire req_valid;
  input wire [PAL_CLASS_W-1:0] req_class;
  input wire req_be;
  output wire req_ok;
  input wire req_take;
  input wire use_valid;
  input wire [PAL_CLASS_W-1:0] use_class;
  output wire [PAL_LOSSLESS-1:0] cred_avail;
  input wire ret_valid;
  input wire [PAL_CLASS_W-1:0] ret_class;
  input wire [PAL_COUNT_W-1:0] ret_amount;
  input wire [3:0] rp_free_valid;
  input wire [PAL_CLASS_W-1:0] rp_free_class;
  input wire pk_free_valid;
  input wire [PAL_CLASS_W-1:0] pk_free_class;
  output reg die_credit_valid;
  output reg [PAL_CLASS_W-1:0] die_credit_class;

  localparam UW = PAL_COUNT_W;
  localparam OW = PAL_COUNT_W + 1;
  localparam TW = 16;
  localparam CW = 20;
  localparam [UW-1:0] POOL = 12'd2048;
  localparam [OW-1:0] OVER_RST = 13'h1FC0;
  localparam [TW-1:0] COMMIT_RST = 16'd512;
  localparam [TW-1:0] FREE_RST = 16'd1536;

  // Accounting state
  reg [UW-1:0] usage[0:PAL_CLASSES-1];
  reg [OW-1:0] over[0:PAL_CLASSES-1];
  reg [UW-1:0] over_pos[0:PAL_CLASSES-1];
  reg [UW-1:0] min_used[0:PAL_CLASSES-1];
  reg [UW-1:0] pend[0:PAL_CLASSES-1];
  reg [UW-1:0] out_cred[0:PAL_LOSSLESS-1];
  reg [UW-1:0] sum_used;
  reg [TW-1:0] committed;
  reg [TW-1:0] free_pool;

  wire [UW-1:0] be_max = cfg_be_max;

  // Pool tests shared by all classes
  wire pool_pos = !free_pool[TW-1] && (free_pool != {TW{1'b0}});
  wire sum_room = sum_used < POOL;
  wire [UW:0] sum_be = {1'b0, sum_used} + {1'b0, be_max};
  wire sum_be_room = sum_be <= {1'b0, POOL};

  // Per-class share and minimum tests
  wire [PAL_CLASSES-1:0] within_min;
  wire [PAL_CLASSES-1:0] share_ok;
  wire [PAL_LOSSLESS-1:0] die_ok;
  wire [PAL_CLASSES-1:0] take_ok;

  genvar g;
  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_test
      wire [PAL_ALPHA_W-1:0] alpha = cfg_alpha[g*PAL_ALPHA_W+:PAL_ALPHA_W];
      wire [CW-1:0] scaled_pool = {{(CW - UW) {1'b0}}, free_pool[UW-1:0]} << alpha;
      wire [CW-1:0] scaled_over = {{(CW - UW - 3) {1'b0}}, over_pos[g], 3'b000};
      assign within_min[g] = over[g][OW-1];
      assign share_ok[g]   = pool_pos && (scaled_over < scaled_pool);
      assign take_ok[g]    = within_min[g] ? sum_room : pool_pos;
    end
  endgenerate

  // Minimum changes are applied one class per cycle, in a cycle of their own
  wire [PAL_CLASSES-1:0] min_diff;
  wire                   min_cycle;
  wire [PAL_CLASS_W-1:0] min_class;
  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_min
      assign min_diff[g] = min_used[g] != cfg_min[g*UW+:UW];
    end
  endgenerate

  pal_ffs #(
      .N(PAL_CLASSES),
      .W(PAL_CLASS_W)
  ) u_min_ffs (
      .in   (min_diff),
      .found(min_cycle),
      .index(min_class)
  );

  // Best-effort reservation test for the beat at the admit stage
  wire [OW-1:0] req_over = over[req_class];
  wire [UW-1:0] req_pos = over_pos[req_class];
  wire [  OW:0] over_be = {req_over[OW-1], req_over} + {2'b00, be_max};
  wire          be_within = over_be[OW] || (over_be == {(OW + 1) {1'b0}});
  wire [  UW:0] be_cost = be_within ? {(UW + 1) {1'b0}} : (over_be[UW:0] - {1'b0, req_pos});
  wire          be_fit = !free_pool[TW-1] && ({{(TW - UW - 1) {1'b0}}, be_cost} <= free_pool);
  wire          be_ok = be_within ? sum_be_room : (be_fit && share_ok[req_class]);

  assign req_ok = !min_cycle && (req_be ? be_ok : take_ok[req_class]);

  // Die credits, round robin over the lossless classes that qualify
  wire    [PAL_LOSSLESS-1:0] die_req;
  wire    [PAL_LOSSLESS-1:0] die_grant;
  wire                       die_found;
  reg     [ PAL_CLASS_W-1:0] die_class;
  integer                    c;

  generate
    for (g = 0; g < PAL_LOSSLESS; g = g + 1) begin : g_die
      assign die_ok[g] = within_min[g] ? sum_room : share_ok[g];
      assign die_req[g] = !min_cycle && !req_valid && die_ok[g] &&
          (out_cred[g] < cfg_cap[g*UW+:UW]);
      assign cred_avail[g] = out_cred[g] != {UW{1'b0}};
    end
  endgenerate

  pal_rr_arb #(
      .N(PAL_LOSSLESS)
  ) u_die_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (die_req),
      .advance    (1'b1),
      .grant      (die_grant),
      .grant_valid(die_found)
  );

  always @(*) begin
    die_class = {PAL_CLASS_W{1'b0}};
    for (c = 0; c < PAL_LOSSLESS; c = c + 1) begin
      if (die_grant[c]) die_class = c[PAL_CLASS_W-1:0];
    end
  end

  // The one grant of this cycle
  wire                   grant_valid = req_take || die_found;
  wire [PAL_CLASS_W-1:0] grant_class = req_take ? req_class : die_class;
  wire                   grant_be = req_take && req_be;
  wire [         UW-1:0] grant_cells = grant_be ? be_max : {{(UW - 1) {1'b0}}, 1'b1};
  wire [           UW:0] grant_cost = grant_be ? be_cost : {{UW{1'b0}}, !within_min[grant_class]};

  // Pending frees and returns, applied one class per cycle
  wire [PAL_CLASSES-1:0] apply_req;
  wire [PAL_CLASSES-1:0] apply_grant;
  wire                   apply_found;
  wire                   apply_valid = apply_found && !min_cycle;
  reg  [PAL_CLASS_W-1:0] apply_class;

  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_apply
      assign apply_req[g] = pend[g] != {UW{1'b0}};
    end
  endgenerate

  pal_rr_arb #(
      .N(PAL_CLASSES)
  ) u_apply_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (apply_req),
      .advance    (!min_cycle),
      .grant      (apply_grant),
      .grant_valid(apply_found)
  );

  always @(*) begin
    apply_class = {PAL_CLASS_W{1'b0}};
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      if (apply_grant[c]) apply_class = c[PAL_CLASS_W-1:0];
    end
  end

  // Committed change of the applied class, alone or with a grant of its own
  wire [UW-1:0] apply_cells = pend[apply_class];
  wire [UW-1:0] apply_pos = over_pos[apply_class];
  wire [OW:0] apply_over = {over[apply_class][OW-1], over[apply_class]} - {1'b0, apply_cells};
  wire [OW:0] apply_over_one = apply_over + {{OW{1'b0}}, 1'b1};
  wire [OW:0] apply_over_be = apply_over + {1'b0, be_max};
  wire [UW:0] apply_kept = apply_over[OW] ? {(UW + 1) {1'b0}} : apply_over[UW:0];
  wire [UW:0] apply_kept_one = apply_over_one[OW] ? {(UW + 1) {1'b0}} : apply_over_one[UW:0];
  wire [UW:0] apply_kept_be = apply_over_be[OW] ? {(UW + 1) {1'b0}} : apply_over_be[UW:0];
  wire same_class = grant_valid && apply_valid && (grant_class == apply_class);

  // Usage of the class whose minimum changes
  wire [OW-1:0] min_over_next = {1'b0, usage[min_class]} - {1'b0, cfg_min[min_class*UW+:UW]};
  wire [UW-1:0] min_pos_next = min_over_next[OW-1] ? {UW{1'b0}} : min_over_next[UW-1:0];

  reg [TW-1:0] commit_delta;
  always @(*) begin
    if (min_cycle) begin
      commit_delta = {{(TW - UW) {1'b0}}, cfg_min[min_class*UW+:UW]} -
          {{(TW - UW) {1'b0}}, min_used[min_class]} + {{(TW - UW) {1'b0}}, min_pos_next} -
          {{(TW - UW) {1'b0}}, over_pos[min_class]};
    end else if (same_class) begin
      commit_delta = {{(TW - UW - 1) {1'b0}}, grant_be ? apply_kept_be : apply_kept_one} -
          {{(TW - UW) {1'b0}}, apply_pos};
    end else begin
      commit_delta = (grant_valid ? {{(TW - UW - 1) {1'b0}}, grant_cost} : {TW{1'b0}}) +
          (apply_valid ? ({{(TW - UW - 1) {1'b0}}, apply_kept} -
           {{(TW - UW) {1'b0}}, apply_pos}) : {TW{1'b0}});
    end
  end

  // Frees and returns arriving this cycle
  reg [2:0] rp_freed;
  always @(*) begin
    rp_freed = 3'd0;
    for (c = 0; c < 4; c = c + 1) begin
      rp_freed = rp_freed + {2'b00, rp_free_valid[c]};
    end
  end

  // Totals
  wire [UW-1:0] sum_add = grant_valid ? grant_cells : {UW{1'b0}};
  wire [UW-1:0] sum_sub = apply_valid ? apply_cells : {UW{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_used  <= {UW{1'b0}};
      committed <= COMMIT_RST;
      free_pool <= FREE_RST;
    end else begin
      sum_used  <= sum_used + sum_add - sum_sub;
      committed <= committed + commit_delta;
      free_pool <= free_pool - commit_delta;
    end
  end

  // Per-class state
  generate
    for (g = 0; g < PAL_CLASSES; g = g + 1) begin : g_class
      wire [PAL_CLASS_W-1:0] cls = g[PAL_CLASS_W-1:0];
      wire grant_here = grant_valid && (grant_class == cls);
      wire apply_here = apply_valid && (apply_class == cls);
      wire min_here = min_cycle && (min_class == cls);
      wire [UW-1:0] add = grant_here ? grant_cells : {UW{1'b0}};
      wire [UW-1:0] sub = apply_here ? pend[g] : {UW{1'b0}};
      wire [OW-1:0] over_next = min_here ? min_over_next : (over[g] + {1'b0, add} - {1'b0, sub});
      wire [UW-1:0] arrive = ((rp_free_class == cls) ? {{(UW - 3) {1'b0}}, rp_freed} : {UW{1'b0}}) +
          ((pk_free_valid && (pk_free_class == cls)) ? {{(UW - 1) {1'b0}}, 1'b1} : {UW{1'b0}}) +
          ((ret_valid && (ret_class == cls)) ? ret_amount : {UW{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          usage[g]    <= {UW{1'b0}};
          over[g]     <= OVER_RST;
          over_pos[g] <= {UW{1'b0}};
          min_used[g] <= PAL_RST_MIN;
          pend[g]     <= {UW{1'b0}};
        end else begin
          usage[g]    <= usage[g] + add - sub;
          over[g]     <= over_next;
          over_pos[g] <= over_next[OW-1] ? {UW{1'b0}} : over_next[UW-1:0];
          if (min_here) min_used[g] <= cfg_min[g*UW+:UW];
          pend[g] <= (apply_here ? {UW{1'b0}} : pend[g]) + arrive;
        end
      end
    end

    for (g = 0; g < PAL_LOSSLESS; g = g + 1) begin : g_cred
      wire [PAL_CLASS_W-1:0] cls = g[PAL_CLASS_W-1:0];
      wire issue = die_found && !req_take && die_grant[g];
      wire spend = use_valid && (use_class == cls);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) out_cred[g] <= {UW{1'b0}};
        else out_cred[g] <= out_cred[g] + {{(UW - 1) {1'b0}}, issue} - {{(UW - 1) {1'b0}}, spend};
      end
    end
  endgenerate

  // Credit output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      die_credit_valid <= 1'b0;
      die_credit_class <= {PAL_CLASS_W{1'b0}};
    end else begin
      die_credit_valid <= die_found && !req_take;
      die_credit_class <= die_class;
    end
  end

endmodule
