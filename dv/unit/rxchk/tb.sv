// Receive checker testbench

module tb;

  `include "pal_params.vh"
  `include "pal_flit.vh"

  import "DPI-C" function int unsigned pal_zlib_crc32(
    input bit [2047:0] data,
    input int unsigned len
  );

  localparam int SEQ_W = PAL_SEQ_W;
  localparam int SEQ_SPACE = 1 << SEQ_W;
  localparam int DUP_WINDOW = 128;
  localparam int TOTAL_SPACE = 1 << PAL_TOTAL_W;

  // Flit kinds drawn by the generator
  typedef enum int {
    K_GOOD,
    K_DUP,
    K_DUP_CLASS,
    K_AHEAD,
    K_CTRL,
    K_CTRL_AHEAD,
    K_CTRL_BEHIND,
    K_INIT,
    K_INIT_ACK,
    K_CRC0,
    K_CRC1,
    K_SUBTYPE,
    K_CTRL_EOP,
    K_INIT_NAK,
    K_EOP,
    K_CLASS,
    K_ALLOC,
    K_ACK,
    K_NAK_ACK,
    K_CRED,
    K_CUT_START,
    K_CUT_LINK,
    K_CUT_GAP,
    K_KINDS
  } kind_e;

  // Outcome bins the run must reach
  typedef enum int {
    B_ACCEPT,
    B_DUP,
    B_DUP_CLASS,
    B_SEQ_DATA,
    B_SEQ_CTRL,
    B_CTRL_BEHIND,
    B_CRC0,
    B_CRC1,
    B_CUT_START,
    B_CUT_LINK,
    B_CUT_GAP,
    B_TYPE,
    B_EOP,
    B_CLASS,
    B_ALLOC,
    B_ACK,
    B_NAK_ACK,
    B_CRED,
    B_NAK_REQ,
    B_NAK_HELD,
    B_NAK_RCVD,
    B_INIT,
    B_INIT_ACK,
    B_INIT_NOT_ACTIVE,
    B_DISCARD,
    B_WRAP,
    B_RELINK,
    B_FLUSH,
    B_RESET_MID,
    B_FIRST_CYCLE,
    B_WALK_GOOD,
    B_WALK_ACK,
    B_BINS
  } bin_e;

  string bin_name[B_BINS] = '{
      "accept",
      "duplicate",
      "duplicate with class mismatch",
      "data ahead",
      "control ahead",
      "control behind",
      "CRC0 failure",
      "CRC1 failure",
      "cut by flit start",
      "cut by link-down",
      "cut by a cycle without a beat",
      "impossible type",
      "EOP mask",
      "class mismatch",
      "allocation overflow",
      "ack out of range",
      "NAK ack out of range",
      "credit total out of range",
      "NAK request",
      "NAK held back",
      "NAK received",
      "INIT",
      "INIT_ACK",
      "INIT outside ACTIVE",
      "normal flit discarded outside ACTIVE",
      "sequence wrap",
      "relink",
      "flush",
      "reset in mid-flit",
      "flit in first cycle after reset",
      "good flit during a flush walk",
      "ack out of range during a flush walk"
  };

  // Clock and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  logic phy_rx_valid = 1'b0;
  logic phy_rx_flit_start = 1'b0;
  logic [PAL_DATA_W-1:0] phy_rx_data = '0;
  logic phy_link_up = 1'b0;
  logic [PAL_LK_W-1:0] lk_state = PAL_LK_DOWN;
  logic lk_flush = 1'b0;
  logic lk_relink = 1'b0;
  logic [PAL_CLASSES*PAL_ALLOC_W-1:0] lk_cfg_rx_alloc = '0;
  logic [SEQ_W-1:0] rp_oldest = '0;
  logic [SEQ_W-1:0] rp_next_seq = '0;
  logic rp_flush_busy = 1'b0;
  logic [PAL_CLASSES*PAL_TOTAL_W-1:0] co_ledger_sent = '0;
  logic [PAL_CLASSES*PAL_TOTAL_W-1:0] co_ledger_rcvd = '0;
  logic [PAL_CLASSES*PAL_ALLOC_W-1:0] rb_used = '0;

  wire rc_acc_valid;
  wire [PAL_CLASS_W-1:0] rc_acc_class;
  wire [PAL_SLOT_W-1:0] rc_acc_slots;
  wire [3:0] rc_acc_eop;
  wire [PAL_PAYLOAD_BITS-1:0] rc_acc_payload;
  wire rc_ack_valid;
  wire [SEQ_W-1:0] rc_ack_seq;
  wire rc_ack_nak;
  wire rc_cred_valid;
  wire [31:0] rc_cred_field;
  wire rc_nak_req;
  wire [SEQ_W-1:0] rc_ack_local;
  wire rc_init_valid;
  wire [2:0] rc_init_subtype;
  wire [PAL_TAG_W-1:0] rc_init_tag;
  wire [PAL_TAG_W-1:0] rc_init_echo;
  wire rc_init_active;
  wire rc_normal_valid;
  wire rc_crc_err;
  wire rc_seq_err;
  wire rc_hdr_err;
  wire rc_dup;
  wire rc_nak_rcvd;
  wire rc_flit_rcvd;

  pal_rxchk u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_flit_start(phy_rx_flit_start),
      .phy_rx_data(phy_rx_data),
      .phy_link_up(phy_link_up),
      .lk_state(lk_state),
      .lk_flush(lk_flush),
      .lk_relink(lk_relink),
      .lk_cfg_rx_alloc(lk_cfg_rx_alloc),
      .rp_oldest(rp_oldest),
      .rp_next_seq(rp_next_seq),
      .rp_flush_busy(rp_flush_busy),
      .co_ledger_sent(co_ledger_sent),
      .co_ledger_rcvd(co_ledger_rcvd),
      .rb_used(rb_used),
      .rc_acc_valid(rc_acc_valid),
      .rc_acc_class(rc_acc_class),
      .rc_acc_slots(rc_acc_slots),
      .rc_acc_eop(rc_acc_eop),
      .rc_acc_payload(rc_acc_payload),
      .rc_ack_valid(rc_ack_valid),
      .rc_ack_seq(rc_ack_seq),
      .rc_ack_nak(rc_ack_nak),
      .rc_cred_valid(rc_cred_valid),
      .rc_cred_field(rc_cred_field),
      .rc_nak_req(rc_nak_req),
      .rc_ack_local(rc_ack_local),
      .rc_init_valid(rc_init_valid),
      .rc_init_subtype(rc_init_subtype),
      .rc_init_tag(rc_init_tag),
      .rc_init_echo(rc_init_echo),
      .rc_init_active(rc_init_active),
      .rc_normal_valid(rc_normal_valid),
      .rc_crc_err(rc_crc_err),
      .rc_seq_err(rc_seq_err),
      .rc_hdr_err(rc_hdr_err),
      .rc_dup(rc_dup),
      .rc_nak_rcvd(rc_nak_rcvd),
      .rc_flit_rcvd(rc_flit_rcvd)
  );

  // Reference model

  // Expected outputs of one cycle
  typedef struct {
    bit acc_valid;
    bit [2:0] acc_class;
    bit [3:0] acc_slots;
    bit [3:0] acc_eop;
    bit [PAL_PAYLOAD_BITS-1:0] acc_payload;
    bit ack_valid;
    bit [SEQ_W-1:0] ack_seq;
    bit ack_nak;
    bit cred_valid;
    bit [31:0] cred_field;
    bit nak_req;
    bit [SEQ_W-1:0] ack_local;
    bit init_valid;
    bit [2:0] init_subtype;
    bit [9:0] init_tag;
    bit [9:0] init_echo;
    bit init_active;
    bit normal_valid;
    bit crc_err;
    bit seq_err;
    bit hdr_err;
    bit dup;
    bit nak_rcvd;
    bit flit_rcvd;
  } out_t;

  // Receive state of the model
  int m_expected;
  int m_last;
  bit m_nak_sent;
  int m_part_slots;
  int m_part_class;

  // Framing of the PHY stream
  bit m_in_flit;
  int m_beat;
  bit [2047:0] m_buf;

  // Flits waiting for judgement, one and two cycles old
  bit q1_valid, q2_valid;
  bit q1_cut, q2_cut;
  bit [2047:0] q1_flit, q2_flit;
  bit m_flush_prev;
  bit m_nak_cause;
  out_t m_exp;
  int cycle;

  int hits[B_BINS];
  int checks_passed;
  int checks_failed;
  int flits_judged;

  function automatic out_t reset_out(int last);
    out_t o;
    o = '{default: 0};
    o.ack_local = last[SEQ_W-1:0];
    return o;
  endfunction

  function automatic int mod_seq(int v);
    return ((v % SEQ_SPACE) + SEQ_SPACE) % SEQ_SPACE;
  endfunction

  function automatic int mod_total(int v);
    return ((v % TOTAL_SPACE) + TOTAL_SPACE) % TOTAL_SPACE;
  endfunction

  function automatic bit crc_good(bit [2047:0] f, output bit bad0, output bit bad1);
    int unsigned c0, c1;
    c0   = pal_zlib_crc32(f, PAL_CRC0_LEN);
    c1   = pal_zlib_crc32(f >> (8 * PAL_CRC1_START), PAL_CRC1_LEN);
    bad0 = (c0 != f[8*PAL_CRC0_BYTE+:32]);
    bad1 = (c1 != f[8*PAL_CRC1_BYTE+:32]);
    return !bad0 && !bad1;
  endfunction

  // Judge one flit by the receive rules and advance the model state
  task automatic judge(input bit cut, input bit [2047:0] f, output out_t o);
    bit bad0, bad1;
    bit [31:0] h;
    int seq, ack, nak, cls, slots, eop, d;
    bit ctrl, active, behind, expected, ack_ok, cred_ok, type_ok;
    bit fields, nak_cause;
    int total, done, s_tot, r_tot, t_tot, ccls;
    int ack_oldest, ack_next;
    bit class_ok, eop_ok, alloc_ok;
    bit [31:0] cred;
    bit accept;

    o = reset_out(m_last);
    accept = 0;
    nak_cause = 0;
    fields = 0;
    active = (lk_state == PAL_LK_ACTIVE) && !lk_flush && !m_flush_prev;
    flits_judged++;

    if (cut) begin
      o.crc_err = 1;
      nak_cause = active;
    end else begin
      h = f[31:0];
      seq = h[9:0];
      ack = h[19:10];
      nak = h[20];
      cls = h[23:21];
      slots = h[27:24];
      eop = h[31:28];
      cred = f[8*PAL_CRED_BYTE+:32];
      ctrl = (slots == 0);
      type_ok = !ctrl || ((cls == 0 || ((cls == 1 || cls == 2) && nak == 0)) && eop == 0);

      if (!crc_good(f, bad0, bad1)) begin
        // Step 1
        o.crc_err = 1;
        nak_cause = active;
        if (bad0) hits[B_CRC0]++;
        if (bad1) hits[B_CRC1]++;
      end else if (!type_ok) begin
        // Step 2
        o.flit_rcvd = 1;
        o.hdr_err   = 1;
        nak_cause   = active;
        hits[B_TYPE]++;
      end else if (ctrl && cls != 0) begin
        // Step 3
        o.flit_rcvd = 1;
        if (lk_state != PAL_LK_DOWN) begin
          o.init_valid = 1;
          o.init_subtype = cls;
          o.init_tag = h[9:0];
          o.init_echo = h[19:10];
          o.init_active = cred[0];
          hits[cls==1?B_INIT : B_INIT_ACK]++;
          if (lk_state != PAL_LK_ACTIVE) hits[B_INIT_NOT_ACTIVE]++;
        end
      end else if (!active) begin
        o.flit_rcvd = 1;
        hits[B_DISCARD]++;
      end else begin
        // Step 4
        o.flit_rcvd = 1;
        d = mod_seq(seq - m_expected);
        expected = (d == 0);
        behind = (d >= SEQ_SPACE - DUP_WINDOW);

        // Step 5. The flush restarts the local numbers at 0, although the
        // sender's walk still holds the old ones.
        ack_oldest = rp_flush_busy ? 0 : rp_oldest;
        ack_next = rp_flush_busy ? 0 : rp_next_seq;
        ack_ok = mod_seq(ack - (ack_oldest - 1)) <= mod_seq(ack_next - 1 - (ack_oldest - 1));
        cred_ok = 1;
        for (int e = 0; e < 2; e++) begin
          if (cred[16*e+15]) begin
            ccls  = cred[16*e+12+:3];
            t_tot = cred[16*e+:12];
            s_tot = co_ledger_sent[12*ccls+:12];
            r_tot = co_ledger_rcvd[12*ccls+:12];
            if (mod_total(t_tot - r_tot) > mod_total(s_tot - r_tot)) cred_ok = 0;
          end
        end
        if (!ack_ok || !cred_ok) begin
          o.hdr_err = 1;
          nak_cause = 1;
          if (!ack_ok) hits[nak?B_NAK_ACK : B_ACK]++;
          if (!ack_ok && rp_flush_busy && rp_oldest != rp_next_seq) hits[B_WALK_ACK]++;
          if (!cred_ok) hits[B_CRED]++;
        end else begin
          fields = 1;
          o.ack_valid = 1;
          o.ack_seq = ack;
          o.ack_nak = nak;
          o.cred_valid = 1;
          o.cred_field = cred;
          o.normal_valid = 1;
          o.nak_rcvd = nak;
          if (nak) hits[B_NAK_RCVD]++;

          if (!ctrl && expected) begin
            // Step 6
            total = m_part_slots + slots;
            done = total / 4;
            class_ok = (m_part_slots == 0) || (cls == m_part_class);
            eop_ok = (eop >> done) == 0;
            alloc_ok = (rb_used[PAL_ALLOC_W*cls+:PAL_ALLOC_W] + done) <=
                lk_cfg_rx_alloc[PAL_ALLOC_W*cls+:PAL_ALLOC_W];
            if (class_ok && eop_ok && alloc_ok) begin
              accept = 1;
              o.acc_valid = 1;
              o.acc_class = cls;
              o.acc_slots = slots;
              o.acc_eop = eop;
              o.acc_payload = f[8*PAL_SLOT0_BYTE+:PAL_PAYLOAD_BITS];
              hits[B_ACCEPT]++;
              if (rp_flush_busy && rp_oldest != rp_next_seq) hits[B_WALK_GOOD]++;
              if (m_expected == SEQ_SPACE - 1) hits[B_WRAP]++;
            end else begin
              o.hdr_err = 1;
              nak_cause = 1;
              if (!class_ok) hits[B_CLASS]++;
              if (!eop_ok) hits[B_EOP]++;
              if (!alloc_ok) hits[B_ALLOC]++;
            end
          end else if (!ctrl && behind) begin
            o.dup = 1;
            hits[B_DUP]++;
            if (m_part_slots != 0 && cls != m_part_class) hits[B_DUP_CLASS]++;
          end else if (!ctrl) begin
            o.seq_err = 1;
            nak_cause = 1;
            hits[B_SEQ_DATA]++;
          end else if (!expected && !behind) begin
            o.seq_err = 1;
            nak_cause = 1;
            hits[B_SEQ_CTRL]++;
          end else if (behind) begin
            hits[B_CTRL_BEHIND]++;
          end
        end
      end
    end

    // One NAK per episode
    if (nak_cause) begin
      if (m_nak_sent && !lk_relink) hits[B_NAK_HELD]++;
      else begin
        o.nak_req = 1;
        hits[B_NAK_REQ]++;
      end
    end

    if (accept) begin
      m_last = m_expected;
      m_expected = mod_seq(m_expected + 1);
      m_nak_sent = 0;
      m_part_slots = (m_part_slots + slots) % 4;
      m_part_class = cls;
    end else if (nak_cause) begin
      m_nak_sent = 1;
    end
    m_nak_cause = nak_cause;
    o.ack_local = m_last[SEQ_W-1:0];
  endtask

  task automatic model_reset();
    m_expected = 0;
    m_last = SEQ_SPACE - 1;
    m_nak_sent = 0;
    m_part_slots = 0;
    m_part_class = 0;
  endtask

  // Compare the outputs of the cycle just ended
  task automatic compare(input out_t e);
    string msg;
    msg = "";
    if (rc_acc_valid !== e.acc_valid) msg = {msg, " acc_valid"};
    if (e.acc_valid && (rc_acc_class !== e.acc_class || rc_acc_slots !== e.acc_slots ||
                        rc_acc_eop !== e.acc_eop))
      msg = {msg, " acc_header"};
    if (e.acc_valid && rc_acc_payload !== e.acc_payload) msg = {msg, " acc_payload"};
    if (rc_ack_valid !== e.ack_valid) msg = {msg, " ack_valid"};
    if (e.ack_valid && (rc_ack_seq !== e.ack_seq || rc_ack_nak !== e.ack_nak))
      msg = {msg, " ack_fields"};
    if (rc_cred_valid !== e.cred_valid) msg = {msg, " cred_valid"};
    if (e.cred_valid && rc_cred_field !== e.cred_field) msg = {msg, " cred_field"};
    if (rc_nak_req !== e.nak_req) msg = {msg, " nak_req"};
    if (rc_ack_local !== e.ack_local) msg = {msg, " ack_local"};
    if (rc_init_valid !== e.init_valid) msg = {msg, " init_valid"};
    if (e.init_valid && (rc_init_subtype !== e.init_subtype || rc_init_tag !== e.init_tag ||
                         rc_init_echo !== e.init_echo || rc_init_active !== e.init_active))
      msg = {msg, " init_fields"};
    if (rc_normal_valid !== e.normal_valid) msg = {msg, " normal_valid"};
    if (rc_crc_err !== e.crc_err) msg = {msg, " crc_err"};
    if (rc_seq_err !== e.seq_err) msg = {msg, " seq_err"};
    if (rc_hdr_err !== e.hdr_err) msg = {msg, " hdr_err"};
    if (rc_dup !== e.dup) msg = {msg, " dup"};
    if (rc_nak_rcvd !== e.nak_rcvd) msg = {msg, " nak_rcvd"};
    if (rc_flit_rcvd !== e.flit_rcvd) msg = {msg, " flit_rcvd"};
    if (msg == "") checks_passed++;
    else begin
      checks_failed++;
      $error("cycle %0d: mismatch in%s", cycle, msg);
    end
  endtask

  // Step the model at every clock edge
  // A flit that ends in cycle c (last beat, or the start or link-down that
  // cuts it) is judged with the link state of cycle c+2 and shows its results
  // in cycle c+3. A flush in cycle c+1 or c+2 discards a normal flit.
  always @(posedge clk) begin
    out_t next_exp;
    bit ev_valid, ev_cut;
    bit [2047:0] ev_flit;
    bit beat;

    cycle++;
    if (!rst_n) begin
      compare(reset_out(SEQ_SPACE - 1));
      model_reset();
      m_in_flit = 0;
      q1_valid = 0;
      q2_valid = 0;
      m_flush_prev = 0;
      m_exp = reset_out(SEQ_SPACE - 1);
    end else begin
      compare(m_exp);

      // Judge the flit that ended two cycles ago
      m_nak_cause = 0;
      if (q2_valid) judge(q2_cut, q2_flit, next_exp);
      else next_exp = reset_out(m_last);

      // Apply flush and relink
      if (lk_flush) begin
        model_reset();
        hits[B_FLUSH]++;
      end else if (lk_relink && !m_nak_cause) begin
        m_nak_sent = 0;
      end
      if (lk_relink) hits[B_RELINK]++;
      next_exp.ack_local = m_last[SEQ_W-1:0];
      m_exp = next_exp;
      m_flush_prev = lk_flush;

      // Frame the PHY beats of this cycle
      ev_valid = 0;
      ev_cut = 0;
      ev_flit = '0;
      beat = phy_rx_valid && phy_link_up;
      if (beat && phy_rx_flit_start) begin
        if (m_in_flit) begin
          ev_valid = 1;
          ev_cut   = 1;
          hits[B_CUT_START]++;
        end
        m_buf = '0;
        m_buf[511:0] = phy_rx_data;
        m_beat = 1;
        m_in_flit = 1;
      end else if (beat && m_in_flit) begin
        m_buf[512*m_beat+:512] = phy_rx_data;
        if (m_beat == 3) begin
          ev_valid  = 1;
          ev_flit   = m_buf;
          m_in_flit = 0;
        end
        m_beat++;
      end else if (m_in_flit) begin
        ev_valid = 1;
        ev_cut = 1;
        m_in_flit = 0;
        if (!phy_link_up) hits[B_CUT_LINK]++;
        else hits[B_CUT_GAP]++;
      end

      q2_valid = q1_valid;
      q2_cut   = q1_cut;
      q2_flit  = q1_flit;
      q1_valid = ev_valid;
      q1_cut   = ev_cut;
      q1_flit  = ev_flit;
    end
  end

  // Stimulus

  // Generator view of the receive state, resynchronised when idle
  int g_expected;
  int g_part_slots;
  int g_part_class;
  int weights[K_KINDS];
  int p_flush;
  int p_relink;
  int p_state;
  int p_idle;
  int p_walk;
  bit nak_flags;
  bit flush_req;

  // Range inputs applied at beat 2 of the flit that was built for them
  logic [SEQ_W-1:0] n_oldest, n_next;
  logic n_busy;
  logic [PAL_CLASSES*PAL_TOTAL_W-1:0] n_sent, n_rcvd;
  logic [PAL_CLASSES*PAL_ALLOC_W-1:0] n_used, n_alloc;

  function automatic bit [2047:0] seal(bit [2047:0] f);
    f[8*PAL_CRC0_BYTE+:32] = pal_zlib_crc32(f, PAL_CRC0_LEN);
    f[8*PAL_CRC1_BYTE+:32] = pal_zlib_crc32(f >> (8 * PAL_CRC1_START), PAL_CRC1_LEN);
    return f;
  endfunction

  function automatic bit [31:0] header(int eop, int slots, int cls, int nak, int ack, int seq);
    bit [31:0] h;
    h[31:28] = eop;
    h[27:24] = slots;
    h[23:21] = cls;
    h[20] = nak;
    h[19:10] = ack;
    h[9:0] = seq;
    return h;
  endfunction

  function automatic kind_e draw_kind();
    int sum, r;
    sum = 0;
    for (int k = 0; k < K_KINDS; k++) sum += weights[k];
    r = $urandom_range(sum - 1);
    for (int k = 0; k < K_KINDS; k++) begin
      if (r < weights[k]) return kind_e'(k);
      r -= weights[k];
    end
    return K_GOOD;
  endfunction

  // Draw new range inputs now and then
  task automatic draw_ranges();
    int span;
    n_oldest = rp_oldest;
    n_next   = rp_next_seq;
    n_busy   = rp_flush_busy;
    n_sent   = co_ledger_sent;
    n_rcvd   = co_ledger_rcvd;
    n_used   = rb_used;
    n_alloc  = lk_cfg_rx_alloc;
    if ($urandom_range(3) == 0) begin
      n_next = $urandom;
      span = $urandom_range(96);
      n_oldest = n_next - span;
    end
    if ($urandom_range(99) < p_walk) n_busy = !n_busy;
    if ($urandom_range(3) == 0) begin
      for (int c = 0; c < PAL_CLASSES; c++) begin
        n_rcvd[12*c+:12] = $urandom;
        n_sent[12*c+:12] = n_rcvd[12*c+:12] + $urandom_range(300);
      end
    end
    if ($urandom_range(3) == 0) begin
      for (int c = 0; c < PAL_CLASSES; c++) begin
        n_alloc[PAL_ALLOC_W*c+:PAL_ALLOC_W] = $urandom_range(4, 200);
        n_used[PAL_ALLOC_W*c+:PAL_ALLOC_W] =
            $urandom_range(n_alloc[PAL_ALLOC_W*c+:PAL_ALLOC_W] - 4);
      end
    end
  endtask

  // Draw acks and totals, with the range edges often. During a flush walk
  // the new session has sent nothing.
  function automatic int ack_in_range();
    int oldest, next, span;
    oldest = n_busy ? 0 : n_oldest;
    next   = n_busy ? 0 : n_next;
    span   = mod_seq(next - oldest);
    case ($urandom_range(
        7
    ))
      0: return mod_seq(oldest - 1);
      1: return mod_seq(next - 1);
      default: return mod_seq(oldest - 1 + $urandom_range(span));
    endcase
  endfunction

  function automatic int ack_out_of_range();
    int oldest, next, span, old_ack;
    oldest = n_busy ? 0 : n_oldest;
    next = n_busy ? 0 : n_next;
    span = mod_seq(next - oldest);
    // Take an ack of the session before the flush now and then
    old_ack = mod_seq(n_oldest - 1 + $urandom_range(mod_seq(n_next - n_oldest)));
    if (n_busy && old_ack != SEQ_SPACE - 1 && $urandom_range(1) == 0) return old_ack;
    case ($urandom_range(
        7
    ))
      0: return mod_seq(next);
      1: return mod_seq(oldest - 2);
      default: return mod_seq(oldest - 1 + span + 1 + $urandom_range(SEQ_SPACE - span - 2));
    endcase
  endfunction

  function automatic bit [15:0] cred_entry(bit good);
    int c, span, t;
    bit [15:0] e;
    c = $urandom_range(7);
    span = mod_total(n_sent[12*c+:12] - n_rcvd[12*c+:12]);
    if (good && $urandom_range(3) == 0) t = mod_total(n_sent[12*c+:12]);
    else if (good) t = mod_total(n_rcvd[12*c+:12] + $urandom_range(span));
    else if ($urandom_range(3) == 0) t = mod_total(n_sent[12*c+:12] + 1);
    else if ($urandom_range(3) == 0) t = mod_total(n_rcvd[12*c+:12] - 1);
    else t = mod_total(n_rcvd[12*c+:12] + span + 1 + $urandom_range(TOTAL_SPACE - span - 2));
    e[15] = good ? ($urandom_range(7) != 0) : 1'b1;
    e[14:12] = c;
    e[11:0] = t;
    return e;
  endfunction

  // Build one flit of the given kind against the generator view
  task automatic build(input kind_e k, output bit [2047:0] f);
    int seq, ack, nak, cls, slots, eop, done, ctrl_sub, pos;
    bit [31:0] cred;
    bit good_data;

    for (int w = 0; w < 64; w++) f[32*w+:32] = $urandom;
    draw_ranges();

    seq = g_expected;
    ack = ack_in_range();
    nak = nak_flags ? ($urandom_range(4) == 0) : 0;
    cred = {cred_entry(1), cred_entry(1)};
    cls = (g_part_slots != 0) ? g_part_class : $urandom_range(7);
    slots = $urandom_range(1, 15);
    done = (g_part_slots + slots) / 4;
    eop = $urandom_range(15) & ((1 << done) - 1);
    ctrl_sub = -1;
    good_data = 0;

    case (k)
      K_GOOD: begin
        good_data = 1;
        if ($urandom_range(
                7
            ) == 0 ||
                n_used[PAL_ALLOC_W*cls+:PAL_ALLOC_W] + done > n_alloc[PAL_ALLOC_W*cls+:PAL_ALLOC_W])
          n_used[PAL_ALLOC_W*cls+:PAL_ALLOC_W] = n_alloc[PAL_ALLOC_W*cls+:PAL_ALLOC_W] - done;
      end
      K_DUP: begin
        if ($urandom_range(7) == 0) seq = mod_seq(g_expected - DUP_WINDOW);
        else seq = mod_seq(g_expected - 1 - $urandom_range(DUP_WINDOW - 1));
      end
      K_DUP_CLASS: begin
        seq = mod_seq(g_expected - 1 - $urandom_range(DUP_WINDOW - 1));
        cls = mod_seq(g_part_class + $urandom_range(1, 7)) % 8;
        eop = 15;
      end
      K_AHEAD: begin
        if ($urandom_range(7) == 0) seq = mod_seq(g_expected + SEQ_SPACE - DUP_WINDOW - 1);
        else seq = mod_seq(g_expected + 1 + $urandom_range(SEQ_SPACE - DUP_WINDOW - 2));
      end
      K_CTRL: ctrl_sub = 0;
      K_CTRL_AHEAD: begin
        ctrl_sub = 0;
        seq = mod_seq(g_expected + 1 + $urandom_range(SEQ_SPACE - DUP_WINDOW - 2));
      end
      K_CTRL_BEHIND: begin
        ctrl_sub = 0;
        seq = mod_seq(g_expected - 1 - $urandom_range(DUP_WINDOW - 1));
      end
      K_INIT, K_INIT_ACK: begin
        ctrl_sub = (k == K_INIT) ? 1 : 2;
        seq = $urandom_range(1023);
        ack = $urandom_range(1023);
        nak = 0;
        cred = $urandom;
      end
      K_SUBTYPE: ctrl_sub = $urandom_range(3, 7);
      K_CTRL_EOP: begin
        ctrl_sub = $urandom_range(2);
        eop = $urandom_range(1, 15);
      end
      K_INIT_NAK: begin
        ctrl_sub = $urandom_range(1, 2);
        nak = 1;
      end
      K_EOP: begin
        if (done == 4) begin
          slots = slots - 4;
          if (slots == 0) slots = 1;
          done = (g_part_slots + slots) / 4;
        end
        eop = (1 << $urandom_range(done, 3)) | ($urandom_range(15) & ((1 << done) - 1));
      end
      K_CLASS: begin
        if (g_part_slots != 0) cls = (g_part_class + $urandom_range(1, 7)) % 8;
        else good_data = 1;
      end
      K_ALLOC: begin
        if (done == 0) begin
          slots = slots + 4;
          if (slots > 15) slots = 15;
          done = (g_part_slots + slots) / 4;
        end
        n_used[PAL_ALLOC_W*cls+:PAL_ALLOC_W] = n_alloc[PAL_ALLOC_W*cls+:PAL_ALLOC_W] - done +
            $urandom_range(1, 3);
      end
      K_ACK: ack = ack_out_of_range();
      K_NAK_ACK: begin
        ack = ack_out_of_range();
        nak = 1;
      end
      K_CRED: begin
        if ($urandom_range(1)) cred = {cred_entry(1), cred_entry(0)};
        else cred = {cred_entry(0), cred_entry(1)};
      end
      default: good_data = 1;
    endcase

    if (ctrl_sub >= 0) begin
      slots = 0;
      cls   = ctrl_sub;
      if (k != K_CTRL_EOP) eop = 0;
      if (ctrl_sub == 0) begin
        if (k == K_CTRL) seq = g_expected;
      end
    end

    f[31:0] = header(eop, slots, cls, nak, ack, seq);
    f[8*PAL_CRED_BYTE+:32] = cred;
    f = seal(f);

    // Corrupt one bit of a CRC region or its field
    if (k == K_CRC0) begin
      pos = ($urandom_range(3) == 0) ? 8 * PAL_CRC0_BYTE + $urandom_range(31) :
          $urandom_range(8 * PAL_CRC0_LEN - 1);
      f[pos] = ~f[pos];
    end
    if (k == K_CRC1) begin
      pos = ($urandom_range(3) == 0) ? 8 * PAL_CRC1_BYTE + $urandom_range(31) :
          8 * PAL_CRC1_START + $urandom_range(8 * PAL_CRC1_LEN - 1);
      f[pos] = ~f[pos];
    end

    // Track what this flit should do if nothing else intervenes
    if (good_data) begin
      g_expected   = mod_seq(g_expected + 1);
      g_part_slots = (g_part_slots + slots) % 4;
      g_part_class = cls;
    end
  endtask

  // Drive one beat at the falling edge
  task automatic drive_beat(input bit start, input bit [511:0] data);
    @(negedge clk);
    phy_rx_valid = 1'b1;
    phy_rx_flit_start = start;
    phy_rx_data = data;
  endtask

  task automatic drive_idle(input int n);
    repeat (n) begin
      @(negedge clk);
      phy_rx_valid = 1'b0;
      phy_rx_flit_start = 1'b0;
      phy_rx_data = {16{$urandom}};
    end
  endtask

  task automatic apply_ranges();
    rp_oldest = n_oldest;
    rp_next_seq = n_next;
    rp_flush_busy = n_busy;
    co_ledger_sent = n_sent;
    co_ledger_rcvd = n_rcvd;
    rb_used = n_used;
    lk_cfg_rx_alloc = n_alloc;
  endtask

  function automatic bit pipe_empty();
    return !q1_valid && !q2_valid && !m_in_flit;
  endfunction

  // Send one flit of a drawn kind, possibly cut short
  task automatic send_one();
    kind_e k;
    bit [2047:0] f;
    int keep;
    int saved_expected, saved_slots, saved_class;
    if (pipe_empty()) begin
      g_expected   = m_expected;
      g_part_slots = m_part_slots;
      g_part_class = m_part_class;
    end
    k = draw_kind();
    saved_expected = g_expected;
    saved_slots = g_part_slots;
    saved_class = g_part_class;
    build((k == K_CUT_START || k == K_CUT_LINK || k == K_CUT_GAP) ? K_GOOD : k, f);
    if (k == K_CUT_START || k == K_CUT_LINK || k == K_CUT_GAP) begin
      g_expected = saved_expected;
      g_part_slots = saved_slots;
      g_part_class = saved_class;
      keep = $urandom_range(1, 3);
      for (int b = 0; b < keep; b++) begin
        drive_beat(b == 0, f[512*b+:512]);
        if (b == 2) apply_ranges();
      end
      // The beats left over after a gap arrive without a flit start
      if (k == K_CUT_GAP) begin
        drive_idle(1);
        for (int b = keep; b < 4; b++) drive_beat(1'b0, f[512*b+:512]);
      end
      if (k == K_CUT_LINK) begin
        @(negedge clk);
        phy_rx_valid = 1'b0;
        phy_rx_flit_start = 1'b0;
        phy_link_up = 1'b0;
        drive_idle($urandom_range(0, 4));
        @(negedge clk);
        phy_link_up  = 1'b1;
        phy_rx_valid = 1'b0;
      end
    end else begin
      for (int b = 0; b < 4; b++) begin
        drive_beat(b == 0, f[512*b+:512]);
        if (b == 2) apply_ranges();
      end
    end
    if ($urandom_range(99) < p_idle) drive_idle($urandom_range(1, 4));
  endtask

  // Control inputs drawn every cycle
  always @(negedge clk) begin
    lk_flush  <= 1'b0;
    lk_relink <= 1'b0;
    if (rst_n && ($urandom_range(9999) < p_flush || flush_req)) lk_flush <= 1'b1;
    flush_req = 1'b0;
    if (rst_n && $urandom_range(9999) < p_relink) lk_relink <= 1'b1;
    if (rst_n && $urandom_range(9999) < p_state) lk_state <= $urandom_range(PAL_LK_FAILED);
  end

  task automatic set_weights(input int good, input int errors, input int seqs, input int ctrl);
    for (int k = 0; k < K_KINDS; k++) weights[k] = 0;
    weights[K_GOOD] = good;
    weights[K_DUP] = seqs;
    weights[K_DUP_CLASS] = seqs;
    weights[K_AHEAD] = seqs;
    weights[K_CTRL] = ctrl;
    weights[K_CTRL_AHEAD] = ctrl;
    weights[K_CTRL_BEHIND] = ctrl;
    weights[K_INIT] = ctrl;
    weights[K_INIT_ACK] = ctrl;
    weights[K_CRC0] = errors;
    weights[K_CRC1] = errors;
    weights[K_SUBTYPE] = errors;
    weights[K_CTRL_EOP] = errors;
    weights[K_INIT_NAK] = errors;
    weights[K_EOP] = errors;
    weights[K_CLASS] = errors;
    weights[K_ALLOC] = errors;
    weights[K_ACK] = errors;
    weights[K_NAK_ACK] = errors;
    weights[K_CRED] = errors;
    weights[K_CUT_START] = errors;
    weights[K_CUT_LINK] = errors;
    weights[K_CUT_GAP] = errors;
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic init_ranges();
    n_oldest = 0;
    n_next   = 0;
    n_busy   = 1'b0;
    n_sent   = '0;
    n_rcvd   = '0;
    n_used   = '0;
    for (int c = 0; c < PAL_CLASSES; c++) n_alloc[PAL_ALLOC_W*c+:PAL_ALLOC_W] = 128;
    apply_ranges();
  endtask

  // Run one phase of traffic and report
  task automatic phase(input string name, input int flits);
    int before_pass, before_fail;
    before_pass = checks_passed;
    before_fail = checks_failed;
    repeat (flits) send_one();
    drive_idle(6);
    $display("cycle %0d: phase %s, %0d flits, %0d cycles checked, %0d mismatches", cycle, name,
             flits, checks_passed - before_pass + checks_failed - before_fail,
             checks_failed - before_fail);
  endtask

  // Reset in mid-flit, then a flit start in the first cycle after reset
  task automatic reset_mid_flit();
    bit [2047:0] f;
    int keep;
    g_expected = m_expected;
    build(K_GOOD, f);
    keep = $urandom_range(1, 3);
    for (int b = 0; b < keep; b++) drive_beat(b == 0, f[512*b+:512]);
    rst_n = 1'b0;
    hits[B_RESET_MID]++;
    for (int b = keep; b < 4; b++) drive_beat(1'b0, f[512*b+:512]);
    drive_idle($urandom_range(0, 2));
    g_expected   = 0;
    g_part_slots = 0;
    build(K_GOOD, f);
    @(negedge clk);
    rst_n = 1'b1;
    phy_rx_valid = 1'b1;
    phy_rx_flit_start = 1'b1;
    phy_rx_data = f[511:0];
    hits[B_FIRST_CYCLE]++;
    for (int b = 1; b < 4; b++) begin
      drive_beat(1'b0, f[512*b+:512]);
      if (b == 2) apply_ranges();
    end
    drive_idle(5);
  endtask

  // Outcome counts for the directed cases
  int acc_count;
  int hdr_count;
  int nak_count;
  int directed_failed;

  always @(posedge clk) begin
    if (rst_n) begin
      acc_count += rc_acc_valid;
      hdr_count += rc_hdr_err;
      nak_count += rc_nak_req;
    end
  end

  // Send one whole data flit of class 2 with four slots and two zero totals
  task automatic send_data(input int seq, input int ack);
    bit [2047:0] f;
    for (int w = 0; w < 64; w++) f[32*w+:32] = $urandom;
    f[31:0] = header(0, 4, 2, 0, ack, seq);
    f[8*PAL_CRED_BYTE+:32] = {1'b1, 3'd1, 12'd0, 1'b1, 3'd0, 12'd0};
    f = seal(f);
    for (int b = 0; b < 4; b++) drive_beat(b == 0, f[512*b+:512]);
  endtask

  // The peer's first data flits arrive while the flush walk still holds the
  // numbers of the old session (oldest 367, next 439)
  task automatic flush_walk_case();
    int acc0, hdr0, nak0;
    drive_idle(6);
    lk_state  = PAL_LK_ACTIVE;
    flush_req = 1'b1;
    drive_idle(4);
    n_oldest = 10'd367;
    n_next   = 10'd439;
    n_busy   = 1'b1;
    n_sent   = '0;
    n_rcvd   = '0;
    n_used   = '0;
    apply_ranges();

    // Flits 0 to 3 with no ack yet are accepted
    acc0 = acc_count;
    hdr0 = hdr_count;
    nak0 = nak_count;
    for (int seq = 0; seq < 4; seq++) send_data(seq, SEQ_SPACE - 1);
    drive_idle(6);
    $display("cycle %0d: flush walk, ack 1023: %0d accepted, %0d HDR_ERR, %0d NAK requests", cycle,
             acc_count - acc0, hdr_count - hdr0, nak_count - nak0);
    if (acc_count - acc0 != 4 || hdr_count != hdr0 || nak_count != nak0) begin
      directed_failed++;
      $error("flush walk: flits with ack 1023 not all accepted");
    end

    // An ack inside the old session's range is out of range in the new one
    acc0 = acc_count;
    hdr0 = hdr_count;
    nak0 = nak_count;
    send_data(4, 400);
    drive_idle(6);
    $display("cycle %0d: flush walk, ack 400: %0d accepted, %0d HDR_ERR, %0d NAK requests", cycle,
             acc_count - acc0, hdr_count - hdr0, nak_count - nak0);
    if (acc_count != acc0 || hdr_count - hdr0 != 1 || nak_count - nak0 != 1) begin
      directed_failed++;
      $error("flush walk: ack 400 not refused");
    end

    // The walk ends and numbering restarts
    n_oldest = '0;
    n_next   = '0;
    n_busy   = 1'b0;
    apply_ranges();
  endtask

  // Test sequence

  initial begin
    int seed;
    int failed_bins;
    bit [2047:0] f;
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
      $display("rxchk unit test, seed %0d from +seed", seed);
    end else begin
      $display("rxchk unit test, seed from the simulator");
    end
    model_reset();
    m_exp = reset_out(SEQ_SPACE - 1);
    p_flush = 0;
    p_relink = 0;
    p_state = 0;
    p_idle = 30;
    nak_flags = 1;
    init_ranges();

    // INIT in the first cycle after reset, while in INIT
    repeat (3) @(negedge clk);
    phy_link_up = 1'b1;
    lk_state = PAL_LK_INIT;
    g_expected = 0;
    build(K_INIT, f);
    @(negedge clk);
    rst_n = 1'b1;
    phy_rx_valid = 1'b1;
    phy_rx_flit_start = 1'b1;
    phy_rx_data = f[511:0];
    hits[B_FIRST_CYCLE]++;
    for (int b = 1; b < 4; b++) drive_beat(1'b0, f[512*b+:512]);
    drive_idle(6);

    // Data flit in the first cycle after a second reset
    lk_state = PAL_LK_ACTIVE;
    do_reset(2);
    drive_idle(1);
    reset_mid_flit();

    lk_state = PAL_LK_ACTIVE;
    set_weights(1, 0, 0, 0);
    phase("in-order data", 200);

    p_idle = 0;
    phase("back-to-back data with wrap", 1100);

    p_idle = 30;
    set_weights(20, 0, 4, 2);
    phase("duplicates and ahead", 600);

    set_weights(20, 2, 2, 2);
    phase("every check", 3000);

    set_weights(8, 3, 3, 3);
    p_relink = 30;
    p_flush  = 10;
    phase("relink and flush", 2000);

    p_relink = 0;
    p_flush  = 0;
    flush_walk_case();
    set_weights(20, 4, 2, 2);
    p_walk = 25;
    phase("flush walks", 2000);
    p_walk = 0;
    n_busy = 1'b0;
    apply_ranges();

    p_relink = 0;
    p_flush  = 0;
    p_state  = 100;
    phase("link states", 1500);
    p_state  = 0;
    lk_state = PAL_LK_DOWN;
    phase("DOWN", 100);
    lk_state = PAL_LK_ACTIVE;

    for (int r = 0; r < 20; r++) begin
      phase("traffic before reset", 30);
      reset_mid_flit();
    end

    p_idle = 0;
    set_weights(20, 2, 2, 2);
    phase("back-to-back with errors", 2000);

    drive_idle(10);
    failed_bins = 0;
    for (int b = 0; b < B_BINS; b++) begin
      $display("  bin %s: %0d", bin_name[b], hits[b]);
      if (hits[b] == 0) begin
        failed_bins++;
        $error("bin %s never reached", bin_name[b]);
      end
    end
    $display("%0d flits judged", flits_judged);
    $display("%0d passed, %0d failed (cycle checks), %0d bins missed", checks_passed,
             checks_failed, failed_bins);
    if (directed_failed != 0) $display("%0d directed cases failed", directed_failed);
    if (checks_failed == 0 && failed_bins == 0 && directed_failed == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
