// Flit link reference functions

package pal_fl_ref_pkg;

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"

  import "DPI-C" function int unsigned pal_zlib_crc32(
    input bit [2047:0] data,
    input int unsigned len
  );

  typedef bit [PAL_FL_FLIT_BYTES*8-1:0] flit_t;
  typedef bit [PAL_FL_PAYLOAD_BYTES*8-1:0] payload_t;
  typedef bit [PAL_FL_SEQ_W-1:0] seq_t;

  localparam int SEQ_SPACE = 1 << PAL_FL_SEQ_W;

  // Header fields
  typedef struct packed {
    bit [PAL_FL_HDR_RSVD_W-1:0] rsvd;
    bit [PAL_FL_TAG_W-1:0] echo;
    bit [PAL_FL_TAG_W-1:0] tag;
    bit [PAL_FL_NAK_CNT_W-1:0] nak_cnt;
    bit [PAL_FL_SEQ_W-1:0] nak_first;
    bit [PAL_FL_NAK_W-1:0] nak;
    bit [PAL_FL_TYPE_W-1:0] ftype;
    bit [PAL_FL_SEQ_W-1:0] ack;
    bit [PAL_FL_SEQ_W-1:0] seq;
  } hdr_t;

  // Verdict of the receive checks
  typedef enum int {
    V_PASS,
    V_UNCORR,
    V_CRC,
    V_HDR
  } verdict_e;

  // Result of judging one whole flit
  typedef struct {
    verdict_e verdict;
    int corr_bytes;
    flit_t fixed;
    hdr_t hdr;
  } judge_t;

  // Local state that the header checks compare against
  typedef struct {
    seq_t oldest;
    seq_t next_tx;
    seq_t expected;
  } range_t;

  // GF(2^8) tables, filled by gf_init
  bit [7:0] gf_exp[512];
  int gf_log[256];
  bit gf_ready = 1'b0;

  function automatic int seq_mod(int v);
    return ((v % SEQ_SPACE) + SEQ_SPACE) % SEQ_SPACE;
  endfunction

  // Multiply by shift and add, reducing by the field polynomial
  function automatic bit [7:0] gf_mul_slow(bit [7:0] a, bit [7:0] b);
    bit [8:0] x;
    bit [7:0] r;
    x = {1'b0, a};
    r = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) r ^= x[7:0];
      x = x << 1;
      if (x[8]) x ^= 9'h11D;
    end
    return r;
  endfunction

  // Build the antilog and log tables from powers of alpha
  function automatic void gf_init();
    bit [7:0] v;
    if (gf_ready) return;
    v = 8'h01;
    for (int i = 0; i < 255; i++) begin
      gf_exp[i] = v;
      gf_exp[i+255] = v;
      gf_log[v] = i;
      v = gf_mul_slow(v, PAL_FL_GF_ALPHA);
    end
    gf_exp[510] = gf_exp[0];
    gf_exp[511] = gf_exp[1];
    gf_log[0] = -1;
    gf_ready = 1'b1;
  endfunction

  function automatic bit [7:0] gf_mul(bit [7:0] a, bit [7:0] b);
    if (a == 0 || b == 0) return 8'h00;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  function automatic bit [7:0] gf_div(bit [7:0] a, bit [7:0] b);
    if (a == 0) return 8'h00;
    return gf_exp[(gf_log[a]-gf_log[b]+255)%255];
  endfunction

  function automatic bit [7:0] get_byte(flit_t f, int i);
    return f[8*i+:8];
  endfunction

  // Parity of one interleave by long division of m(x) x^2 by g(x)
  function automatic void rs_parity_lane(flit_t f, int lane, output bit [7:0] r1,
                                         output bit [7:0] r0);
    bit [7:0] work[64];
    bit [7:0] g1, g0, q;
    g1 = 8'h01 ^ PAL_FL_GF_ALPHA;
    g0 = PAL_FL_GF_ALPHA;
    for (int j = 0; j < 62; j++) work[j] = get_byte(f, 4 * j + lane);
    work[62] = 8'h00;
    work[63] = 8'h00;
    for (int j = 0; j < 62; j++) begin
      q = work[j];
      work[j] = 8'h00;
      work[j+1] ^= gf_mul_slow(q, g1);
      work[j+2] ^= gf_mul_slow(q, g0);
    end
    r1 = work[62];
    r0 = work[63];
  endfunction

  // Fill bytes 248 to 255 from bytes 0 to 247
  function automatic flit_t rs_encode(flit_t f);
    bit [7:0] r1, r0;
    for (int k = 0; k < PAL_FL_RS_LANES; k++) begin
      rs_parity_lane(f, k, r1, r0);
      f[8*(PAL_FL_PAR_BYTE+k)+:8] = r1;
      f[8*(PAL_FL_PAR_BYTE+4+k)+:8] = r0;
    end
    return f;
  endfunction

  // Syndromes of one interleave, S1 by Horner's rule with the tables
  function automatic void rs_syndromes(flit_t f, int lane, output bit [7:0] s0,
                                       output bit [7:0] s1);
    bit [7:0] b;
    gf_init();
    s0 = 8'h00;
    s1 = 8'h00;
    for (int j = 0; j < PAL_FL_RS_N; j++) begin
      b  = get_byte(f, 4 * j + lane);
      s0 = s0 ^ b;
      s1 = gf_mul(s1, PAL_FL_GF_ALPHA) ^ b;
    end
  endfunction

  // Correct one byte per interleave; returns 0 when uncorrectable
  function automatic bit rs_decode(flit_t f, output flit_t fixed, output int corrected);
    bit [7:0] s0, s1;
    int p, pos, idx;
    bit ok;
    gf_init();
    fixed = f;
    corrected = 0;
    ok = 1'b1;
    for (int k = 0; k < PAL_FL_RS_LANES; k++) begin
      rs_syndromes(f, k, s0, s1);
      if (s0 == 0 && s1 == 0) continue;
      if (s0 == 0 || s1 == 0) begin
        ok = 1'b0;
        continue;
      end
      p = (gf_log[s1] - gf_log[s0] + 255) % 255;
      if (p >= PAL_FL_RS_N) begin
        ok = 1'b0;
        continue;
      end
      pos = PAL_FL_RS_N - 1 - p;
      idx = 4 * pos + k;
      fixed[8*idx+:8] = fixed[8*idx+:8] ^ s0;
      corrected++;
    end
    return ok;
  endfunction

  function automatic bit [31:0] crc_of(flit_t f);
    return pal_zlib_crc32(f, PAL_FL_CRC_LEN);
  endfunction

  // Payload share of a flit: CRC register after bytes 0 to 235 and the
  // parity of those bytes alone
  function automatic bit [PAL_FL_SHARE_W-1:0] payload_share(payload_t p);
    flit_t f;
    bit [PAL_FL_SHARE_W-1:0] s;
    f = '0;
    f[PAL_FL_PAYLOAD_BYTES*8-1:0] = p;
    s = '0;
    s[PAL_FL_SHARE_CRC_LSB+:32] = ~pal_zlib_crc32(f, PAL_FL_PAYLOAD_BYTES);
    f = rs_encode(f);
    s[PAL_FL_SHARE_PAR_LSB+:64] = f[8*PAL_FL_PAR_BYTE+:64];
    return s;
  endfunction

  function automatic bit [63:0] hdr_pack(hdr_t h);
    bit [63:0] w;
    w = '0;
    w[PAL_FL_HDR_SEQ_LSB+:PAL_FL_SEQ_W] = h.seq;
    w[PAL_FL_HDR_ACK_LSB+:PAL_FL_SEQ_W] = h.ack;
    w[PAL_FL_HDR_TYPE_LSB+:PAL_FL_TYPE_W] = h.ftype;
    w[PAL_FL_HDR_NAK_LSB+:PAL_FL_NAK_W] = h.nak;
    w[PAL_FL_HDR_NAK_FIRST_LSB+:PAL_FL_SEQ_W] = h.nak_first;
    w[PAL_FL_HDR_NAK_CNT_LSB+:PAL_FL_NAK_CNT_W] = h.nak_cnt;
    w[PAL_FL_HDR_TAG_LSB+:PAL_FL_TAG_W] = h.tag;
    w[PAL_FL_HDR_ECHO_LSB+:PAL_FL_TAG_W] = h.echo;
    w[PAL_FL_HDR_RSVD_LSB+:PAL_FL_HDR_RSVD_W] = h.rsvd;
    return w;
  endfunction

  function automatic hdr_t hdr_unpack(bit [63:0] w);
    hdr_t h;
    h.seq = w[PAL_FL_HDR_SEQ_LSB+:PAL_FL_SEQ_W];
    h.ack = w[PAL_FL_HDR_ACK_LSB+:PAL_FL_SEQ_W];
    h.ftype = w[PAL_FL_HDR_TYPE_LSB+:PAL_FL_TYPE_W];
    h.nak = w[PAL_FL_HDR_NAK_LSB+:PAL_FL_NAK_W];
    h.nak_first = w[PAL_FL_HDR_NAK_FIRST_LSB+:PAL_FL_SEQ_W];
    h.nak_cnt = w[PAL_FL_HDR_NAK_CNT_LSB+:PAL_FL_NAK_CNT_W];
    h.tag = w[PAL_FL_HDR_TAG_LSB+:PAL_FL_TAG_W];
    h.echo = w[PAL_FL_HDR_ECHO_LSB+:PAL_FL_TAG_W];
    h.rsvd = w[PAL_FL_HDR_RSVD_LSB+:PAL_FL_HDR_RSVD_W];
    return h;
  endfunction

  function automatic hdr_t flit_hdr(flit_t f);
    return hdr_unpack(f[8*PAL_FL_HDR_BYTE+:PAL_FL_HDR_W]);
  endfunction

  // Whole flit from payload and header: CRC, then parity
  function automatic flit_t flit_build(payload_t p, hdr_t h);
    flit_t f;
    f = '0;
    f[PAL_FL_PAYLOAD_BYTES*8-1:0] = p;
    f[8*PAL_FL_HDR_BYTE+:PAL_FL_HDR_W] = hdr_pack(h);
    f[8*PAL_FL_CRC_BYTE+:32] = crc_of(f);
    return rs_encode(f);
  endfunction

  // Rewrite the CRC and parity of a flit whose first 244 bytes changed
  function automatic flit_t flit_reseal(flit_t f);
    f[8*PAL_FL_CRC_BYTE+:32] = crc_of(f);
    return rs_encode(f);
  endfunction

  function automatic hdr_t hdr_data(seq_t seq, seq_t ack);
    hdr_t h;
    h = '0;
    h.seq = seq;
    h.ack = ack;
    h.ftype = PAL_FL_TYPE_DATA;
    return h;
  endfunction

  // Is number x within the local sender's range, n numbers from x on
  function automatic bit in_sender_range(range_t r, int x, int n);
    int span;
    span = seq_mod(r.next_tx - r.oldest);
    return seq_mod(x - r.oldest + 1) + n - 1 <= span;
  endfunction

  // Header rules of the receive checks
  function automatic bit hdr_possible(hdr_t h, range_t r);
    int off;
    if (h.ftype > PAL_FL_TYPE_INIT_ACK) return 1'b0;
    if (h.ftype == PAL_FL_TYPE_INIT || h.ftype == PAL_FL_TYPE_INIT_ACK) return 1'b1;
    if (h.nak == 2'd3) return 1'b0;
    if (h.nak == PAL_FL_NAK_SEL && h.nak_cnt == 0) return 1'b0;
    if (!in_sender_range(r, h.ack, 1)) return 1'b0;
    if (h.nak == PAL_FL_NAK_SEL && !in_sender_range(r, h.nak_first, h.nak_cnt)) return 1'b0;
    off = seq_mod(h.seq - r.expected);
    if (h.ftype == PAL_FL_TYPE_DATA) begin
      if (!(off < PAL_FL_RX_SPAN || off >= SEQ_SPACE - PAL_FL_DUP_SPAN)) return 1'b0;
    end else begin
      if (off > PAL_FL_RX_SPAN) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Run the receive checks on one whole flit
  function automatic judge_t judge(flit_t f, range_t r);
    judge_t j;
    int corr;
    j.corr_bytes = 0;
    j.fixed = f;
    if (!rs_decode(f, j.fixed, corr)) begin
      j.verdict = V_UNCORR;
      j.hdr = flit_hdr(f);
      return j;
    end
    j.corr_bytes = corr;
    j.hdr = flit_hdr(j.fixed);
    if (crc_of(j.fixed) != j.fixed[8*PAL_FL_CRC_BYTE+:32]) j.verdict = V_CRC;
    else if (!hdr_possible(j.hdr, r)) j.verdict = V_HDR;
    else j.verdict = V_PASS;
    return j;
  endfunction

  // Flip the bits from offset to offset+len-1; the first and last always,
  // those between at random
  function automatic flit_t add_burst(flit_t f, int offset, int len);
    for (int b = 0; b < len; b++) begin
      if (b == 0 || b == len - 1 || $urandom_range(1)) f[offset+b] = ~f[offset+b];
    end
    return f;
  endfunction

  function automatic string verdict_name(verdict_e v);
    case (v)
      V_PASS: return "pass";
      V_UNCORR: return "uncorrectable";
      V_CRC: return "CRC failure";
      default: return "impossible header";
    endcase
  endfunction

endpackage
