// Receive NAK queue and hole timer

module pal_fl_rx_nakq (
    clk,
    rst_n,
    fk_active,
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
  localparam [QUEUE_W:0] COUNT_FULL = DEPTH;
  localparam [QUEUE_W:0] COUNT_ONE = 1;
  localparam [QUEUE_W-1:0] PTR_ONE = 1;

  input wire clk;
  input wire rst_n;

  // Link control
  input wire fk_active;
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

  // Ranges as first and end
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

  wire take_entry;
  wire take_goback;
  wire [QUEUE_W:0] left;
  wire [QUEUE_W-1:0] next_idx;
  wire [SEQ_W-1:0] head_first;
  wire [SEQ_W-1:0] head_end;
  wire head_dead;
  wire [SEQ_W-1:0] head_behind;
  wire [SEQ_W-1:0] head_span;
  wire head_trim;
  wire [SEQ_W-1:0] head_trim_first;
  wire [CNT_W-1:0] head_trim_span;
  wire [SEQ_W-1:0] next_first;
  wire [SEQ_W-1:0] next_end;
  wire next_above;
  wire shown;
  wire [SEQ_W-1:0] trim_first;
  wire [CNT_W-1:0] trim_span;
  wire drop;
  wire [QUEUE_W:0] pops;
  wire [QUEUE_W:0] kept;
  wire retry_push;
  wire retry_long;
  wire any_push;
  wire overflow;
  wire goback_set;
  wire goback_next;
  wire enqueue;
  wire [SEQ_W-1:0] enq_first;
  wire [SEQ_W-1:0] enq_end;
  wire clear;
  wire hide;
  wire timer_run;
  wire [TIMER_W:0] timer_inc;
  wire timer_hit;

  integer k;

  // Encoder takes
  assign take_entry = fe_nak_take && nak_valid_q && nak_queued_q;
  assign take_goback = fe_nak_take && nak_valid_q && !nak_queued_q;

  // Head trimmed against E, or dropped when dead
  assign head_first = q_first[q_rd*SEQ_W+:SEQ_W];
  assign head_end = q_end[q_rd*SEQ_W+:SEQ_W];
  assign head_dead = !q_live[q_rd] || (expected == head_end);
  assign head_behind = expected - head_first;
  assign head_span = head_end - head_first;
  assign head_trim = head_behind < head_span;
  assign head_trim_first = head_trim ? expected : head_first;
  assign head_trim_span = head_end[CNT_W-1:0] - head_trim_first[CNT_W-1:0];

  // Range behind the head. It starts at or above the end of the head, which
  // E had not reached in the cycle the head was presented, so it needs no
  // trim when a take makes it the head. One that would is not presented in
  // that cycle, and it is trimmed as the head in the next, which keeps the
  // trim's arithmetic off the take.
  assign next_idx = q_rd + PTR_ONE;
  assign next_first = q_first[next_idx*SEQ_W+:SEQ_W];
  assign next_end = q_end[next_idx*SEQ_W+:SEQ_W];
  assign next_above = (next_first - expected) < (next_end - expected);

  // Head after the take. The take comes late from the encoder's boundary
  // logic, so it only picks one of the two.
  assign left = q_count - {{QUEUE_W{1'b0}}, take_entry};
  assign trim_first = take_entry ? next_first : head_trim_first;
  assign trim_span = take_entry ? next_end[CNT_W-1:0] - next_first[CNT_W-1:0] : head_trim_span;
  assign drop = (left != {(QUEUE_W + 1) {1'b0}}) && (take_entry ? !q_live[next_idx] : head_dead);
  assign shown = take_entry ? next_above : 1'b1;
  assign pops = {{QUEUE_W{1'b0}}, take_entry} + {{QUEUE_W{1'b0}}, drop};
  assign kept = q_count - pops;

  // Queue a new range, or the hole timer's range in a cycle without one. The
  // timer's range goes only into an empty queue, and it is given up if its
  // hole has closed meanwhile. Its run was found in the cycle before, and it
  // waits a cycle when that run no longer holds.
  assign retry_push = retry_due && run_valid && hole && !push && !goback_due
      && (kept == {(QUEUE_W + 1) {1'b0}});
  assign retry_long = retry_push && run_long;
  assign any_push = push || (retry_push && !retry_long);
  assign enq_first = push ? push_first : expected;
  assign enq_end = push ? push_end : run_end;
  assign overflow = any_push && (kept == COUNT_FULL);

  // Go-back fallback. An armed go-back is dropped unsent once E reaches H.
  // The queue is emptied at link-up, and the NAK and the armed go-back are
  // also dropped in every cycle outside ACTIVE, so none from before a
  // retrain is presented in the first cycle back in ACTIVE.
  assign clear = fk_flush || fk_linkup;
  assign hide = clear || !fk_active;
  assign goback_set = goback || retry_long || overflow;
  assign goback_next = !hide && !take_goback && (goback_set || (goback_due && (expected != high)));
  assign enqueue = any_push && !goback_due && !goback_set && !clear;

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
        if (expected == q_end[k*SEQ_W+:SEQ_W]) q_live[k] <= 1'b0;
      end
      if (enqueue) begin
        q_wr <= q_wr + PTR_ONE;
        q_live[q_wr] <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_first <= {(DEPTH * SEQ_W) {1'b0}};
      q_end   <= {(DEPTH * SEQ_W) {1'b0}};
    end else if (enqueue) begin
      q_first[q_wr*SEQ_W+:SEQ_W] <= enq_first;
      q_end[q_wr*SEQ_W+:SEQ_W]   <= enq_end;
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
      end else if (!hide && !drop && shown && (left != {(QUEUE_W + 1) {1'b0}})) begin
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
