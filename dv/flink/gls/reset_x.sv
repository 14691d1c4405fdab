// Flit link netlist reset from unknown state

`timescale 1ns / 1ps

module reset_x;

  `include "pal_fl_params.vh"
  `include "pal_fl_regs.vh"

  localparam int SIDES = 2;
  localparam int RESET_CYCLES = 8;
  localparam int DOWN_CYCLES = 300;
  localparam int ACTIVE_LIMIT = 2000;
  localparam int DRAIN_CYCLES = 400;
  localparam int FLITS = 8;
  localparam int CHANNEL_DELAY = 4;
  localparam int REPORT_LIMIT = 20;
  localparam int PAYLOAD_BITS = 8 * (PAL_FL_PAYLOAD_BYTES - 3 * PAL_FL_BEAT_BYTES);

  // Clock at 400 MHz
  logic clk;
  initial clk = 0;
  always #1.25 clk = ~clk;

  // Block ports, index 0 is block A and 1 is block B
  logic rst_n = 0;
  logic s_tvalid[SIDES];
  wire s_tready[SIDES];
  logic [511:0] s_tdata[SIDES];
  logic s_tlast[SIDES];
  wire m_tvalid[SIDES];
  wire [511:0] m_tdata[SIDES];
  wire m_tlast[SIDES];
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

  // Both netlists, leaving reset together
  for (genvar s = 0; s < SIDES; s++) begin : g_side
    pal_flink u_flink (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_axis_tvalid    (s_tvalid[s]),
        .s_axis_tready    (s_tready[s]),
        .s_axis_tdata     (s_tdata[s]),
        .s_axis_tlast     (s_tlast[s]),
        .m_axis_tvalid    (m_tvalid[s]),
        .m_axis_tdata     (m_tdata[s]),
        .m_axis_tlast     (m_tlast[s]),
        .phy_tx_valid     (tx_valid[s]),
        .phy_tx_flit_start(tx_start[s]),
        .phy_tx_data      (tx_data[s]),
        .phy_rx_valid     (rx_valid[s]),
        .phy_rx_flit_start(rx_start[s]),
        .phy_rx_data      (rx_data[s]),
        .phy_link_up      (link_up[s]),
        .phy_retrain_req  (retrain_req[s]),
        .phy_retrain_ack  (retrain_ack[s]),
        .psel             (psel[s]),
        .penable          (penable[s]),
        .pwrite           (pwrite[s]),
        .paddr            (paddr[s]),
        .pwdata           (pwdata[s]),
        .prdata           (prdata[s]),
        .pready           (pready[s]),
        .pslverr          (pslverr[s]),
        .irq              (irq[s])
    );
  end

  // Probe a flop cell and both macro models with their clocks held low.
  // Each must read X, which shows that this run starts every state unknown.
  wire probe_qn;
  wire [255:0] probe_ram;
  wire [63:0] probe_regfile;
  DFFHQNx1_ASAP7_75t_R u_probe_cell (
      .QN (probe_qn),
      .D  (1'b0),
      .CLK(1'b0)
  );
  fakeram7_256x256 u_probe_ram (
      .clk    (1'b0),
      .ce_in  (1'b0),
      .we_in  (1'b0),
      .addr_in(8'd0),
      .wd_in  (256'd0),
      .rd_out (probe_ram)
  );
  fakeregfile_128x64 u_probe_regfile (
      .rclk     (1'b0),
      .wclk     (1'b0),
      .ren_in   (1'b0),
      .wen_in   (1'b0),
      .raddr_in (7'd0),
      .waddr_in (7'd0),
      .wdata_in (64'd0),
      .wmask_in (64'd0),
      .rdata_out(probe_regfile)
  );

  // Control outputs of one side, with names for the report
  function automatic logic [8:0] control_bits(int s);
    return {s_tready[s], m_tvalid[s], m_tlast[s], tx_valid[s], tx_start[s], retrain_req[s],
            pready[s], pslverr[s], irq[s]};
  endfunction

  function automatic string control_names(int s);
    string names;
    names = "";
    if ($isunknown(s_tready[s])) names = {names, " s_axis_tready"};
    if ($isunknown(m_tvalid[s])) names = {names, " m_axis_tvalid"};
    if ($isunknown(m_tlast[s])) names = {names, " m_axis_tlast"};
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
      for (int s = 0; s < SIDES; s++) if ($isunknown(control_bits(s))) reset_x_cycles[s]++;
    end
    if (checking) begin
      checked_cycles++;
      for (int s = 0; s < SIDES; s++) begin
        if ($isunknown(m_tdata[s])) x_m_tdata[s]++;
        if ($isunknown(tx_data[s])) x_tx_data[s]++;
        if ($isunknown(prdata[s])) x_prdata[s]++;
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
  end

  // Channel between the blocks, lost while the link is down. Data is passed
  // only with a valid beat, so every input stays known unless a block sends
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

  // Acknowledge a retrain request for one cycle and keep the link up
  always @(posedge clk)
    for (int s = 0; s < SIDES; s++) begin
      if (rst_n && retrain_req[s] === 1'b1 && !retrain_ack[s]) retrain_requests[s]++;
      retrain_ack[s] <= rst_n && retrain_req[s] === 1'b1 && !retrain_ack[s];
    end

  // Beats sent and expected at the far side, in order
  logic [511:0] expect_data[SIDES][$];
  logic expect_last[SIDES][$];
  int received[SIDES];

  always @(posedge clk)
    for (int s = 0; s < SIDES; s++)
    if (rst_n && m_tvalid[s] === 1'b1) begin
      received[s]++;
      if (expect_data[s].size() == 0) begin
        errors++;
        $error("[%0d] %s delivered a beat that was never sent", cycle, side_name[s]);
      end else begin
        logic [511:0] want;
        logic want_last;
        want = expect_data[s].pop_front();
        want_last = expect_last[s].pop_front();
        if (m_tdata[s] !== want || m_tlast[s] !== want_last) begin
          errors++;
          $error("[%0d] %s beat %0d differs (last %b, expected %b)", cycle, side_name[s],
                 received[s] - 1, m_tlast[s], want_last);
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

  task automatic link_state(int s, output logic [PAL_FL_LK_W-1:0] state);
    logic [31:0] data;
    logic err;
    apb_read(s, PAL_FL_REG_STATUS, data, err);
    if (err !== 1'b0) begin
      errors++;
      $error("[%0d] %s STATUS read gave PSLVERR %b", cycle, side_name[s], err);
    end
    state = data[PAL_FL_STATUS_STATE_LSB+:PAL_FL_LK_W];
  endtask

  // Send flits of four beats from one side. The far side delivers the
  // payload bytes of the last beat and zero above them.
  task automatic send_flits(int s);
    for (int f = 0; f < FLITS; f++)
    for (int b = 0; b < PAL_FL_BEATS; b++) begin
      logic [511:0] data;
      for (int w = 0; w < 16; w++) data[32*w+:32] = {8'(s), 8'(f), 8'(b), 8'(w)};
      s_tvalid[s] <= 1;
      s_tdata[s] <= data;
      s_tlast[s] <= b == PAL_FL_BEATS - 1;
      do @(posedge clk); while (s_tready[s] !== 1'b1);
      if (b == PAL_FL_BEATS - 1) data[511:PAYLOAD_BITS] = '0;
      expect_data[1-s].push_back(data);
      expect_last[1-s].push_back(b == PAL_FL_BEATS - 1);
      s_tvalid[s] <= 0;
      s_tdata[s] <= '0;
      s_tlast[s] <= 0;
    end
  endtask

  initial begin
    logic [PAL_FL_LK_W-1:0] state[SIDES];
    int waited;

    // Drive every input known from time 0, reset asserted
    for (int s = 0; s < SIDES; s++) begin
      s_tvalid[s] = 0;
      s_tdata[s] = '0;
      s_tlast[s] = 0;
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
    end else if (probe_ram !== 'x || probe_regfile !== 'x) begin
      errors++;
      $error("probe macros read %h and %h at time 0, so the models did not start unknown",
             probe_ram, probe_regfile);
    end else $display("reset_x: probe flop and macros read unknown at time 0");

    // Release reset between clock edges
    cycles(RESET_CYCLES);
    @(negedge clk);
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
    end while (!(state[0] === PAL_FL_LK_ACTIVE && state[1] === PAL_FL_LK_ACTIVE) &&
               waited < ACTIVE_LIMIT);
    if (state[0] === PAL_FL_LK_ACTIVE && state[1] === PAL_FL_LK_ACTIVE)
      $display("[%0d] reset_x: both blocks ACTIVE after about %0d cycles", cycle, waited);
    else begin
      errors++;
      $error("[%0d] link states %0d and %0d, not ACTIVE after %0d cycles", cycle, state[0],
             state[1], ACTIVE_LIMIT);
    end

    // Send a few flits each way and let them drain
    $display("[%0d] reset_x: %0d flits each way", cycle, FLITS);
    fork
      send_flits(0);
      send_flits(1);
    join
    cycles(DRAIN_CYCLES);

    // Report
    checking = 0;
    for (int s = 0; s < SIDES; s++) begin
      $display("reset_x: %s received %0d of %0d beats, %0d cycles with an unknown control output, %0d valid beats with unknown data, %0d retrain requests",
               side_name[s], received[s], FLITS * PAL_FL_BEATS, x_cycles[s], x_data_beats[s],
               retrain_requests[s]);
      $display("reset_x: %s data unknown after reset in m_axis_tdata %0d, phy_tx_data %0d, prdata %0d cycles",
               side_name[s], x_m_tdata[s], x_tx_data[s], x_prdata[s]);
      if (expect_data[s].size() != 0) begin
        errors++;
        $error("%s is still owed %0d beats", side_name[s], expect_data[s].size());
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
