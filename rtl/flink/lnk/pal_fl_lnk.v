// Flit link control

module pal_fl_lnk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    phy_link_up,
    phy_retrain_req,
    phy_retrain_ack,
    fd_rx_valid,
    fd_rx_type,
    fd_rx_seq,
    fd_rx_ack,
    fd_rx_tag,
    fd_rx_echo,
    fd_ev_corr_bytes,
    fd_ev_corr_flit,
    fd_ev_uncorr,
    fd_ev_crc_err,
    fd_ev_hdr_err,
    fd_ev_cut,
    fe_new_take,
    fe_init_sent,
    fe_init_ack_sent,
    fe_ev_snak_sent,
    fe_ev_gnak_sent,
    fe_ev_replayed,
    ft_buffered,
    ft_ev_framing,
    fr_unacked,
    fr_oldest,
    fr_next_tx,
    fr_retrain_req,
    fr_ack_progress,
    fr_rewinds,
    fr_ev_snak_rcvd,
    fr_ev_gnak_rcvd,
    fr_ev_timer_rewind,
    fq_expected,
    fq_deliver,
    fq_held,
    fq_ev_dup,
    fk_state,
    fk_active,
    fk_flush_tx,
    fk_flush_rpl,
    fk_flush_enc,
    fk_flush_rx,
    fk_linkup,
    fk_retrain_start,
    fk_send_init,
    fk_send_init_ack,
    fk_tag,
    fk_echo,
    fk_window,
    fk_replay_timer,
    fk_retrain_thresh,
    fk_nak_retry,
    fk_ack_bound,
    fk_refresh
);

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"
  `include "pal_fl_regs.vh"

  localparam BUFFERED_W = 2;

  input wire clk;
  input wire rst_n;

  // APB and interrupt
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PAL_FL_APB_ADDR_W-1:0] paddr;
  input wire [PAL_FL_APB_DATA_W-1:0] pwdata;
  output wire [PAL_FL_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // PHY
  input wire phy_link_up;
  output reg phy_retrain_req;
  input wire phy_retrain_ack;

  // Decoder
  input wire fd_rx_valid;
  input wire [PAL_FL_TYPE_W-1:0] fd_rx_type;
  input wire [PAL_FL_SEQ_W-1:0] fd_rx_seq;
  input wire [PAL_FL_SEQ_W-1:0] fd_rx_ack;
  input wire [PAL_FL_TAG_W-1:0] fd_rx_tag;
  input wire [PAL_FL_TAG_W-1:0] fd_rx_echo;
  input wire [PAL_FL_CORR_W-1:0] fd_ev_corr_bytes;
  input wire fd_ev_corr_flit;
  input wire fd_ev_uncorr;
  input wire fd_ev_crc_err;
  input wire fd_ev_hdr_err;
  input wire fd_ev_cut;

  // Encoder
  input wire fe_new_take;
  input wire fe_init_sent;
  input wire fe_init_ack_sent;
  input wire fe_ev_snak_sent;
  input wire fe_ev_gnak_sent;
  input wire fe_ev_replayed;

  // Transmit interface
  input wire [BUFFERED_W-1:0] ft_buffered;
  input wire ft_ev_framing;

  // Replay controller
  input wire [PAL_FL_WINDOW_W-1:0] fr_unacked;
  input wire [PAL_FL_SEQ_W-1:0] fr_oldest;
  input wire [PAL_FL_SEQ_W-1:0] fr_next_tx;
  input wire fr_retrain_req;
  input wire fr_ack_progress;
  input wire [PAL_FL_THRESH_W-1:0] fr_rewinds;
  input wire fr_ev_snak_rcvd;
  input wire fr_ev_gnak_rcvd;
  input wire fr_ev_timer_rewind;

  // Receive sequencer
  input wire [PAL_FL_SEQ_W-1:0] fq_expected;
  input wire [PAL_FL_SEQ_W-1:0] fq_deliver;
  input wire [PAL_FL_HELD_W-1:0] fq_held;
  input wire fq_ev_dup;

  // Link state and flit requests
  output reg [PAL_FL_LK_W-1:0] fk_state;
  output reg fk_active;
  output reg fk_flush_tx;
  output reg fk_flush_rpl;
  output reg fk_flush_enc;
  output reg fk_flush_rx;
  output reg fk_linkup;
  output reg fk_retrain_start;
  output reg fk_send_init;
  output reg fk_send_init_ack;
  output wire [PAL_FL_TAG_W-1:0] fk_tag;
  output wire [PAL_FL_TAG_W-1:0] fk_echo;

  // Settings
  output wire [PAL_FL_WINDOW_W-1:0] fk_window;
  output wire [PAL_FL_TIMER_W-1:0] fk_replay_timer;
  output wire [PAL_FL_THRESH_W-1:0] fk_retrain_thresh;
  output wire [PAL_FL_TIMER_W-1:0] fk_nak_retry;
  output wire [PAL_FL_TIMER_W-1:0] fk_ack_bound;
  output wire [PAL_FL_TIMER_W-1:0] fk_refresh;

  // Reset hold and repeat window, both eight INIT periods
  localparam HOLD_W = 9;
  localparam integer HOLD_CYCLES = 8 * PAL_FL_INIT_PERIOD;
  localparam [HOLD_W-1:0] HOLD_RELOAD = HOLD_CYCLES[HOLD_W-1:0];

  // INIT period
  localparam PERIOD_W = 5;
  localparam integer PERIOD_LAST = PAL_FL_INIT_PERIOD - 1;
  localparam [PERIOD_W-1:0] PERIOD_RELOAD = PERIOD_LAST[PERIOD_W-1:0];

  // Cycles from the last boundary that can bind a flit to the end of that
  // flit's last PHY beat
  localparam DRAIN_W = 3;
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = 3'd5;
  localparam [DRAIN_W-1:0] DRAIN_LAST = 3'd1;

  localparam [PAL_FL_THRESH_W-1:0] COUNT_MAX = {PAL_FL_THRESH_W{1'b1}};
  localparam [PAL_FL_SEQ_W-1:0] SEQ_ONE = 1;

  // Flush as the register block sees it
  reg fk_flush;

  // Session tags
  reg [PAL_FL_TAG_W-1:0] own_tag;
  reg [PAL_FL_TAG_W-1:0] peer_tag;
  reg peer_known;
  reg [PAL_FL_TAG_W-1:0] echo_noted;
  reg fresh;

  // Hold after reset and the window in which an INIT repeats one acted on
  reg [HOLD_W-1:0] hold_left;
  reg [HOLD_W-1:0] repeat_left;
  wire hold;
  wire repeat_live;

  assign hold = hold_left != {HOLD_W{1'b0}};
  assign repeat_live = repeat_left != {HOLD_W{1'b0}};

  // INIT and INIT_ACK owed to the peer
  reg [PERIOD_W-1:0] period;
  reg want_init;
  reg want_ack;

  // Retrain
  reg [DRAIN_W-1:0] drain_left;
  reg link_seen_down;
  reg [PAL_FL_RETRAIN_TIMER_W-1:0] retrain_timer;
  reg [PAL_FL_THRESH_W-1:0] retrains;
  reg evt_failed;

  // Register block
  wire sw_reinit;
  wire sw_retrain;
  wire [PAL_FL_THRESH_W-1:0] cfg_retrain_limit;
  wire [PAL_FL_RETRAIN_TIMER_W-1:0] cfg_retrain_timeout;

  // Received INIT and INIT_ACK, used outside the hold only. Bits 9:1 of an
  // INIT_ACK's SEQ are zero and not judged.
  wire rx_init;
  wire rx_init_ack;
  wire rx_peer_active;
  wire echo_own;
  wire tag_known;

  assign rx_init = fd_rx_valid && !hold && (fd_rx_type == PAL_FL_TYPE_INIT);
  assign rx_init_ack = fd_rx_valid && !hold && (fd_rx_type == PAL_FL_TYPE_INIT_ACK);
  assign rx_peer_active = fd_rx_seq[0];
  assign echo_own = fd_rx_echo == own_tag;
  assign tag_known = peer_known && (fd_rx_tag == peer_tag);

  // In ACTIVE, an INIT is a repeat of the one acted on only inside the repeat
  // window. A peer reset that reuses its old tag sends its INIT after a hold
  // of its own, so it falls outside and flushes.
  wire peer_new;
  wire peer_repeat;
  wire peer_confirm;

  assign peer_new = (rx_init && !(tag_known && repeat_live)) || (rx_init_ack && !tag_known);
  assign peer_repeat = rx_init && tag_known && repeat_live;
  assign peer_confirm = rx_init_ack && tag_known && echo_own && !rx_peer_active;

  // Acks still on their way to the replay controller. It reports ack
  // progress two cycles after the flit passes, so an ack that passed in
  // ACTIVE in this cycle or the last one is found here from the header.
  // The replay controller compares that ack with the same oldest, because
  // flits pass at least four cycles apart.
  wire rx_flow;
  wire ack_moves;
  wire ack_moved;
  reg  ack_moves_s1;
  reg  [PAL_FL_SEQ_W-1:0] rx_ack_s1;

  assign rx_flow = fd_rx_valid && fk_active && !fk_flush &&
      ((fd_rx_type == PAL_FL_TYPE_DATA) || (fd_rx_type == PAL_FL_TYPE_CTRL));
  assign ack_moves = rx_flow && (fd_rx_ack != fr_oldest - SEQ_ONE);
  assign ack_moved = ack_moves_s1 && !fk_flush;

  // A retrain start counts such an ack itself. Its report, one or two
  // cycles later, can then find the block back in ACTIVE after a short
  // training, so it is masked rather than clearing the count again.
  reg  [1:0] progress_counted;
  wire progress_new;
  wire progress_due;

  assign progress_new = fr_ack_progress && !progress_counted[0];
  assign progress_due = progress_new || ack_moved || ack_moves;

  // Flits left unacked once the passing ack is applied. The replay
  // controller clears fr_unacked only at the edge that ends the flush
  // cycle, so nothing is taken as unacked while fk_flush is high. A new
  // flit taken in this cycle is unacked at this edge and no ack of this
  // cycle can pass it, but fr_unacked and fr_next_tx count it only from the
  // next cycle. The encoder takes nothing in a flush cycle.
  wire [PAL_FL_SEQ_W-1:0] last_tx;
  wire acks_all;
  wire unacked_left;

  assign last_tx = fr_next_tx - SEQ_ONE;
  assign acks_all = (ack_moves && (fd_rx_ack == last_tx)) ||
      (ack_moved && (rx_ack_s1 == last_tx));
  assign unacked_left = fe_new_take ||
      ((fr_unacked != {PAL_FL_WINDOW_W{1'b0}}) && !acks_all && !fk_flush);

  // Retrain count and limit, after the ack of the same cycles
  wire [PAL_FL_THRESH_W:0] retrains_inc;
  wire over_limit;

  assign retrains_inc = {1'b0, retrains} + 1'b1;
  assign over_limit = unacked_left && (progress_due ? (cfg_retrain_limit == {PAL_FL_THRESH_W{1'b0}})
      : (retrains_inc > {1'b0, cfg_retrain_limit}));

  // Next-state decisions
  reg [PAL_FL_LK_W-1:0] state_next;
  reg flush_now;
  reg enter_init;
  reg renew_tag;
  reg learn_peer;
  reg go_retrain;
  reg go_failed;
  reg linkup_now;
  reg arm_repeat;
  reg need_ack;
  reg kill_ack;

  always @(*) begin
    state_next = fk_state;
    flush_now  = 1'b0;
    enter_init = 1'b0;
    renew_tag  = 1'b0;
    learn_peer = 1'b0;
    go_retrain = 1'b0;
    go_failed  = 1'b0;
    linkup_now = 1'b0;
    arm_repeat = 1'b0;
    need_ack   = 1'b0;
    kill_ack   = 1'b0;

    if (sw_reinit) begin
      // Software re-init flushes in every state. A peer INIT or INIT_ACK of
      // the same cycle is judged in the new INIT state, so its tag is kept
      // and answered, and it costs no second flush.
      flush_now = 1'b1;
      if (phy_link_up && !hold) begin
        state_next = PAL_FL_LK_INIT;
        enter_init = 1'b1;
        if ((rx_init || rx_init_ack) &&
            (fk_state == PAL_FL_LK_INIT || fk_state == PAL_FL_LK_ACTIVE)) begin
          learn_peer = 1'b1;
          need_ack   = 1'b1;
        end
      end else begin
        state_next = PAL_FL_LK_DOWN;
      end
    end else begin
      case (fk_state)
        PAL_FL_LK_DOWN: begin
          if (phy_link_up && !hold) begin
            state_next = PAL_FL_LK_INIT;
            enter_init = 1'b1;
          end
        end

        PAL_FL_LK_INIT: begin
          if (!phy_link_up) begin
            state_next = PAL_FL_LK_DOWN;
          end else if (rx_init_ack && echo_own) begin
            state_next = PAL_FL_LK_ACTIVE;
            learn_peer = 1'b1;
            need_ack   = !rx_peer_active;
            kill_ack   = rx_peer_active;
          end else if (rx_init || rx_init_ack) begin
            learn_peer = 1'b1;
            need_ack   = !tag_known;
          end
        end

        PAL_FL_LK_ACTIVE: begin
          if (!phy_link_up) begin
            // A lost link wins over a flit that arrived with it, because a
            // peer in INIT renews its tag when the link falls
            if (over_limit) begin
              state_next = PAL_FL_LK_FAILED;
              go_failed  = 1'b1;
            end else begin
              state_next = PAL_FL_LK_RETRAIN;
              go_retrain = 1'b1;
            end
          end else if (peer_new) begin
            // The peer started a new session: flush, renew the own tag and
            // answer at once, staying ACTIVE
            flush_now  = 1'b1;
            renew_tag  = 1'b1;
            learn_peer = 1'b1;
            arm_repeat = 1'b1;
            need_ack   = 1'b1;
          end else begin
            need_ack = peer_repeat || peer_confirm;

            // A replay request seen in the flush cycle was raised by a
            // go-back in the cycle that decided the flush, so the flush wins
            if ((fr_retrain_req && !fk_flush) || sw_retrain) begin
              if (over_limit) begin
                state_next = PAL_FL_LK_FAILED;
                go_failed  = 1'b1;
              end else begin
                state_next = PAL_FL_LK_RETRAIN;
                go_retrain = 1'b1;
              end
            end
          end
        end

        PAL_FL_LK_RETRAIN: begin
          if (link_seen_down && phy_link_up && !phy_retrain_req && !phy_retrain_ack) begin
            state_next = PAL_FL_LK_ACTIVE;
            linkup_now = 1'b1;
          end else if (retrain_timer >= cfg_retrain_timeout) begin
            state_next = PAL_FL_LK_FAILED;
            go_failed  = 1'b1;
          end
        end

        PAL_FL_LK_FAILED: ;

        default: state_next = PAL_FL_LK_DOWN;
      endcase
    end
  end

  // Tag and peer updates
  wire [PAL_FL_TAG_W-1:0] tag_from;
  wire [PAL_FL_TAG_W-1:0] own_tag_next;
  wire [PAL_FL_TAG_W-1:0] peer_tag_next;
  wire peer_known_next;
  wire active_next;

  assign tag_from = fresh ? echo_noted : own_tag;
  assign own_tag_next = (enter_init || renew_tag) ? tag_from + 1'b1 : own_tag;
  assign peer_tag_next = learn_peer ? fd_rx_tag : peer_tag;
  assign peer_known_next = learn_peer || (peer_known && !enter_init);
  assign active_next = state_next == PAL_FL_LK_ACTIVE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fk_state <= PAL_FL_LK_DOWN;
      fk_active <= 1'b0;
      fk_flush <= 1'b0;
      fk_linkup <= 1'b0;
      fk_retrain_start <= 1'b0;
      evt_failed <= 1'b0;
      own_tag <= {PAL_FL_TAG_W{1'b0}};
      peer_tag <= {PAL_FL_TAG_W{1'b0}};
      peer_known <= 1'b0;
      echo_noted <= {PAL_FL_TAG_W{1'b0}};
      fresh <= 1'b1;
      hold_left <= HOLD_RELOAD;
      repeat_left <= {HOLD_W{1'b0}};
    end else begin
      fk_state <= state_next;
      fk_active <= active_next;
      fk_flush <= flush_now;
      fk_linkup <= linkup_now;
      fk_retrain_start <= go_retrain;
      evt_failed <= go_failed;
      own_tag <= own_tag_next;
      peer_tag <= peer_tag_next;
      peer_known <= peer_known_next;
      if (enter_init || renew_tag) fresh <= 1'b0;

      // Note every echo seen in the hold, so the first tag passes them
      if (hold) begin
        hold_left <= hold_left - 1'b1;
        if (fd_rx_valid && (fd_rx_type == PAL_FL_TYPE_INIT_ACK)) echo_noted <= fd_rx_echo;
      end

      if (arm_repeat) repeat_left <= HOLD_RELOAD;
      else if (flush_now || enter_init) repeat_left <= {HOLD_W{1'b0}};
      else if (repeat_live) repeat_left <= repeat_left - 1'b1;
    end
  end

  // Copy the flush for each unit. Every copy loads from flush_now, so all
  // rise and fall with fk_flush. One register would drive over 400 pins, and
  // the keep stops synthesis from joining the equal copies again.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fk_flush_tx  <= 1'b0;
      fk_flush_rpl <= 1'b0;
      fk_flush_enc <= 1'b0;
      fk_flush_rx  <= 1'b0;
    end else begin
      fk_flush_tx  <= flush_now;
      fk_flush_rpl <= flush_now;
      fk_flush_enc <= flush_now;
      fk_flush_rx  <= flush_now;
    end
  end

  // Ask for INIT and INIT_ACK flits. A request that is up when its content
  // changes drops for one cycle before it rises again, so a sent pulse
  // always belongs to the content then requested, whether the encoder gives
  // it in the cycle of the bind or the next.
  wire periodic;
  wire need_init;
  wire kill_init;
  wire content_change;
  wire in_session_next;
  wire init_done;
  wire ack_done;
  wire want_init_next;
  wire want_ack_next;

  assign periodic = (fk_state == PAL_FL_LK_INIT) && (state_next == PAL_FL_LK_INIT) &&
      (period == {PERIOD_W{1'b0}});
  assign need_init = (enter_init || periodic) && !peer_known_next;
  assign kill_init = (state_next != PAL_FL_LK_INIT) || peer_known_next;
  assign in_session_next = (state_next == PAL_FL_LK_INIT) || (state_next == PAL_FL_LK_ACTIVE);
  assign content_change = (own_tag_next != own_tag) || (peer_tag_next != peer_tag) ||
      (active_next != fk_active);
  assign init_done = fe_init_sent && fk_send_init && !content_change;
  assign ack_done = fe_init_ack_sent && fk_send_init_ack && !content_change;
  assign want_init_next = need_init || (want_init && !kill_init && !init_done && !enter_init);
  assign want_ack_next = in_session_next &&
      (need_ack || ((enter_init || periodic) && peer_known_next) ||
       (want_ack && !kill_ack && !ack_done && !enter_init));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period <= PERIOD_RELOAD;
      want_init <= 1'b0;
      want_ack <= 1'b0;
      fk_send_init <= 1'b0;
      fk_send_init_ack <= 1'b0;
    end else begin
      if (enter_init || (period == {PERIOD_W{1'b0}})) period <= PERIOD_RELOAD;
      else if (fk_state == PAL_FL_LK_INIT) period <= period - 1'b1;

      want_init <= want_init_next;
      want_ack <= want_ack_next;
      fk_send_init <= want_init_next && !(content_change && fk_send_init);
      fk_send_init_ack <= want_ack_next && !(content_change && fk_send_init_ack);
    end
  end

  assign fk_tag  = own_tag;
  assign fk_echo = peer_tag;

  // Retrain: let the last flit leave, ask the PHY while it still has the
  // link, and time the training
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_left <= {DRAIN_W{1'b0}};
      ack_moves_s1 <= 1'b0;
      rx_ack_s1 <= {PAL_FL_SEQ_W{1'b0}};
      progress_counted <= 2'b00;
      link_seen_down <= 1'b0;
      retrain_timer <= {PAL_FL_RETRAIN_TIMER_W{1'b0}};
      retrains <= {PAL_FL_THRESH_W{1'b0}};
      phy_retrain_req <= 1'b0;
    end else begin
      if (go_retrain) drain_left <= DRAIN_CYCLES;
      else if (drain_left != {DRAIN_W{1'b0}}) drain_left <= drain_left - 1'b1;

      ack_moves_s1 <= ack_moves;
      if (fd_rx_valid) rx_ack_s1 <= fd_rx_ack;

      if (go_retrain) link_seen_down <= !phy_link_up;
      else if (state_next != PAL_FL_LK_RETRAIN) link_seen_down <= 1'b0;
      else if (!phy_link_up) link_seen_down <= 1'b1;

      if (go_retrain) retrain_timer <= {PAL_FL_RETRAIN_TIMER_W{1'b0}};
      else if (fk_state == PAL_FL_LK_RETRAIN) retrain_timer <= retrain_timer + 1'b1;

      // Mark the reports of an ack counted at a retrain start
      if (go_retrain) progress_counted <= {ack_moves, ack_moved};
      else progress_counted <= {1'b0, progress_counted[1]};

      if (flush_now) retrains <= {PAL_FL_THRESH_W{1'b0}};
      else if (go_retrain) begin
        if (!unacked_left) retrains <= {PAL_FL_THRESH_W{1'b0}};
        else if (progress_due) retrains <= {{(PAL_FL_THRESH_W - 1) {1'b0}}, 1'b1};
        else if (retrains != COUNT_MAX) retrains <= retrains_inc[PAL_FL_THRESH_W-1:0];
      end else if (progress_new) retrains <= {PAL_FL_THRESH_W{1'b0}};

      if ((fk_state == PAL_FL_LK_RETRAIN) && (state_next == PAL_FL_LK_RETRAIN) &&
          (drain_left == DRAIN_LAST) && phy_link_up && !link_seen_down && !phy_retrain_ack)
        phy_retrain_req <= 1'b1;
      else if (phy_retrain_ack) phy_retrain_req <= 1'b0;
    end
  end

  pal_fl_lnk_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .fk_state          (fk_state),
      .phy_link_up       (phy_link_up),
      .phy_retrain_req   (phy_retrain_req),
      .fr_rewinds        (fr_rewinds),
      .fk_retrains       (retrains),
      .fk_own_tag        (own_tag),
      .fk_peer_tag       (peer_tag),
      .fk_peer_known     (peer_known),
      .fr_oldest         (fr_oldest),
      .fr_next_tx        (fr_next_tx),
      .fq_expected       (fq_expected),
      .fq_deliver        (fq_deliver),
      .fk_flush          (fk_flush),
      .fr_unacked        (fr_unacked),
      .ft_buffered       (ft_buffered),
      .fq_held           (fq_held),
      .fk_retrain_start  (fk_retrain_start),
      .fk_evt_failed     (evt_failed),
      .fd_ev_corr_bytes  (fd_ev_corr_bytes),
      .fd_ev_corr_flit   (fd_ev_corr_flit),
      .fd_ev_uncorr      (fd_ev_uncorr),
      .fd_ev_crc_err     (fd_ev_crc_err),
      .fd_ev_hdr_err     (fd_ev_hdr_err),
      .fd_ev_cut         (fd_ev_cut),
      .fq_ev_dup         (fq_ev_dup),
      .fe_ev_snak_sent   (fe_ev_snak_sent),
      .fe_ev_gnak_sent   (fe_ev_gnak_sent),
      .fe_ev_replayed    (fe_ev_replayed),
      .fr_ev_snak_rcvd   (fr_ev_snak_rcvd),
      .fr_ev_gnak_rcvd   (fr_ev_gnak_rcvd),
      .fr_ev_timer_rewind(fr_ev_timer_rewind),
      .ft_ev_framing     (ft_ev_framing),
      .fk_sw_reinit      (sw_reinit),
      .fk_sw_retrain     (sw_retrain),
      .fk_window         (fk_window),
      .fk_replay_timer   (fk_replay_timer),
      .fk_nak_retry      (fk_nak_retry),
      .fk_ack_bound      (fk_ack_bound),
      .fk_refresh        (fk_refresh),
      .fk_retrain_thresh (fk_retrain_thresh),
      .fk_retrain_limit  (cfg_retrain_limit),
      .fk_retrain_timeout(cfg_retrain_timeout)
  );

endmodule
