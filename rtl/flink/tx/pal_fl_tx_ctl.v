// Transmit framing, window and buffer control

module pal_fl_tx_ctl (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tlast,
    fk_active,
    fk_flush,
    fk_window,
    fr_unacked,
    fe_new_take,
    ft_new_valid,
    ft_new_seq,
    ft_beat_valid,
    ft_beat_idx,
    ft_beat_seq,
    ft_buffered,
    ft_ev_framing,
    tc_wr_en,
    tc_wr_addr,
    tc_wr_first,
    tc_wr_last,
    tc_done,
    tc_done_slot,
    tc_head_nxt,
    tc_rd_en,
    tc_rd_addr
);

  parameter SEQ_W = 10;

  `include "pal_fl_params.vh"

  localparam SLOTS = 2;
  localparam SLOT_W = 1;
  localparam CNT_W = 2;
  localparam ADDR_W = SLOT_W + PAL_FL_BEAT_W;
  localparam SUM_W = PAL_FL_WINDOW_W + 1;
  localparam [PAL_FL_BEAT_W-1:0] BEAT_FIRST = 2'd0;
  localparam [PAL_FL_BEAT_W-1:0] BEAT_LAST = 2'd3;
  localparam [CNT_W-1:0] CNT_SLOTS = SLOTS;
  localparam [CNT_W-1:0] CNT_ONE = 2'd1;

  input wire clk;
  input wire rst_n;

  // Upper-layer handshake
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire s_axis_tlast;

  // Link control, replay and encoder
  input wire fk_active;
  input wire fk_flush;
  input wire [PAL_FL_WINDOW_W-1:0] fk_window;
  input wire [PAL_FL_WINDOW_W-1:0] fr_unacked;
  input wire fe_new_take;

  // Head of the input buffer
  output reg ft_new_valid;
  output reg [SEQ_W-1:0] ft_new_seq;

  // Beats of the taken flit
  output reg ft_beat_valid;
  output reg [PAL_FL_BEAT_W-1:0] ft_beat_idx;
  output reg [SEQ_W-1:0] ft_beat_seq;

  // Flush count and events
  output reg [CNT_W-1:0] ft_buffered;
  output reg ft_ev_framing;

  // Buffer and share control for the datapath
  output wire tc_wr_en;
  output wire [ADDR_W-1:0] tc_wr_addr;
  output wire tc_wr_first;
  output wire tc_wr_last;
  output wire tc_done;
  output wire [SLOT_W-1:0] tc_done_slot;
  output wire [SLOT_W-1:0] tc_head_nxt;
  output wire tc_rd_en;
  output wire [ADDR_W-1:0] tc_rd_addr;

  // Framing state
  reg live_q;
  reg [PAL_FL_BEAT_W-1:0] in_beat_q;
  reg drop_q;

  // Slots and numbering
  reg [SLOT_W-1:0] wr_slot_q;
  reg [SLOT_W-1:0] rd_slot_q;
  reg [CNT_W-1:0] pend_q;
  reg [CNT_W-1:0] whole_q;
  reg [SEQ_W-1:0] num_q;
  reg [SEQ_W-1:0] slot_seq_q[0:SLOTS-1];

  // Beat stream of the taken flit
  reg rd_busy_q;
  reg [PAL_FL_BEAT_W-1:0] rd_beat_q;
  reg [SLOT_W-1:0] strm_slot_q;
  reg [SEQ_W-1:0] strm_seq_q;

  wire first_beat;
  wire [SUM_W-1:0] win_used;
  wire win_open;
  wire room;
  wire beat;
  wire keep;
  wire reserve;
  wire short_frame;
  wire long_frame;
  wire discard;
  wire done;
  wire take;
  wire [SLOT_W-1:0] rd_slot_nxt;
  reg [CNT_W-1:0] pend_nxt;
  reg [CNT_W-1:0] whole_nxt;
  reg [SEQ_W-1:0] head_seq_nxt;

  // Open a new frame only with the window and a whole slot free
  assign first_beat = (in_beat_q == BEAT_FIRST) && !drop_q;
  assign win_used = {1'b0, fr_unacked} + {{(SUM_W - CNT_W) {1'b0}}, pend_q};
  assign win_open = win_used < {1'b0, fk_window};
  assign room = pend_q < CNT_SLOTS;
  assign s_axis_tready = live_q && (!first_beat || (fk_active && win_open && room && !fk_flush));

  // Classify the beat
  assign beat = s_axis_tvalid && s_axis_tready;
  assign keep = beat && !drop_q && !fk_flush;
  assign reserve = keep && (in_beat_q == BEAT_FIRST);
  assign short_frame = keep && s_axis_tlast && (in_beat_q != BEAT_LAST);
  assign long_frame = keep && !s_axis_tlast && (in_beat_q == BEAT_LAST);
  assign discard = short_frame || long_frame;
  assign done = keep && s_axis_tlast && (in_beat_q == BEAT_LAST);
  assign take = fe_new_take && ft_new_valid;

  // Framing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      in_beat_q <= BEAT_FIRST;
      drop_q <= 1'b0;
      ft_ev_framing <= 1'b0;
    end else begin
      live_q <= 1'b1;
      ft_ev_framing <= discard;
      if (fk_flush) begin
        // Drain the rest of a frame cut by the flush without counting it
        in_beat_q <= BEAT_FIRST;
        drop_q <= (drop_q || (in_beat_q != BEAT_FIRST)) && !(beat && s_axis_tlast);
      end else if (beat && drop_q) begin
        drop_q <= !s_axis_tlast;
      end else if (keep) begin
        in_beat_q <= (discard || done) ? BEAT_FIRST : in_beat_q + 1'b1;
        drop_q <= long_frame;
      end
    end
  end

  // Count reserved and whole flits
  always @(*) begin
    pend_nxt  = pend_q;
    whole_nxt = whole_q;
    if (reserve) pend_nxt = pend_nxt + CNT_ONE;
    if (discard) pend_nxt = pend_nxt - CNT_ONE;
    if (take) pend_nxt = pend_nxt - CNT_ONE;
    if (done) whole_nxt = whole_nxt + CNT_ONE;
    if (take) whole_nxt = whole_nxt - CNT_ONE;
  end

  assign rd_slot_nxt = rd_slot_q + take;

  // Number of the head flit after this cycle
  always @(*) begin
    head_seq_nxt = slot_seq_q[rd_slot_nxt];
    if (done && (wr_slot_q == rd_slot_nxt)) head_seq_nxt = num_q;
  end

  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_q <= {SLOT_W{1'b0}};
      rd_slot_q <= {SLOT_W{1'b0}};
      pend_q <= {CNT_W{1'b0}};
      whole_q <= {CNT_W{1'b0}};
      num_q <= {SEQ_W{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) slot_seq_q[s] <= {SEQ_W{1'b0}};
      ft_new_valid <= 1'b0;
      ft_new_seq   <= {SEQ_W{1'b0}};
      ft_buffered  <= {CNT_W{1'b0}};
    end else if (fk_flush) begin
      // Keep the slot of a flit still streaming out of the next writes
      wr_slot_q <= rd_slot_nxt;
      rd_slot_q <= rd_slot_nxt;
      pend_q <= {CNT_W{1'b0}};
      whole_q <= {CNT_W{1'b0}};
      num_q <= {SEQ_W{1'b0}};
      ft_new_valid <= 1'b0;
      ft_buffered <= {CNT_W{1'b0}};
    end else begin
      pend_q <= pend_nxt;
      whole_q <= whole_nxt;
      rd_slot_q <= rd_slot_nxt;
      ft_new_valid <= whole_nxt != {CNT_W{1'b0}};
      ft_new_seq <= head_seq_nxt;
      ft_buffered <= pend_nxt;

      // Number a flit when its last beat is taken
      if (done) begin
        slot_seq_q[wr_slot_q] <= num_q;
        num_q <= num_q + 1'b1;
        wr_slot_q <= wr_slot_q + 1'b1;
      end
    end
  end

  // Stream the taken flit, one beat a cycle. A flit taken before or with a
  // flush still leaves whole.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q <= 1'b0;
      rd_beat_q <= BEAT_FIRST;
      strm_slot_q <= {SLOT_W{1'b0}};
      strm_seq_q <= {SEQ_W{1'b0}};
      ft_beat_valid <= 1'b0;
      ft_beat_idx <= BEAT_FIRST;
      ft_beat_seq <= {SEQ_W{1'b0}};
    end else begin
      ft_beat_valid <= tc_rd_en;
      if (take) begin
        rd_busy_q   <= 1'b1;
        rd_beat_q   <= BEAT_FIRST + 1'b1;
        strm_slot_q <= rd_slot_q;
        strm_seq_q  <= ft_new_seq;
        ft_beat_idx <= BEAT_FIRST;
        ft_beat_seq <= ft_new_seq;
      end else if (rd_busy_q) begin
        rd_busy_q   <= rd_beat_q != BEAT_LAST;
        rd_beat_q   <= rd_beat_q + 1'b1;
        ft_beat_idx <= rd_beat_q;
        ft_beat_seq <= strm_seq_q;
      end
    end
  end

  // Buffer addresses
  assign tc_wr_en = keep;
  assign tc_wr_addr = {wr_slot_q, in_beat_q};
  assign tc_wr_first = in_beat_q == BEAT_FIRST;
  assign tc_wr_last = in_beat_q == BEAT_LAST;
  assign tc_done = done;
  assign tc_done_slot = wr_slot_q;
  assign tc_head_nxt = rd_slot_nxt;
  assign tc_rd_en = take || rd_busy_q;
  assign tc_rd_addr = take ? {rd_slot_q, BEAT_FIRST} : {strm_slot_q, rd_beat_q};

endmodule
