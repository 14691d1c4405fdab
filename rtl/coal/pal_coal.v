// Credit and ack coalescer

module pal_coal (
    clk,
    rst_n,
    rc_ack_local,
    rc_nak_req,
    rc_dup,
    rc_cred_valid,
    rc_cred_field,
    rb_release_valid,
    rb_release_class,
    pk_sent_valid,
    pk_sent_class,
    pk_sent_cells,
    pk_fields_take,
    phy_tx_flit_start,
    phy_link_up,
    lk_state,
    lk_flush,
    lk_cfg_credit_limit,
    lk_cfg_coal_bound,
    lk_cfg_refresh,
    co_ack_seq,
    co_nak,
    co_cred0,
    co_cred1,
    co_ctrl_req,
    co_ctrl_more,
    co_credit_avail,
    co_ledger_sent,
    co_ledger_rcvd
);

  `include "pal_params.vh"
  `include "pal_flit.vh"

  localparam COUNT_W = 3;
  localparam CRED_FIELD_W = 2 * PAL_CRED_ENTRY_W;

  input wire clk;
  input wire rst_n;

  // Receive checker and receive buffer
  input wire [PAL_SEQ_W-1:0] rc_ack_local;
  input wire rc_nak_req;
  input wire rc_dup;
  input wire rc_cred_valid;
  input wire [CRED_FIELD_W-1:0] rc_cred_field;
  input wire rb_release_valid;
  input wire [PAL_CLASS_W-1:0] rb_release_class;

  // Packer
  input wire pk_sent_valid;
  input wire [PAL_CLASS_W-1:0] pk_sent_class;
  input wire [COUNT_W-1:0] pk_sent_cells;
  input wire pk_fields_take;

  // PHY and link control, configuration
  input wire phy_tx_flit_start;
  input wire phy_link_up;
  input wire [PAL_LK_W-1:0] lk_state;
  input wire lk_flush;
  input wire [PAL_CLASSES*PAL_ALLOC_W-1:0] lk_cfg_credit_limit;
  input wire [PAL_TIMER_W-1:0] lk_cfg_coal_bound;
  input wire [PAL_TIMER_W-1:0] lk_cfg_refresh;

  // Fields for the next flit and the far-end ledger
  output reg [PAL_SEQ_W-1:0] co_ack_seq;
  output reg co_nak;
  output reg [PAL_CRED_ENTRY_W-1:0] co_cred0;
  output reg [PAL_CRED_ENTRY_W-1:0] co_cred1;
  output reg co_ctrl_req;
  output reg co_ctrl_more;
  output reg [PAL_CLASSES*PAL_TOTAL_W-1:0] co_credit_avail;
  output wire [PAL_CLASSES*PAL_TOTAL_W-1:0] co_ledger_sent;
  output wire [PAL_CLASSES*PAL_TOTAL_W-1:0] co_ledger_rcvd;

  localparam TW = PAL_TOTAL_W;
  localparam NC = PAL_CLASSES;
  localparam [PAL_SEQ_W-1:0] NO_ACK = {PAL_SEQ_W{1'b1}};
  localparam [PAL_TIMER_W-1:0] TIMER_MAX = {PAL_TIMER_W{1'b1}};
  localparam WAIT_W = NC * PAL_TIMER_W;
  localparam [PAL_CRED_ENTRY_W-1:0] ENTRY_VALID = 1 << PAL_CRED_VALID_BIT;
  localparam [PAL_CRED_ENTRY_W-1:0] ENTRY0_RST = ENTRY_VALID;
  localparam [PAL_CRED_ENTRY_W-1:0] ENTRY1_RST = ENTRY_VALID | (1 << PAL_CRED_CLASS_LSB);

  // Released totals and the last value sent
  reg     [      NC*TW-1:0] total;
  reg     [      NC*TW-1:0] sent;
  reg     [         NC-1:0] pending;

  // Bit j*NC+i is set when class j became pending before class i
  reg     [      NC*NC-1:0] older;
  reg     [PAL_CLASS_W-1:0] rotate;

  reg     [  PAL_SEQ_W-1:0] ack_sent;
  reg     [PAL_TIMER_W-1:0] coal_count;
  reg     [PAL_TIMER_W-1:0] refresh_count;

  // Cycles each total has waited since it changed or was last carried
  reg     [     WAIT_W-1:0] class_wait;

  // Far-end ledger
  reg     [      NC*TW-1:0] ledger_sent;
  reg     [      NC*TW-1:0] ledger_rcvd;

  // Fields bound to the header in the beat stage
  reg                       bound;
  reg                       flush_q;
  reg     [  PAL_SEQ_W-1:0] bound_ack;
  reg                       bound_nak;
  reg                       bound_dup;
  reg     [PAL_CLASS_W-1:0] bound0_class;
  reg     [         TW-1:0] bound0_total;
  reg     [PAL_CLASS_W-1:0] bound1_class;
  reg     [         TW-1:0] bound1_total;

  reg     [      NC*TW-1:0] total_next;
  reg     [      NC*TW-1:0] sent_next;
  reg     [         NC-1:0] pending_next;
  reg     [         NC-1:0] newly;
  reg     [      NC*NC-1:0] older_next;
  reg     [         NC-1:0] oldest;
  reg     [         NC-1:0] candidate;
  wire    [PAL_CLASS_W-1:0] oldest_class;
  wire                      oldest_found;
  wire    [PAL_CLASS_W-1:0] rotate_next;
  wire    [PAL_CLASS_W-1:0] rotate_after;
  wire    [PAL_CLASS_W-1:0] cred1_class;

  wire    [PAL_CLASS_W-1:0] take0_class;
  wire    [         TW-1:0] take0_total;
  wire    [PAL_CLASS_W-1:0] take1_class;
  wire    [         TW-1:0] take1_total;

  wire                      entry0_valid;
  wire    [PAL_CLASS_W-1:0] entry0_class;
  wire    [         TW-1:0] entry0_total;
  wire                      entry1_valid;
  wire    [PAL_CLASS_W-1:0] entry1_class;
  wire    [         TW-1:0] entry1_total;

  wire                      take;
  wire                      active;
  wire                      ack_news;
  wire                      ack_news_next;
  reg     [     WAIT_W-1:0] class_wait_next;
  reg     [PAL_TIMER_W-1:0] wait_now;
  reg     [         NC-1:0] carried;
  reg     [         NC-1:0] class_due;
  reg                       due_one;
  reg                       due_two;
  reg                       dup_owed;
  wire                      dup_owed_next;
  wire    [  PAL_SEQ_W-1:0] ack_sent_next;
  wire                      nak_next;
  wire    [PAL_TIMER_W-1:0] coal_count_next;
  wire    [PAL_TIMER_W-1:0] refresh_count_next;
  reg     [      NC*TW-1:0] ledger_sent_next;
  reg     [      NC*TW-1:0] ledger_rcvd_next;
  reg     [      NC*TW-1:0] avail_next;
  reg     [         TW-1:0] outstanding;
  reg     [           TW:0] headroom;

  integer                   c;
  integer                   j;

  assign take0_class  = bound0_class;
  assign take0_total  = bound0_total;
  assign take1_class  = bound1_class;
  assign take1_total  = bound1_total;

  // Take the bound fields at the edge at which the PHY accepts the header
  // beat, which the packer drives in the cycle after it binds them. A header
  // bound in a flush cycle carries the state from before the flush, so it
  // takes nothing.
  assign take         = bound && !flush_q && phy_tx_flit_start && phy_link_up;

  assign entry0_valid = rc_cred_valid & rc_cred_field[PAL_CRED_VALID_BIT];
  assign entry0_class = rc_cred_field[PAL_CRED_CLASS_LSB+:PAL_CLASS_W];
  assign entry0_total = rc_cred_field[PAL_CRED_TOTAL_LSB+:TW];
  assign entry1_valid = rc_cred_valid & rc_cred_field[PAL_CRED_ENTRY_W+PAL_CRED_VALID_BIT];
  assign entry1_class = rc_cred_field[PAL_CRED_ENTRY_W+PAL_CRED_CLASS_LSB+:PAL_CLASS_W];
  assign entry1_total = rc_cred_field[PAL_CRED_ENTRY_W+PAL_CRED_TOTAL_LSB+:TW];

  // Count releases and record what each take carried
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      carried[c] = take &&
          (take0_class == c[PAL_CLASS_W-1:0] || take1_class == c[PAL_CLASS_W-1:0]);
      if (lk_flush) begin
        total_next[c*TW+:TW] = {TW{1'b0}};
        sent_next[c*TW+:TW]  = {TW{1'b0}};
      end else begin
        total_next[c*TW+:TW] = total[c*TW+:TW] +
            {{(TW - 1) {1'b0}}, rb_release_valid && rb_release_class == c[PAL_CLASS_W-1:0]};
        if (take && take1_class == c[PAL_CLASS_W-1:0]) sent_next[c*TW+:TW] = take1_total;
        else if (take && take0_class == c[PAL_CLASS_W-1:0])
          sent_next[c*TW+:TW] = take0_total;
        else sent_next[c*TW+:TW] = sent[c*TW+:TW];
      end
      pending_next[c] = total_next[c*TW+:TW] != sent_next[c*TW+:TW];
      newly[c] = pending_next[c] & (~pending[c] | carried[c]);
    end
  end

  // Order classes by age. A class that becomes pending, or stays pending
  // past a flit that carried it, is the youngest.
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      for (j = 0; j < NC; j = j + 1) begin
        if (j == c) older_next[j*NC+c] = 1'b0;
        else if (newly[c] && newly[j]) older_next[j*NC+c] = (j < c);
        else if (newly[c]) older_next[j*NC+c] = 1'b1;
        else if (newly[j]) older_next[j*NC+c] = 1'b0;
        else older_next[j*NC+c] = older[j*NC+c];
      end
    end
  end

  // Pick the oldest pending class other than the one entry 0 carries
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      candidate[c] = pending_next[c] && (c[PAL_CLASS_W-1:0] != rotate_next);
    end
    for (c = 0; c < NC; c = c + 1) begin
      oldest[c] = candidate[c];
      for (j = 0; j < NC; j = j + 1) begin
        if (candidate[j] && older_next[j*NC+c]) oldest[c] = 1'b0;
      end
    end
  end

  pal_ffs #(
      .N(NC),
      .W(PAL_CLASS_W)
  ) u_oldest (
      .in   (oldest),
      .found(oldest_found),
      .index(oldest_class)
  );

  // Rotate the first entry, from class 0 after a flush
  assign rotate_next = lk_flush ? {PAL_CLASS_W{1'b0}} : take ? rotate + 1'b1 : rotate;
  assign rotate_after = rotate_next + 1'b1;
  assign cred1_class = oldest_found ? oldest_class : rotate_after;

  // Time the ack, NAK and control flits
  assign active = lk_state == PAL_LK_ACTIVE;
  assign ack_sent_next = lk_flush ? NO_ACK : (take ? bound_ack : ack_sent);
  assign nak_next = ~lk_flush & (rc_nak_req | (co_nak & ~(take & bound_nak)));
  // Owe the ack again after a duplicate, because the peer missed it even
  // though it has not moved
  assign dup_owed_next = ~lk_flush & (rc_dup | (dup_owed & ~(take & bound_dup)));
  assign ack_news = (co_ack_seq != ack_sent) | dup_owed;
  assign ack_news_next = (rc_ack_local != ack_sent_next) | dup_owed_next;

  // Every flit carries the ack, so one count serves it
  assign coal_count_next = (take || lk_flush || !ack_news) ? {PAL_TIMER_W{1'b0}} :
      (coal_count == TIMER_MAX) ? coal_count : coal_count + 1'b1;

  // Age each pending total on its own, because a flit carries only two of
  // them and the others keep the wait they already have. A flush clears
  // every pending flag and so restarts the waits. Leave lk_flush off this
  // logic to keep its fanout down.
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      wait_now = class_wait[c*PAL_TIMER_W+:PAL_TIMER_W];
      if (carried[c] || !pending[c]) wait_now = {PAL_TIMER_W{1'b0}};
      else if (wait_now != TIMER_MAX) wait_now = wait_now + 1'b1;
      class_wait_next[c*PAL_TIMER_W+:PAL_TIMER_W] = wait_now;
      class_due[c] = pending_next[c] && (wait_now >= lk_cfg_coal_bound);
    end
  end

  // Find two due totals outside entry 0. A total waits for as long as it
  // has been pending or since it was last carried, which is also the age
  // order of entry 1, so entry 1 takes a due total if there is one and only
  // a second one is left out. Counting keeps this off the entry 1 pick.
  always @(*) begin
    due_one = 1'b0;
    due_two = 1'b0;
    for (c = 0; c < NC; c = c + 1) begin
      if (class_due[c] && candidate[c]) begin
        due_two = due_two | due_one;
        due_one = 1'b1;
      end
    end
  end

  assign refresh_count_next = (take || lk_flush || !active) ? {PAL_TIMER_W{1'b0}} :
      (refresh_count == TIMER_MAX) ? refresh_count : refresh_count + 1'b1;

  // Update the far-end ledger and available credit
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      if (lk_flush) begin
        ledger_sent_next[c*TW+:TW] = {TW{1'b0}};
        ledger_rcvd_next[c*TW+:TW] = {TW{1'b0}};
      end else begin
        ledger_sent_next[c*TW+:TW] = ledger_sent[c*TW+:TW] +
            ((pk_sent_valid && pk_sent_class == c[PAL_CLASS_W-1:0]) ?
             {{(TW - COUNT_W) {1'b0}}, pk_sent_cells} : {TW{1'b0}});
        if (entry1_valid && entry1_class == c[PAL_CLASS_W-1:0])
          ledger_rcvd_next[c*TW+:TW] = entry1_total;
        else if (entry0_valid && entry0_class == c[PAL_CLASS_W-1:0])
          ledger_rcvd_next[c*TW+:TW] = entry0_total;
        else ledger_rcvd_next[c*TW+:TW] = ledger_rcvd[c*TW+:TW];
      end
      outstanding = ledger_sent_next[c*TW+:TW] - ledger_rcvd_next[c*TW+:TW];
      headroom = {{(TW + 1 - PAL_ALLOC_W) {1'b0}}, lk_cfg_credit_limit[c*PAL_ALLOC_W+:PAL_ALLOC_W]} -
          {1'b0, outstanding};
      avail_next[c*TW+:TW] = headroom[TW] ? {TW{1'b0}} : headroom[TW-1:0];
    end
  end

  // Register coalescer state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total         <= {(NC * TW) {1'b0}};
      sent          <= {(NC * TW) {1'b0}};
      pending       <= {NC{1'b0}};
      older         <= {(NC * NC) {1'b0}};
      rotate        <= {PAL_CLASS_W{1'b0}};
      ack_sent      <= NO_ACK;
      dup_owed      <= 1'b0;
      coal_count    <= {PAL_TIMER_W{1'b0}};
      refresh_count <= {PAL_TIMER_W{1'b0}};
      class_wait    <= {WAIT_W{1'b0}};
    end else begin
      total         <= total_next;
      sent          <= sent_next;
      pending       <= pending_next;
      older         <= older_next;
      rotate        <= rotate_next;
      ack_sent      <= ack_sent_next;
      dup_owed      <= dup_owed_next;
      coal_count    <= coal_count_next;
      refresh_count <= refresh_count_next;
      class_wait    <= class_wait_next;
    end
  end

  // Keep the fields that the header in the beat stage is bound to. A NAK
  // request or a duplicate that arrives in the bind cycle stays owed after
  // the take, because it came after the header was formed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound        <= 1'b0;
      flush_q      <= 1'b0;
      bound_ack    <= NO_ACK;
      bound_nak    <= 1'b0;
      bound_dup    <= 1'b0;
      bound0_class <= {PAL_CLASS_W{1'b0}};
      bound0_total <= {TW{1'b0}};
      bound1_class <= {PAL_CLASS_W{1'b0}};
      bound1_total <= {TW{1'b0}};
    end else begin
      bound <= pk_fields_take;
      flush_q <= lk_flush;
      if (pk_fields_take) begin
        bound_ack    <= co_ack_seq;
        bound_nak    <= co_nak & ~rc_nak_req;
        bound_dup    <= dup_owed & ~rc_dup;
        bound0_class <= co_cred0[PAL_CRED_CLASS_LSB+:PAL_CLASS_W];
        bound0_total <= co_cred0[PAL_CRED_TOTAL_LSB+:TW];
        bound1_class <= co_cred1[PAL_CRED_CLASS_LSB+:PAL_CLASS_W];
        bound1_total <= co_cred1[PAL_CRED_TOTAL_LSB+:TW];
      end
    end
  end

  // Register the fields for the next flit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      co_ack_seq   <= NO_ACK;
      co_nak       <= 1'b0;
      co_cred0     <= ENTRY0_RST;
      co_cred1     <= ENTRY1_RST;
      co_ctrl_req  <= 1'b0;
      co_ctrl_more <= 1'b0;
    end else begin
      co_ack_seq <= rc_ack_local;
      co_nak <= nak_next;
      co_cred0 <= {1'b1, rotate_next, total_next[rotate_next*TW+:TW]};
      co_cred1 <= {1'b1, cred1_class, total_next[cred1_class*TW+:TW]};
      co_ctrl_req <= active & ~lk_flush & (nak_next |
          (ack_news_next & (coal_count_next >= lk_cfg_coal_bound)) | (|class_due) |
          (refresh_count_next >= lk_cfg_refresh));
      // Ask for a further flit while a due total is left out of the fields
      // now offered. The packer commits the next control flit before the
      // take of these fields reaches this unit.
      co_ctrl_more <= active & ~lk_flush & due_two;
    end
  end

  // Register the ledger
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ledger_sent     <= {(NC * TW) {1'b0}};
      ledger_rcvd     <= {(NC * TW) {1'b0}};
      co_credit_avail <= {(NC * TW) {1'b0}};
    end else begin
      ledger_sent     <= ledger_sent_next;
      ledger_rcvd     <= ledger_rcvd_next;
      co_credit_avail <= avail_next;
    end
  end

  assign co_ledger_sent = ledger_sent;
  assign co_ledger_rcvd = ledger_rcvd;

endmodule
