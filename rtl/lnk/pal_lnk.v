// Link control

module pal_lnk (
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
    rc_init_valid,
    rc_init_subtype,
    rc_init_tag,
    rc_init_echo,
    rc_init_active,
    rc_normal_valid,
    rp_retrain_req,
    rp_unacked,
    rp_ack_progress,
    rp_flush_busy,
    pk_ctrl_done,
    pk_tx_idle,
    pk_commit_valid,
    rc_crc_err,
    rc_seq_err,
    rc_hdr_err,
    rc_dup,
    rc_nak_rcvd,
    rc_flit_rcvd,
    pk_nak_sent,
    pk_flit_sent,
    pk_lost,
    rp_rewind,
    rp_timer_replay,
    rp_lost_cnt,
    adm_be_drop,
    adm_oversize,
    adm_credit_err,
    lk_state,
    lk_tx_en,
    lk_flush,
    lk_retrain_start,
    lk_relink,
    lk_ctrl_req,
    lk_ctrl_subtype,
    lk_ctrl_tag,
    lk_ctrl_echo,
    lk_ctrl_active,
    lk_cfg_min,
    lk_cfg_alpha,
    lk_cfg_cap,
    lk_cfg_quantum,
    lk_cfg_rx_alloc,
    lk_cfg_credit_limit,
    lk_cfg_be_max,
    lk_cfg_window,
    lk_cfg_replay_timer,
    lk_cfg_replay_thresh,
    lk_cfg_coal_bound,
    lk_cfg_refresh
);

  `include "pal_params.vh"
  `include "pal_flit.vh"
  `include "pal_regs.vh"

  localparam SUBTYPE_W = PAL_CLASS_W;
  localparam LOST_W = 3;

  input wire clk;
  input wire rst_n;

  // APB and interrupt
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PAL_APB_ADDR_W-1:0] paddr;
  input wire [PAL_APB_DATA_W-1:0] pwdata;
  output wire [PAL_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // PHY
  input wire phy_link_up;
  output reg phy_retrain_req;
  input wire phy_retrain_ack;

  // Receive checker
  input wire rc_init_valid;
  input wire [SUBTYPE_W-1:0] rc_init_subtype;
  input wire [PAL_TAG_W-1:0] rc_init_tag;
  input wire [PAL_TAG_W-1:0] rc_init_echo;
  input wire rc_init_active;
  input wire rc_normal_valid;

  // Replay controller and packer
  input wire rp_retrain_req;
  input wire rp_unacked;
  input wire rp_ack_progress;
  input wire rp_flush_busy;
  input wire pk_ctrl_done;
  input wire pk_tx_idle;
  input wire pk_commit_valid;

  // Counter events
  input wire rc_crc_err;
  input wire rc_seq_err;
  input wire rc_hdr_err;
  input wire rc_dup;
  input wire rc_nak_rcvd;
  input wire rc_flit_rcvd;
  input wire pk_nak_sent;
  input wire pk_flit_sent;
  input wire pk_lost;
  input wire rp_rewind;
  input wire rp_timer_replay;
  input wire [LOST_W-1:0] rp_lost_cnt;
  input wire adm_be_drop;
  input wire adm_oversize;
  input wire adm_credit_err;

  // Link state and control flit requests
  output reg [PAL_LK_W-1:0] lk_state;
  output reg lk_tx_en;
  output reg lk_flush;
  output reg lk_retrain_start;
  output reg lk_relink;
  output reg lk_ctrl_req;
  output reg [SUBTYPE_W-1:0] lk_ctrl_subtype;
  output reg [PAL_TAG_W-1:0] lk_ctrl_tag;
  output reg [PAL_TAG_W-1:0] lk_ctrl_echo;
  output reg lk_ctrl_active;

  // Configuration
  output wire [PAL_CLASSES*PAL_COUNT_W-1:0] lk_cfg_min;
  output wire [PAL_CLASSES*PAL_ALPHA_W-1:0] lk_cfg_alpha;
  output wire [PAL_CLASSES*PAL_COUNT_W-1:0] lk_cfg_cap;
  output wire [PAL_CLASSES*PAL_QUANTUM_W-1:0] lk_cfg_quantum;
  output wire [PAL_CLASSES*PAL_ALLOC_W-1:0] lk_cfg_rx_alloc;
  output wire [PAL_CLASSES*PAL_ALLOC_W-1:0] lk_cfg_credit_limit;
  output wire [PAL_COUNT_W-1:0] lk_cfg_be_max;
  output wire [PAL_WINDOW_W-1:0] lk_cfg_window;
  output wire [PAL_TIMER_W-1:0] lk_cfg_replay_timer;
  output wire [PAL_THRESH_W-1:0] lk_cfg_replay_thresh;
  output wire [PAL_TIMER_W-1:0] lk_cfg_coal_bound;
  output wire [PAL_TIMER_W-1:0] lk_cfg_refresh;

  localparam INIT_TIMER_W = 5;
  localparam QUIET_W = 8;
  localparam integer INIT_LAST = PAL_INIT_PERIOD - 1;
  localparam [INIT_TIMER_W-1:0] INIT_RELOAD = INIT_LAST[INIT_TIMER_W-1:0];
  localparam [PAL_THRESH_W-1:0] COUNT_MAX = {PAL_THRESH_W{1'b1}};
  localparam integer QUIET_CYCLES = 4 * PAL_INIT_PERIOD;
  localparam [QUIET_W-1:0] QUIET_RELOAD = QUIET_CYCLES[QUIET_W-1:0];

  // Session tags
  reg  [          PAL_TAG_W-1:0] own_tag;
  reg  [          PAL_TAG_W-1:0] peer_tag;
  reg                            peer_known;

  // Control flit scheduling
  reg  [       INIT_TIMER_W-1:0] init_timer;
  reg                            periodic_due;
  reg                            answer_due;
  reg                            confirm_hold;

  // Retrain tracking
  reg                            retrain_pending;
  reg                            retrain_pending_s2;
  reg                            retrain_armed;
  reg                            link_seen_down;
  reg  [PAL_RETRAIN_TIMER_W-1:0] retrain_timer;
  reg  [       PAL_THRESH_W-1:0] retrain_count;
  reg  [       PAL_THRESH_W-1:0] rewind_count;

  // Register block
  wire                           sw_reinit;
  wire                           sw_retrain;
  wire [       PAL_THRESH_W-1:0] cfg_retrain_limit;
  wire [PAL_RETRAIN_TIMER_W-1:0] cfg_retrain_timeout;
  reg                            evt_failed;
  reg                            evt_retrain;
  reg                            evt_link_down;
  reg                            evt_peer_init;
  reg                            init_entry;

  // Received INIT and INIT_ACK
  wire                           got_init;
  wire                           got_init_ack;
  wire                           echo_matches;

  // Stay silent for a while after reset. A tag restarts at reset, so an
  // INIT_ACK still in flight from before could match it. Echoes seen while
  // silent move the new tag past them.
  reg  [            QUIET_W-1:0] quiet_left;
  wire                           quiet;

  assign quiet = quiet_left != {QUIET_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet_left <= QUIET_RELOAD;
    else if (quiet) quiet_left <= quiet_left - 1'b1;
  end

  assign got_init = rc_init_valid && !quiet && (rc_init_subtype == PAL_CTRL_INIT);
  assign got_init_ack = rc_init_valid && !quiet && (rc_init_subtype == PAL_CTRL_INIT_ACK);
  assign echo_matches = rc_init_echo == own_tag;

  // An INIT_ACK with a new sender tag in ACTIVE means the peer began a new
  // session, so it is taken as an INIT
  wire peer_new;

  assign peer_new = got_init || (got_init_ack && (rc_init_tag != peer_tag));

  // Next-state decisions
  reg  [  PAL_LK_W-1:0] state_next;
  reg                   enter_init;
  reg                   flush_now;
  reg                   go_active;
  reg                   go_retrain;
  reg                   go_failed;
  reg                   relink_now;
  reg                   cancel_ctrl;
  wire                  reinit_now;
  wire                  retrain_trigger;
  wire                  retrain_wanted;
  wire                  unacked_now;
  wire [PAL_THRESH_W:0] retrain_count_inc;
  wire                  retrain_over_limit;

  // Ignore a software re-init while a flush runs
  assign reinit_now = sw_reinit && !lk_flush && !rp_flush_busy;

  assign retrain_trigger = (rp_retrain_req && retrain_armed) || sw_retrain || !phy_link_up;
  assign retrain_wanted = retrain_pending || retrain_trigger;
  assign retrain_count_inc = {1'b0, retrain_count} + 1'b1;

  // Count a data flit committed in this cycle as unacked. The replay
  // controller shows it only from the next cycle, and a link fall can
  // enter RETRAIN or FAILED at the edge that ends this one.
  assign unacked_now = rp_unacked || pk_commit_valid;
  assign retrain_over_limit = unacked_now && (retrain_count_inc > {1'b0, cfg_retrain_limit});

  always @(*) begin
    state_next = lk_state;
    enter_init = 1'b0;
    flush_now  = 1'b0;
    go_active  = 1'b0;
    go_retrain = 1'b0;
    go_failed  = 1'b0;
    relink_now = 1'b0;

    if (reinit_now) begin
      // Software re-init flushes in every state
      flush_now = 1'b1;
      if (phy_link_up) begin
        state_next = PAL_LK_INIT;
        enter_init = 1'b1;
      end else begin
        state_next = PAL_LK_DOWN;
      end
    end else begin
      case (lk_state)
        PAL_LK_DOWN: begin
          if (phy_link_up) begin
            state_next = PAL_LK_INIT;
            enter_init = 1'b1;
          end
        end

        PAL_LK_INIT: begin
          if (!phy_link_up) begin
            state_next = PAL_LK_DOWN;
          end else if (got_init_ack && echo_matches) begin
            state_next = PAL_LK_ACTIVE;
            go_active  = 1'b1;
          end
        end

        PAL_LK_ACTIVE: begin
          if (peer_new) begin
            // The peer was reset or re-inited
            flush_now = 1'b1;
            if (phy_link_up) begin
              state_next = PAL_LK_INIT;
              enter_init = 1'b1;
            end else begin
              state_next = PAL_LK_DOWN;
            end
          end else if (!phy_link_up || (retrain_pending && retrain_pending_s2 && pk_tx_idle)) begin
            // A requested stop waits until it has been seen for two cycles, so
            // a flit started just before lk_tx_en fell shows in pk_tx_idle. A
            // fallen link carries nothing more, so it is left at once and the
            // packer drops its flits while the replay is prepared.
            if (retrain_over_limit) begin
              state_next = PAL_LK_FAILED;
              go_failed  = 1'b1;
            end else begin
              state_next = PAL_LK_RETRAIN;
              go_retrain = 1'b1;
            end
          end
        end

        PAL_LK_RETRAIN: begin
          if (link_seen_down && phy_link_up && !phy_retrain_req && !phy_retrain_ack) begin
            state_next = PAL_LK_ACTIVE;
            relink_now = 1'b1;
          end else if (retrain_timer >= cfg_retrain_timeout) begin
            state_next = PAL_LK_FAILED;
            go_failed  = 1'b1;
          end
        end

        PAL_LK_FAILED: ;

        default: state_next = PAL_LK_DOWN;
      endcase
    end

    // Drop a pending control flit that can no longer be sent as asked
    cancel_ctrl = flush_now || enter_init ||
        ((state_next != PAL_LK_INIT) && (state_next != PAL_LK_ACTIVE));
  end

  // Keep the tag of a peer INIT or INIT_ACK used in the cycle of a software
  // re-init, so the new session answers it with INIT_ACK. An INIT_ACK then
  // echoes the old own tag, which the new INIT state records as a peer that
  // knows only an older tag.
  wire reinit_learn;

  assign reinit_learn = enter_init && reinit_now && (got_init || got_init_ack) &&
      ((lk_state == PAL_LK_INIT) || (lk_state == PAL_LK_ACTIVE));

  // State, tags and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_state         <= PAL_LK_DOWN;
      own_tag          <= {PAL_TAG_W{1'b0}};
      peer_tag         <= {PAL_TAG_W{1'b0}};
      peer_known       <= 1'b0;
      lk_flush         <= 1'b0;
      lk_retrain_start <= 1'b0;
      lk_relink        <= 1'b0;
      lk_tx_en         <= 1'b0;
      confirm_hold     <= 1'b0;
      evt_failed       <= 1'b0;
      evt_retrain      <= 1'b0;
      evt_link_down    <= 1'b0;
      evt_peer_init    <= 1'b0;
      init_entry       <= 1'b0;
    end else begin
      lk_state <= state_next;
      lk_flush <= flush_now;
      lk_retrain_start <= go_retrain;
      lk_relink <= relink_now;
      evt_failed <= go_failed;
      evt_retrain <= go_retrain;
      evt_link_down <= !phy_link_up &&
          (lk_state == PAL_LK_INIT || (lk_state == PAL_LK_ACTIVE && !retrain_pending));
      evt_peer_init <= (lk_state == PAL_LK_ACTIVE) && peer_new;
      init_entry <= enter_init;
      // Keep data back at bring-up until the confirming INIT_ACK has been
      // requested, because the request only then wins the next boundary.
      // An answer given later in ACTIVE must not stop data, or a flit
      // already committed would be dropped from the packer.
      lk_tx_en         <= (state_next == PAL_LK_ACTIVE) && phy_link_up && !flush_now &&
          !rp_flush_busy && !retrain_wanted && !(go_active && !rc_init_active) && !confirm_hold;
      confirm_hold <= (go_active && !rc_init_active) || (confirm_hold && answer_due);

      if (enter_init) begin
        own_tag    <= own_tag + 1'b1;
        peer_known <= 1'b0;
      end else if (quiet && rc_init_valid && (rc_init_subtype == PAL_CTRL_INIT_ACK)) begin
        own_tag <= rc_init_echo + 1'b1;
      end

      // Learn the peer's tag from any INIT or INIT_ACK seen in INIT, and from
      // the INIT that starts a flush in ACTIVE
      if (reinit_learn || (rc_init_valid && !reinit_now &&
          ((lk_state == PAL_LK_INIT && phy_link_up && !quiet) ||
           (lk_state == PAL_LK_ACTIVE && peer_new)))) begin
        peer_tag   <= rc_init_tag;
        peer_known <= 1'b1;
      end
    end
  end

  // Request control flits, each held until the packer commits it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_timer      <= INIT_RELOAD;
      periodic_due    <= 1'b0;
      answer_due      <= 1'b0;
      lk_ctrl_req     <= 1'b0;
      lk_ctrl_subtype <= PAL_CTRL_NORMAL;
      lk_ctrl_tag     <= {PAL_TAG_W{1'b0}};
      lk_ctrl_echo    <= {PAL_TAG_W{1'b0}};
      lk_ctrl_active  <= 1'b0;
    end else begin
      if (cancel_ctrl) begin
        lk_ctrl_req <= 1'b0;
        answer_due  <= 1'b0;
        if (!enter_init) periodic_due <= 1'b0;
      end else begin
        if (pk_ctrl_done) lk_ctrl_req <= 1'b0;

        if (lk_state != PAL_LK_INIT) periodic_due <= 1'b0;

        // Issue the next request once the previous one is gone. Entry to
        // ACTIVE withdraws a periodic INIT or INIT_ACK still waiting, because
        // an INIT sent in ACTIVE would start a new session at the peer.
        if (go_active) begin
          lk_ctrl_req <= 1'b0;
        end else if (!lk_ctrl_req && !quiet) begin
          if (answer_due) begin
            answer_due      <= 1'b0;
            lk_ctrl_req     <= 1'b1;
            lk_ctrl_subtype <= PAL_CTRL_INIT_ACK;
            lk_ctrl_tag     <= own_tag;
            lk_ctrl_echo    <= peer_tag;
            lk_ctrl_active  <= 1'b1;
          end else if (periodic_due && lk_state == PAL_LK_INIT) begin
            periodic_due    <= 1'b0;
            lk_ctrl_req     <= 1'b1;
            lk_ctrl_subtype <= peer_known ? PAL_CTRL_INIT_ACK : PAL_CTRL_INIT;
            lk_ctrl_tag     <= own_tag;
            lk_ctrl_echo    <= peer_known ? peer_tag : {PAL_TAG_W{1'b0}};
            lk_ctrl_active  <= 1'b0;
          end
        end

        // Note an answer after the issue above, so a new one is never lost
        if ((go_active && !rc_init_active) ||
            (lk_state == PAL_LK_ACTIVE && got_init_ack && echo_matches &&
             rc_init_tag == peer_tag && !rc_init_active)) begin
          answer_due <= 1'b1;
        end
      end

      // Time the periodic INIT or INIT_ACK. A new one wins over the issue above.
      if (enter_init) begin
        init_timer   <= INIT_RELOAD;
        periodic_due <= 1'b1;
      end else if (quiet) begin
        init_timer <= INIT_RELOAD;
      end else if (lk_state == PAL_LK_INIT && state_next == PAL_LK_INIT) begin
        init_timer <= init_timer - 1'b1;
        if (init_timer == {INIT_TIMER_W{1'b0}}) begin
          init_timer   <= INIT_RELOAD;
          periodic_due <= 1'b1;
        end
      end
    end
  end

  // Track the retrain stop, PHY handshake and limits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retrain_pending <= 1'b0;
      retrain_pending_s2 <= 1'b0;
      retrain_armed   <= 1'b1;
      link_seen_down  <= 1'b0;
      retrain_timer   <= {PAL_RETRAIN_TIMER_W{1'b0}};
      retrain_count   <= {PAL_THRESH_W{1'b0}};
      rewind_count    <= {PAL_THRESH_W{1'b0}};
      phy_retrain_req <= 1'b0;
    end else begin
      // Hold the stop request until the packer is idle
      if (lk_state == PAL_LK_ACTIVE && state_next == PAL_LK_ACTIVE)
        retrain_pending <= retrain_wanted;
      else retrain_pending <= 1'b0;
      retrain_pending_s2 <= retrain_pending && (state_next == PAL_LK_ACTIVE);

      // Re-arm the replay threshold once it clears or a replay fails again
      if (go_retrain || go_failed) retrain_armed <= 1'b0;
      else if (!rp_retrain_req || rp_rewind || flush_now) retrain_armed <= 1'b1;

      // Ask the PHY to retrain only while it still has the link. A request
      // that finds the link already down in its first cycle is withdrawn,
      // because the training under way serves it, and a request left up
      // past a training of one cycle would start a second one.
      if (go_retrain && phy_link_up && !link_seen_down) phy_retrain_req <= 1'b1;
      else if (phy_retrain_ack || (lk_retrain_start && !phy_link_up)) phy_retrain_req <= 1'b0;

      // Remember a link loss until the relink, so a drop of one cycle still
      // counts as the retrain
      if (relink_now || go_active || (state_next != PAL_LK_ACTIVE && state_next != PAL_LK_RETRAIN))
        link_seen_down <= 1'b0;
      else if (!phy_link_up) link_seen_down <= 1'b1;

      if (go_retrain) retrain_timer <= {PAL_RETRAIN_TIMER_W{1'b0}};
      else if (lk_state == PAL_LK_RETRAIN) retrain_timer <= retrain_timer + 1'b1;

      // Count retrains without ack progress
      if (rp_ack_progress || !unacked_now || flush_now) retrain_count <= {PAL_THRESH_W{1'b0}};
      else if (go_retrain && retrain_count != COUNT_MAX)
        retrain_count <= retrain_count_inc[PAL_THRESH_W-1:0];

      // Count rewinds since the last ack progress or entry to RETRAIN, as
      // the replay controller does and a cycle later
      if (lk_flush || lk_retrain_start) rewind_count <= {PAL_THRESH_W{1'b0}};
      else if (rp_ack_progress) rewind_count <= {{(PAL_THRESH_W - 1) {1'b0}}, rp_rewind};
      else if (rp_rewind && rewind_count != COUNT_MAX) rewind_count <= rewind_count + 1'b1;
    end
  end

  pal_lnk_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .paddr                 (paddr),
      .pwdata                (pwdata),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .irq                   (irq),
      .lk_state              (lk_state),
      .phy_link_up           (phy_link_up),
      .phy_retrain_req       (phy_retrain_req),
      .rp_flush_busy         (rp_flush_busy),
      .lk_rewinds            (rewind_count),
      .lk_retrains           (retrain_count),
      .lk_own_tag            (own_tag),
      .lk_peer_tag           (peer_tag),
      .lk_peer_known         (peer_known),
      .lk_evt_failed         (evt_failed),
      .lk_evt_retrain        (evt_retrain),
      .lk_evt_link_down      (evt_link_down),
      .lk_evt_peer_init      (evt_peer_init),
      .lk_init_entry         (init_entry),
      .rc_crc_err            (rc_crc_err),
      .rc_seq_err            (rc_seq_err),
      .rc_hdr_err            (rc_hdr_err),
      .rc_dup                (rc_dup),
      .rc_nak_rcvd           (rc_nak_rcvd),
      .rc_flit_rcvd          (rc_flit_rcvd),
      .pk_nak_sent           (pk_nak_sent),
      .pk_flit_sent          (pk_flit_sent),
      .pk_lost               (pk_lost),
      .rp_rewind             (rp_rewind),
      .rp_timer_replay       (rp_timer_replay),
      .rp_lost_cnt           (rp_lost_cnt),
      .adm_be_drop           (adm_be_drop),
      .adm_oversize          (adm_oversize),
      .adm_credit_err        (adm_credit_err),
      .lk_sw_reinit          (sw_reinit),
      .lk_sw_retrain         (sw_retrain),
      .lk_cfg_min            (lk_cfg_min),
      .lk_cfg_alpha          (lk_cfg_alpha),
      .lk_cfg_cap            (lk_cfg_cap),
      .lk_cfg_quantum        (lk_cfg_quantum),
      .lk_cfg_rx_alloc       (lk_cfg_rx_alloc),
      .lk_cfg_credit_limit   (lk_cfg_credit_limit),
      .lk_cfg_be_max         (lk_cfg_be_max),
      .lk_cfg_window         (lk_cfg_window),
      .lk_cfg_replay_timer   (lk_cfg_replay_timer),
      .lk_cfg_replay_thresh  (lk_cfg_replay_thresh),
      .lk_cfg_coal_bound     (lk_cfg_coal_bound),
      .lk_cfg_refresh        (lk_cfg_refresh),
      .lk_cfg_retrain_limit  (cfg_retrain_limit),
      .lk_cfg_retrain_timeout(cfg_retrain_timeout)
  );

endmodule
