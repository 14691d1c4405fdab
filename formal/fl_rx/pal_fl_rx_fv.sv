// Receive sequencer proof harness

module pal_fl_rx_fv (
    input logic clk,
    input logic fk_active,
    input logic fk_flush,
    input logic fk_linkup,
    input logic [2:0] fk_nak_retry,
    input logic rx_start,
    input logic rx_ctrl,
    input logic [3:0] rx_seq,
    input logic fe_nak_take
);

  // The bounded data-path proofs run at a window of 2, so the buffer's rows
  // are reused within their depth
  localparam int SEQ_W = 4;
  localparam int SEQS = 1 << SEQ_W;
`ifdef FV_WINDOW2
  localparam int SPAN_W = 1;
  localparam int DUP_SPAN = 4;
  localparam int NAK_MAX = 1;
`else
  localparam int SPAN_W = 2;
  localparam int DUP_SPAN = 8;
  localparam int NAK_MAX = 2;
`endif
  localparam int SPAN = 1 << SPAN_W;
  localparam int ROW_W = SPAN_W + 1;
  localparam int ROWS = 1 << ROW_W;
  localparam int CNT_W = 2;
  localparam int QUEUE_W = 1;
  localparam int TIMER_W = 3;
  localparam int HELD_W = 4;

  // Every delivered beat names its flit: session bit, number without wrap
  // (three bits beyond the sequence number) and beat
  localparam int ABS_W = SEQ_W + 3;
  localparam int DATA_W = 1 + ABS_W + 2;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [ABS_W-1:0] abs_t;
  typedef logic [DATA_W-1:0] tag_t;

  // Reset in the first cycle only
  logic init = 1'b1;
  wire rst_n = !init;
  always @(posedge clk) init <= 1'b0;

  logic checking = 1'b0;
  always @(posedge clk) checking <= !init;

  // Decoder side: a flit starts at least four cycles after the last, and a
  // data flit's beats follow on consecutive cycles
  logic [2:0] since_start = 3'd4;
  logic [1:0] beat_next = 2'd0;
  logic beat_on = 1'b0;
  tag_t beat_tag = '0;

  wire start = rx_start && since_start >= 3'd4 && !init;
  wire fd_rx_valid = start;
  wire [2:0] fd_rx_type = rx_ctrl ? 3'd1 : 3'd0;
  wire [SEQ_W-1:0] fd_rx_seq = rx_seq;

  // Session bit, and E and D without wrap
  logic sess = 1'b0;
  abs_t e_abs = '0;
  abs_t d_abs = '0;

  wire [SEQ_W-1:0] fq_expected;
  wire seq_t arrive_off = seq_t'(rx_seq - fq_expected);
  wire abs_t arrive_abs = (arrive_off < SPAN) ? abs_t'(e_abs + arrive_off)
      : abs_t'(e_abs + arrive_off - SEQS);
  wire tag_t start_tag = {sess, arrive_abs, 2'd0};

  wire fd_beat_valid = (start && !rx_ctrl) || beat_on;
  wire [1:0] fd_beat_idx = beat_on ? beat_next : 2'd0;
  wire [DATA_W-1:0] fd_beat_data = beat_on ? {beat_tag[DATA_W-1:2], beat_next} : start_tag;

  always @(posedge clk) begin
    if (init) begin
      since_start <= 3'd4;
      beat_on <= 1'b0;
      beat_next <= 2'd0;
    end else begin
      since_start <= start ? 3'd1 : (since_start == 3'd4 ? 3'd4 : since_start + 3'd1);
      if (start && !rx_ctrl) begin
        beat_on   <= 1'b1;
        beat_next <= 2'd1;
        beat_tag  <= start_tag;
      end else if (beat_on) begin
        beat_on   <= beat_next != 2'd3;
        beat_next <= beat_next + 2'd1;
      end
    end
  end

  wire m_axis_tvalid;
  wire [DATA_W-1:0] m_axis_tdata;
  wire m_axis_tlast;
  wire [SEQ_W-1:0] fq_ack;
  wire fq_nak_valid;
  wire [1:0] fq_nak_kind;
  wire [SEQ_W-1:0] fq_nak_first;
  wire [CNT_W-1:0] fq_nak_cnt;
  wire [SEQ_W-1:0] fq_deliver;
  wire [HELD_W-1:0] fq_held;
  wire fq_ev_dup;

`ifdef PROVE_CONTROL
  // The encoder binds only a presented NAK
  assume property (@(posedge clk) !fe_nak_take || fq_nak_valid);
