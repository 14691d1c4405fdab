// Link registers, counters and interrupt

module pal_lnk_regs (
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
    lk_state,
    phy_link_up,
    phy_retrain_req,
    rp_flush_busy,
    lk_rewinds,
    lk_retrains,
    lk_own_tag,
    lk_peer_tag,
    lk_peer_known,
    lk_evt_failed,
    lk_evt_retrain,
    lk_evt_link_down,
    lk_evt_peer_init,
    lk_init_entry,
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
    lk_sw_reinit,
    lk_sw_retrain,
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
    lk_cfg_refresh,
    lk_cfg_retrain_limit,
    lk_cfg_retrain_timeout
);

  `include "pal_params.vh"
  `include "pal_regs.vh"

  localparam LOST_W = 3;

  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PAL_APB_ADDR_W-1:0] paddr;
  input wire [PAL_APB_DATA_W-1:0] pwdata;
  output reg [PAL_APB_DATA_W-1:0] prdata;
  output reg pready;
  output wire pslverr;
  output wire irq;

  // Status
  input wire [PAL_LK_W-1:0] lk_state;
  input wire phy_link_up;
  input wire phy_retrain_req;
  input wire rp_flush_busy;
  input wire [PAL_THRESH_W-1:0] lk_rewinds;
  input wire [PAL_THRESH_W-1:0] lk_retrains;
  input wire [PAL_TAG_W-1:0] lk_own_tag;
  input wire [PAL_TAG_W-1:0] lk_peer_tag;
  input wire lk_peer_known;

  // Link events
  input wire lk_evt_failed;
  input wire lk_evt_retrain;
  input wire lk_evt_link_down;
  input wire lk_evt_peer_init;
  input wire lk_init_entry;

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

  // Software requests to link control
  output reg lk_sw_reinit;
  output reg lk_sw_retrain;

  // Configuration
  output wire [PAL_CLASSES*PAL_COUNT_W-1:0] lk_cfg_min;
  output wire [PAL_CLASSES*PAL_ALPHA_W-1:0] lk_cfg_alpha;
  output wire [PAL_CLASSES*PAL_COUNT_W-1:0] lk_cfg_cap;
  output wire [PAL_CLASSES*PAL_QUANTUM_W-1:0] lk_cfg_quantum;
  output wire [PAL_CLASSES*PAL_ALLOC_W-1:0] lk_cfg_rx_alloc;
  output wire [PAL_CLASSES*PAL_ALLOC_W-1:0] lk_cfg_credit_limit;
  output reg [PAL_COUNT_W-1:0] lk_cfg_be_max;
  output reg [PAL_WINDOW_W-1:0] lk_cfg_window;
  output reg [PAL_TIMER_W-1:0] lk_cfg_replay_timer;
  output reg [PAL_THRESH_W-1:0] lk_cfg_replay_thresh;
  output reg [PAL_TIMER_W-1:0] lk_cfg_coal_bound;
  output reg [PAL_TIMER_W-1:0] lk_cfg_refresh;
  output reg [PAL_THRESH_W-1:0] lk_cfg_retrain_limit;
  output reg [PAL_RETRAIN_TIMER_W-1:0] lk_cfg_retrain_timeout;

  // Address fields
  localparam WORD_LSB = 2;
  localparam CLASS_LSB = WORD_LSB;
  localparam ARRAY_LSB = CLASS_LSB + PAL_CLASS_W;
  localparam ARRAY_W = PAL_APB_ADDR_W - ARRAY_LSB;
  localparam COUNTER_SEL_W = PAL_CLASS_W + 1;

  // TAGS fields
  localparam TAGS_OWN_LSB = 0;
  localparam TAGS_PEER_LSB = 16;
  localparam TAGS_PEER_VALID_BIT = 31;

  // Counter increment, up to the lost cells of one cycle
  localparam INC_W = LOST_W + 1;

  // Value limits
  localparam [PAL_APB_DATA_W-1:0] WINDOW_MAX = PAL_WINDOW_MAX;
  localparam [PAL_APB_DATA_W-1:0] CELL_MAX = PAL_TX_CELLS;
  localparam [PAL_APB_DATA_W-1:0] ALLOC_MAX = PAL_RX_CELLS;
  localparam [PAL_COUNT_W-1:0] BE_MAX_MIN = 1;
  localparam [PAL_WINDOW_W-1:0] WINDOW_MIN = 1;
  localparam [PAL_QUANTUM_W-1:0] QUANTUM_MIN = 1;

  // Array bases
  localparam [ARRAY_W-1:0] ARRAY_MIN = PAL_REG_MIN[PAL_APB_ADDR_W-1:ARRAY_LSB];
  localparam [ARRAY_W-1:0] ARRAY_ALPHA = PAL_REG_ALPHA[PAL_APB_ADDR_W-1:ARRAY_LSB];
  localparam [ARRAY_W-1:0] ARRAY_CAP = PAL_REG_CREDIT_CAP[PAL_APB_ADDR_W-1:ARRAY_LSB];
  localparam [ARRAY_W-1:0] ARRAY_QUANTUM = PAL_REG_QUANTUM[PAL_APB_ADDR_W-1:ARRAY_LSB];
  localparam [ARRAY_W-1:0] ARRAY_RX_ALLOC = PAL_REG_RX_ALLOC[PAL_APB_ADDR_W-1:ARRAY_LSB];
  localparam [ARRAY_W-1:0] ARRAY_CREDIT_LIMIT = PAL_REG_CREDIT_LIMIT[PAL_APB_ADDR_W-1:ARRAY_LSB];
  localparam [ARRAY_W-1:0] ARRAY_COUNTERS = PAL_REG_COUNTERS[PAL_APB_ADDR_W-1:ARRAY_LSB];
  localparam [ARRAY_W-1:0] ARRAY_COUNTERS_HI = ARRAY_COUNTERS + 1'b1;

  integer i;

  // Per-class registers
  reg [PAL_COUNT_W-1:0] min_reg[0:PAL_CLASSES-1];
  reg [PAL_ALPHA_W-1:0] alpha_reg[0:PAL_CLASSES-1];
  reg [PAL_COUNT_W-1:0] cap_reg[0:PAL_CLASSES-1];
  reg [PAL_QUANTUM_W-1:0] quantum_reg[0:PAL_CLASSES-1];
  reg [PAL_ALLOC_W-1:0] rx_alloc_reg[0:PAL_CLASSES-1];
  reg [PAL_ALLOC_W-1:0] credit_limit_reg[0:PAL_CLASSES-1];
  reg [PAL_ALLOC_W-1:0] rx_alloc_copy[0:PAL_CLASSES-1];
  reg [PAL_ALLOC_W-1:0] credit_limit_copy[0:PAL_CLASSES-1];
  reg [PAL_ALLOC_W-1:0] rx_alloc_sum;

  // Counters and interrupt
  reg [PAL_APB_DATA_W-1:0] counter[0:PAL_COUNTERS-1];
  reg [PAL_IRQ_W-1:0] irq_status;
  reg [PAL_IRQ_W-1:0] irq_enable;

  // APB decode
  wire setup_phase;
  wire access_phase;
  wire [ARRAY_W-1:0] array_sel;
  wire [PAL_CLASS_W-1:0] class_sel;
  wire word_aligned;
  wire global_hit;
  wire array_hit;
  wire counter_hit;
  wire [COUNTER_SEL_W-1:0] counter_sel;
  reg [PAL_APB_DATA_W-1:0] read_value;
  wire rx_alloc_refused;
  wire [PAL_ALLOC_W:0] rx_alloc_new_sum;
  reg error_s1;

  assign setup_phase = psel & ~penable;
  assign access_phase = psel & penable & pready;
  assign array_sel = paddr[PAL_APB_ADDR_W-1:ARRAY_LSB];
  assign class_sel = paddr[CLASS_LSB+:PAL_CLASS_W];
  assign word_aligned = paddr[WORD_LSB-1:0] == {WORD_LSB{1'b0}};
  assign counter_sel = paddr[WORD_LSB+:COUNTER_SEL_W];

  assign global_hit = (paddr <= PAL_REG_TAGS) && word_aligned;
  assign array_hit = word_aligned && ((array_sel == ARRAY_MIN) || (array_sel == ARRAY_ALPHA) ||
                                      (array_sel == ARRAY_CAP) || (array_sel == ARRAY_QUANTUM) ||
                                      (array_sel == ARRAY_RX_ALLOC) ||
                                      (array_sel == ARRAY_CREDIT_LIMIT));
  assign counter_hit = word_aligned && ((array_sel == ARRAY_COUNTERS) ||
                                        (array_sel == ARRAY_COUNTERS_HI)) &&
      (counter_sel < PAL_COUNTERS);

  // Refuse an allocation that would take the sum past the receive store
  assign rx_alloc_new_sum = {1'b0, rx_alloc_sum} - {1'b0, rx_alloc_reg[class_sel]} +
      {1'b0, pwdata[PAL_ALLOC_W-1:0]};
  assign rx_alloc_refused = pwrite && array_hit && (array_sel == ARRAY_RX_ALLOC) &&
      ((pwdata > ALLOC_MAX) || (rx_alloc_new_sum > ALLOC_MAX[PAL_ALLOC_W:0]));

  // Select the read value
  always @(*) begin
    read_value = {PAL_APB_DATA_W{1'b0}};
    if (counter_hit) begin
      for (i = 0; i < PAL_COUNTERS; i = i + 1) begin
        if (counter_sel == i[COUNTER_SEL_W-1:0]) read_value = counter[i];
      end
    end else if (array_hit) begin
      case (array_sel)
        ARRAY_MIN: read_value[PAL_COUNT_W-1:0] = min_reg[class_sel];
        ARRAY_ALPHA: read_value[PAL_ALPHA_W-1:0] = alpha_reg[class_sel];
        ARRAY_CAP: read_value[PAL_COUNT_W-1:0] = cap_reg[class_sel];
        ARRAY_QUANTUM: read_value[PAL_QUANTUM_W-1:0] = quantum_reg[class_sel];
        ARRAY_RX_ALLOC: read_value[PAL_ALLOC_W-1:0] = rx_alloc_reg[class_sel];
        default: read_value[PAL_ALLOC_W-1:0] = credit_limit_reg[class_sel];
      endcase
    end else if (global_hit) begin
      case (paddr)
        PAL_REG_STATUS: begin
          read_value[PAL_STATUS_STATE_LSB+:PAL_LK_W] = lk_state;
          read_value[PAL_STATUS_LINK_UP_BIT] = phy_link_up;
          read_value[PAL_STATUS_RETRAIN_REQ_BIT] = phy_retrain_req;
          read_value[PAL_STATUS_FLUSH_BIT] = rp_flush_busy;
          read_value[PAL_STATUS_REWINDS_LSB+:PAL_THRESH_W] = lk_rewinds;
          read_value[PAL_STATUS_RETRAINS_LSB+:PAL_THRESH_W] = lk_retrains;
        end
        PAL_REG_IRQ_STATUS: read_value[PAL_IRQ_W-1:0] = irq_status;
        PAL_REG_IRQ_ENABLE: read_value[PAL_IRQ_W-1:0] = irq_enable;
        PAL_REG_BE_MAX: read_value[PAL_COUNT_W-1:0] = lk_cfg_be_max;
        PAL_REG_WINDOW: read_value[PAL_WINDOW_W-1:0] = lk_cfg_window;
        PAL_REG_REPLAY_TIMER: read_value[PAL_TIMER_W-1:0] = lk_cfg_replay_timer;
        PAL_REG_COAL_BOUND: read_value[PAL_TIMER_W-1:0] = lk_cfg_coal_bound;
        PAL_REG_REFRESH: read_value[PAL_TIMER_W-1:0] = lk_cfg_refresh;
        PAL_REG_REPLAY_THRESH: read_value[PAL_THRESH_W-1:0] = lk_cfg_replay_thresh;
        PAL_REG_RETRAIN_LIMIT: read_value[PAL_THRESH_W-1:0] = lk_cfg_retrain_limit;
        PAL_REG_RETRAIN_TIMEOUT: read_value[PAL_RETRAIN_TIMER_W-1:0] = lk_cfg_retrain_timeout;
        PAL_REG_TAGS: begin
          read_value[TAGS_OWN_LSB+:PAL_TAG_W]  = lk_own_tag;
          read_value[TAGS_PEER_LSB+:PAL_TAG_W] = lk_peer_tag;
          read_value[TAGS_PEER_VALID_BIT]      = lk_peer_known;
        end
        default: read_value = {PAL_APB_DATA_W{1'b0}};
      endcase
    end
  end

  // Capture read data and the error in the setup phase, so the access phase
  // drives both from flops with no wait state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready   <= 1'b0;
      prdata   <= {PAL_APB_DATA_W{1'b0}};
      error_s1 <= 1'b0;
    end else begin
      pready <= 1'b1;
      if (setup_phase) begin
        prdata   <= read_value;
        error_s1 <= !(global_hit || array_hit || counter_hit) || rx_alloc_refused;
      end
    end
  end

  assign pslverr = access_phase & error_s1;

  // Decode write strobes
  wire write_ok = access_phase & pwrite & ~error_s1;
  wire write_global = write_ok & global_hit;
  wire write_array = write_ok & array_hit;
  wire write_counter = write_ok & counter_hit;

  // Clamp out-of-range values
  reg [PAL_COUNT_W-1:0] be_max_value;
  reg [PAL_WINDOW_W-1:0] window_value;
  reg [PAL_COUNT_W-1:0] min_value;
  reg [PAL_QUANTUM_W-1:0] quantum_value;
  reg [PAL_ALLOC_W-1:0] credit_limit_value;

  always @(*) begin
    if (pwdata == {PAL_APB_DATA_W{1'b0}}) be_max_value = BE_MAX_MIN;
    else if (pwdata > CELL_MAX) be_max_value = CELL_MAX[PAL_COUNT_W-1:0];
    else be_max_value = pwdata[PAL_COUNT_W-1:0];

    if (pwdata == {PAL_APB_DATA_W{1'b0}}) window_value = WINDOW_MIN;
    else if (pwdata > WINDOW_MAX) window_value = WINDOW_MAX[PAL_WINDOW_W-1:0];
    else window_value = pwdata[PAL_WINDOW_W-1:0];

    if (pwdata > CELL_MAX) min_value = CELL_MAX[PAL_COUNT_W-1:0];
    else min_value = pwdata[PAL_COUNT_W-1:0];

    if (pwdata[PAL_QUANTUM_W-1:0] == {PAL_QUANTUM_W{1'b0}}) quantum_value = QUANTUM_MIN;
    else quantum_value = pwdata[PAL_QUANTUM_W-1:0];

    if (pwdata > ALLOC_MAX) credit_limit_value = ALLOC_MAX[PAL_ALLOC_W-1:0];
    else credit_limit_value = pwdata[PAL_ALLOC_W-1:0];
  end

  // Global registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_cfg_be_max          <= PAL_RST_BE_MAX;
      lk_cfg_window          <= PAL_RST_WINDOW;
      lk_cfg_replay_timer    <= PAL_RST_REPLAY_TIMER;
      lk_cfg_coal_bound      <= PAL_RST_COAL_BOUND;
      lk_cfg_refresh         <= PAL_RST_REFRESH;
      lk_cfg_replay_thresh   <= PAL_RST_REPLAY_THRESH;
      lk_cfg_retrain_limit   <= PAL_RST_RETRAIN_LIMIT;
      lk_cfg_retrain_timeout <= PAL_RST_RETRAIN_TIMEOUT;
      irq_enable             <= {PAL_IRQ_W{1'b0}};
      lk_sw_reinit           <= 1'b0;
      lk_sw_retrain          <= 1'b0;
    end else begin
      lk_sw_reinit  <= write_global && (paddr == PAL_REG_CTRL) && pwdata[PAL_CTRL_REINIT_BIT];
      lk_sw_retrain <= write_global && (paddr == PAL_REG_CTRL) && pwdata[PAL_CTRL_RETRAIN_BIT];
      if (write_global) begin
        case (paddr)
          PAL_REG_IRQ_ENABLE: irq_enable <= pwdata[PAL_IRQ_W-1:0];
          PAL_REG_BE_MAX: lk_cfg_be_max <= be_max_value;
          PAL_REG_WINDOW: lk_cfg_window <= window_value;
          PAL_REG_REPLAY_TIMER: lk_cfg_replay_timer <= pwdata[PAL_TIMER_W-1:0];
          PAL_REG_COAL_BOUND: lk_cfg_coal_bound <= pwdata[PAL_TIMER_W-1:0];
          PAL_REG_REFRESH: lk_cfg_refresh <= pwdata[PAL_TIMER_W-1:0];
          PAL_REG_REPLAY_THRESH: lk_cfg_replay_thresh <= pwdata[PAL_THRESH_W-1:0];
          PAL_REG_RETRAIN_LIMIT: lk_cfg_retrain_limit <= pwdata[PAL_THRESH_W-1:0];
          PAL_REG_RETRAIN_TIMEOUT: lk_cfg_retrain_timeout <= pwdata[PAL_RETRAIN_TIMER_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // Per-class registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < PAL_CLASSES; i = i + 1) begin
        min_reg[i]          <= PAL_RST_MIN;
        alpha_reg[i]        <= PAL_RST_ALPHA;
        cap_reg[i]          <= PAL_RST_CREDIT_CAP;
        quantum_reg[i]      <= PAL_RST_QUANTUM;
        rx_alloc_reg[i]     <= PAL_RST_RX_ALLOC;
        credit_limit_reg[i] <= PAL_RST_CREDIT_LIMIT;
      end
      rx_alloc_sum <= ALLOC_MAX[PAL_ALLOC_W-1:0];
    end else if (write_array) begin
      case (array_sel)
        ARRAY_MIN:     min_reg[class_sel] <= min_value;
        ARRAY_ALPHA:   alpha_reg[class_sel] <= pwdata[PAL_ALPHA_W-1:0];
        ARRAY_CAP:     cap_reg[class_sel] <= pwdata[PAL_COUNT_W-1:0];
        ARRAY_QUANTUM: quantum_reg[class_sel] <= quantum_value;
        ARRAY_RX_ALLOC: begin
          rx_alloc_reg[class_sel] <= pwdata[PAL_ALLOC_W-1:0];
          rx_alloc_sum            <= rx_alloc_new_sum[PAL_ALLOC_W-1:0];
        end
        default:       credit_limit_reg[class_sel] <= credit_limit_value;
      endcase
    end
  end

  // Sample the link credit partition on entry to INIT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < PAL_CLASSES; i = i + 1) begin
        rx_alloc_copy[i]     <= PAL_RST_RX_ALLOC;
        credit_limit_copy[i] <= PAL_RST_CREDIT_LIMIT;
      end
    end else if (lk_init_entry) begin
      for (i = 0; i < PAL_CLASSES; i = i + 1) begin
        rx_alloc_copy[i]     <= rx_alloc_reg[i];
        credit_limit_copy[i] <= credit_limit_reg[i];
      end
    end
  end

  // Flatten per-class buses
  genvar c;
  generate
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin : g_class
      assign lk_cfg_min[c*PAL_COUNT_W+:PAL_COUNT_W]          = min_reg[c];
      assign lk_cfg_alpha[c*PAL_ALPHA_W+:PAL_ALPHA_W]        = alpha_reg[c];
      assign lk_cfg_cap[c*PAL_COUNT_W+:PAL_COUNT_W]          = cap_reg[c];
      assign lk_cfg_quantum[c*PAL_QUANTUM_W+:PAL_QUANTUM_W]  = quantum_reg[c];
      assign lk_cfg_rx_alloc[c*PAL_ALLOC_W+:PAL_ALLOC_W]     = rx_alloc_copy[c];
      assign lk_cfg_credit_limit[c*PAL_ALLOC_W+:PAL_ALLOC_W] = credit_limit_copy[c];
    end
  endgenerate

  // Form counter increments
  reg [INC_W-1:0] increment[0:PAL_COUNTERS-1];

  always @(*) begin
    for (i = 0; i < PAL_COUNTERS; i = i + 1) increment[i] = {INC_W{1'b0}};
    increment[PAL_CNT_CRC_ERR]      = {{(INC_W - 1) {1'b0}}, rc_crc_err};
    increment[PAL_CNT_SEQ_ERR]      = {{(INC_W - 1) {1'b0}}, rc_seq_err};
    increment[PAL_CNT_HDR_ERR]      = {{(INC_W - 1) {1'b0}}, rc_hdr_err};
    increment[PAL_CNT_DUP]          = {{(INC_W - 1) {1'b0}}, rc_dup};
    increment[PAL_CNT_NAK_SENT]     = {{(INC_W - 1) {1'b0}}, pk_nak_sent};
    increment[PAL_CNT_NAK_RCVD]     = {{(INC_W - 1) {1'b0}}, rc_nak_rcvd};
    increment[PAL_CNT_REWIND]       = {{(INC_W - 1) {1'b0}}, rp_rewind};
    increment[PAL_CNT_TIMER_REPLAY] = {{(INC_W - 1) {1'b0}}, rp_timer_replay};
    increment[PAL_CNT_RETRAIN]      = {{(INC_W - 1) {1'b0}}, lk_evt_retrain};
    increment[PAL_CNT_FLIT_SENT]    = {{(INC_W - 1) {1'b0}}, pk_flit_sent};
    increment[PAL_CNT_FLIT_RCVD]    = {{(INC_W - 1) {1'b0}}, rc_flit_rcvd};
    increment[PAL_CNT_BE_DROP]      = {{(INC_W - 1) {1'b0}}, adm_be_drop};
    increment[PAL_CNT_OVERSIZE]     = {{(INC_W - 1) {1'b0}}, adm_oversize};
    increment[PAL_CNT_CREDIT_ERR]   = {{(INC_W - 1) {1'b0}}, adm_credit_err};
    increment[PAL_CNT_LOST_CELLS]   = {1'b0, rp_lost_cnt} + {{(INC_W - 1) {1'b0}}, pk_lost};
  end

  // Count events. A write clears but keeps an increment of the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < PAL_COUNTERS; i = i + 1) counter[i] <= {PAL_APB_DATA_W{1'b0}};
    end else begin
      for (i = 0; i < PAL_COUNTERS; i = i + 1) begin
        if (write_counter && (counter_sel == i[COUNTER_SEL_W-1:0]))
          counter[i] <= {{(PAL_APB_DATA_W - INC_W) {1'b0}}, increment[i]};
        else counter[i] <= counter[i] + {{(PAL_APB_DATA_W - INC_W) {1'b0}}, increment[i]};
      end
    end
  end

  // Set interrupt status. A hardware set wins over a clear in the same cycle.
  wire [PAL_IRQ_W-1:0] irq_set;
  wire [PAL_IRQ_W-1:0] irq_clear;

  assign irq_set[PAL_IRQ_FAILED_BIT] = lk_evt_failed;
  assign irq_set[PAL_IRQ_LINK_DOWN_BIT] = lk_evt_link_down;
  assign irq_set[PAL_IRQ_PEER_INIT_BIT] = lk_evt_peer_init;
  assign irq_set[PAL_IRQ_CREDIT_ERR_BIT] = adm_credit_err;
  assign irq_set[PAL_IRQ_LOST_BIT] = pk_lost || (rp_lost_cnt != {LOST_W{1'b0}});
  assign irq_clear = (write_global && (paddr == PAL_REG_IRQ_STATUS)) ?
      pwdata[PAL_IRQ_W-1:0] : {PAL_IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_status <= {PAL_IRQ_W{1'b0}};
    else irq_status <= (irq_status & ~irq_clear) | irq_set;
  end

  assign irq = |(irq_status & irq_enable);

endmodule
