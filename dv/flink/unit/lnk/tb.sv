// Flit link control testbench

module tb;

  localparam int DOWN = 0;
  localparam int INIT = 1;
  localparam int ACTIVE = 2;
  localparam int RETRAIN = 3;
  localparam int FAILED = 4;
  localparam logic [2:0] T_DATA = 3'd0;
  localparam logic [2:0] T_CTRL = 3'd1;
  localparam logic [2:0] T_INIT = 3'd2;
  localparam logic [2:0] T_INIT_ACK = 3'd3;
  localparam int HOLD = 256;
  localparam int PERIOD = 32;
  localparam int OWE_WAIT = 14;
  localparam int COUNTERS = 17;

  // Register addresses and counter indices, from the register map
  localparam logic [11:0] A_CTRL = 12'h000;
  localparam logic [11:0] A_STATUS = 12'h004;
  localparam logic [11:0] A_IRQ_STATUS = 12'h008;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h00C;
  localparam logic [11:0] A_WINDOW = 12'h010;
  localparam logic [11:0] A_REPLAY_TIMER = 12'h014;
  localparam logic [11:0] A_NAK_RETRY = 12'h018;
  localparam logic [11:0] A_ACK_BOUND = 12'h01C;
  localparam logic [11:0] A_REFRESH = 12'h020;
  localparam logic [11:0] A_RETRAIN_THRESH = 12'h024;
  localparam logic [11:0] A_RETRAIN_LIMIT = 12'h028;
  localparam logic [11:0] A_RETRAIN_TIMEOUT = 12'h02C;
  localparam logic [11:0] A_TAGS = 12'h030;
  localparam logic [11:0] A_TX_SEQ = 12'h034;
  localparam logic [11:0] A_RX_SEQ = 12'h038;
  localparam logic [11:0] A_COUNTERS = 12'h100;
  localparam int C_CORR_BYTES = 0;
  localparam int C_RETRAIN = 13;
  localparam int C_TX_LOST = 14;
  localparam int C_RX_LOST = 15;
  localparam int C_FRAMING = 16;

  // Clock, cycle count and results
  logic clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string msg);
    if (ok) passed++;
    else begin
      failed++;
      $error("lnk: %s (cycle %0d)", msg, cycle);
    end
  endfunction

  // DUT ports
  logic rst_n = 1'b1;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  logic phy_link_up = 1'b0;
  wire phy_retrain_req;
  logic phy_retrain_ack = 1'b0;
  logic fd_rx_valid = 1'b0;
  logic [2:0] fd_rx_type = '0;
  logic [9:0] fd_rx_seq = '0;
  logic [9:0] fd_rx_ack = 10'h3ff;
  logic [9:0] fd_rx_tag = '0;
  logic [9:0] fd_rx_echo = '0;
  logic [2:0] fd_ev_corr_bytes = '0;
  logic [12:0] ev = '0;
  logic fe_new_take = 1'b0;
  logic fe_init_sent = 1'b0;
  logic fe_init_ack_sent = 1'b0;
  logic [1:0] ft_buffered = '0;
  logic [7:0] fr_unacked = '0;
  logic [9:0] fr_oldest = '0;
  logic [9:0] fr_next_tx = '0;
  logic fr_retrain_req = 1'b0;
  logic fr_ack_progress = 1'b0;
  logic [7:0] fr_rewinds = '0;
  logic [9:0] fq_expected = '0;
  logic [9:0] fq_deliver = '0;
  logic [8:0] fq_held = '0;
  wire [2:0] fk_state;
  wire fk_active;
  wire fk_flush;
  wire fk_flush_rpl;
  wire fk_flush_enc;
  wire fk_flush_rx;
  wire fk_linkup;
  wire fk_retrain_start;
  wire fk_send_init;
  wire fk_send_init_ack;
  wire [9:0] fk_tag;
  wire [9:0] fk_echo;
  wire [7:0] fk_window;
  wire [15:0] fk_replay_timer;
  wire [7:0] fk_retrain_thresh;
  wire [15:0] fk_nak_retry;
  wire [15:0] fk_ack_bound;
  wire [15:0] fk_refresh;

  // One-bit counter events, by counter index minus one; 12 is FRAMING
  localparam int EV_OF[COUNTERS] = '{-1, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, -1, -1, -1, 12};

  pal_fl_lnk u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .phy_link_up       (phy_link_up),
      .phy_retrain_req   (phy_retrain_req),
      .phy_retrain_ack   (phy_retrain_ack),
      .fd_rx_valid       (fd_rx_valid),
      .fd_rx_type        (fd_rx_type),
      .fd_rx_seq         (fd_rx_seq),
      .fd_rx_ack         (fd_rx_ack),
      .fd_rx_tag         (fd_rx_tag),
      .fd_rx_echo        (fd_rx_echo),
      .fd_ev_corr_bytes  (fd_ev_corr_bytes),
      .fd_ev_corr_flit   (ev[0]),
      .fd_ev_uncorr      (ev[1]),
      .fd_ev_crc_err     (ev[2]),
      .fd_ev_hdr_err     (ev[3]),
      .fd_ev_cut         (ev[4]),
      .fq_ev_dup         (ev[5]),
      .fe_ev_snak_sent   (ev[6]),
      .fe_ev_gnak_sent   (ev[7]),
      .fr_ev_snak_rcvd   (ev[8]),
      .fr_ev_gnak_rcvd   (ev[9]),
      .fe_ev_replayed    (ev[10]),
      .fr_ev_timer_rewind(ev[11]),
      .ft_ev_framing     (ev[12]),
      .fe_new_take       (fe_new_take),
      .fe_init_sent      (fe_init_sent),
      .fe_init_ack_sent  (fe_init_ack_sent),
      .ft_buffered       (ft_buffered),
      .fr_unacked        (fr_unacked),
      .fr_oldest         (fr_oldest),
      .fr_next_tx        (fr_next_tx),
      .fr_retrain_req    (fr_retrain_req),
      .fr_ack_progress   (fr_ack_progress),
      .fr_rewinds        (fr_rewinds),
      .fq_expected       (fq_expected),
      .fq_deliver        (fq_deliver),
      .fq_held           (fq_held),
      .fk_state          (fk_state),
      .fk_active         (fk_active),
      .fk_flush_tx       (fk_flush),
      .fk_flush_rpl      (fk_flush_rpl),
      .fk_flush_enc      (fk_flush_enc),
      .fk_flush_rx       (fk_flush_rx),
      .fk_linkup         (fk_linkup),
      .fk_retrain_start  (fk_retrain_start),
      .fk_send_init      (fk_send_init),
      .fk_send_init_ack  (fk_send_init_ack),
      .fk_tag            (fk_tag),
      .fk_echo           (fk_echo),
      .fk_window         (fk_window),
      .fk_replay_timer   (fk_replay_timer),
      .fk_retrain_thresh (fk_retrain_thresh),
      .fk_nak_retry      (fk_nak_retry),
      .fk_ack_bound      (fk_ack_bound),
      .fk_refresh        (fk_refresh)
  );

  // Inputs of link control seen at one edge
  typedef struct {
    bit       link_up;
    bit       retrain_ack;
    bit       rx_valid;
    bit [2:0] rx_type;
    bit       rx_active;
    bit [9:0] rx_tag;
    bit [9:0] rx_echo;
    bit       retrain_req;
    bit       ack_progress;
    bit [9:0] rx_ack;
    bit [9:0] oldest;
    bit [9:0] next;
    int       unacked;
    bit       take;
    bit       sw_reinit;
    bit       sw_retrain;
    int       limit;
    int       timeout;
  } lnk_in_t;

  // Link control as the interface specification states it: link states,
  // session tags, reset hold, repeat window, retrain handshake and the
  // INIT and INIT_ACK flits owed to the peer. One copy models the DUT at its
  // ports, another plays the peer.
  class lnk_model;
    string name;
    int state;
    bit [9:0] own;
    bit [9:0] peer;
    bit peer_known;
    bit [9:0] echo_noted;
    bit fresh;
    int hold_left;
    int repeat_left;
    int in_init;
    int in_retrain;
    bit link_stayed;
    bit seen_down;
    bit req;
    int retrains;
    // A data or control flit passed in ACTIVE last cycle with an ack that
    // moves oldest, which the replay controller reports a cycle later
    bit ack_moved;
    bit [9:0] moved_ack;
    // Reports still to come of an ack that a retrain start has counted,
    // bit 0 for the next cycle
    bit [1:0] counted;
    // Pulses of the current cycle
    bit flush;
    bit linkup;
    bit retrain_start;
    bit failed_evt;
    // Flit owed to the peer, with the content it must carry
    bit owe;
    bit owe_ack;
    int owe_since;
    bit [9:0] owe_tag;
    bit [9:0] owe_echo;
    bit owe_active;
    int now;
    bit entered;
    int flushes;
    int answers;

    function new(string n);
      name = n;
      reset();
    endfunction

    function void reset();
      state = DOWN;
      own = 0;
      peer = 0;
      peer_known = 0;
      echo_noted = 0;
      fresh = 1;
      hold_left = HOLD;
      repeat_left = 0;
      in_init = 0;
      in_retrain = 0;
      link_stayed = 0;
      seen_down = 0;
      req = 0;
      retrains = 0;
      ack_moved = 0;
      moved_ack = 0;
      counted = 0;
      flush = 0;
      linkup = 0;
      retrain_start = 0;
      failed_evt = 0;
      owe = 0;
      flushes = 0;
      answers = 0;
    endfunction

    function void owe_flit(bit ack);
      if (!owe) owe_since = now;
      owe = 1;
      owe_ack = ack;
      owe_tag = own;
      owe_echo = peer;
      owe_active = state == ACTIVE;
    endfunction

    function void renew();
      own   = (fresh ? echo_noted : own) + 10'd1;
      fresh = 0;
    endfunction

    function void enter_init();
      entered = 1;
      state   = INIT;
      renew();
      peer_known = 0;
      in_init = 0;
      repeat_left = 0;
    endfunction

    // Ack progress of a flit that passed in ACTIVE up to the cycle of the
    // retrain is applied first. It clears the count, and the retrain and
    // the limit then see only the flits that the ack leaves unacked, with
    // a new flit taken in the cycle of the retrain among them.
    function void start_retrain(lnk_in_t in, bit link_lost, bit progress, int left);
      int base = progress ? 0 : retrains;
      if (left != 0 && base + 1 > in.limit) begin
        state = FAILED;
        failed_evt = 1;
        return;
      end
      state = RETRAIN;
      retrain_start = 1;
      retrains = (left == 0) ? 0 : (base == 255 ? 255 : base + 1);
      in_retrain = 0;
      seen_down = link_lost;
      link_stayed = !link_lost;
    endfunction

    // One clock edge
    function void step(lnk_in_t in);
      bit hold = hold_left != 0;
      bit rx_init = in.rx_valid && !hold && in.rx_type == T_INIT;
      bit rx_ack = in.rx_valid && !hold && in.rx_type == T_INIT_ACK;
      bit tag_known = peer_known && in.rx_tag == peer;
      bit prev_req = req;
      int prev = state;
      bit retrain_asked = 0;
      bit flow = in.rx_valid && (in.rx_type == T_DATA || in.rx_type == T_CTRL) && state == ACTIVE
          && !flush;
      bit moves = flow && in.rx_ack != in.oldest - 10'd1;
      bit moved_before = ack_moved && !flush;
      bit reported = in.ack_progress && !counted[0];
      bit progress = reported || moved_before || moves;
      int left = flush ? 0 : in.unacked;
      bit asked = (in.retrain_req && !flush) || in.sw_retrain;
      if (in.unacked != 0 && moves) left = 10'(in.next - in.rx_ack - 10'd1);
      else if (in.unacked != 0 && moved_before) left = 10'(in.next - moved_ack - 10'd1);
      if (in.take && !flush) left++;
      now++;
      counted = {1'b0, counted[1]};
      ack_moved = moves;
      moved_ack = in.rx_ack;
      flush = 0;
      linkup = 0;
      retrain_start = 0;
      failed_evt = 0;
      entered = 0;
      if (hold) begin
        if (in.rx_valid && in.rx_type == T_INIT_ACK) echo_noted = in.rx_echo;
        hold_left--;
      end
      if (repeat_left > 0) repeat_left--;
      if (reported) retrains = 0;

      if (in.sw_reinit) begin
        flush = 1;
        retrains = 0;
        if (in.link_up && !hold) begin
          enter_init();
          if ((rx_init || rx_ack) && (prev == INIT || prev == ACTIVE)) begin
            peer = in.rx_tag;
            peer_known = 1;
          end
          owe_flit(peer_known);
        end else begin
          state = DOWN;
          owe   = 0;
        end
      end else begin
        case (state)
          DOWN:
          if (in.link_up && !hold) begin
            enter_init();
            owe_flit(0);
          end
          INIT: begin
            if (!in.link_up) begin
              state = DOWN;
            end else if (rx_ack && in.rx_echo == own) begin
              state = ACTIVE;
              peer = in.rx_tag;
              peer_known = 1;
              if (!in.rx_active) begin
                owe_flit(1);
                answers++;
              end else owe = 0;
            end else if (rx_init || rx_ack) begin
              peer = in.rx_tag;
              peer_known = 1;
              if (!tag_known) owe_flit(1);
            end
            if (state == INIT && !entered) begin
              in_init++;
              if (in_init % PERIOD == 0) owe_flit(peer_known);
            end
          end
          ACTIVE: begin
            if (!in.link_up) begin
              start_retrain(in, 1, progress, left);
              if (state == RETRAIN) counted = {moves, moved_before};
            end else if ((rx_init && !(tag_known && repeat_left > 0)) || (rx_ack && !tag_known)) begin
              flush = 1;
              flushes++;
              retrains = 0;
              renew();
              peer = in.rx_tag;
              peer_known = 1;
              repeat_left = HOLD;
              owe_flit(1);
              answers++;
            end else begin
              if (rx_init || (rx_ack && in.rx_echo == own && !in.rx_active)) begin
                owe_flit(1);
                answers++;
              end
              if (asked) begin
                retrain_asked = 1;
                start_retrain(in, 0, progress, left);
                if (state == RETRAIN) counted = {moves, moved_before};
              end
            end
          end
          RETRAIN: begin
            if (seen_down && in.link_up && !req && !in.retrain_ack) begin
              state  = ACTIVE;
              linkup = 1;
            end else if (in_retrain >= in.timeout) begin
              state = FAILED;
              failed_evt = 1;
            end
          end
          default: ;
        endcase
      end

      if (state != INIT && state != ACTIVE) owe = 0;

      // Retrain handshake
      if (prev == RETRAIN && state == RETRAIN) begin
        in_retrain++;
        if (!in.link_up) begin
          seen_down   = 1;
          link_stayed = 0;
        end
        if (in_retrain == 5 && link_stayed && !in.retrain_ack) req = 1;
      end
      if (prev_req && in.retrain_ack) req = 0;
    endfunction
  endclass

  lnk_model m = new("A");
  lnk_model peer = new("B");

  // Registers as specified
  bit [31:0] r_cnt[COUNTERS];
  bit [2:0] r_irq_status;
  bit [2:0] r_irq_enable;
  bit [7:0] r_window;
  bit [15:0] r_replay_timer;
  bit [15:0] r_nak_retry;
  bit [15:0] r_ack_bound;
  bit [15:0] r_refresh;
  bit [7:0] r_thresh;
  bit [7:0] r_limit;
  bit [19:0] r_timeout;
  bit r_pready;
  bit r_irq;

  function automatic void regs_reset();
    foreach (r_cnt[i]) r_cnt[i] = 0;
    r_irq_status = 0;
    r_irq_enable = 0;
    r_window = 128;
    r_replay_timer = 1024;
    r_nak_retry = 200;
    r_ack_bound = 32;
    r_refresh = 256;
    r_thresh = 8;
    r_limit = 4;
    r_timeout = 8192;
    r_pready = 0;
    r_irq = 0;
  endfunction

  function automatic bit addr_ok(logic [11:0] a);
    return a[1:0] == 0 && (a <= A_RX_SEQ || (a >= A_COUNTERS && a <= A_COUNTERS + 4 * (COUNTERS - 1)));
  endfunction

  function automatic logic [31:0] reg_value(logic [11:0] a);
    if (!addr_ok(a)) return 0;
    if (a >= A_COUNTERS) return r_cnt[(a-A_COUNTERS)/4];
    case (a)
      A_STATUS:
      return {8'd0, 8'(m.retrains), fr_rewinds, 2'd0, m.req, phy_link_up, 1'b0, 3'(m.state)};
      A_IRQ_STATUS: return {29'd0, r_irq_status};
      A_IRQ_ENABLE: return {29'd0, r_irq_enable};
      A_WINDOW: return {24'd0, r_window};
      A_REPLAY_TIMER: return {16'd0, r_replay_timer};
      A_NAK_RETRY: return {16'd0, r_nak_retry};
      A_ACK_BOUND: return {16'd0, r_ack_bound};
      A_REFRESH: return {16'd0, r_refresh};
      A_RETRAIN_THRESH: return {24'd0, r_thresh};
      A_RETRAIN_LIMIT: return {24'd0, r_limit};
      A_RETRAIN_TIMEOUT: return {12'd0, r_timeout};
      A_TAGS: return {m.peer_known, 5'd0, m.peer, 6'd0, m.own};
      A_TX_SEQ: return {6'd0, fr_next_tx, 6'd0, fr_oldest};
      A_RX_SEQ: return {6'd0, fq_deliver, 6'd0, fq_expected};
      default: return 0;
    endcase
  endfunction

  // Model step and comparison at every edge, from the pins alone
  bit model_on = 1'b0;
  logic [31:0] read_at_setup;
  bit err_at_setup;
  int reads_checked = 0;

  always @(posedge clk) begin
    lnk_in_t in;
    bit access;
    bit wr;
    bit [31:0] inc[COUNTERS];
    bit [2:0] irq_set;
    bit [2:0] irq_clear;
    if (!rst_n) begin
      m.reset();
      regs_reset();
    end else if (model_on) begin
      // Compare the cycle that this edge ends
      check(fk_state == 3'(m.state), $sformatf("state %0d, model %0d", fk_state, m.state));
      check(fk_active == (m.state == ACTIVE), "fk_active");
      check(fk_flush == m.flush, $sformatf("fk_flush %0b, model %0b", fk_flush, m.flush));
      check({fk_flush_rpl, fk_flush_enc, fk_flush_rx} == {3{m.flush}}, $sformatf(
            "flush copies %b, model %0b", {fk_flush_rpl, fk_flush_enc, fk_flush_rx}, m.flush));
      check(fk_linkup == m.linkup, $sformatf("fk_linkup %0b, model %0b", fk_linkup, m.linkup));
      check(fk_retrain_start == m.retrain_start, $sformatf(
            "fk_retrain_start %0b, model %0b", fk_retrain_start, m.retrain_start));
      check(phy_retrain_req == m.req, $sformatf(
            "phy_retrain_req %0b, model %0b", phy_retrain_req, m.req));
      check(fk_tag == m.own, $sformatf("fk_tag %0d, model %0d", fk_tag, m.own));
      if (m.peer_known)
        check(fk_echo == m.peer, $sformatf("fk_echo %0d, model %0d", fk_echo, m.peer));
      check(pready == r_pready, "pready");
      check(irq == r_irq, $sformatf("irq %0b, model %0b", irq, r_irq));
      check(
          fk_window == r_window && fk_replay_timer == r_replay_timer &&
            fk_nak_retry == r_nak_retry && fk_ack_bound == r_ack_bound &&
            fk_refresh == r_refresh && fk_retrain_thresh == r_thresh,
          "settings outputs");
      if (m.owe)
        check(m.now - m.owe_since <= OWE_WAIT, $sformatf(
              "%s owed for %0d cycles and not sent",
              m.owe_ack ? "INIT_ACK" : "INIT",
              m.now - m.owe_since
              ));

      // APB
      access = psel && penable && r_pready;
      wr = access && pwrite && addr_ok(paddr);
      if (psel && !penable) begin
        read_at_setup = reg_value(paddr);
        err_at_setup  = !addr_ok(paddr);
      end
      if (access) begin
        check(pslverr == err_at_setup, $sformatf("pslverr %0b at %03h", pslverr, paddr));
        if (!pwrite) begin
          check(prdata == read_at_setup || prdata == reg_value(paddr), $sformatf(
                "read %03h gave %08h, model %08h or %08h",
                paddr,
                prdata,
                read_at_setup,
                reg_value(
                    paddr
                )
                ));
          reads_checked++;
        end
      end

      // Counter increments of this cycle
      foreach (inc[i]) inc[i] = (EV_OF[i] >= 0) ? 32'(ev[EV_OF[i]]) : 0;
      inc[C_CORR_BYTES] = fd_ev_corr_bytes;
      inc[C_RETRAIN] = m.retrain_start;
      inc[C_TX_LOST] = m.flush ? fr_unacked + ft_buffered : 0;
      inc[C_RX_LOST] = m.flush ? fq_held : 0;
      foreach (r_cnt[i]) begin
        if (wr && paddr >= A_COUNTERS && (paddr - A_COUNTERS) / 4 == i) r_cnt[i] = inc[i];
        else r_cnt[i] += inc[i];
      end
      irq_set = {ev[12], inc[C_TX_LOST] != 0 || inc[C_RX_LOST] != 0, m.failed_evt};
      irq_clear = (wr && paddr == A_IRQ_STATUS) ? pwdata[2:0] : 3'd0;
      r_irq_status = (r_irq_status & ~irq_clear) | irq_set;

      // Link control
      in.link_up = phy_link_up;
      in.retrain_ack = phy_retrain_ack;
      in.rx_valid = fd_rx_valid;
      in.rx_type = fd_rx_type;
      in.rx_active = fd_rx_seq[0];
      in.rx_tag = fd_rx_tag;
      in.rx_echo = fd_rx_echo;
      in.retrain_req = fr_retrain_req;
      in.ack_progress = fr_ack_progress;
      in.rx_ack = fd_rx_ack;
      in.oldest = fr_oldest;
      in.next = fr_next_tx;
      in.unacked = fr_unacked;
      in.take = fe_new_take;
      in.sw_reinit = wr && paddr == A_CTRL && pwdata[0];
      in.sw_retrain = wr && paddr == A_CTRL && pwdata[1];
      in.limit = r_limit;
      in.timeout = r_timeout;
      m.step(in);

      // Settings written at this edge
      if (wr) begin
        case (paddr)
          A_IRQ_ENABLE: r_irq_enable = pwdata[2:0];
          A_WINDOW: r_window = pwdata == 0 ? 8'd1 : (pwdata > 128 ? 8'd128 : pwdata[7:0]);
          A_REPLAY_TIMER: r_replay_timer = pwdata[15:0];
          A_NAK_RETRY: r_nak_retry = pwdata[15:0];
          A_ACK_BOUND: r_ack_bound = pwdata[15:0];
          A_REFRESH: r_refresh = pwdata[15:0];
          A_RETRAIN_THRESH: r_thresh = pwdata[7:0];
          A_RETRAIN_LIMIT: r_limit = pwdata[7:0];
          A_RETRAIN_TIMEOUT: r_timeout = pwdata[19:0];
          default: ;
        endcase
      end
      r_irq = |(r_irq_status & r_irq_enable);
      r_pready = 1;
    end
  end

  // Encoder stand-in. It binds a requested INIT or INIT_ACK at a boundary at
  // least four cycles after the last one, sometimes late as if a flit were
  // in progress, and gives the sent pulse in the cycle after the bind as the
  // contract states, or in the bind cycle when enc_same_cycle is set.
  typedef struct {
    int       at;
    bit [2:0] kind;
    bit [9:0] tag;
    bit [9:0] echo;
    bit       active;
  } flit_t;

  flit_t to_peer[$];
  flit_t to_dut[$];
  int delay_to_peer = 20;
  int delay_to_dut = 20;
  bit enc_same_cycle = 1;
  bit no_busy = 0;
  bit dup_ok = 1;
  int last_bind = -100;
  int busy_until = 0;
  bit pulse_init_next = 0;
  bit pulse_ack_next = 0;
  bit [2:0] last_kind;
  bit [9:0] last_tag;
  bit [9:0] last_echo;
  bit last_active;
  int last_bind_at = -100;
  int bound_init = 0;
  int bound_ack = 0;
  flit_t bound[$];

  // Check one bound flit against the model state of its cycle
  function automatic void bound_flit(flit_t f);
    bit same_as_last = f.kind == last_kind && f.tag == last_tag && f.echo == last_echo &&
        f.active == last_active && cycle - last_bind_at <= 8;
    if (f.kind == T_INIT) begin
      bound_init++;
      check(m.state == INIT && !m.peer_known && f.tag == m.own, $sformatf(
            "INIT(%0d) bound in state %0d, peer known %0b, own tag %0d",
            f.tag,
            m.state,
            m.peer_known,
            m.own
            ));
    end else begin
      bound_ack++;
      check(
          (m.state == INIT || m.state == ACTIVE) && m.peer_known && f.tag == m.own &&
                f.echo == m.peer && f.active == (m.state == ACTIVE),
          $sformatf(
          "INIT_ACK(%0d, %0d, %0b) bound in state %0d, own %0d, peer %0d",
          f.tag,
          f.echo,
          f.active,
          m.state,
          m.own,
          m.peer
          ));
    end
    if (m.owe && (f.kind == T_INIT_ACK) == m.owe_ack && f.tag == m.owe_tag &&
        (f.kind == T_INIT || (f.echo == m.owe_echo && f.active == m.owe_active)))
      m.owe = 0;
    else
      check(dup_ok && same_as_last, $sformatf(
            "%s(%0d, %0d, %0b) bound with nothing owed",
            f.kind == T_INIT ? "INIT" : "INIT_ACK",
            f.tag,
            f.echo,
            f.active
            ));
    last_kind = f.kind;
    last_tag = f.tag;
    last_echo = f.echo;
    last_active = f.active;
    last_bind_at = cycle;
    bound.push_back(f);
  endfunction

  always @(posedge clk) begin
    #2;
    fe_init_sent = 0;
    fe_init_ack_sent = 0;
    if (pulse_init_next) fe_init_sent = 1;
    if (pulse_ack_next) fe_init_ack_sent = 1;
    pulse_init_next = 0;
    pulse_ack_next  = 0;
    if (rst_n && (fk_send_init || fk_send_init_ack) && !fk_flush && cycle - last_bind >= 4 &&
        (cycle >= busy_until || no_busy)) begin
      flit_t f;
      f.at = cycle + delay_to_peer;
      f.kind = fk_send_init_ack ? T_INIT_ACK : T_INIT;
      f.tag = fk_tag;
      f.echo = fk_send_init_ack ? fk_echo : 10'd0;
      f.active = fk_send_init_ack && fk_active;
      last_bind = cycle;
      if (model_on) bound_flit(f);
      if (phy_link_up) to_peer.push_back(f);
      if (enc_same_cycle) begin
        if (fk_send_init_ack) fe_init_ack_sent = 1;
        else fe_init_sent = 1;
      end else begin
        if (fk_send_init_ack) pulse_ack_next = 1;
        else pulse_init_next = 1;
      end
      if ($urandom_range(0, 3) == 0) busy_until = cycle + 4 + $urandom_range(0, 4);
    end
    if (!rst_n) begin
      pulse_init_next = 0;
      pulse_ack_next  = 0;
    end
  end

  // Channel into the DUT's decoder outputs, one flit per four cycles at most
  int last_rx = -100;
  bit peer_on = 0;
  bit direct_rx = 0;

  always @(posedge clk) begin
    #1;
    if (!direct_rx) fd_rx_valid = 0;
    if (!phy_link_up) to_dut.delete();
    else
    if (direct_rx);
    else if (to_dut.size() != 0 && to_dut[0].at <= cycle && cycle - last_rx >= 4) begin
      flit_t f;
      f = to_dut.pop_front();
      fd_rx_valid = 1;
      fd_rx_type = f.kind;
      fd_rx_tag = f.tag;
      fd_rx_echo = f.echo;
      fd_rx_seq = {9'd0, f.active};
      last_rx = cycle;
    end
  end

  // Peer model: takes the DUT's flits after the channel delay and sends
  // the flits it owes through its own encoder stand-in
  int peer_last_bind = -100;

  always @(posedge clk) begin
    lnk_in_t in;
    if (peer_on) begin
      in = '{default: 0};
      in.link_up = phy_link_up;
      in.limit = 255;
      in.timeout = 1 << 20;
      if (!phy_link_up) to_peer.delete();
      else if (to_peer.size() != 0 && to_peer[0].at <= cycle) begin
        flit_t f;
        f = to_peer.pop_front();
        in.rx_valid = 1;
        in.rx_type = f.kind;
        in.rx_tag = f.tag;
        in.rx_echo = f.echo;
        in.rx_active = f.active;
      end
      if (peer.owe && cycle - peer_last_bind >= 4 && phy_link_up) begin
        flit_t f;
        f.at = cycle + delay_to_dut;
        f.kind = peer.owe_ack ? T_INIT_ACK : T_INIT;
        f.tag = peer.own;
        f.echo = peer.owe_ack ? peer.peer : 10'd0;
        f.active = peer.owe_ack && peer.state == ACTIVE;
        to_dut.push_back(f);
        peer.owe = 0;
        peer_last_bind = cycle;
      end
      peer.step(in);
    end
  end

  // Drive helpers, all at one time unit after the edge
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(posedge clk);
    #1;
    penable = 1;
    @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    #1;
    psel = 0;
    penable = 0;
    pwrite = 0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit want_err = 0);
    logic [31:0] rdata;
    bit err;
    apb(1, addr, data, rdata, err);
    check(err == want_err, $sformatf("write %03h: pslverr %0b, expected %0b", addr, err, want_err));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] value);
    bit err;
    apb(0, addr, 0, value, err);
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] value;
    rd(addr, value);
    check(value === want, $sformatf("%s (%03h): read %08h, expected %08h", what, addr, value, want
          ));
  endtask

  task automatic wait_state(input int want, input int limit, input string what);
    int n = 0;
    while (fk_state !== 3'(want) && n < limit) begin
      wait_cycles(1);
      n++;
    end
    check(fk_state === 3'(want), $sformatf(
          "%s: state %0d after %0d cycles, expected %0d", what, fk_state, n, want));
  endtask

  // Send a flit to the DUT now, behind any already queued
  task automatic inject(input bit [2:0] kind, input bit [9:0] tag, input bit [9:0] echo,
                        input bit active);
    flit_t f;
    f.at = cycle;
    f.kind = kind;
    f.tag = tag;
    f.echo = echo;
    f.active = active;
    to_dut.push_back(f);
  endtask

  task automatic pulse_ev(input int index);
    ev[index] = 1;
    wait_cycles(1);
    ev[index] = 0;
  endtask

  // Count flushes and bound INIT_ACKs over a stretch
  int flush_count = 0;
  always @(posedge clk) if (rst_n && fk_flush) flush_count++;

  // Bring the DUT and the peer model to ACTIVE
  // Drive a peer INIT or INIT_ACK in the access cycle of a CTRL.REINIT
  // write, and check for one flush into INIT with the peer tag kept
  task automatic reinit_with_flit(input bit [2:0] kind, input bit [9:0] echo, input string what);
    int flushes0 = flush_count;
    direct_rx = 1;
    psel = 1;
    pwrite = 1;
    paddr = A_CTRL;
    pwdata = 1;
    wait_cycles(1);
    penable = 1;
    fd_rx_valid = 1;
    fd_rx_type = kind;
    fd_rx_tag = peer.own + 10'd1;
    fd_rx_echo = echo;
    fd_rx_seq = 0;
    wait_cycles(1);
    psel = 0;
    penable = 0;
    pwrite = 0;
    fd_rx_valid = 0;
    direct_rx = 0;
    wait_cycles(1);
    check(flush_count == flushes0 + 1 && fk_state == 3'(INIT) && m.peer_known, what);
  endtask

  task automatic bring_up(input string what);
    phy_link_up = 1;
    wait_state(ACTIVE, 2000, what);
    wait_cycles(2 * delay_to_dut + 2 * delay_to_peer + 40);
    check(peer.state == ACTIVE && peer.peer == m.own && m.peer == peer.own, $sformatf(
          "%s: peer state %0d, tags DUT %0d/%0d, peer %0d/%0d",
          what,
          peer.state,
          m.own,
          m.peer,
          peer.own,
          peer.peer
          ));
  endtask

  // A control flit whose ack releases some of six unacked flits passes in
  // cycle V, and phy_link_up is first sampled low at V + fall. The replay
  // controller reports the ack two cycles after the flit, as it does in
  // the block. The ack clears RETRAINS first and the retrain counts one.
  task automatic ack_at_fall(input int fall, input int released, input int want, input string what);
    fr_oldest  = 10'd100;
    fr_next_tx = 10'd106;
    fr_unacked = 6;
    wait_cycles(2);
    direct_rx   = 1;
    fd_rx_valid = 1;
    fd_rx_type  = T_CTRL;
    fd_rx_seq   = 0;
    fd_rx_ack   = 10'd99 + 10'(released);
    if (fall == 0) phy_link_up = 0;
    wait_cycles(1);
    fd_rx_valid = 0;
    fd_rx_ack   = 10'h3ff;
    direct_rx   = 0;
    if (fall == 1) phy_link_up = 0;
    wait_cycles(1);
    fr_ack_progress = 1;
    fr_oldest = 10'd100 + 10'(released);
    fr_unacked = 6 - released;
    if (fall == 2) phy_link_up = 0;
    wait_cycles(1);
    fr_ack_progress = 0;
    if (fall >= 3) phy_link_up = 0;
    wait_cycles(2);
    check(fk_state == 3'(RETRAIN), $sformatf("%s: state %0d, expected RETRAIN", what, fk_state));
    wait_cycles(20);
    phy_link_up = 1;
    wait_state(ACTIVE, 5, what);
    expect_reg(A_STATUS, {8'd0, 8'(want), 8'd0, 8'h12}, what);
    fr_unacked = 0;
    fr_oldest  = 0;
    fr_next_tx = 0;
    wait_cycles(2);
  endtask

  // Sources of a retrain start
  localparam int BY_FALL = 0;
  localparam int BY_SOFTWARE = 1;
  localparam int BY_REQUEST = 2;

  // Re-init a block in FAILED and answer its INIT as a peer with tag
  task automatic leave_failed(input bit [9:0] tag, input string what);
    wr(A_CTRL, 1);
    inject(T_INIT_ACK, tag, fk_tag, 0);
    wait_state(ACTIVE, 40, $sformatf("%s: re-init after FAILED", what));
  endtask

  // As ack_at_fall, with the training given cycle by cycle. Cycle 0 is V.
  // For a fall, phy_link_up is low in each cycle whose bit is set in down.
  // A CTRL.RETRAIN write or a request of the replay controller instead
  // takes effect at the edge that ends cycle at, and the PHY then trains for
  // five cycles. STATUS is read once the block is back in ACTIVE, or a want
  // of -1 expects FAILED. A block in FAILED is brought back to ACTIVE by a
  // re-init, so the next case starts clean. With kind T_INIT the flit at V
  // is instead an INIT of a new peer session, and the replay controller's
  // numbers fall to zero at the edge that ends the flush cycle V + 1.
  task automatic ack_at_retrain(input int cause, input int at, input logic [31:0] down,
                                input int released, input int want, input string what,
                                input bit [2:0] kind = T_CTRL);
    int flushes0 = flush_count;
    fr_oldest  = 10'd100;
    fr_next_tx = 10'd106;
    fr_unacked = 6;
    wait_cycles(2);
    direct_rx = 1;
    fd_rx_type = kind;
    fd_rx_tag = fk_echo + 10'd1;
    fd_rx_echo = 0;
    fd_rx_seq = 0;
    for (int k = -1; k < $bits(down); k++) begin
      fd_rx_valid = k == 0;
      fd_rx_ack = (k == 0) ? 10'd99 + 10'(released) : 10'h3ff;
      fr_ack_progress = k == 2 && kind != T_INIT;
      if (k == 2 && kind == T_INIT) begin
        fr_oldest  = 0;
        fr_next_tx = 0;
        fr_unacked = 0;
      end else if (k == 2) begin
        fr_oldest  = 10'd100 + 10'(released);
        fr_unacked = 6 - released;
      end
      phy_link_up = (cause != BY_FALL) || k < 0 || !down[k];
      fr_retrain_req = (cause == BY_REQUEST) && k == at;
      psel = (cause == BY_SOFTWARE) && (k == at - 1 || k == at);
      penable = (cause == BY_SOFTWARE) && k == at;
      pwrite = psel;
      paddr = A_CTRL;
      pwdata = 2;
      wait_cycles(1);
    end
    direct_rx = 0;
    phy_link_up = 1;
    if (kind == T_INIT)
      check(flush_count == flushes0 + 1, $sformatf("%s: %0d flushes", what, flush_count - flushes0));
    if (want < 0) begin
      check(fk_state == 3'(FAILED), $sformatf("%s: state %0d, expected FAILED", what, fk_state));
    end else begin
      check(fk_state != 3'(FAILED), $sformatf("%s: FAILED", what));
      if (fk_state != 3'(FAILED)) begin
        if (cause != BY_FALL) phy_retrain(5);
        wait_state(ACTIVE, 5, what);
        expect_reg(A_STATUS, {8'd0, 8'(want), 8'd0, 8'h12}, what);
      end
    end
    fr_unacked = 0;
    fr_oldest  = 0;
    fr_next_tx = 0;
    wait_cycles(2);

    // Leave FAILED through a re-init
    if (fk_state == 3'(FAILED)) begin
      leave_failed(10'd301, what);
      wr(A_IRQ_STATUS, 3'b111);
    end
  endtask

  // Drive the PHY side of a retrain the DUT asked for
  task automatic phy_retrain(input int train_cycles);
    int n = 0;
    while (!phy_retrain_req && n < 100) begin
      wait_cycles(1);
      n++;
    end
    check(phy_retrain_req, "no phy_retrain_req");
    wait_cycles(2);
    phy_link_up = 0;
    phy_retrain_ack = 1;
    wait_cycles(2);
    check(!phy_retrain_req, "phy_retrain_req did not fall after its ack");
    wait_cycles(train_cycles);
    phy_retrain_ack = 0;
    wait_cycles(2);
    phy_link_up = 1;
  endtask

  // A replay timer expiry in cycle V that takes REWINDS above
  // RETRAIN_THRESH reaches link control as fr_retrain_req in cycle V + 1, so
  // it meets a new peer INIT that passes in V in the flush cycle. The flush
  // wins and the request is dropped: the block stays ACTIVE, answers the
  // INIT and counts no retrain. A block left in RETRAIN or FAILED is brought
  // back to ACTIVE for the next case.
  task automatic request_in_flush(input int limit, input bit [9:0] tag, input string what);
    logic [31:0] retrains0;
    logic [31:0] lost0;
    logic [31:0] value;
    int bind0;
    wr(A_RETRAIN_LIMIT, limit);
    rd(A_COUNTERS + 4 * C_RETRAIN, retrains0);
    rd(A_COUNTERS + 4 * C_TX_LOST, lost0);
    check(fk_state == 3'(ACTIVE), $sformatf("%s: state %0d before the INIT", what, fk_state));

    // Show six flits unacked and one failed replay, as the replay
    // controller does up to the flush cycle
    fr_oldest  = 10'd100;
    fr_next_tx = 10'd106;
    fr_unacked = 6;
    fr_rewinds = 1;
    wait_cycles(2);
    bind0 = last_bind;

    // Pass the INIT in cycle V
    direct_rx   = 1;
    fd_rx_valid = 1;
    fd_rx_type  = T_INIT;
    fd_rx_tag   = tag;
    fd_rx_echo  = 0;
    fd_rx_seq   = 0;
    wait_cycles(1);

    // Raise the request of the expiry in V in the flush cycle, V + 1
    fd_rx_valid = 0;
    direct_rx = 0;
    fr_retrain_req = 1;
    check(fk_flush, $sformatf("%s: no flush after the INIT", what));
    wait_cycles(1);

    // Restart the replay controller's numbers from V + 2, as the flush does
    fr_retrain_req = 0;
    fr_oldest = 0;
    fr_next_tx = 0;
    fr_unacked = 0;
    fr_rewinds = 0;
    check(fk_state == 3'(ACTIVE) && !fk_retrain_start, $sformatf(
          "%s: state %0d, retrain start %0b after the flush", what, fk_state, fk_retrain_start));
    wait_cycles(20);
    check(fk_state == 3'(ACTIVE) && !phy_retrain_req, $sformatf(
          "%s: state %0d, phy_retrain_req %0b 20 cycles after the flush", what, fk_state,
          phy_retrain_req));
    check(last_bind > bind0, $sformatf("%s: INIT not answered", what));
    rd(A_STATUS, value);
    check(value == 32'h0000_0012, $sformatf("%s: STATUS %08h, expected 00000012", what, value));
    rd(A_COUNTERS + 4 * C_RETRAIN, value);
    check(value == retrains0, $sformatf(
          "%s: RETRAIN counter %0d, expected %0d", what, value, retrains0));
    rd(A_COUNTERS + 4 * C_TX_LOST, value);
    check(value == lost0 + 6, $sformatf("%s: TX_LOST %0d, expected %0d", what, value, lost0 + 6));

    // Bring the block back to ACTIVE
    if (fk_state == 3'(RETRAIN)) begin
      phy_retrain(5);
      wait_state(ACTIVE, 5, $sformatf("%s: relink", what));
    end else if (fk_state == 3'(FAILED)) leave_failed(tag, what);
    wr(A_IRQ_STATUS, 3'b111);
    wr(A_RETRAIN_LIMIT, 4);
  endtask

  // A new flit is taken in cycle V, whose closing edge starts a retrain.
  // Every earlier flit is acked, or with_ack passes a control flit in V
  // whose ack releases the six earlier ones. The replay controller counts
  // the new flit from V + 1 and reports the ack at V + 2, as it does in the
  // block. The new flit is unacked at the entry, so the retrain counts one,
  // and at RETRAIN_LIMIT 0 the block enters FAILED instead, asks the PHY
  // for nothing and counts no RETRAIN. A fall keeps the link down for 40
  // cycles. The block is brought back to ACTIVE for the next case.
  localparam int TAKE_FALL = 40;
  localparam string CAUSE_NAME[3] = '{"link fall", "CTRL.RETRAIN", "replay request"};

  task automatic take_at_retrain(input int cause, input bit with_ack, input int limit,
                                 input string what);
    logic [31:0] count0;
    bit want_failed = limit == 0;
    bit req_seen = 0;
    int last = (cause == BY_FALL) ? TAKE_FALL : 2;

    // Start in ACTIVE with RETRAINS and IRQ_STATUS clear
    wr(A_RETRAIN_LIMIT, limit);
    wr(A_IRQ_STATUS, 3'b111);
    rd(A_COUNTERS + 4 * C_RETRAIN, count0);
    expect_reg(A_STATUS, 32'h0000_0012, $sformatf("%s: STATUS before the take", what));

    // Show every flit acked, or six unacked for the ack to release
    fr_oldest  = 10'd100;
    fr_next_tx = with_ack ? 10'd106 : 10'd100;
    fr_unacked = with_ack ? 6 : 0;
    wait_cycles(2);

    // Take the flit and start the retrain in V, cycle 0
    direct_rx  = 1;
    fd_rx_type = T_CTRL;
    fd_rx_seq  = 0;
    for (int k = -1; k <= last; k++) begin
      if (k == 0) begin
        check(fk_active && !fk_flush && !fk_send_init && !fk_send_init_ack, $sformatf(
              "%s: the encoder could take no new flit at V", what));
        last_bind = cycle;
      end
      fe_new_take = k == 0;
      fd_rx_valid = with_ack && k == 0;
      fd_rx_ack = (k == 0) ? 10'd105 : 10'h3ff;
      fr_ack_progress = with_ack && k == 2;
      if (k == 1) begin
        fr_next_tx = fr_next_tx + 10'd1;
        fr_unacked = fr_unacked + 8'd1;
      end else if (k == 2 && with_ack) begin
        fr_oldest  = 10'd106;
        fr_unacked = 1;
      end
      phy_link_up = (cause != BY_FALL) || k < 0 || k >= TAKE_FALL;
      fr_retrain_req = (cause == BY_REQUEST) && k == 0;
      psel = (cause == BY_SOFTWARE) && (k == -1 || k == 0);
      penable = (cause == BY_SOFTWARE) && k == 0;
      pwrite = psel;
      paddr = A_CTRL;
      pwdata = 2;
      wait_cycles(1);
      req_seen |= phy_retrain_req;
      if (k == 0)
        check(fk_state == 3'(want_failed ? FAILED : RETRAIN), $sformatf(
              "%s: state %0d after the edge of the take, expected %0d", what, fk_state,
              want_failed ? FAILED : RETRAIN));
    end
    direct_rx = 0;
    fr_ack_progress = 0;
    phy_link_up = 1;

    // Check the entry and the training, or FAILED held for ten cycles
    if (want_failed) begin
      repeat (10) begin
        wait_cycles(1);
        req_seen |= phy_retrain_req;
      end
      check(!req_seen, $sformatf("%s: phy_retrain_req raised on the way to FAILED", what));
      expect_reg(A_STATUS, 32'h0000_0014, $sformatf("%s: STATUS in FAILED", what));
      expect_reg(A_IRQ_STATUS, 3'b001, $sformatf("%s: IRQ_STATUS in FAILED", what));
      expect_reg(A_COUNTERS + 4 * C_RETRAIN, count0, $sformatf("%s: RETRAIN counter", what));
    end else begin
      if (cause == BY_FALL) begin
        wait_state(ACTIVE, 5, what);
        check(!req_seen, $sformatf("%s: phy_retrain_req raised after a fall", what));
      end else begin
        phy_retrain(5);
        wait_state(ACTIVE, 5, what);
      end
      expect_reg(A_STATUS, {8'd0, 8'd1, 8'd0, 8'h12}, $sformatf("%s: STATUS after link-up", what));
      expect_reg(A_IRQ_STATUS, 0, $sformatf("%s: IRQ_STATUS after link-up", what));
      expect_reg(A_COUNTERS + 4 * C_RETRAIN, count0 + 1, $sformatf("%s: RETRAIN counter", what));
    end

    // Bring the block back to ACTIVE and clear RETRAINS with ack progress
    fr_unacked = 0;
    fr_oldest  = 0;
    fr_next_tx = 0;
    wait_cycles(2);
    if (fk_state == 3'(RETRAIN)) begin
      if (cause != BY_FALL) phy_retrain(5);
      wait_state(ACTIVE, 5, $sformatf("%s: relink", what));
    end else if (fk_state == 3'(FAILED)) leave_failed(10'd302, what);
    fr_ack_progress = 1;
    wait_cycles(1);
    fr_ack_progress = 0;
    wr(A_IRQ_STATUS, 3'b111);
  endtask

  task automatic do_reset(input int cycles_low);
    @(posedge clk);
    #3;
    rst_n = 0;
    to_dut.delete();
    to_peer.delete();
    wait_cycles(cycles_low);
    check(
        !pready && !irq && !phy_retrain_req && !fk_send_init && !fk_send_init_ack &&
              fk_state == 3'(DOWN) && !fk_active && !fk_flush,
        "outputs in reset");
    #3;
    rst_n = 1;
  endtask

  // Values written to each setting, with the value each must leave
  typedef struct {
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] want;
  } clamp_t;

  clamp_t clamps[$] = '{
      '{A_WINDOW, 0, 1},
      '{A_WINDOW, 1, 1},
      '{A_WINDOW, 77, 77},
      '{A_WINDOW, 128, 128},
      '{A_WINDOW, 129, 128},
      '{A_WINDOW, 32'h100, 128},
      '{A_WINDOW, 32'h8000_0005, 128},
      '{A_REPLAY_TIMER, 32'h1_2345, 16'h2345},
      '{A_NAK_RETRY, 32'hFFFF_0040, 16'h0040},
      '{A_ACK_BOUND, 32'h0001_0000, 0},
      '{A_REFRESH, 32'h7777_ABCD, 16'hABCD},
      '{A_RETRAIN_THRESH, 32'h1FF, 8'hFF},
      '{A_RETRAIN_LIMIT, 32'h305, 5},
      '{A_RETRAIN_TIMEOUT, 32'h12_3456, 20'h2_3456},
      '{A_IRQ_ENABLE, 32'hFF, 3'h7},
      '{A_IRQ_ENABLE, 0, 0}
  };

  logic [11:0] unmapped[$] = '{
      12'h03C,
      12'h040,
      12'h0FC,
      12'h144,
      12'h148,
      12'h1FC,
      12'h200,
      12'h800,
      12'hFFC,
      12'h001,
      12'h102,
      12'h143
  };

  // Reset values from the register tables
  logic [11:0] reset_addr[15] = '{
      A_CTRL,
      A_STATUS,
      A_IRQ_STATUS,
      A_IRQ_ENABLE,
      A_WINDOW,
      A_REPLAY_TIMER,
      A_NAK_RETRY,
      A_ACK_BOUND,
      A_REFRESH,
      A_RETRAIN_THRESH,
      A_RETRAIN_LIMIT,
      A_RETRAIN_TIMEOUT,
      A_TAGS,
      A_TX_SEQ,
      A_RX_SEQ
  };
  logic [31:0] reset_value[15] = '{0, 0, 0, 0, 128, 1024, 200, 32, 256, 8, 4, 8192, 0, 0, 0};

  initial begin
    logic [31:0] value;
    bit err;
    int n;
    int t0;
    int flushes0;
    int acks0;
    int seed;

    if (!$value$plusargs("ntb_random_seed=%d", seed)) seed = 1;
    $display("lnk: start");
    #1;
    rst_n = 0;
    wait_cycles(3);
    check(!pready && !irq && !phy_retrain_req && fk_state == 3'(DOWN), "outputs in reset");
    model_on = 1;

    // An access whose setup cycle ends at the first edge out of reset
    $display("lnk: access in the first cycle after reset");
    #3;
    rst_n = 1;
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = A_WINDOW;
    pwdata = 5;
    @(posedge clk);
    check(!pready, "pready high at the first edge after reset");
    #1;
    penable = 1;
    @(posedge clk);
    check(pready && !pslverr, "first access not completed at the second edge");
    #1;
    psel = 0;
    penable = 0;
    pwrite = 0;
    expect_reg(A_WINDOW, 5, "WINDOW written in the first access");
    wr(A_WINDOW, 128);

    $display("lnk: reset values");
    foreach (reset_addr[i]) expect_reg(reset_addr[i], reset_value[i], "reset value");
    for (int i = 0; i < COUNTERS; i++) expect_reg(A_COUNTERS + 4 * i, 0, "counter reset value");

    $display("lnk: writes, read-back and clamps");
    foreach (clamps[i]) begin
      wr(clamps[i].addr, clamps[i].data);
      expect_reg(clamps[i].addr, clamps[i].want, $sformatf("after writing %08h", clamps[i].data));
    end
    foreach (reset_addr[i]) if (i >= 4 && i <= 11) wr(reset_addr[i], reset_value[i]);

    $display("lnk: unmapped addresses and read-only registers");
    foreach (unmapped[i]) begin
      apb(0, unmapped[i], 0, value, err);
      check(err && value == 0, $sformatf(
            "read of unmapped %03h: pslverr %0b, data %08h", unmapped[i], err, value));
      apb(1, unmapped[i], 32'hFFFF_FFFF, value, err);
      check(err, $sformatf("write of unmapped %03h gave no pslverr", unmapped[i]));
    end
    for (int i = 1; i < 15; i++) if (i == 1 || i >= 12) wr(reset_addr[i], 32'hFFFF_FFFF);
    expect_reg(A_STATUS, 0, "STATUS after a write");
    expect_reg(A_TAGS, 0, "TAGS after a write");
    expect_reg(A_CTRL, 0, "CTRL reads zero");
    check(fk_state == 3'(DOWN), "write of ones to read-only registers moved the link");

    $display("lnk: read-only state follows the units");
    fr_oldest   = 10'h155;
    fr_next_tx  = 10'h2AA;
    fq_expected = 10'h3C3;
    fq_deliver  = 10'h03C;
    fr_rewinds  = 8'hA5;
    wait_cycles(1);
    expect_reg(A_TX_SEQ, {6'd0, 10'h2AA, 6'd0, 10'h155}, "TX_SEQ");
    expect_reg(A_RX_SEQ, {6'd0, 10'h03C, 6'd0, 10'h3C3}, "RX_SEQ");
    expect_reg(A_STATUS, 32'h0000_A500, "STATUS.REWINDS");
    fr_oldest   = 0;
    fr_next_tx  = 0;
    fq_expected = 0;
    fq_deliver  = 0;
    fr_rewinds  = 0;

    $display("lnk: counters");
    for (int i = 0; i < COUNTERS; i++) begin
      if (EV_OF[i] < 0) continue;
      repeat (i + 1) pulse_ev(EV_OF[i]);
      expect_reg(A_COUNTERS + 4 * i, i + 1, $sformatf("counter %0d", i));
    end
    fd_ev_corr_bytes = 4;
    wait_cycles(1);
    fd_ev_corr_bytes = 3;
    wait_cycles(1);
    fd_ev_corr_bytes = 0;
    expect_reg(A_COUNTERS, 7, "CORR_BYTES after 4 and 3 in two cycles");
    // Every one-bit event in one cycle, and CORR_BYTES with them
    ev = '1;
    fd_ev_corr_bytes = 2;
    wait_cycles(1);
    ev = '0;
    fd_ev_corr_bytes = 0;
    for (int i = 0; i < COUNTERS; i++)
    if (EV_OF[i] >= 0) expect_reg(A_COUNTERS + 4 * i, i + 2, $sformatf("counter %0d after all", i));
    expect_reg(A_COUNTERS, 9, "CORR_BYTES after all");
    // Clear, then a clear in the cycle of an increment
    for (int i = 0; i < COUNTERS; i++) begin
      wr(A_COUNTERS + 4 * i, 32'hDEAD_BEEF);
      expect_reg(A_COUNTERS + 4 * i, 0, $sformatf("counter %0d after a write", i));
    end
    for (int i = 0; i < COUNTERS; i++) begin
      if (EV_OF[i] < 0 && i != C_CORR_BYTES) continue;
      pulse_ev(EV_OF[i] < 0 ? 0 : EV_OF[i]);
      psel   = 1;
      pwrite = 1;
      paddr  = A_COUNTERS + 4 * i;
      pwdata = 0;
      wait_cycles(1);
      penable = 1;
      if (i == C_CORR_BYTES) fd_ev_corr_bytes = 3;
      else ev[EV_OF[i]] = 1;
      wait_cycles(1);
      psel = 0;
      penable = 0;
      pwrite = 0;
      fd_ev_corr_bytes = 0;
      ev = '0;
      expect_reg(A_COUNTERS + 4 * i, i == C_CORR_BYTES ? 3 : 1, $sformatf(
                 "counter %0d cleared in the cycle of an increment", i));
    end
    // Wrap modulo 2^32, preloaded through the hierarchy because 2^32 events
    // take too long
    u_dut.u_regs.counter[C_FRAMING] = 32'hFFFF_FFFE;
    r_cnt[C_FRAMING] = 32'hFFFF_FFFE;
    ev[12] = 1;
    wait_cycles(3);
    ev[12] = 0;
    expect_reg(A_COUNTERS + 4 * C_FRAMING, 1, "FRAMING after wrapping");

    $display("lnk: interrupt");
    expect_reg(A_IRQ_STATUS, 3'b100, "IRQ_STATUS after framing events");
    check(!irq, "irq with every cause disabled");
    wr(A_IRQ_ENABLE, 3'b100);
    check(irq, "irq not raised in the cycle after the enable");
    wr(A_IRQ_STATUS, 3'b100);
    check(!irq, "irq still high after write-one-to-clear");
    expect_reg(A_IRQ_STATUS, 0, "IRQ_STATUS after write-one-to-clear");
    // A hardware set wins over a clear in the same cycle
    wr(A_IRQ_STATUS, 3'b100);
    psel   = 1;
    pwrite = 1;
    paddr  = A_IRQ_STATUS;
    pwdata = 3'b111;
    wait_cycles(1);
    penable = 1;
    ev[12]  = 1;
    wait_cycles(1);
    psel = 0;
    penable = 0;
    pwrite = 0;
    ev[12] = 0;
    check(irq, "set and clear in one cycle left irq low");
    expect_reg(A_IRQ_STATUS, 3'b100, "IRQ_STATUS after set and clear in one cycle");
    wr(A_IRQ_STATUS, 3'b111);
    wr(A_IRQ_ENABLE, 3'b111);
    for (int i = 0; i < COUNTERS; i++) wr(A_COUNTERS + 4 * i, 0);

    $display("lnk: reset hold and INIT every 32 cycles with a silent peer");
    do_reset(2);
    t0 = cycle;
    phy_link_up = 1;
    wait_state(INIT, 300, "hold end");
    check(cycle - t0 == HOLD + 1, $sformatf(
          "INIT entered %0d edges after reset, expected %0d", cycle - t0 - 1, HOLD));
    bound.delete();
    wait_cycles(5 * PERIOD);
    check(bound.size() == 5, $sformatf("%0d INITs in five periods", bound.size()));
    foreach (bound[i]) check(bound[i].kind == T_INIT && bound[i].tag == 1, "INIT with tag 1");
    expect_reg(A_TAGS, 32'h0000_0001, "TAGS in INIT with no peer");

    $display("lnk: INIT_ACK with a stale echo, then the current one");
    wr(A_IRQ_ENABLE, 3'b111);
    inject(T_INIT_ACK, 10'd77, 10'd0, 0);
    wait_cycles(30);
    check(fk_state == 3'(INIT), "stale echo entered ACTIVE");
    expect_reg(A_TAGS, {1'b1, 5'd0, 10'd77, 16'd1}, "TAGS after a stale echo");
    acks0 = bound_ack;
    inject(T_INIT_ACK, 10'd78, 10'd1, 0);
    wait_state(ACTIVE, 10, "current echo");
    wait_cycles(20);
    check(bound_ack > acks0 && bound[$].active && bound[$].echo == 78, "no active answer on entry");
    expect_reg(A_TAGS, {1'b1, 5'd0, 10'd78, 16'd1}, "TAGS in ACTIVE");

    $display("lnk: INIT_ACK flits seen in ACTIVE");
    acks0 = bound_ack;
    inject(T_INIT_ACK, 10'd78, 10'd5, 0);
    inject(T_INIT_ACK, 10'd78, 10'd1, 1);
    wait_cycles(30);
    check(bound_ack == acks0 && fk_state == 3'(ACTIVE),
          "a foreign echo or an active INIT_ACK answered");
    inject(T_INIT_ACK, 10'd78, 10'd1, 0);
    wait_cycles(30);
    check(bound_ack == acks0 + 1 && flush_count == 0,
          "INIT_ACK without the active bit not answered once");

    // Finding 2: a peer reset sends INIT four times before the answer can
    // reach it. One flush, four answers, exact lost counts.
    $display("lnk: four INITs of one peer reset");
    fr_unacked = 37;
    ft_buffered = 2;
    fq_held = 50;
    flushes0 = flush_count;
    acks0 = bound_ack;
    for (int k = 0; k < 4; k++) begin
      inject(T_INIT, 10'd200, 10'd0, 0);
      if (k == 0) begin
        wait_cycles(4);
        fr_unacked = 0;
        ft_buffered = 0;
        fq_held = 0;
        wait_cycles(PERIOD - 4);
      end else wait_cycles(PERIOD);
    end
    wait_cycles(20);
    check(flush_count == flushes0 + 1, $sformatf(
          "four INITs gave %0d flushes", flush_count - flushes0));
    check(bound_ack >= acks0 + 4 && bound_ack <= acks0 + 8, $sformatf(
          "four INITs gave %0d answers", bound_ack - acks0));
    check(fk_state == 3'(ACTIVE) && fk_tag == 2, "not ACTIVE with a renewed tag");
    expect_reg(A_COUNTERS + 4 * C_TX_LOST, 39, "TX_LOST after the flush");
    expect_reg(A_COUNTERS + 4 * C_RX_LOST, 50, "RX_LOST after the flush");
    expect_reg(A_IRQ_STATUS, 3'b010, "IRQ_STATUS.LOST after the flush");
    expect_reg(A_TAGS, {1'b1, 5'd0, 10'd200, 16'd2}, "TAGS after the peer INIT");
    wr(A_IRQ_STATUS, 3'b111);

    $display("lnk: a peer reset that reuses its tag after the repeat window");
    wait_cycles(HOLD);
    flushes0   = flush_count;
    fr_unacked = 3;
    inject(T_INIT, 10'd200, 10'd0, 0);
    wait_cycles(3);
    fr_unacked = 0;
    wait_cycles(20);
    check(flush_count == flushes0 + 1, "an INIT with the old tag after the window did not flush");
    expect_reg(A_COUNTERS + 4 * C_TX_LOST, 42, "TX_LOST after the second flush");

    $display("lnk: INIT_ACK with a new peer tag in ACTIVE");
    wr(A_IRQ_STATUS, 3'b111);
    flushes0 = flush_count;
    inject(T_INIT_ACK, 10'd300, 10'd999, 0);
    wait_cycles(20);
    check(flush_count == flushes0 + 1 && fk_state == 3'(ACTIVE),
          "INIT_ACK with a new tag did not flush");
    check(!irq, "LOST raised by a flush that counted nothing");
    inject(T_INIT_ACK, 10'd300, 10'd999, 0);
    wait_cycles(20);
    check(flush_count == flushes0 + 1, "repeated INIT_ACK flushed again");

    $display("lnk: retrain by count with the PHY handshake");
    wr(A_IRQ_STATUS, 3'b111);
    fr_unacked = 10;
    @(posedge clk);
    #1;
    fr_retrain_req = 1;
    wait_cycles(1);
    fr_retrain_req = 0;
    check(fk_state == 3'(RETRAIN) && fk_retrain_start, "no RETRAIN on fr_retrain_req");
    phy_retrain(100);
    wait_state(ACTIVE, 5, "relink after a retrain by count");
    expect_reg(A_STATUS, {8'd0, 8'd1, 8'd0, 8'h12}, "STATUS after one retrain");
    expect_reg(A_COUNTERS + 4 * C_RETRAIN, 1, "RETRAIN counter");
    fr_ack_progress = 1;
    wait_cycles(1);
    fr_ack_progress = 0;
    expect_reg(A_STATUS, {8'd0, 8'd0, 8'd0, 8'h12}, "RETRAINS after ack progress");

    $display("lnk: retrain by software");
    wr(A_CTRL, 2);
    check(fk_state == 3'(RETRAIN), "CTRL.RETRAIN did not start a retrain");
    phy_retrain(30);
    wait_state(ACTIVE, 5, "relink after a software retrain");

    $display("lnk: link loss without a request");
    phy_link_up = 0;
    wait_cycles(2);
    check(fk_state == 3'(RETRAIN) && !phy_retrain_req, "link loss did not enter RETRAIN quietly");
    wait_cycles(40);
    check(!phy_retrain_req, "retrain asked for after a link loss");
    phy_link_up = 1;
    wait_state(ACTIVE, 3, "relink after link loss");
    expect_reg(A_COUNTERS + 4 * C_RETRAIN, 3, "RETRAIN counter after three");

    $display("lnk: retrain count held at zero with nothing unacked");
    fr_unacked = 0;
    for (int i = 0; i < 6; i++) begin
      wr(A_CTRL, 2);
      phy_retrain(5);
      wait_state(ACTIVE, 5, "retrain with nothing unacked");
    end
    expect_reg(A_STATUS, {8'd0, 8'd0, 8'd0, 8'h12}, "RETRAINS with nothing unacked");

    // The flush and the first cycle of RETRAIN fall in the access cycle of a
    // write of their counter
    $display("lnk: counter writes in the cycle of TX_LOST, RX_LOST and RETRAIN increments");
    fr_unacked = 6;
    ft_buffered = 1;
    fq_held = 11;
    for (int k = 0; k < 2; k++) begin
      direct_rx = 1;
      psel = 1;
      pwrite = 1;
      paddr = A_COUNTERS + 4 * (k == 0 ? C_TX_LOST : C_RX_LOST);
      pwdata = 0;
      fd_rx_valid = 1;
      fd_rx_type = T_INIT;
      fd_rx_tag = 10'd500 + 10'(k);
      fd_rx_echo = 0;
      fd_rx_seq = 0;
      wait_cycles(1);
      fd_rx_valid = 0;
      direct_rx = 0;
      penable = 1;
      check(fk_flush, "no flush in the access cycle");
      wait_cycles(1);
      psel = 0;
      penable = 0;
      pwrite = 0;
      wait_cycles(4);
    end
    fr_unacked = 0;
    ft_buffered = 0;
    fq_held = 0;
    expect_reg(A_COUNTERS + 4 * C_TX_LOST, 14, "TX_LOST written in the flush cycle, then a flush");
    expect_reg(A_COUNTERS + 4 * C_RX_LOST, 11, "RX_LOST written in the flush cycle");
    psel = 1;
    pwrite = 1;
    paddr = A_COUNTERS + 4 * C_RETRAIN;
    pwdata = 0;
    fr_retrain_req = 1;
    wait_cycles(1);
    fr_retrain_req = 0;
    penable = 1;
    check(fk_retrain_start, "no retrain start in the access cycle");
    wait_cycles(1);
    psel = 0;
    penable = 0;
    pwrite = 0;
    phy_retrain(5);
    wait_state(ACTIVE, 5, "relink after the counter collision");
    expect_reg(A_COUNTERS + 4 * C_RETRAIN, 1, "RETRAIN written in the cycle of its increment");
    wr(A_IRQ_STATUS, 3'b111);
    flushes0 = flush_count;

    $display("lnk: ack progress at the start of a retrain");
    for (int fall = 0; fall < 4; fall++) begin
      ack_at_fall(fall, 3, 1, $sformatf("RETRAINS after an ack %0d cycles before the fall", fall));
    end
    for (int fall = 0; fall < 3; fall++) begin
      ack_at_fall(fall, 6, 0, $sformatf(
                  "RETRAINS after an ack of every flit %0d cycles before the fall", fall));
    end
    // Trainings from one cycle, and a second fall in the cycle the ack of
    // the first is reported
    ack_at_retrain(BY_FALL, 0, 16'h0001, 3, 1, "RETRAINS after an ack at a one-cycle fall");
    ack_at_retrain(BY_FALL, 0, 16'h0003, 3, 1, "RETRAINS after an ack at a two-cycle fall");
    ack_at_retrain(BY_FALL, 1, 16'h0002, 3, 1,
                   "RETRAINS after an ack a cycle before a one-cycle fall");
    ack_at_retrain(BY_FALL, 0, 16'h0005, 3, 2,
                   "RETRAINS after two one-cycle falls, the first with an ack");
    ack_at_retrain(BY_FALL, 1, 16'h000A, 3, 2,
                   "RETRAINS after two one-cycle falls, the first a cycle after an ack");
    ack_at_retrain(BY_FALL, 0, 16'h0001, 6, 0,
                   "RETRAINS after an ack of every flit at a one-cycle fall");
    // With RETRAIN_LIMIT at 0, an ack of every flit at the start keeps the
    // link out of FAILED, whatever starts the retrain
    wr(A_RETRAIN_LIMIT, 0);
    for (int at = 0; at < 2; at++) begin
      ack_at_retrain(BY_FALL, at, 16'h0001 << at, 6, 0, $sformatf(
                     "limit 0, ack of every flit, one-cycle fall at V + %0d", at));
      ack_at_retrain(BY_FALL, at, 16'h00FF << at, 6, 0, $sformatf(
                     "limit 0, ack of every flit, eight-cycle fall at V + %0d", at));
      ack_at_retrain(BY_SOFTWARE, at, 16'h0000, 6, 0, $sformatf(
                     "limit 0, ack of every flit, CTRL.RETRAIN at V + %0d", at));
      ack_at_retrain(BY_REQUEST, at, 16'h0000, 6, 0, $sformatf(
                     "limit 0, ack of every flit, retrain request at V + %0d", at));
    end
    // An ack that leaves flits unacked still fails the link at limit 0
    ack_at_retrain(BY_FALL, 0, 16'h0001, 3, -1, "limit 0, ack of half the flits at a fall");
    // With RETRAINS at RETRAIN_LIMIT, the ack keeps the link out of FAILED
    wr(A_RETRAIN_LIMIT, 1);
    for (int fall = 0; fall < 3; fall++) begin
      fr_unacked = 6;
      wr(A_CTRL, 2);
      phy_retrain(5);
      wait_state(ACTIVE, 5, "retrain up to the limit");
      expect_reg(A_STATUS, {8'd0, 8'd1, 8'd0, 8'h12}, "RETRAINS at the limit");
      ack_at_fall(fall, 3, 1, $sformatf(
                  "RETRAINS at the limit, ack %0d cycles before the fall", fall));
      fr_ack_progress = 1;
      wait_cycles(1);
      fr_ack_progress = 0;
    end
    wr(A_RETRAIN_LIMIT, 4);

    // A new peer session's INIT passes at V and flushes six unacked flits.
    // A retrain that starts in the flush cycle or the next finds nothing
    // unacked, so it ends in ACTIVE with RETRAINS 0 at either limit.
    $display("lnk: retrain right after a new peer session's flush");
    for (int limit = 0; limit <= 255; limit += 255) begin
      wr(A_RETRAIN_LIMIT, limit);
      for (int at = 1; at < 3; at++) begin
        ack_at_retrain(BY_FALL, at, 32'h1 << at, 0, 0, $sformatf(
                       "limit %0d, new peer session, one-cycle fall at V + %0d", limit, at),
                       T_INIT);
        ack_at_retrain(BY_FALL, at, 32'hF_FFFF << at, 0, 0, $sformatf(
                       "limit %0d, new peer session, 20-cycle fall at V + %0d", limit, at),
                       T_INIT);
      end
      ack_at_retrain(BY_SOFTWARE, 1, 0, 0, 0, $sformatf(
                     "limit %0d, new peer session, CTRL.RETRAIN at V + 1", limit), T_INIT);
      request_in_flush(limit, 10'd700 + 10'(limit), $sformatf(
                       "limit %0d, new peer session, replay request at V + 1", limit));
    end
    wr(A_RETRAIN_LIMIT, 4);
    wr(A_IRQ_STATUS, 3'b111);

    // A new flit taken at the edge that starts a retrain counts as unacked,
    // alone or beside an ack of every earlier flit
    $display("lnk: retrain at the edge that takes a new flit");
    for (int limit = 0; limit <= 255; limit += 255) begin
      for (int cause = BY_FALL; cause <= BY_REQUEST; cause++) begin
        take_at_retrain(cause, 0, limit, $sformatf(
                        "limit %0d, %s at the take of the only unacked flit", limit,
                        CAUSE_NAME[cause]));
        take_at_retrain(cause, 1, limit, $sformatf(
                        "limit %0d, %s at the take beside an ack of every earlier flit", limit,
                        CAUSE_NAME[cause]));
      end
    end
    wr(A_RETRAIN_LIMIT, 4);

    $display("lnk: retrain limit");
    flushes0 = flush_count;
    wr(A_RETRAIN_LIMIT, 2);
    fr_unacked = 5;
    for (int i = 0; i < 2; i++) begin
      wr(A_CTRL, 2);
      phy_retrain(5);
      wait_state(ACTIVE, 5, "retrain within the limit");
    end
    @(posedge clk);
    #1;
    fr_retrain_req = 1;
    wait_cycles(1);
    fr_retrain_req = 0;
    check(fk_state == 3'(FAILED) && !fk_retrain_start,
          "third retrain past a limit of 2 did not fail");
    wait_cycles(10);
    check(!phy_retrain_req && irq, "FAILED with a request or without the interrupt");
    expect_reg(A_IRQ_STATUS, 3'b001, "IRQ_STATUS after FAILED by limit");
    inject(T_INIT, 10'd400, 10'd0, 0);
    wait_cycles(20);
    check(fk_state == 3'(FAILED) && flush_count == flushes0, "FAILED left or flushed by an INIT");

    $display("lnk: software re-init from FAILED with the peer model");
    wr(A_IRQ_STATUS, 3'b111);
    fr_unacked = 0;
    peer.reset();
    peer.hold_left = 0;
    to_peer.delete();
    peer_on  = 1;
    flushes0 = flush_count;
    wr(A_CTRL, 1);
    check(fk_state == 3'(INIT) && fk_flush, "re-init from FAILED");
    bring_up("after FAILED");

    $display("lnk: retrain time-out");
    wr(A_RETRAIN_TIMEOUT, 300);
    wr(A_CTRL, 2);
    t0 = cycle;
    wait_state(FAILED, 400, "retrain time-out");
    check(cycle - t0 == 301, $sformatf("RETRAIN lasted %0d cycles, expected 301", cycle - t0));
    phy_retrain_ack = 1;
    wait_cycles(2);
    check(!phy_retrain_req, "request not withdrawn on a late ack");
    phy_retrain_ack = 0;
    wr(A_RETRAIN_TIMEOUT, 8192);
    wr(A_RETRAIN_LIMIT, 4);
    wr(A_IRQ_STATUS, 3'b111);

    $display("lnk: re-init and peer INIT in one cycle");
    wr(A_CTRL, 1);
    bring_up("before the collision");
    reinit_with_flit(T_INIT, 0, "collision gave more than one flush or lost the peer tag");
    bring_up("after the collision");

    // Repeat with an INIT_ACK that echoes the own tag from before the write
    $display("lnk: re-init and peer INIT_ACK in one cycle");
    reinit_with_flit(T_INIT_ACK, m.own,
                     "INIT_ACK collision gave more than one flush, left INIT or lost the peer tag");
    bring_up("after the INIT_ACK collision");

    $display("lnk: overlapping re-inits with the peer model");
    for (int k = 0; k < 4; k++) begin
      wr(A_CTRL, 1);
      wait_cycles(k * 11);
      peer.step('{link_up: 1, sw_reinit: 1, limit: 255, timeout: 1 << 20, default: 0});
      bring_up($sformatf("overlapping re-init %0d", k));
    end

    $display("lnk: encoder pulse in the cycle after the bind");
    enc_same_cycle = 0;
    dup_ok = 0;
    for (int k = 0; k < 3; k++) begin
      wr(A_CTRL, 1);
      bring_up($sformatf("re-init with the pulse after the bind %0d", k));
    end
    enc_same_cycle = 1;
    dup_ok = 1;

    $display("lnk: peer reset with four INITs in flight, peer model");
    delay_to_dut = 60;
    delay_to_peer = 60;
    fr_unacked = 9;
    flushes0 = flush_count;
    peer.reset();
    n = 0;
    while (flush_count == flushes0 && n < 600) begin
      wait_cycles(1);
      n++;
    end
    fr_unacked = 0;
    wait_cycles(400);
    check(flush_count == flushes0 + 1, $sformatf(
          "peer reset gave %0d flushes", flush_count - flushes0));
    check(
        fk_state == 3'(ACTIVE) && peer.state == ACTIVE && peer.peer == m.own && m.peer == peer.own,
        "peer reset did not end in one session");
    delay_to_dut  = 20;
    delay_to_peer = 20;

    $display("lnk: reset in mid-retrain and an access in the first cycle after");
    wr(A_CTRL, 2);
    wait_cycles(8);
    check(phy_retrain_req, "no request before the reset");
    peer_on = 0;
    do_reset(3);
    apb(0, A_STATUS, 0, value, err);
    check(!err && value == 32'h0000_0010, $sformatf(
          "STATUS in the first access after reset %08h", value));
    expect_reg(A_TAGS, 0, "TAGS after reset");
    phy_link_up = 0;
    wait_cycles(HOLD + 10);
    check(fk_state == 3'(DOWN), "INIT entered with the link down");
    wr(A_CTRL, 1);
    check(fk_state == 3'(DOWN) && fk_flush, "re-init with the link down");

    $display("lnk: echo noted in the hold sets the first tag");
    do_reset(2);
    phy_link_up = 1;
    wait_cycles(40);
    inject(T_INIT_ACK, 10'd9, 10'd500, 1);
    wait_cycles(40);
    inject(T_INIT_ACK, 10'd9, 10'd600, 0);
    wait_state(INIT, 300, "after the hold");
    check(fk_tag == 601, $sformatf("first tag %0d after echoes 500 and 600, expected 601", fk_tag));
    wait_cycles(40);
    check(fk_state == 3'(INIT), "flits of the hold were used");

    $display("lnk: INIT in INIT is answered, and the link falling in INIT");
    acks0 = bound_ack;
    inject(T_INIT, 10'd33, 10'd0, 0);
    wait_cycles(20);
    check(bound_ack >= acks0 + 1 && bound[$].echo == 33 && !bound[$].active,
          "INIT in INIT not answered");
    phy_link_up = 0;
    wait_cycles(2);
    check(fk_state == 3'(DOWN), "INIT kept with the link down");
    phy_link_up = 1;
    wait_cycles(2);
    check(fk_state == 3'(INIT) && fk_tag == 602, "INIT not re-entered with a new tag");
    wait_cycles(50);

    // The answer owed on entry to ACTIVE must survive a periodic INIT_ACK
    // bound in the same cycle, with either timing of the sent pulse
    $display("lnk: entry to ACTIVE in the cycle a periodic INIT_ACK is bound");
    no_busy = 1;
    for (int mode = 0; mode < 2; mode++) begin
      enc_same_cycle = mode;
      wr(A_CTRL, 1);
      inject(T_INIT, 10'd40 + 10'(mode), 10'd0, 0);
      wait_cycles(10);
      n = 0;
      while (!(fk_send_init_ack && cycle - last_bind >= 4) && n < 100) begin
        wait_cycles(1);
        n++;
      end
      direct_rx   = 1;
      fd_rx_valid = 1;
      fd_rx_type  = T_INIT_ACK;
      fd_rx_tag   = 10'd40 + 10'(mode);
      fd_rx_echo  = fk_tag;
      fd_rx_seq   = 0;
      wait_cycles(1);
      fd_rx_valid = 0;
      direct_rx   = 0;
      check(fk_state == 3'(ACTIVE), "INIT_ACK with the current echo did not enter ACTIVE");
      check(bound[$].kind == T_INIT_ACK && !bound[$].active,
            "no periodic INIT_ACK bound at the entry");
      wait_cycles(20);
      check(bound[$].active && bound[$].echo == 10'd40 + 10'(mode), $sformatf(
            "answer lost when a bind met the entry to ACTIVE, pulse timing %0d", mode));
    end
    enc_same_cycle = 1;
    no_busy = 0;

    model_on = 0;
    $display("lnk: %0d checks passed, %0d failed, %0d reads compared", passed, failed,
             reads_checked);
    if (failed != 0) $fatal(1, "lnk: FAIL");
    $display("lnk: PASS");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (60000) @(posedge clk);
    $fatal(1, "lnk: watchdog expired");
  end

endmodule
