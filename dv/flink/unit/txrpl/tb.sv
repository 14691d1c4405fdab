// Transmit interface and replay controller testbench

module tb;

  localparam int SEQ_W = 10;
  localparam int SEQS = 1 << SEQ_W;
  localparam int DATA_W = 512;
  localparam int LAST_BITS = 352;
  localparam int PAUSE = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic s_axis_tvalid = 1'b0;
  logic [DATA_W-1:0] s_axis_tdata = '0;
  logic s_axis_tlast = 1'b0;
  logic fk_active = 1'b1;
  logic fk_flush = 1'b0;
  logic fk_linkup = 1'b0;
  logic fk_retrain_start = 1'b0;
  logic [7:0] fk_window = 8'd128;
  logic [15:0] fk_replay_timer = 16'd50;
  logic [7:0] fk_retrain_thresh = 8'd255;
  logic fe_new_take = 1'b0;
  logic fe_rpl_take = 1'b0;
  logic fd_rx_valid = 1'b0;
  logic [SEQ_W-1:0] fd_rx_ack = '1;

  wire s_axis_tready;
  wire ft_new_valid;
  wire [SEQ_W-1:0] ft_new_seq;
  wire [95:0] ft_new_share;
  wire ft_beat_valid;
  wire [1:0] ft_beat_idx;
  wire [SEQ_W-1:0] ft_beat_seq;
  wire [DATA_W-1:0] ft_beat_data;
  wire [1:0] ft_buffered;
  wire ft_ev_framing;
  wire fr_rpl_valid;
  wire [SEQ_W-1:0] fr_rpl_seq;
  wire [95:0] fr_rpl_share;
  wire fr_beat_valid;
  wire [1:0] fr_beat_idx;
  wire [DATA_W-1:0] fr_beat_data;
  wire [7:0] fr_unacked;
  wire [SEQ_W-1:0] fr_oldest;
  wire [SEQ_W-1:0] fr_next_tx;
  wire fr_retrain_req;
  wire fr_ack_progress;
  wire [7:0] fr_rewinds;
  wire fr_ev_snak_rcvd;
  wire fr_ev_gnak_rcvd;
  wire fr_ev_timer_rewind;

  pal_fl_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .fk_active(fk_active),
      .fk_flush(fk_flush),
      .fk_window(fk_window),
      .fr_unacked(fr_unacked),
      .fe_new_take(fe_new_take),
      .ft_new_valid(ft_new_valid),
      .ft_new_seq(ft_new_seq),
      .ft_new_share(ft_new_share),
      .ft_beat_valid(ft_beat_valid),
      .ft_beat_idx(ft_beat_idx),
      .ft_beat_seq(ft_beat_seq),
      .ft_beat_data(ft_beat_data),
      .ft_buffered(ft_buffered),
      .ft_ev_framing(ft_ev_framing)
  );

  pal_fl_rpl u_rpl (
      .clk(clk),
      .rst_n(rst_n),
      .fk_active(fk_active),
      .fk_flush(fk_flush),
      .fk_retrain_start(fk_retrain_start),
      .fk_replay_timer(fk_replay_timer),
      .fk_retrain_thresh(fk_retrain_thresh),
      .ft_new_seq(ft_new_seq),
      .ft_new_share(ft_new_share),
      .ft_beat_valid(ft_beat_valid),
      .ft_beat_idx(ft_beat_idx),
      .ft_beat_seq(ft_beat_seq),
      .ft_beat_data(ft_beat_data),
      .fe_new_take(fe_new_take),
      .fe_rpl_take(fe_rpl_take),
      .fd_rx_valid(fd_rx_valid),
      .fd_rx_type(3'd1),
      .fd_rx_ack(fd_rx_ack),
      .fd_rx_nak(2'd0),
      .fd_rx_nak_first(10'd0),
      .fd_rx_nak_cnt(4'd0),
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

  // Flits as the upper layer sent them, by the number they must get
  // Beats are packed per flit, because Verilator stops with an internal
  // error on an unpacked array inside an associative array
  logic [3:0][DATA_W-1:0] sent[int];
  int sent_flits;
  logic [DATA_W-1:0] cur[4];
  int cur_pos;

  // Beats expected on the replay output
  int rpl_seq_at[longint];
  longint step, last_take;
  int errors, n_replayed, n_timer, n_new;
  bit last_ready;
  bit hold_acks;
  bit hold_new;

  // Stand-in link control, and the takes seen since the last link-up
  bit retrain_now;
  int retrain_len, retrain_left;
  longint up_step;
  bit up_rpl[$];
  int up_seq[$];
  longint up_at[$];

  task automatic fail(input string msg);
    errors++;
    $error("step %0d: %s", step, msg);
  endtask

  // Offer one beat and wait until it is taken
  task automatic send_beat(input int pos);
    s_axis_tvalid = 1;
    if (pos == 0)
      for (int b = 0; b < 4; b++)
        for (int w = 0; w < DATA_W / 32; w++) cur[b][32*w+:32] = $urandom();
    s_axis_tdata = cur[pos];
    s_axis_tlast = (pos == 3);
    do cycle(); while (!last_ready);
    s_axis_tvalid = 0;
    if (pos == 3) begin
      for (int b = 0; b < 4; b++)
      sent[sent_flits][b] = (b == 3) ? {{(DATA_W - LAST_BITS) {1'b0}}, cur[b][LAST_BITS-1:0]} : cur[b];
      sent_flits++;
    end
  endtask


  task automatic cycle();
    @(posedge clk);
    last_ready = s_axis_tvalid && s_axis_tready;
    if (fe_rpl_take) for (int b = 0; b < 4; b++) rpl_seq_at[step+1+b] = fr_rpl_seq;
    if (fr_beat_valid) begin
      int s;
      s = rpl_seq_at[step];
      if (!sent.exists(s)) fail($sformatf("replayed flit %0d was never received whole", s));
      else if (fr_beat_data !== sent[s][fr_beat_idx])
        fail($sformatf(
             "replayed beat %0d of flit %0d differs from the upper layer's", fr_beat_idx, s));
    end
    if (ft_beat_valid && ft_beat_data !== sent[ft_beat_seq][ft_beat_idx])
      fail($sformatf("new beat %0d of flit %0d differs", ft_beat_idx, ft_beat_seq));
    if (int'(fr_next_tx) > sent_flits % SEQS)
      fail($sformatf("flit %0d numbered before its last beat", fr_next_tx));
    if (fr_ev_timer_rewind) n_timer++;
    @(negedge clk);
    step++;

    // Link control: a retrain start, training, then link-up
    fk_retrain_start = 0;
    fk_linkup = 0;
    if (retrain_now) begin
      fk_retrain_start = 1;
      fk_active = 0;
      retrain_left = retrain_len;
      retrain_now = 0;
    end else if (retrain_left > 0) begin
      retrain_left--;
      if (retrain_left == 0) begin
        fk_active = 1;
        fk_linkup = 1;
        up_step = step;
        up_rpl.delete();
        up_seq.delete();
        up_at.delete();
      end
    end

    // Encoder: a replay first, then a new flit, only in ACTIVE
    fe_new_take = 0;
    fe_rpl_take = 0;
    if (step + 1 - last_take >= 4 && fk_active) begin
      if (fr_rpl_valid) begin
        fe_rpl_take = 1;
        last_take   = step + 1;
        n_replayed++;
        up_rpl.push_back(1);
        up_seq.push_back(int'(fr_rpl_seq));
        up_at.push_back(step);
      end else if (ft_new_valid && !hold_new) begin
        fe_new_take = 1;
        last_take   = step + 1;
        n_new++;
        up_rpl.push_back(0);
        up_seq.push_back(int'(ft_new_seq));
        up_at.push_back(step);
      end
    end

    // Receiver: ack everything transmitted unless held
    fd_rx_valid = !hold_acks && fr_unacked != 0 && (step % 16 == 0);
    fd_rx_ack   = fr_next_tx - 1'b1;
  endtask

  task automatic run(input int n);
    repeat (n) cycle();
  endtask

  task automatic drain();
    hold_acks = 0;
    for (int i = 0; i < 4000 && (fr_unacked != 0 || ft_buffered != 0); i++) cycle();
    run(40);
    if (fr_unacked != 0 || ft_buffered != 0) fail("drain did not finish");
  endtask

  // Send a few flits, then beats 0 and 1 of the next and pause
  task automatic pause_case(input int window, input int first_flits);
    int next_before, timers;
    fk_window = 8'(window);
    $display("txrpl: window %0d, %0d flits, then a pause of %0d cycles after beat 1", window,
             first_flits, PAUSE);
    hold_acks = (window != 1);
    fk_replay_timer = 16'd60000;
    repeat (first_flits) for (int b = 0; b < 4; b++) send_beat(b);
    run(40);
    fk_replay_timer = 16'd50;
    next_before = fr_next_tx;
    timers = n_timer;
    send_beat(0);
    send_beat(1);
    for (int i = 0; i < PAUSE; i++) begin
      cycle();
      if (fr_next_tx != next_before) fail("partly received flit numbered");
      if (fr_rpl_valid && fr_rpl_seq == next_before)
        fail("partly received flit presented for replay");
    end
    if (window != 1 && n_timer == timers) fail("replay timer did not expire during the pause");
    send_beat(2);
    send_beat(3);
    drain();
  endtask

  // Retrain with flits unacked and two whole flits waiting in the input
  // buffer. After link-up the go-back must take the first boundary, and
  // every unacked flit must leave before the first new one.
  task automatic retrain_case(input int len);
    int oldest, unacked, next_before;
    $display("txrpl: retrain of %0d cycles with flits unacked and two waiting", len);
    fk_replay_timer = 16'd60000;
    hold_acks = 1;
    repeat (6) for (int b = 0; b < 4; b++) send_beat(b);
    run(40);
    hold_new = 1;
    repeat (2) for (int b = 0; b < 4; b++) send_beat(b);
    run(10);
    if (!ft_new_valid) fail("no flit waiting in the input buffer");
    oldest = fr_oldest;
    unacked = fr_unacked;
    next_before = fr_next_tx;
    retrain_len = len;
    retrain_now = 1;
    hold_new = 0;
    run(len + 4 * unacked + 20);
    if (up_rpl.size() < unacked + 1) fail($sformatf("%0d takes after link-up", up_rpl.size()));
    else begin
      if (up_at[0] != up_step)
        fail($sformatf("first take %0d cycles after link-up", up_at[0] - up_step));
      for (int k = 0; k < unacked; k++)
        if (!up_rpl[k] || up_seq[k] != (oldest + k) % SEQS)
          fail($sformatf(
               "take %0d after link-up is %s flit %0d, expected replay of %0d",
               k,
               up_rpl[k] ? "replayed" : "new",
               up_seq[k],
               (oldest + k) % SEQS
               ));
      if (up_rpl[unacked] || up_seq[unacked] != next_before)
        fail($sformatf("first new flit after the go-back is %0d, expected %0d", up_seq[unacked],
                       next_before));
    end
    drain();
    fk_replay_timer = 16'd50;
  endtask

  initial begin
    errors = 0;
    step = 0;
    last_take = -10;
    sent_flits = 0;
    hold_acks = 0;
    hold_new = 0;
    retrain_now = 0;
    retrain_left = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    pause_case(1, 3);
    pause_case(128, 20);
    pause_case(128, 100);
    retrain_case(1);
    retrain_case(2);
    retrain_case(37);
    retrain_case(2000);
    $display("txrpl: %0d new flits, %0d replayed, %0d timer go-backs", n_new, n_replayed, n_timer);
    if (n_replayed == 0) fail("no replay exercised");
    if (errors == 0) $display("PASS: pal_fl_tx and pal_fl_rpl together, %0d steps", step);
    else $display("FAIL: pal_fl_tx and pal_fl_rpl together, %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $error("txrpl: watchdog expired");
    $finish;
  end

endmodule
