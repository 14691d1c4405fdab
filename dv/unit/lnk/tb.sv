// Link control and register test

module tb;

  localparam int DELAY = 22;
  localparam logic [2:0] DOWN = 3'd0;
  localparam logic [2:0] INIT = 3'd1;
  localparam logic [2:0] ACTIVE = 3'd2;
  localparam logic [2:0] RETRAIN = 3'd3;
  localparam logic [2:0] FAILED = 3'd4;
  localparam logic [2:0] SUB_INIT = 3'd1;
  localparam logic [2:0] SUB_INIT_ACK = 3'd2;

  logic clk = 0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string msg);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s", msg);
    end
  endtask

  // Two bridges' link control, side 0 (A) and side 1 (B)
  logic        rst_n           [2];
  logic        psel            [2];
  logic        penable         [2];
  logic        pwrite          [2];
  logic [11:0] paddr           [2];
  logic [31:0] pwdata          [2];
  wire  [31:0] prdata          [2];
  wire         pready          [2];
  wire         pslverr         [2];
  wire         irq             [2];
  logic        link_up         [2];
  wire         retrain_req     [2];
  logic        retrain_ack     [2];
  logic        init_valid      [2];
  logic [ 2:0] init_subtype    [2];
  logic [ 9:0] init_tag        [2];
  logic [ 9:0] init_echo       [2];
  logic        init_active     [2];
  logic        rp_retrain_req  [2];
  logic        rp_unacked      [2];
  logic        rp_ack_progress [2];
  logic        rp_flush_busy   [2];
  logic        ctrl_done       [2];
  logic        tx_idle         [2];
  logic        commit          [2];
  logic [14:0] events          [2];
  logic [ 2:0] lost_cnt        [2];
  wire  [ 2:0] state           [2];
  wire         tx_en           [2];
  wire         flush           [2];
  wire         retrain_start   [2];
  wire         relink          [2];
  wire         ctrl_req        [2];
  wire  [ 2:0] ctrl_subtype    [2];
  wire  [ 9:0] ctrl_tag        [2];
  wire  [ 9:0] ctrl_echo       [2];
  wire         ctrl_active     [2];
  wire  [87:0] cfg_rx_alloc    [2];
  wire  [87:0] cfg_credit_limit[2];

  for (genvar s = 0; s < 2; s++) begin : side
    wire [95:0] cfg_min;
    wire [23:0] cfg_alpha;
    wire [95:0] cfg_cap;
    wire [63:0] cfg_quantum;
    wire [11:0] cfg_be_max;
    wire [ 6:0] cfg_window;
    wire [15:0] cfg_replay_timer;
    wire [ 7:0] cfg_replay_thresh;
    wire [15:0] cfg_coal_bound;
    wire [15:0] cfg_refresh;

    pal_lnk u_dut (
        .clk                 (clk),
        .rst_n               (rst_n[s]),
        .psel                (psel[s]),
        .penable             (penable[s]),
        .pwrite              (pwrite[s]),
        .paddr               (paddr[s]),
        .pwdata              (pwdata[s]),
        .prdata              (prdata[s]),
        .pready              (pready[s]),
        .pslverr             (pslverr[s]),
        .irq                 (irq[s]),
        .phy_link_up         (link_up[s]),
        .phy_retrain_req     (retrain_req[s]),
        .phy_retrain_ack     (retrain_ack[s]),
        .rc_init_valid       (init_valid[s]),
        .rc_init_subtype     (init_subtype[s]),
        .rc_init_tag         (init_tag[s]),
        .rc_init_echo        (init_echo[s]),
        .rc_init_active      (init_active[s]),
        .rc_normal_valid     (1'b0),
        .rp_retrain_req      (rp_retrain_req[s]),
        .rp_unacked          (rp_unacked[s]),
        .rp_ack_progress     (rp_ack_progress[s]),
        .rp_flush_busy       (rp_flush_busy[s]),
        .pk_ctrl_done        (ctrl_done[s]),
        .pk_tx_idle          (tx_idle[s]),
        .pk_commit_valid     (commit[s]),
        .rc_crc_err          (events[s][0]),
        .rc_seq_err          (events[s][1]),
        .rc_hdr_err          (events[s][2]),
        .rc_dup              (events[s][3]),
        .pk_nak_sent         (events[s][4]),
        .rc_nak_rcvd         (events[s][5]),
        .rp_rewind           (events[s][6]),
        .rp_timer_replay     (events[s][7]),
        .pk_flit_sent        (events[s][9]),
        .rc_flit_rcvd        (events[s][10]),
        .adm_be_drop         (events[s][11]),
        .adm_oversize        (events[s][12]),
        .adm_credit_err      (events[s][13]),
        .pk_lost             (events[s][14]),
        .rp_lost_cnt         (lost_cnt[s]),
        .lk_state            (state[s]),
        .lk_tx_en            (tx_en[s]),
        .lk_flush            (flush[s]),
        .lk_retrain_start    (retrain_start[s]),
        .lk_relink           (relink[s]),
        .lk_ctrl_req         (ctrl_req[s]),
        .lk_ctrl_subtype     (ctrl_subtype[s]),
        .lk_ctrl_tag         (ctrl_tag[s]),
        .lk_ctrl_echo        (ctrl_echo[s]),
        .lk_ctrl_active      (ctrl_active[s]),
        .lk_cfg_min          (cfg_min),
        .lk_cfg_alpha        (cfg_alpha),
        .lk_cfg_cap          (cfg_cap),
        .lk_cfg_quantum      (cfg_quantum),
        .lk_cfg_rx_alloc     (cfg_rx_alloc[s]),
        .lk_cfg_credit_limit (cfg_credit_limit[s]),
        .lk_cfg_be_max       (cfg_be_max),
        .lk_cfg_window       (cfg_window),
        .lk_cfg_replay_timer (cfg_replay_timer),
        .lk_cfg_replay_thresh(cfg_replay_thresh),
        .lk_cfg_coal_bound   (cfg_coal_bound),
        .lk_cfg_refresh      (cfg_refresh)
    );
  end

  // Flits in flight between the sides
  typedef struct {
    int         at;
    logic [2:0] subtype;
    logic [9:0] tag;
    logic [9:0] echo;
    logic       active;
  } flit_t;

  flit_t channel[2][$];
  int last_at[2] = '{0, 0};
  int sent_count[2] = '{0, 0};
  // Answers owed: an INIT_ACK without the active bit that echoes the
  // receiver's tag must be answered once with the active bit
  bit count_answers = 0;
  int owed[2] = '{0, 0};
  logic [9:0] last_tag[2] = '{0, 0};
  flit_t last_flit[2];

  task automatic send(input int from, input logic [2:0] subtype, input logic [9:0] tag,
                      input logic [9:0] echo, input logic active);
    flit_t f;
    f.at = cycle + DELAY;
    if (f.at < last_at[from] + 4) f.at = last_at[from] + 4;
    last_at[from] = f.at;
    f.subtype = subtype;
    f.tag = tag;
    f.echo = echo;
    f.active = active;
    channel[from].push_back(f);
    sent_count[from]++;
    last_tag[from] = tag;
    last_flit[from] = f;
    if (active && count_answers) begin
      check(owed[from] > 0, $sformatf(
            "side %0d sent INIT_ACK with the active bit that answers nothing", from));
      if (owed[from] > 0) owed[from]--;
    end
  endtask

  // Spec model of a peer bridge's INIT handshake, used on side B in place of
  // the design when use_model is set
  logic use_model = 0;
  int model_state = 0;
  logic [9:0] model_own = 0;
  logic [9:0] model_peer = 0;
  bit model_known = 0;
  int model_timer = 0;

  task automatic model_enter_init();
    model_state = INIT;
    model_own++;
    model_known = 0;
    model_timer = 32;
    send(1, SUB_INIT, model_own, 0, 0);
  endtask

  task automatic model_step();
    if (!link_up[1]) begin
      model_state = DOWN;
      return;
    end
    if (model_state == DOWN) begin
      model_enter_init();
      return;
    end
    if (init_valid[1]) begin
      if (init_subtype[1] == SUB_INIT) begin
        if (model_state == ACTIVE) begin
          model_enter_init();
          model_peer  = init_tag[1];
          model_known = 1;
          void'(channel[1].pop_back());
          sent_count[1]--;
          send(1, SUB_INIT_ACK, model_own, model_peer, 0);
        end else begin
          model_peer  = init_tag[1];
          model_known = 1;
        end
      end else if (model_state == INIT) begin
        model_peer  = init_tag[1];
        model_known = 1;
        if (init_echo[1] == model_own) begin
          model_state = ACTIVE;
          if (!init_active[1]) send(1, SUB_INIT_ACK, model_own, model_peer, 1);
        end
      end else if (init_tag[1] == model_peer && init_echo[1] == model_own && !init_active[1]) begin
        send(1, SUB_INIT_ACK, model_own, model_peer, 1);
      end
    end
    if (model_state == INIT) begin
      model_timer--;
      if (model_timer == 0) begin
        model_timer = 32;
        if (model_known) send(1, SUB_INIT_ACK, model_own, model_peer, 0);
        else send(1, SUB_INIT, model_own, 0, 0);
      end
    end
  endtask

  always @(posedge clk) begin
    if (use_model) model_step();
  end

  // Packer stand-in: commit a requested control flit a few cycles later,
  // only in INIT or ACTIVE with the link up
  int commit_wait[2] = '{2, 2};
  bit done_seen  [2] = '{0, 0};

  for (genvar s = 0; s < 2; s++) begin : packer
    always @(posedge clk) begin
      ctrl_done[s] <= 0;
      if (!rst_n[s]) begin
        done_seen[s] = 0;
      end else if (!ctrl_req[s]) begin
        done_seen[s] = 0;
      end else if (!done_seen[s] && link_up[s] && (state[s] == INIT || state[s] == ACTIVE)) begin
        if (commit_wait[s] == 0) begin
          ctrl_done[s] <= 1;
          done_seen[s]   = 1;
          commit_wait[s] = $urandom_range(0, 4);
          if (!(s == 1 && use_model))
            send(s, ctrl_subtype[s], ctrl_tag[s], ctrl_echo[s], ctrl_active[s]);
        end else begin
          commit_wait[s]--;
        end
      end
    end
  end

  // Replay controller stand-in: hold STATUS.FLUSH for flush_busy_cycles
  // after each flush, when set
  int flush_busy_cycles = 0;
  int flush_left[2] = '{0, 0};

  for (genvar s = 0; s < 2; s++) begin : flush_walk
    always @(posedge clk) begin
      if (!rst_n[s] || flush_busy_cycles == 0) flush_left[s] = 0;
      else if (flush[s]) flush_left[s] = flush_busy_cycles;
      else if (flush_left[s] != 0) flush_left[s]--;
      if (flush_busy_cycles != 0) rp_flush_busy[s] <= flush_left[s] != 0;
    end
  end

  // Count INIT_ACK echoes that reach side A in INIT in the cycle in which
  // its periodic INIT is due
  int echo_at_periodic = 0;

  always @(posedge clk) begin
    if (rst_n[0] && state[0] == INIT && init_valid[0] && init_subtype[0] == SUB_INIT_ACK &&
        init_echo[0] == side[0].u_dut.own_tag && side[0].u_dut.periodic_due && !ctrl_req[0])
      echo_at_periodic++;
  end

  // Count flushes of side A, and edges at which side A uses a received flit
  // together with a CTRL.REINIT write
  int flushes_a = 0;
  int reinit_with_flit = 0;

  always @(posedge clk) begin
    if (flush[0]) flushes_a++;
    if (init_valid[0] && side[0].u_dut.sw_reinit) reinit_with_flit++;
  end

  // Deliver flits in arrival order, dropped while the far link is down
  for (genvar s = 0; s < 2; s++) begin : deliver
    always @(posedge clk) begin
      init_valid[1-s] <= 0;
      if (!link_up[1-s] || !link_up[s]) begin
        channel[s].delete();
      end else if (channel[s].size() != 0 && channel[s][0].at <= cycle) begin
        flit_t f;
        f = channel[s].pop_front();
        init_valid[1-s] <= 1;
        init_subtype[1-s] <= f.subtype;
        init_tag[1-s] <= f.tag;
        init_echo[1-s] <= f.echo;
        init_active[1-s] <= f.active;
        if (count_answers && f.subtype == SUB_INIT_ACK && !f.active && f.echo == last_tag[1-s])
          owed[1-s]++;
      end
    end
  end

  // APB master: setup, then access; sampled mid-cycle
  task automatic apb(input int s, input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err, input int event_index = -1,
                     input logic [2:0] lost = 0);
    psel[s] = 1;
    penable[s] = 0;
    pwrite[s] = write;
    paddr[s] = addr;
    pwdata[s] = data;
    @(posedge clk);
    #1;
    penable[s] = 1;
    if (event_index >= 0) events[s][event_index] = 1;
    if (lost != 0) lost_cnt[s] = lost;
    forever begin
      #3;
      if (pready[s]) break;
      @(posedge clk);
      #1;
    end
    rdata = prdata[s];
    err   = pslverr[s];
    @(posedge clk);
    #1;
    psel[s] = 0;
    penable[s] = 0;
    pwrite[s] = 0;
    if (event_index >= 0) events[s][event_index] = 0;
    lost_cnt[s] = 0;
  endtask

  task automatic write_reg(input int s, input logic [11:0] addr, input logic [31:0] data,
                           input bit want_err = 0);
    logic [31:0] rdata;
    bit err;
    apb(s, 1, addr, data, rdata, err);
    check(err == want_err, $sformatf(
          "side %0d write %03h: pslverr %0b, expected %0b", s, addr, err, want_err));
  endtask

  task automatic read_reg(input int s, input logic [11:0] addr, output logic [31:0] value);
    bit err;
    apb(s, 0, addr, 0, value, err);
    check(!err, $sformatf("side %0d read %03h: pslverr", s, addr));
  endtask

  task automatic expect_reg(input int s, input logic [11:0] addr, input logic [31:0] want,
                            input string what);
    logic [31:0] value;
    read_reg(s, addr, value);
    check(value === want, $sformatf(
          "side %0d %s (%03h): read %08h, expected %08h", s, what, addr, value, want));
  endtask

  task automatic pulse_event(input int s, input int index);
    events[s][index] = 1;
    @(posedge clk);
    #1;
    events[s][index] = 0;
  endtask

  task automatic wait_state(input int s, input logic [2:0] want, input int limit,
                            input string what);
    int n = 0;
    while (state[s] !== want && n < limit) begin
      @(posedge clk);
      #1;
      n++;
    end
    check(state[s] === want, $sformatf(
          "%s: side %0d in state %0d after %0d cycles, expected %0d", what, s, state[s], n, want));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // Reset values from the register map
  localparam int GLOBALS = 12;
  logic [11:0] global_addr[GLOBALS] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h024,
      12'h028,
      12'h02C
  };
  logic [31:0] global_reset[GLOBALS] = '{0, 0, 0, 0, 32, 96, 512, 32, 1024, 8, 4, 8192};
  logic [11:0] array_base[6] = '{12'h100, 12'h120, 12'h140, 12'h160, 12'h180, 12'h1A0};
  logic [31:0] array_reset[6] = '{64, 3, 64, 15, 128, 128};

  // Out-of-range writes and the value each must leave
  typedef struct {
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] want;
  } clamp_t;

  clamp_t clamps[$] = '{
      '{12'h014, 0, 1},
      '{12'h014, 97, 96},
      '{12'h014, 200, 96},
      '{12'h014, 50, 50},
      '{12'h014, 32'hFFFF_FFFF, 96},
      '{12'h010, 0, 1},
      '{12'h010, 2049, 2048},
      '{12'h010, 2048, 2048},
      '{12'h010, 32'h1_0000, 2048},
      '{12'h010, 100, 100},
      '{12'h104, 2049, 2048},
      '{12'h104, 2048, 2048},
      '{12'h104, 5, 5},
      '{12'h11C, 32'h8000_0000, 2048},
      '{12'h164, 0, 1},
      '{12'h164, 200, 200},
      '{12'h17C, 32'h100, 1},
      '{12'h17C, 32'h1FF, 255},
      '{12'h1A4, 1025, 1024},
      '{12'h1A4, 1024, 1024},
      '{12'h1BC, 7, 7},
      '{12'h1A0, 32'hFFFF, 1024},
      '{12'h124, 32'hF, 7},
      '{12'h144, 32'h1234, 12'h234},
      '{12'h018, 32'h12345, 16'h2345},
      '{12'h01C, 32'hABCDE, 16'hBCDE},
      '{12'h020, 32'h1_0001, 1},
      '{12'h024, 32'h1FF, 8'hFF},
      '{12'h028, 32'h305, 5},
      '{12'h02C, 32'h12_3456, 20'h2_3456},
      '{12'h00C, 32'hFF, 5'h1F}
  };

  logic [11:0] unmapped[$] = '{
      12'h034,
      12'h038,
      12'h0FC,
      12'h1C0,
      12'h1FC,
      12'h23C,
      12'h240,
      12'h300,
      12'hFFC,
      12'h101,
      12'h002,
      12'h203
  };

  // Drive the PHY retrain of side s: ack, link down at both ends, training, link up
  task automatic phy_retrain(input int s, input int train_cycles);
    int n = 0;
    while (!retrain_req[s] && n < 200) begin
      @(posedge clk);
      #1;
      n++;
    end
    check(retrain_req[s], $sformatf("side %0d: no phy_retrain_req", s));
    wait_cycles(2);
    link_up[0] = 0;
    link_up[1] = 0;
    retrain_ack[s] = 1;
    wait_cycles(2);
    check(!retrain_req[s], $sformatf("side %0d: phy_retrain_req did not fall on ack", s));
    wait_cycles(train_cycles);
    retrain_ack[s] = 0;
    wait_cycles(2);
    link_up[0] = 1;
    link_up[1] = 1;
  endtask

  // Drive a retrain that both sides asked for
  task automatic phy_retrain_both(input int train_cycles);
    int n = 0;
    while (!(retrain_req[0] && retrain_req[1]) && n < 200) begin
      @(posedge clk);
      #1;
      n++;
    end
    check(retrain_req[0] && retrain_req[1], "no phy_retrain_req from both sides");
    wait_cycles(2);
    link_up[0] = 0;
    link_up[1] = 0;
    retrain_ack[0] = 1;
    retrain_ack[1] = 1;
    wait_cycles(2);
    check(!retrain_req[0] && !retrain_req[1], "phy_retrain_req did not fall on ack");
    wait_cycles(train_cycles);
    retrain_ack[0] = 0;
    retrain_ack[1] = 0;
    wait_cycles(2);
    link_up[0] = 1;
    link_up[1] = 1;
  endtask

  task automatic expect_session(input string what);
    logic [31:0] tags_a;
    logic [31:0] tags_b;
    read_reg(0, 12'h030, tags_a);
    read_reg(1, 12'h030, tags_b);
    check(state[0] == ACTIVE && state[1] == ACTIVE, $sformatf(
          "%s: states %0d and %0d", what, state[0], state[1]));
    check(tags_a[9:0] == tags_b[25:16] && tags_b[9:0] == tags_a[25:16], $sformatf(
          "%s: tags A %08h, B %08h are not one session", what, tags_a, tags_b));
  endtask

  task automatic bring_up(input string what);
    owed[0] = 0;
    owed[1] = 0;
    count_answers = 1;
    link_up[0] = 1;
    link_up[1] = 1;
    wait_state(0, ACTIVE, 400, what);
    wait_state(1, ACTIVE, 400, what);
    wait_cycles(60);
    expect_session(what);
    check(owed[0] == 0 && owed[1] == 0, $sformatf(
          "%s: answers still owed, %0d and %0d", what, owed[0], owed[1]));
    count_answers = 0;
  endtask

  // Check side A after a collision: INIT with the expected flushes and own
  // tag, and either the peer tag kept and answered with INIT_ACK, or no
  // peer tag and an INIT. IRQ_STATUS is read before the flit when asked.
  task automatic expect_after_collision(input string what, input int flushes,
                                        input int want_flushes, input logic [31:0] tags_before,
                                        input bit kept, input logic [9:0] tag,
                                        input bit check_irq, input int sent_before,
                                        input int limit);
    logic [31:0] tags;
    logic [9:0] own;
    own = tags_before[9:0] + 10'(want_flushes);
    read_reg(0, 12'h030, tags);
    check(state[0] == INIT && flushes == want_flushes, $sformatf(
          "%s: state %0d and %0d flushes, expected INIT and %0d", what, state[0], flushes,
          want_flushes));
    if (kept)
      check(tags[9:0] == own && tags[31] && tags[25:16] == tag, $sformatf(
            "%s: TAGS %08h, expected own %0d and peer %0d recorded", what, tags, own, tag));
    else
      check(tags[9:0] == own && !tags[31], $sformatf(
            "%s: TAGS %08h, expected own %0d and no peer", what, tags, own));
    if (check_irq) expect_reg(0, 12'h008, 5'b00100, {"IRQ_STATUS after ", what});
    if (kept) expect_flit_from_a(what, sent_before, limit, SUB_INIT_ACK, tags[9:0], tag);
    else expect_flit_from_a(what, sent_before, limit, SUB_INIT, tags[9:0], 0);
  endtask

  // Write CTRL.REINIT of side A so that it takes effect in the cycle in
  // which side A uses the given flit from the peer. Side B must be held in
  // reset, so that only this flit reaches side A.
  task automatic reinit_collision(input string what, input logic [2:0] subtype,
                                  input logic [9:0] tag, input logic [9:0] echo,
                                  input logic active, output logic [31:0] tags_before,
                                  output int flush_count, output int sent_before);
    flit_t f;
    int collisions;
    check(channel[1].size() == 0, $sformatf("%s: flits to side A still in flight", what));
    read_reg(0, 12'h030, tags_before);
    write_reg(0, 12'h008, 5'b11111);
    collisions = reinit_with_flit;

    // Deliver the flit in the cycle after the setup phase of the write
    f.at = cycle + 1;
    f.subtype = subtype;
    f.tag = tag;
    f.echo = echo;
    f.active = active;
    channel[1].push_back(f);
    flush_count = flushes_a;
    write_reg(0, 12'h000, 1);
    wait_cycles(1);
    sent_before = sent_count[0];
    check(reinit_with_flit == collisions + 1, $sformatf(
          "%s: the flit and the REINIT write were not used in one cycle", what));
    wait_cycles(3);
    flush_count = flushes_a - flush_count;
  endtask

  // Wait for the next flit from side A and check its content
  task automatic expect_flit_from_a(input string what, input int sent_before, input int limit,
                                    input logic [2:0] subtype, input logic [9:0] tag,
                                    input logic [9:0] echo);
    int n = 0;
    while (sent_count[0] == sent_before && n < limit) begin
      wait_cycles(1);
      n++;
    end
    check(sent_count[0] == sent_before + 1, $sformatf(
          "%s: side A sent %0d flits, expected one", what, sent_count[0] - sent_before));
    check(last_flit[0].subtype == subtype && last_flit[0].tag == tag &&
          last_flit[0].echo == echo && !last_flit[0].active, $sformatf(
          "%s: side A sent subtype %0d tag %0d echo %0d active %0b, expected subtype %0d tag %0d echo %0d active 0",
          what, last_flit[0].subtype, last_flit[0].tag, last_flit[0].echo, last_flit[0].active,
          subtype, tag, echo));
  endtask

  // Answer side A's last flit as a peer in INIT would, and check that side
  // A enters ACTIVE with the session
  task automatic finish_handshake(input string what, input logic [9:0] peer);
    logic [31:0] tags;
    read_reg(0, 12'h030, tags);
    send(1, SUB_INIT_ACK, peer, tags[9:0], 1);
    wait_state(0, ACTIVE, DELAY + 10, what);
    read_reg(0, 12'h030, tags);
    check(tags[31] && tags[25:16] == peer, $sformatf("%s: TAGS %08h, expected peer %0d", what, tags,
                                                     peer));
    wait_cycles(10);
  endtask

  // Retrains of side A started in the cycle of a data flit commit
  localparam int START_FALL = 0;
  localparam int START_WRITE = 1;
  localparam int START_REPLAY = 2;
  string start_name[3] = '{"link fall", "CTRL.RETRAIN", "replay request"};

  bit request_seen = 0;

  always @(posedge clk) begin
    if (retrain_req[0]) request_seen <= 1;
  end

  // Start a retrain of side A in the cycle in which the packer commits a
  // data flit, with nothing else unacked, and check the entry 10 cycles
  // later. The flit counts as unacked, so RETRAINS grows to 1 within the
  // limit and a limit of 0 fails the link.
  task automatic retrain_at_commit(input int start, input int limit);
    logic [31:0] status;
    logic [31:0] irq_status;
    logic [31:0] count_before;
    logic [31:0] count_after;
    string what;
    bit in_limit;
    what = $sformatf("%s with a commit, RETRAIN_LIMIT %0d", start_name[start], limit);
    in_limit = limit != 0;
    $display("lnk: %s", what);

    // Idle link, nothing unacked
    write_reg(0, 12'h028, limit);
    write_reg(0, 12'h008, 5'b11111);
    read_reg(0, 12'h220, count_before);
    read_reg(0, 12'h004, status);
    check(state[0] == ACTIVE && tx_en[0] && !rp_unacked[0] && status[23:16] == 0, $sformatf(
          "%s: STATUS %08h before the commit", what, status));
    request_seen = 0;

    // Commit and start in one cycle. A CTRL.RETRAIN write takes effect in
    // the cycle after its access phase, where write_reg returns.
    case (start)
      START_FALL: begin
        link_up[0] = 0;
        link_up[1] = 0;
      end
      START_WRITE: write_reg(0, 12'h000, 2);
      default: rp_retrain_req[0] = 1;
    endcase
    commit[0]  = 1;
    tx_idle[0] = 0;
    #1;
    check(side[0].u_dut.retrain_trigger, $sformatf("%s: no retrain trigger in the commit cycle",
                                                   what));

    // The replay controller shows the flit as unacked from the next cycle
    wait_cycles(1);
    commit[0] = 0;
    rp_unacked[0] = 1;
    wait_cycles(3);
    tx_idle[0] = 1;
    wait_cycles(6);
    if (start == START_REPLAY) rp_retrain_req[0] = 0;

    read_reg(0, 12'h004, status);
    read_reg(0, 12'h008, irq_status);
    read_reg(0, 12'h220, count_after);
    if (in_limit) begin
      check(status[2:0] == RETRAIN && status[23:16] == 1, $sformatf(
            "%s: STATUS %08h, expected RETRAIN and RETRAINS 1", what, status));
      check(!irq_status[0], $sformatf("%s: IRQ_STATUS.FAILED set", what));
      check(count_after == count_before + 1, $sformatf(
            "%s: RETRAIN counter %0d to %0d, expected one more", what, count_before, count_after));
      if (start == START_FALL)
        check(!request_seen, $sformatf("%s: phy_retrain_req raised after a fall", what));
      else check(request_seen, $sformatf("%s: no phy_retrain_req", what));
    end else begin
      check(status[2:0] == FAILED && status[23:16] == 0, $sformatf(
            "%s: STATUS %08h, expected FAILED and RETRAINS 0", what, status));
      check(irq_status[0], $sformatf("%s: IRQ_STATUS.FAILED clear", what));
      check(count_after == count_before, $sformatf(
            "%s: RETRAIN counter %0d to %0d, expected no count", what, count_before, count_after));
      check(!request_seen, $sformatf("%s: phy_retrain_req raised on the way to FAILED", what));
    end

    // Finish the retrain, or re-init out of FAILED, and leave nothing unacked
    if (start == START_FALL) begin
      wait_cycles(30);
      link_up[0] = 1;
      link_up[1] = 1;
    end else if (in_limit) begin
      phy_retrain(0, 10);
    end
    if (in_limit) begin
      wait_state(0, ACTIVE, 20, {"relink after ", what});
      wait_state(1, ACTIVE, 20, {"far end relink after ", what});
      read_reg(0, 12'h004, status);
      check(status[23:16] == 1, $sformatf("%s: RETRAINS %0d after link-up, expected 1", what,
                                          status[23:16]));
      rp_unacked[0] = 0;
      rp_ack_progress[0] = 1;
      wait_cycles(1);
      rp_ack_progress[0] = 0;
    end else begin
      rp_unacked[0] = 0;
      write_reg(0, 12'h000, 1);
      wait_state(0, ACTIVE, 400, {"re-init after ", what});
      wait_state(1, ACTIVE, 400, {"far end after ", what});
      wait_cycles(60);
      expect_session({"after ", what});
    end
    read_reg(0, 12'h004, status);
    check(status[23:16] == 0, $sformatf("%s: RETRAINS %0d at the end, expected 0", what,
                                        status[23:16]));
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] value_b;
    bit err;
    int n;
    int flushes;

    for (int s = 0; s < 2; s++) begin
      rst_n[s] = 1;
      psel[s] = 0;
      penable[s] = 0;
      pwrite[s] = 0;
      paddr[s] = 0;
      pwdata[s] = 0;
      link_up[s] = 0;
      retrain_ack[s] = 0;
      rp_retrain_req[s] = 0;
      rp_unacked[s] = 0;
      rp_ack_progress[s] = 0;
      rp_flush_busy[s] = 0;
      tx_idle[s] = 1;
      commit[s] = 0;
      events[s] = 0;
      lost_cnt[s] = 0;
      init_valid[s] = 0;
      init_subtype[s] = 0;
      init_tag[s] = 0;
      init_echo[s] = 0;
      init_active[s] = 0;
    end
    #1;
    rst_n[0] = 0;
    rst_n[1] = 0;
    wait_cycles(3);
    check(!pready[0] && !pready[1], "pready high in reset");

    // APB access starting in the first cycle after reset
    $display("lnk: access in the first cycle after reset");
    rst_n[0] = 1;
    rst_n[1] = 1;
    apb(0, 0, 12'h010, 0, value, err);
    check(!err && value == 32, $sformatf("first access: BE_MAX %0d, pslverr %0b", value, err));

    $display("lnk: reset values");
    for (int i = 0; i < GLOBALS; i++) expect_reg(0, global_addr[i], global_reset[i], "reset value");
    expect_reg(0, 12'h030, 0, "TAGS reset");
    for (int a = 0; a < 6; a++)
    for (int c = 0; c < 8; c++)
    expect_reg(0, array_base[a] + 4 * c, array_reset[a], "class reset value");
    for (int i = 0; i < 15; i++) expect_reg(0, 12'h200 + 4 * i, 0, "counter reset value");
    check(state[0] == DOWN && !tx_en[0] && !ctrl_req[0] && !retrain_req[0] && !irq[0],
          "outputs after reset");

    $display("lnk: writes, read-back and out-of-range values");
    foreach (clamps[i]) begin
      write_reg(0, clamps[i].addr, clamps[i].data);
      expect_reg(0, clamps[i].addr, clamps[i].want, $sformatf("write of %08h", clamps[i].data));
    end
    write_reg(0, 12'h00C, 0);

    $display("lnk: unmapped addresses and read-only registers");
    foreach (unmapped[i]) begin
      apb(0, 0, unmapped[i], 0, value, err);
      check(err, $sformatf("read of unmapped %03h gave no pslverr", unmapped[i]));
      apb(0, 1, unmapped[i], 32'hFFFF_FFFF, value, err);
      check(err, $sformatf("write of unmapped %03h gave no pslverr", unmapped[i]));
    end
    write_reg(0, 12'h004, 32'hFFFF_FFFF);
    expect_reg(0, 12'h004, 0, "STATUS after a write");
    write_reg(0, 12'h030, 32'hFFFF_FFFF);
    expect_reg(0, 12'h030, 0, "TAGS after a write");
    expect_reg(0, 12'h000, 0, "CTRL reads zero");

    $display("lnk: receive allocation sum");
    write_reg(0, 12'h180, 129, 1);
    expect_reg(0, 12'h180, 128, "refused RX_ALLOC write");
    write_reg(0, 12'h184, 32'h1_0000, 1);
    expect_reg(0, 12'h184, 128, "refused large RX_ALLOC write");
    write_reg(0, 12'h180, 100);
    write_reg(0, 12'h184, 156);
    expect_reg(0, 12'h184, 156, "RX_ALLOC within the sum");
    write_reg(0, 12'h188, 129, 1);
    write_reg(0, 12'h19C, 0);
    write_reg(0, 12'h188, 256);
    expect_reg(0, 12'h188, 256, "RX_ALLOC after freeing class 7");
    write_reg(0, 12'h184, 157, 1);
    check(cfg_rx_alloc[0][10:0] == 128 && cfg_rx_alloc[0][21:11] == 128,
          "sampled RX_ALLOC changed outside INIT");
    check(cfg_credit_limit[0][43:33] == 128, "sampled CREDIT_LIMIT changed outside INIT");

    $display("lnk: counters");
    for (int i = 0; i < 15; i++) begin
      if (i == 8) continue;
      repeat (i + 1) pulse_event(0, i);
      expect_reg(0, 12'h200 + 4 * i, i + 1, $sformatf("counter %0d", i));
    end
    lost_cnt[0]   = 3;
    events[0][14] = 1;
    wait_cycles(1);
    lost_cnt[0]   = 0;
    events[0][14] = 0;
    lost_cnt[0]   = 4;
    wait_cycles(1);
    lost_cnt[0] = 0;
    expect_reg(0, 12'h238, 15 + 8, "LOST_CELLS sum");
    write_reg(0, 12'h204, 32'h1234);
    expect_reg(0, 12'h204, 0, "SEQ_ERR after a clear");
    apb(0, 1, 12'h200, 0, value, err, 0);
    expect_reg(0, 12'h200, 1, "CRC_ERR cleared with an increment in the same cycle");
    apb(0, 1, 12'h238, 0, value, err, 14, 3);
    expect_reg(0, 12'h238, 4, "LOST_CELLS cleared with an increment of 4 in the same cycle");
    apb(0, 0, 12'h208, 0, value, err, 2);
    check(value == 3, $sformatf("HDR_ERR read in an increment cycle gave %0d", value));
    expect_reg(0, 12'h208, 4, "HDR_ERR after the increment");

    $display("lnk: interrupt");
    expect_reg(0, 12'h008, 5'b11000, "IRQ_STATUS from credit and lost events");
    check(!irq[0], "irq with every cause disabled");
    write_reg(0, 12'h00C, 5'b01000);
    wait_cycles(1);
    check(irq[0], "irq not raised for an enabled cause");
    write_reg(0, 12'h008, 5'b01000);
    expect_reg(0, 12'h008, 5'b10000, "IRQ_STATUS after write-one-to-clear");
    check(!irq[0], "irq still high after clear");
    apb(0, 1, 12'h008, 5'b01000, value, err, 13);
    expect_reg(0, 12'h008, 5'b11000, "IRQ_STATUS set and cleared in one cycle");
    write_reg(0, 12'h008, 5'b11111);
    write_reg(0, 12'h00C, 5'b11111);
    expect_reg(0, 12'h008, 0, "IRQ_STATUS cleared");

    $display("lnk: INIT handshake with the peer model");
    use_model = 1;
    write_reg(0, 12'h1A0, 200);
    bring_up("handshake with model");
    check(state[0] == ACTIVE && model_state == ACTIVE, "model handshake did not finish");
    read_reg(0, 12'h030, value);
    check(value[9:0] == model_peer && value[25:16] == model_own, $sformatf(
          "model session: TAGS %08h, model own %0d peer %0d", value, model_own, model_peer));
    check(
        cfg_rx_alloc[0][10:0] == 100 && cfg_rx_alloc[0][21:11] == 156 && cfg_rx_alloc[0][87:77] == 0,
        "RX_ALLOC not sampled on entry to INIT");
    check(cfg_credit_limit[0][10:0] == 200, "CREDIT_LIMIT not sampled on entry to INIT");
    check(tx_en[0], "lk_tx_en low in ACTIVE");

    $display("lnk: peer re-init while ACTIVE");
    write_reg(0, 12'h008, 5'b11111);
    flushes = 0;
    owed[0] = 0;
    owed[1] = 0;
    count_answers = 1;
    fork
      begin
        model_enter_init();
      end
      begin
        repeat (100) begin
          @(posedge clk);
          if (flush[0]) flushes++;
        end
      end
    join
    check(flushes == 1, $sformatf("peer INIT gave %0d flushes", flushes));
    wait_state(0, ACTIVE, 300, "after peer re-init");
    wait_cycles(60);
    expect_reg(0, 12'h008, 5'b00100, "IRQ_STATUS after peer INIT");
    read_reg(0, 12'h030, value);
    check(value[9:0] == model_peer && value[25:16] == model_own && model_state == ACTIVE, $sformatf(
          "after peer re-init: TAGS %08h, model own %0d peer %0d", value, model_own, model_peer));
    check(owed[0] == 0 && owed[1] == 0, "answers owed after peer re-init");
    count_answers = 0;

    $display("lnk: software re-init with the peer model");
    write_reg(0, 12'h008, 5'b11111);
    owed[0] = 0;
    owed[1] = 0;
    count_answers = 1;
    write_reg(0, 12'h000, 1);
    wait_cycles(1);
    check(flush[0] || state[0] == INIT, "software re-init gave no flush");
    wait_state(0, ACTIVE, 300, "after software re-init");
    wait_cycles(60);
    read_reg(0, 12'h030, value);
    check(value[9:0] == model_peer && value[25:16] == model_own && model_state == ACTIVE, $sformatf(
          "after software re-init: TAGS %08h, model own %0d peer %0d", value, model_own, model_peer
          ));
    expect_reg(0, 12'h008, 0, "IRQ_STATUS after software re-init");
    check(owed[0] == 0 && owed[1] == 0, "answers owed after software re-init");
    count_answers = 0;

    $display("lnk: INIT_ACK flits seen in ACTIVE");
    n = sent_count[0];
    send(1, SUB_INIT_ACK, model_own, model_peer + 1, 0);
    send(1, SUB_INIT_ACK, model_own, model_peer, 1);
    wait_cycles(60);
    check(sent_count[0] == n && state[0] == ACTIVE,
          "INIT_ACK with a foreign echo or the active bit was answered");
    send(1, SUB_INIT_ACK, model_own, model_peer, 0);
    wait_cycles(60);
    check(sent_count[0] == n + 1 && state[0] == ACTIVE && !flush[0],
          "INIT_ACK without the active bit was not answered once");
    check(last_tag[0] == model_peer, "answer carries a wrong tag");

    $display("lnk: INIT_ACK with a new sender tag in ACTIVE");
    write_reg(0, 12'h008, 5'b11111);
    send(1, SUB_INIT_ACK, model_own + 1, model_peer, 0);
    wait_cycles(DELAY + 4);
    check(state[0] == INIT, "INIT_ACK with a new sender tag was not taken as an INIT");
    read_reg(0, 12'h008, value);
    check(value[2], "no peer INIT interrupt for an INIT_ACK with a new sender tag");

    $display("lnk: two bridges, reset of both in ACTIVE, then bring-up");
    rst_n[0]   = 0;
    rst_n[1]   = 0;
    link_up[0] = 0;
    link_up[1] = 0;
    use_model  = 0;
    wait_cycles(2);
    check(state[0] == DOWN && state[1] == DOWN && !pready[0] && !tx_en[0], "both bridges in reset");
    rst_n[0] = 1;
    rst_n[1] = 1;
    wait_cycles(5);
    check(state[0] == DOWN && state[1] == DOWN, "DOWN with the link down");

    // Stay silent for 128 cycles after reset, then ask for the first INIT
    link_up[0] = 1;
    link_up[1] = 1;
    n = 5;
    while (!ctrl_req[0] && n < 400) begin
      wait_cycles(1);
      n++;
    end
    $display("lnk: first INIT request %0d cycles after reset", n);
    check(n >= 128 && n <= 130, $sformatf(
          "first INIT request %0d cycles after reset, expected 128 to 130", n));
    bring_up("two bridges");

    $display("lnk: overlapping re-init, 36 cycles apart");
    for (int trial = 0; trial < 4; trial++) begin
      write_reg(trial % 2, 12'h000, 1);
      wait_cycles(36 - 2 + trial);
      write_reg(1 - trial % 2, 12'h000, 1);
      wait_cycles(400);
      expect_session($sformatf("overlapping re-init %0d", trial));
    end

    $display("lnk: retrain on the replay threshold");
    write_reg(0, 12'h008, 5'b11111);
    write_reg(1, 12'h008, 5'b11111);
    rp_unacked[0] = 1;
    tx_idle[0] = 0;
    rp_retrain_req[0] = 1;
    wait_cycles(3);
    check(!tx_en[0] && state[0] == ACTIVE && !retrain_req[0], "stop before the packer is idle");
    wait_cycles(10);
    check(state[0] == ACTIVE && !retrain_req[0], "retrain started with the packer busy");
    tx_idle[0] = 1;
    fork
      phy_retrain(0, 100);
    join
    wait_state(0, ACTIVE, 20, "relink after threshold retrain");
    wait_state(1, ACTIVE, 20, "far end relink");
    check(tx_en[0] && tx_en[1], "lk_tx_en low after relink");
    read_reg(0, 12'h004, value);
    check(value[23:16] == 1, $sformatf("retrain count %0d after one retrain", value[23:16]));
    expect_reg(0, 12'h220, 1, "RETRAIN counter");
    expect_reg(1, 12'h220, 1, "far end RETRAIN counter");
    expect_reg(0, 12'h008, 5'b00000, "IRQ_STATUS at the requesting end after retrain");
    expect_reg(1, 12'h008, 5'b00010, "IRQ_STATUS at the far end after retrain");
    rp_retrain_req[0]  = 0;
    rp_ack_progress[0] = 1;
    wait_cycles(1);
    rp_ack_progress[0] = 0;
    read_reg(0, 12'h004, value);
    check(value[23:16] == 0, "retrain count not cleared by ack progress");

    $display("lnk: software retrain request");
    write_reg(0, 12'h000, 2);
    phy_retrain(0, 50);
    wait_state(0, ACTIVE, 20, "relink after software retrain");
    wait_state(1, ACTIVE, 20, "far end relink");

    $display("lnk: link loss in ACTIVE");
    link_up[0] = 0;
    link_up[1] = 0;
    wait_cycles(5);
    check(state[0] == RETRAIN && state[1] == RETRAIN && !retrain_req[0] && !retrain_req[1],
          "link loss did not enter RETRAIN");
    wait_cycles(100);
    link_up[0] = 1;
    link_up[1] = 1;
    wait_state(0, ACTIVE, 20, "relink after link loss");
    wait_state(1, ACTIVE, 20, "relink after link loss");

    $display("lnk: short link drop while the packer is busy");
    tx_idle[0] = 0;
    link_up[0] = 0;
    link_up[1] = 0;
    wait_cycles(1);
    check(state[0] == RETRAIN && state[1] == RETRAIN && !tx_en[0],
          "link drop with the packer busy did not enter RETRAIN at once");
    link_up[0] = 1;
    link_up[1] = 1;
    wait_state(0, ACTIVE, 3, "relink after a short drop");
    wait_state(1, ACTIVE, 3, "far end after a short drop");
    check(!retrain_req[0] && !retrain_req[1], "retrain requested after the PHY had dropped the link");
    tx_idle[0] = 1;

    $display("lnk: link drop of one cycle while a requested stop waits for the packer");
    tx_idle[0] = 0;
    write_reg(0, 12'h000, 2);
    wait_cycles(4);
    check(state[0] == ACTIVE && !tx_en[0] && !retrain_req[0], "requested stop not held for the packer");
    link_up[0] = 0;
    link_up[1] = 0;
    wait_cycles(1);
    link_up[0] = 1;
    link_up[1] = 1;
    check(state[0] == RETRAIN && state[1] == RETRAIN, "link drop did not end the requested stop at once");
    wait_state(0, ACTIVE, 3, "relink after a drop during a requested stop");
    wait_state(1, ACTIVE, 3, "far end after a drop during a requested stop");
    check(!retrain_req[0], "retrain requested after the PHY had dropped the link");
    tx_idle[0] = 1;
    wait_cycles(10);
    check(state[0] == ACTIVE && tx_en[0], "the drop did not take the place of the requested retrain");

    $display("lnk: retrain count held at zero with nothing unacked");
    rp_unacked[0] = 0;
    for (int i = 0; i < 6; i++) begin
      write_reg(0, 12'h000, 2);
      phy_retrain(0, 10);
      wait_state(0, ACTIVE, 20, "retrain with nothing unacked");
    end
    read_reg(0, 12'h004, value);
    check(value[23:16] == 0, $sformatf("retrain count %0d with nothing unacked", value[23:16]));

    $display("lnk: request rising in the cycle the link falls");
    write_reg(0, 12'h000, 2);
    begin
      int n = 0;
      while (!retrain_req[0] && n < 50) begin
        @(posedge clk);
        #1;
        n++;
      end
    end
    check(retrain_req[0] && state[0] == RETRAIN, "no request for the retrain");
    link_up[0] = 0;
    link_up[1] = 0;
    wait_cycles(1);
    check(!retrain_req[0], "request kept after the link fell in its first cycle");
    link_up[0] = 1;
    link_up[1] = 1;
    wait_state(0, ACTIVE, 3, "relink after a withdrawn request");
    wait_state(1, ACTIVE, 3, "far end after a withdrawn request");
    check(!retrain_req[0], "request raised again after the relink");

    $display("lnk: retrain limit");
    write_reg(0, 12'h028, 2);
    write_reg(0, 12'h008, 5'b11111);
    rp_unacked[0] = 1;
    for (int i = 0; i < 2; i++) begin
      write_reg(0, 12'h000, 2);
      phy_retrain(0, 10);
      wait_state(0, ACTIVE, 20, "retrain within the limit");
    end
    write_reg(0, 12'h000, 2);
    wait_state(0, FAILED, 20, "third retrain past a limit of 2");
    wait_cycles(2);
    check(!tx_en[0] && !retrain_req[0], "FAILED with transmit or request active");
    expect_reg(0, 12'h008, 5'b00001, "IRQ_STATUS after FAILED by limit");
    wait_cycles(20);
    check(state[0] == FAILED, "FAILED left without software");

    $display("lnk: re-init from FAILED");
    write_reg(0, 12'h000, 1);
    wait_cycles(1);
    check(state[0] == INIT, "re-init from FAILED did not enter INIT");
    rp_unacked[0] = 0;
    wait_state(0, ACTIVE, 400, "after re-init from FAILED");
    wait_state(1, ACTIVE, 400, "far end after re-init from FAILED");
    wait_cycles(60);
    expect_session("after FAILED");

    for (int start = START_FALL; start <= START_REPLAY; start++) begin
      retrain_at_commit(start, 255);
      retrain_at_commit(start, 0);
    end
    write_reg(0, 12'h028, 2);

    $display("lnk: retrain time-out");
    write_reg(0, 12'h02C, 300);
    write_reg(0, 12'h008, 5'b11111);
    rp_unacked[0] = 1;
    write_reg(0, 12'h000, 2);
    n = 0;
    while (!retrain_req[0] && n < 50) begin
      wait_cycles(1);
      n++;
    end
    n = 0;
    while (state[0] == RETRAIN && n < 1000) begin
      wait_cycles(1);
      n++;
    end
    check(state[0] == FAILED, "retrain without ack did not time out");
    check(n >= 299 && n <= 303, $sformatf("time-out after %0d cycles, expected about 300", n));
    wait_cycles(2);
    expect_reg(0, 12'h008, 5'b00001, "IRQ_STATUS after time-out");
    retrain_ack[0] = 1;
    wait_cycles(2);
    check(!retrain_req[0], "request not withdrawn on a late ack");
    retrain_ack[0] = 0;

    $display("lnk: reset of one bridge in ACTIVE");
    write_reg(0, 12'h000, 1);
    rp_unacked[0] = 0;
    wait_state(0, ACTIVE, 400, "before reset");
    wait_state(1, ACTIVE, 400, "before reset");
    wait_cycles(60);
    write_reg(1, 12'h008, 5'b11111);
    write_reg(1, 12'h00C, 5'b00100);
    rst_n[0] = 0;
    wait_cycles(2);
    check(state[0] == DOWN && !pready[0] && !ctrl_req[0] && !tx_en[0], "outputs in reset");
    #3 rst_n[0] = 1;
    apb(0, 0, 12'h030, 0, value, err);
    check(!err && value == 0, $sformatf("TAGS in the first access after reset %08h", value));
    wait_state(0, ACTIVE, 400, "after reset");
    wait_state(1, ACTIVE, 400, "far end after reset");
    wait_cycles(60);
    expect_session("after reset of A");
    check(irq[1], "far end raised no peer INIT interrupt");

    $display("lnk: STATUS.REWINDS restarts on entry to RETRAIN");
    write_reg(0, 12'h008, 5'b11111);
    rp_unacked[0] = 1;
    repeat (3) pulse_event(0, 6);
    read_reg(0, 12'h004, value);
    check(value[15:8] == 3, $sformatf("REWINDS %0d after three rewinds", value[15:8]));
    rp_retrain_req[0] = 1;
    fork
      phy_retrain(0, 10);
      begin
        n = 0;
        while (!retrain_start[0] && n < 50) begin
          wait_cycles(1);
          n++;
        end
        rp_retrain_req[0] = 0;
        wait_cycles(1);
        read_reg(0, 12'h004, value);
        check(value[2:0] == RETRAIN && value[15:8] == 0, $sformatf(
              "STATUS %08h in RETRAIN, expected REWINDS 0", value));
      end
    join
    wait_state(0, ACTIVE, 20, "relink after the rewind threshold");
    wait_state(1, ACTIVE, 20, "far end relink");
    read_reg(0, 12'h004, value);
    check(value[15:8] == 0, $sformatf("REWINDS %0d after link-up", value[15:8]));
    events[0][6] = 1;
    rp_ack_progress[0] = 1;
    wait_cycles(1);
    events[0][6] = 0;
    rp_ack_progress[0] = 0;
    read_reg(0, 12'h004, value);
    check(value[15:8] == 1, $sformatf("REWINDS %0d after a rewind with ack progress", value[15:8]));
    rp_unacked[0] = 0;

    $display("lnk: LINK_DOWN when both sides ask for the retrain");
    write_reg(0, 12'h008, 5'b11111);
    write_reg(1, 12'h008, 5'b11111);
    fork
      write_reg(0, 12'h000, 2);
      write_reg(1, 12'h000, 2);
    join
    phy_retrain_both(10);
    wait_state(0, ACTIVE, 20, "relink after a retrain from both sides");
    wait_state(1, ACTIVE, 20, "relink after a retrain from both sides");
    expect_reg(0, 12'h008, 5'b00000, "IRQ_STATUS at A after a retrain from both sides");
    expect_reg(1, 12'h008, 5'b00000, "IRQ_STATUS at B after a retrain from both sides");

    $display("lnk: LINK_DOWN when the far side's stop waits for its packer");
    tx_idle[1] = 0;
    write_reg(1, 12'h000, 2);
    write_reg(0, 12'h000, 2);
    check(state[1] == ACTIVE && !tx_en[1], "far side's requested stop not held for its packer");
    phy_retrain(0, 10);
    tx_idle[1] = 1;
    wait_state(0, ACTIVE, 20, "relink after a retrain during a held stop");
    wait_state(1, ACTIVE, 20, "relink after a retrain during a held stop");
    expect_reg(0, 12'h008, 5'b00000, "IRQ_STATUS at A after a retrain during a held stop");
    expect_reg(1, 12'h008, 5'b00000, "IRQ_STATUS at B after a retrain during a held stop");

    $display("lnk: LINK_DOWN on a link fall in INIT");
    write_reg(0, 12'h008, 5'b11111);
    write_reg(1, 12'h008, 5'b11111);
    fork
      write_reg(0, 12'h000, 1);
      write_reg(1, 12'h000, 1);
    join
    wait_cycles(3);
    check(state[0] == INIT && state[1] == INIT, "both sides not in INIT after re-init");
    link_up[0] = 0;
    link_up[1] = 0;
    wait_cycles(3);
    check(state[0] == DOWN && state[1] == DOWN, "link fall in INIT did not enter DOWN");
    expect_reg(0, 12'h008, 5'b00010, "IRQ_STATUS at A after a fall in INIT");
    expect_reg(1, 12'h008, 5'b00010, "IRQ_STATUS at B after a fall in INIT");
    bring_up("after a fall in INIT");

    $display("lnk: software re-init during its own flush");
    flush_busy_cycles = 60;
    read_reg(0, 12'h030, value_b);
    flushes = 0;
    fork
      begin
        write_reg(0, 12'h000, 1);
        wait_cycles(3);
        read_reg(0, 12'h004, value);
        check(value[6], "STATUS.FLUSH low during the flush");
        write_reg(0, 12'h000, 1);
        read_reg(0, 12'h004, value);
        check(value[6], "STATUS.FLUSH low after a re-init during the flush");
      end
      begin
        repeat (40) begin
          @(posedge clk);
          if (flush[0]) flushes++;
        end
      end
    join
    check(flushes == 1, $sformatf("re-init during a flush gave %0d flushes", flushes));
    read_reg(0, 12'h030, value);
    check(value[9:0] == value_b[9:0] + 10'd1, $sformatf(
          "own tag %0d after two writes of REINIT, expected %0d", value[9:0], value_b[9:0] + 10'd1
          ));
    wait_state(0, ACTIVE, 400, "after a re-init during a flush");
    wait_state(1, ACTIVE, 400, "far end after a re-init during a flush");
    wait_cycles(60);
    expect_session("after a re-init during a flush");

    $display("lnk: software re-init during a flush started by the peer");
    write_reg(1, 12'h000, 1);
    n = 0;
    while (!flush[0] && n < 100) begin
      wait_cycles(1);
      n++;
    end
    check(flush[0], "peer INIT gave no flush");
    read_reg(0, 12'h030, value_b);
    flushes = 0;
    fork
      write_reg(0, 12'h000, 1);
      begin
        repeat (20) begin
          @(posedge clk);
          if (flush[0]) flushes++;
        end
      end
    join
    check(flushes == 0, $sformatf("re-init during a peer's flush gave %0d flushes", flushes));
    read_reg(0, 12'h030, value);
    check(value[9:0] == value_b[9:0], $sformatf(
          "own tag %0d after a re-init during a flush, expected %0d", value[9:0], value_b[9:0]));
    wait_state(0, ACTIVE, 400, "after a re-init during a peer's flush");
    wait_state(1, ACTIVE, 400, "far end after a re-init during a peer's flush");
    wait_cycles(60);
    expect_session("after a re-init during a peer's flush");
    flush_busy_cycles = 0;
    rp_flush_busy[0]  = 0;
    rp_flush_busy[1]  = 0;

    // Answer side A's INIT around the cycle of its next periodic INIT, with
    // side B held in reset so that only these flits reach A
    $display("lnk: INIT_ACK echo in the cycle of a periodic INIT");
    rst_n[1] = 0;
    for (int offset = -2; offset <= 2; offset++) begin : echo_trial
      flit_t f;
      write_reg(0, 12'h000, 1);
      n = 0;
      while (!(ctrl_req[0] && ctrl_subtype[0] == SUB_INIT) && n < 50) begin
        wait_cycles(1);
        n++;
      end
      check(state[0] == INIT && ctrl_req[0], "no INIT request after re-init");
      f.at = cycle + 30 + offset;
      f.subtype = SUB_INIT_ACK;
      f.tag = 10'h155;
      f.echo = ctrl_tag[0];
      f.active = 0;
      channel[1].push_back(f);
      wait_state(0, ACTIVE, 60, $sformatf("echo at offset %0d", offset));
      repeat (40) begin
        check(!(ctrl_req[0] && ctrl_subtype[0] == SUB_INIT), $sformatf(
              "INIT requested in ACTIVE, echo at offset %0d", offset));
        wait_cycles(1);
      end
    end
    $display("lnk: %0d echoes arrived in the cycle of a periodic INIT", echo_at_periodic);
    check(echo_at_periodic != 0, "no echo arrived in the cycle of a periodic INIT");

    // Collide peer flits with CTRL.REINIT, side B still in reset
    $display("lnk: peer INIT and REINIT in one cycle, in ACTIVE");
    wait_state(0, ACTIVE, 60, "before the collision in ACTIVE");
    wait_cycles(DELAY + 10);
    reinit_collision("INIT in ACTIVE", SUB_INIT, 10'h2A0, 0, 0, value_b, flushes, n);
    expect_after_collision("INIT in ACTIVE", flushes, 1, value_b, 1, 10'h2A0, 1, n, 10);
    finish_handshake("after INIT and REINIT in ACTIVE", 10'h2A0);

    $display("lnk: INIT_ACK with a new sender tag and REINIT in one cycle, in ACTIVE");
    read_reg(0, 12'h030, value_b);
    reinit_collision("new INIT_ACK in ACTIVE", SUB_INIT_ACK, 10'h2A1, value_b[9:0], 0, value_b,
                     flushes, n);
    expect_after_collision("new INIT_ACK in ACTIVE", flushes, 1, value_b, 1, 10'h2A1, 1, n, 10);
    finish_handshake("after a new INIT_ACK and REINIT in ACTIVE", 10'h2A1);

    $display("lnk: peer INIT and REINIT in one cycle, in INIT");
    write_reg(0, 12'h000, 1);
    wait_cycles(10);
    reinit_collision("INIT in INIT", SUB_INIT, 10'h0F0, 0, 0, value_b, flushes, n);
    expect_after_collision("INIT in INIT", flushes, 1, value_b, 1, 10'h0F0, 0, n, 10);
    finish_handshake("after INIT and REINIT in INIT", 10'h0F0);

    // An INIT_ACK that echoes the tag from before the re-init must not
    // complete the new handshake, but its peer tag is recorded
    $display("lnk: INIT_ACK echoing the own tag and REINIT in one cycle, in INIT");
    write_reg(0, 12'h000, 1);
    wait_cycles(10);
    read_reg(0, 12'h030, value_b);
    reinit_collision("old echo in INIT", SUB_INIT_ACK, 10'h0F1, value_b[9:0], 0, value_b, flushes,
                     n);
    expect_after_collision("old echo in INIT", flushes, 1, value_b, 1, 10'h0F1, 0, n, 10);
    finish_handshake("after an old echo and REINIT in INIT", 10'h0F1);

    // A REINIT write during the flush walk is ignored, and the INIT is used
    // as without it
    $display("lnk: peer INIT and REINIT in one cycle, in INIT during the flush walk");
    flush_busy_cycles = 60;
    write_reg(0, 12'h000, 1);
    wait_cycles(10);
    read_reg(0, 12'h004, value);
    check(value[6], "STATUS.FLUSH low before the collision in INIT");
    reinit_collision("INIT in INIT during a flush", SUB_INIT, 10'h155, 0, 0, value_b, flushes, n);
    expect_after_collision("INIT in INIT during a flush", flushes, 0, value_b, 1, 10'h155, 0, n,
                           40);
    finish_handshake("after INIT and REINIT in INIT during a flush", 10'h155);
    wait_cycles(60);

    $display("lnk: peer INIT and REINIT in one cycle, in ACTIVE during the flush walk");
    write_reg(0, 12'h000, 1);
    wait_cycles(10);
    finish_handshake("before the collision in ACTIVE during a flush", 10'h156);
    read_reg(0, 12'h004, value);
    check(value[6] && state[0] == ACTIVE, $sformatf(
          "STATUS %08h before the collision in ACTIVE, expected ACTIVE and FLUSH", value));
    reinit_collision("INIT in ACTIVE during a flush", SUB_INIT, 10'h157, 0, 0, value_b, flushes, n);
    expect_after_collision("INIT in ACTIVE during a flush", flushes, 1, value_b, 1, 10'h157, 1, n,
                           10);
    finish_handshake("after INIT and REINIT in ACTIVE during a flush", 10'h157);
    wait_cycles(60);
    flush_busy_cycles = 0;
    rp_flush_busy[0]  = 0;

    // FAILED ignores a received INIT, so the re-init learns no peer tag
    $display("lnk: peer INIT and REINIT in one cycle, in FAILED");
    write_reg(0, 12'h028, 0);
    rp_unacked[0] = 1;
    write_reg(0, 12'h000, 2);
    wait_state(0, FAILED, 20, "retrain past a limit of 0");
    rp_unacked[0] = 0;
    wait_cycles(DELAY + 10);
    reinit_collision("INIT in FAILED", SUB_INIT, 10'h158, 0, 0, value_b, flushes, n);
    expect_after_collision("INIT in FAILED", flushes, 1, value_b, 0, 10'h158, 0, n, 10);
    finish_handshake("after INIT and REINIT in FAILED", 10'h158);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lnk: FAIL");
    $display("lnk: PASS");
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "lnk: time-out");
  end

endmodule
