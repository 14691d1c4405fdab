// Receive NAK queue and hole timer

module pal_fl_rx_nakq (
    clk,
    rst_n,
    fk_flush,
    fk_linkup,
    fk_nak_retry,
    fe_nak_take,
    expected,
    high,
    advance,
    hole,
    run_end,
    run_long,
    run_valid,
    push,
    push_first,
    push_end,
    goback,
    fq_ack,
    fq_nak_valid,
    fq_nak_kind,
    fq_nak_first,
    fq_nak_cnt
);

  parameter SEQ_W = 10;
  parameter CNT_W = 4;
  parameter QUEUE_W = 3;
  parameter TIMER_W = 16;

  `include "pal_fl_flit.vh"

  localparam DEPTH = 1 << QUEUE_W;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [QUEUE_W:0] COUNT_ZERO = 0;
  localparam [QUEUE_W:0] COUNT_FULL = DEPTH;
  localparam [QUEUE_W:0] COUNT_ONE = 1;
  localparam [QUEUE_W:0] COUNT_TWO = 2;
  localparam [QUEUE_W-1:0] PTR_ONE = 1;

  input wire clk;
  input wire rst_n;

  // Link control
  input wire fk_flush;
  input wire fk_linkup;
  input wire [TIMER_W-1:0] fk_nak_retry;

  // Encoder
  input wire fe_nak_take;

  // Sequence state and new ranges
  input wire [SEQ_W-1:0] expected;
  input wire [SEQ_W-1:0] high;
  input wire advance;
  input wire hole;
  input wire [SEQ_W-1:0] run_end;
  input wire run_long;
  input wire run_valid;
  input wire push;
  input wire [SEQ_W-1:0] push_first;
  input wire [SEQ_W-1:0] push_end;
  input wire goback;

  // NAK and ack for the encoder
  output wire [SEQ_W-1:0] fq_ack;
  output wire fq_nak_valid;
  output wire [PAL_FL_NAK_W-1:0] fq_nak_kind;
  output wire [SEQ_W-1:0] fq_nak_first;
  output wire [CNT_W-1:0] fq_nak_cnt;

  // Ranges as first and end, kept trimmed against E, and marked dead once E
  // has reached the end
  reg [DEPTH*SEQ_W-1:0] q_first;
  reg [DEPTH*SEQ_W-1:0] q_end;
  reg [DEPTH-1:0] q_live;
  reg [QUEUE_W-1:0] q_rd;
  reg [QUEUE_W-1:0] q_wr;
  reg [QUEUE_W:0] q_count;
  reg goback_due;
  reg retry_due;
  reg [TIMER_W-1:0] hole_timer;

  // Presented NAK
  reg nak_valid_q;
  reg nak_queued_q;
  reg [PAL_FL_NAK_W-1:0] nak_kind_q;
  reg [SEQ_W-1:0] nak_first_q;
  reg [CNT_W-1:0] nak_cnt_q;
  reg [SEQ_W-1:0] ack_q;

  wire [SEQ_W-1:0] expected_next;
  wire [DEPTH*CNT_W-1:0] q_span;
  wire [QUEUE_W-1:0] rd_next;
  wire take_entry;
  wire take_goback;
  wire [QUEUE_W:0] left;
  wire [QUEUE_W-1:0] cand_idx;
  wire [SEQ_W-1:0] trim_first;
  wire [CNT_W-1:0] trim_span;
  wire drop_stay;
  wire drop_take;
  wire drop;
  wire [QUEUE_W-1:0] pops;
  wire [QUEUE_W:0] kept_stay;
  wire [QUEUE_W:0] kept_take;
  wire [QUEUE_W:0] kept;
  wire empty_stay;
  wire empty_take;
  wire kept_empty;
  wire kept_full;
  wire retry_push;
  wire retry_long;
  wire any_push;
  wire overflow;
  wire goback_set;
  wire goback_next;
  wire enqueue;
  wire may_push;
  wire tail_free;
  wire tail_write;
  wire [SEQ_W-1:0] enq_first;
  wire [SEQ_W-1:0] enq_end;
  wire [SEQ_W-1:0] enq_first_trim;
  wire enq_live;
  wire clear;
  wire timer_run;
  wire [TIMER_W:0] timer_inc;
  wire timer_hit;

  integer k;

  // E plus one, and the count of each range
  assign expected_next = expected + SEQ_ONE;

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_span
      assign q_span[e*CNT_W+:CNT_W] = q_end[e*SEQ_W+:CNT_W] - q_first[e*SEQ_W+:CNT_W];
    end
  endgenerate

  // Encoder takes
  assign take_entry = fe_nak_take && nak_valid_q && nak_queued_q;
  assign take_goback = fe_nak_take && nak_valid_q && !nak_queued_q;

  // Head after the take. The ranges are stored trimmed and their dead marks
  // registered, so the take, which comes late from the encoder's boundary
  // logic, only picks an entry.
  assign rd_next = q_rd + PTR_ONE;
  assign left = q_count - {{QUEUE_W{1'b0}}, take_entry};
  assign cand_idx = take_entry ? rd_next : q_rd;
  assign trim_first = q_first[cand_idx*SEQ_W+:SEQ_W];
  assign trim_span = q_span[cand_idx*CNT_W+:CNT_W];
  assign drop_stay = (q_count != COUNT_ZERO) && !q_live[q_rd];
  assign drop_take = (q_count != COUNT_ONE) && !q_live[rd_next];
  assign drop = take_entry ? drop_take : drop_stay;
  assign pops = {{(QUEUE_W - 1) {1'b0}}, take_entry} + {{(QUEUE_W - 1) {1'b0}}, drop};
  assign kept_stay = q_count - {{QUEUE_W{1'b0}}, drop_stay};
  assign kept_take = q_count - COUNT_ONE - {{QUEUE_W{1'b0}}, drop_take};
  assign kept = take_entry ? kept_take : kept_stay;

  // Whether the queue is empty after this cycle's pops, and whether it is
  // still full, for each outcome of the take
  assign empty_stay = (q_count == COUNT_ZERO) || ((q_count == COUNT_ONE) && !q_live[q_rd]);
  assign empty_take = (q_count == COUNT_ONE) || ((q_count == COUNT_TWO) && !q_live[rd_next]);
  assign kept_empty = take_entry ? empty_take : empty_stay;
  assign kept_full = (q_count == COUNT_FULL) && q_live[q_rd] && !take_entry;

  // Queue a new range, or the hole timer's range in a cycle without one. The
  // timer's range goes only into an empty queue, and it is given up if its
  // hole has closed meanwhile. Its run was found in the cycle before, and it
  // waits a cycle when that run no longer holds.
  assign retry_push = retry_due && run_valid && hole && !push && !goback_due && kept_empty;
  assign retry_long = retry_push && run_long;
  assign any_push = push || (retry_push && !retry_long);
  assign enq_first = push ? push_first : expected;
  assign enq_end = push ? push_end : run_end;
  assign overflow = any_push && kept_full;

  // Go-back fallback. An armed go-back is dropped unsent once E reaches H.
  assign clear = fk_flush || fk_linkup;
  assign goback_set = goback || retry_long || overflow;
  assign goback_next = !clear && !take_goback && (goback_set || (goback_due && (expected != high)));
  assign enqueue = any_push && !goback_due && !goback_set && !clear;

  // Write the tail entry whenever a range may be queued into it, and let
  // the pointer and the live mark commit it. The take then reaches only the
  // free test of a full queue, not the enables of every entry.
  assign may_push = push || (retry_due && run_valid && hole && !goback_due);
  assign tail_free = (q_count != COUNT_FULL) || !q_live[q_rd] || take_entry;
  assign tail_write = may_push && tail_free;

  // Trim against the next E. A range whose first number E leaves moves up
  // with it, and a range whose end E reaches is dead.
  assign enq_first_trim = (advance && (enq_first == expected)) ? expected_next : enq_first;
  assign enq_live = !(advance && (enq_end == expected_next));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_rd       <= {QUEUE_W{1'b0}};
      q_wr       <= {QUEUE_W{1'b0}};
      q_count    <= {(QUEUE_W + 1) {1'b0}};
      q_live     <= {DEPTH{1'b0}};
      goback_due <= 1'b0;
    end else if (clear || goback_set) begin
      q_rd       <= {QUEUE_W{1'b0}};
      q_wr       <= {QUEUE_W{1'b0}};
      q_count    <= {(QUEUE_W + 1) {1'b0}};
      q_live     <= {DEPTH{1'b0}};
      goback_due <= goback_next;
    end else begin
      goback_due <= goback_next;
      q_rd <= q_rd + pops[QUEUE_W-1:0];
      q_count <= kept + {{QUEUE_W{1'b0}}, enqueue};
      for (k = 0; k < DEPTH; k = k + 1) begin
        if (advance && (expected_next == q_end[k*SEQ_W+:SEQ_W])) q_live[k] <= 1'b0;
      end
      if (enqueue) begin
        q_wr <= q_wr + PTR_ONE;
        q_live[q_wr] <= enq_live;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_first <= {(DEPTH * SEQ_W) {1'b0}};
      q_end   <= {(DEPTH * SEQ_W) {1'b0}};
    end else begin
      for (k = 0; k < DEPTH; k = k + 1) begin
        if (advance && (expected == q_first[k*SEQ_W+:SEQ_W]))
          q_first[k*SEQ_W+:SEQ_W] <= expected_next;
      end
      if (tail_write) begin
        q_first[q_wr*SEQ_W+:SEQ_W] <= enq_first_trim;
        q_end[q_wr*SEQ_W+:SEQ_W]   <= enq_end;
      end
    end
  end

  // Hole timer. A bound of 0 expires in every running cycle, like 1.
  assign timer_run = hole && !advance && !clear;
  assign timer_inc = {1'b0, hole_timer} + 1'b1;
  assign timer_hit = timer_run && (timer_inc >= {1'b0, fk_nak_retry});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hole_timer <= {TIMER_W{1'b0}};
      retry_due  <= 1'b0;
    end else begin
      hole_timer <= (timer_run && !timer_hit) ? timer_inc[TIMER_W-1:0] : {TIMER_W{1'b0}};
      retry_due <= !clear && (timer_hit || (retry_due && hole && !advance && (push || !run_valid)));
    end
  end

  // Present NAK and ack from one E
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_valid_q  <= 1'b0;
      nak_queued_q <= 1'b0;
      nak_kind_q   <= PAL_FL_NAK_NONE;
      nak_first_q  <= {SEQ_W{1'b0}};
      nak_cnt_q    <= {CNT_W{1'b0}};
      ack_q        <= {SEQ_W{1'b1}};
    end else begin
      ack_q <= fk_flush ? {SEQ_W{1'b1}} : expected - SEQ_ONE;
      if (goback_next) begin
        nak_valid_q  <= 1'b1;
        nak_queued_q <= 1'b0;
        nak_kind_q   <= PAL_FL_NAK_GOBACK;
        nak_first_q  <= expected;
        nak_cnt_q    <= {CNT_W{1'b0}};
      end else if (!clear && !drop && (left != {(QUEUE_W + 1) {1'b0}})) begin
        nak_valid_q  <= 1'b1;
        nak_queued_q <= 1'b1;
        nak_kind_q   <= PAL_FL_NAK_SEL;
        nak_first_q  <= trim_first;
        nak_cnt_q    <= trim_span;
      end else begin
        nak_valid_q  <= 1'b0;
        nak_queued_q <= 1'b0;
        nak_kind_q   <= PAL_FL_NAK_NONE;
      end
    end
  end

  assign fq_ack = ack_q;
  assign fq_nak_valid = nak_valid_q;
  assign fq_nak_kind = nak_kind_q;
  assign fq_nak_first = nak_first_q;
  assign fq_nak_cnt = nak_cnt_q;

endmodule
