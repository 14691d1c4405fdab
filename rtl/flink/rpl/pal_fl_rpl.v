// Flit link replay controller

module pal_fl_rpl (
    clk,
    rst_n,
    fk_active,
    fk_flush,
    fk_retrain_start,
    fk_replay_timer,
    fk_retrain_thresh,
    ft_new_seq,
    ft_new_share,
    ft_beat_valid,
    ft_beat_idx,
    ft_beat_seq,
    ft_beat_data,
    fe_new_take,
    fe_rpl_take,
    fd_rx_valid,
    fd_rx_type,
    fd_rx_ack,
    fd_rx_nak,
    fd_rx_nak_first,
    fd_rx_nak_cnt,
    fr_rpl_valid,
    fr_rpl_seq,
    fr_rpl_share,
    fr_beat_valid,
    fr_beat_idx,
    fr_beat_data,
    fr_unacked,
    fr_oldest,
    fr_next_tx,
    fr_retrain_req,
    fr_ack_progress,
    fr_rewinds,
    fr_ev_snak_rcvd,
    fr_ev_gnak_rcvd,
    fr_ev_timer_rewind
);

  parameter SEQ_W = 10;
  parameter IDX_W = 7;
  parameter DATA_W = 512;
  parameter SHARE_W = 96;
  parameter QDEPTH = 8;
  parameter QADDR_W = 3;

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"

  localparam UNACK_W = IDX_W + 1;
  localparam RANGE_W = SEQ_W + PAL_FL_NAK_CNT_W;
  localparam REST = QDEPTH - 1;
  localparam integer REST_LAST_INT = REST - 1;
  localparam [QADDR_W-1:0] REST_LAST = REST_LAST_INT[QADDR_W-1:0];
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [PAL_FL_NAK_CNT_W-1:0] CNT_ONE = 1;
  localparam [PAL_FL_THRESH_W-1:0] FAILS_MAX = {PAL_FL_THRESH_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // Link control and registers
  input wire fk_active;
  input wire fk_flush;
  input wire fk_retrain_start;
  input wire [PAL_FL_TIMER_W-1:0] fk_replay_timer;
  input wire [PAL_FL_THRESH_W-1:0] fk_retrain_thresh;

  // New flits. Entries are indexed by the low bits of the sequence number.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SEQ_W-1:0] ft_new_seq;
  input wire [SHARE_W-1:0] ft_new_share;
  input wire ft_beat_valid;
  input wire [PAL_FL_BEAT_W-1:0] ft_beat_idx;
  input wire [SEQ_W-1:0] ft_beat_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DATA_W-1:0] ft_beat_data;

  // Encoder choices
  input wire fe_new_take;
  input wire fe_rpl_take;

  // Received headers
  input wire fd_rx_valid;
  input wire [PAL_FL_TYPE_W-1:0] fd_rx_type;
  input wire [SEQ_W-1:0] fd_rx_ack;
  input wire [PAL_FL_NAK_W-1:0] fd_rx_nak;
  input wire [SEQ_W-1:0] fd_rx_nak_first;
  input wire [PAL_FL_NAK_CNT_W-1:0] fd_rx_nak_cnt;

  // Flit to replay
  output reg fr_rpl_valid;
  output reg [SEQ_W-1:0] fr_rpl_seq;
  output wire [SHARE_W-1:0] fr_rpl_share;
  output wire fr_beat_valid;
  output wire [PAL_FL_BEAT_W-1:0] fr_beat_idx;
  output wire [DATA_W-1:0] fr_beat_data;

  // Sequence state
  output reg [UNACK_W-1:0] fr_unacked;
  output wire [SEQ_W-1:0] fr_oldest;
  output wire [SEQ_W-1:0] fr_next_tx;

  // Retrain, status and events
  output reg fr_retrain_req;
  output reg fr_ack_progress;
  output wire [PAL_FL_THRESH_W-1:0] fr_rewinds;
  output reg fr_ev_snak_rcvd;
  output reg fr_ev_gnak_rcvd;
  output reg fr_ev_timer_rewind;

  // Sequence registers
  reg [SEQ_W-1:0] oldest_q;
  reg [SEQ_W-1:0] next_q;

  // Go-back sweep, running while the pointer is short of its end
  reg [SEQ_W-1:0] gb_ptr_q;
  reg [SEQ_W-1:0] gb_end_q;

  // Selective queue: the head in registers, the rest behind it
  reg hd_valid_q;
  reg [SEQ_W-1:0] hd_first_q;
  reg [PAL_FL_NAK_CNT_W-1:0] hd_cnt_q;
  reg [SEQ_W-1:0] hd_end_q;
  reg [RANGE_W-1:0] rest_q[0:REST-1];
  reg [QADDR_W-1:0] rest_rd_q;
  reg [QADDR_W-1:0] rest_wr_q;
  reg [QADDR_W:0] rest_cnt_q;

  // Timer and failed-replay count
  reg active_q;
  reg [PAL_FL_TIMER_W-1:0] timer_q;
  reg [PAL_FL_THRESH_W-1:0] fails_q;

  // Received header, registered at the input
  reg rx_valid_s1;
  reg [SEQ_W-1:0] rx_next_s1;
  reg [SEQ_W-1:0] rx_off_s1;
  reg [PAL_FL_NAK_W-1:0] rx_nak_s1;
  reg [SEQ_W-1:0] rx_first_s1;
  reg [PAL_FL_NAK_CNT_W-1:0] rx_cnt_s1;

  // Received header decode
  wire rx_use;
  wire [SEQ_W-1:0] rx_next;
  wire [SEQ_W-1:0] ack_off;
  wire [SEQ_W-1:0] unacked;
  wire ack_ok;
  wire gnak;
  wire snak;
  wire q_full;
  wire snak_push;
  wire snak_over;
  wire [SEQ_W-1:0] oldest_nxt;

  // Takes
  wire take_new;
  wire take_rpl;
  wire [SEQ_W-1:0] next_nxt;

  // Timer, go-backs and the failed-replay count
  wire timer_run;
  wire [PAL_FL_TIMER_W:0] timer_inc;
  wire timer_hit;
  wire rewind;
  wire counted;
  wire gb_live;
  wire fails_up;
  reg [PAL_FL_THRESH_W-1:0] fails_nxt;

  // Queue head trimmed against the oldest unacked flit
  wire [SEQ_W-1:0] hd_ahead;
  wire [SEQ_W-1:0] hd_behind;
  wire hd_live;
  wire hd_part;
  wire tr_valid;
  wire [SEQ_W-1:0] tr_first;
  wire [PAL_FL_NAK_CNT_W-1:0] tr_cnt;
  wire [SEQ_W-1:0] tr_off;
  wire [SEQ_W-1:0] tr_end_off;

  // Replay candidate from the registered state
  wire gb_act;
  wire cand_gb;
  wire [SEQ_W-1:0] cand_seq;
  wire take_gb;
  wire take_q;

  // Next go-back sweep, without a take and with one
  wire [SEQ_W-1:0] gb_inc;
  wire [SEQ_W-1:0] gb_off;
  wire [SEQ_W-1:0] gb_off_inc;
  reg [SEQ_W-1:0] gb_ptr_stay;
  reg [SEQ_W-1:0] gb_ptr_step;
  wire [SEQ_W-1:0] gb_ptr_nxt;
  reg [SEQ_W-1:0] gb_end_nxt;

  // Flit presented in the next cycle, without a take and with one
  reg show_stay;
  reg [SEQ_W-1:0] show_stay_seq;
  reg show_take;
  reg [SEQ_W-1:0] show_take_seq;
  wire show_nxt;
  wire [SEQ_W-1:0] show_seq;
  wire share_ren;

  // Take the ack and NAK of data and control flits, and only in ACTIVE.
  // INIT and INIT_ACK carry numbers from before the peer's reset. They are
  // used one cycle later, to keep the decoder's output off the replay
  // choice; an ack that has gone stale by then is no progress, and a stale
  // range is trimmed. The ack is kept as the new oldest number and as its
  // distance from the oldest number of the next cycle.
  assign rx_next = fd_rx_ack + SEQ_ONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_s1 <= 1'b0;
      rx_next_s1  <= {SEQ_W{1'b0}};
      rx_off_s1   <= {SEQ_W{1'b0}};
      rx_nak_s1   <= PAL_FL_NAK_NONE;
      rx_first_s1 <= {SEQ_W{1'b0}};
      rx_cnt_s1   <= {PAL_FL_NAK_CNT_W{1'b0}};
    end else begin
      rx_valid_s1 <= fd_rx_valid && fk_active && !fk_flush
          && ((fd_rx_type == PAL_FL_TYPE_DATA) || (fd_rx_type == PAL_FL_TYPE_CTRL));
      if (fd_rx_valid) begin
        rx_next_s1  <= rx_next;
        rx_off_s1   <= rx_next - oldest_nxt;
        rx_nak_s1   <= fd_rx_nak;
        rx_first_s1 <= fd_rx_nak_first;
        rx_cnt_s1   <= fd_rx_nak_cnt;
      end
    end
  end

  assign rx_use = rx_valid_s1 && !fk_flush;
  assign ack_off = rx_off_s1;
  assign unacked = {{(SEQ_W - UNACK_W) {1'b0}}, fr_unacked};
  assign ack_ok = rx_use && (ack_off != {SEQ_W{1'b0}}) && (ack_off <= unacked);
  assign oldest_nxt = ack_ok ? rx_next_s1 : oldest_q;
  assign gnak = rx_use && (rx_nak_s1 == PAL_FL_NAK_GOBACK);
  assign snak = rx_use && (rx_nak_s1 == PAL_FL_NAK_SEL);

  // A selective NAK that finds the queue full becomes a go-back
  assign q_full = ({{QADDR_W{1'b0}}, hd_valid_q} + rest_cnt_q) == QDEPTH[QADDR_W:0];
  assign snak_over = snak && q_full;

  // A flit bound with a flush still leaves, but the flush restarts numbering
  assign take_new = fe_new_take && !fk_flush;
  assign take_rpl = fe_rpl_take && fr_rpl_valid;
  assign next_nxt = next_q + {{(SEQ_W - 1) {1'b0}}, take_new};

  // Run the replay timer in ACTIVE while transmitted flits are unacked
  assign timer_run = fk_active && active_q && (unacked != {SEQ_W{1'b0}}) && !fk_flush;
  assign timer_inc = {1'b0, timer_q} + 1'b1;
  assign timer_hit = timer_run && !ack_ok && !gnak && (timer_inc >= {1'b0, fk_replay_timer});

  // Go back when a retrain starts, without counting it. No flit is taken and
  // no ack is used in RETRAIN, so the oldest unacked flit is presented
  // through training and takes the first boundary in ACTIVE.
  assign rewind = (gnak || timer_hit || snak_over || fk_retrain_start) && !fk_flush;
  assign counted = gnak || timer_hit || snak_over;
  assign gb_live = oldest_nxt != next_q;
  assign snak_push = snak && !q_full && !rewind;
  assign fails_up = counted && gb_live && !fk_retrain_start && !fk_flush;

  always @(*) begin
    fails_nxt = ack_ok ? {PAL_FL_THRESH_W{1'b0}} : fails_q;
    if (fails_up && (fails_nxt != FAILS_MAX)) fails_nxt = fails_nxt + 1'b1;
    if (fk_retrain_start || fk_flush || (oldest_nxt == next_nxt))
      fails_nxt = {PAL_FL_THRESH_W{1'b0}};
  end

  // Trim the head: a range partly behind the oldest unacked flit starts
  // there, and one wholly behind it is dropped
  assign hd_ahead = hd_first_q - oldest_q;
  assign hd_behind = oldest_q - hd_first_q;
  assign hd_live = hd_ahead < unacked;
  assign hd_part = (unacked != {SEQ_W{1'b0}})
      && (hd_behind < {{(SEQ_W - PAL_FL_NAK_CNT_W) {1'b0}}, hd_cnt_q});
  assign tr_valid = hd_valid_q && (hd_live || hd_part);
  assign tr_first = hd_live ? hd_first_q : oldest_q;
  assign tr_cnt = hd_live ? hd_cnt_q : hd_cnt_q - hd_behind[PAL_FL_NAK_CNT_W-1:0];
  assign tr_off = hd_live ? hd_ahead : {SEQ_W{1'b0}};

  // A trim never moves the end, which is kept in a register for timing
  assign tr_end_off = hd_end_q - oldest_q;

  // The go-back sweep comes before the selective queue
  assign gb_act = gb_ptr_q != gb_end_q;
  assign cand_gb = gb_act;
  assign cand_seq = gb_act ? gb_ptr_q : tr_first;
  assign take_gb = take_rpl && cand_gb;
  assign take_q = take_rpl && !cand_gb;

  // Step the sweep, pull it up to an ack that passes it, end it when the
  // ack passes its end, and restart it on a go-back. The take comes late
  // from the encoder's boundary logic, so the next sweep is formed for both
  // outcomes of the take and the take only selects.
  assign gb_inc = gb_ptr_q + SEQ_ONE;
  assign gb_off = gb_ptr_q - oldest_q;
  assign gb_off_inc = gb_off + SEQ_ONE;

  always @(*) begin
    gb_ptr_stay = gb_ptr_q;
    gb_ptr_step = gb_inc;
    gb_end_nxt  = gb_end_q;
    if (gb_act && ack_ok) begin
      if ((gb_end_q - oldest_q) <= ack_off) begin
        gb_ptr_stay = gb_end_q;
        gb_ptr_step = gb_end_q;
      end else begin
        if (gb_off < ack_off) gb_ptr_stay = oldest_nxt;
        if (gb_off_inc < ack_off) gb_ptr_step = oldest_nxt;
      end
    end
    if (rewind) begin
      gb_ptr_stay = oldest_nxt;
      gb_ptr_step = oldest_nxt;
      gb_end_nxt  = next_q;
    end
  end

  assign gb_ptr_nxt = take_gb ? gb_ptr_step : gb_ptr_stay;

  // Sequence state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q <= {SEQ_W{1'b0}};
      next_q <= {SEQ_W{1'b0}};
      fr_unacked <= {UNACK_W{1'b0}};
      gb_ptr_q <= {SEQ_W{1'b0}};
      gb_end_q <= {SEQ_W{1'b0}};
    end else if (fk_flush) begin
      oldest_q <= {SEQ_W{1'b0}};
      next_q <= {SEQ_W{1'b0}};
      fr_unacked <= {UNACK_W{1'b0}};
      gb_ptr_q <= {SEQ_W{1'b0}};
      gb_end_q <= {SEQ_W{1'b0}};
    end else begin
      oldest_q <= oldest_nxt;
      next_q <= next_nxt;
      fr_unacked <= next_nxt[UNACK_W-1:0] - oldest_nxt[UNACK_W-1:0];
      gb_ptr_q <= gb_ptr_nxt;
      gb_end_q <= gb_end_nxt;
    end
  end

  assign fr_oldest  = oldest_q;
  assign fr_next_tx = next_q;

  // Selective queue. The head is trimmed every cycle and stepped by each
  // take, and leaves when nothing is left of it.
  wire hd_done;
  wire hd_keep;
  wire rest_pop;
  wire push_head;
  wire push_rest;
  wire [RANGE_W-1:0] push_data;
  wire [RANGE_W-1:0] rest_head;
  wire [SEQ_W-1:0] push_end;
  wire [SEQ_W-1:0] rest_end;
  wire [QADDR_W-1:0] rest_rd_inc;
  wire [QADDR_W-1:0] rest_wr_inc;

  assign push_data = {rx_first_s1, rx_cnt_s1};
  assign rest_head = rest_q[rest_rd_q];
  assign push_end = rx_first_s1 + {{(SEQ_W - PAL_FL_NAK_CNT_W) {1'b0}}, rx_cnt_s1};
  assign rest_end = rest_head[RANGE_W-1:PAL_FL_NAK_CNT_W]
      + {{(SEQ_W - PAL_FL_NAK_CNT_W) {1'b0}}, rest_head[PAL_FL_NAK_CNT_W-1:0]};
  assign hd_done = hd_valid_q && (!tr_valid || (take_q && (tr_cnt == CNT_ONE)));
  assign hd_keep = hd_valid_q && !hd_done;
  assign rest_pop = !hd_keep && (rest_cnt_q != {(QADDR_W + 1) {1'b0}});
  assign push_head = snak_push && !hd_keep && (rest_cnt_q == {(QADDR_W + 1) {1'b0}});
  assign push_rest = snak_push && !push_head;
  assign rest_rd_inc = (rest_rd_q == REST_LAST) ? {QADDR_W{1'b0}} : rest_rd_q + 1'b1;
  assign rest_wr_inc = (rest_wr_q == REST_LAST) ? {QADDR_W{1'b0}} : rest_wr_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_valid_q <= 1'b0;
      hd_first_q <= {SEQ_W{1'b0}};
      hd_cnt_q   <= {PAL_FL_NAK_CNT_W{1'b0}};
      hd_end_q   <= {SEQ_W{1'b0}};
      rest_rd_q  <= {QADDR_W{1'b0}};
      rest_wr_q  <= {QADDR_W{1'b0}};
      rest_cnt_q <= {(QADDR_W + 1) {1'b0}};
    end else if (rewind || fk_flush) begin
      hd_valid_q <= 1'b0;
      rest_rd_q  <= {QADDR_W{1'b0}};
      rest_wr_q  <= {QADDR_W{1'b0}};
      rest_cnt_q <= {(QADDR_W + 1) {1'b0}};
    end else begin
      if (hd_keep) begin
        hd_first_q <= take_q ? tr_first + SEQ_ONE : tr_first;
        hd_cnt_q   <= take_q ? tr_cnt - CNT_ONE : tr_cnt;
      end else if (rest_pop) begin
        hd_valid_q <= 1'b1;
        {hd_first_q, hd_cnt_q} <= rest_q[rest_rd_q];
        hd_end_q <= rest_end;
      end else if (push_head) begin
        hd_valid_q <= 1'b1;
        {hd_first_q, hd_cnt_q} <= push_data;
        hd_end_q <= push_end;
      end else begin
        hd_valid_q <= 1'b0;
      end
      if (rest_pop) rest_rd_q <= rest_rd_inc;
      if (push_rest) rest_wr_q <= rest_wr_inc;
      rest_cnt_q <= rest_cnt_q + {{QADDR_W{1'b0}}, push_rest} - {{QADDR_W{1'b0}}, rest_pop};
    end
  end

  always @(posedge clk) begin
    if (push_rest && !rewind && !fk_flush) rest_q[rest_wr_q] <= push_data;
  end

  // Replay timer and failed-replay count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      timer_q <= {PAL_FL_TIMER_W{1'b0}};
      fails_q <= {PAL_FL_THRESH_W{1'b0}};
      fr_retrain_req <= 1'b0;
    end else begin
      active_q <= fk_active;
      if (!timer_run || ack_ok || rewind) timer_q <= {PAL_FL_TIMER_W{1'b0}};
      else timer_q <= timer_inc[PAL_FL_TIMER_W-1:0];
      fails_q <= fails_nxt;
      fr_retrain_req <= fails_up && (fails_nxt > fk_retrain_thresh);
    end
  end

  assign fr_rewinds = fails_q;

  // Events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_ack_progress <= 1'b0;
      fr_ev_snak_rcvd <= 1'b0;
      fr_ev_gnak_rcvd <= 1'b0;
      fr_ev_timer_rewind <= 1'b0;
    end else begin
      fr_ack_progress <= ack_ok;
      fr_ev_snak_rcvd <= snak;
      fr_ev_gnak_rcvd <= gnak;
      fr_ev_timer_rewind <= timer_hit;
    end
  end

  // Present in the next cycle the flit that will then be the candidate,
  // wherever that follows from this cycle's events, and read its share now.
  // Otherwise the candidate shows one cycle after it settles. As for the
  // sweep, both outcomes of the take are formed and the take selects.
  always @(*) begin
    show_stay = 1'b0;
    show_stay_seq = cand_seq;
    show_take = 1'b0;
    show_take_seq = cand_seq;
    if (rewind) begin
      show_stay = gb_live;
      show_stay_seq = oldest_nxt;
      show_take = gb_live;
      show_take_seq = oldest_nxt;
    end else if (gb_act) begin
      show_stay = gb_ptr_stay != gb_end_nxt;
      show_stay_seq = gb_ptr_stay;
      show_take = gb_ptr_step != gb_end_nxt;
      show_take_seq = gb_ptr_step;
    end else if (tr_valid) begin
      show_take = !ack_ok && (tr_cnt != CNT_ONE);
      show_take_seq = tr_first + SEQ_ONE;
      if (ack_ok) begin
        show_stay = tr_end_off > ack_off;
        show_stay_seq = (tr_off < ack_off) ? oldest_nxt : tr_first;
      end else begin
        show_stay = 1'b1;
      end
    end
    if (fk_flush) begin
      show_stay = 1'b0;
      show_take = 1'b0;
    end
  end

  assign show_nxt  = take_rpl ? show_take : show_stay;
  assign show_seq  = take_rpl ? show_take_seq : show_stay_seq;

  assign share_ren = show_nxt;

  // Presented flit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_rpl_valid <= 1'b0;
      fr_rpl_seq   <= {SEQ_W{1'b0}};
    end else begin
      fr_rpl_valid <= show_nxt;
      if (share_ren) fr_rpl_seq <= show_seq;
    end
  end

  // Buffer
  pal_fl_rpl_buf #(
      .IDX_W  (IDX_W),
      .DATA_W (DATA_W),
      .SHARE_W(SHARE_W)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .rb_new_slot(ft_new_seq[IDX_W-1:0]),
      .ft_new_share(ft_new_share),
      .ft_beat_valid(ft_beat_valid),
      .ft_beat_idx(ft_beat_idx),
      .rb_beat_slot(ft_beat_seq[IDX_W-1:0]),
      .ft_beat_data(ft_beat_data),
      .rb_new_take(take_new),
      .rb_take(take_rpl),
      .rb_take_slot(fr_rpl_seq[IDX_W-1:0]),
      .rb_share_ren(share_ren),
      .rb_share_raddr(show_seq[IDX_W-1:0]),
      .rb_share_rdata(fr_rpl_share),
      .fr_beat_valid(fr_beat_valid),
      .fr_beat_idx(fr_beat_idx),
      .fr_beat_data(fr_beat_data)
  );

endmodule
