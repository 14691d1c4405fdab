// Flit link registers, counters and interrupt

module pal_fl_lnk_regs (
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
    fk_state,
    phy_link_up,
    phy_retrain_req,
    fr_rewinds,
    fk_retrains,
    fk_own_tag,
    fk_peer_tag,
    fk_peer_known,
    fr_oldest,
    fr_next_tx,
    fq_expected,
    fq_deliver,
    fk_flush,
    fr_unacked,
    ft_buffered,
    fq_held,
    fk_retrain_start,
    fk_evt_failed,
    fd_ev_corr_bytes,
    fd_ev_corr_flit,
    fd_ev_uncorr,
    fd_ev_crc_err,
    fd_ev_hdr_err,
    fd_ev_cut,
    fq_ev_dup,
    fe_ev_snak_sent,
    fe_ev_gnak_sent,
    fe_ev_replayed,
    fr_ev_snak_rcvd,
    fr_ev_gnak_rcvd,
    fr_ev_timer_rewind,
    ft_ev_framing,
    fk_sw_reinit,
    fk_sw_retrain,
    fk_window,
    fk_replay_timer,
    fk_nak_retry,
    fk_ack_bound,
    fk_refresh,
    fk_retrain_thresh,
    fk_retrain_limit,
    fk_retrain_timeout
);

  `include "pal_fl_params.vh"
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
  output reg [PAL_FL_APB_DATA_W-1:0] prdata;
  output reg pready;
  output wire pslverr;
  output reg irq;

  // Status
  input wire [PAL_FL_LK_W-1:0] fk_state;
  input wire phy_link_up;
  input wire phy_retrain_req;
  input wire [PAL_FL_THRESH_W-1:0] fr_rewinds;
  input wire [PAL_FL_THRESH_W-1:0] fk_retrains;
  input wire [PAL_FL_TAG_W-1:0] fk_own_tag;
  input wire [PAL_FL_TAG_W-1:0] fk_peer_tag;
  input wire fk_peer_known;
  input wire [PAL_FL_SEQ_W-1:0] fr_oldest;
  input wire [PAL_FL_SEQ_W-1:0] fr_next_tx;
  input wire [PAL_FL_SEQ_W-1:0] fq_expected;
  input wire [PAL_FL_SEQ_W-1:0] fq_deliver;

  // Flush and the flits it drops
  input wire fk_flush;
  input wire [PAL_FL_WINDOW_W-1:0] fr_unacked;
  input wire [BUFFERED_W-1:0] ft_buffered;
  input wire [PAL_FL_HELD_W-1:0] fq_held;

  // Link events
  input wire fk_retrain_start;
  input wire fk_evt_failed;

  // Counter events of the other units
  input wire [PAL_FL_CORR_W-1:0] fd_ev_corr_bytes;
  input wire fd_ev_corr_flit;
  input wire fd_ev_uncorr;
  input wire fd_ev_crc_err;
  input wire fd_ev_hdr_err;
  input wire fd_ev_cut;
  input wire fq_ev_dup;
  input wire fe_ev_snak_sent;
  input wire fe_ev_gnak_sent;
  input wire fe_ev_replayed;
  input wire fr_ev_snak_rcvd;
  input wire fr_ev_gnak_rcvd;
  input wire fr_ev_timer_rewind;
  input wire ft_ev_framing;

  // Software requests, in the cycle of the write
  output wire fk_sw_reinit;
  output wire fk_sw_retrain;

  // Settings
  output reg [PAL_FL_WINDOW_W-1:0] fk_window;
  output reg [PAL_FL_TIMER_W-1:0] fk_replay_timer;
  output reg [PAL_FL_TIMER_W-1:0] fk_nak_retry;
  output reg [PAL_FL_TIMER_W-1:0] fk_ack_bound;
  output reg [PAL_FL_TIMER_W-1:0] fk_refresh;
  output reg [PAL_FL_THRESH_W-1:0] fk_retrain_thresh;
  output reg [PAL_FL_THRESH_W-1:0] fk_retrain_limit;
  output reg [PAL_FL_RETRAIN_TIMER_W-1:0] fk_retrain_timeout;

  // Address fields
  localparam WORD_LSB = 2;
  localparam COUNTER_SEL_W = 6;
  localparam PAGE_LSB = WORD_LSB + COUNTER_SEL_W;
  localparam PAGE_W = PAL_FL_APB_ADDR_W - PAGE_LSB;
  localparam [PAGE_W-1:0] COUNTER_PAGE = PAL_FL_REG_COUNTERS[PAL_FL_APB_ADDR_W-1:PAGE_LSB];

  // Counter increment, up to the flits one flush drops
  localparam INC_W = PAL_FL_HELD_W;

  // Value limits
  localparam [PAL_FL_APB_DATA_W-1:0] WINDOW_MAX = PAL_FL_WINDOW_MAX;
  localparam [PAL_FL_WINDOW_W-1:0] WINDOW_MIN = 1;

  integer i;

  reg [PAL_FL_APB_DATA_W-1:0] counter[0:PAL_FL_COUNTERS-1];
  reg [PAL_FL_IRQ_W-1:0] irq_status;
  reg [PAL_FL_IRQ_W-1:0] irq_enable;

  // APB decode
  wire setup_phase;
  wire access_phase;
  wire word_aligned;
  wire global_hit;
  wire counter_hit;
  wire [COUNTER_SEL_W-1:0] counter_sel;
  reg [PAL_FL_APB_DATA_W-1:0] read_value;
  reg error_s1;

  assign setup_phase = psel & ~penable;
  assign access_phase = psel & penable & pready;
  assign word_aligned = paddr[WORD_LSB-1:0] == {WORD_LSB{1'b0}};
  assign counter_sel = paddr[WORD_LSB+:COUNTER_SEL_W];
  assign global_hit = word_aligned && (paddr <= PAL_FL_REG_RX_SEQ);
  assign counter_hit = word_aligned && (paddr[PAL_FL_APB_ADDR_W-1:PAGE_LSB] == COUNTER_PAGE) &&
      (counter_sel < PAL_FL_COUNTERS);

  // Select the read value
  always @(*) begin
    read_value = {PAL_FL_APB_DATA_W{1'b0}};
    if (counter_hit) begin
      for (i = 0; i < PAL_FL_COUNTERS; i = i + 1) begin
        if (counter_sel == i[COUNTER_SEL_W-1:0]) read_value = counter[i];
      end
    end else if (global_hit) begin
      case (paddr)
        PAL_FL_REG_STATUS: begin
          read_value[PAL_FL_STATUS_STATE_LSB+:PAL_FL_LK_W] = fk_state;
          read_value[PAL_FL_STATUS_LINK_UP_BIT] = phy_link_up;
          read_value[PAL_FL_STATUS_RETRAIN_REQ_BIT] = phy_retrain_req;
          read_value[PAL_FL_STATUS_REWINDS_LSB+:PAL_FL_THRESH_W] = fr_rewinds;
          read_value[PAL_FL_STATUS_RETRAINS_LSB+:PAL_FL_THRESH_W] = fk_retrains;
        end
        PAL_FL_REG_IRQ_STATUS: read_value[PAL_FL_IRQ_W-1:0] = irq_status;
        PAL_FL_REG_IRQ_ENABLE: read_value[PAL_FL_IRQ_W-1:0] = irq_enable;
        PAL_FL_REG_WINDOW: read_value[PAL_FL_WINDOW_W-1:0] = fk_window;
        PAL_FL_REG_REPLAY_TIMER: read_value[PAL_FL_TIMER_W-1:0] = fk_replay_timer;
        PAL_FL_REG_NAK_RETRY: read_value[PAL_FL_TIMER_W-1:0] = fk_nak_retry;
        PAL_FL_REG_ACK_BOUND: read_value[PAL_FL_TIMER_W-1:0] = fk_ack_bound;
        PAL_FL_REG_REFRESH: read_value[PAL_FL_TIMER_W-1:0] = fk_refresh;
        PAL_FL_REG_RETRAIN_THRESH: read_value[PAL_FL_THRESH_W-1:0] = fk_retrain_thresh;
        PAL_FL_REG_RETRAIN_LIMIT: read_value[PAL_FL_THRESH_W-1:0] = fk_retrain_limit;
        PAL_FL_REG_RETRAIN_TIMEOUT: read_value[PAL_FL_RETRAIN_TIMER_W-1:0] = fk_retrain_timeout;
        PAL_FL_REG_TAGS: begin
          read_value[PAL_FL_TAGS_LOCAL_LSB+:PAL_FL_TAG_W] = fk_own_tag;
          read_value[PAL_FL_TAGS_PEER_LSB+:PAL_FL_TAG_W] = fk_peer_tag;
          read_value[PAL_FL_TAGS_PEER_VALID_BIT] = fk_peer_known;
        end
        PAL_FL_REG_TX_SEQ: begin
          read_value[PAL_FL_TX_SEQ_OLDEST_LSB+:PAL_FL_SEQ_W] = fr_oldest;
          read_value[PAL_FL_TX_SEQ_NEXT_LSB+:PAL_FL_SEQ_W]   = fr_next_tx;
        end
        PAL_FL_REG_RX_SEQ: begin
          read_value[PAL_FL_RX_SEQ_EXPECTED_LSB+:PAL_FL_SEQ_W] = fq_expected;
          read_value[PAL_FL_RX_SEQ_DELIVER_LSB+:PAL_FL_SEQ_W]  = fq_deliver;
        end
        default: read_value = {PAL_FL_APB_DATA_W{1'b0}};
      endcase
    end
  end

  // Capture read data and the error in the setup phase, so the access phase
  // drives both from flops with no wait state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready   <= 1'b0;
      prdata   <= {PAL_FL_APB_DATA_W{1'b0}};
      error_s1 <= 1'b0;
    end else begin
      pready <= 1'b1;
      if (setup_phase) begin
        prdata   <= read_value;
        error_s1 <= !(global_hit || counter_hit);
      end
    end
  end

  assign pslverr = access_phase & error_s1;

  // Decode write strobes
  wire write_ok = access_phase & pwrite & ~error_s1;
  wire write_global = write_ok & global_hit;
  wire write_counter = write_ok & counter_hit;
  wire write_ctrl = write_global && (paddr == PAL_FL_REG_CTRL);

  assign fk_sw_reinit  = write_ctrl && pwdata[PAL_FL_CTRL_REINIT_BIT];
  assign fk_sw_retrain = write_ctrl && pwdata[PAL_FL_CTRL_RETRAIN_BIT];

  // Clamp the window over the whole written word
  reg [PAL_FL_WINDOW_W-1:0] window_value;

  always @(*) begin
    if (pwdata == {PAL_FL_APB_DATA_W{1'b0}}) window_value = WINDOW_MIN;
    else if (pwdata > WINDOW_MAX) window_value = WINDOW_MAX[PAL_FL_WINDOW_W-1:0];
    else window_value = pwdata[PAL_FL_WINDOW_W-1:0];
  end

  // Settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable         <= {PAL_FL_IRQ_W{1'b0}};
      fk_window          <= PAL_FL_RST_WINDOW;
      fk_replay_timer    <= PAL_FL_RST_REPLAY_TIMER;
      fk_nak_retry       <= PAL_FL_RST_NAK_RETRY;
      fk_ack_bound       <= PAL_FL_RST_ACK_BOUND;
      fk_refresh         <= PAL_FL_RST_REFRESH;
      fk_retrain_thresh  <= PAL_FL_RST_RETRAIN_THRESH;
      fk_retrain_limit   <= PAL_FL_RST_RETRAIN_LIMIT;
      fk_retrain_timeout <= PAL_FL_RST_RETRAIN_TIMEOUT;
    end else if (write_global) begin
      case (paddr)
        PAL_FL_REG_IRQ_ENABLE: irq_enable <= pwdata[PAL_FL_IRQ_W-1:0];
        PAL_FL_REG_WINDOW: fk_window <= window_value;
        PAL_FL_REG_REPLAY_TIMER: fk_replay_timer <= pwdata[PAL_FL_TIMER_W-1:0];
        PAL_FL_REG_NAK_RETRY: fk_nak_retry <= pwdata[PAL_FL_TIMER_W-1:0];
        PAL_FL_REG_ACK_BOUND: fk_ack_bound <= pwdata[PAL_FL_TIMER_W-1:0];
        PAL_FL_REG_REFRESH: fk_refresh <= pwdata[PAL_FL_TIMER_W-1:0];
        PAL_FL_REG_RETRAIN_THRESH: fk_retrain_thresh <= pwdata[PAL_FL_THRESH_W-1:0];
        PAL_FL_REG_RETRAIN_LIMIT: fk_retrain_limit <= pwdata[PAL_FL_THRESH_W-1:0];
        PAL_FL_REG_RETRAIN_TIMEOUT: fk_retrain_timeout <= pwdata[PAL_FL_RETRAIN_TIMER_W-1:0];
        default: ;
      endcase
    end
  end

  // Form counter increments
  wire [INC_W-1:0] tx_lost;
  wire [INC_W-1:0] rx_lost;
  reg  [INC_W-1:0] increment[0:PAL_FL_COUNTERS-1];

  assign tx_lost = fk_flush ? {1'b0, fr_unacked} + {{(INC_W - BUFFERED_W) {1'b0}}, ft_buffered} :
      {INC_W{1'b0}};
  assign rx_lost = fk_flush ? fq_held : {INC_W{1'b0}};

  always @(*) begin
    for (i = 0; i < PAL_FL_COUNTERS; i = i + 1) increment[i] = {INC_W{1'b0}};
    increment[PAL_FL_CNT_CORR_BYTES]   = {{(INC_W - PAL_FL_CORR_W) {1'b0}}, fd_ev_corr_bytes};
    increment[PAL_FL_CNT_CORR_FLITS]   = {{(INC_W - 1) {1'b0}}, fd_ev_corr_flit};
    increment[PAL_FL_CNT_UNCORR]       = {{(INC_W - 1) {1'b0}}, fd_ev_uncorr};
    increment[PAL_FL_CNT_CRC_ERR]      = {{(INC_W - 1) {1'b0}}, fd_ev_crc_err};
    increment[PAL_FL_CNT_HDR_ERR]      = {{(INC_W - 1) {1'b0}}, fd_ev_hdr_err};
    increment[PAL_FL_CNT_CUT]          = {{(INC_W - 1) {1'b0}}, fd_ev_cut};
    increment[PAL_FL_CNT_DUP]          = {{(INC_W - 1) {1'b0}}, fq_ev_dup};
    increment[PAL_FL_CNT_SNAK_SENT]    = {{(INC_W - 1) {1'b0}}, fe_ev_snak_sent};
    increment[PAL_FL_CNT_GNAK_SENT]    = {{(INC_W - 1) {1'b0}}, fe_ev_gnak_sent};
    increment[PAL_FL_CNT_SNAK_RCVD]    = {{(INC_W - 1) {1'b0}}, fr_ev_snak_rcvd};
    increment[PAL_FL_CNT_GNAK_RCVD]    = {{(INC_W - 1) {1'b0}}, fr_ev_gnak_rcvd};
    increment[PAL_FL_CNT_REPLAYED]     = {{(INC_W - 1) {1'b0}}, fe_ev_replayed};
    increment[PAL_FL_CNT_TIMER_REWIND] = {{(INC_W - 1) {1'b0}}, fr_ev_timer_rewind};
    increment[PAL_FL_CNT_RETRAIN]      = {{(INC_W - 1) {1'b0}}, fk_retrain_start};
    increment[PAL_FL_CNT_TX_LOST]      = tx_lost;
    increment[PAL_FL_CNT_RX_LOST]      = rx_lost;
    increment[PAL_FL_CNT_FRAMING]      = {{(INC_W - 1) {1'b0}}, ft_ev_framing};
  end

  // Count events. A write clears but keeps an increment of the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < PAL_FL_COUNTERS; i = i + 1) counter[i] <= {PAL_FL_APB_DATA_W{1'b0}};
    end else begin
      for (i = 0; i < PAL_FL_COUNTERS; i = i + 1) begin
        if (write_counter && (counter_sel == i[COUNTER_SEL_W-1:0]))
          counter[i] <= {{(PAL_FL_APB_DATA_W - INC_W) {1'b0}}, increment[i]};
        else counter[i] <= counter[i] + {{(PAL_FL_APB_DATA_W - INC_W) {1'b0}}, increment[i]};
      end
    end
  end

  // Set interrupt status. A hardware set wins over a clear in the same cycle.
  wire [PAL_FL_IRQ_W-1:0] irq_set;
  wire [PAL_FL_IRQ_W-1:0] irq_clear;
  wire [PAL_FL_IRQ_W-1:0] irq_status_next;
  wire [PAL_FL_IRQ_W-1:0] irq_enable_next;

  assign irq_set[PAL_FL_IRQ_FAILED_BIT] = fk_evt_failed;
  assign irq_set[PAL_FL_IRQ_LOST_BIT] = (tx_lost != {INC_W{1'b0}}) || (rx_lost != {INC_W{1'b0}});
  assign irq_set[PAL_FL_IRQ_FRAMING_BIT] = ft_ev_framing;
  assign irq_clear = (write_global && (paddr == PAL_FL_REG_IRQ_STATUS)) ?
      pwdata[PAL_FL_IRQ_W-1:0] : {PAL_FL_IRQ_W{1'b0}};
  assign irq_status_next = (irq_status & ~irq_clear) | irq_set;
  assign irq_enable_next = (write_global && (paddr == PAL_FL_REG_IRQ_ENABLE)) ?
      pwdata[PAL_FL_IRQ_W-1:0] : irq_enable;

  // Drive irq from a flop that follows status and enable in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {PAL_FL_IRQ_W{1'b0}};
      irq <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq <= |(irq_status_next & irq_enable_next);
    end
  end

endmodule
