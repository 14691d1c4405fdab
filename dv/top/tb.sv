// Back-to-back bridge testbench

module tb;

  import pal_link_pkg::*;
  import pal_top_pkg::*;
  import pal_env_pkg::*;
  import pal_tests_pkg::*;

  // Clock
  bit clk;
  initial clk = 0;
  always #5 clk = ~clk;

  // Interfaces, index 0 is bridge A and 1 is bridge B
  pal_clk_if clk_if (clk);
  pal_die_if die_if[SIDES] (clk);
  pal_phy_if phy_if[SIDES] (clk);
  pal_apb_if apb_if[SIDES] (clk);

  // Bridge ports
  wire rst_n[SIDES];
  wire s_tvalid[SIDES];
  wire s_tready[SIDES];
  wire [511:0] s_tdata[SIDES];
  wire [2:0] s_tid[SIDES];
  wire s_tlast[SIDES];
  wire die_cv[SIDES];
  wire [2:0] die_cc[SIDES];
  wire m_tvalid[SIDES];
  wire m_tready[SIDES];
  wire [511:0] m_tdata[SIDES];
  wire [2:0] m_tid[SIDES];
  wire m_tlast[SIDES];
  wire m_tuser[SIDES];
  wire [7:0] m_xoff[SIDES];
  wire tx_valid[SIDES];
  wire tx_start[SIDES];
  wire [511:0] tx_data[SIDES];
  wire rx_valid[SIDES];
  wire rx_start[SIDES];
  wire [511:0] rx_data[SIDES];
  wire link_up[SIDES];
  wire retrain_req[SIDES];
  wire retrain_ack[SIDES];
  wire psel[SIDES];
  wire penable[SIDES];
  wire pwrite[SIDES];
  wire [11:0] paddr[SIDES];
  wire [31:0] pwdata[SIDES];
  wire [31:0] prdata[SIDES];
  wire pready[SIDES];
  wire pslverr[SIDES];
  wire irq[SIDES];

  pal_bridge_pair u_pair (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_tvalid),
      .s_axis_tready    (s_tready),
      .s_axis_tdata     (s_tdata),
      .s_axis_tid       (s_tid),
      .s_axis_tlast     (s_tlast),
      .die_credit_valid (die_cv),
      .die_credit_class (die_cc),
      .m_axis_tvalid    (m_tvalid),
      .m_axis_tready    (m_tready),
      .m_axis_tdata     (m_tdata),
      .m_axis_tid       (m_tid),
      .m_axis_tlast     (m_tlast),
      .m_axis_tuser     (m_tuser),
      .m_xoff           (m_xoff),
      .phy_tx_valid     (tx_valid),
      .phy_tx_flit_start(tx_start),
      .phy_tx_data      (tx_data),
      .phy_rx_valid     (rx_valid),
      .phy_rx_flit_start(rx_start),
      .phy_rx_data      (rx_data),
      .phy_link_up      (link_up),
      .phy_retrain_req  (retrain_req),
      .phy_retrain_ack  (retrain_ack),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq)
  );

  // Interfaces to the bridge ports
  for (genvar s = 0; s < SIDES; s++) begin : wiring
    assign rst_n[s] = die_if[s].rst_n;
    assign s_tvalid[s] = die_if[s].s_tvalid;
    assign s_tdata[s] = die_if[s].s_tdata;
    assign s_tid[s] = die_if[s].s_tid;
    assign s_tlast[s] = die_if[s].s_tlast;
    assign m_tready[s] = die_if[s].m_tready;
    assign m_xoff[s] = die_if[s].m_xoff;
    assign die_if[s].s_tready = s_tready[s];
    assign die_if[s].credit_valid = die_cv[s];
    assign die_if[s].credit_class = die_cc[s];
    assign die_if[s].m_tvalid = m_tvalid[s];
    assign die_if[s].m_tdata = m_tdata[s];
    assign die_if[s].m_tid = m_tid[s];
    assign die_if[s].m_tlast = m_tlast[s];
    assign die_if[s].m_tuser = m_tuser[s];

    assign rx_valid[s] = phy_if[s].rx_valid;
    assign rx_start[s] = phy_if[s].rx_start;
    assign rx_data[s] = phy_if[s].rx_data;
    assign link_up[s] = phy_if[s].link_up;
    assign retrain_ack[s] = phy_if[s].retrain_ack;
    assign phy_if[s].rst_n = die_if[s].rst_n;
    assign phy_if[s].tx_valid = tx_valid[s];
    assign phy_if[s].tx_start = tx_start[s];
    assign phy_if[s].tx_data = tx_data[s];
    assign phy_if[s].retrain_req = retrain_req[s];

    assign psel[s] = apb_if[s].psel;
    assign penable[s] = apb_if[s].penable;
    assign pwrite[s] = apb_if[s].pwrite;
    assign paddr[s] = apb_if[s].paddr;
    assign pwdata[s] = apb_if[s].pwdata;
    assign apb_if[s].rst_n = die_if[s].rst_n;
    assign apb_if[s].prdata = prdata[s];
    assign apb_if[s].pready = pready[s];
    assign apb_if[s].pslverr = pslverr[s];
    assign apb_if[s].irq = irq[s];
  end

  pal_env env;
  pal_test_base test;

  // Idle inputs, both bridges in reset
  for (genvar s = 0; s < SIDES; s++) begin : idle
    initial begin
      die_if[s].rst_n = 0;
      die_if[s].s_tvalid = 0;
      die_if[s].s_tdata = 0;
      die_if[s].s_tid = 0;
      die_if[s].s_tlast = 0;
      die_if[s].m_tready = 1;
      die_if[s].m_xoff = 0;
      phy_if[s].rx_valid = 0;
      phy_if[s].rx_start = 0;
      phy_if[s].rx_data = 0;
      phy_if[s].link_up = 0;
      phy_if[s].retrain_ack = 0;
      apb_if[s].psel = 0;
      apb_if[s].penable = 0;
      apb_if[s].pwrite = 0;
      apb_if[s].paddr = 0;
      apb_if[s].pwdata = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Testbench-level assertions
  // ---------------------------------------------------------------------------

  // Copies of the bench state for the assertions. They change only at the
  // falling edge, so every simulator samples them the same way at the
  // rising edge, whatever the order of the processes that wrote them.
  bit chk_on;
  bit exp_valid_q[SIDES][PAL_CLASSES];
  cell_t exp_data_q[SIDES][PAL_CLASSES];
  int follow_q[SIDES];
  int held_q[SIDES][PAL_LOSSLESS];
  int cap_q[SIDES][PAL_LOSSLESS];
  int farend_over;

  always @(negedge clk)
    if (env != null) begin
      chk_on <= !env.pre_reset;
      exp_valid_q <= env.exp_valid;
      exp_data_q <= env.exp_data;
      for (int s = 0; s < SIDES; s++) begin
        follow_q[s] <= env.mon[s].xoff_follow_now;
        for (int c = 0; c < PAL_LOSSLESS; c++) begin
          held_q[s][c] <= env.drv[s].held[c];
          cap_q[s][c]  <= env.drv[s].cap_limit[c];
        end
      end
    end

  // Far-end credit bound, checked by the model on every flit sent
  always @(posedge clk)
    if (env != null) begin
      int over;
      over = 0;
      for (int s = 0; s < SIDES; s++)
      for (int c = 0; c < PAL_CLASSES; c++)
      if (env.model[s].credit_used(c) > env.model[s].credit_limit[c]) over++;
      farend_over <= over;
    end

  function automatic void chk_fail(string msg);
    if (env != null) env.fail(msg);
    else $error("%s", msg);
  endfunction

  // Each assertion below compares sampled ports with registered copies of the
  // previous cycle. Verilator shares the state of $past, $rose, $stable and
  // |=> between the instances of a generate loop, so those are not used here.
  for (genvar s = 0; s < SIDES; s++) begin : chk
    wire reset_n = rst_n[s];
    wire egress_valid = m_tvalid[s];
    wire egress_ready = m_tready[s];
    wire [511:0] egress_data = m_tdata[s];
    wire [2:0] egress_class = m_tid[s];
    wire egress_last = m_tlast[s];
    wire egress_abort = m_tuser[s];
    wire phy_valid = tx_valid[s];
    wire phy_start = tx_start[s];
    wire link = link_up[s];
    wire request = retrain_req[s];
    wire acknowledge = retrain_ack[s];
    wire expect_valid = exp_valid_q[s][egress_class];
    wire [511:0] expect_data = exp_data_q[s][egress_class];
    wire [31:0] follow = follow_q[s];
    string name = (s == 0) ? "A" : "B";

    // Previous cycle, sampled at the rising edge
    bit reset_prev;
    bit hold_prev;
    bit [516:0] beat_prev;
    bit held_prev;
    bit falls_prev;
    bit request_prev;
    bit withdraw_prev;
    int beats_left;
    int follow_prev;

    always @(posedge clk) begin
      reset_prev  <= reset_n;
      hold_prev   <= reset_n && egress_valid && !egress_ready;
      beat_prev   <= {egress_class, egress_last, egress_abort, egress_data};
      held_prev   <= reset_n && request && !acknowledge;
      falls_prev  <= reset_n && request && acknowledge;
      request_prev <= request;
      withdraw_prev <= reset_n && request && !request_prev && !link;
      follow_prev <= follow;
      if (!reset_n || !link) beats_left <= 0;
      else if (phy_valid && phy_start) beats_left <= PAL_FLIT_BEATS - 1;
      else if (beats_left > 0) beats_left <= beats_left - 1;
    end

    // No port takes or offers a transfer in reset and at the first edge after it
    a_reset_quiet :
    assert property (@(posedge clk) !chk_on || (reset_n && reset_prev) ||
      (!s_tready[s] && !egress_valid && !phy_valid && !die_cv[s] && !pready[s] && !request && !irq[s]))
    else chk_fail($sformatf("%s: assertion a_reset_quiet failed", name));

    // Egress holds a beat under backpressure
    a_egress_hold :
    assert property (@(posedge clk) !chk_on || !reset_n || !hold_prev ||
      (egress_valid && {egress_class, egress_last, egress_abort, egress_data} == beat_prev))
    else chk_fail($sformatf("%s: assertion a_egress_hold failed", name));

    // Four consecutive beats per flit
    a_flit_beats :
    assert property (@(posedge clk) !chk_on || !reset_n || !link || beats_left == 0 || (phy_valid && !phy_start))
    else chk_fail($sformatf("%s: assertion a_flit_beats failed", name));

    // Retrain request held until acknowledged, then dropped. A request
    // whose first cycle finds the link down is withdrawn after that cycle.
    a_retrain_held :
    assert property (@(posedge clk) !chk_on || !reset_n || !held_prev || withdraw_prev || request)
    else chk_fail($sformatf("%s: assertion a_retrain_held failed", name));
    a_retrain_falls :
    assert property (@(posedge clk) !chk_on || !reset_n || !falls_prev || !request)
    else chk_fail($sformatf("%s: assertion a_retrain_falls failed", name));

    // Zero wait states out of reset
    a_apb_ready :
    assert property (@(posedge clk) !chk_on || !reset_n || !(psel[s] && penable[s]) || pready[s])
    else chk_fail($sformatf("%s: assertion a_apb_ready failed", name));

    // Every lossless cell exactly once and in order within its class
    a_lossless_order :
    assert property (@(posedge clk) !chk_on || !reset_n ||
      !(egress_valid && egress_ready && !egress_abort && egress_class < PAL_LOSSLESS && expect_valid) ||
      egress_data == expect_data)
    else chk_fail($sformatf("%s: assertion a_lossless_order failed", name));

    // Beats that follow a sampled XOFF
    a_xoff_beats :
    assert property (@(posedge clk) !chk_on || !reset_n || follow <= XOFF_BEATS_MAX || follow_prev > XOFF_BEATS_MAX)
    else chk_fail($sformatf("%s: assertion a_xoff_beats failed", name));

    // Die credits never above the cap
    for (genvar c = 0; c < PAL_LOSSLESS; c++) begin : cls
      a_die_credit :
      assert property (@(posedge clk) !chk_on || !reset_n || held_q[s][c] <= cap_q[s][c])
      else chk_fail($sformatf("%s: assertion a_die_credit failed", name));
    end
  end

  a_farend_credit :
  assert property (@(posedge clk) farend_over == 0)
  else chk_fail("assertion a_farend_credit failed");

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    string name;
    virtual pal_die_if die_vif[SIDES];
    virtual pal_phy_if phy_vif[SIDES];
    virtual pal_apb_if apb_vif[SIDES];
    if (!$value$plusargs("test=%s", name)) name = "smoke";

    die_vif[0] = die_if[0];
    die_vif[1] = die_if[1];
    phy_vif[0] = phy_if[0];
    phy_vif[1] = phy_if[1];
    apb_vif[0] = apb_if[0];
    apb_vif[1] = apb_if[1];
    env = new(name, clk_if, die_vif, phy_vif, apb_vif);
    test = pal_make_test(name, env);
    $display("%s: start", name);
    if (test == null) $fatal(1, "unknown test %s", name);
    env.start();

    // Run from whatever state the bridges start in, then reset them. The
    // bound checkers hold no meaning before the first reset.
    if (test.random_start) begin
      $assertoff(0, u_pair);
      env.pre_reset = 1;
      for (int s = 0; s < SIDES; s++) env.rst[s].run_free();
      env.progress("bridges running out of reset from their start state");
      env.cycles(50);
      for (int s = 0; s < SIDES; s++) env.rst[s].start(9, 0);
      while (rst_n[0] !== 1'b0 || rst_n[1] !== 1'b0) @(posedge clk);
      env.cycles(1);
      $asserton(0, u_pair);
      env.pre_reset = 0;
    end

    // Reset both bridges, then bring the link up unless the test programs first
    while (env.rst[0].busy() || env.rst[1].busy()) @(posedge clk);
    env.cycles(5);
    if (test.needs_link) test.bring_up();

    fork
      test.body();
      begin
        while (env.now() < WATCHDOG_CYCLES) @(posedge clk);
        env.fail($sformatf("watchdog: test still running at cycle %0d", env.now()));
      end
    join_any
    disable fork;
    test.finish();
  end

endmodule