`endif

  pal_fl_rx #(
      .SEQ_W(SEQ_W),
      .SPAN_W(SPAN_W),
      .DUP_SPAN(DUP_SPAN),
      .DATA_W(DATA_W),
      .CNT_W(CNT_W),
      .NAK_MAX(NAK_MAX),
      .QUEUE_W(QUEUE_W),
      .TIMER_W(TIMER_W),
      .HELD_W(HELD_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fk_active(fk_active),
      .fk_flush(fk_flush),
      .fk_linkup(fk_linkup),
      .fk_nak_retry(fk_nak_retry),
      .fd_rx_valid(fd_rx_valid),
      .fd_rx_type(fd_rx_type),
      .fd_rx_seq(fd_rx_seq),
      .fd_beat_valid(fd_beat_valid),
      .fd_beat_idx(fd_beat_idx),
      .fd_beat_data(fd_beat_data),
      .fe_nak_take(fe_nak_take),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .fq_ack(fq_ack),
      .fq_nak_valid(fq_nak_valid),
      .fq_nak_kind(fq_nak_kind),
      .fq_nak_first(fq_nak_first),
      .fq_nak_cnt(fq_nak_cnt),
      .fq_expected(fq_expected),
      .fq_deliver(fq_deliver),
      .fq_held(fq_held),
      .fq_ev_dup(fq_ev_dup)
  );

  wire advance = u_dut.advance;
  wire first_out = u_dut.first_out;
  wire arrive = start && !rx_ctrl && fk_active && !fk_flush;
  wire in_window = arrive_off < SPAN;

  // Numbers that arrived in the window and that E has not passed
  logic [SEQS-1:0] got = '0;

  always @(posedge clk) begin
    if (init || fk_flush) begin
      got <= '0;
      e_abs <= '0;
      d_abs <= '0;
    end else begin
      if (arrive && in_window) got[rx_seq] <= 1'b1;
      if (advance) begin
        got[fq_expected] <= 1'b0;
        e_abs <= e_abs + 1'b1;
      end
      if (first_out) d_abs <= d_abs + 1'b1;
    end
    if (!init && fk_flush) sess <= !sess;
  end

  // Delivered flits: the next number each time, beats of one flit together
  abs_t exp_abs = '0;
  logic exp_sess = 1'b0;
  logic [1:0] m_beat = 2'd0;
  tag_t cur_tag = '0;

  always @(posedge clk) begin
    if (init) begin
      exp_abs  <= '0;
      exp_sess <= 1'b0;
      m_beat   <= 2'd0;
    end else begin
      if (m_axis_tvalid) begin
        m_beat <= m_beat + 2'd1;
        if (m_beat == 2'd0) begin
          cur_tag <= m_axis_tdata;
          exp_abs <= exp_abs + 1'b1;
        end
      end
      if (fk_flush) begin
        exp_abs  <= '0;
        exp_sess <= !sess;
      end
    end
  end

  wire order_ok = !m_axis_tvalid || ((m_beat == 2'd0) ? (m_axis_tdata == {exp_sess, exp_abs, 2'd0})
      : (m_axis_tdata == {cur_tag[DATA_W-1:2], m_beat})) && (m_axis_tlast == (m_beat == 2'd3));
  wire framing_ok = m_beat == 2'd0 || m_axis_tvalid;

  // Buffer rows: the tag last written to each, and the flit read for delivery
  logic [4*ROWS-1:0] own_valid = '0;
  tag_t own_tag[4][ROWS];
  tag_t deliv_tag = '0;
  logic [3:0] deliv_left = '0;
  logic deliv_fresh = 1'b0;

  wire [3:0] bank_ce = u_dut.u_buf.bank_ce;
  wire [3:0] bank_we = u_dut.u_buf.bank_we;
  wire [4*ROW_W-1:0] bank_addr = u_dut.u_buf.bank_addr;
  wire [4*DATA_W-1:0] bank_wdata = u_dut.u_buf.bank_wdata;

  function automatic logic live(input int b, input tag_t t);
    abs_t x;
    x = t[DATA_W-2:2];
    if (deliv_left[b] && t[DATA_W-1:2] == deliv_tag[DATA_W-1:2]) return 1'b1;
    if (t[DATA_W-1] != sess) return 1'b0;
    if (abs_t'(x - d_abs) < abs_t'(e_abs - d_abs)) return 1'b1;
    return abs_t'(x - e_abs) < SPAN && got[x[SEQ_W-1:0]];
  endfunction

  logic write_ok;
  always_comb begin
    write_ok = 1'b1;
    for (int b = 0; b < 4; b++) begin
      if (bank_ce[b] && bank_we[b]) begin
        logic [ROW_W-1:0] r;
        r = bank_addr[b*ROW_W+:ROW_W];
        if (own_valid[b*ROWS+r] && own_tag[b][r] != bank_wdata[b*DATA_W+:DATA_W]
            && live(b, own_tag[b][r]))
          write_ok = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (init) begin
      own_valid <= '0;
      deliv_left <= '0;
      deliv_fresh <= 1'b0;
    end else begin
      deliv_fresh <= 1'b0;
      for (int b = 0; b < 4; b++) begin
        if (bank_ce[b] && bank_we[b]) begin
          own_valid[b*ROWS+bank_addr[b*ROW_W+:ROW_W]] <= 1'b1;
          own_tag[b][bank_addr[b*ROW_W+:ROW_W]] <= bank_wdata[b*DATA_W+:DATA_W];
        end
        if (bank_ce[b] && !bank_we[b]) deliv_left[b] <= 1'b0;
      end
      if (bank_ce[0] && !bank_we[0]) begin
        deliv_tag <= own_tag[0][bank_addr[0+:ROW_W]];
        deliv_left <= 4'b1110;
        deliv_fresh <= 1'b1;
      end

      // A flush drops a flit whose first read was in the cycle before
      if (fk_flush && deliv_fresh) deliv_left <= '0;
    end
  end

  // E never passes a number that did not arrive
  wire pass_ok = !advance || fk_flush || got[fq_expected] || (arrive && rx_seq == fq_expected);

  // NAKs name numbers above the ack they travel with
  wire seq_t nak_off = seq_t'(fq_nak_first - fq_ack - 1'b1);
  wire nak_ok = !fq_nak_valid || (fq_nak_kind == 2'd1 && fq_nak_cnt != 0
      && {1'b0, nak_off} + fq_nak_cnt <= SPAN) || (fq_nak_kind == 2'd2 && nak_off == 0
      && fq_nak_cnt == 0);

`ifdef PROVE_ORDER
  a_order :
  assert property (@(posedge clk) !checking || order_ok);

  a_framing :
  assert property (@(posedge clk) !checking || framing_ok);
`endif

`ifdef PROVE_OWNERSHIP
  a_no_overwrite :
  assert property (@(posedge clk) !checking || write_ok);
`endif

`ifdef COVER_SPAN
  c_full :
  cover property (@(posedge clk) checking && u_dut.span_full);
`endif

  // E held at the window with its next flit already in. Run by hand with
  // COVER_HOLD, it found no trace; see the sby file.
`ifdef COVER_HOLD
  c_hold :
  cover property (@(posedge clk) checking && u_dut.span_full && u_dut.held[fq_expected[SPAN_W-1:0]]);
`endif

`ifdef PROVE_CONTROL
  a_no_pass :
  assert property (@(posedge clk) !checking || pass_ok);

  a_nak_above_ack :
  assert property (@(posedge clk) !checking || nak_ok);

  a_span :
  assert property (@(posedge clk) !checking || seq_t'(fq_expected - fq_deliver) <= SPAN);
`endif

endmodule
