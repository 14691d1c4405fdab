// Netlist reset from unknown state

`timescale 1ns / 1ps

module reset_x;

  `include "pal_params.vh"
  `include "pal_regs.vh"

  localparam int SIDES = 2;
  localparam int RESET_CYCLES = 8;
  localparam int DOWN_CYCLES = 300;
  localparam int ACTIVE_LIMIT = 2000;
  localparam int TRAFFIC_CYCLES = 400;
  localparam int PACKETS = 16;
  localparam int CHANNEL_DELAY = 4;
  localparam int REPORT_LIMIT = 20;

  // Clock at 400 MHz
  logic clk;
  initial clk = 0;
  always #1.25 clk = ~clk;

  // Bridge ports, index 0 is bridge A and 1 is bridge B
  logic rst_n = 0;
  logic s_tvalid[SIDES];
  wire s_tready[SIDES];
  logic [511:0] s_tdata[SIDES];
  logic [2:0] s_tid[SIDES];
  logic s_tlast[SIDES];
  wire die_cv[SIDES];
  wire [2:0] die_cc[SIDES];
  wire m_tvalid[SIDES];
  logic m_tready[SIDES];
  wire [511:0] m_tdata[SIDES];
  wire [2:0] m_tid[SIDES];
  wire m_tlast[SIDES];
  wire m_tuser[SIDES];
  logic [7:0] m_xoff[SIDES];
  wire tx_valid[SIDES];
  wire tx_start[SIDES];
  wire [511:0] tx_data[SIDES];
  logic rx_valid[SIDES];
  logic rx_start[SIDES];
  logic [511:0] rx_data[SIDES];
  logic link_up[SIDES];
  wire retrain_req[SIDES];
  logic retrain_ack[SIDES];
  logic psel[SIDES];
  logic penable[SIDES];
  logic pwrite[SIDES];
  logic [11:0] paddr[SIDES];
  logic [31:0] pwdata[SIDES];
  wire [31:0] prdata[SIDES];
  wire pready[SIDES];
  wire pslverr[SIDES];
  wire irq[SIDES];

  // Both bridges leave reset together
  wire reset_pair[SIDES];
  assign reset_pair[0] = rst_n;
  assign reset_pair[1] = rst_n;

  pal_bridge_pair u_pair (
      .clk              (clk),
      .rst_n            (reset_pair),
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

  // Probe a flop cell and a macro model with their clocks held low. Both
  // must read X, which shows that this run starts every state unknown.
  wire probe_qn;
  wire [63:0] probe_rdata;
  DFFHQNx1_ASAP7_75t_R u_probe_cell (
      .QN (probe_qn),
      .D  (1'b0),
      .CLK(1'b0)
  );
  fakeregfile_128x64 u_probe_macro (
      .rclk     (1'b0),
      .wclk     (1'b0),
      .ren_in   (1'b0),
      .wen_in   (1'b0),
      .raddr_in (7'd0),
      .waddr_in (7'd0),
      .wdata_in (64'd0),
      .wmask_in (64'd0),
      .rdata_out(probe_rdata)
  );

  // Control outputs of one side, with names for the report
  function automatic logic [16:0] control_bits(int s);
    return {s_tready[s], die_cv[s], die_cc[s], m_tvalid[s], m_tid[s], m_tlast[s], m_tuser[s],
            tx_valid[s], tx_start[s], retrain_req[s], pready[s], pslverr[s], irq[s]};
  endfunction

  function automatic string control_names(int s);
    string names;
    names = "";
    if ($isunknown(s_tready[s])) names = {names, " s_axis_tready"};
    if ($isunknown(die_cv[s])) names = {names, " die_credit_valid"};
    if ($isunknown(die_cc[s])) names = {names, " die_credit_class"};
    if ($isunknown(m_tvalid[s])) names = {names, " m_axis_tvalid"};
    if ($isunknown(m_tid[s])) names = {names, " m_axis_tid"};
    if ($isunknown(m_tlast[s])) names = {names, " m_axis_tlast"};
    if ($isunknown(m_tuser[s])) names = {names, " m_axis_tuser"};
    if ($isunknown(tx_valid[s])) names = {names, " phy_tx_valid"};
    if ($isunknown(tx_start[s])) names = {names, " phy_tx_flit_start"};
    if ($isunknown(retrain_req[s])) names = {names, " phy_retrain_req"};
    if ($isunknown(pready[s])) names = {names, " pready"};
    if ($isunknown(pslverr[s])) names = {names, " pslverr"};
    if ($isunknown(irq[s])) names = {names, " irq"};
    return names;
  endfunction

  // Counts and the error tally
  longint cycle;
  bit checking;
  int errors;
  int x_reports;
  int x_cycles[SIDES];
  int checked_cycles;
  int reset_x_bits;
  int reset_samples;
  int reset_x_cycles[SIDES];
  int x_m_tdata[SIDES];
  int x_tx_data[SIDES];
  int x_prdata[SIDES];
  int x_data_beats[SIDES];
  int retrain_requests[SIDES];
  string side_name[SIDES] = '{"A", "B"};

  always @(posedge clk) cycle <= cycle + 1;

  // Check the control outputs in the middle of every cycle
  always @(negedge clk) begin
    if (!rst_n) begin
      reset_samples++;
      for (int s = 0; s < SIDES; s++) begin
        reset_x_bits += $countbits({m_tdata[s], tx_data[s], prdata[s]}, 1'bx, 1'bz);
        if ($isunknown(control_bits(s))) reset_x_cycles[s]++;
      end
    end
    if (checking) begin
      checked_cycles++;
      for (int s = 0; s < SIDES; s++) begin
        if ($isunknown(m_tdata[s])) x_m_tdata[s]++;
        if ($isunknown(tx_data[s])) x_tx_data[s]++;
        if ($isunknown(prdata[s])) x_prdata[s]++;
      end
      for (int s = 0; s < SIDES; s++)
      if ($isunknown(control_bits(s))) begin
        x_cycles[s]++;
        errors++;
        if (x_reports < REPORT_LIMIT) begin
          x_reports++;
          $error("[%0d] %s unknown control output:%s", cycle, side_name[s], control_names(s));
        end
      end
    end
  end

  // Channel between the bridges, lost while the link is down. Data is passed
  // only with a valid beat, so every input stays known unless a bridge sends
  // unknown data in a flit.
  logic chan_valid[SIDES][CHANNEL_DELAY];
  logic chan_start[SIDES][CHANNEL_DELAY];
  logic [511:0] chan_data[SIDES][CHANNEL_DELAY];

  always @(posedge clk)
    for (int d = 0; d < SIDES; d++) begin
      bit up;
      up = link_up[0] && link_up[1];
      if (rst_n && tx_valid[d] === 1'b1 && $isunknown(tx_data[d])) x_data_beats[d]++;
      for (int k = CHANNEL_DELAY - 1; k > 0; k--) begin
        chan_valid[d][k] <= up && chan_valid[d][k-1];
        chan_start[d][k] <= chan_start[d][k-1];
        chan_data[d][k]  <= chan_data[d][k-1];
      end
      chan_valid[d][0] <= up && tx_valid[d] === 1'b1;
      chan_start[d][0] <= tx_valid[d] === 1'b1 && tx_start[d] === 1'b1;
      chan_data[d][0]  <= tx_valid[d] === 1'b1 ? tx_data[d] : '0;
      rx_valid[1-d] <= chan_valid[d][CHANNEL_DELAY-1] && link_up[1-d];
      rx_start[1-d] <= chan_valid[d][CHANNEL_DELAY-1] && chan_start[d][CHANNEL_DELAY-1];
      rx_data[1-d] <= chan_valid[d][CHANNEL_DELAY-1] ? chan_data[d][CHANNEL_DELAY-1] : '0;
    end

  // Acknowledge a retrain request at once and keep the link up
  always @(posedge clk)
    for (int s = 0; s < SIDES; s++) begin
      if (rst_n && retrain_req[s] === 1'b1 && !retrain_ack[s]) retrain_requests[s]++;
      retrain_ack[s] <= rst_n && retrain_req[s] === 1'b1;
    end

  // Packets sent and expected at the far side, by class
  logic [511:0] expect_data[SIDES][PAL_CLASSES][$];
  int received[SIDES];

  always @(posedge clk)
    for (int s = 0; s < SIDES; s++)
    if (rst_n && m_tvalid[s] === 1'b1 && m_tready[s]) begin
      received[s]++;
      if ($isunknown(m_tid[s]) || expect_data[s][m_tid[s]].size() == 0) begin
        errors++;
        $error("[%0d] %s delivered a beat on class %0d that was never sent", cycle, side_name[s],
               m_tid[s]);
      end else begin
        logic [511:0] want;
        want = expect_data[s][m_tid[s]].pop_front();
        if (m_tdata[s] !== want || m_tlast[s] !== 1'b1 || m_tuser[s] !== 1'b0) begin
          errors++;
          $error("[%0d] %s class %0d beat differs (last %b, user %b)", cycle, side_name[s],
                 m_tid[s], m_tlast[s], m_tuser[s]);
        end
      end
    end

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // One APB read, with every other input held known
  task automatic apb_read(int s, logic [11:0] addr, output logic [31:0] data, output logic err);
    int wait_cycles;
    psel[s] <= 1;
    penable[s] <= 0;
    pwrite[s] <= 0;
    paddr[s] <= addr;
    @(posedge clk);
    penable[s] <= 1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (pready[s] !== 1'b1 && wait_cycles < 64);
    data = prdata[s];
    err = pslverr[s];
    if (pready[s] !== 1'b1) begin
      errors++;
      $error("[%0d] %s APB read of %03h never completed", cycle, side_name[s], addr);
    end
    psel[s] <= 0;
    penable[s] <= 0;
    paddr[s] <= 0;
  endtask

  task automatic link_state(int s, output logic [PAL_LK_W-1:0] state);
    logic [31:0] data;
    logic err;
    apb_read(s, PAL_REG_STATUS, data, err);
    if (err !== 1'b0) begin
      errors++;
      $error("[%0d] %s STATUS read gave PSLVERR %b", cycle, side_name[s], err);
    end
    state = data[PAL_STATUS_STATE_LSB+:PAL_LK_W];
  endtask

  // Send one single-beat packet on every class from one side
  task automatic send_packets(int s, int round);
    for (int c = 0; c < PAL_CLASSES; c++) begin
      logic [511:0] data;
      for (int w = 0; w < 16; w++) data[32*w+:32] = {8'(s), 8'(round), 8'(c), 8'(w)};
      s_tvalid[s] <= 1;
      s_tdata[s] <= data;
      s_tid[s] <= 3'(c);
      s_tlast[s] <= 1;
      do @(posedge clk); while (s_tready[s] !== 1'b1);
      expect_data[1-s][c].push_back(data);
      s_tvalid[s] <= 0;
      s_tdata[s] <= '0;
      s_tid[s] <= '0;
      s_tlast[s] <= 0;
    end
  endtask

  initial begin
    logic [PAL_LK_W-1:0] state[SIDES];
    int waited;
    int pending;

    // Drive every input known from time 0, reset asserted
    for (int s = 0; s < SIDES; s++) begin
      s_tvalid[s] = 0;
      s_tdata[s] = '0;
      s_tid[s] = '0;
      s_tlast[s] = 0;
      m_tready[s] = 1;
      m_xoff[s] = '0;
      rx_valid[s] = 0;
      rx_start[s] = 0;
      rx_data[s] = '0;
      link_up[s] = 0;
      retrain_ack[s] = 0;
      psel[s] = 0;
      penable[s] = 0;
      pwrite[s] = 0;
      paddr[s] = '0;
      pwdata[s] = '0;
      for (int k = 0; k < CHANNEL_DELAY; k++) begin
        chan_valid[s][k] = 0;
        chan_start[s][k] = 0;
        chan_data[s][k] = '0;
      end
    end
    $display("reset_x: start, reset held for %0d cycles", RESET_CYCLES);

    // Confirm the unknown start
    #0.1;
    if (probe_qn !== 1'bx) begin
      errors++;
      $error("probe flop reads %b at time 0, so the cells did not start unknown", probe_qn);
    end else if (probe_rdata !== 'x) begin
      errors++;
      $error("probe macro reads %h at time 0, so the models did not start unknown", probe_rdata);
    end else $display("reset_x: probe flop and macro read unknown at time 0");

    // Release reset between clock edges
    cycles(RESET_CYCLES);
    @(negedge clk);
    $display("[%0d] reset_x: %0d unknown data output bits sampled during reset", cycle,
             reset_x_bits);
    for (int s = 0; s < SIDES; s++)
      $display("[%0d] reset_x: %s control outputs unknown in %0d of %0d cycles in reset", cycle,
               side_name[s], reset_x_cycles[s], reset_samples);
    rst_n = 1;
    checking = 1;
    $display("[%0d] reset_x: reset released, link down for %0d cycles", cycle, DOWN_CYCLES);
    cycles(DOWN_CYCLES);

    // Bring the link up and wait for both sides to be active
    $display("[%0d] reset_x: link up", cycle);
    link_up[0] <= 1;
    link_up[1] <= 1;
    waited = 0;
    do begin
      cycles(20);
      waited += 20;
      for (int s = 0; s < SIDES; s++) link_state(s, state[s]);
    end while (!(state[0] === PAL_LK_ACTIVE && state[1] === PAL_LK_ACTIVE) && waited < ACTIVE_LIMIT);
    if (state[0] === PAL_LK_ACTIVE && state[1] === PAL_LK_ACTIVE)
      $display("[%0d] reset_x: both bridges ACTIVE after about %0d cycles", cycle, waited);
    else begin
      errors++;
      $error("[%0d] link states %0d and %0d, not ACTIVE after %0d cycles", cycle, state[0],
             state[1], ACTIVE_LIMIT);
    end

    // Send a few packets each way and let them drain
    $display("[%0d] reset_x: %0d single-beat packets each way", cycle, PACKETS);
    fork
      for (int r = 0; r < PACKETS / PAL_CLASSES; r++) send_packets(0, r);
      for (int r = 0; r < PACKETS / PAL_CLASSES; r++) send_packets(1, r);
    join
    cycles(TRAFFIC_CYCLES);

    // Report
    checking = 0;
    for (int s = 0; s < SIDES; s++) begin
      pending = 0;
      for (int c = 0; c < PAL_CLASSES; c++) pending += expect_data[s][c].size();
      $display("reset_x: %s received %0d of %0d packets, %0d cycles with an unknown control output, %0d valid beats with unknown data, %0d retrain requests",
               side_name[s], received[s], PACKETS, x_cycles[s], x_data_beats[s],
               retrain_requests[s]);
      $display("reset_x: %s data unknown after reset in m_axis_tdata %0d, phy_tx_data %0d, prdata %0d cycles",
               side_name[s], x_m_tdata[s], x_tx_data[s], x_prdata[s]);
      if (pending != 0) begin
        errors++;
        $error("%s is still owed %0d packets", side_name[s], pending);
      end
    end
    $display("reset_x: %0d cycles checked after reset, %0d errors", checked_cycles, errors);
    if (errors == 0) begin
      $display("reset_x: PASS");
      $finish;
    end else begin
      $display("reset_x: FAIL");
      $fatal(1, "reset_x failed");
    end
  end

endmodule
