// Encoder and decoder loop testbench

`timescale 1ns / 1ps

module tb;

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"

  import "DPI-C" function int unsigned pal_zlib_crc32(
    input bit [2047:0] data,
    input int unsigned len
  );

  typedef bit [2047:0] flit_t;
  typedef bit [63:0] hdr_t;

  localparam int SEQ_SPACE = 1 << PAL_FL_SEQ_W;
  localparam int HIST = 32;
  localparam int CHAN_DELAY = 5;
  localparam int OUT_DELAY = 5;

  // Clock, resets and DUTs
  logic clk = 1'b0;
  logic enc_rst_n = 1'b1;
  logic dec_rst_n = 1'b1;
  always #1.25 clk = ~clk;
  initial begin
    #0.5;
    enc_rst_n = 1'b0;
    dec_rst_n = 1'b0;
  end

  logic fk_active = 1'b0;
  logic fk_flush = 1'b0;
  logic fk_send_init = 1'b0;
  logic fk_send_init_ack = 1'b0;
  logic [PAL_FL_TAG_W-1:0] fk_tag = '0;
  logic [PAL_FL_TAG_W-1:0] fk_echo = '0;
  logic [PAL_FL_TIMER_W-1:0] fk_ack_bound = 16'd32;
  logic [PAL_FL_TIMER_W-1:0] fk_refresh = 16'd1024;
  logic ft_new_valid = 1'b0;
  logic [PAL_FL_SEQ_W-1:0] ft_new_seq = '0;
  logic [PAL_FL_SHARE_W-1:0] ft_new_share = '0;
  logic ft_beat_valid = 1'b0;
  logic [PAL_FL_BEAT_W-1:0] ft_beat_idx = '0;
  logic [PAL_FL_DATA_W-1:0] ft_beat_data = '0;
  logic fr_rpl_valid = 1'b0;
  logic [PAL_FL_SEQ_W-1:0] fr_rpl_seq = '0;
  logic [PAL_FL_SHARE_W-1:0] fr_rpl_share = '0;
  logic fr_beat_valid = 1'b0;
  logic [PAL_FL_BEAT_W-1:0] fr_beat_idx = '0;
  logic [PAL_FL_DATA_W-1:0] fr_beat_data = '0;
  logic [PAL_FL_SEQ_W-1:0] fr_next_tx = '0;
  logic [PAL_FL_SEQ_W-1:0] fq_ack = '1;
  logic fq_nak_valid = 1'b0;
  logic [PAL_FL_NAK_W-1:0] fq_nak_kind = '0;
  logic [PAL_FL_SEQ_W-1:0] fq_nak_first = '0;
  logic [PAL_FL_NAK_CNT_W-1:0] fq_nak_cnt = '0;

  wire phy_tx_valid;
  wire phy_tx_flit_start;
  wire [PAL_FL_DATA_W-1:0] phy_tx_data;
  wire fe_new_take;
  wire fe_rpl_take;
  wire fe_nak_take;
  wire fe_init_sent;
  wire fe_init_ack_sent;
  wire fe_ev_snak_sent;
  wire fe_ev_gnak_sent;

  pal_fl_enc u_enc (
      .clk(clk),
      .rst_n(enc_rst_n),
      .fk_active(fk_active),
      .fk_flush(fk_flush),
      .fk_send_init(fk_send_init),
      .fk_send_init_ack(fk_send_init_ack),
      .fk_tag(fk_tag),
      .fk_echo(fk_echo),
      .fk_ack_bound(fk_ack_bound),
      .fk_refresh(fk_refresh),
      .ft_new_valid(ft_new_valid),
      .ft_new_seq(ft_new_seq),
      .ft_new_share(ft_new_share),
      .ft_beat_valid(ft_beat_valid),
      .ft_beat_idx(ft_beat_idx),
      .ft_beat_data(ft_beat_data),
      .fr_rpl_valid(fr_rpl_valid),
      .fr_rpl_seq(fr_rpl_seq),
      .fr_rpl_share(fr_rpl_share),
      .fr_beat_valid(fr_beat_valid),
      .fr_beat_idx(fr_beat_idx),
      .fr_beat_data(fr_beat_data),
      .fr_next_tx(fr_next_tx),
      .fq_ack(fq_ack),
      .fq_nak_valid(fq_nak_valid),
      .fq_nak_kind(fq_nak_kind),
      .fq_nak_first(fq_nak_first),
      .fq_nak_cnt(fq_nak_cnt),
      .phy_link_up(1'b1),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx_flit_start(phy_tx_flit_start),
      .phy_tx_data(phy_tx_data),
      .fe_new_take(fe_new_take),
      .fe_rpl_take(fe_rpl_take),
      .fe_nak_take(fe_nak_take),
      .fe_init_sent(fe_init_sent),
      .fe_init_ack_sent(fe_init_ack_sent),
      .fe_ev_snak_sent(fe_ev_snak_sent),
      .fe_ev_gnak_sent(fe_ev_gnak_sent)
  );

  logic phy_rx_valid = 1'b0;
  logic phy_rx_flit_start = 1'b0;
  logic [PAL_FL_DATA_W-1:0] phy_rx_data = '0;
  logic phy_link_up = 1'b1;
  logic [PAL_FL_SEQ_W-1:0] fr_oldest = '0;
  logic [PAL_FL_SEQ_W-1:0] dec_next_tx = '0;
  logic [PAL_FL_SEQ_W-1:0] fq_expected = '0;

  wire fd_rx_valid;
  wire [PAL_FL_TYPE_W-1:0] fd_rx_type;
  wire [PAL_FL_SEQ_W-1:0] fd_rx_seq;
  wire [PAL_FL_SEQ_W-1:0] fd_rx_ack;
  wire [PAL_FL_NAK_W-1:0] fd_rx_nak;
  wire [PAL_FL_SEQ_W-1:0] fd_rx_nak_first;
  wire [PAL_FL_NAK_CNT_W-1:0] fd_rx_nak_cnt;
  wire [PAL_FL_TAG_W-1:0] fd_rx_tag;
  wire [PAL_FL_TAG_W-1:0] fd_rx_echo;
  wire fd_beat_valid;
  wire [PAL_FL_BEAT_W-1:0] fd_beat_idx;
  wire [PAL_FL_DATA_W-1:0] fd_beat_data;
  wire [PAL_FL_CORR_W-1:0] fd_ev_corr_bytes;
  wire fd_ev_corr_flit;
  wire fd_ev_uncorr;
  wire fd_ev_crc_err;
  wire fd_ev_hdr_err;
  wire fd_ev_cut;

  pal_fl_dec u_dec (
      .clk(clk),
      .rst_n(dec_rst_n),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_flit_start(phy_rx_flit_start),
      .phy_rx_data(phy_rx_data),
      .phy_link_up(phy_link_up),
      .fr_oldest(fr_oldest),
      .fr_next_tx(dec_next_tx),
      .fq_expected(fq_expected),
      .fd_rx_valid(fd_rx_valid),
      .fd_rx_type(fd_rx_type),
      .fd_rx_seq(fd_rx_seq),
      .fd_rx_ack(fd_rx_ack),
      .fd_rx_nak(fd_rx_nak),
      .fd_rx_nak_first(fd_rx_nak_first),
      .fd_rx_nak_cnt(fd_rx_nak_cnt),
      .fd_rx_tag(fd_rx_tag),
      .fd_rx_echo(fd_rx_echo),
      .fd_beat_valid(fd_beat_valid),
      .fd_beat_idx(fd_beat_idx),
      .fd_beat_data(fd_beat_data),
      .fd_ev_corr_bytes(fd_ev_corr_bytes),
      .fd_ev_corr_flit(fd_ev_corr_flit),
      .fd_ev_uncorr(fd_ev_uncorr),
      .fd_ev_crc_err(fd_ev_crc_err),
      .fd_ev_hdr_err(fd_ev_hdr_err),
      .fd_ev_cut(fd_ev_cut)
  );

  // Scoreboard
  int cyc = 0;
  int checks_passed = 0;
  int checks_failed = 0;
  int max_errors = 20;

  task automatic check(input bit ok, input string what);
    if (ok) checks_passed++;
    else begin
      checks_failed++;
      if (checks_failed <= max_errors) $error("cycle %0d: %s", cyc, what);
    end
  endtask

  // Reed-Solomon and CRC model, from exp and log tables

  bit [7:0] gf_exp[0:254];
  int gf_log[0:255];

  function automatic bit [7:0] gf_mul(input bit [7:0] a, input bit [7:0] b);
    if (a == 0 || b == 0) return 8'd0;
    return gf_exp[(gf_log[a] + gf_log[b]) % 255];
  endfunction

  task automatic gf_init();
    bit [8:0] x;
    x = 9'd1;
    for (int i = 0; i < 255; i++) begin
      gf_exp[i] = x[7:0];
      gf_log[x[7:0]] = i;
      x = x << 1;
      if (x[8]) x = x ^ 9'h11D;
    end
  endtask

  // Fill the parity of every interleave by long division
  function automatic flit_t rs_encode(input flit_t f);
    bit [7:0] r1, r0, fb;
    for (int k = 0; k < 4; k++) begin
      r1 = 0;
      r0 = 0;
      for (int j = 0; j < 62; j++) begin
        fb = f[8*(4*j+k)+:8] ^ r1;
        r1 = r0 ^ gf_mul(fb, 8'd3);
        r0 = gf_mul(fb, 8'd2);
      end
      f[8*(248+k)+:8] = r1;
      f[8*(252+k)+:8] = r0;
    end
    return f;
  endfunction

  // Decode: corrected flit, uncorrectable flag and corrected byte count
  function automatic void rs_decode(input flit_t f, output flit_t fixed, output bit uncorr,
                                    output int fixes);
    bit [7:0] s0, s1, c;
    int p;
    fixed  = f;
    uncorr = 0;
    fixes  = 0;
    for (int k = 0; k < 4; k++) begin
      s0 = 0;
      s1 = 0;
      for (int j = 0; j < 64; j++) begin
        c  = f[8*(4*j+k)+:8];
        s0 = s0 ^ c;
        if (c != 0) s1 = s1 ^ gf_exp[(gf_log[c] + 63 - j) % 255];
      end
      if (s0 == 0 && s1 == 0) continue;
      if (s0 == 0 || s1 == 0) begin
        uncorr = 1;
        continue;
      end
      p = (gf_log[s1] - gf_log[s0] + 255) % 255;
      if (p > 63) begin
        uncorr = 1;
        continue;
      end
      fixed[8*(4*(63-p)+k)+:8] = fixed[8*(4*(63-p)+k)+:8] ^ s0;
      fixes++;
    end
  endfunction

  function automatic bit [31:0] crc_of(input flit_t f, input int len);
    return pal_zlib_crc32(f, len);
  endfunction

  // Whole flit from a payload and a header
  function automatic flit_t make_flit(input flit_t payload, input hdr_t hdr);
    flit_t f;
    f = payload;
    f[2047:8*236] = '0;
    f[8*236+:64] = hdr;
    f[8*244+:32] = crc_of(f, 244);
    return rs_encode(f);
  endfunction

  // Payload share: CRC register after 236 bytes and the parity of the
  // payload alone
  function automatic bit [95:0] share_of(input flit_t payload);
    flit_t f;
    f = payload;
    f[2047:8*236] = '0;
    f = rs_encode(f);
    return {f[8*248+:64], ~crc_of(f, 236)};
  endfunction

  function automatic flit_t rand_payload();
    flit_t f;
    for (int w = 0; w < 64; w++) f[32*w+:32] = $urandom();
    f[2047:8*236] = '0;
    return f;
  endfunction

  function automatic hdr_t pack_hdr(input int seq, input int ack, input int typ, input int nak,
                                    input int first, input int cnt, input int tag, input int echo);
    hdr_t h;
    h = '0;
    h[PAL_FL_HDR_SEQ_LSB+:10] = seq;
    h[PAL_FL_HDR_ACK_LSB+:10] = ack;
    h[PAL_FL_HDR_TYPE_LSB+:3] = typ;
    h[PAL_FL_HDR_NAK_LSB+:2] = nak;
    h[PAL_FL_HDR_NAK_FIRST_LSB+:10] = first;
    h[PAL_FL_HDR_NAK_CNT_LSB+:4] = cnt;
    h[PAL_FL_HDR_TAG_LSB+:10] = tag;
    h[PAL_FL_HDR_ECHO_LSB+:10] = echo;
    return h;
  endfunction

  // Impossible header, from the receive check rules
  function automatic bit hdr_impossible(input hdr_t h, input int oldest, input int next,
                                        input int expected);
    int typ, nak, cnt, span, off, seq_off;
    typ = h[PAL_FL_HDR_TYPE_LSB+:3];
    if (typ >= 4) return 1;
    if (typ >= 2) return 0;
    nak = h[PAL_FL_HDR_NAK_LSB+:2];
    cnt = h[PAL_FL_HDR_NAK_CNT_LSB+:4];
    if (nak == 3) return 1;
    if (nak == 1 && cnt == 0) return 1;
    span = (next - oldest + SEQ_SPACE) % SEQ_SPACE;
    off  = (int'(h[PAL_FL_HDR_ACK_LSB+:10]) - oldest + 1 + SEQ_SPACE) % SEQ_SPACE;
    if (off > span) return 1;
    if (nak == 1) begin
      off = (int'(h[PAL_FL_HDR_NAK_FIRST_LSB+:10]) - oldest + 1 + SEQ_SPACE) % SEQ_SPACE;
      if (off + cnt - 1 > span) return 1;
    end
    seq_off = (int'(h[PAL_FL_HDR_SEQ_LSB+:10]) - expected + SEQ_SPACE) % SEQ_SPACE;
    if (typ == 0 && !(seq_off < 128 || seq_off >= 768)) return 1;
    if (typ == 1 && seq_off > 128) return 1;
    return 0;
  endfunction

  // Worked examples of the flit format
  task automatic format_examples();
    flit_t p, f;
    hdr_t h;
    for (int i = 0; i < 236; i++) p[8*i+:8] = i;
    h = pack_hdr(5, 3, 0, 1, 7, 2, 0, 0);
    f = make_flit(p, h);
    check(h == 64'h000000100E800C05, "worked example header");
    check(f[8*244+:32] == 32'hA1060307, "worked example CRC");
    check(f[8*248+:64] == 64'h4fa469c00fcc8b3e, "worked example parity");
    h = pack_hdr(0, 0, 2, 0, 0, 0, 1, 0);
    f = make_flit('0, h);
    check(h == 64'h0000008000200000, "INIT example header");
    check(f[8*244+:32] == 32'h0868DF1D, "INIT example CRC");
    check(f[8*248+:64] == 64'h100da31d1845_7c80, "INIT example parity");
  endtask

  // Encoder environment. Inputs are driven at the falling edge from what was
  // sampled at the rising edge, as registers would.

  typedef struct {
    bit valid;
    int seq;
    flit_t payload;
  } src_t;

  src_t new_q[$];
  src_t rpl_q[$];
  typedef struct {
    int kind;
    int first;
    int cnt;
  } nak_t;
  nak_t nak_q[$];

  // Inputs as seen by the encoder in each cycle
  typedef struct {
    bit active, send_init, send_init_ack, new_valid, rpl_valid, nak_valid, flush, nak_take;
    int new_seq, rpl_seq, next_tx, ack, nak_kind, nak_first, nak_cnt, tag, echo;
    int ack_bound, refresh;
    flit_t new_payload, rpl_payload;
  } env_t;
  env_t env_hist[HIST];

  int p_new = 50;
  int p_rpl = 10;
  int p_ack = 5;
  int p_nak = 3;
  int p_init = 0;
  int p_active_flip = 0;
  int p_flush = 0;
  int new_gap = 0;
  int rpl_gap = 0;
  int next_seq = 0;
  int env_oldest = 1;
  int env_next = 1;
  int new_beats = -1;
  int rpl_beats = -1;
  flit_t new_beat_flit, rpl_beat_flit;

  // Ack and NAK drawn mostly inside the decoder's sender range
  function automatic int draw_ack();
    int span = (env_next - env_oldest + SEQ_SPACE) % SEQ_SPACE;
    if ($urandom_range(0, 49) == 0) return $urandom_range(0, SEQ_SPACE - 1);
    return (env_oldest - 1 + $urandom_range(0, span) + SEQ_SPACE) % SEQ_SPACE;
  endfunction

  function automatic src_t draw_src(input int seq);
    src_t s;
    s.valid = 1;
    s.seq = seq % SEQ_SPACE;
    s.payload = rand_payload();
    return s;
  endfunction

  // Present the head of a source queue
  task automatic drive_sources();
    ft_new_valid = new_q.size() > 0 && new_gap == 0;
    if (new_q.size() > 0) begin
      ft_new_seq   = new_q[0].seq;
      ft_new_share = share_of(new_q[0].payload);
    end
    fr_rpl_valid = rpl_q.size() > 0 && rpl_gap == 0;
    if (rpl_q.size() > 0) begin
      fr_rpl_seq   = rpl_q[0].seq;
      fr_rpl_share = share_of(rpl_q[0].payload);
    end
    fq_nak_valid = nak_q.size() > 0;
    if (nak_q.size() > 0) begin
      fq_nak_kind  = nak_q[0].kind;
      fq_nak_first = nak_q[0].first;
      fq_nak_cnt   = nak_q[0].cnt;
    end else begin
      fq_nak_kind  = '0;
      fq_nak_first = '0;
      fq_nak_cnt   = '0;
    end
  endtask

  // One step of the environment after the rising edge of cycle cyc
  bit s_new_take, s_rpl_take, s_nak_take, s_init_sent, s_init_ack_sent;

  task automatic env_step();
    // Source beats of a taken flit
    ft_beat_valid = 0;
    fr_beat_valid = 0;
    if (s_new_take) begin
      new_beat_flit = new_q[0].payload;
      void'(new_q.pop_front());
      new_beats = 0;
      new_gap = $urandom_range(0, 3) == 0 ? $urandom_range(1, 12) : 0;
    end else if (new_beats >= 0) new_beats++;
    if (new_beats > 3) new_beats = -1;
    if (new_beats >= 0) begin
      ft_beat_valid = 1;
      ft_beat_idx   = new_beats;
      ft_beat_data  = new_beat_flit[512*new_beats+:512];
    end
    if (s_rpl_take) begin
      rpl_beat_flit = rpl_q[0].payload;
      void'(rpl_q.pop_front());
      rpl_beats = 0;
      rpl_gap   = $urandom_range(0, 1) == 0 ? $urandom_range(1, 8) : 0;
    end else if (rpl_beats >= 0) rpl_beats++;
    if (rpl_beats > 3) rpl_beats = -1;
    if (rpl_beats >= 0) begin
      fr_beat_valid = 1;
      fr_beat_idx   = rpl_beats;
      fr_beat_data  = rpl_beat_flit[512*rpl_beats+:512];
    end
    if (new_gap > 0) new_gap--;
    if (rpl_gap > 0) rpl_gap--;

    // NAK queue head leaves with the flit it was bound into
    if (s_nak_take) void'(nak_q.pop_front());
    if (s_init_sent) fk_send_init = 0;
    if (s_init_ack_sent) fk_send_init_ack = 0;

    // New traffic
    if (new_q.size() < 2 && $urandom_range(0, 99) < p_new) begin
      new_q.push_back(draw_src(next_seq));
      next_seq++;
      fr_next_tx = next_seq % SEQ_SPACE;
    end
    if (rpl_q.size() < 2 && $urandom_range(0, 99) < p_rpl) begin
      rpl_q.push_back(draw_src(fq_expected + $urandom_range(0, 100)));
    end
    if ($urandom_range(0, 99) < p_ack) fq_ack = draw_ack();
    if (nak_q.size() < 4 && $urandom_range(0, 99) < p_nak) begin
      nak_t n;
      n.kind = $urandom_range(1, 2);
      n.cnt = n.kind == 1 ? $urandom_range(1, 3) : 0;
      n.first = n.kind == 1 ? (env_oldest + $urandom_range(0, 2)) % SEQ_SPACE :
          (fq_ack + 1) % SEQ_SPACE;
      nak_q.push_back(n);
    end
    if (!fk_send_init && !fk_send_init_ack && $urandom_range(0, 999) < p_init) begin
      if ($urandom_range(0, 1)) fk_send_init = 1;
      else fk_send_init_ack = 1;
      fk_tag  = $urandom_range(0, SEQ_SPACE - 1);
      fk_echo = $urandom_range(0, SEQ_SPACE - 1);
      if ($urandom_range(0, 3) == 0) begin
        fk_send_init = 1;
        fk_send_init_ack = 1;
      end
    end
    if ($urandom_range(0, 999) < p_active_flip) fk_active = !fk_active;
    fk_flush = $urandom_range(0, 999) < p_flush;
    drive_sources();
  endtask

  // Record what the encoder sees in this cycle
  task automatic record_env();
    env_t e;
    e.active = fk_active;
    e.send_init = fk_send_init;
    e.send_init_ack = fk_send_init_ack;
    e.new_valid = ft_new_valid;
    e.rpl_valid = fr_rpl_valid;
    e.nak_valid = fq_nak_valid;
    e.flush = fk_flush;
    e.nak_take = fe_nak_take;
    e.ack_bound = fk_ack_bound;
    e.refresh = fk_refresh;
    e.new_seq = ft_new_seq;
    e.rpl_seq = fr_rpl_seq;
    e.next_tx = fr_next_tx;
    e.ack = fq_ack;
    e.nak_kind = fq_nak_kind;
    e.nak_first = fq_nak_first;
    e.nak_cnt = fq_nak_cnt;
    e.tag = fk_tag;
    e.echo = fk_echo;
    e.new_payload = new_q.size() > 0 ? new_q[0].payload : '0;
    e.rpl_payload = rpl_q.size() > 0 ? rpl_q[0].payload : '0;
    env_hist[cyc%HIST] = e;
  endtask

  // Encoder output monitor

  int tx_beat = -1;
  flit_t tx_flit;
  int enc_flits = 0;
  int enc_kind_count[4];
  int quiet_check = 0;
  int last_bind = 0;
  int ack_c0 = -1;
  int bound_ack = SEQ_SPACE - 1;
  int take_seen[HIST];
  int due_hist[HIST];
  bit pulse_nak[HIST];
  bit pulse_init[HIST];
  bit pulse_init_ack[HIST];

  hdr_t tx_want_hdr;
  flit_t tx_want_payload;
  int tx_want_kind;

  // Work out the flit the boundary of cycle t must have chosen
  task automatic note_bind(input int t);
    env_t e;
    int kind;
    bit flow;
    e = env_hist[t%HIST];
    if (e.send_init_ack) kind = 3;
    else if (e.send_init) kind = 2;
    else if (e.rpl_valid && e.active) kind = 4;
    else if (e.new_valid && e.active) kind = 0;
    else if (e.active) kind = 1;
    else kind = -1;
    check(kind >= 0, "flit started outside ACTIVE without a link request");
    tx_want_kind = kind;
    tx_want_payload = '0;
    flow = 0;
    case (kind)
      3: tx_want_hdr = pack_hdr(e.active, 0, 3, 0, 0, 0, e.tag, e.echo);
      2: tx_want_hdr = pack_hdr(0, 0, 2, 0, 0, 0, e.tag, 0);
      default: begin
        int seq;
        flow = 1;
        seq = kind == 4 ? e.rpl_seq : kind == 0 ? e.new_seq : e.next_tx;
        tx_want_hdr = pack_hdr(seq, e.ack, kind == 1 ? 1 : 0, e.nak_valid ? e.nak_kind : 0,
                               e.nak_valid ? e.nak_first : 0, e.nak_valid ? e.nak_cnt : 0, 0,
                               0);
        tx_want_payload = kind == 4 ? e.rpl_payload : kind == 0 ? e.new_payload : '0;
      end
    endcase

    // Takes and events that go with the boundary
    check(take_seen[t%HIST] == (kind == 0 ? 1 : kind == 4 ? 2 : 0), "take at the boundary");
    take_seen[t%HIST] = 0;
    check(pulse_nak[t%HIST] == (flow && e.nak_valid), "fe_nak_take at the boundary");
    check(pulse_init[t%HIST] == (kind == 2), "fe_init_sent at the boundary");
    check(pulse_init_ack[t%HIST] == (kind == 3), "fe_init_ack_sent at the boundary");
    pulse_nak[t%HIST] = 0;
    pulse_init[t%HIST] = 0;
    pulse_init_ack[t%HIST] = 0;

    // Control flit timing, from the cycle the ack or NAK began to wait
    if (flow) begin
      int due, start;
      start = t + 2;
      due = due_hist[t%HIST];
      if (kind == 1) begin
        check(start >= due, $sformatf(
              "control flit left at %0d, due at %0d (last bind %0d, c0 %0d, B %0d, R %0d)",
              start, due, last_bind, ack_c0, e.ack_bound, e.refresh));
        if (quiet_check) begin
          check(start <= due + 4, $sformatf(
                "control flit left at %0d, due at %0d (last bind %0d, c0 %0d, B %0d, R %0d)",
                start, due, last_bind, ack_c0, e.ack_bound, e.refresh));
        end
      end
      last_bind = t;
      bound_ack = e.ack;
      ack_c0 = -1;
      for (int c = t + 1; c <= cyc; c++) ack_step(env_hist[c%HIST], c);
    end
  endtask

  // Judge one whole transmitted flit
  task automatic judge_tx(input flit_t f);
    hdr_t h;
    h = f[8*236+:64];
    enc_flits++;
    check(h == tx_want_hdr, $sformatf("header %016h, expected %016h (kind %0d)", h, tx_want_hdr,
                                       tx_want_kind));
    check(f == make_flit(tx_want_payload, tx_want_hdr), $sformatf("flit body of kind %0d",
                                                                    tx_want_kind));
    if (tx_want_kind >= 0) enc_kind_count[tx_want_kind%4]++;
  endtask

  // Track the first cycle with an unsent ack or a waiting NAK. Outside
  // ACTIVE only an ack that differs from the one sent keeps waiting.
  task automatic ack_step(input env_t e, input int c);
    if (e.flush) begin
      ack_c0 = -1;
      bound_ack = SEQ_SPACE - 1;
      last_bind = c;
    end else begin
      if (!e.active) last_bind = c;
      if (e.ack != bound_ack || (e.active && e.nak_valid)) begin
        if (ack_c0 < 0) ack_c0 = c;
      end else if (!e.active) begin
        ack_c0 = -1;
      end
    end
  endtask

  task automatic track_ack(input env_t e);
    ack_step(e, cyc);
    due_hist[cyc%HIST] = last_bind + e.refresh;
    if (ack_c0 >= 0 && ack_c0 + e.ack_bound < due_hist[cyc%HIST]) begin
      due_hist[cyc%HIST] = ack_c0 + e.ack_bound;
    end
  endtask

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  always @(posedge clk) begin
    if (!enc_rst_n) begin
      tx_beat = -1;
      bound_ack = SEQ_SPACE - 1;
      ack_c0 = -1;
      last_bind = cyc;
      for (int i = 0; i < HIST; i++) begin
        take_seen[i] = 0;
        pulse_nak[i] = 0;
        pulse_init[i] = 0;
        pulse_init_ack[i] = 0;
      end
    end else begin
      record_env();
      track_ack(env_hist[cyc%HIST]);
      take_seen[cyc%HIST] = fe_new_take ? 1 : fe_rpl_take ? 2 : 0;
      check(!(fe_new_take && fe_rpl_take), "two takes at once");
      check(!pulse_nak[(cyc+HIST-4)%HIST], "fe_nak_take without a flit");
      check(!pulse_init[(cyc+HIST-4)%HIST], "fe_init_sent without a flit");
      check(!pulse_init_ack[(cyc+HIST-4)%HIST], "fe_init_ack_sent without a flit");
      pulse_nak[cyc%HIST] = fe_nak_take;
      pulse_init[cyc%HIST] = fe_init_sent;
      pulse_init_ack[cyc%HIST] = fe_init_ack_sent;
      check(fe_ev_snak_sent == (env_hist[(cyc+HIST-1)%HIST].nak_take &&
                                env_hist[(cyc+HIST-1)%HIST].nak_kind == 1), "fe_ev_snak_sent");
      check(fe_ev_gnak_sent == (env_hist[(cyc+HIST-1)%HIST].nak_take &&
                                env_hist[(cyc+HIST-1)%HIST].nak_kind == 2), "fe_ev_gnak_sent");
      if (take_seen[(cyc+HIST-8)%HIST] != 0) begin
        check(0, "take without a flit");
        take_seen[(cyc+HIST-8)%HIST] = 0;
      end

      // Beats of a flit, four in a row
      if (tx_beat >= 0) begin
        check(phy_tx_valid && !phy_tx_flit_start, "flit beats consecutive");
        tx_flit[512*tx_beat+:512] = phy_tx_data;
        tx_beat++;
        if (tx_beat == 4) begin
          judge_tx(tx_flit);
          tx_beat = -1;
        end
      end else if (phy_tx_valid) begin
        check(phy_tx_flit_start, "beat outside a flit");
        tx_flit[511:0] = phy_tx_data;
        tx_beat = 1;
        note_bind(cyc - 2);
      end
    end
  end

  // Channel and decoder stimulus

  typedef struct {
    bit valid;
    bit start;
    bit link_up;
    bit [511:0] data;
  } rx_beat_t;
  rx_beat_t rx_sched[int];
  int from_encoder = 1;
  int p_err = 0;
  int chan_flit_beat = -1;
  flit_t chan_flit;
  int err_kind_count[8];

  // Corrupt a flit the way one of the error kinds says
  function automatic flit_t corrupt(input flit_t f, input int kind);
    int pos, lane, n;
    case (kind)
      1: begin  // one to four bad bytes, each in its own interleave
        n = $urandom_range(1, 4);
        for (int k = 0; k < n; k++) begin
          pos = 4 * $urandom_range(0, 63) + k;
          f[8*pos+:8] = f[8*pos+:8] ^ 8'($urandom_range(1, 255));
        end
      end
      2: begin  // two bad bytes in one interleave
        lane = $urandom_range(0, 3);
        pos  = $urandom_range(0, 31);
        f[8*(4*pos+lane)+:8] = f[8*(4*pos+lane)+:8] ^ 8'($urandom_range(1, 255));
        pos = $urandom_range(32, 63);
        f[8*(4*pos+lane)+:8] = f[8*(4*pos+lane)+:8] ^ 8'($urandom_range(1, 255));
      end
      3: begin  // a burst of up to 25 bits
        n   = $urandom_range(1, 25);
        pos = $urandom_range(0, 2048 - n);
        f[pos] = ~f[pos];
        f[pos+n-1] = ~f[pos+n-1];
        for (int b = 1; b < n - 1; b++) if ($urandom_range(0, 1)) f[pos+b] = ~f[pos+b];
      end
      4: begin  // a 26-bit burst over five bytes
        pos = 8 * $urandom_range(0, 250) + 7;
        f[pos] = ~f[pos];
        f[pos+25] = ~f[pos+25];
      end
      5: begin  // a header with code and CRC rewritten
        hdr_t h;
        h = f[8*236+:64];
        case ($urandom_range(0, 5))
          0: h[PAL_FL_HDR_TYPE_LSB+:3] = $urandom_range(4, 7);
          1: h[PAL_FL_HDR_NAK_LSB+:2] = 3;
          2: begin
            h[PAL_FL_HDR_NAK_LSB+:2] = 1;
            h[PAL_FL_HDR_NAK_CNT_LSB+:4] = 0;
          end
          3: h[PAL_FL_HDR_ACK_LSB+:10] = $urandom_range(0, SEQ_SPACE - 1);
          4: h[PAL_FL_HDR_SEQ_LSB+:10] = $urandom_range(0, SEQ_SPACE - 1);
          default: h[63:59] = $urandom_range(1, 31);
        endcase
        f[8*236+:64] = h;
        f[8*244+:32] = crc_of(f, 244);
        f = rs_encode(f);
      end
      6: begin  // a bad CRC with the code rewritten
        // Draw the byte first, because Verilator draws a random index of a
        // compound assignment twice
        pos = 8 * $urandom_range(0, 235);
        f[pos+:8] ^= 8'($urandom_range(1, 255));
        f = rs_encode(f);
      end
      default: ;
    endcase
    return f;
  endfunction

  // Schedule a whole flit on the decoder input, optionally cut
  task automatic schedule_flit(input int at, input flit_t f, input int cut_kind,
                               input int cut_beat);
    rx_beat_t b;
    for (int k = 0; k < 4; k++) begin
      b.valid = 1;
      b.start = k == 0;
      b.link_up = 1;
      b.data = f[512*k+:512];
      if (cut_kind != 0 && k == cut_beat) begin
        case (cut_kind)
          1: b.valid = 0;
          2: b.start = 1;
          default: b.link_up = 0;
        endcase
        if (cut_kind == 2) begin
          rx_sched[at+k] = b;
          return;
        end
      end
      rx_sched[at+k] = b;
      if (cut_kind != 0 && k == cut_beat) return;
    end
  endtask

  // Forward encoder flits to the decoder through the channel
  always @(posedge clk) begin
    if (from_encoder && enc_rst_n) begin
      if (chan_flit_beat >= 0) begin
        chan_flit[512*chan_flit_beat+:512] = phy_tx_data;
        chan_flit_beat++;
        if (chan_flit_beat == 4) begin
          int kind;
          kind = $urandom_range(0, 99) < p_err ? $urandom_range(1, 6) : 0;
          err_kind_count[kind]++;
          schedule_flit(cyc - 3 + CHAN_DELAY, corrupt(chan_flit, kind), 0, 0);
          chan_flit_beat = -1;
        end
      end else if (phy_tx_valid && phy_tx_flit_start) begin
        chan_flit[511:0] = phy_tx_data;
        chan_flit_beat = 1;
      end
    end else begin
      chan_flit_beat = -1;
    end
  end

  // Decoder model and monitor

  typedef struct {
    int due;
    bit pass;
    bit uncorr;
    bit crc_err;
    bit hdr_err;
    int fixes;
    flit_t fixed;
  } outcome_t;
  outcome_t out_q[$];
  flit_t pend_flit[$];
  int pend_at[$];

  int rx_beat = -1;
  bit dec_seen_reset_end = 0;
  flit_t rx_flit;
  bit cut_at[int];
  int dec_flits = 0;
  int bin_pass = 0, bin_uncorr = 0, bin_crc = 0, bin_hdr = 0, bin_cut = 0, bin_fixed = 0;
  int bin_data_beats = 0;
  int deliver_beat = -1;
  flit_t deliver_flit;

  // Judge a whole flit at the check, with the ranges of that cycle
  task automatic judge_rx(input flit_t f);
    outcome_t o;
    bit [31:0] crc;
    int typ;
    rs_decode(f, o.fixed, o.uncorr, o.fixes);
    crc = crc_of(o.fixed, 244);
    o.crc_err = !o.uncorr && crc != o.fixed[8*244+:32];
    o.hdr_err = !o.uncorr && !o.crc_err && hdr_impossible(
        o.fixed[8*236+:64], fr_oldest, dec_next_tx, fq_expected);
    o.pass = !o.uncorr && !o.crc_err && !o.hdr_err;
    o.due = cyc + 1;
    out_q.push_back(o);
  endtask

  always @(posedge clk) begin
    if (!dec_rst_n) begin
      dec_seen_reset_end = 0;
      rx_beat = -1;
      out_q.delete();
      pend_flit.delete();
      pend_at.delete();
      cut_at.delete();
      deliver_beat = -1;
    end else begin
      // Framing, from the spec's rules. The first edge after reset takes no
      // beat.
      bit beat, cont;
      beat = phy_rx_valid && phy_link_up && dec_seen_reset_end;
      dec_seen_reset_end = 1;
      cont = beat && !phy_rx_flit_start && rx_beat >= 0;
      if (rx_beat >= 0 && !cont) begin
        cut_at[cyc+1] = 1;
        bin_cut++;
        rx_beat = -1;
      end
      if (beat && phy_rx_flit_start) begin
        rx_flit[511:0] = phy_rx_data;
        rx_beat = 1;
      end else if (cont) begin
        rx_flit[512*rx_beat+:512] = phy_rx_data;
        rx_beat++;
        if (rx_beat == 4) begin
          pend_flit.push_back(rx_flit);
          pend_at.push_back(cyc + OUT_DELAY - 1);
          rx_beat = -1;
          dec_flits++;
        end
      end

      // Checks run one cycle before the outcome
      if (pend_at.size() > 0 && pend_at[0] == cyc) begin
        judge_rx(pend_flit[0]);
        void'(pend_flit.pop_front());
        void'(pend_at.pop_front());
      end
    end
  end

  // Compare the decoder's outputs with the model
  always @(posedge clk) begin
    if (dec_rst_n) begin
      bit want_cut;
      want_cut = cut_at.exists(cyc);
      if (want_cut) cut_at.delete(cyc);
      check(fd_ev_cut == want_cut, "fd_ev_cut");
      if (out_q.size() > 0 && out_q[0].due == cyc) begin
        outcome_t o;
        hdr_t h;
        o = out_q.pop_front();
        h = o.fixed[8*236+:64];
        check(fd_rx_valid == o.pass, $sformatf("fd_rx_valid %0d, expected %0d", fd_rx_valid,
                                                  o.pass));
        check(fd_ev_uncorr == o.uncorr, "fd_ev_uncorr");
        check(fd_ev_crc_err == o.crc_err, "fd_ev_crc_err");
        check(fd_ev_hdr_err == o.hdr_err, "fd_ev_hdr_err");
        check(fd_ev_corr_bytes == (o.uncorr ? 0 : o.fixes), "fd_ev_corr_bytes");
        check(fd_ev_corr_flit == (!o.uncorr && o.fixes > 0), "fd_ev_corr_flit");
        if (o.pass) begin
          bin_pass++;
          if (o.fixes > 0) bin_fixed++;
          check(fd_rx_type == h[PAL_FL_HDR_TYPE_LSB+:3], "fd_rx_type");
          check(fd_rx_seq == h[PAL_FL_HDR_SEQ_LSB+:10], "fd_rx_seq");
          check(fd_rx_ack == h[PAL_FL_HDR_ACK_LSB+:10], "fd_rx_ack");
          check(fd_rx_nak == h[PAL_FL_HDR_NAK_LSB+:2], "fd_rx_nak");
          check(fd_rx_nak_first == h[PAL_FL_HDR_NAK_FIRST_LSB+:10], "fd_rx_nak_first");
          check(fd_rx_nak_cnt == h[PAL_FL_HDR_NAK_CNT_LSB+:4], "fd_rx_nak_cnt");
          check(fd_rx_tag == h[PAL_FL_HDR_TAG_LSB+:10], "fd_rx_tag");
          check(fd_rx_echo == h[PAL_FL_HDR_ECHO_LSB+:10], "fd_rx_echo");
          if (h[PAL_FL_HDR_TYPE_LSB+:3] == 0) begin
            deliver_beat = 0;
            deliver_flit = o.fixed;
            deliver_flit[2047:8*236] = '0;
          end
        end
        if (o.uncorr) bin_uncorr++;
        if (o.crc_err) bin_crc++;
        if (o.hdr_err) bin_hdr++;
      end else begin
        check(!fd_rx_valid && !fd_ev_uncorr && !fd_ev_crc_err && !fd_ev_hdr_err &&
                  fd_ev_corr_bytes == 0 && !fd_ev_corr_flit, "outcome without a flit");
      end

      // Delivered beats
      if (deliver_beat >= 0) begin
        check(fd_beat_valid && fd_beat_idx == deliver_beat, "fd_beat_valid and index");
        check(fd_beat_data == deliver_flit[512*deliver_beat+:512], $sformatf(
              "fd_beat_data beat %0d", deliver_beat));
        bin_data_beats++;
        deliver_beat++;
        if (deliver_beat == 4) deliver_beat = -1;
      end else begin
        check(!fd_beat_valid, "fd_beat_valid without a flit");
      end
    end
  end

  // Drive the decoder input from the schedule
  task automatic drive_rx();
    if (rx_sched.exists(cyc)) begin
      rx_beat_t b;
      b = rx_sched[cyc];
      rx_sched.delete(cyc);
      phy_rx_valid = b.valid;
      phy_rx_flit_start = b.start;
      phy_rx_data = b.data;
      phy_link_up = b.link_up;
    end else begin
      phy_rx_valid = $urandom_range(0, 9) == 0;
      phy_rx_flit_start = 0;
      phy_rx_data = {16{$urandom()}};
      phy_link_up = 1;
    end
  endtask

  // Keep the decoder's ranges around what the encoder sends
  task automatic drive_ranges();
    if ($urandom_range(0, 199) == 0) begin
      env_oldest = (env_oldest + $urandom_range(0, 20)) % SEQ_SPACE;
      env_next   = (env_oldest + $urandom_range(0, 128)) % SEQ_SPACE;
    end
    fr_oldest   = env_oldest;
    dec_next_tx = env_next;
    fq_expected = (next_seq - $urandom_range(0, 3) + SEQ_SPACE) % SEQ_SPACE;
  endtask

  // Main loop: sample at the rising edge, drive at the falling edge
  always @(negedge clk) begin
    s_new_take = fe_new_take;
    s_rpl_take = fe_rpl_take;
    s_nak_take = fe_nak_take;
    s_init_sent = fe_init_sent;
    s_init_ack_sent = fe_init_ack_sent;
  end

  task automatic step();
    @(posedge clk);
    #0.1;
    if (enc_rst_n) env_step();
    drive_ranges();
    drive_rx();
  endtask

  // Direct decoder traffic: tb-built flits, back to back or spaced, with
  // errors, cuts and gaps
  task automatic direct_flits(input int n, input int gap_max, input int p_cut);
    int at;
    at = cyc + 3;
    for (int i = 0; i < n; i++) begin
      flit_t p, f;
      hdr_t h;
      int typ, kind, cut_kind;
      typ = $urandom_range(0, 3);
      p = typ == 0 ? rand_payload() : '0;
      h = pack_hdr(typ == 0 ? (fq_expected + $urandom_range(0, 130)) % SEQ_SPACE :
                   typ == 1 ? (fq_expected + $urandom_range(0, 129)) % SEQ_SPACE : 0,
                   typ < 2 ? draw_ack() : 0, typ, 0, 0, 0, typ >= 2 ? $urandom() : 0,
                   typ == 3 ? $urandom() : 0);
      f = make_flit(p, h);
      kind = $urandom_range(0, 99) < p_err ? $urandom_range(1, 6) : 0;
      err_kind_count[kind]++;
      f = corrupt(f, kind);
      cut_kind = $urandom_range(0, 99) < p_cut ? $urandom_range(1, 3) : 0;
      schedule_flit(at, f, cut_kind, $urandom_range(1, 3));
      at += 4 + (gap_max > 0 ? $urandom_range(0, gap_max) : 0);
      while (at > cyc + 40) step();
    end
    while (rx_sched.size() > 0) step();
    repeat (12) step();
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic phase_report(input string name, input int before_pass, input int before_fail);
    $display("cycle %0d: phase %s, %0d checks, %0d mismatches", cyc, name,
             checks_passed - before_pass + checks_failed - before_fail,
             checks_failed - before_fail);
  endtask

  // Settle both units' inputs with nothing to send
  task automatic quiesce();
    p_new = 0;
    p_rpl = 0;
    p_nak = 0;
    p_ack = 0;
    p_init = 0;
    p_active_flip = 0;
    p_flush = 0;
    fk_active = 1;
    while (new_q.size() > 0 || rpl_q.size() > 0 || nak_q.size() > 0 || fk_send_init ||
           fk_send_init_ack)
    step();
    run(20);
  endtask

  // Cycle watchdog
  initial begin
    #2000000;
    $error("watchdog: the test ran past its cycle budget");
    $display("FAIL");
    $finish;
  end

  initial begin
    int seed, bp, bf;
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
      $display("enc_loop unit test, seed %0d from +seed", seed);
    end else begin
      $display("enc_loop unit test, seed from the simulator");
    end
    gf_init();
    format_examples();

    // Both units come out of reset with traffic waiting in the first cycle.
    // The decoder takes no beat at the first edge, so the flit starting there
    // is lost and the one after it is received.
    fk_active = 1;
    repeat (4) @(posedge clk);
    #0.1;
    new_q.push_back(draw_src(next_seq));
    next_seq++;
    fr_next_tx = next_seq;
    drive_sources();
    env_oldest = 0;
    env_next = 0;
    drive_ranges();
    schedule_flit(cyc, make_flit(rand_payload(), pack_hdr(fq_expected, 1023, 0, 0, 0, 0, 0, 0)),
                  0, 0);
    schedule_flit(cyc + 4, make_flit(rand_payload(), pack_hdr(fq_expected, 1023, 0, 0, 0, 0, 0,
                                                              0)), 0, 0);
    @(negedge clk);
    drive_rx();
    enc_rst_n = 1;
    dec_rst_n = 1;
    run(40);

    bp = checks_passed;
    bf = checks_failed;
    p_new = 60;
    p_rpl = 10;
    p_ack = 5;
    p_nak = 3;
    run(3000);
    phase_report("data, replay and control flits", bp, bf);

    bp = checks_passed;
    bf = checks_failed;
    p_new = 100;
    p_rpl = 0;
    run(2000);
    phase_report("back-to-back new flits", bp, bf);

    bp = checks_passed;
    bf = checks_failed;
    p_new = 30;
    p_rpl = 20;
    p_init = 10;
    p_active_flip = 5;
    p_flush = 2;
    fk_ack_bound = 6;
    fk_refresh = 40;
    run(4000);
    phase_report("INIT, INIT_ACK, flush and link state", bp, bf);

    // Ack bound and refresh timing with nothing else to send
    bp = checks_passed;
    bf = checks_failed;
    quiesce();
    fk_active = 1;
    run(10);
    for (int r = 0; r < 6; r++) begin
      fk_ack_bound = $urandom_range(2, 40);
      fk_refresh = $urandom_range(5, 60);
      run(80);
      quiet_check = 1;
      p_ack = 3;
      p_nak = 2;
      run(1500);
      p_ack = 0;
      p_nak = 0;
      while (nak_q.size() > 0) step();
      quiet_check = 0;
      run(10);
    end
    phase_report("ack bound and refresh", bp, bf);

    // Errors through the channel
    bp = checks_passed;
    bf = checks_failed;
    fk_ack_bound = 32;
    fk_refresh = 200;
    p_new = 80;
    p_rpl = 10;
    p_ack = 5;
    p_nak = 3;
    p_err = 40;
    run(6000);
    phase_report("channel errors", bp, bf);

    // Decoder alone: every check, cuts and gaps
    bp = checks_passed;
    bf = checks_failed;
    quiesce();
    from_encoder = 0;
    p_err = 40;
    direct_flits(1500, 0, 0);
    direct_flits(1500, 3, 10);
    p_err = 10;
    direct_flits(1000, 0, 15);
    phase_report("decoder checks, cuts and gaps", bp, bf);

    // Resets of each unit in mid-traffic
    bp = checks_passed;
    bf = checks_failed;
    from_encoder = 1;
    p_new = 80;
    p_rpl = 10;
    p_err = 10;
    for (int r = 0; r < 10; r++) begin
      run($urandom_range(20, 200));
      if (r % 2 == 0) begin
        enc_rst_n = 0;
        fk_send_init = 0;
        fk_send_init_ack = 0;
        run($urandom_range(1, 3));
        @(negedge clk);
        enc_rst_n = 1;
      end else begin
        dec_rst_n = 0;
        run($urandom_range(1, 3));
        @(negedge clk);
        dec_rst_n = 1;
      end
    end
    run(200);
    phase_report("reset of each unit in mid-traffic", bp, bf);

    quiesce();
    run(20);
    $display("encoder flits %0d: new %0d, control %0d, INIT %0d, INIT_ACK %0d (replays in new)",
             enc_flits, enc_kind_count[0], enc_kind_count[1], enc_kind_count[2],
             enc_kind_count[3]);
    $display("decoder flits %0d: pass %0d (corrected %0d), uncorrectable %0d, CRC %0d, header %0d, cut %0d, data beats %0d",
             dec_flits, bin_pass, bin_fixed, bin_uncorr, bin_crc, bin_hdr, bin_cut,
             bin_data_beats);
    check(enc_kind_count[0] > 0 && enc_kind_count[1] > 0 && enc_kind_count[2] > 0 &&
              enc_kind_count[3] > 0, "every encoder flit kind seen");
    check(bin_pass > 0 && bin_fixed > 0 && bin_uncorr > 0 && bin_crc > 0 && bin_hdr > 0 &&
              bin_cut > 0, "every decoder outcome seen");
    $display("%0d passed, %0d failed (cycle checks)", checks_passed, checks_failed);
    if (checks_failed == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
