// Register test

// Every register on both bridges, interrupts, a counter cleared under
// load, and accesses in the first cycle after a reset
class pal_test_regs extends pal_test_base;
  // Unmapped and misaligned addresses
  bit [11:0] unmapped[] = '{
      12'h034,
      12'h0FC,
      12'h1C0,
      12'h1FC,
      12'h23C,
      12'h2FC,
      12'hFFC,
      12'h011,
      12'h101,
      12'h202
  };

  function new(string name, pal_env env);
    super.new(name, env);
    needs_link = 0;
    need = '{CP_REG_FIRST_WRITE, CP_RESET_FIRST_CYCLE, CP_COUNTER_CLEAR_BUSY, CP_WINDOW_CLAMP};
  endfunction

  // Write a value, read back what the specification keeps, restore
  task write_expect(int s, bit [11:0] addr, bit [31:0] value, bit [31:0] want, bit [31:0] restore);
    env.apb[s].write(addr, value);
    env.apb[s].expect_value(addr, want);
    env.apb[s].write(addr, restore);
    if (want != value) env.cov.hit(CP_WINDOW_CLAMP);
  endtask

  task read_write_checks(int s);
    bit [31:0] data;
    pal_apb_agent apb;
    apb = env.apb[s];
    progress($sformatf("read, write, clamps and truncation on %s", env.side_name[s]));
    write_expect(s, PAL_REG_BE_MAX, 1234, 1234, PAL_RST_BE_MAX);
    write_expect(s, PAL_REG_BE_MAX, 2048, 2048, PAL_RST_BE_MAX);
    write_expect(s, PAL_REG_BE_MAX, 2049, 2048, PAL_RST_BE_MAX);
    write_expect(s, PAL_REG_BE_MAX, 32'h8000_0001, 2048, PAL_RST_BE_MAX);
    write_expect(s, PAL_REG_BE_MAX, 0, 1, PAL_RST_BE_MAX);
    write_expect(s, PAL_REG_WINDOW, 50, 50, PAL_RST_WINDOW);
    write_expect(s, PAL_REG_WINDOW, 128, 96, PAL_RST_WINDOW);
    write_expect(s, PAL_REG_WINDOW, 32'hFFFF_FFFF, 96, PAL_RST_WINDOW);
    write_expect(s, PAL_REG_WINDOW, 0, 1, PAL_RST_WINDOW);
    write_expect(s, PAL_REG_REPLAY_TIMER, 32'h0001_2345, 32'h2345, PAL_RST_REPLAY_TIMER);
    write_expect(s, PAL_REG_REPLAY_TIMER, 0, 0, PAL_RST_REPLAY_TIMER);
    write_expect(s, PAL_REG_COAL_BOUND, 32'hABCD_1234, 32'h1234, PAL_RST_COAL_BOUND);
    write_expect(s, PAL_REG_REFRESH, 32'h0000_55AA, 32'h55AA, PAL_RST_REFRESH);
    write_expect(s, PAL_REG_REPLAY_THRESH, 32'h1FF, 32'hFF, PAL_RST_REPLAY_THRESH);
    write_expect(s, PAL_REG_RETRAIN_LIMIT, 32'h307, 32'h07, PAL_RST_RETRAIN_LIMIT);
    write_expect(s, PAL_REG_RETRAIN_TIMEOUT, 32'h0FFF_FFFF, 32'hF_FFFF, PAL_RST_RETRAIN_TIMEOUT);
    write_expect(s, PAL_REG_IRQ_ENABLE, 32'hFF, 32'h1F, 0);
    for (int c = 0; c < PAL_CLASSES; c++) begin
      bit [11:0] off;
      off = 12'(4 * c);
      write_expect(s, PAL_REG_MIN + off, 100 + c, 100 + c, PAL_RST_MIN);
      write_expect(s, PAL_REG_MIN + off, 2049, 2048, PAL_RST_MIN);
      write_expect(s, PAL_REG_MIN + off, 32'h8000_0000, 2048, PAL_RST_MIN);
      write_expect(s, PAL_REG_ALPHA + off, 32'hF, 7, PAL_RST_ALPHA);
      write_expect(s, PAL_REG_CREDIT_CAP + off, 32'h1020, 32'h020, PAL_RST_CREDIT_CAP);
      write_expect(s, PAL_REG_QUANTUM + off, 200, 200, PAL_RST_QUANTUM);
      write_expect(s, PAL_REG_QUANTUM + off, 0, 1, PAL_RST_QUANTUM);
      write_expect(s, PAL_REG_QUANTUM + off, 32'h1FF, 32'hFF, PAL_RST_QUANTUM);
      write_expect(s, PAL_REG_CREDIT_LIMIT + off, 1024, 1024, PAL_RST_CREDIT_LIMIT);
      write_expect(s, PAL_REG_CREDIT_LIMIT + off, 1025, 1024, PAL_RST_CREDIT_LIMIT);
      write_expect(s, PAL_REG_CREDIT_LIMIT + off, 32'h8000_0005, 1024, PAL_RST_CREDIT_LIMIT);
      write_expect(s, PAL_REG_CREDIT_LIMIT + off, 5, 5, PAL_RST_CREDIT_LIMIT);
    end

    // The receive allocations sum to 1024 at most
    apb.write(PAL_REG_RX_ALLOC + 12'h0, 100);
    apb.write(PAL_REG_RX_ALLOC + 12'h4, 156);
    apb.write(PAL_REG_RX_ALLOC + 12'h8, 129, 1);
    apb.expect_value(PAL_REG_RX_ALLOC + 12'h8, 128);
    apb.write(PAL_REG_RX_ALLOC + 12'h4, 157, 1);
    apb.expect_value(PAL_REG_RX_ALLOC + 12'h4, 156);
    apb.write(PAL_REG_RX_ALLOC + 12'h4, 128);
    apb.write(PAL_REG_RX_ALLOC + 12'h0, 128);
    apb.expect_value(PAL_REG_RX_ALLOC + 12'h0, 128);

    // Read-only registers ignore writes without an error
    apb.read(PAL_REG_STATUS, data);
    apb.write(PAL_REG_STATUS, 32'hFFFF_FFFF);
    apb.expect_value(PAL_REG_STATUS, data);
    apb.read(PAL_REG_TAGS, data);
    apb.write(PAL_REG_TAGS, 32'hFFFF_FFFF);
    apb.expect_value(PAL_REG_TAGS, data);

    // Unmapped and misaligned addresses
    foreach (unmapped[i]) begin
      apb.read(unmapped[i], data, 1);
      if (data != 0)
        fail($sformatf("%s unmapped read %03h returns %0h", env.side_name[s], unmapped[i], data));
      apb.write(unmapped[i], 32'hFFFF_FFFF, 1);
    end
    apb.expect_value(PAL_REG_BE_MAX, PAL_RST_BE_MAX);
    apb.expect_value(PAL_REG_MIN, PAL_RST_MIN);
    apb.expect_value(PAL_REG_COUNTERS, 0);
  endtask

  virtual task body();
    bit [31:0] data;
    int count_before;
    int value;
    pal_apb_agent apb;
    apb = env.apb[0];
    check_reset_values(0);
    check_reset_values(1);
    read_write_checks(0);
    read_write_checks(1);
    bring_up();

    // A link loss sets LINK_DOWN, the enable raises irq, write-one clears it
    apb.write(PAL_REG_IRQ_ENABLE, 1 << PAL_IRQ_LINK_DOWN_BIT);
    cycles(4);
    if (apb.vif.irq !== 1'b0) fail("A irq high before any enabled event");
    env.chan.link_loss(50);
    wait_both_active();
    apb.read(PAL_REG_IRQ_STATUS, data);
    if (!data[PAL_IRQ_LINK_DOWN_BIT]) fail("A IRQ_STATUS.LINK_DOWN clear after a link loss");
    if (apb.vif.irq !== 1'b1) fail("A irq low with LINK_DOWN set and enabled");
    apb.write(PAL_REG_IRQ_STATUS, 1 << PAL_IRQ_LINK_DOWN_BIT);
    apb.read(PAL_REG_IRQ_STATUS, data);
    if (data[PAL_IRQ_LINK_DOWN_BIT]) fail("A IRQ_STATUS.LINK_DOWN not cleared by a write of one");
    cycles(2);
    if (apb.vif.irq !== 1'b0) fail("A irq high after LINK_DOWN was cleared");
    apb.write(PAL_REG_IRQ_ENABLE, 0);

    // Clear a counter while it counts
    load(0, 100, 4);
    load(1, 30, 4);
    cycles(500);
    for (int k = 0; k < 6; k++) begin
      longint flits;
      apb.read_counter(PAL_CNT_FLIT_SENT, count_before);
      apb.write(PAL_REG_COUNTERS + 12'(4 * PAL_CNT_FLIT_SENT), 32'hFFFF_FFFF);
      flits = env.chan.tx_flits[0];
      cycles(20 + k);
      apb.read_counter(PAL_CNT_FLIT_SENT, value);
      flits = env.chan.tx_flits[0] - flits;
      progress($sformatf(
               "FLIT_SENT %0d before the clear, %0d after, %0d flits seen since",
               count_before,
               value,
               flits
               ));
      if (value > flits + 1 || value + 1 < flits)
        fail($sformatf(
             "A FLIT_SENT reads %0d after a clear, %0d flits were sent since", value, flits));
      else env.cov.hit(CP_COUNTER_CLEAR_BUSY);
      cycles(7);
    end

    // Accesses in the first cycle after a reset
    apb.write(PAL_REG_WINDOW, 33);
    reset_with_access(0, 20);
    wait_both_active();
    apb.write(PAL_REG_BE_MAX, 99);
    reset_with_access(0, 20, 1, PAL_REG_BE_MAX, 77, 77);
    apb.expect_value(PAL_REG_WINDOW, PAL_RST_WINDOW);
    wait_both_active();
    apb.write(PAL_REG_BE_MAX, PAL_RST_BE_MAX);
    cycles(1000);
    drain();
  endtask
endclass
