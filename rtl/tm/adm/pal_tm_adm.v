// Traffic manager admission and accounting

module pal_tm_adm (
    clk,
    rst_n,
    ti_adm_valid_s1,
    ti_adm_first_s1,
    ti_adm_queue_s1,
    tb_alloc_valid,
    tb_free0_valid,
    tb_free0_queue,
    tb_free1_valid,
    tb_free1_queue,
    tb_free2_valid,
    tb_free2_queue,
    tr_enable,
    tr_shared,
    tr_lossless,
    tr_min,
    tr_alpha,
    tr_headroom,
    tr_xon_delta,
    xoff,
    ta_ans_valid_s2,
    ta_ans_s2,
    ta_xoff,
    ta_shared_used,
    ta_class_cells,
    ta_class_headroom
);

  `include "pal_tm_params.vh"
  `include "pal_tm_cell.vh"

  localparam CLASSES = PAL_TM_CLASSES;
  localparam CLASS_W = PAL_TM_CLASS_W;
  localparam QUEUES = PAL_TM_QUEUES;
  localparam QUEUE_W = PAL_TM_QUEUE_W;
  localparam CNT_W = PAL_TM_CELL_CNT_W;
  localparam ALPHA_W = PAL_TM_ALPHA_W;
  localparam T_W = CNT_W + 3;
  localparam FREES = 3;

  localparam integer ALPHA_MAX_INT = PAL_TM_ALPHA_MAX;
  localparam [ALPHA_W-1:0] ALPHA_MAX = ALPHA_MAX_INT[ALPHA_W-1:0];
  localparam [CNT_W-1:0] ONE = 1;

  input wire clk;
  input wire rst_n;

  // Requests from the ingress
  input wire ti_adm_valid_s1;
  input wire ti_adm_first_s1;
  input wire [QUEUE_W-1:0] ti_adm_queue_s1;

  // Buffer
  input wire tb_alloc_valid;
  input wire tb_free0_valid;
  input wire [QUEUE_W-1:0] tb_free0_queue;
  input wire tb_free1_valid;
  input wire [QUEUE_W-1:0] tb_free1_queue;
  input wire tb_free2_valid;
  input wire [QUEUE_W-1:0] tb_free2_queue;

  // Settings
  input wire tr_enable;
  input wire [CNT_W-1:0] tr_shared;
  input wire [CLASSES-1:0] tr_lossless;
  input wire [CLASSES*CNT_W-1:0] tr_min;
  input wire [CLASSES*ALPHA_W-1:0] tr_alpha;
  input wire [CLASSES*CNT_W-1:0] tr_headroom;
  input wire [CLASSES*CNT_W-1:0] tr_xon_delta;

  output wire [CLASSES-1:0] xoff;
  output wire ta_ans_valid_s2;
  output reg [PAL_TM_ADM_W-1:0] ta_ans_s2;
  output wire [CLASSES-1:0] ta_xoff;
  output reg [CNT_W-1:0] ta_shared_used;
  output wire [CLASSES*CNT_W-1:0] ta_class_cells;
  output wire [CLASSES*CNT_W-1:0] ta_class_headroom;

  // Request, one cycle after the ingress asks
  reg req_valid_s2;
  reg req_first_s2;
  reg [QUEUE_W-1:0] req_queue_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_valid_s2 <= 1'b0;
    else req_valid_s2 <= ti_adm_valid_s1;
  end

  always @(posedge clk) begin
    req_first_s2 <= ti_adm_first_s1;
    req_queue_s2 <= ti_adm_queue_s1;
  end

  wire [CLASS_W-1:0] req_class;
  assign req_class = req_queue_s2[PAL_TM_QUEUE_CLASS_LSB+:CLASS_W];

  // Open flags, registered for the counts at the start of this cycle
  wire [CLASSES-1:0] class_min_open;
  wire [CLASSES-1:0] class_shared_open;
  wire [CLASSES-1:0] class_head_open;
  wire [QUEUES-1:0] queue_min_open;
  wire [QUEUES-1:0] queue_shared_open;
  wire [CLASSES*2-1:0] class_shared_dec;
  wire [QUEUES*2-1:0] queue_shared_dec;
  reg pool_open;

  // Decide where the beat is charged
  wire lossless;
  wire ll_min;
  wire ll_shared;
  wire ll_head;
  wire ly_min;
  wire ly_shared;
  wire ly_first_ok;
  wire to_min;
  wire to_shared;
  wire to_head;
  wire can_charge;
  wire charge;

  assign lossless = tr_lossless[req_class];
  assign ll_min = class_min_open[req_class];
  assign ll_shared = !ll_min && pool_open && class_shared_open[req_class];
  assign ll_head = !ll_min && !ll_shared && class_head_open[req_class];
  assign ly_min = queue_min_open[req_queue_s2];
  assign ly_shared = !ly_min && pool_open;
  assign ly_first_ok = queue_min_open[req_queue_s2] || queue_shared_open[req_queue_s2];

  assign to_min = lossless ? ll_min : ly_min;
  assign to_shared = lossless ? ll_shared : ly_shared;
  assign to_head = lossless && ll_head;
  assign can_charge = (to_min || to_shared || to_head) && tb_alloc_valid;

  // Answer the request
  always @(*) begin
    if (req_first_s2 && !tr_enable) ta_ans_s2 = PAL_TM_ADM_DROP;
    else if (req_first_s2 && !lossless && !ly_first_ok) ta_ans_s2 = PAL_TM_ADM_DROP;
    else if (!can_charge) ta_ans_s2 = PAL_TM_ADM_CUT;
    else ta_ans_s2 = PAL_TM_ADM_TAKE;
  end

  assign ta_ans_valid_s2 = req_valid_s2;
  assign charge = req_valid_s2 && (ta_ans_s2 == PAL_TM_ADM_TAKE);

  // Frees by owner
  wire [FREES-1:0] free_valid;
  wire [FREES*QUEUE_W-1:0] free_queue;
  assign free_valid = {tb_free2_valid, tb_free1_valid, tb_free0_valid};
  assign free_queue = {tb_free2_queue, tb_free1_queue, tb_free0_queue};

  // Shared pool threshold, registered from the free pool
  wire [CNT_W-1:0] free_shared;
  reg [T_W-1:0] threshold[0:CLASSES-1];

  assign free_shared = (tr_shared > ta_shared_used) ? tr_shared - ta_shared_used : {CNT_W{1'b0}};

  genvar c;
  genvar q;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      wire [ALPHA_W-1:0] code;
      wire [ALPHA_W-1:0] shift;
      wire [CNT_W+ALPHA_MAX_INT-1:0] scaled;
      reg [1:0] frees;
      integer f;

      // ALPHA is 2^(code - 6), so scale up by the code and down by 64
      assign code   = tr_alpha[c*ALPHA_W+:ALPHA_W];
      assign shift  = (code > ALPHA_MAX) ? ALPHA_MAX : code;
      assign scaled = {{ALPHA_MAX_INT{1'b0}}, free_shared} << shift;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) threshold[c] <= {T_W{1'b0}};
        else threshold[c] <= scaled[PAL_TM_ALPHA_ONE+:T_W];
      end

      always @(*) begin
        frees = 2'd0;
        for (f = 0; f < FREES; f = f + 1) begin
          if (free_valid[f] && (free_queue[f*QUEUE_W+PAL_TM_QUEUE_CLASS_LSB+:CLASS_W] == c[CLASS_W-1:0]))
            frees = frees + 2'd1;
        end
      end

      pal_tm_adm_class u_class (
          .clk            (clk),
          .rst_n          (rst_n),
          .lossless       (tr_lossless[c]),
          .min            (tr_min[c*CNT_W+:CNT_W]),
          .headroom       (tr_headroom[c*CNT_W+:CNT_W]),
          .xon_delta      (tr_xon_delta[c*CNT_W+:CNT_W]),
          .threshold      (threshold[c]),
          .charge         (charge && (req_class == c[CLASS_W-1:0])),
          .charge_min     (lossless && ll_min),
          .charge_shared  (lossless && ll_shared),
          .charge_headroom(lossless && ll_head),
          .frees          (frees),
          .min_open       (class_min_open[c]),
          .shared_open    (class_shared_open[c]),
          .headroom_open  (class_head_open[c]),
          .shared_dec     (class_shared_dec[c*2+:2]),
          .cells          (ta_class_cells[c*CNT_W+:CNT_W]),
          .headroom_used  (ta_class_headroom[c*CNT_W+:CNT_W]),
          .xoff           (ta_xoff[c])
      );
    end

    for (q = 0; q < QUEUES; q = q + 1) begin : g_queue
      localparam [QUEUE_W-1:0] QUEUE_ID = q;
      localparam CLASS_ID = q % CLASSES;
      reg [1:0] frees;
      wire hit;
      integer f;

      always @(*) begin
        frees = 2'd0;
        for (f = 0; f < FREES; f = f + 1) begin
          if (free_valid[f] && (free_queue[f*QUEUE_W+:QUEUE_W] == QUEUE_ID)) frees = frees + 2'd1;
        end
      end

      assign hit = charge && !lossless && (req_queue_s2 == QUEUE_ID);

      pal_tm_adm_queue u_queue (
          .clk          (clk),
          .rst_n        (rst_n),
          .min          (tr_min[CLASS_ID*CNT_W+:CNT_W]),
          .threshold    (threshold[CLASS_ID]),
          .charge_min   (hit && ly_min),
          .charge_shared(hit && ly_shared),
          .frees        (tr_lossless[CLASS_ID] ? 2'd0 : frees),
          .min_open     (queue_min_open[q]),
          .shared_open  (queue_shared_open[q]),
          .shared_dec   (queue_shared_dec[q*2+:2])
      );
    end
  endgenerate

  // Sum the shared cells returned this cycle
  // At most three cells are freed in a cycle, so two bits hold the sum
  reg [1:0] shared_returned;
  integer k;

  always @(*) begin
    shared_returned = 2'd0;
    for (k = 0; k < CLASSES; k = k + 1)
    shared_returned = shared_returned + class_shared_dec[k*2+:2];
    for (k = 0; k < QUEUES; k = k + 1) shared_returned = shared_returned + queue_shared_dec[k*2+:2];
  end

  // Compare the pool with SHARED, and form its next value, for every return
  // count up to three, so that the sum of returns only selects. Use below
  // SHARED after r returns is use below SHARED + r.
  localparam RETURNS = 4;
  wire [RETURNS-1:0] open_freed;
  wire [RETURNS-1:0] open_charged;
  wire [RETURNS*CNT_W-1:0] pool_freed;
  wire [RETURNS*CNT_W-1:0] pool_charged;
  genvar r;
  generate
    for (r = 0; r < RETURNS; r = r + 1) begin : g_return
      wire [CNT_W:0] limit;
      assign limit = {1'b0, tr_shared} + r;
      assign open_freed[r] = {1'b0, ta_shared_used} < limit;
      assign open_charged[r] = {1'b0, ta_shared_used} + {{CNT_W{1'b0}}, 1'b1} < limit;
      assign pool_freed[r*CNT_W+:CNT_W] = ta_shared_used - r;
      assign pool_charged[r*CNT_W+:CNT_W] = ta_shared_used + ONE - r;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_shared_used <= {CNT_W{1'b0}};
      pool_open <= 1'b0;
    end else if (charge && to_shared) begin
      ta_shared_used <= pool_charged[shared_returned*CNT_W+:CNT_W];
      pool_open <= open_charged[shared_returned];
    end else begin
      ta_shared_used <= pool_freed[shared_returned*CNT_W+:CNT_W];
      pool_open <= open_freed[shared_returned];
    end
  end

  assign xoff = ta_xoff;

endmodule
