// Transmit interface unit testbench

module tb;

  import "DPI-C" function int unsigned pal_zlib_crc32(
    input bit [2047:0] data,
    input int unsigned len
  );

  localparam int SEQ_W = 10;
  localparam int SEQS = 1 << SEQ_W;
  localparam int DATA_W = 512;
  localparam int PAYLOAD_BYTES = 236;
  localparam int LAST_BITS = 352;
  localparam int SLOTS = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Inputs
  logic s_axis_tvalid = 1'b0;
  logic [DATA_W-1:0] s_axis_tdata = '0;
  logic s_axis_tlast = 1'b0;
  logic fk_active = 1'b1;
  logic fk_flush = 1'b0;
  logic [7:0] fk_window = 8'd128;
  logic [7:0] fr_unacked = '0;
  logic fe_new_take = 1'b0;

  // Outputs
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

  pal_fl_tx dut (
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

  // Reference shares: zlib over DPI-C and RS parity by long division
  function automatic logic [7:0] gf_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] r;
    logic [7:0] x;
    r = 0;
    x = a;
    for (int k = 0; k < 8; k++) begin
      if (b[k]) r ^= x;
      x = {x[6:0], 1'b0} ^ (x[7] ? 8'h1D : 8'h00);
    end
    return r;
  endfunction

  function automatic logic [95:0] ref_share(input logic [DATA_W-1:0] beats[4]);
    bit [2047:0] flit;
    logic [7:0] byte_of[256];
    logic [63:0] par;
    logic [31:0] crc;
    flit = '0;
    for (int b = 0; b < 4; b++) flit[b*DATA_W+:DATA_W] = beats[b];
    for (int i = PAYLOAD_BYTES; i < 256; i++) flit[8*i+:8] = 8'h00;
    crc = ~pal_zlib_crc32(flit, PAYLOAD_BYTES);
    for (int i = 0; i < 256; i++) byte_of[i] = flit[8*i+:8];

    // Divide m(x) x^2 by x^2 + 3x + 2 in each interleave
    for (int k = 0; k < 4; k++) begin
      logic [7:0] r1, r0, fb;
      r1 = 0;
      r0 = 0;
      for (int j = 0; j < 62; j++) begin
        fb = byte_of[4*j+k] ^ r1;
        r1 = r0 ^ gf_mul(fb, 8'h03);
        r0 = gf_mul(fb, 8'h02);
      end
      par[8*k+:8] = r1;
      par[32+8*k+:8] = r0;
    end
    return {par, crc};
  endfunction

  // Check the reference itself on the specification's worked example, a
  // data flit with payload byte i equal to i
  task automatic check_reference();
    bit [2047:0] flit;
    logic [7:0] r1, r0, fb;
    logic [63:0] par;
    logic [63:0] want_par;
    flit = '0;
    for (int i = 0; i < PAYLOAD_BYTES; i++) flit[8*i+:8] = 8'(i);
    flit[8*236+:64] = 64'h000000100E800C05;
    flit[8*244+:32] = pal_zlib_crc32(flit, 244);
    for (int k = 0; k < 4; k++) begin
      r1 = 0;
      r0 = 0;
      for (int j = 0; j < 62; j++) begin
        fb = flit[8*(4*j+k)+:8] ^ r1;
        r1 = r0 ^ gf_mul(fb, 8'h03);
        r0 = gf_mul(fb, 8'h02);
      end
      par[8*k+:8] = r1;
      par[32+8*k+:8] = r0;
    end
    want_par = {8'h4f, 8'ha4, 8'h69, 8'hc0, 8'h0f, 8'hcc, 8'h8b, 8'h3e};
    if (flit[8*244+:32] != 32'hA1060307)
      fail($sformatf("reference CRC %h on the worked example", flit[8*244+:32]));
    if (par != want_par) fail($sformatf("reference parity %h on the worked example", par));
  endtask

  // Beats carry their frame number and position so that a splice shows
  function automatic logic [DATA_W-1:0] make_beat(input int frame, input int pos);
    logic [DATA_W-1:0] d;
    for (int w = 0; w < DATA_W / 32; w++) d[32*w+:32] = $urandom();
    d[31:0]  = frame;
    d[39:32] = pos[7:0];
    return d;
  endfunction

  function automatic logic [DATA_W-1:0] clear_tail(input logic [DATA_W-1:0] d);
    d[DATA_W-1:LAST_BITS] = '0;
    return d;
  endfunction

  // Frames queued for the upper layer, with the frame length of each
  typedef struct {
    int frame;
    int beats;
    bit good;
  } frame_t;
  frame_t plan[$];
  int next_frame;

  // Driver state
  int drv_frame, drv_pos, drv_len, drv_gap, pause_len, pause_pos;
  bit drv_busy;
  logic [DATA_W-1:0] drv_data;

  // Model of the interface rules
  typedef struct {
    int seq;
    logic [DATA_W-1:0] beat[4];
    int frame;
  } flit_t;
  flit_t whole[$];
  logic [DATA_W-1:0] part[4];
  int part_frame;
  bit m_live, m_drop, m_framing;
  int m_pos, m_pend, m_num;

  // Expected beats, by step
  typedef struct {
    longint at;
    int idx;
    int seq;
    logic [DATA_W-1:0] data;
    int frame;
  } beat_t;
  beat_t stream[$];

  // Encoder and replay stand-ins
  int m_unacked;
  longint last_take;
  int p_take, p_ack, p_gap, p_bad, p_flush, p_idle;
  bit hold_acks;

  // Outputs as the clock edge samples them
  logic o_new_valid, o_beat_valid, o_framing;
  logic [SEQ_W-1:0] o_new_seq, o_beat_seq;
  logic [95:0] o_new_share;
  logic [1:0] o_beat_idx, o_buffered;
  logic [DATA_W-1:0] o_beat_data;

  // Results
  longint step;
  int errors;
  int n_flits, n_framing, n_short, n_long, n_flush, n_flush_part, n_reset_mid, n_first;
  int n_full_1, n_full_128, n_pause, n_lost, n_inactive, n_refused;
  int last_frame_out;
  int good_sent, good_out;

  task automatic fail(input string msg);
    errors++;
    $error("step %0d: %s", step, msg);
  endtask

  function automatic bit chance(input int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  task automatic model_reset();
    whole.delete();
    stream.delete();
    m_live = 0;
    m_drop = 0;
    m_framing = 0;
    m_pos = 0;
    m_pend = 0;
    m_num = 0;
    last_take = -10;
  endtask

  // Queue frames: mostly good, some short or long
  task automatic plan_frames(input int n);
    repeat (n) begin
      frame_t f;
      f.frame = next_frame++;
      f.beats = 4;
      f.good  = 1;
      if (chance(p_bad)) begin
        f.good  = 0;
        f.beats = chance(50) ? $urandom_range(3, 1) : $urandom_range(9, 5);
      end
      plan.push_back(f);
    end
  endtask

  // Check this cycle's outputs against the model, then apply the edge
  task automatic check_and_step(input bit valid, input bit ready, input logic [DATA_W-1:0] data,
                                input bit last, input bit flush, input bit active, input int window,
                                input int unacked, input bit take);
    bit exp_ready;
    exp_ready = m_live && (m_drop || m_pos != 0
        || (!flush && active && unacked + m_pend < window && m_pend < SLOTS));
    if (ready != exp_ready)
      fail($sformatf(
           "ready %0d, model %0d (pos %0d, drop %0d, pend %0d, unacked %0d, window %0d)",
           ready,
           exp_ready,
           m_pos,
           m_drop,
           m_pend,
           unacked,
           window
           ));
    if (!ready && m_live && !flush && m_pos == 0 && !m_drop && valid) n_refused++;
    if (int'(o_buffered) != m_pend) fail($sformatf("buffered %0d, model %0d", o_buffered, m_pend));
    if (o_framing != m_framing)
      fail($sformatf("framing event %0d, model %0d", o_framing, m_framing));
    if (o_new_valid != (whole.size() != 0))
      fail($sformatf("new valid %0d, model %0d", o_new_valid, whole.size()));
    else if (o_new_valid) begin
      if (int'(o_new_seq) != whole[0].seq % SEQS)
        fail($sformatf("new seq %0d, model %0d", o_new_seq, whole[0].seq));
      if (o_new_share !== ref_share(whole[0].beat))
        fail($sformatf(
             "share of flit %0d: %h, reference %h",
             whole[0].seq,
             o_new_share,
             ref_share(
                 whole[0].beat
             )
             ));
    end
    if (take && !o_new_valid) fail("take without a flit");

    // Beat stream
    if (stream.size() != 0 && stream[0].at == step) begin
      beat_t e;
      e = stream.pop_front();
      if (!o_beat_valid || int'(o_beat_idx) != e.idx || int'(o_beat_seq) != e.seq % SEQS)
        fail($sformatf(
             "beat %0d of flit %0d missing (valid %0d idx %0d seq %0d)",
             e.idx,
             e.seq,
             o_beat_valid,
             o_beat_idx,
             o_beat_seq
             ));
      else if (o_beat_data !== e.data) fail($sformatf("beat %0d of flit %0d data", e.idx, e.seq));
      else if (o_beat_data[31:0] != e.frame || o_beat_data[39:32] != e.idx)
        fail($sformatf("beat %0d of flit %0d is a splice", e.idx, e.seq));
    end else if (o_beat_valid) fail($sformatf("unexpected beat %0d", o_beat_idx));
    if (stream.size() != 0 && stream[0].at < step) fail("beat schedule slipped");

    // Window, with the replay count as the encoder's take leaves it
    if (m_live && unacked + m_pend > window && window == int'(fk_window) && active)
      fail($sformatf("%0d unacked and %0d buffered past window %0d", unacked, m_pend, window));
    if (window == 1 && unacked + m_pend == 1) n_full_1++;
    if (window == 128 && unacked + m_pend == 128) n_full_128++;

    m_framing = 0;

    // A flit taken at a boundary leaves whole, even with a flush
    if (take && whole.size() != 0) begin
      flit_t f;
      f = whole.pop_front();
      for (int b = 0; b < 4; b++) begin
        beat_t e;
        e.at = step + 1 + b;
        e.idx = b;
        e.seq = f.seq;
        e.data = f.beat[b];
        e.frame = f.frame;
        stream.push_back(e);
      end
      m_pend--;
      n_flits++;
      if (f.frame <= last_frame_out)
        fail($sformatf("frame %0d delivered after %0d", f.frame, last_frame_out));
      last_frame_out = f.frame;
    end

    if (flush) begin
      n_flush++;
      n_lost += m_pend;
      if (m_pos != 0 && !m_drop) n_flush_part++;
      m_drop = m_drop || (m_pos != 0);
      if (valid && ready && last) m_drop = 0;
      m_pos  = 0;
      m_pend = 0;
      m_num  = 0;
      whole.delete();
    end else begin
      if (valid && ready) begin
        if (m_drop) begin
          if (last) m_drop = 0;
        end else begin
          part[m_pos] = (m_pos == 3) ? clear_tail(data) : data;
          if (m_pos == 0) begin
            m_pend++;
            part_frame = int'(data[31:0]);
          end
          if (int'(data[31:0]) != part_frame) part_frame = -1;
          if (last && m_pos != 3) begin
            m_pend--;
            m_framing = 1;
            n_short++;
            m_pos = 0;
          end else if (!last && m_pos == 3) begin
            m_pend--;
            m_framing = 1;
            n_long++;
            m_drop = 1;
            m_pos  = 0;
          end else if (last) begin
            flit_t f;
            f.seq   = m_num;
            f.beat  = part;
            f.frame = part_frame;
            if (part_frame < 0) fail("a whole flit mixes two frames");
            whole.push_back(f);
            m_num = (m_num + 1) % SEQS;
            m_pos = 0;
            good_out++;
          end else m_pos++;
        end
      end
    end
    m_live = 1;
  endtask

  // Upper layer: one beat at a time, held until taken
  task automatic drive_upper(input bit taken);
    if (taken) begin
      drv_pos++;
      if (drv_pos == drv_len) drv_busy = 0;
      s_axis_tvalid = 0;
    end
    if (s_axis_tvalid) return;
    if (!drv_busy) begin
      if (plan.size() == 0) return;
      begin
        frame_t f;
        f = plan.pop_front();
        drv_frame = f.frame;
        drv_len = f.beats;
        drv_pos = 0;
        drv_busy = 1;
        if (f.good) good_sent++;
      end
    end
    if (pause_len > 0 && drv_pos == pause_pos) begin
      pause_len--;
      if (pause_len == 0) n_pause++;
      return;
    end
    if (chance(p_gap)) return;
    s_axis_tvalid = 1;
    s_axis_tdata  = make_beat(drv_frame, drv_pos);
    s_axis_tlast  = (drv_pos == drv_len - 1);
  endtask

  // Encoder and replay controller stand-ins
  task automatic drive_side(input bit took);
    if (took) m_unacked++;
    if (!hold_acks && m_unacked != 0 && chance(p_ack)) m_unacked -= $urandom_range(m_unacked, 1);
    fr_unacked = 8'(m_unacked);
    fe_new_take = ft_new_valid && (step + 1 - last_take >= 4) && chance(p_take) && !fk_flush;
    fk_flush = 0;
    if (p_flush != 0 && chance(p_flush)) fk_flush = 1;
    if (p_idle != 0 && chance(p_idle)) fk_active = !fk_active;
    if (!fk_active) n_inactive++;
  endtask

  task automatic cycle();
    bit v, r, l, fl, act, tk;
    int win, un;
    logic [DATA_W-1:0] d;
    @(posedge clk);
    v = s_axis_tvalid;
    r = s_axis_tready;
    d = s_axis_tdata;
    l = s_axis_tlast;
    fl = fk_flush;
    act = fk_active;
    win = fk_window;
    un = fr_unacked;
    tk = fe_new_take;
    o_new_valid = ft_new_valid;
    o_new_seq = ft_new_seq;
    o_new_share = ft_new_share;
    o_beat_valid = ft_beat_valid;
    o_beat_idx = ft_beat_idx;
    o_beat_seq = ft_beat_seq;
    o_beat_data = ft_beat_data;
    o_buffered = ft_buffered;
    o_framing = ft_ev_framing;
    step++;
    @(negedge clk);
    check_and_step(v, r, d, l, fl, act, win, un, tk);
    if (tk) last_take = step;
    if (fl) m_unacked = 0;
    drive_upper(v && r);
    drive_side(tk && !fl);
  endtask

  task automatic run(input int n);
    repeat (n) cycle();
  endtask

  task automatic knobs(input int take, input int ack, input int gap, input int bad);
    p_take = take;
    p_ack = ack;
    p_gap = gap;
    p_bad = bad;
    p_flush = 0;
    p_idle = 0;
    hold_acks = 0;
  endtask

  // Let the queued frames through and the acks catch up
  task automatic drain();
    int i;
    knobs(100, 50, 0, 0);
    fk_active = 1;
    for (
        i = 0;
        i < 20000 && (plan.size() != 0 || drv_busy || whole.size() != 0
         || stream.size() != 0 || m_unacked != 0);
        i++
    )
      cycle();
    run(10);
    if (plan.size() != 0 || drv_busy || whole.size() != 0 || m_pend != 0)
      fail($sformatf(
           "drain stuck: %0d planned, %0d whole, %0d pending", plan.size(), whole.size(), m_pend));
  endtask

  // Reset the block alone, with the upper layer holding its beat
  task automatic reset_block(input int len);
    @(negedge clk);
    rst_n = 0;
    fe_new_take = 0;
    fk_flush = 0;
    model_reset();
    repeat (len) begin
      @(posedge clk);
      if (s_axis_tready) fail("ready in reset");
      step++;
      @(negedge clk);
    end
    if (ft_new_valid || ft_beat_valid || ft_buffered != 0) fail("outputs not cleared in reset");
    rst_n = 1;
  endtask

  initial begin
    errors = 0;
    step = 0;
    next_frame = 1;
    last_frame_out = 0;
    m_unacked = 0;
    pause_len = 0;
    drv_busy = 0;
    model_reset();
    knobs(60, 30, 20, 0);

    $display("tx: reference CRC and parity on the worked example");
    check_reference();

    // First beat offered in the first cycle after reset
    $display("tx: reset and an access in the first cycle after it");
    plan_frames(4);
    drive_upper(0);
    reset_block(3);
    n_first++;
    run(40);
    drain();

    $display("tx: random traffic with gaps and encoder stalls");
    knobs(40, 20, 30, 0);
    plan_frames(600);
    run(6000);
    drain();

    $display("tx: short and long frames among good ones");
    knobs(50, 30, 20, 25);
    plan_frames(400);
    run(5000);
    drain();
    $display("tx: %0d short and %0d long frames discarded", n_short, n_long);

    $display("tx: window 1");
    knobs(100, 10, 0, 0);
    fk_window = 1;
    plan_frames(100);
    run(3000);
    drain();

    $display("tx: window 128 held full, then released");
    knobs(100, 0, 0, 0);
    fk_window = 128;
    hold_acks = 1;
    plan_frames(200);
    run(1200);
    if (m_unacked + m_pend != 128)
      fail($sformatf("window 128 not filled: %0d", m_unacked + m_pend));
    hold_acks = 0;
    p_ack = 20;
    drain();

    // A partly sent flit waits through a long pause and is never numbered
    $display("tx: long pause after beat 1");
    knobs(100, 30, 0, 0);
    plan_frames(3);
    pause_pos = 2;
    pause_len = 3000;
    run(3200);
    drain();

    // Reset in the middle of a flit: framing re-locks at the next TLAST
    $display("tx: reset after beats 0 and 1 of a flit");
    repeat (10) begin
      knobs(60, 30, 0, 0);
      plan_frames(6);
      while (!(drv_busy && drv_pos == 2)) cycle();
      n_reset_mid++;
      reset_block($urandom_range(3, 1));
      m_unacked  = 0;
      fr_unacked = 0;
      plan_frames(5);
      drain();
    end

    $display("tx: flushes and link state changes under traffic");
    knobs(50, 20, 20, 10);
    p_flush = 1;
    p_idle  = 1;
    plan_frames(1500);
    run(15000);
    drain();

    $display(
        "tx: %0d flits, %0d framing errors (%0d short, %0d long), %0d flushes (%0d mid-frame), %0d lost",
        n_flits, n_short + n_long, n_short, n_long, n_flush, n_flush_part, n_lost);
    $display(
        "tx: window full at 1 for %0d and at 128 for %0d cycles, %0d refused first beats, %0d pauses, %0d resets mid-flit",
        n_full_1, n_full_128, n_refused, n_pause, n_reset_mid);
    if (n_short == 0 || n_long == 0) fail("short or long frame not exercised");
    if (n_full_1 == 0 || n_full_128 == 0) fail("window limit 1 or 128 not reached");
    if (n_flush_part == 0 || n_lost == 0) fail("flush in mid-frame not exercised");
    if (n_pause == 0 || n_reset_mid == 0 || n_first == 0 || n_inactive == 0)
      fail("pause, reset or link state not exercised");

    if (errors == 0) $display("PASS: pal_fl_tx unit test, %0d steps", step);
    else $display("FAIL: pal_fl_tx unit test, %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #4000000;
    $error("tx: watchdog expired");
    $finish;
  end

endmodule
