// Traffic manager top-level testbench

`timescale 1ns / 1ps

module tb;

  import pal_tm_env_pkg::*;
  import pal_tm_tests_pkg::*;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  pal_tm_if tm_if (.clk(clk));

  pal_tm u_dut (
      .clk          (clk),
      .rst_n        (tm_if.rst_n),
      .s_axis_tvalid(tm_if.s_tvalid),
      .s_axis_tready(tm_if.s_tready),
      .s_axis_tdata (tm_if.s_tdata),
      .s_axis_tkeep (tm_if.s_tkeep),
      .s_axis_tlast (tm_if.s_tlast),
      .s_axis_tid   (tm_if.s_tid),
      .s_axis_tdest (tm_if.s_tdest),
      .s_axis_tuser (tm_if.s_tuser),
      .xoff         (tm_if.xoff),
      .m_axis_tvalid(tm_if.m_tvalid),
      .m_axis_tready(tm_if.m_tready),
      .m_axis_tdata (tm_if.m_tdata),
      .m_axis_tkeep (tm_if.m_tkeep),
      .m_axis_tlast (tm_if.m_tlast),
      .pause        (tm_if.pause),
      .psel         (tm_if.psel),
      .penable      (tm_if.penable),
      .pwrite       (tm_if.pwrite),
      .paddr        (tm_if.paddr),
      .pwdata       (tm_if.pwdata),
      .prdata       (tm_if.prdata),
      .pready       (tm_if.pready),
      .pslverr      (tm_if.pslverr),
      .irq          (tm_if.irq)
  );

  initial begin
    tm_env  env;
    tm_test test;
    string  name;
    env = new(tm_if);
    env.init_ports();
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    test = tm_make_test(name, env);
    if (test == null) begin
      $error("unknown test %s", name);
      $finish;
    end
    fork
      env.run();
    join_none
    test.run();
    env.sb.summary();
    if (env.sb.errors != 0) $error("test %s failed", name);
    $finish;
  end

endmodule
