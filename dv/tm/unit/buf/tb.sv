// Cell buffer unit testbench

class walk_chain;
  int queue;
  int cells[$];
  int next_read;
  int freed;
endclass

module tb;

  localparam int CELLS = 4096;
  localparam int BANKS = 16;
  localparam int ROWS = 256;
  localparam int QUEUES = 64;
  localparam int CLASSES = 8;
  localparam int PORTS = 8;
  localparam int CAP = 5;
  localparam int WRITE_RUN = 5;
  localparam int RD_LAT = 2;
  localparam int PKT_CELLS_MAX = 144;
  localparam int URGENT = 8;
  localparam int WALK_DEPTH = 16;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Inputs, as the ingress and the read engine drive them
  logic take_request = 1'b0;
  wire ti_alloc_take_s2;
  logic ti_wr_bank_valid_s2 = 1'b0;
  logic [3:0] ti_wr_bank_s2 = '0;
  logic ti_wr_valid_s3 = 1'b0;
  logic [11:0] ti_wr_cell_s3 = '0;
  logic [511:0] ti_wr_data_s3 = '0;
  logic [18:0] ti_wr_side_s3 = '0;
  logic ti_wr_release_s3 = 1'b0;
  logic ti_enq_valid_s3 = 1'b0;
  logic [11:0] ti_enq_head_s3 = '0;
  logic ti_cut_valid_s3 = 1'b0;
  logic [11:0] ti_cut_first_s3 = '0;
  logic [11:0] ti_cut_last_s3 = '0;
  logic [7:0] ti_cut_cells_s3 = '0;
  logic [5:0] ti_cut_queue_s3 = '0;
  logic ts_rd0_valid = 1'b0;
  logic [11:0] ts_rd0_cell = '0;
  logic [6:0] ts_rd0_tag = '0;
  logic ts_rd1_valid = 1'b0;
  logic [11:0] ts_rd1_cell = '0;
  logic [6:0] ts_rd1_tag = '0;

  // Outputs
  wire tb_alloc_valid;
  wire [11:0] tb_alloc_cell;
  wire tb_rd0_valid;
  wire [511:0] tb_rd0_data;
  wire [18:0] tb_rd0_side;
  wire [6:0] tb_rd0_tag;
  wire tb_rd1_valid;
  wire [511:0] tb_rd1_data;
  wire [18:0] tb_rd1_side;
  wire [6:0] tb_rd1_tag;
  wire tb_free0_valid;
  wire [5:0] tb_free0_queue;
  wire tb_free1_valid;
  wire [5:0] tb_free1_queue;
  wire tb_free2_valid;
  wire [5:0] tb_free2_queue;
  wire tb_walk_urgent;
  wire [12:0] tb_free_cells;

  pal_tm_buf dut (
      .clk(clk),
      .rst_n(rst_n),
      .ti_alloc_take_s2(ti_alloc_take_s2),
      .ti_wr_bank_valid_s2(ti_wr_bank_valid_s2),
      .ti_wr_bank_s2(ti_wr_bank_s2),
      .ti_wr_valid_s3(ti_wr_valid_s3),
      .ti_wr_cell_s3(ti_wr_cell_s3),
      .ti_wr_data_s3(ti_wr_data_s3),
      .ti_wr_side_s3(ti_wr_side_s3),
      .ti_wr_release_s3(ti_wr_release_s3),
      .ti_enq_valid_s3(ti_enq_valid_s3),
      .ti_enq_head_s3(ti_enq_head_s3),
      .ti_cut_valid_s3(ti_cut_valid_s3),
      .ti_cut_first_s3(ti_cut_first_s3),
      .ti_cut_last_s3(ti_cut_last_s3),
      .ti_cut_cells_s3(ti_cut_cells_s3),
      .ti_cut_queue_s3(ti_cut_queue_s3),
      .ts_rd0_valid(ts_rd0_valid),
      .ts_rd0_cell(ts_rd0_cell),
      .ts_rd0_tag(ts_rd0_tag),
      .ts_rd1_valid(ts_rd1_valid),
      .ts_rd1_cell(ts_rd1_cell),
      .ts_rd1_tag(ts_rd1_tag),
      .tb_alloc_valid(tb_alloc_valid),
      .tb_alloc_cell(tb_alloc_cell),
      .tb_rd0_valid(tb_rd0_valid),
      .tb_rd0_data(tb_rd0_data),
      .tb_rd0_side(tb_rd0_side),
      .tb_rd0_tag(tb_rd0_tag),
      .tb_rd1_valid(tb_rd1_valid),
      .tb_rd1_data(tb_rd1_data),
      .tb_rd1_side(tb_rd1_side),
      .tb_rd1_tag(tb_rd1_tag),
      .tb_free0_valid(tb_free0_valid),
      .tb_free0_queue(tb_free0_queue),
      .tb_free1_valid(tb_free1_valid),
      .tb_free1_queue(tb_free1_queue),
      .tb_free2_valid(tb_free2_valid),
      .tb_free2_queue(tb_free2_queue),
      .tb_walk_urgent(tb_walk_urgent),
      .tb_free_cells(tb_free_cells)
  );

  // Admission answers a cut when no cell is offered, so a take needs the offer
  assign ti_alloc_take_s2 = take_request && tb_alloc_valid;

  // The walker's reads and every freed cell_num are seen through the bound checker
  wire probe_walk_valid = dut.u_pal_tm_buf_chk.walk_valid;
  wire [11:0] probe_walk_cell = dut.u_pal_tm_buf_chk.walk_cell;
  wire [11:0] probe_free_cell0 = dut.u_pal_tm_buf_chk.free_cell0;
  wire [11:0] probe_free_cell1 = dut.u_pal_tm_buf_chk.free_cell1;
  wire [11:0] probe_free_cell2 = dut.u_pal_tm_buf_chk.free_cell2;

  // Write pins of each bank's side macro. The side field fills bits 18:0 of
  // the 32-bit row and no read returns bits 31:19, so only these pins show
  // that the rest of the row is written as zero.
  wire [BANKS-1:0] side_macro_write;
  wire [BANKS*8-1:0] side_macro_addr;
  wire [BANKS*32-1:0] side_macro_row;

  for (genvar b = 0; b < BANKS; b++) begin : g_side_macro
    assign side_macro_write[b] = dut.g_bank[b].u_side.g_narrow.u_macro.ce_in
        && dut.g_bank[b].u_side.g_narrow.u_macro.we_in;
    assign side_macro_addr[b*8+:8] = dut.g_bank[b].u_side.g_narrow.u_macro.addr_in;
    assign side_macro_row[b*32+:32] = dut.g_bank[b].u_side.g_narrow.u_macro.wd_in;
  end

  function automatic int bank_of(int cell_num);
    return cell_num % BANKS;
  endfunction

  // Reference model of the buffer
  bit free_map[CELLS];

  // Cells freed in the last cycle, offered from the next one
  int pending_free[$];
  int bank_free[BANKS];
  int free_count;
  int reserved[BANKS];
  int last_bank;
  logic [511:0] contents[CELLS];
  logic [18:0] side_of[CELLS];
  bit named_valid;
  int named_bank;

  // Port reads and walker reads in flight
  typedef struct {
    int due;
    int slot;
    int cell_num;
    logic [6:0] tag;
  } read_t;
  read_t port_reads[$];
  typedef struct {
    int due;
    int cell_num;
    int chain;
  } walk_read_t;
  walk_read_t walk_reads[$];
  walk_chain chains[$];
  int chain_ids;
  int chain_id_of[$];
  bit free2_due;
  int free2_cell;
  int free2_queue;
  int chain_count_history[3];

  // Ingress stand-in: one context per class, the queue tails and queued packets
  typedef struct {
    bit open;
    int queue;
    int fill;
    int beats_left;
    int cells[$];
  } context_t;
  context_t ctx[CLASSES];
  int tail[QUEUES];
  int queued[QUEUES][$];

  typedef struct {
    bit valid;
    bit named;
    bit take;
    bit abort;
    bit cut;
    bit first;
    bit last;
    int cls;
    int fill;
    int bytes;
  } beat_t;
  beat_t stage2;

  // Read engine stand-in
  int port_queue[PORTS];
  bit port_busy[PORTS];

  // Test knobs
  string phase;
  int cycle;
  int errors;
  int checks;
  int ingress_rate;
  int class_mask;
  int len_min;
  int len_max;
  int cut_rate;
  int abort_rate;
  int read_mode;
  bit honour_urgent;
  bit draining;
  int lineup_bank;
  int lineup_queues[$];
  int burst_queues[$];
  bit fill_mode;
  int fill_queue;
  int steer_walker;
  bit cut_last;
  int most_chains;
  bit class_clear;
  bit trace;

  // Measurements
  int run_bank;
  int run_len;
  int run_reserved;
  bit run_bounded;
  int max_run_bounded;
  int max_run_any;
  int writes_done;
  int side_rows_checked;
  int reads_done;
  int walker_frees;
  int chains_handed;
  int past_cap_takes;
  int walker_blocked;
  int both_slots_with_chains;
  int urgent_cycles;
  int one_cell_seen;

  // Every failure counts; the first few of each kind are printed
  int failures_of[string];

  task automatic check_kind(bit ok, string kind, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (!failures_of.exists(kind)) failures_of[kind] = 0;
      failures_of[kind]++;
      if (failures_of[kind] <= 8) $error("buf %s: %s at cycle %0d", phase, what, cycle);
    end
  endtask

  // The kind of a message is its text without numbers
  function automatic string kind_of(string what);
    string kind;
    kind = "";
    for (int i = 0; i < what.len(); i++)
    if (what[i] < "0" || what[i] > "9") kind = {kind, string'(what[i])};
    return kind;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) checks++;
    else check_kind(ok, kind_of(what), what);
  endtask

  // Model and stand-ins out of reset
  task automatic model_reset();
    pending_free.delete();
    for (int c = 0; c < CELLS; c++) free_map[c] = (c >= QUEUES);
    for (int b = 0; b < BANKS; b++) begin
      bank_free[b] = ROWS - QUEUES / BANKS;
      reserved[b] = QUEUES / BANKS;
    end
    free_count = CELLS - QUEUES;
    last_bank = -1;
    named_valid = 0;
    port_reads.delete();
    walk_reads.delete();
    chains.delete();
    chain_id_of.delete();
    free2_due = 0;
    for (int i = 0; i < 3; i++) chain_count_history[i] = 0;
    for (int c = 0; c < CLASSES; c++) begin
      ctx[c].open = 0;
      ctx[c].cells.delete();
    end
    for (int q = 0; q < QUEUES; q++) begin
      tail[q] = q;
      queued[q].delete();
    end
    for (int p = 0; p < PORTS; p++) begin
      port_queue[p] = -1;
      port_busy[p] = 0;
    end
    stage2 = '{default: 0};
    run_len = 0;
  endtask

  // Allocator rules: round robin after the last take's bank, below the cap and
  // off the written bank, then without the bank condition, then past the cap
  function automatic bit eligible(int rule, int b, bit excl_valid, int excl);
    if (bank_free[b] == 0) return 0;
    if (rule < 3 && reserved[b] >= CAP) return 0;
    if (rule == 1 && excl_valid && b == excl) return 0;
    return 1;
  endfunction

  function automatic int lowest_row(int b);
    for (int r = 0; r < ROWS; r++) if (free_map[r*BANKS+b]) return r;
    return -1;
  endfunction

  function automatic int offer_rule(bit excl_valid, int excl);
    for (int rule = 1; rule <= 3; rule++)
    for (int b = 0; b < BANKS; b++) if (eligible(rule, b, excl_valid, excl)) return rule;
    return 0;
  endfunction

  // Expected offer, or -1 with the buffer full; with no take yet since reset
  // the pointer is unknown and the first eligible bank from 0 is returned
  function automatic int predict_offer(bit excl_valid, int excl);
    int rule;
    int b;
    rule = offer_rule(excl_valid, excl);
    if (rule == 0) return -1;
    for (int k = 1; k <= BANKS; k++) begin
      b = (last_bank < 0) ? (k - 1) : (last_bank + k) % BANKS;
      if (eligible(rule, b, excl_valid, excl)) return lowest_row(b) * BANKS + b;
    end
    return -1;
  endfunction

  function automatic bit offer_legal(int cell_num, bit excl_valid, int excl);
    int rule;
    int b;
    rule = offer_rule(excl_valid, excl);
    b = bank_of(cell_num);
    if (rule == 0) return 0;
    if (last_bank >= 0) return cell_num == predict_offer(excl_valid, excl);
    return eligible(rule, b, excl_valid, excl) && lowest_row(b) * BANKS + b == cell_num;
  endfunction

  function automatic bit offer_bank_legal(int cell_num, bit excl_valid, int excl);
    int rule;
    rule = offer_rule(excl_valid, excl);
    if (rule == 0) return 0;
    if (last_bank >= 0) return bank_of(cell_num) == bank_of(predict_offer(excl_valid, excl));
    return eligible(rule, bank_of(cell_num), excl_valid, excl);
  endfunction

  function automatic bit other_bank_open(int b);
    for (int k = 0; k < BANKS; k++) if (k != b && bank_free[k] > 0 && reserved[k] < CAP) return 1;
    return 0;
  endfunction

  function automatic int find_chain(int id);
    foreach (chain_id_of[i]) if (chain_id_of[i] == id) return i;
    return -1;
  endfunction

  // Checks of one cycle's outputs against the model state at its start
  task automatic check_cycle();
    int offered;
    bit port_slot[2];
    int expect_cell[2];
    logic [6:0] expect_tag[2];
    int wr_bank;
    int n;

    check_kind(tb_free_cells == free_count, "free count", $sformatf("tb_free_cells %0d, model %0d", tb_free_cells,
                                                 free_count));

    // Offered cell, from the cells freed before the last cycle
    if (free_count - pending_free.size() == 0) check(!tb_alloc_valid, "a cell offered with the buffer full");
    else begin
      check_kind(tb_alloc_valid, "offer valid", $sformatf("no cell offered with %0d free",
                                                           free_count - pending_free.size()));
      if (tb_alloc_valid) begin
        offered = tb_alloc_cell;
        check(free_map[offered], $sformatf("offered cell %03h is not free", offered));
        check_kind(offer_bank_legal(offered, named_valid, named_bank), "offer bank",
                   $sformatf("offered cell %03h in bank %0d, the rules give bank %0d (last bank %0d, write bank %0d)",
                             offered, bank_of(offered), bank_of(predict_offer(named_valid, named_bank)),
                             last_bank, named_valid ? named_bank : -1));
        check_kind(offer_legal(offered, named_valid, named_bank), "offer row",
              $sformatf("offered cell %03h (bank %0d), rules give %03h (last bank %0d, write bank %0d)",
                        offered, bank_of(offered), predict_offer(named_valid, named_bank),
                        last_bank, named_valid ? named_bank : -1));
      end
    end

    // Port reads return exactly two cycles after the request
    port_slot[0] = 0;
    port_slot[1] = 0;
    n = port_reads.size();
    for (int i = n - 1; i >= 0; i--) begin
      if (port_reads[i].due == cycle) begin
        port_slot[port_reads[i].slot] = 1;
        expect_cell[port_reads[i].slot] = port_reads[i].cell_num;
        expect_tag[port_reads[i].slot] = port_reads[i].tag;
        port_reads.delete(i);
      end
    end
    check(tb_rd0_valid == port_slot[0], $sformatf("tb_rd0_valid %0b, a read returns %0b",
                                                  tb_rd0_valid, port_slot[0]));
    check(tb_rd1_valid == port_slot[1], $sformatf("tb_rd1_valid %0b, a read returns %0b",
                                                  tb_rd1_valid, port_slot[1]));
    if (tb_rd0_valid && port_slot[0]) begin
      check(tb_rd0_data === contents[expect_cell[0]], $sformatf("data of cell %03h on read 0",
                                                                expect_cell[0]));
      check(tb_rd0_side === side_of[expect_cell[0]],
            $sformatf("side of cell %03h on read 0 is %05h, written %05h", expect_cell[0],
                      tb_rd0_side, side_of[expect_cell[0]]));
      check(tb_rd0_tag === expect_tag[0], "tag of read 0");
      check(tb_free0_valid && tb_free0_queue == expect_tag[0][5:0] &&
            probe_free_cell0 == expect_cell[0], "read 0 return did not free its cell");
    end
    if (tb_rd1_valid && port_slot[1]) begin
      check(tb_rd1_data === contents[expect_cell[1]], $sformatf("data of cell %03h on read 1",
                                                                expect_cell[1]));
      check(tb_rd1_side === side_of[expect_cell[1]],
            $sformatf("side of cell %03h on read 1 is %05h, written %05h", expect_cell[1],
                      tb_rd1_side, side_of[expect_cell[1]]));
      check(tb_rd1_tag === expect_tag[1], "tag of read 1");
      check(tb_free1_valid && tb_free1_queue == expect_tag[1][5:0] &&
            probe_free_cell1 == expect_cell[1], "read 1 return did not free its cell");
    end

    // Walker frees on a slot without a port return
    if (tb_free0_valid && !tb_rd0_valid) walker_free(probe_free_cell0, tb_free0_queue);
    if (tb_free1_valid && !tb_rd1_valid) walker_free(probe_free_cell1, tb_free1_queue);
    n = walk_reads.size();
    for (int i = 0; i < n; i++)
    check(walk_reads[i].due > cycle, $sformatf("walker read of cell %03h never freed",
                                               walk_reads[i].cell_num));

    // The unwritten last cell_num of a cut, one cycle after the handover
    check(tb_free2_valid == free2_due, $sformatf("tb_free2_valid %0b, expected %0b",
                                                 tb_free2_valid, free2_due));
    if (tb_free2_valid && free2_due) begin
      check(probe_free_cell2 == free2_cell && tb_free2_queue == free2_queue,
            $sformatf("free2 of cell %03h queue %0d, expected %03h queue %0d", probe_free_cell2,
                      tb_free2_queue, free2_cell, free2_queue));
    end

    // Walker reads stay off the banks of the port reads and the write
    wr_bank = ti_wr_valid_s3 ? bank_of(ti_wr_cell_s3) : -1;
    if (probe_walk_valid) begin
      int b;
      bit found;
      b = bank_of(probe_walk_cell);
      check(!(ts_rd0_valid && ts_rd1_valid), "walker read beside two port reads");
      check(!(ts_rd0_valid && bank_of(ts_rd0_cell) == b), $sformatf(
            "walker read on bank %0d of read 0", b));
      check(!(ts_rd1_valid && bank_of(ts_rd1_cell) == b), $sformatf(
            "walker read on bank %0d of read 1", b));
      check(b != wr_bank, $sformatf("walker read on bank %0d of the write", b));
      found = 0;
      for (int i = 0; i < chains.size() && i < 2; i++) begin
        if (!found && chains[i].next_read < chains[i].cells.size() &&
            chains[i].cells[chains[i].next_read] == probe_walk_cell) begin
          walk_reads.push_back('{due: cycle + RD_LAT, cell_num: probe_walk_cell, chain: chain_id_of[i]});
          chains[i].next_read++;
          found = 1;
        end
      end
      check(found, $sformatf("walker read of cell %03h, not the next cell of the two oldest chains",
                             probe_walk_cell));
    end else if (chains.size() > 0 && !(ts_rd0_valid && ts_rd1_valid)) begin
      // Count cycles where the walker had a free slot but every candidate bank was taken
      bit blocked;
      bit any;
      blocked = 1;
      any = 0;
      for (int i = 0; i < chains.size() && i < 2; i++) begin
        if (chains[i].next_read < chains[i].cells.size()) begin
          int b;
          b = bank_of(chains[i].cells[chains[i].next_read]);
          any = 1;
          if (!((ts_rd0_valid && bank_of(ts_rd0_cell) == b) ||
                (ts_rd1_valid && bank_of(ts_rd1_cell) == b) || b == wr_bank))
            blocked = 0;
        end
      end
      if (any && blocked) walker_blocked++;
    end
    if (chains.size() > 0 && ts_rd0_valid && ts_rd1_valid) both_slots_with_chains++;
    if (chains.size() > most_chains) most_chains = chains.size();

    // Urgent while 8 or more chains are held, give or take the two being walked
    begin
      int high;
      int low;
      high = chains.size();
      low = chains.size();
      for (int i = 0; i < 3; i++) begin
        if (chain_count_history[i] > high) high = chain_count_history[i];
        if (chain_count_history[i] < low) low = chain_count_history[i];
      end
      if (tb_walk_urgent) begin
        urgent_cycles++;
        check(high >= URGENT, $sformatf("tb_walk_urgent with %0d chains", chains.size()));
      end else check(low < URGENT + 2, $sformatf("tb_walk_urgent low with %0d chains", low));
      check(chains.size() <= WALK_DEPTH + 2, $sformatf("%0d chains held by the walker",
                                                       chains.size()));
      chain_count_history[2] = chain_count_history[1];
      chain_count_history[1] = chain_count_history[0];
      chain_count_history[0] = chains.size();
    end
  endtask

  task automatic walker_free(int cell_num, int queue);
    int idx;
    int ci;
    idx = -1;
    foreach (walk_reads[i]) if (idx < 0 && walk_reads[i].cell_num == cell_num) idx = i;
    check(idx >= 0, $sformatf("cell %03h freed on a slot without a port or walker read", cell_num));
    if (idx < 0) return;
    check(walk_reads[idx].due == cycle, $sformatf(
          "walker read of cell %03h returned after %0d cycles", cell_num,
          cycle - walk_reads[idx].due + RD_LAT));
    ci = find_chain(walk_reads[idx].chain);
    walk_reads.delete(idx);
    walker_frees++;
    if (ci < 0) return;
    check(queue == chains[ci].queue, $sformatf("walker free of cell %03h for queue %0d, owner %0d",
                                               cell_num, queue, chains[ci].queue));
    chains[ci].freed++;
  endtask

  // State changes at the end of the cycle
  task automatic update_model();
    int cell_num;
    int b;

    // Offer the cells freed in the last cycle
    foreach (pending_free[i]) begin
      free_map[pending_free[i]] = 1;
      bank_free[bank_of(pending_free[i])]++;
    end
    pending_free.delete();

    // Write runs on one bank
    if (ti_wr_valid_s3) begin
      b = bank_of(ti_wr_cell_s3);
      if (run_len > 0 && b == run_bank) run_len++;
      else begin
        run_bank = b;
        run_len = 1;
        run_reserved = reserved[b];
        run_bounded = 1;
      end
      if (!other_bank_open(b)) run_bounded = 0;
      if (run_len > max_run_any) max_run_any = run_len;
      if (run_bounded) begin
        if (run_len > max_run_bounded) max_run_bounded = run_len;
        check(run_len <= run_reserved && run_len <= WRITE_RUN, $sformatf(
              "write run of %0d on bank %0d, %0d reserved at its start, bound %0d", run_len, b,
              run_reserved, WRITE_RUN));
      end
    end else run_len = 0;

    // Take
    if (ti_alloc_take_s2 && tb_alloc_valid) begin
      cell_num = tb_alloc_cell;
      b = bank_of(cell_num);
      if (trace) $display("buf trace: cycle %0d take %03h", cycle, cell_num);
      if (reserved[b] >= CAP) past_cap_takes++;
      free_map[cell_num] = 0;
      bank_free[b]--;
      free_count--;
      reserved[b]++;
      last_bank = b;
    end

    // Write and releases
    if (ti_wr_valid_s3) begin
      cell_num = ti_wr_cell_s3;
      check(!free_map[cell_num], $sformatf("write to free cell %03h", cell_num));
      contents[cell_num] = ti_wr_data_s3;
      side_of[cell_num] = ti_wr_side_s3;
      side_row_written(cell_num);
      if (ti_wr_release_s3) reserved[bank_of(cell_num)]--;
      writes_done++;
    end
    if (ti_enq_valid_s3) reserved[bank_of(ti_enq_head_s3)]--;

    // Cut: the written cells go to the walker, the last one is freed next cycle
    free2_due = 0;
    if (ti_cut_valid_s3) begin
      walk_chain chain;
      reserved[bank_of(ti_cut_last_s3)]--;
      free2_due = 1;
      free2_cell = ti_cut_last_s3;
      free2_queue = ti_cut_queue_s3;
      chain = new();
      chain.queue = ti_cut_queue_s3;
      cell_num = ti_cut_first_s3;
      for (int k = 0; k < ti_cut_cells_s3 - 1; k++) begin
        chain.cells.push_back(cell_num);
        cell_num = side_of[cell_num][11:0];
      end
      check(cell_num == ti_cut_last_s3, "cut chain does not end at its last cell");
      if (chain.cells.size() > 0) begin
        chains.push_back(chain);
        chain_id_of.push_back(chain_ids);
        chain_ids++;
        chains_handed++;
      end
    end

    // Frees
    if (tb_free0_valid) free_cell(probe_free_cell0);
    if (tb_free1_valid) free_cell(probe_free_cell1);
    if (tb_free2_valid) free_cell(probe_free_cell2);

    // Finished chains
    for (int i = chains.size() - 1; i >= 0; i--) begin
      if (chains[i].freed == chains[i].cells.size()) begin
        chains.delete(i);
        chain_id_of.delete(i);
      end
    end

    named_valid = ti_wr_bank_valid_s2;
    named_bank = ti_wr_bank_s2;
  endtask

  // The side field goes to its cell's row of its bank's side macro, bits
  // 31:19 zero, and no other side macro is written
  task automatic side_row_written(int cell_num);
    int b;
    b = bank_of(cell_num);
    check_kind(side_macro_write == BANKS'(1) << b, "side macro write",
               $sformatf("side macros written %04h for a write to bank %0d", side_macro_write, b));
    check_kind(side_macro_addr[b*8+:8] == 8'(cell_num / BANKS), "side macro row",
               $sformatf("side macro of bank %0d written at row %0d for cell %03h", b,
                         side_macro_addr[b*8+:8], cell_num));
    check_kind(side_macro_row[b*32+:32] === {13'd0, ti_wr_side_s3}, "side macro word",
               $sformatf("side macro row of cell %03h written as %08h, side field %05h", cell_num,
                         side_macro_row[b*32+:32], ti_wr_side_s3));
    side_rows_checked++;
  endtask

  task automatic free_cell(int cell_num);
    if (trace) $display("buf trace: cycle %0d free %03h", cycle, cell_num);
    check(!free_map[cell_num] && !(cell_num inside {pending_free}), $sformatf("cell %03h freed while free",
                                                                             cell_num));
    if (free_map[cell_num] || (cell_num inside {pending_free})) return;
    pending_free.push_back(cell_num);
    free_count++;
  endtask

  function automatic logic [511:0] random_data();
    logic [511:0] d;
    for (int i = 0; i < 16; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  // Stage 3 from the beat that was in stage 2
  task automatic drive_stage3(int taken);
    beat_t s;
    int c;
    s = stage2;
    ti_wr_valid_s3 <= 1'b0;
    ti_wr_release_s3 <= 1'b0;
    ti_enq_valid_s3 <= 1'b0;
    ti_cut_valid_s3 <= 1'b0;
    if (!s.valid) return;
    c = s.cls;
    if (s.take && taken < 0) s.cut = 1;
    if (s.cut || s.abort) begin
      if (!s.first) begin
        ti_cut_valid_s3 <= 1'b1;
        ti_cut_first_s3 <= ctx[c].cells[1];
        ti_cut_last_s3 <= ctx[c].fill;
        ti_cut_cells_s3 <= ctx[c].cells.size() - 1;
        ti_cut_queue_s3 <= ctx[c].queue;
      end
      ctx[c].open = 0;
      ctx[c].cells.delete();
      return;
    end
    ti_wr_valid_s3 <= 1'b1;
    ti_wr_cell_s3 <= s.fill;
    ti_wr_data_s3 <= random_data();
    ti_wr_side_s3 <= {s.last ? 6'(s.bytes - 1) : 6'd0, s.last, 12'(taken)};
    ti_wr_release_s3 <= !s.first;
    if (s.first) ctx[c].cells.delete();
    if (s.first) ctx[c].cells.push_back(s.fill);
    if (s.last) begin
      ti_enq_valid_s3 <= 1'b1;
      ti_enq_head_s3 <= ctx[c].cells[0];
      foreach (ctx[c].cells[i]) queued[ctx[c].queue].push_back(ctx[c].cells[i]);
      tail[ctx[c].queue] = taken;
      ctx[c].open = 0;
      ctx[c].cells.delete();
    end else begin
      ctx[c].cells.push_back(taken);
      ctx[c].fill = taken;
      ctx[c].beats_left--;
    end
  endtask

  // A beat of class c for the next cycle
  function automatic beat_t make_beat(int c, int queue, int beats, bit last_now);
    beat_t s;
    s = '{default: 0};
    s.valid = 1;
    s.cls = c;
    if (!ctx[c].open) begin
      ctx[c].open = 1;
      ctx[c].queue = queue;
      ctx[c].beats_left = beats;
      ctx[c].fill = tail[queue];
      s.first = 1;
    end
    s.fill = ctx[c].fill;
    s.last = last_now || ctx[c].beats_left <= 1;
    s.bytes = s.last ? $urandom_range(64, 1) : 64;
    s.named = 1;
    s.take = 1;
    return s;
  endfunction

  function automatic int tails_in(int b);
    int n;
    n = 0;
    for (int q = 0; q < QUEUES; q++) if (bank_of(tail[q]) == b) n++;
    return n;
  endfunction

  // Finish the open filler packet of the lineup
  task automatic finish_filler();
    int rate;
    rate = ingress_rate;
    ingress_rate = 100;
    draining = 1;
    while (ctx[7].open) @(posedge clk);
    wait_cycles(3);
    draining = 0;
    ingress_rate = rate;
  endtask

  // Stage 2 for the next cycle
  task automatic choose_stage2(int next_offer);
    beat_t s;
    int c;
    int open_classes;
    s = '{default: 0};

    if (fill_mode) begin
      // Long packets on one class, idle while the buffer is full
      if (next_offer >= 0 && (ctx[fill_queue%8].open || !draining)) begin
        s = make_beat(fill_queue % 8, fill_queue, PKT_CELLS_MAX, draining);
        if (s.last) fill_queue = (fill_queue + 8) % QUEUES;
      end
    end else if (lineup_bank >= 0) begin
      // Steer new tails into one bank, filler beats otherwise
      int q;
      q = -1;
      if (next_offer >= 0 && bank_of(next_offer) == lineup_bank) begin
        for (int p = 0; p < PORTS && q < 0; p++)
        if (bank_of(tail[8*p+2]) != lineup_bank && !ctx[2].open) q = 8 * p + 2;
      end
      if (q >= 0) s = make_beat(2, q, 1, 1);
      else begin
        int filler;
        filler = 8 * $urandom_range(7, 0) + 7;
        for (int p = 0; p < PORTS && bank_of(tail[filler]) == lineup_bank; p++)
        filler = 8 * p + 7;
        s = make_beat(7, filler, 20, 0);
      end
    end else if (burst_queues.size() > 0) begin
      int q;
      q = burst_queues.pop_front();
      s = make_beat(q % 8, q, 1, 1);
    end else if ($urandom_range(99, 0) < ingress_rate) begin
      // Random beat, finishing open packets only while draining
      open_classes = 0;
      for (int k = 0; k < CLASSES; k++) if (ctx[k].open) open_classes++;
      c = -1;
      for (int tries = 0; tries < 16 && c < 0; tries++) begin
        int k;
        k = $urandom_range(CLASSES - 1, 0);
        if (class_mask[k] && (!draining || ctx[k].open)) c = k;
      end
      if (c >= 0) begin
        bit was_open;
        was_open = ctx[c].open;
        s = make_beat(c, 8 * $urandom_range(PORTS - 1, 0) + c, $urandom_range(len_max, len_min),
                      draining);
        if (!draining && cut_last && s.last && !s.first) begin
          if ($urandom_range(1, 0) == 0) s.cut = 1;
          else begin
            s.abort = 1;
            s.named = 0;
          end
        end else if (!draining && $urandom_range(999, 0) < cut_rate) s.cut = 1;
        else if (!draining && was_open && $urandom_range(999, 0) < abort_rate) begin
          s.abort = 1;
          s.named = 0;
        end
        if (s.cut || s.abort) s.take = 0;
        if (next_offer < 0 && s.take) begin
          s.take = 0;
          s.cut = 1;
        end
      end
    end
    stage2 = s;
    take_request <= s.take;
    ti_wr_bank_valid_s2 <= s.named;
    ti_wr_bank_s2 <= s.named ? 4'(bank_of(s.fill)) : 4'(0);
  endtask

  // Read engine: up to two reads on distinct banks off the coming write
  task automatic drive_reads(int avoid_bank);
    int order[$];
    int grants;
    int max_grants;
    int used_bank;
    int steer_bank;
    ts_rd0_valid <= 1'b0;
    ts_rd1_valid <= 1'b0;
    if (read_mode == 0) return;
    max_grants = 2;
    if (honour_urgent && tb_walk_urgent && $urandom_range(9, 0) != 0) max_grants = 1;
    if (read_mode == 1 && $urandom_range(1, 0) == 0) max_grants = max_grants - 1;
    if (steer_walker && chains.size() > 0) max_grants = 1;

    for (int p = 0; p < PORTS; p++) order.push_back(p);
    order.shuffle();

    // Aim a read at a bank the walker needs next
    steer_bank = -1;
    if (steer_walker && chains.size() > 0 && chains[0].next_read < chains[0].cells.size())
      steer_bank = bank_of(chains[0].cells[chains[0].next_read]);
    if (steer_bank >= 0) begin
      for (int i = 0; i < PORTS; i++) begin
        int p;
        int q;
        p = order[i];
        q = port_queue[p];
        if (!port_busy[p] && q >= 0 && queued[q].size() > 0 && bank_of(queued[q][0]) == steer_bank) begin
          order[i] = order[0];
          order[0] = p;
          break;
        end
      end
    end

    grants = 0;
    used_bank = -1;
    for (int i = 0; i < PORTS && grants < max_grants; i++) begin
      int p;
      int q;
      int cell_num;
      p = order[i];
      if (port_busy[p]) continue;
      q = port_queue[p];
      if (q < 0) begin
        int start;
        start = $urandom_range(CLASSES - 1, 0);
        for (int k = 0; k < CLASSES && q < 0; k++)
        if (queued[8*p+(start+k)%CLASSES].size() > 0) q = 8 * p + (start + k) % CLASSES;
        if (q < 0) continue;
      end
      if (queued[q].size() == 0) continue;
      cell_num = queued[q][0];
      if (bank_of(cell_num) == avoid_bank || bank_of(cell_num) == used_bank) continue;
      void'(queued[q].pop_front());
      port_queue[p] = q;
      port_busy[p] = 1;
      port_reads.push_back('{due: cycle + 1 + RD_LAT, slot: grants, cell_num: cell_num, tag: {1'b0, 6'(q)}});
      if (grants == 0) begin
        ts_rd0_valid <= 1'b1;
        ts_rd0_cell  <= 12'(cell_num);
        ts_rd0_tag   <= {1'b0, 6'(q)};
      end else begin
        ts_rd1_valid <= 1'b1;
        ts_rd1_cell  <= 12'(cell_num);
        ts_rd1_tag   <= {1'b0, 6'(q)};
      end
      used_bank = bank_of(cell_num);
      grants++;
      reads_done++;
    end
  endtask

  // Port state from this cycle's returns
  task automatic port_returns();
    if (tb_rd0_valid) begin
      port_busy[tb_rd0_tag[5:3]] = 0;
      if (tb_rd0_side[12]) port_queue[tb_rd0_tag[5:3]] = -1;
    end
    if (tb_rd1_valid) begin
      port_busy[tb_rd1_tag[5:3]] = 0;
      if (tb_rd1_side[12]) port_queue[tb_rd1_tag[5:3]] = -1;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      int taken;
      int avoid;
      cycle++;
      check_cycle();
      taken = (ti_alloc_take_s2 && tb_alloc_valid) ? int'(tb_alloc_cell) : -1;
      if (tb_free_cells == 0 && tb_alloc_valid == 0) one_cell_seen |= 1;
      update_model();
      port_returns();
      avoid = (stage2.valid && stage2.named) ? bank_of(stage2.fill) : -1;
      drive_stage3(taken);
      choose_stage2(predict_offer(ti_wr_bank_valid_s2, ti_wr_bank_s2));
      drive_reads(avoid);
    end else begin
      model_reset();
      take_request <= 1'b0;
      ti_wr_bank_valid_s2 <= 1'b0;
      ti_wr_valid_s3 <= 1'b0;
      ti_enq_valid_s3 <= 1'b0;
      ti_cut_valid_s3 <= 1'b0;
      ts_rd0_valid <= 1'b0;
      ts_rd1_valid <= 1'b0;
    end
  end

  // Phase control
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_traffic(int rate, int lmin, int lmax, int cuts, int aborts, int reads,
                             bit urgent);
    ingress_rate = rate;
    len_min = lmin;
    len_max = lmax;
    cut_rate = cuts;
    abort_rate = aborts;
    read_mode = reads;
    honour_urgent = urgent;
  endtask

  function automatic bit all_idle();
    for (int c = 0; c < CLASSES; c++) if (ctx[c].open) return 0;
    for (int q = 0; q < QUEUES; q++) if (queued[q].size() > 0) return 0;
    for (int p = 0; p < PORTS; p++) if (port_busy[p] || port_queue[p] >= 0) return 0;
    return chains.size() == 0 && port_reads.size() == 0 && walk_reads.size() == 0 &&
        !stage2.valid && !free2_due;
  endfunction

  // Finish open packets, read everything back and let the walker finish
  task automatic drain();
    int waited;
    draining = 1;
    read_mode = 2;
    honour_urgent = 1;
    waited = 0;
    while (!all_idle() && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    check(all_idle(), "buffer did not drain within 20,000 cycles");
    check(free_count == CELLS - QUEUES, $sformatf("%0d free after the drain", free_count));
    draining = 0;
    $display("buf %s: drained at cycle %0d, %0d writes, %0d reads, %0d chains, %0d walker frees",
             phase, cycle, writes_done, reads_done, chains_handed, walker_frees);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1;
  endtask

  // Line up five tails in one bank, then write them on consecutive cycles
  task automatic lineup(int b);
    int waited;
    int best_before;
    int lined_up;
    lineup_bank = b;
    waited = 0;
    while (waited < 4000 && (tails_in(b) < CAP || ctx[2].open)) begin
      @(posedge clk);
      waited++;
    end
    lineup_bank = -1;
    finish_filler();
    burst_queues.delete();
    for (int q = 0; q < QUEUES; q++) if (bank_of(tail[q]) == b) burst_queues.push_back(q);
    check(burst_queues.size() == CAP, $sformatf("%0d tails lined up in bank %0d, expected %0d",
                                                burst_queues.size(), b, CAP));
    check(reserved[b] == burst_queues.size(), $sformatf("bank %0d holds %0d reserved cells", b,
                                                        reserved[b]));
    best_before = max_run_bounded;
    max_run_bounded = 0;
    lined_up = burst_queues.size();
    while (burst_queues.size() > 0) @(posedge clk);
    wait_cycles(4);
    $display("buf %s: bank %0d, %0d tails written on consecutive cycles, longest run %0d (bound %0d)",
             phase, b, lined_up, max_run_bounded, WRITE_RUN);
    check(max_run_bounded == CAP, $sformatf("longest run %0d, expected the %0d lined-up tails",
                                            max_run_bounded, CAP));
    if (best_before > max_run_bounded) max_run_bounded = best_before;
  endtask

  initial begin
    trace = $test$plusargs("trace");
    cycle = 0;
    errors = 0;
    checks = 0;
    chain_ids = 0;
    lineup_bank = -1;
    fill_mode = 0;
    draining = 0;
    steer_walker = 0;
    cut_last = 0;
    most_chains = 0;
    class_mask = 8'hFF;
    max_run_bounded = 0;
    max_run_any = 0;
    set_traffic(0, 1, 1, 0, 0, 0, 1);
    model_reset();
    phase = "reset";
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1;
    wait_cycles(4);
    check(free_count == 4032 && tb_free_cells == 13'd4032, "free count out of reset");
    check(tb_alloc_valid && tb_alloc_cell[11:4] == 8'd4, "first offer is not in row 4");

    phase = "full_rate";
    $display("buf %s: one write and two reads per cycle, all classes interleaved", phase);
    set_traffic(100, 1, 12, 0, 0, 2, 1);
    wait_cycles(4000);
    drain();

    phase = "cap_lineup";
    $display("buf %s: tails lined up in one bank, then written back to back", phase);
    set_traffic(0, 1, 1, 0, 0, 0, 1);
    lineup(5);
    lineup(12);
    drain();

    phase = "capped_only";
    $display("buf %s: fill with five tails held in bank 5, past the cap, then full", phase);
    set_traffic(0, 1, 1, 0, 0, 0, 1);
    lineup_bank = 5;
    while (tails_in(5) < CAP || ctx[2].open) @(posedge clk);
    lineup_bank = -1;
    finish_filler();
    max_run_any = 0;
    fill_queue = -1;
    for (int c = CLASSES - 1; c >= 0 && fill_queue < 0; c--) begin
      class_clear = 1;
      for (int p = 0; p < PORTS; p++) if (bank_of(tail[8*p+c]) == 5) class_clear = 0;
      if (class_clear) fill_queue = c;
    end
    check(fill_queue >= 0, "no class without a tail in bank 5");
    fill_mode = 1;
    while (free_count > 0 && cycle < WATCHDOG) @(posedge clk);
    wait_cycles(20);
    check(past_cap_takes > 0, "no take past the cap with only bank 5 free");
    $display("buf %s: %0d takes past the cap, longest write run %0d with no bank below the cap free",
             phase, past_cap_takes, max_run_any);

    phase = "one_cell";
    $display("buf %s: buffer full, one cell freed and offered from the second cycle after its free", phase);
    check(!tb_alloc_valid && tb_free_cells == 0, "buffer not full");
    read_mode = 1;
    while (free_count == 0) @(posedge clk);
    read_mode = 0;
    wait_cycles(30);
    read_mode = 2;
    drain();
    fill_mode = 0;
    check(one_cell_seen != 0, "the full buffer was never seen");

    phase = "walker_load";
    $display("buf %s: cut chains while both read slots are busy", phase);
    set_traffic(100, 2, 10, 0, 0, 0, 0);
    wait_cycles(800);
    read_mode = 2;
    cut_rate = 150;
    abort_rate = 150;
    for (int i = 0; i < 1500 && chains.size() < 10; i++) @(posedge clk);
    $display("buf %s: %0d chains held with both read slots in use", phase, chains.size());
    honour_urgent = 1;
    wait_cycles(3000);
    check(both_slots_with_chains > 0, "no cycle with both read slots busy while chains waited");
    drain();

    phase = "walker_every_packet";
    $display("buf %s: every packet of 3 beats cut at its last beat at the full ingress rate",
             phase);
    set_traffic(100, 3, 3, 0, 0, 2, 1);
    cut_last = 1;
    most_chains = 0;
    wait_cycles(3000);
    cut_last = 0;
    drain();
    $display("buf %s: at most %0d chains held at once", phase, most_chains);

    phase = "three_way";
    $display("buf %s: reads and the write aimed at the walker's banks", phase);
    set_traffic(100, 3, 12, 80, 40, 2, 1);
    steer_walker = 1;
    wait_cycles(4000);
    steer_walker = 0;
    drain();
    check(walker_blocked > 0, "the walker was never held off by the reads and the write");
    $display("buf %s: %0d cycles with the walker's banks all taken", phase, walker_blocked);

    for (int r = 0; r < 4; r++) begin
      phase = $sformatf("random_%0d", r);
      set_traffic($urandom_range(100, 40), 1, $urandom_range(144, 2), $urandom_range(40, 0),
                   $urandom_range(40, 0), 1 + $urandom_range(1, 0), 1);
      class_mask = $urandom_range(255, 1);
      $display("buf %s: rate %0d, up to %0d beats, cuts %0d/1000, aborts %0d/1000, classes %02h",
               phase, ingress_rate, len_max, cut_rate, abort_rate, class_mask);
      wait_cycles(3000);
      drain();
    end
    class_mask = 8'hFF;

    phase = "reset_mid_traffic";
    $display("buf %s: reset under load, then traffic again", phase);
    set_traffic(100, 1, 20, 30, 30, 2, 1);
    wait_cycles(1500);
    do_reset();
    check(tb_free_cells == 13'd4032, "free count after reset");
    wait_cycles(1500);
    drain();

    $display("buf: %0d writes, %0d reads, %0d cut chains, %0d walker frees, %0d urgent cycles",
             writes_done, reads_done, chains_handed, walker_frees, urgent_cycles);
    $display("buf: %0d side macro rows checked against the written side field", side_rows_checked);
    check(side_rows_checked == writes_done && writes_done > 0, "side macro rows not checked on every write");
    $display("buf: longest write run %0d while another bank below the cap had a free cell (bound %0d)",
             max_run_bounded, WRITE_RUN);
    foreach (failures_of[kind]) $display("buf: %0d failures of: %s", failures_of[kind], kind);
    $display("buf: %0d checks, %0d failed", checks, errors);
    if (errors == 0) $display("PASS: pal_tm_buf unit test");
    else $fatal(1, "FAIL: pal_tm_buf unit test, %0d checks failed", errors);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) $fatal(1, "buf: watchdog expired at cycle %0d in %s", cycle, phase);
  end

endmodule
