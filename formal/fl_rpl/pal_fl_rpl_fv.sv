// Replay controller proof harness

module pal_fl_rpl_fv (
    input logic clk,
    input logic s_axis_tvalid,
    input logic s_axis_tlast,
    input logic fk_active,
    input logic fk_flush,
    input logic fk_retrain_start,
    input logic [15:0] fk_replay_timer,
    input logic [7:0] fk_retrain_thresh,
    input logic [7:0] fk_window,
    input logic fe_new_take,
    input logic fe_rpl_take,
    input logic fd_rx_valid,
    input logic [2:0] fd_rx_type,
    input logic [3:0] fd_rx_ack,
    input logic [1:0] fd_rx_nak,
    input logic [3:0] fd_rx_nak_first,
    input logic [3:0] fd_rx_nak_cnt
);

  localparam int SEQ_W = 4;
`ifdef PROVE_REPLAY
  localparam int IDX_W = 1;
`else
  localparam int IDX_W = 2;
`endif
  localparam int FLITS = 1 << IDX_W;
  localparam int DATA_W = SEQ_W + 2;
  localparam int SHARE_W = SEQ_W;

  typedef logic [SEQ_W-1:0] seq_t;

  // Reset in the first cycle only
  logic init = 1'b1;
  wire  rst_n = !init;
  always @(posedge clk) init <= 1'b0;

  wire s_axis_tready;
  wire ft_new_valid;
  wire [SEQ_W-1:0] ft_new_seq;
  wire ft_beat_valid;
  wire [1:0] ft_beat_idx;
  wire [SEQ_W-1:0] ft_beat_seq;
  wire [1:0] ft_buffered;
  wire ft_ev_framing;
  wire tc_wr_en;
  wire [2:0] tc_wr_addr;
  wire tc_wr_first;
  wire tc_wr_last;
  wire tc_done;
  wire tc_done_slot;
  wire tc_head_nxt;
  wire tc_rd_en;
  wire [2:0] tc_rd_addr;

  wire fr_rpl_valid;
  wire [SEQ_W-1:0] fr_rpl_seq;
  wire [SHARE_W-1:0] fr_rpl_share;
  wire fr_beat_valid;
  wire [1:0] fr_beat_idx;
  wire [DATA_W-1:0] fr_beat_data;
  wire [IDX_W:0] fr_unacked;
  wire [SEQ_W-1:0] fr_oldest;
  wire [SEQ_W-1:0] fr_next_tx;
  wire fr_retrain_req;
  wire fr_ack_progress;
  wire [7:0] fr_rewinds;
  wire fr_ev_snak_rcvd;
  wire fr_ev_gnak_rcvd;
  wire fr_ev_timer_rewind;

  pal_fl_tx_ctl #(
      .SEQ_W(SEQ_W)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .fk_active(fk_active),
      .fk_flush(fk_flush),
      .fk_window(fk_window),
      .fr_unacked({{(7 - IDX_W) {1'b0}}, fr_unacked}),
      .fe_new_take(fe_new_take),
      .ft_new_valid(ft_new_valid),
      .ft_new_seq(ft_new_seq),
      .ft_beat_valid(ft_beat_valid),
      .ft_beat_idx(ft_beat_idx),
      .ft_beat_seq(ft_beat_seq),
      .ft_buffered(ft_buffered),
      .ft_ev_framing(ft_ev_framing),
      .tc_wr_en(tc_wr_en),
      .tc_wr_addr(tc_wr_addr),
      .tc_wr_first(tc_wr_first),
      .tc_wr_last(tc_wr_last),
      .tc_done(tc_done),
      .tc_done_slot(tc_done_slot),
      .tc_head_nxt(tc_head_nxt),
      .tc_rd_en(tc_rd_en),
      .tc_rd_addr(tc_rd_addr)
  );

  // Each beat carries its own number and position, so a read shows whose it is
  pal_fl_rpl #(
      .SEQ_W  (SEQ_W),
      .IDX_W  (IDX_W),
      .DATA_W (DATA_W),
      .SHARE_W(SHARE_W),
      .QDEPTH (2),
      .QADDR_W(1)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fk_active(fk_active),
      .fk_flush(fk_flush),
      .fk_retrain_start(fk_retrain_start),
      .fk_replay_timer(fk_replay_timer),
      .fk_retrain_thresh(fk_retrain_thresh),
      .ft_new_seq(ft_new_seq),
      .ft_new_share(ft_new_seq),
      .ft_beat_valid(ft_beat_valid),
      .ft_beat_idx(ft_beat_idx),
      .ft_beat_seq(ft_beat_seq),
      .ft_beat_data({ft_beat_seq, ft_beat_idx}),
      .fe_new_take(fe_new_take),
      .fe_rpl_take(fe_rpl_take),
      .fd_rx_valid(fd_rx_valid),
      .fd_rx_type(fd_rx_type),
      .fd_rx_ack(fd_rx_ack),
      .fd_rx_nak(fd_rx_nak),
      .fd_rx_nak_first(fd_rx_nak_first),
      .fd_rx_nak_cnt(fd_rx_nak_cnt),
      .fr_rpl_valid(fr_rpl_valid),
      .fr_rpl_seq(fr_rpl_seq),
      .fr_rpl_share(fr_rpl_share),
      .fr_beat_valid(fr_beat_valid),
      .fr_beat_idx(fr_beat_idx),
      .fr_beat_data(fr_beat_data),
      .fr_unacked(fr_unacked),
      .fr_oldest(fr_oldest),
      .fr_next_tx(fr_next_tx),
      .fr_retrain_req(fr_retrain_req),
      .fr_ack_progress(fr_ack_progress),
      .fr_rewinds(fr_rewinds),
      .fr_ev_snak_rcvd(fr_ev_snak_rcvd),
      .fr_ev_gnak_rcvd(fr_ev_gnak_rcvd),
      .fr_ev_timer_rewind(fr_ev_timer_rewind)
  );

  function automatic seq_t off(input seq_t a, input seq_t b);
    return seq_t'(a - b);
  endfunction

  // Encoder: boundaries at least four cycles apart, one choice each, and a
  // presented replay ahead of a new flit
  logic [2:0] since_take = 3'd4;
  always @(posedge clk) begin
    if (fe_new_take || fe_rpl_take) since_take <= 3'd1;
    else if (since_take != 3'd4) since_take <= since_take + 1'b1;
  end
  assume property (@(posedge clk) !(fe_new_take || fe_rpl_take) || since_take == 3'd4);
  assume property (@(posedge clk) !(fe_new_take && fe_rpl_take));
  assume property (@(posedge clk) !fe_new_take || ft_new_valid);
  assume property (@(posedge clk) !fe_rpl_take || fr_rpl_valid);
  assume property (@(posedge clk) !fe_new_take || !fr_rpl_valid);
  assume property (@(posedge clk) !init || !(fe_new_take || fe_rpl_take || fd_rx_valid));

  // Window register, held at one value from 1 to the buffer size
  logic [7:0] window_q = 8'd0;
  always @(posedge clk) window_q <= fk_window;
  assume property (@(posedge clk) fk_window >= 8'd1 && fk_window <= FLITS);
  assume property (@(posedge clk) init || fk_window == window_q);

  // Settings held at one value, and a short replay timer
  logic [15:0] timer_q = 16'd0;
  logic [ 7:0] thresh_q = 8'd0;
  always @(posedge clk) begin
    timer_q  <= fk_replay_timer;
    thresh_q <= fk_retrain_thresh;
  end
  assume property (@(posedge clk) fk_replay_timer >= 16'd4 && fk_replay_timer <= 16'd12);
  assume property (@(posedge clk) init || (fk_replay_timer == timer_q && fk_retrain_thresh == thresh_q));

  // Decoder: acks and selective ranges in the sender's range
  wire seq_t un = off(fr_next_tx, fr_oldest);
  assume property (@(posedge clk) !fd_rx_valid || off(fd_rx_ack + 1'b1, fr_oldest) <= un);
  assume property (@(posedge clk) !fd_rx_valid || fd_rx_nak != 2'd3);
  assume property (@(posedge clk) !(fd_rx_valid && fd_rx_nak == 2'd1) || (fd_rx_nak_cnt != 4'd0
      && 5'(off(
      fd_rx_nak_first + 1'b1, fr_oldest
  )) + 5'(fd_rx_nak_cnt) - 5'd1 <= 5'(un)));

  // Number of the flit whose beat is on the replay output
  seq_t rpl_seq_s1 = '0;
  seq_t rpl_seq_s2 = '0;
  seq_t rpl_seq_s3 = '0;
  seq_t rpl_seq_s4 = '0;
  seq_t beat_seq;
  always @(posedge clk) begin
    if (fe_rpl_take && fr_rpl_valid) rpl_seq_s1 <= fr_rpl_seq;
    rpl_seq_s2 <= rpl_seq_s1;
    rpl_seq_s3 <= rpl_seq_s2;
    rpl_seq_s4 <= rpl_seq_s3;
  end
  always_comb begin
    case (fr_beat_idx)
      2'd0: beat_seq = rpl_seq_s1;
      2'd1: beat_seq = rpl_seq_s2;
      2'd2: beat_seq = rpl_seq_s3;
      default: beat_seq = rpl_seq_s4;
    endcase
  end

  logic checking = 1'b0;
  always @(posedge clk) checking <= !init;

`ifdef PROVE_WINDOW
  // The window never exceeds its register
  a_window :
  assert property (@(posedge clk) !checking || 9'(fr_unacked) + 9'(ft_buffered) <= 9'(fk_window));

`endif

`ifdef PROVE_REPLAY
  // Every unacked flit stays readable until acked: a replayed beat is the
  // one written for its own number
  a_readable :
  assert property (@(posedge clk) !checking || !fr_beat_valid
      || fr_beat_data == {beat_seq, fr_beat_idx});

  // A replay never reads a released entry
  a_replay_live :
  assert property (@(posedge clk) !checking || !fr_rpl_valid || off(
      fr_rpl_seq, fr_oldest
  ) < off(
      fr_next_tx, fr_oldest
  ));

  a_share_own :
  assert property (@(posedge clk) !checking || !fr_rpl_valid || fr_rpl_share == fr_rpl_seq);

  // Banks never see a read and a write in one cycle
  a_bank :
  assert property (@(posedge clk) !checking
      || !(u_dut.u_buf.g_bank[0].wr_here && u_dut.u_buf.g_bank[0].rd_here)
      && !(u_dut.u_buf.g_bank[1].wr_here && u_dut.u_buf.g_bank[1].rd_here));
`endif

endmodule
