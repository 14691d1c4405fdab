// Receive sequencer

module pal_fl_rx (
    clk,
    rst_n,
    fk_active,
    fk_flush,
    fk_linkup,
    fk_nak_retry,
    fd_rx_valid,
    fd_rx_type,
    fd_rx_seq,
    fd_beat_valid,
    fd_beat_idx,
    fd_beat_data,
    fe_nak_take,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tlast,
    fq_ack,
    fq_nak_valid,
    fq_nak_kind,
    fq_nak_first,
    fq_nak_cnt,
    fq_expected,
    fq_deliver,
    fq_held,
    fq_ev_dup
);

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"

  // Full size unless overridden
  parameter SEQ_W = PAL_FL_SEQ_W;
  parameter SPAN_W = PAL_FL_RX_IDX_W - 1;
  parameter DUP_SPAN = PAL_FL_DUP_SPAN;
  parameter DATA_W = PAL_FL_DATA_W;
  parameter CNT_W = PAL_FL_NAK_CNT_W;
  parameter NAK_MAX = PAL_FL_NAK_MAX;
  parameter QUEUE_W = PAL_FL_NAKQ_ADDR_W;
  parameter TIMER_W = PAL_FL_TIMER_W;
  parameter HELD_W = PAL_FL_HELD_W;

  localparam SEQS = 1 << SEQ_W;
  localparam SPAN = 1 << SPAN_W;
  localparam ROW_W = SPAN_W + 1;
  localparam BEAT_W = PAL_FL_BEAT_W;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [SEQ_W-1:0] SEQ_SPAN = SPAN;
  localparam [SEQ_W-1:0] DUP_FROM = SEQS - DUP_SPAN;
  localparam [SEQ_W-1:0] NAK_LIMIT = NAK_MAX;
  localparam [HELD_W-1:0] HELD_ONE = 1;
  localparam [SEQ_W-SPAN_W-1:0] WRAP_ZERO = 0;
  localparam [SEQ_W-SPAN_W-1:0] WRAP_ONE = 1;
  localparam [1:0] SLOT_BUSY = {2{1'b1}};

  input wire clk;
  input wire rst_n;

  // Link control
  input wire fk_active;
  input wire fk_flush;
  input wire fk_linkup;
  input wire [TIMER_W-1:0] fk_nak_retry;

  // Decoder
  input wire fd_rx_valid;
  input wire [PAL_FL_TYPE_W-1:0] fd_rx_type;
  input wire [SEQ_W-1:0] fd_rx_seq;
  input wire fd_beat_valid;
  input wire [BEAT_W-1:0] fd_beat_idx;
  input wire [DATA_W-1:0] fd_beat_data;

  // Encoder
  input wire fe_nak_take;

  // Upper layer
  output wire m_axis_tvalid;
  output wire [DATA_W-1:0] m_axis_tdata;
  output wire m_axis_tlast;

  // Ack and NAK for the encoder
  output wire [SEQ_W-1:0] fq_ack;
  output wire fq_nak_valid;
  output wire [PAL_FL_NAK_W-1:0] fq_nak_kind;
  output wire [SEQ_W-1:0] fq_nak_first;
  output wire [CNT_W-1:0] fq_nak_cnt;

  // State and events
  output wire [SEQ_W-1:0] fq_expected;
  output wire [SEQ_W-1:0] fq_deliver;
  output wire [HELD_W-1:0] fq_held;
  output wire fq_ev_dup;

  // Sequence state and bitmap. D steps when a flit's first beat leaves, the
  // fetch number when its delivery starts.
  reg [SEQ_W-1:0] expected;
  reg [SEQ_W-1:0] deliver;
  reg [SEQ_W-1:0] fetch_seq;
  reg [SEQ_W-1:0] high;
  reg [SPAN-1:0] held;
  reg [HELD_W-1:0] held_count;

  // Delivery spacing
  reg [1:0] slot_wait;

  // Flit stored last cycle
  reg stored_s1;
  reg [SEQ_W-1:0] stored_seq_s1;
  reg dup_q;

  // Missing run of the flit classified last cycle
  reg push_s1;
  reg goback_s1;
  reg [SEQ_W-1:0] push_first_s1;
  reg [SEQ_W-1:0] push_end_s1;

  // Hole run search of the cycle before, and whether it still holds
  reg [SPAN_W-1:0] next_held_s1;
  reg held_found_s1;
  reg above_found_s1;
  reg run_valid_s1;

  wire rx_data;
  wire rx_ctrl;
  wire [SEQ_W-1:0] seq_off;
  wire [SEQ_W-1:0] high_off;
  wire [SEQ_W-1:0] gap;
  wire in_span;
  wire behind;
  wire seen;
  wire fresh;
  wire dup;
  wire [SEQ_W-1:0] span_used;
  wire span_full;
  wire front;
  wire bypass;
  wire step;
  wire advance;
  wire raise;
  wire [SEQ_W-1:0] high_new;
  wire missing;
  wire nak_push;
  wire nak_goback;
  wire read_start;
  wire store;
  wire first_out;
  wire hole;
  reg [SPAN-1:0] above;
  wire above_found;
  wire [SPAN_W-1:0] above_index;
  wire held_found;
  wire [SPAN_W-1:0] held_index;
  wire [SPAN_W-1:0] next_held;
  wire moved;
  wire [SPAN_W-1:0] hole_run;
  wire [SEQ_W-SPAN_W-1:0] hole_wrap;
  wire [SEQ_W-1:0] hole_end;
  wire hole_long;

  integer i;

  // Classify by offset from E
  assign rx_data = fd_rx_valid && (fd_rx_type == PAL_FL_TYPE_DATA) && fk_active && !fk_flush;
  assign rx_ctrl = fd_rx_valid && (fd_rx_type == PAL_FL_TYPE_CTRL) && fk_active && !fk_flush;
  assign seq_off = fd_rx_seq - expected;
  assign high_off = high - expected;
  assign gap = fd_rx_seq - high;
  assign in_span = seq_off < SEQ_SPAN;
  assign behind = seq_off >= DUP_FROM;
  assign seen = held[fd_rx_seq[SPAN_W-1:0]];
  assign fresh = rx_data && in_span && !seen;
  assign dup = rx_data && (behind || (in_span && seen));

  // Move E over an in-order flit at once, or over a set bit, while E-D is
  // below the window. The two never meet, since a set bit at E makes a flit
  // numbered E a duplicate. A flit numbered E is fresh exactly when E's bit
  // is clear, and that is read from the registers, to keep the bitmap read
  // at S and the offset off the bypass.
  assign span_used = expected - deliver;
  assign span_full = span_used == SEQ_SPAN;
  assign front = rx_data && (fd_rx_seq == expected) && !held[expected[SPAN_W-1:0]] && !span_full;
  assign step = held[expected[SPAN_W-1:0]] && !span_full && !fk_flush;
  assign advance = front || step;

  // Raise H and find the newly missing run
  assign raise = (fresh && (seq_off >= high_off))
      || (rx_ctrl && (seq_off <= SEQ_SPAN) && (seq_off > high_off));
  assign high_new = rx_data ? fd_rx_seq + SEQ_ONE : fd_rx_seq;
  assign missing = raise && (gap != {SEQ_W{1'b0}});
  assign nak_push = missing && (gap <= NAK_LIMIT);
  assign nak_goback = missing && (gap > NAK_LIMIT);

  // Bypass or start a stored flit. A flit whose first beat is written in
  // this cycle is read from the next cycle on, so it never reads stale data.
  assign bypass = front && (deliver == expected) && (slot_wait == 2'd0);
  assign read_start = (fetch_seq != expected) && (slot_wait == 2'd0) && !fk_flush
      && !(stored_s1 && (stored_seq_s1 == fetch_seq));
  assign store = fresh && !bypass;

  // Register the missing run for the NAK queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_s1       <= 1'b0;
      goback_s1     <= 1'b0;
      push_first_s1 <= {SEQ_W{1'b0}};
      push_end_s1   <= {SEQ_W{1'b0}};
    end else begin
      push_s1       <= nak_push;
      goback_s1     <= nak_goback;
      push_first_s1 <= high;
      push_end_s1   <= fd_rx_seq;
    end
  end

  // Hole below H, and its run to the first held flit, or to H when none is
  // held. The search takes the bits above E's bit first, then all bits for
  // the wrap.
  assign hole = fk_active && !held[expected[SPAN_W-1:0]] && (high != expected);

  always @(*) begin
    for (i = 0; i < SPAN; i = i + 1) begin
      above[i] = held[i] && (i[SPAN_W-1:0] > expected[SPAN_W-1:0]);
    end
  end

  pal_ffs #(
      .N(SPAN),
      .W(SPAN_W)
  ) u_above (
      .in   (above),
      .found(above_found),
      .index(above_index)
  );

  pal_ffs #(
      .N(SPAN),
      .W(SPAN_W)
  ) u_held (
      .in   (held),
      .found(held_found),
      .index(held_index)
  );

  assign next_held = above_found ? above_index : held_index;

  // Register the search, and use it in the next cycle only if E, H and the
  // bitmap have not changed meanwhile. This keeps the search off the NAK
  // queue's push.
  assign moved = advance || fresh || raise || fk_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_held_s1   <= {SPAN_W{1'b0}};
      held_found_s1  <= 1'b0;
      above_found_s1 <= 1'b0;
      run_valid_s1   <= 1'b0;
    end else begin
      next_held_s1   <= next_held;
      held_found_s1  <= held_found;
      above_found_s1 <= above_found;
      run_valid_s1   <= !moved;
    end
  end

  // Run end and length. A held flit found below E's bit lies past the wrap.
  assign hole_run = next_held_s1 - expected[SPAN_W-1:0];
  assign hole_wrap = expected[SEQ_W-1:SPAN_W] + (above_found_s1 ? WRAP_ZERO : WRAP_ONE);
  assign hole_end = held_found_s1 ? {hole_wrap, next_held_s1} : high;
  assign hole_long = held_found_s1 ? ({{(SEQ_W - SPAN_W) {1'b0}}, hole_run} > NAK_LIMIT)
      : (high_off > NAK_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected   <= {SEQ_W{1'b0}};
      deliver    <= {SEQ_W{1'b0}};
      fetch_seq  <= {SEQ_W{1'b0}};
      high       <= {SEQ_W{1'b0}};
      held       <= {SPAN{1'b0}};
      held_count <= {HELD_W{1'b0}};
    end else if (fk_flush) begin
      expected   <= {SEQ_W{1'b0}};
      deliver    <= {SEQ_W{1'b0}};
      fetch_seq  <= {SEQ_W{1'b0}};
      high       <= {SEQ_W{1'b0}};
      held       <= {SPAN{1'b0}};
      held_count <= {HELD_W{1'b0}};
    end else begin
      if (advance) expected <= expected + SEQ_ONE;
      if (first_out) deliver <= deliver + SEQ_ONE;
      if (bypass || read_start) fetch_seq <= fetch_seq + SEQ_ONE;
      if (raise) high <= high_new;
      held_count <= held_count + (fresh ? HELD_ONE : {HELD_W{1'b0}})
          - (first_out ? HELD_ONE : {HELD_W{1'b0}});
      for (i = 0; i < SPAN; i = i + 1) begin
        if (fresh && !front && (fd_rx_seq[SPAN_W-1:0] == i[SPAN_W-1:0])) held[i] <= 1'b1;
        else if (step && (expected[SPAN_W-1:0] == i[SPAN_W-1:0])) held[i] <= 1'b0;
      end
    end
  end

  // Keep counting through a flush, so a flit in delivery always finishes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_wait <= 2'd0;
    else if (bypass || read_start) slot_wait <= SLOT_BUSY;
    else if (slot_wait != 2'd0) slot_wait <= slot_wait - 2'd1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_s1     <= 1'b0;
      stored_seq_s1 <= {SEQ_W{1'b0}};
      dup_q         <= 1'b0;
    end else begin
      stored_s1     <= store;
      stored_seq_s1 <= fd_rx_seq;
      dup_q         <= dup;
    end
  end

  assign fq_expected = expected;
  assign fq_deliver = deliver;
  assign fq_held = held_count;
  assign fq_ev_dup = dup_q;

  pal_fl_rx_nakq #(
      .SEQ_W  (SEQ_W),
      .CNT_W  (CNT_W),
      .QUEUE_W(QUEUE_W),
      .TIMER_W(TIMER_W)
  ) u_nakq (
      .clk         (clk),
      .rst_n       (rst_n),
      .fk_active   (fk_active),
      .fk_flush    (fk_flush),
      .fk_linkup   (fk_linkup),
      .fk_nak_retry(fk_nak_retry),
      .fe_nak_take (fe_nak_take),
      .expected    (expected),
      .high        (high),
      .advance     (advance),
      .hole        (hole),
      .run_end     (hole_end),
      .run_long    (hole_long),
      .run_valid   (run_valid_s1),
      .push        (push_s1),
      .push_first  (push_first_s1),
      .push_end    (push_end_s1),
      .goback      (goback_s1),
      .fq_ack      (fq_ack),
      .fq_nak_valid(fq_nak_valid),
      .fq_nak_kind (fq_nak_kind),
      .fq_nak_first(fq_nak_first),
      .fq_nak_cnt  (fq_nak_cnt)
  );

  pal_fl_rx_buf #(
      .ROW_W (ROW_W),
      .DATA_W(DATA_W)
  ) u_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .fk_flush     (fk_flush),
      .fd_beat_valid(fd_beat_valid),
      .fd_beat_idx  (fd_beat_idx),
      .fd_beat_data (fd_beat_data),
      .store        (store),
      .store_row    (fd_rx_seq[ROW_W-1:0]),
      .bypass       (bypass),
      .read_start   (read_start),
      .read_row     (fetch_seq[ROW_W-1:0]),
      .first_out    (first_out),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

endmodule
