// Queue manager unit testbench

module tb;

  localparam int QUEUES = 64;
  localparam int PORTS = 8;
  localparam int CLASSES = 8;
  localparam int RD_LAT = 2;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic ti_enq_valid_s3 = 1'b0;
  logic [5:0] ti_enq_queue_s3 = '0;
  logic [7:0] ti_enq_cells_s3 = '0;
  logic [13:0] ti_enq_bytes_s3 = '0;
  logic tb_rd0_valid = 1'b0;
  logic [18:0] tb_rd0_side = '0;
  logic [6:0] tb_rd0_tag = '0;
  logic tb_rd1_valid = 1'b0;
  logic [18:0] tb_rd1_side = '0;
  logic [6:0] tb_rd1_tag = '0;
  logic [5:0] tr_queue_sel = '0;

  wire [63:0] tq_ready;
  wire [63:0] tq_ready2;
  wire [64*12-1:0] tq_head;
  wire [12:0] tq_occ_cells;
  wire [12:0] tq_occ_pkts;
  wire [18:0] tq_occ_bytes;

  pal_tm_qm dut (
      .clk(clk),
      .rst_n(rst_n),
      .ti_enq_valid_s3(ti_enq_valid_s3),
      .ti_enq_queue_s3(ti_enq_queue_s3),
      .ti_enq_cells_s3(ti_enq_cells_s3),
      .ti_enq_bytes_s3(ti_enq_bytes_s3),
      .tb_rd0_valid(tb_rd0_valid),
      .tb_rd0_side(tb_rd0_side),
      .tb_rd0_tag(tb_rd0_tag),
      .tb_rd1_valid(tb_rd1_valid),
      .tb_rd1_side(tb_rd1_side),
      .tb_rd1_tag(tb_rd1_tag),
      .tr_queue_sel(tr_queue_sel),
      .tq_ready(tq_ready),
      .tq_ready2(tq_ready2),
      .tq_head(tq_head),
      .tq_occ_cells(tq_occ_cells),
      .tq_occ_pkts(tq_occ_pkts),
      .tq_occ_bytes(tq_occ_bytes)
  );

  // Reference model of the queues
  typedef struct {
    int cells;
    int bytes;
    int first;
    int next_tail;
  } packet_t;
  packet_t packets[QUEUES][$];
  int head[QUEUES];
  int tail[QUEUES];
  int pkts[QUEUES];
  int cells[QUEUES];
  int bytes[QUEUES];
  int prev_cells;
  int prev_pkts;
  int prev_bytes;
  int prev_sel;
  bit window_ok;
  int window_not_now;
  int window_not_before;

  // Read side: one packet per port, one cell in flight
  int port_queue[PORTS];
  int port_cell[PORTS];
  int port_wait[PORTS];
  typedef struct {
    bit valid;
    logic [18:0] side;
    logic [6:0] tag;
  } ret_t;
  ret_t ret[2];

  // Knobs and counts
  string phase;
  int cycle;
  int errors;
  int checks;
  int enq_rate;
  int read_rate;
  int len_max;
  int queue_pick;
  int forced_queue;
  bit hold_reads;
  int refill_queue;
  int enq_gap;
  int enq_budget;
  int eop_queue[2];
  int same_cycle_hits;
  int enqueues;
  int returns;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $error("qm %s: %s at cycle %0d", phase, what, cycle);
    end
  endtask

  task automatic model_reset();
    for (int q = 0; q < QUEUES; q++) begin
      packets[q].delete();
      head[q] = q;
      tail[q] = q;
      pkts[q] = 0;
      cells[q] = 0;
      bytes[q] = 0;
    end
    for (int p = 0; p < PORTS; p++) begin
      port_queue[p] = -1;
      port_wait[p] = 0;
    end
    prev_sel = -1;
    enq_gap = 0;
  endtask

  // Outputs of this cycle against the model at its start
  task automatic check_cycle();
    for (int q = 0; q < QUEUES; q++) begin
      check(tq_ready[q] == (pkts[q] > 0), $sformatf("tq_ready[%0d] %0b with %0d packets", q,
                                                    tq_ready[q], pkts[q]));
      check(tq_ready2[q] == (pkts[q] > 1), $sformatf("tq_ready2[%0d] %0b with %0d packets", q,
                                                     tq_ready2[q], pkts[q]));
      check(tq_head[q*12+:12] == head[q], $sformatf("tq_head[%0d] %03h, model %03h", q,
                                                    tq_head[q*12+:12], head[q]));
    end

    // The window shows the queue selected in the cycle before, its counts of
    // that cycle or of this one
    if (prev_sel >= 0) begin
      bit shows_now;
      bit shows_before;
      shows_now = tq_occ_cells == cells[prev_sel] && tq_occ_pkts == pkts[prev_sel] &&
          tq_occ_bytes == bytes[prev_sel];
      shows_before = tq_occ_cells == prev_cells && tq_occ_pkts == prev_pkts &&
          tq_occ_bytes == prev_bytes;
      if (!shows_now) window_not_now++;
      if (!shows_before) window_not_before++;
      window_ok = shows_now || shows_before;
      check(window_ok, $sformatf(
            "window of queue %0d shows %0d cells %0d packets %0d bytes, model %0d %0d %0d",
            prev_sel, tq_occ_cells, tq_occ_pkts, tq_occ_bytes, cells[prev_sel], pkts[prev_sel],
            bytes[prev_sel]));
    end
    prev_sel = tr_queue_sel;
    prev_cells = cells[tr_queue_sel];
    prev_pkts = pkts[tr_queue_sel];
    prev_bytes = bytes[tr_queue_sel];
  endtask

  // Events of this cycle
  task automatic update_model();
    int q;
    if (ti_enq_valid_s3) begin
      q = ti_enq_queue_s3;
      pkts[q]++;
      cells[q] += ti_enq_cells_s3;
      bytes[q] += ti_enq_bytes_s3;
      enqueues++;
    end
    if (tb_rd0_valid) apply_return(tb_rd0_side, tb_rd0_tag);
    if (tb_rd1_valid) apply_return(tb_rd1_side, tb_rd1_tag);
  endtask

  task automatic apply_return(logic [18:0] side, logic [6:0] tag);
    int q;
    q = tag[5:0];
    cells[q]--;
    returns++;
    if (side[12]) begin
      pkts[q]--;
      bytes[q] -= side[18:13] + 1;
      head[q] = side[11:0];
    end else bytes[q] -= 64;
  endtask

  // Enqueue for the next cycle
  task automatic drive_enqueue();
    int q;
    int n;
    int len;
    packet_t pk;
    ti_enq_valid_s3 <= 1'b0;
    // An enqueue of n cells follows n cell writes, so at most one cell a cycle
    if (enq_gap > 0) begin
      enq_gap--;
      return;
    end
    if (refill_queue >= 0) begin
      if (eop_queue[0] != refill_queue && eop_queue[1] != refill_queue) return;
      refill_queue = -1;
    end else if (enq_budget > 0) enq_budget--;
    else if ($urandom_range(99, 0) >= enq_rate) return;
    q = (forced_queue >= 0) ? forced_queue : $urandom_range(QUEUES - 1, 0);
    len = $urandom_range(len_max * 64, 1);
    n = (len + 63) / 64;
    pk.cells = n;
    pk.bytes = len;
    pk.first = tail[q];
    pk.next_tail = $urandom_range(4095, 0);
    tail[q] = pk.next_tail;
    enq_gap = n - 1;
    packets[q].push_back(pk);
    ti_enq_valid_s3 <= 1'b1;
    ti_enq_queue_s3 <= 6'(q);
    ti_enq_cells_s3 <= 8'(n);
    ti_enq_bytes_s3 <= 14'(len);
  endtask

  // Port returns for the next cycle: a port reads the head packet of one of
  // its queues cell by cell, a return every three cycles at best
  task automatic drive_returns();
    int slot;
    int order[$];
    ret[0].valid = 0;
    ret[1].valid = 0;
    eop_queue[0] = -1;
    eop_queue[1] = -1;
    for (int p = 0; p < PORTS; p++) order.push_back(p);
    order.shuffle();
    slot = 0;
    foreach (order[i]) begin
      int p;
      int q;
      p = order[i];
      if (port_wait[p] > 0) begin
        port_wait[p]--;
        continue;
      end
      if (hold_reads || slot > 1 || $urandom_range(99, 0) >= read_rate) continue;
      q = port_queue[p];
      if (q < 0) begin
        int start;
        start = $urandom_range(CLASSES - 1, 0);
        for (int k = 0; k < CLASSES && q < 0; k++) begin
          int c;
          c = 8 * p + (start + k) % CLASSES;
          if (packets[c].size() > 0 && pkts[c] > 0) q = c;
        end
        if (q < 0) continue;
        port_queue[p] = q;
        port_cell[p] = 0;
      end
      begin
        packet_t pk;
        logic [18:0] side;
        pk = packets[q][0];
        port_cell[p]++;
        if (port_cell[p] == pk.cells) begin
          side = {6'(pk.bytes - 64 * (pk.cells - 1) - 1), 1'b1, 12'(pk.next_tail)};
          void'(packets[q].pop_front());
          eop_queue[slot] = q;
          port_queue[p] = -1;
        end else side = {6'd0, 1'b0, 12'($urandom_range(4095, 0))};
        ret[slot].valid = 1;
        ret[slot].side = side;
        ret[slot].tag = {1'b0, 6'(q)};
        slot++;
        port_wait[p] = RD_LAT;
      end
    end
    tb_rd0_valid <= ret[0].valid;
    tb_rd0_side  <= ret[0].side;
    tb_rd0_tag   <= ret[0].tag;
    tb_rd1_valid <= ret[1].valid;
    tb_rd1_side  <= ret[1].side;
    tb_rd1_tag   <= ret[1].tag;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      check_cycle();
      if (ti_enq_valid_s3 && ((tb_rd0_valid && tb_rd0_side[12] && tb_rd0_tag[5:0] == ti_enq_queue_s3)
          || (tb_rd1_valid && tb_rd1_side[12] && tb_rd1_tag[5:0] == ti_enq_queue_s3)))
        same_cycle_hits++;
      update_model();
      if (queue_pick < 0) tr_queue_sel <= 6'($urandom_range(QUEUES - 1, 0));
      else tr_queue_sel <= 6'(queue_pick);
      drive_returns();
      drive_enqueue();
    end else begin
      model_reset();
      ti_enq_valid_s3 <= 1'b0;
      tb_rd0_valid <= 1'b0;
      tb_rd1_valid <= 1'b0;
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit empty();
    for (int q = 0; q < QUEUES; q++) if (pkts[q] != 0 || packets[q].size() != 0) return 0;
    for (int p = 0; p < PORTS; p++) if (port_queue[p] >= 0) return 0;
    return 1;
  endfunction

  task automatic drain();
    enq_rate = 0;
    read_rate = 100;
    hold_reads = 0;
    for (int i = 0; i < 20000 && !empty(); i++) @(posedge clk);
    wait_cycles(4);
    check(empty(), "queues did not drain");
    for (int q = 0; q < QUEUES; q++)
    check(cells[q] == 0 && bytes[q] == 0, $sformatf("queue %0d holds %0d cells %0d bytes after the drain",
                                                     q, cells[q], bytes[q]));
    $display("qm %s: drained at cycle %0d, %0d enqueues, %0d returns", phase, cycle, enqueues,
             returns);
  endtask

  // Enqueue on a queue whose only packet is being read, in the cycle its
  // last cell returns
  task automatic refill_in_return_cycle(int q);
    enq_rate = 0;
    read_rate = 100;
    hold_reads = 0;
    for (int i = 0; i < 2000 && pkts[q] > 0; i++) @(posedge clk);
    hold_reads = 1;
    wait_cycles(4);
    forced_queue = q;
    enq_budget = 1;
    wait_cycles(3 + len_max);
    check(pkts[q] == 1, $sformatf("queue %0d holds %0d packets before the refill", q, pkts[q]));
    refill_queue = q;
    read_rate = 100;
    hold_reads = 0;
    for (int i = 0; i < 2000 && refill_queue >= 0; i++) @(posedge clk);
    check(refill_queue < 0, "the refill never met the last return");
    hold_reads = 1;
    wait_cycles(4);
    forced_queue = -1;
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    checks = 0;
    window_not_now = 0;
    window_not_before = 0;
    forced_queue = -1;
    refill_queue = -1;
    enq_gap = 0;
    enq_budget = 0;
    queue_pick = -1;
    hold_reads = 0;
    enq_rate = 0;
    read_rate = 0;
    len_max = 4;
    model_reset();
    phase = "reset";
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1;
    wait_cycles(3);

    phase = "one_beat_back_to_back";
    $display("qm %s: one-cell packets on one queue on consecutive cycles", phase);
    len_max = 1;
    forced_queue = 29;
    queue_pick = 29;
    enq_rate = 100;
    hold_reads = 1;
    wait_cycles(6);
    enq_rate = 0;
    wait_cycles(2);
    check(pkts[29] == 6 && tq_ready2[29], "six one-cell packets not held");
    read_rate = 100;
    hold_reads = 0;
    enq_rate = 100;
    wait_cycles(40);
    drain();

    phase = "refill_in_return_cycle";
    $display("qm %s: a queue's only packet returns its last cell as the next enqueue arrives",
             phase);
    queue_pick = 45;
    for (int i = 0; i < 6; i++) begin
      len_max = 1 + i % 3;
      forced_queue = 45;
      refill_in_return_cycle(45);
    end
    drain();
    check(same_cycle_hits > 0, "no enqueue met its queue's last return");
    $display("qm %s: %0d enqueues in the cycle of their queue's last return", phase,
             same_cycle_hits);

    phase = "random";
    $display("qm %s: random traffic on all 64 queues", phase);
    queue_pick = -1;
    for (int r = 0; r < 4; r++) begin
      len_max = 1 + $urandom_range(143, 0) * (r % 2) + $urandom_range(3, 0);
      enq_rate = $urandom_range(100, 30);
      read_rate = $urandom_range(100, 30);
      $display("qm %s: up to %0d cells, enqueue rate %0d, read rate %0d", phase, len_max,
               enq_rate, read_rate);
      wait_cycles(5000);
    end
    drain();

    phase = "reset_mid_traffic";
    enq_rate = 80;
    read_rate = 60;
    len_max = 6;
    wait_cycles(500);
    @(negedge clk);
    rst_n = 0;
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1;
    wait_cycles(1000);
    drain();

    // The window must keep to one of the two readings in every cycle
    $display("qm: window differs from the counts of its own cycle in %0d cycles, of the cycle before in %0d",
             window_not_now, window_not_before);
    check(window_not_now == 0 || window_not_before == 0, "window mixes the two readings");
    $display("qm: %0d enqueues, %0d returns, %0d checks, %0d failed", enqueues, returns, checks,
             errors);
    if (errors == 0) $display("PASS: pal_tm_qm unit test");
    else $fatal(1, "FAIL: pal_tm_qm unit test, %0d checks failed", errors);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) $fatal(1, "qm: watchdog expired at cycle %0d in %s", cycle, phase);
  end

endmodule
