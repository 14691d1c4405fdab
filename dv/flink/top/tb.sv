// Back-to-back flit link testbench

`timescale 1ns / 1ps

module tb;

  import pal_fl_env_pkg::*;
  import pal_fl_tests_pkg::*;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  pal_fl_if if_a (.clk(clk));
  pal_fl_if if_b (.clk(clk));

  // Block A is side 0 and block B side 1
  pal_flink u_a (
      .clk              (clk),
      .rst_n            (if_a.rst_n),
      .s_axis_tvalid    (if_a.s_tvalid),
      .s_axis_tready    (if_a.s_tready),
      .s_axis_tdata     (if_a.s_tdata),
      .s_axis_tlast     (if_a.s_tlast),
      .m_axis_tvalid    (if_a.m_tvalid),
      .m_axis_tdata     (if_a.m_tdata),
      .m_axis_tlast     (if_a.m_tlast),
      .phy_tx_valid     (if_a.tx_valid),
      .phy_tx_flit_start(if_a.tx_start),
      .phy_tx_data      (if_a.tx_data),
      .phy_rx_valid     (if_a.rx_valid),
      .phy_rx_flit_start(if_a.rx_start),
      .phy_rx_data      (if_a.rx_data),
      .phy_link_up      (if_a.link_up),
      .phy_retrain_req  (if_a.retrain_req),
      .phy_retrain_ack  (if_a.retrain_ack),
      .psel             (if_a.psel),
      .penable          (if_a.penable),
      .pwrite           (if_a.pwrite),
      .paddr            (if_a.paddr),
      .pwdata           (if_a.pwdata),
      .prdata           (if_a.prdata),
      .pready           (if_a.pready),
      .pslverr          (if_a.pslverr),
      .irq              (if_a.irq)
  );

  pal_flink u_b (
      .clk              (clk),
      .rst_n            (if_b.rst_n),
      .s_axis_tvalid    (if_b.s_tvalid),
      .s_axis_tready    (if_b.s_tready),
      .s_axis_tdata     (if_b.s_tdata),
      .s_axis_tlast     (if_b.s_tlast),
      .m_axis_tvalid    (if_b.m_tvalid),
      .m_axis_tdata     (if_b.m_tdata),
      .m_axis_tlast     (if_b.m_tlast),
      .phy_tx_valid     (if_b.tx_valid),
      .phy_tx_flit_start(if_b.tx_start),
      .phy_tx_data      (if_b.tx_data),
      .phy_rx_valid     (if_b.rx_valid),
      .phy_rx_flit_start(if_b.rx_start),
      .phy_rx_data      (if_b.rx_data),
      .phy_link_up      (if_b.link_up),
      .phy_retrain_req  (if_b.retrain_req),
      .phy_retrain_ack  (if_b.retrain_ack),
      .psel             (if_b.psel),
      .penable          (if_b.penable),
      .pwrite           (if_b.pwrite),
      .paddr            (if_b.paddr),
      .pwdata           (if_b.pwdata),
      .prdata           (if_b.prdata),
      .pready           (if_b.pready),
      .pslverr          (if_b.pslverr),
      .irq              (if_b.irq)
  );

  initial begin
    fl_env  env;
    fl_test test;
    string  name;
    env = new(if_a, if_b);
    env.init_ports();
    env.model.trace = $test$plusargs("trace");
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    test = fl_make_test(name, env);
    if (test == null) begin
      $error("unknown test %s", name);
      $finish;
    end
    fork
      env.run();
    join_none
    test.run();
    if (env.model.errors == 0) $display("PASS");
    else begin
      string kinds;
      kinds = "";
      foreach (env.model.error_kinds[k]) kinds = {kinds, " ", k};
      $display("FAIL: %0d errors", env.model.errors);
      $display("failures of:%s", kinds);
      $error("test %s failed", name);
    end
    $finish;
  end

endmodule
