// Decoder testbench

module tb;

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"

  import pal_fl_ref_pkg::*;

  localparam int W = PAL_FL_DATA_W;
  localparam int VALID_AFTER = 5;
  localparam int DRAIN = 12;

  // Counter events, in the order of the decoder's event ports
  typedef enum int {
    EV_CORR_BYTES,
    EV_CORR_FLIT,
    EV_UNCORR,
    EV_CRC,
    EV_HDR,
    EV_CUT,
    EV_KINDS
  } ev_e;

  string ev_name[EV_KINDS] = '{"corrected bytes", "corrected flits", "uncorrectable", "CRC failures",
                               "header failures", "cut flits"};

  // Clock and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  logic phy_rx_valid = 1'b0;
  logic phy_rx_flit_start = 1'b0;
  logic [W-1:0] phy_rx_data = '0;
  logic phy_link_up = 1'b0;
  logic [PAL_FL_SEQ_W-1:0] fr_oldest = '0;
  logic [PAL_FL_SEQ_W-1:0] fr_next_tx = '0;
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
  wire [W-1:0] fd_beat_data;
  wire [PAL_FL_CORR_W-1:0] fd_ev_corr_bytes;
  wire fd_ev_corr_flit;
  wire fd_ev_uncorr;
  wire fd_ev_crc_err;
  wire fd_ev_hdr_err;
  wire fd_ev_cut;

  pal_fl_dec u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_flit_start(phy_rx_flit_start),
      .phy_rx_data(phy_rx_data),
      .phy_link_up(phy_link_up),
      .fr_oldest(fr_oldest),
      .fr_next_tx(fr_next_tx),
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

  // Expected passing flits and data beats
  typedef struct {
    int cycle;
    judge_t j;
  } pass_t;

  typedef struct {
    int cycle;
    int idx;
    bit [W-1:0] data;
  } beat_t;

  pass_t pass_q[$];
  beat_t beat_q[$];

  longint exp_ev[EV_KINDS];
  longint seen_ev[EV_KINDS];
  int cycle = 0;
  int errors = 0;
  int checks = 0;
  int flits_sent = 0;
  int flits_passed = 0;
  int verdicts[4];

  // Framing of the receive stream as the specification gives it
  bit in_flit = 1'b0;
  int beat_no = 0;
  flit_t rx_buf;
  bit rst_prev = 1'b0;

  range_t rng;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Flip bits of one byte or one bit. The position is passed in, so it is
  // drawn once, where Verilator would draw a random index of a compound
  // assignment twice.
  function automatic flit_t flip_byte(input flit_t f, input int at, input bit [7:0] v);
    flit_t g;
    g = f;
    g[8*at+:8] ^= v;
    return g;
  endfunction

  function automatic flit_t flip_bit(input flit_t f, input int at);
    flit_t g;
    g = f;
    g[at] = ~g[at];
    return g;
  endfunction

  // Judge a whole flit and queue what the decoder must do with it
  function automatic void flit_done(flit_t f);
    judge_t j;
    range_t r;
    r.oldest = fr_oldest;
    r.next_tx = fr_next_tx;
    r.expected = fq_expected;
    j = judge(f, r);
    verdicts[j.verdict]++;
    if (j.verdict != V_UNCORR) begin
      exp_ev[EV_CORR_BYTES] += j.corr_bytes;
      if (j.corr_bytes != 0) exp_ev[EV_CORR_FLIT]++;
    end
    case (j.verdict)
      V_UNCORR: exp_ev[EV_UNCORR]++;
      V_CRC: exp_ev[EV_CRC]++;
      V_HDR: exp_ev[EV_HDR]++;
      default: begin
        pass_t p;
        p.cycle = cycle + VALID_AFTER;
        p.j = j;
        pass_q.push_back(p);
      end
    endcase
  endfunction

  function automatic void check_pass(judge_t j);
    hdr_t h;
    flit_t clean;
    h = j.hdr;
    checks++;
    if (fd_rx_type !== h.ftype) fail($sformatf("type %0d, expected %0d", fd_rx_type, h.ftype));
    if (h.ftype == PAL_FL_TYPE_DATA || h.ftype == PAL_FL_TYPE_CTRL) begin
      if (fd_rx_seq !== h.seq || fd_rx_ack !== h.ack || fd_rx_nak !== h.nak)
        fail($sformatf("seq/ack/nak %0d/%0d/%0d, expected %0d/%0d/%0d", fd_rx_seq, fd_rx_ack,
                       fd_rx_nak, h.seq, h.ack, h.nak));
      if (h.nak == PAL_FL_NAK_SEL && (fd_rx_nak_first !== h.nak_first || fd_rx_nak_cnt !== h.nak_cnt))
        fail($sformatf("NAK range %0d+%0d, expected %0d+%0d", fd_rx_nak_first, fd_rx_nak_cnt,
                       h.nak_first, h.nak_cnt));
    end else begin
      if (fd_rx_seq !== h.seq || fd_rx_tag !== h.tag || fd_rx_echo !== h.echo)
        fail($sformatf("seq/tag/echo %0d/%0d/%0d, expected %0d/%0d/%0d", fd_rx_seq, fd_rx_tag,
                       fd_rx_echo, h.seq, h.tag, h.echo));
    end
    if (h.ftype == PAL_FL_TYPE_DATA) begin
      clean = j.fixed;
      clean[PAL_FL_FLIT_BYTES*8-1:PAL_FL_PAYLOAD_BYTES*8] = '0;
      for (int b = 0; b < PAL_FL_BEATS; b++) begin
        beat_t e;
        e.cycle = cycle + b;
        e.idx = b;
        e.data = clean[W*b+:W];
        beat_q.push_back(e);
      end
    end
  endfunction

  // Sample inputs and outputs at every edge
  always @(posedge clk) begin
    bit first_edge;
    cycle++;
    first_edge = rst_n && !rst_prev;
    rst_prev = rst_n;

    if (!rst_n) begin
      if (fd_rx_valid !== 1'b0 || fd_beat_valid !== 1'b0 || fd_ev_cut !== 1'b0 ||
          fd_ev_uncorr !== 1'b0 || fd_ev_crc_err !== 1'b0 || fd_ev_hdr_err !== 1'b0 ||
          fd_ev_corr_flit !== 1'b0 || fd_ev_corr_bytes !== '0)
        fail("output active in reset");
      in_flit = 1'b0;
      pass_q.delete();
      beat_q.delete();
    end else begin
      // Outputs of this cycle
      seen_ev[EV_CORR_BYTES] += fd_ev_corr_bytes;
      seen_ev[EV_CORR_FLIT] += fd_ev_corr_flit;
      seen_ev[EV_UNCORR] += fd_ev_uncorr;
      seen_ev[EV_CRC] += fd_ev_crc_err;
      seen_ev[EV_HDR] += fd_ev_hdr_err;
      seen_ev[EV_CUT] += fd_ev_cut;
      if ($isunknown(fd_rx_valid) || $isunknown(fd_beat_valid)) fail("valid is unknown");

      while (pass_q.size() != 0 && pass_q[0].cycle < cycle) begin
        fail($sformatf("flit due in cycle %0d (%s) was not passed", pass_q[0].cycle,
                       verdict_name(pass_q[0].j.verdict)));
        void'(pass_q.pop_front());
      end
      if (fd_rx_valid === 1'b1) begin
        if (pass_q.size() != 0 && pass_q[0].cycle == cycle) begin
          check_pass(pass_q[0].j);
          void'(pass_q.pop_front());
          flits_passed++;
        end else fail("a flit was passed that must not be");
      end

      while (beat_q.size() != 0 && beat_q[0].cycle < cycle) begin
        fail($sformatf("data beat %0d due in cycle %0d missing", beat_q[0].idx, beat_q[0].cycle));
        void'(beat_q.pop_front());
      end
      if (fd_beat_valid === 1'b1) begin
        if (beat_q.size() != 0 && beat_q[0].cycle == cycle) begin
          checks++;
          if (fd_beat_idx !== beat_q[0].idx[1:0])
            fail($sformatf("beat index %0d, expected %0d", fd_beat_idx, beat_q[0].idx));
          if (fd_beat_data !== beat_q[0].data)
            fail($sformatf("beat %0d data differs from the corrected flit", beat_q[0].idx));
          void'(beat_q.pop_front());
        end else fail("data beat not expected");
      end

      // Inputs of this cycle
      if (!first_edge) begin
        if (phy_link_up !== 1'b1 || phy_rx_valid !== 1'b1) begin
          if (in_flit) exp_ev[EV_CUT]++;
          in_flit = 1'b0;
        end else if (phy_rx_flit_start) begin
          if (in_flit) exp_ev[EV_CUT]++;
          in_flit = 1'b1;
          beat_no = 1;
          rx_buf[W*0+:W] = phy_rx_data;
        end else if (in_flit) begin
          rx_buf[W*beat_no+:W] = phy_rx_data;
          beat_no++;
          if (beat_no == PAL_FL_BEATS) begin
            in_flit = 1'b0;
            flit_done(rx_buf);
          end
        end
      end
    end
  end

  // Stimulus helpers

  task automatic idle(int n);
    repeat (n) begin
      @(negedge clk);
      phy_rx_valid = 1'b0;
      phy_rx_flit_start = 1'b0;
      phy_rx_data = {16{$urandom}};
    end
  endtask

  // Send a flit's first beats; all four unless cut short by the caller
  task automatic send(flit_t f, int beats = PAL_FL_BEATS);
    for (int b = 0; b < beats; b++) begin
      @(negedge clk);
      phy_rx_valid = 1'b1;
      phy_rx_flit_start = (b == 0);
      phy_rx_data = f[W*b+:W];
    end
    flits_sent++;
  endtask

  // Let every flit already sent reach its range check before the ranges move
  task automatic set_range(int oldest, int span, int expected);
    repeat (6) @(negedge clk);
    rng.oldest = seq_t'(oldest);
    rng.next_tx = seq_t'(oldest + span);
    rng.expected = seq_t'(expected);
    @(negedge clk);
    fr_oldest = rng.oldest;
    fr_next_tx = rng.next_tx;
    fq_expected = rng.expected;
  endtask

  task automatic random_range();
    set_range($urandom_range(1023), $urandom_range(128), $urandom_range(1023));
  endtask

  // Drain the pipeline and compare the counter events
  task automatic checkpoint(string what);
    idle(DRAIN);
    if (pass_q.size() != 0 || beat_q.size() != 0) fail({what, ": expected outputs left over"});
    for (int e = 0; e < EV_KINDS; e++) begin
      checks++;
      if (seen_ev[e] != exp_ev[e])
        fail($sformatf("%s: %s counted %0d, expected %0d", what, ev_name[e], seen_ev[e], exp_ev[e]));
    end
    $display("cycle %0d: %s done, %0d flits sent, %0d passed, %0d errors", cycle, what, flits_sent,
             flits_passed, errors);
  endtask

  function automatic payload_t random_payload();
    payload_t p;
    for (int i = 0; i < PAL_FL_PAYLOAD_BYTES / 4 + 1; i++) p[32*i+:32] = $urandom;
    return p;
  endfunction

  // A header that passes every check against the current range
  function automatic hdr_t good_header(int kind);
    hdr_t h;
    int span, a, off;
    h = '0;
    span = seq_mod(rng.next_tx - rng.oldest);
    h.ftype = kind[2:0];
    if (kind == PAL_FL_TYPE_INIT || kind == PAL_FL_TYPE_INIT_ACK) begin
      h.tag = seq_t'($urandom);
      if (kind == PAL_FL_TYPE_INIT_ACK) begin
        h.echo = seq_t'($urandom);
        h.seq  = seq_t'($urandom_range(1));
      end
      return h;
    end
    h.ack = seq_t'(rng.oldest - 1 + $urandom_range(span));
    case ($urandom_range(2))
      1: begin
        a = $urandom_range(span);
        h.nak = PAL_FL_NAK_SEL;
        h.nak_first = seq_t'(rng.oldest - 1 + a);
        h.nak_cnt = 4'($urandom_range(1, (span - a + 1) > 15 ? 15 : span - a + 1));
      end
      2: begin
        h.nak = PAL_FL_NAK_GOBACK;
        h.nak_first = h.ack + 1;
      end
      default: ;
    endcase
    if (kind == PAL_FL_TYPE_DATA) begin
      off = $urandom_range(1) ? $urandom_range(PAL_FL_RX_SPAN - 1) :
          SEQ_SPACE - 1 - $urandom_range(PAL_FL_DUP_SPAN - 1);
    end else off = $urandom_range(PAL_FL_RX_SPAN);
    h.seq = seq_t'(rng.expected + off);
    return h;
  endfunction

  function automatic flit_t good_flit();
    int kind;
    kind = $urandom_range(9);
    if (kind > 3) kind = PAL_FL_TYPE_DATA;
    return flit_build(kind == PAL_FL_TYPE_DATA ? random_payload() : '0, good_header(kind));
  endfunction

  // The reference must agree with the specification's own claims
  function automatic void expect_ref(flit_t f, verdict_e v, int corr, string what);
    judge_t j;
    j = judge(f, rng);
    if (j.verdict != v || (v != V_UNCORR && j.corr_bytes != corr))
      fail($sformatf("reference gives %s with %0d corrections for %s", verdict_name(j.verdict),
                     j.corr_bytes, what));
  endfunction

  function automatic int bytes_differ(flit_t a, flit_t b);
    int n;
    n = 0;
    for (int i = 0; i < PAL_FL_FLIT_BYTES; i++) if (a[8*i+:8] != b[8*i+:8]) n++;
    return n;
  endfunction

  function automatic void expect_fail(flit_t f, string what);
    judge_t j;
    j = judge(f, rng);
    if (j.verdict == V_PASS) fail({"reference passes ", what});
  endfunction

  // Worked examples of the specification
  task automatic ref_selfcheck();
    payload_t p;
    hdr_t h;
    flit_t f;
    bit [7:0] s0, s1;
    for (int i = 0; i < PAL_FL_PAYLOAD_BYTES; i++) p[8*i+:8] = 8'(i);
    h = '0;
    h.seq = 5;
    h.ack = 3;
    h.nak = PAL_FL_NAK_SEL;
    h.nak_first = 7;
    h.nak_cnt = 2;
    f = flit_build(p, h);
    checks++;
    if (f[8*PAL_FL_HDR_BYTE+:64] != 64'h0000_0010_0E80_0C05) fail("worked example header");
    if (f[8*PAL_FL_CRC_BYTE+:32] != 32'hA106_0307) fail("worked example CRC");
    if (f[8*PAL_FL_PAR_BYTE+:64] != 64'h4FA4_69C0_0FCC_8B3E) fail("worked example parity");
    for (int k = 0; k < PAL_FL_RS_LANES; k++) begin
      rs_syndromes(f, k, s0, s1);
      if (s0 != 0 || s1 != 0) fail("worked example syndromes");
    end
    h = '0;
    h.ftype = PAL_FL_TYPE_INIT;
    h.tag = 1;
    f = flit_build('0, h);
    if (f[8*PAL_FL_HDR_BYTE+:64] != 64'h0000_0080_0020_0000) fail("INIT example header");
    if (f[8*PAL_FL_CRC_BYTE+:32] != 32'h0868_DF1D) fail("INIT example CRC");
    if (f[8*PAL_FL_PAR_BYTE+:64] != 64'h100D_A31D_1845_7C80) fail("INIT example parity");
    $display("cycle %0d: reference agrees with the worked examples", cycle);
  endtask

  task automatic do_reset(int hold);
    @(negedge clk);
    rst_n = 1'b0;
    phy_rx_valid = 1'b0;
    phy_rx_flit_start = 1'b0;
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
    // events of flits cut by the reset are not owed
    for (int e = 0; e < EV_KINDS; e++) begin
      exp_ev[e]  = 0;
      seen_ev[e] = 0;
    end
  endtask

  // Test sections

  task automatic t_first_cycle();
    flit_t f;
    set_range(0, 0, 0);
    f = flit_build(random_payload(), good_header(PAL_FL_TYPE_DATA));
    // E1 is the edge after the release; the flit's first beat follows it
    do_reset(3);
    @(posedge clk);
    send(f);
    checkpoint("flit in the first cycle after reset");
  endtask

  task automatic t_clean();
    hdr_t h;
    set_range(1020, 10, 1000);
    for (int kind = 0; kind < 4; kind++) repeat (20) send(flit_build(random_payload(), good_header(kind)));
    // range edges
    h = good_header(PAL_FL_TYPE_DATA);
    h.nak = 0;
    h.nak_first = 0;
    h.nak_cnt = 0;
    h.ack = rng.oldest - 1;
    send(flit_build(random_payload(), h));
    h.ack = rng.next_tx - 1;
    send(flit_build(random_payload(), h));
    h.seq = rng.expected + PAL_FL_RX_SPAN - 1;
    send(flit_build(random_payload(), h));
    h.seq = rng.expected - PAL_FL_DUP_SPAN;
    send(flit_build(random_payload(), h));
    h.nak = PAL_FL_NAK_SEL;
    h.nak_first = rng.next_tx - 1;
    h.nak_cnt = 1;
    send(flit_build(random_payload(), h));
    h.nak_first = rng.oldest - 1;
    h.nak_cnt = 11;
    send(flit_build(random_payload(), h));
    h = good_header(PAL_FL_TYPE_CTRL);
    h.seq = rng.expected + PAL_FL_RX_SPAN;
    send(flit_build('0, h));
    // nothing unacked: only next - 1 is in range
    set_range(300, 0, 17);
    h = good_header(PAL_FL_TYPE_DATA);
    send(flit_build(random_payload(), h));
    expect_ref(flit_build(random_payload(), h), V_PASS, 0, "ack next - 1");
    checkpoint("clean flits of each type");
  endtask

  task automatic t_single_byte();
    flit_t f, g;
    bit [7:0] v;
    random_range();
    for (int i = 0; i < PAL_FL_FLIT_BYTES; i++) begin
      for (int c = 0; c < 10; c++) begin
        f = good_flit();
        if (c < 8) v = 8'(1 << c);
        else if (c == 8) v = 8'hFF;
        else v = 8'($urandom_range(1, 255));
        g = f;
        g[8*i+:8] ^= v;
        expect_ref(g, V_PASS, 1, $sformatf("byte %0d error %h", i, v));
        send(g);
      end
    end
    checkpoint("every single-byte error position and value class");
    repeat (200) begin
      f = good_flit();
      for (int k = 0; k < PAL_FL_RS_LANES; k++)
        f = flip_byte(f, 4 * $urandom_range(63) + k, 8'($urandom_range(1, 255)));
      expect_ref(f, V_PASS, 4, "one bad byte in each interleave");
      send(f);
    end
    checkpoint("one bad byte in each interleave");
  endtask

  task automatic t_bursts();
    flit_t f, g;
    random_range();
    for (int len = 1; len <= 25; len++) begin
      for (int off = 0; off + len <= PAL_FL_FLIT_BYTES * 8; off++) begin
        f = good_flit();
        g = add_burst(f, off, len);
        expect_ref(g, V_PASS, bytes_differ(f, g), $sformatf("burst %0d at %0d", len, off));
        send(g);
      end
    end
    checkpoint("bursts of 1 to 25 bits");
    for (int off = 7; off + 26 <= PAL_FL_FLIT_BYTES * 8; off += 8) begin
      f = good_flit();
      g = add_burst(f, off, 26);
      expect_fail(g, $sformatf("26-bit burst at %0d", off));
      send(g);
    end
    checkpoint("26-bit bursts with two bad bytes in one interleave");
  endtask

  task automatic t_heavy();
    flit_t f;
    int n;
    repeat (4) begin
      random_range();
      repeat (150) begin
        f = good_flit();
        n = $urandom_range(2, 60);
        if ($urandom_range(1)) begin
          repeat (n) f = flip_byte(f, $urandom_range(255), 8'($urandom_range(1, 255)));
        end else begin
          repeat (4 * n) f = flip_bit(f, $urandom_range(2047));
        end
        send(f);
      end
      checkpoint("random heavy errors");
    end
  endtask

  task automatic t_check_bytes();
    flit_t f, g;
    random_range();
    repeat (20) begin
      f = good_flit();
      g = f;
      for (int i = PAL_FL_CRC_BYTE; i < PAL_FL_CRC_BYTE + 4; i++) g[8*i+:8] ^= 8'($urandom_range(1, 255));
      expect_ref(g, V_PASS, 4, "four bad CRC bytes");
      send(g);
      g = f;
      for (int i = PAL_FL_PAR_BYTE; i < PAL_FL_PAR_BYTE + 4; i++) g[8*i+:8] ^= 8'($urandom_range(1, 255));
      expect_ref(g, V_PASS, 4, "parity bytes 248 to 251");
      send(g);
      g = f;
      for (int i = PAL_FL_PAR_BYTE + 4; i < PAL_FL_FLIT_BYTES; i++) g[8*i+:8] ^= 8'($urandom_range(1, 255));
      expect_ref(g, V_PASS, 4, "parity bytes 252 to 255");
      send(g);
      // a payload change with the parity rewritten and the CRC left
      g = f;
      g = flip_byte(g, $urandom_range(PAL_FL_CRC_BYTE - 1), 8'($urandom_range(1, 255)));
      g = rs_encode(g);
      expect_ref(g, V_CRC, 0, "stale CRC");
      send(g);
      // a wrong CRC with the parity rewritten, then one more byte error
      g = f;
      g[8*PAL_FL_CRC_BYTE+:8] ^= 8'h01;
      g = rs_encode(g);
      g = flip_byte(g, $urandom_range(255), 8'h80);
      expect_ref(g, V_CRC, 1, "stale CRC and a corrected byte");
      send(g);
    end
    checkpoint("errors in the CRC and parity bytes");
  endtask

  // Each impossible field, sealed with a fresh CRC and parity
  task automatic t_headers();
    hdr_t h;
    flit_t f;
    int span;
    repeat (6) begin
      random_range();
      span = seq_mod(rng.next_tx - rng.oldest);
      for (int t = 4; t < 8; t++) begin
        h = good_header($urandom_range(3));
        h.ftype = 3'(t);
        f = flit_build(random_payload(), h);
        expect_ref(f, V_HDR, 0, "type");
        send(f);
      end
      for (int kind = 0; kind < 2; kind++) begin
        h = good_header(kind);
        h.nak = 2'd3;
        f = flit_build('0, h);
        expect_ref(f, V_HDR, 0, "NAK kind 3");
        send(f);
        h = good_header(kind);
        h.nak = PAL_FL_NAK_SEL;
        h.nak_first = rng.oldest;
        h.nak_cnt = 0;
        f = flit_build('0, h);
        expect_ref(f, V_HDR, 0, "NAK count 0");
        send(f);
        h = good_header(kind);
        h.ack = seq_t'(rng.next_tx + $urandom_range(1023 - span - 1));
        f = flit_build('0, h);
        expect_ref(f, V_HDR, 0, "ack out of range");
        send(f);
        h = good_header(kind);
        h.nak = PAL_FL_NAK_SEL;
        h.nak_first = seq_t'(rng.next_tx + $urandom_range(1023 - span - 1));
        h.nak_cnt = 4'($urandom_range(1, 15));
        f = flit_build('0, h);
        expect_ref(f, V_HDR, 0, "NAK first out of range");
        send(f);
        h = good_header(kind);
        h.nak = PAL_FL_NAK_SEL;
        h.nak_first = seq_t'(rng.next_tx - 1);
        h.nak_cnt = 2;
        f = flit_build('0, h);
        expect_ref(f, V_HDR, 0, "NAK running past next - 1");
        send(f);
        // go-back fields are not judged
        h = good_header(kind);
        h.nak = PAL_FL_NAK_GOBACK;
        h.nak_first = seq_t'($urandom);
        h.nak_cnt = 4'($urandom);
        f = flit_build('0, h);
        expect_ref(f, V_PASS, 0, "go-back with any fields");
        send(f);
      end
      h = good_header(PAL_FL_TYPE_DATA);
      h.seq = seq_t'(rng.expected + $urandom_range(PAL_FL_RX_SPAN, SEQ_SPACE - PAL_FL_DUP_SPAN - 1));
      f = flit_build(random_payload(), h);
      expect_ref(f, V_HDR, 0, "data number out of the receive range");
      send(f);
      h = good_header(PAL_FL_TYPE_CTRL);
      h.seq = seq_t'(rng.expected + $urandom_range(PAL_FL_RX_SPAN + 1, SEQ_SPACE - 1));
      f = flit_build('0, h);
      expect_ref(f, V_HDR, 0, "control number more than 128 ahead");
      send(f);
      // INIT and INIT_ACK by code, CRC and type alone
      for (int kind = PAL_FL_TYPE_INIT; kind <= PAL_FL_TYPE_INIT_ACK; kind++) begin
        h = good_header(kind);
        h.ack = seq_t'(rng.next_tx + 5);
        h.nak = 2'd3;
        h.nak_cnt = 0;
        h.nak_first = seq_t'($urandom);
        h.rsvd = 5'($urandom);
        f = flit_build('0, h);
        expect_ref(f, V_PASS, 0, "INIT with other fields out of range");
        send(f);
        h.nak = PAL_FL_NAK_SEL;
        f = flit_build('0, h);
        f = flip_byte(f, $urandom_range(255), 8'h10);
        send(f);
      end
      checkpoint("impossible headers");
    end
  endtask

  task automatic t_cuts();
    flit_t f, g;
    random_range();
    for (int beats = 1; beats < PAL_FL_BEATS; beats++) begin
      // a new start
      f = good_flit();
      g = good_flit();
      send(f, beats);
      send(g);
      // link-down
      f = good_flit();
      send(f, beats);
      @(negedge clk);
      phy_link_up = 1'b0;
      phy_rx_valid = 1'b1;
      phy_rx_flit_start = 1'b0;
      phy_rx_data = f[W*beats+:W];
      @(negedge clk);
      phy_link_up = 1'b1;
      phy_rx_valid = 1'b0;
      // link-down for the rest of the flit, which is still driven
      f = good_flit();
      send(f, beats);
      for (int b = beats; b < PAL_FL_BEATS; b++) begin
        @(negedge clk);
        phy_link_up = 1'b0;
        phy_rx_valid = 1'b1;
        phy_rx_flit_start = 1'b0;
        phy_rx_data = f[W*b+:W];
      end
      @(negedge clk);
      phy_link_up = 1'b1;
      phy_rx_valid = 1'b0;
      // a cycle without a beat
      f = good_flit();
      send(f, beats);
      idle(1);
      for (int b = beats; b < PAL_FL_BEATS; b++) begin
        @(negedge clk);
        phy_rx_valid = 1'b1;
        phy_rx_flit_start = 1'b0;
        phy_rx_data = f[W*b+:W];
      end
      idle(2);
      send(good_flit());
    end
    // a whole flit while the link is down is ignored
    @(negedge clk);
    phy_link_up = 1'b0;
    send(good_flit());
    @(negedge clk);
    phy_link_up = 1'b1;
    phy_rx_valid = 1'b0;
    send(good_flit());
    checkpoint("flits cut short");
  endtask

  task automatic t_reset_mid();
    random_range();
    for (int at = 0; at < 12; at++) begin
      fork
        repeat (4) send(good_flit());
        begin
          repeat (at + 3) @(negedge clk);
          rst_n = 1'b0;
        end
      join
      rst_n = 1'b0;
      phy_rx_valid = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      for (int e = 0; e < EV_KINDS; e++) begin
        exp_ev[e]  = 0;
        seen_ev[e] = 0;
      end
      @(posedge clk);
      send(good_flit());
      checkpoint($sformatf("reset %0d cycles into traffic", at + 3));
    end
  endtask

  task automatic t_random(int n);
    flit_t f;
    int pick;
    for (int batch = 0; batch < n / 100; batch++) begin
      random_range();
      repeat (100) begin
        f = good_flit();
        pick = $urandom_range(99);
        if (pick < 40) ;
        else if (pick < 70) repeat ($urandom_range(1, 4)) f = flip_byte(f, $urandom_range(255), 8'($urandom));
        else if (pick < 80) f = add_burst(f, $urandom_range(2047 - 40), $urandom_range(1, 40));
        else if (pick < 90) begin
          hdr_t h;
          h = flit_hdr(f);
          h.ack = h.ack + 10'($urandom_range(1, 200));
          f[8*PAL_FL_HDR_BYTE+:64] = hdr_pack(h);
          f = flit_reseal(f);
        end else f = flip_bit(f, $urandom_range(2047));
        if ($urandom_range(9) == 0) send(f, $urandom_range(1, 3));
        else send(f);
        if ($urandom_range(3) == 0) idle($urandom_range(1, 3));
      end
      if (batch % 10 == 9) checkpoint("random traffic");
      else idle(DRAIN);
    end
    checkpoint("random traffic");
  endtask

  initial begin
    gf_init();
    ref_selfcheck();
    phy_link_up = 1'b1;
    do_reset(4);
    idle(4);
    t_first_cycle();
    t_clean();
    t_single_byte();
    t_bursts();
    t_heavy();
    t_check_bytes();
    t_headers();
    t_cuts();
    t_reset_mid();
    t_random(2000);
    $display("verdicts: %0d pass, %0d uncorrectable, %0d CRC, %0d header", verdicts[V_PASS],
             verdicts[V_UNCORR], verdicts[V_CRC], verdicts[V_HDR]);
    if (verdicts[V_PASS] == 0 || verdicts[V_UNCORR] == 0 || verdicts[V_CRC] == 0 ||
        verdicts[V_HDR] == 0)
      fail("a verdict was never reached");
    $display("dec: %0d flits sent, %0d passed, %0d checks, %0d errors", flits_sent, flits_passed,
             checks, errors);
    if (errors != 0) $fatal(1, "dec: FAIL");
    $display("dec: PASS");
    $finish;
  end

  // Watchdog
  initial begin
    #50_000_000;
    $fatal(1, "dec: FAIL, watchdog at cycle %0d", cycle);
  end

endmodule
