// Encoder testbench

module tb;

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"

  import pal_fl_ref_pkg::*;

  localparam int W = PAL_FL_DATA_W;
  localparam int HIST = 64;
  localparam int START_AFTER = 2;
  localparam int TIMER_SLACK = 4;
  localparam int LINKUP_BOUND = 5;

  // Clock and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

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
  logic [W-1:0] ft_beat_data = '0;
  logic fr_rpl_valid = 1'b0;
  logic [PAL_FL_SEQ_W-1:0] fr_rpl_seq = '0;
  logic [PAL_FL_SHARE_W-1:0] fr_rpl_share = '0;
  logic fr_beat_valid = 1'b0;
  logic [PAL_FL_BEAT_W-1:0] fr_beat_idx = '0;
  logic [W-1:0] fr_beat_data = '0;
  logic [PAL_FL_SEQ_W-1:0] fr_next_tx = '0;
  logic [PAL_FL_SEQ_W-1:0] fq_ack = '1;
  logic fq_nak_valid = 1'b0;
  logic [PAL_FL_NAK_W-1:0] fq_nak_kind = '0;
  logic [PAL_FL_SEQ_W-1:0] fq_nak_first = '0;
  logic [PAL_FL_NAK_CNT_W-1:0] fq_nak_cnt = '0;
  logic phy_link_up = 1'b1;

  wire phy_tx_valid;
  wire phy_tx_flit_start;
  wire [W-1:0] phy_tx_data;
  wire fe_new_take;
  wire fe_rpl_take;
  wire fe_nak_take;
  wire fe_init_sent;
  wire fe_init_ack_sent;
  wire fe_ev_snak_sent;
  wire fe_ev_gnak_sent;
  wire fe_ev_replayed;

  pal_fl_enc u_dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .phy_link_up(phy_link_up),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx_flit_start(phy_tx_flit_start),
      .phy_tx_data(phy_tx_data),
      .fe_new_take(fe_new_take),
      .fe_rpl_take(fe_rpl_take),
      .fe_nak_take(fe_nak_take),
      .fe_init_sent(fe_init_sent),
      .fe_init_ack_sent(fe_init_ack_sent),
      .fe_ev_snak_sent(fe_ev_snak_sent),
      .fe_ev_gnak_sent(fe_ev_gnak_sent),
      .fe_ev_replayed(fe_ev_replayed)
  );

  // Flit kinds as the checker names them
  typedef enum int {
    K_NEW,
    K_RPL,
    K_INIT,
    K_INIT_ACK,
    K_CTRL,
    K_KINDS
  } kind_e;

  string kind_name[K_KINDS] = '{"new", "replay", "INIT", "INIT_ACK", "control"};

  // What the encoder saw and did in one cycle
  typedef struct {
    bit valid;
    bit rst;
    bit active;
    bit send_init;
    bit send_init_ack;
    bit [9:0] tag;
    bit [9:0] echo;
    bit [15:0] ack_bound;
    bit [15:0] refresh;
    bit new_valid;
    bit [9:0] new_seq;
    bit rpl_valid;
    bit [9:0] rpl_seq;
    bit [9:0] next_tx;
    bit [9:0] ack;
    bit nak_valid;
    bit [1:0] nak_kind;
    bit [9:0] nak_first;
    bit [3:0] nak_cnt;
    bit new_take;
    bit rpl_take;
    bit nak_take;
    bit init_sent;
    bit init_ack_sent;
    int pend_since;
    int last_bind;
    bit link;
    bit flush;
  } snap_t;

  snap_t hist[HIST];

  // Payload of every numbered flit
  payload_t store[SEQ_SPACE];

  int cycle = 0;
  int errors = 0;
  int checks = 0;
  int kinds_seen[K_KINDS];
  int exp_snak = 0;
  int exp_gnak = 0;
  int seen_snak = 0;
  int seen_gnak = 0;

  // Binds muted by a link drop, and beats of the last one still to come
  int muted = 0;
  int mute_left = 0;

  // One past the highest number that left on the PHY, and replays counted.
  // A flush restarts the numbers after the flit whose first beat it meets.
  bit [9:0] wire_next = '0;
  bit wire_flush = 1'b0;
  int replays_seen = 0;

  // Pending ack or NAK, and the last data or control bind, as cycles
  int pend_since = -1;
  int last_bind = 0;
  bit [9:0] last_ack = '1;
  bit active_prev = 1'b0;
  bit rst_prev = 1'b0;

  // Flit on the PHY
  bit in_flit = 1'b0;
  int beat_no = 0;
  int start_cycle = 0;
  flit_t tx_buf;

  // Control flit timing seen by the directed tests
  int last_ctrl_start = -1;
  int last_ctrl_pend = -1;
  int last_ctrl_bind_ref = -1;
  int last_new_start = -1;

  // First data or control flit that starts after a given cycle
  int watch_after = -1;
  int watch_start = -1;
  bit [9:0] watch_ack = '0;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Check one whole flit against what was bound at its boundary
  function automatic void flit_done(flit_t f, int start);
    snap_t s;
    int t;
    kind_e k;
    int nk;
    hdr_t h;
    payload_t p;
    flit_t e;
    t = start - START_AFTER;
    s = hist[t%HIST];
    checks++;
    if (!s.valid) begin
      fail("flit started without a boundary two cycles before");
      return;
    end
    nk = int'(s.new_take) + int'(s.rpl_take) + int'(s.init_sent) + int'(s.init_ack_sent);
    if (nk > 1) fail($sformatf("boundary %0d took more than one flit", t));
    if (s.init_sent) k = K_INIT;
    else if (s.init_ack_sent) k = K_INIT_ACK;
    else if (s.rpl_take) k = K_RPL;
    else if (s.new_take) k = K_NEW;
    else k = K_CTRL;
    kinds_seen[k]++;

    // Boundary priority
    if ((s.send_init || s.send_init_ack) && !(k == K_INIT || k == K_INIT_ACK))
      fail($sformatf("%s flit at boundary %0d while INIT or INIT_ACK was asked", kind_name[k], t));
    else if (s.send_init && k == K_INIT_ACK) fail("INIT_ACK sent while INIT was asked");
    else if (s.send_init_ack && k == K_INIT) fail("INIT sent while INIT_ACK was asked");
    else if (!s.send_init && !s.send_init_ack) begin
      if (!s.active) fail($sformatf("%s flit at boundary %0d outside ACTIVE", kind_name[k], t));
      else if (s.rpl_valid && k != K_RPL)
        fail($sformatf("%s flit at boundary %0d while a replay was due", kind_name[k], t));
      else if (!s.rpl_valid && s.new_valid && k != K_NEW)
        fail($sformatf("%s flit at boundary %0d while a new flit was ready", kind_name[k], t));
    end

    // A control flit only when due
    if (k == K_CTRL) begin
      bit by_ack, by_refresh;
      by_ack = s.pend_since >= 0 && start - s.pend_since >= int'(s.ack_bound);
      by_refresh = start - s.last_bind >= int'(s.refresh);
      if (!by_ack && !by_refresh)
        fail($sformatf("control flit at boundary %0d not due (pending since %0d, last bind %0d)", t,
                       s.pend_since, s.last_bind));
      last_ctrl_start = start;
      last_ctrl_pend = s.pend_since;
      last_ctrl_bind_ref = s.last_bind;
    end
    if (k == K_NEW) last_new_start = start;
    if ((k == K_NEW || k == K_RPL || k == K_CTRL) && watch_after >= 0 && start > watch_after &&
        watch_start < 0) begin
      watch_start = start;
      watch_ack = s.ack;
    end

    // Expected contents
    h = '0;
    p = '0;
    case (k)
      K_INIT: begin
        h.ftype = PAL_FL_TYPE_INIT;
        h.tag = s.tag;
      end
      K_INIT_ACK: begin
        h.ftype = PAL_FL_TYPE_INIT_ACK;
        h.tag = s.tag;
        h.echo = s.echo;
        h.seq = {9'd0, s.active};
      end
      default: begin
        h.ftype = (k == K_CTRL) ? PAL_FL_TYPE_CTRL : PAL_FL_TYPE_DATA;
        h.ack = s.ack;
        if (s.nak_valid != s.nak_take)
          fail($sformatf("boundary %0d: NAK presented %0d, taken %0d", t, s.nak_valid, s.nak_take));
        if (s.nak_take) begin
          h.nak = s.nak_kind;
          h.nak_first = s.nak_first;
          h.nak_cnt = s.nak_cnt;
          if (s.nak_kind == PAL_FL_NAK_SEL) exp_snak++;
          if (s.nak_kind == PAL_FL_NAK_GOBACK) exp_gnak++;
        end
        if (k == K_CTRL) h.seq = s.next_tx;
        else begin
          h.seq = (k == K_NEW) ? s.new_seq : s.rpl_seq;
          p = store[h.seq];
        end
      end
    endcase
    if (k != K_NEW && k != K_RPL && k != K_CTRL && s.nak_take)
      fail($sformatf("NAK taken into a %s flit", kind_name[k]));

    e = flit_build(p, h);
    if (flit_reseal(f) != f) fail($sformatf("%s flit from boundary %0d: CRC or parity wrong", kind_name[k], t));
    if (f[8*PAL_FL_HDR_BYTE+:64] != e[8*PAL_FL_HDR_BYTE+:64])
      fail($sformatf("%s flit from boundary %0d: header %h, expected %h", kind_name[k], t,
                     f[8*PAL_FL_HDR_BYTE+:64], e[8*PAL_FL_HDR_BYTE+:64]));
    if (f[PAL_FL_PAYLOAD_BYTES*8-1:0] != e[PAL_FL_PAYLOAD_BYTES*8-1:0])
      fail($sformatf("%s flit from boundary %0d: payload differs", kind_name[k], t));
    if (f != e) fail($sformatf("%s flit from boundary %0d differs from the reference", kind_name[k], t));
  endfunction

  // Sample at every edge
  always @(posedge clk) begin
    snap_t s;
    bit first_edge;
    cycle++;
    first_edge = rst_n && !rst_prev;
    rst_prev = rst_n;
    s = '{default: 0};

    if (first_edge && phy_tx_valid !== 1'b0) fail("phy_tx_valid high at the first edge after reset");
    if (!rst_n) begin
      if (phy_tx_valid !== 1'b0) fail("phy_tx_valid high in reset");
      if (fe_new_take === 1'b1 || fe_rpl_take === 1'b1 || fe_nak_take === 1'b1 ||
          fe_init_sent === 1'b1 || fe_init_ack_sent === 1'b1)
        fail("a take in reset");
      in_flit = 1'b0;
      pend_since = -1;
      last_ack = '1;
      last_bind = cycle;
      wire_next = '0;
      wire_flush = 1'b0;
      hist[cycle%HIST] = s;
    end else begin
      if ($isunknown(
              {phy_tx_valid, fe_new_take, fe_rpl_take, fe_nak_take, fe_init_sent, fe_init_ack_sent}
          ))
        fail("control output unknown");
      if (fe_new_take && !(ft_new_valid && fk_active)) fail("new flit taken that was not offered");
      if (fe_rpl_take && !(fr_rpl_valid && fk_active)) fail("replay taken that was not offered");
      if (fe_init_sent && !fk_send_init) fail("INIT sent that was not asked");
      if (fe_init_ack_sent && !fk_send_init_ack) fail("INIT_ACK sent that was not asked");
      seen_snak += fe_ev_snak_sent;
      seen_gnak += fe_ev_gnak_sent;

      // Flush and entry to ACTIVE restart the timers
      if (fk_flush) begin
        last_ack = '1;
        pend_since = -1;
        last_bind = cycle;
      end
      if (fk_active && !active_prev) last_bind = cycle;
      active_prev = fk_active;
      if (pend_since < 0 && (fq_ack != last_ack || fq_nak_valid)) pend_since = cycle;

      s.valid = 1'b1;
      s.active = fk_active;
      s.send_init = fk_send_init;
      s.send_init_ack = fk_send_init_ack;
      s.tag = fk_tag;
      s.echo = fk_echo;
      s.ack_bound = fk_ack_bound;
      s.refresh = fk_refresh;
      s.new_valid = ft_new_valid;
      s.new_seq = ft_new_seq;
      s.rpl_valid = fr_rpl_valid;
      s.rpl_seq = fr_rpl_seq;
      s.next_tx = fr_next_tx;
      s.ack = fq_ack;
      s.nak_valid = fq_nak_valid;
      s.nak_kind = fq_nak_kind;
      s.nak_first = fq_nak_first;
      s.nak_cnt = fq_nak_cnt;
      s.new_take = fe_new_take;
      s.rpl_take = fe_rpl_take;
      s.nak_take = fe_nak_take;
      s.init_sent = fe_init_sent;
      s.init_ack_sent = fe_init_ack_sent;
      s.pend_since = pend_since;
      s.last_bind = last_bind;
      s.link = phy_link_up;
      s.flush = fk_flush;
      hist[cycle%HIST] = s;

      // A data bind restarts the refresh count at once, and a control
      // bind shows only on the PHY
      if (fe_new_take || fe_rpl_take || fe_nak_take) last_bind = cycle;

      // PHY beats
      if (phy_tx_flit_start && !phy_tx_valid) fail("flit start without valid");
      if (phy_tx_valid) begin
        if (phy_tx_flit_start) begin
          if (in_flit) fail("flit cut short by a new start");
          in_flit = 1'b1;
          beat_no = 1;
          start_cycle = cycle;
          tx_buf[W*0+:W] = phy_tx_data;
        end else if (!in_flit) fail("beat outside a flit");
        else begin
          tx_buf[W*beat_no+:W] = phy_tx_data;
          beat_no++;
          if (beat_no == PAL_FL_BEATS) begin
            in_flit = 1'b0;
            flit_done(tx_buf, start_cycle);
          end
        end
      end else if (in_flit) begin
        fail("gap inside a flit");
        in_flit = 1'b0;
      end

      // A data flit counts as replayed when its number left before
      begin
        bit is_start;
        bit want;
        snap_t b;
        is_start = phy_tx_flit_start && phy_tx_valid;
        b = hist[(cycle-START_AFTER)%HIST];
        want = 1'b0;
        if (is_start && b.valid && (b.new_take || b.rpl_take)) begin
          bit [9:0] seq;
          seq = b.new_take ? b.new_seq : b.rpl_seq;
          if (seq != wire_next) want = 1'b1;
          else wire_next = seq + 10'd1;
        end
        if (fe_ev_replayed !== want)
          fail($sformatf("replay event %b, expected %b", fe_ev_replayed, want));
        replays_seen += want;
        if (wire_flush) wire_next = '0;
        wire_flush = fk_flush;
      end

      // A data or control flit carries the ack of its bind cycle only when
      // its first beat leaves, so the pending ack is settled on the PHY
      if (phy_tx_flit_start && phy_tx_valid) begin
        snap_t b;
        b = hist[(cycle-START_AFTER)%HIST];
        if (b.valid && !b.init_sent && !b.init_ack_sent) begin
          if (!b.new_take && !b.rpl_take) last_bind = cycle - START_AFTER;
          last_ack = b.ack;
          pend_since = -1;
          for (int c = cycle - START_AFTER + 1; c <= cycle; c++) begin
            snap_t a;
            a = hist[c%HIST];
            if (a.flush) begin
              last_ack = '1;
              pend_since = -1;
            end
            if (pend_since < 0 && (a.ack != last_ack || a.nak_valid)) pend_since = c;
          end
        end
      end
      // A bind with the link down in its cycle or the next sends no beat
      if (mute_left > 0) begin
        mute_left--;
        if (phy_tx_valid) fail("beat of a flit bound with the link down");
      end
      if (cycle >= START_AFTER) begin
        snap_t b;
        snap_t b_next;
        b = hist[(cycle-START_AFTER)%HIST];
        b_next = hist[(cycle-START_AFTER+1)%HIST];
        if (b.valid && b_next.valid && (!b.link || !b_next.link) && (b.new_take || b.rpl_take ||
            b.nak_take || b.init_sent || b.init_ack_sent)) begin
          muted++;
          mute_left = PAL_FL_BEATS - 1;
          if (phy_tx_valid)
            fail($sformatf("bind in cycle %0d with the link down started a flit", cycle - START_AFTER));
        end else if (b.valid && (b.new_take || b.rpl_take || b.nak_take || b.init_sent ||
                     b.init_ack_sent) && !(phy_tx_valid && phy_tx_flit_start))
          fail($sformatf("bind in cycle %0d left no flit start", cycle - START_AFTER));
      end
    end
  end

  // Source models: transmit interface, replay controller and receive
  // sequencer, driven between edges

  typedef struct {
    bit [9:0] seq;
    payload_t p;
  } src_t;

  src_t new_q[$];
  bit [9:0] rpl_q[$];
  bit new_hold = 1'b0;
  bit rpl_hold = 1'b0;
  int beats_left_new = 0;
  int beats_left_rpl = 0;
  payload_t beat_p_new;
  payload_t beat_p_rpl;
  bit [9:0] next_seq = '0;
  bit [9:0] next_tx = '0;
  bit [9:0] max_sent_plus1 = '0;

  typedef struct {
    bit [1:0] kind;
    bit [9:0] first;
    bit [3:0] cnt;
  } nak_t;
  nak_t nak_q[$];

  function automatic payload_t random_payload();
    payload_t p;
    for (int i = 0; i < PAL_FL_PAYLOAD_BYTES / 4 + 1; i++) p[32*i+:32] = $urandom;
    return p;
  endfunction

  function automatic void add_new();
    src_t f;
    f.seq = next_seq;
    f.p = random_payload();
    store[f.seq] = f.p;
    next_seq++;
    new_q.push_back(f);
  endfunction

  function automatic bit [W-1:0] beat_of(payload_t p, int b);
    flit_t f;
    f = '0;
    f[PAL_FL_PAYLOAD_BYTES*8-1:0] = p;
    return f[W*b+:W];
  endfunction

  bit take_new_q, take_rpl_q, take_nak_q, flush_q;

  always @(posedge clk) begin
    take_new_q = rst_n && fe_new_take;
    take_rpl_q = rst_n && fe_rpl_take;
    take_nak_q = rst_n && fe_nak_take;
    flush_q = rst_n && fk_flush;
  end

  // Update the sources after each edge from what was taken at it
  always @(negedge clk) begin
    if (!rst_n) begin
      beats_left_new = 0;
      beats_left_rpl = 0;
      take_new_q = 1'b0;
      take_rpl_q = 1'b0;
      take_nak_q = 1'b0;
      flush_q = 1'b0;
    end
    if (take_new_q) begin
      beat_p_new = new_q[0].p;
      beats_left_new = PAL_FL_BEATS;
      next_tx = new_q[0].seq + 10'd1;
      void'(new_q.pop_front());
      take_new_q = 1'b0;
    end
    if (take_rpl_q) begin
      beat_p_rpl = store[rpl_q[0]];
      beats_left_rpl = PAL_FL_BEATS;
      void'(rpl_q.pop_front());
      take_rpl_q = 1'b0;
    end
    if (take_nak_q) begin
      void'(nak_q.pop_front());
      take_nak_q = 1'b0;
    end

    // A flush empties the sources and restarts numbering; beats of a
    // flit already taken still come
    if (flush_q) begin
      new_q.delete();
      rpl_q.delete();
      nak_q.delete();
      next_seq = '0;
      next_tx = '0;
      fq_ack = '1;
      flush_q = 1'b0;
    end

    ft_beat_valid = beats_left_new > 0;
    ft_beat_idx = 2'(PAL_FL_BEATS - beats_left_new);
    ft_beat_data = beats_left_new > 0 ? beat_of(beat_p_new, PAL_FL_BEATS - beats_left_new) : {16{$urandom}};
    if (beats_left_new > 0) beats_left_new--;
    fr_beat_valid = beats_left_rpl > 0;
    fr_beat_idx = 2'(PAL_FL_BEATS - beats_left_rpl);
    fr_beat_data = beats_left_rpl > 0 ? beat_of(beat_p_rpl, PAL_FL_BEATS - beats_left_rpl) : {16{$urandom}};
    if (beats_left_rpl > 0) beats_left_rpl--;

    ft_new_valid = new_q.size() != 0 && !new_hold;
    ft_new_seq = new_q.size() != 0 ? new_q[0].seq : 10'($urandom);
    ft_new_share = new_q.size() != 0 ? payload_share(new_q[0].p) : {3{$urandom}};
    fr_rpl_valid = rpl_q.size() != 0 && !rpl_hold;
    fr_rpl_seq = rpl_q.size() != 0 ? rpl_q[0] : 10'($urandom);
    fr_rpl_share = rpl_q.size() != 0 ? payload_share(store[rpl_q[0]]) : {3{$urandom}};
    fr_next_tx = next_tx;
    fq_nak_valid = nak_q.size() != 0;
    fq_nak_kind = nak_q.size() != 0 ? nak_q[0].kind : 2'd0;
    fq_nak_first = nak_q.size() != 0 ? nak_q[0].first : 10'd0;
    fq_nak_cnt = nak_q.size() != 0 ? nak_q[0].cnt : 4'd0;
  end

  // Link control requests, held until sent
  always @(posedge clk) begin
    if (rst_n && fe_init_sent) fk_send_init <= 1'b0;
    if (rst_n && fe_init_ack_sent) fk_send_init_ack <= 1'b0;
  end

  // Stimulus helpers

  // Stimulus changes two time units after an edge, so it is seen at the
  // next edge; the source models publish at the falling edge
  task automatic step();
    @(posedge clk);
    #2;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) step();
  endtask

  task automatic quiet(int n);
    int guard;
    guard = 0;
    while ((new_q.size() != 0 || rpl_q.size() != 0 || nak_q.size() != 0 || fk_send_init ||
            fk_send_init_ack) && guard < 5000) begin
      step();
      guard++;
    end
    if (guard >= 5000) fail("sources did not drain");
    wait_cycles(n);
  endtask

  task automatic checkpoint(string what);
    quiet(12);
    checks++;
    if (seen_snak != exp_snak || seen_gnak != exp_gnak)
      fail($sformatf("%s: NAK events %0d/%0d, expected %0d/%0d", what, seen_snak, seen_gnak, exp_snak,
                     exp_gnak));
    $display("cycle %0d: %s done, flits new %0d, replay %0d, INIT %0d, INIT_ACK %0d, control %0d, %0d errors",
             cycle, what, kinds_seen[K_NEW], kinds_seen[K_RPL], kinds_seen[K_INIT],
             kinds_seen[K_INIT_ACK], kinds_seen[K_CTRL], errors);
  endtask

  task automatic set_ack(bit [9:0] a);
    step();
    fq_ack = a;
  endtask

  function automatic void add_nak();
    nak_t n;
    n.kind = $urandom_range(3) == 0 ? PAL_FL_NAK_GOBACK : PAL_FL_NAK_SEL;
    n.first = n.kind == PAL_FL_NAK_GOBACK ? fq_ack + 10'd1 : fq_ack + 10'($urandom_range(1, 20));
    n.cnt = n.kind == PAL_FL_NAK_GOBACK ? 4'd0 : 4'($urandom_range(1, 15));
    nak_q.push_back(n);
  endfunction

  task automatic do_reset();
    step();
    rst_n = 1'b0;
    fk_active = 1'b0;
    fk_send_init = 1'b0;
    fk_send_init_ack = 1'b0;
    new_q.delete();
    rpl_q.delete();
    nak_q.delete();
    next_seq = '0;
    next_tx = '0;
    fq_ack = '1;
    wait_cycles(3);
    rst_n = 1'b1;
  endtask

  // Test sections

  task automatic t_first_cycle();
    int v;
    do_reset();
    fk_active = 1'b1;
    fk_ack_bound = 16'd1000;
    fk_refresh = 16'd5000;
    add_new();
    wait_cycles(40);
    if (last_new_start < 0) fail("flit offered in the first cycle after reset was not sent");
    checkpoint("flit in the first cycle after reset");
  endtask

  task automatic t_latency();
    int v;
    fk_ack_bound = 16'd2000;
    fk_refresh = 16'd5000;
    repeat (10) begin
      wait_cycles(10);
      v = cycle + 1;
      add_new();
      wait_cycles(8);
      checks++;
      if (last_new_start != v + START_AFTER)
        fail($sformatf("idle new flit offered in cycle %0d started in %0d, expected %0d", v,
                       last_new_start, v + START_AFTER));
    end
    // behind a control flit that has just taken the boundary
    fk_refresh = 16'd40;
    repeat (6) begin
      last_ctrl_start = -1;
      while (last_ctrl_start < 0) step();
      v = cycle + 1;
      add_new();
      wait_cycles(10);
      checks++;
      if (last_new_start < 0 || last_new_start > v + START_AFTER + 3)
        fail($sformatf("new flit behind a control flit offered in %0d started in %0d", v,
                       last_new_start));
    end
    fk_refresh = 16'd5000;
    checkpoint("new flit latency");
  endtask

  task automatic t_timers();
    int c0;
    fk_refresh = 16'd5000;
    for (int b = 0; b < 6; b++) begin
      fk_ack_bound = 16'(b * 13);
      wait_cycles(30);
      step();
      c0 = cycle + 1;
      last_ctrl_start = -1;
      fq_ack = fq_ack + 10'd3;
      wait_cycles(b * 13 + 12);
      checks++;
      if (last_ctrl_start < c0 + b * 13 || last_ctrl_start > c0 + b * 13 + TIMER_SLACK)
        fail($sformatf("ack change in %0d with ACK_BOUND %0d: control flit in %0d", c0, b * 13,
                       last_ctrl_start));
      wait_cycles(20);
      step();
      c0 = cycle + 1;
      last_ctrl_start = -1;
      add_nak();
      wait_cycles(b * 13 + 12);
      checks++;
      if (last_ctrl_start < c0 + b * 13 || last_ctrl_start > c0 + b * 13 + TIMER_SLACK)
        fail($sformatf("NAK in %0d with ACK_BOUND %0d: control flit in %0d", c0, b * 13,
                       last_ctrl_start));
    end
    fk_ack_bound = 16'd5000;
    for (int r = 1; r < 5; r++) begin
      fk_refresh = 16'(r * 37);
      last_ctrl_start = -1;
      wait_cycles(2 * r * 37 + 20);
      for (int n = 0; n < 3; n++) begin
        int prev;
        prev = last_ctrl_start;
        while (last_ctrl_start == prev) step();
        checks++;
        if (prev >= 0 && (last_ctrl_start - prev < r * 37 - START_AFTER ||
                          last_ctrl_start - prev > r * 37 + TIMER_SLACK - START_AFTER))
          fail($sformatf("REFRESH %0d: control flits %0d cycles apart", r * 37, last_ctrl_start - prev));
      end
    end
    fk_refresh = 16'd5000;
    checkpoint("ack bound and refresh timers");
  endtask

  // A flush in ACTIVE restarts the refresh count, and a NAK withdrawn
  // without being sent still makes a control flit due
  task automatic t_timer_edges();
    int c0;
    fk_ack_bound = 16'd5000;
    fk_refresh = 16'd60;
    for (int at = 5; at < 60; at += 9) begin
      int prev;
      prev = last_ctrl_start;
      while (last_ctrl_start == prev) step();
      wait_cycles(at);
      fk_flush = 1'b1;
      step();
      fk_flush = 1'b0;
      c0 = cycle;
      prev = last_ctrl_start;
      while (last_ctrl_start == prev) step();
      checks++;
      if (last_ctrl_start < c0 + 60 || last_ctrl_start > c0 + 60 + TIMER_SLACK)
        fail($sformatf("flush in %0d with REFRESH 60: control flit in %0d", c0, last_ctrl_start));
    end
    fk_refresh = 16'd5000;
    fk_ack_bound = 16'd30;
    for (int held = 1; held < 30; held += 7) begin
      nak_t n;
      wait_cycles(40);
      step();
      c0 = cycle + 1;
      last_ctrl_start = -1;
      n.kind = PAL_FL_NAK_GOBACK;
      n.first = fq_ack + 10'd1;
      n.cnt = 4'd0;
      nak_q.push_back(n);
      wait_cycles(held);
      nak_q.delete();
      wait_cycles(30 - held + 12);
      checks++;
      if (last_ctrl_start < c0 + 30 || last_ctrl_start > c0 + 30 + TIMER_SLACK)
        fail($sformatf("NAK withdrawn after %0d cycles with ACK_BOUND 30: control flit in %0d", held,
                       last_ctrl_start));
    end
    fk_ack_bound = 16'd5000;
    checkpoint("refresh after a flush and a withdrawn NAK");
  endtask

  task automatic t_priority();
    fk_ack_bound = 16'd5000;
    fk_refresh = 16'd5000;
    repeat (20) begin
      step();
      repeat ($urandom_range(1, 3)) add_new();
      repeat ($urandom_range(0, 3)) if (next_seq != 0) rpl_q.push_back(next_seq - 10'($urandom_range(1, 3)));
      fk_tag = 10'($urandom);
      fk_echo = 10'($urandom);
      if ($urandom_range(1)) fk_send_init = 1'b1;
      else fk_send_init_ack = 1'b1;
      quiet(2);
    end
    // outside ACTIVE only INIT and INIT_ACK leave
    fk_active = 1'b0;
    repeat (3) add_new();
    rpl_q.push_back(next_seq - 10'd1);
    wait_cycles(40);
    checks++;
    if (new_q.size() != 3 || rpl_q.size() != 1) fail("a flit was taken outside ACTIVE");
    fk_send_init_ack = 1'b1;
    wait_cycles(20);
    fk_send_init = 1'b1;
    wait_cycles(20);
    fk_active = 1'b1;
    checkpoint("boundary priority");
  endtask

  task automatic t_flush();
    for (int at = 0; at < 8; at++) begin
      add_new();
      add_new();
      wait_cycles(at);
      fk_flush = 1'b1;
      step();
      fk_flush = 1'b0;
      quiet(10);
    end
    checkpoint("flush with flits bound");
  endtask

  task automatic t_reset_mid();
    for (int at = 0; at < 8; at++) begin
      fk_active = 1'b1;
      fk_ack_bound = 16'd5000;
      fk_refresh = 16'd5000;
      repeat (3) add_new();
      wait_cycles(at + 1);
      do_reset();
      fk_active = 1'b1;
      add_new();
      quiet(10);
      checkpoint($sformatf("reset %0d cycles into traffic", at + 1));
    end
  endtask

  // A link drop of one to three cycles mutes the flits bound in or just
  // before it, and a flit already under way goes on
  task automatic t_link_fall();
    int muted_before;
    fk_active = 1'b1;
    fk_ack_bound = 16'd5000;
    fk_refresh = 16'd5000;
    muted_before = muted;
    for (int at = 0; at < 8; at++) begin
      for (int len = 1; len <= 3; len++) begin
        repeat (3) add_new();
        if (next_seq > 10'd2) rpl_q.push_back(next_seq - 10'd3);
        wait_cycles(at);
        phy_link_up = 1'b0;
        wait_cycles(len);
        phy_link_up = 1'b1;
        quiet(10);
      end
    end
    checks++;
    $display("enc: %0d binds muted by link drops", muted - muted_before);
    if (muted == muted_before) fail("no bind was muted by a link drop");
    checkpoint("link drops");
  endtask

  // Drop the link for LEN cycles from cycle X, with fk_active falling and
  // rising a cycle after each change as link control drives it. Returns the
  // cycle whose closing edge samples the link up again.
  task automatic link_drop(input int x, input int len, output int up);
    while (cycle < x - 1) step();
    phy_link_up = 1'b0;
    step();
    fk_active = 1'b0;
    while (cycle < x + len - 1) step();
    phy_link_up = 1'b1;
    step();
    up = cycle;
    fk_active = 1'b1;
  endtask

  // A new ack waits ACK_BOUND for a control flit, or is bound into the
  // second of two new flits, three cycles after it changed. The link then
  // drops for one to three cycles around that flit's bind. When the flit
  // is muted, or the drop comes before the bind, the ack is still waiting
  // at link-up, and the first data or control flit after link-up must
  // carry it, within LINKUP_BOUND cycles of link-up or ACK_BOUND + 4
  // cycles of the change, whichever is later.
  task automatic t_fall_ack();
    int bounds[2] = '{20, 2};
    int c0, bound_at, up, limit, worst, cases;
    bit [9:0] want;
    fk_active = 1'b1;
    fk_refresh = 16'd3000;
    worst = 0;
    cases = 0;
    for (int by_data = 0; by_data < 2; by_data++) begin
      foreach (bounds[i]) begin
        fk_ack_bound = 16'(bounds[i]);
        for (int off = -1; off <= 2; off++) begin
          for (int len = 1; len <= 3; len++) begin
            quiet(bounds[i] + 12);
            if (by_data) begin
              add_new();
              add_new();
            end
            step();
            c0 = cycle + 1;
            fq_ack = fq_ack + 10'd3;
            want = fq_ack;
            if (by_data) bound_at = c0 + 3;
            else bound_at = c0 + (bounds[i] > START_AFTER ? bounds[i] - START_AFTER : 0);
            watch_after = -1;
            link_drop(bound_at + off, len, up);
            watch_after = up;
            watch_start = -1;
            watch_ack = '0;
            wait_cycles(bounds[i] + LINKUP_BOUND + 8);
            $display("cycle %0d: %s flit of %0d, ACK_BOUND %0d, link down %0d to %0d: next ack %0d in %0d",
                     cycle, by_data ? "new" : "control", bound_at, bounds[i], bound_at + off, up - 1,
                     watch_ack, watch_start);
            if (off >= 2) continue;
            checks++;
            cases++;
            limit = c0 + bounds[i] + TIMER_SLACK;
            if (up + LINKUP_BOUND > limit) limit = up + LINKUP_BOUND;
            if (watch_start < 0 || watch_ack != want || watch_start > limit)
              fail($sformatf("ack %0d of cycle %0d left waiting by the link drop: expected by %0d",
                             want, c0, limit));
            else if (c0 + bounds[i] + TIMER_SLACK < up + LINKUP_BOUND && watch_start - up > worst)
              worst = watch_start - up;
          end
        end
      end
    end
    watch_after = -1;
    $display("enc: %0d acks left waiting at link-up, sent at most %0d cycles after link-up when later than the ack bound",
             cases, worst);
    fk_ack_bound = 16'd5000;
    fk_refresh = 16'd5000;
    checkpoint("acks of flits muted by link drops");
  endtask

  task automatic t_random(int n);
    for (int i = 0; i < n; i++) begin
      step();
      if ($urandom_range(99) < 20 && new_q.size() < 2) add_new();
      if ($urandom_range(99) < 5 && next_seq != 0) rpl_q.push_back(next_seq - 10'($urandom_range(1, 8)));
      if ($urandom_range(99) < 8) fq_ack = fq_ack + 10'($urandom_range(1, 3));
      if ($urandom_range(99) < 3 && nak_q.size() < 3) add_nak();
      new_hold = $urandom_range(99) < 10;
      rpl_hold = $urandom_range(99) < 10;
      if ($urandom_range(999) < 3 && !fk_send_init && !fk_send_init_ack) begin
        fk_tag = 10'($urandom);
        fk_echo = 10'($urandom);
        if ($urandom_range(1)) fk_send_init = 1'b1;
        else fk_send_init_ack = 1'b1;
      end
      if ($urandom_range(999) < 2) fk_active = !fk_active;
      if ($urandom_range(999) < 5) begin
        fk_ack_bound = 16'($urandom_range(0, 40));
        fk_refresh = 16'($urandom_range(0, 200));
      end
    end
    new_hold = 1'b0;
    rpl_hold = 1'b0;
    fk_active = 1'b1;
    checkpoint("random traffic");
  endtask

  initial begin
    gf_init();
    fk_tag = 10'd1;
    t_first_cycle();
    t_latency();
    t_timers();
    t_timer_edges();
    t_priority();
    t_flush();
    t_reset_mid();
    t_link_fall();
    t_fall_ack();
    fk_active = 1'b1;
    t_random(20000);
    t_random(20000);
    for (int k = 0; k < K_KINDS; k++)
      if (kinds_seen[k] == 0) fail($sformatf("no %s flit was seen", kind_name[k]));
    $display("enc: %0d replayed flits counted on the PHY", replays_seen);
    if (replays_seen == 0) fail("no replay was counted");
    $display("enc: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "enc: FAIL");
    $display("enc: PASS");
    $finish;
  end

  // Watchdog
  initial begin
    #20_000_000;
    $fatal(1, "enc: FAIL, watchdog at cycle %0d", cycle);
  end

endmodule
