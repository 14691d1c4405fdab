// Scheduler and port output unit testbench

`timescale 1ns / 1ps

module tb;

  localparam int PORTS = 8;
  localparam int CLASSES = 8;
  localparam int QUEUES = 64;
  localparam int CELLS = 4096;
  localparam int BANKS = 16;
  localparam int WINDOW = 20000;
  localparam int PAUSE_BOUND = 32;
  localparam int JUMBO = 9216;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // Unit inputs, driven at the falling edge
  logic [63:0] pause = '0;
  logic [QUEUES-1:0] tq_ready = '0;
  logic [QUEUES-1:0] tq_ready2 = '0;
  logic [QUEUES*12-1:0] tq_head = '0;
  logic tb_rd0_valid = 1'b0;
  logic [511:0] tb_rd0_data = '0;
  logic [18:0] tb_rd0_side = '0;
  logic [6:0] tb_rd0_tag = '0;
  logic tb_rd1_valid = 1'b0;
  logic [511:0] tb_rd1_data = '0;
  logic [18:0] tb_rd1_side = '0;
  logic [6:0] tb_rd1_tag = '0;
  logic tb_walk_urgent = 1'b0;
  logic ti_wr_bank_valid_s2 = 1'b0;
  logic [3:0] ti_wr_bank_s2 = '0;
  logic [7:0] tr_sp = '0;
  logic [CLASSES*16-1:0] tr_quantum;
  logic [PORTS*16-1:0] tr_port_rate;
  logic [PORTS*16-1:0] tr_port_burst;
  logic tr_qcfg_wr = 1'b0;
  logic [15:0] tr_qcfg_rate = '0;
  logic [15:0] tr_qcfg_burst = '0;
  logic [5:0] tr_queue_sel = '0;
  logic [PORTS-1:0] m_axis_tready = '0;

  // Unit outputs
  wire ts_rd0_valid;
  wire [11:0] ts_rd0_cell;
  wire [6:0] ts_rd0_tag;
  wire ts_rd1_valid;
  wire [11:0] ts_rd1_cell;
  wire [6:0] ts_rd1_tag;
  wire [15:0] ts_qcfg_rate;
  wire [15:0] ts_qcfg_burst;
  wire [PORTS-1:0] to_room;
  wire [PORTS-1:0] to_low;
  wire [PORTS-1:0] to_choose;
  wire [PORTS-1:0] to_ev_last;
  wire [PORTS*4-1:0] to_ev_bytes;
  wire [PORTS-1:0] m_axis_tvalid;
  wire [PORTS*64-1:0] m_axis_tdata;
  wire [PORTS*8-1:0] m_axis_tkeep;
  wire [PORTS-1:0] m_axis_tlast;

  pal_tm_sch u_sch (
      .clk(clk),
      .rst_n(rst_n),
      .pause(pause),
      .tq_ready(tq_ready),
      .tq_ready2(tq_ready2),
      .tq_head(tq_head),
      .tb_rd0_valid(tb_rd0_valid),
      .tb_rd0_side(tb_rd0_side),
      .tb_rd0_tag(tb_rd0_tag),
      .tb_rd1_valid(tb_rd1_valid),
      .tb_rd1_side(tb_rd1_side),
      .tb_rd1_tag(tb_rd1_tag),
      .tb_walk_urgent(tb_walk_urgent),
      .ti_wr_bank_valid_s2(ti_wr_bank_valid_s2),
      .ti_wr_bank_s2(ti_wr_bank_s2),
      .to_room(to_room),
      .to_low(to_low),
      .to_choose(to_choose),
      .tr_sp(tr_sp),
      .tr_quantum(tr_quantum),
      .tr_port_rate(tr_port_rate),
      .tr_port_burst(tr_port_burst),
      .tr_qcfg_wr(tr_qcfg_wr),
      .tr_qcfg_rate(tr_qcfg_rate),
      .tr_qcfg_burst(tr_qcfg_burst),
      .tr_queue_sel(tr_queue_sel),
      .ts_rd0_valid(ts_rd0_valid),
      .ts_rd0_cell(ts_rd0_cell),
      .ts_rd0_tag(ts_rd0_tag),
      .ts_rd1_valid(ts_rd1_valid),
      .ts_rd1_cell(ts_rd1_cell),
      .ts_rd1_tag(ts_rd1_tag),
      .ts_qcfg_rate(ts_qcfg_rate),
      .ts_qcfg_burst(ts_qcfg_burst)
  );

  pal_tm_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .tb_rd0_valid(tb_rd0_valid),
      .tb_rd0_data(tb_rd0_data),
      .tb_rd0_side(tb_rd0_side),
      .tb_rd0_tag(tb_rd0_tag),
      .tb_rd1_valid(tb_rd1_valid),
      .tb_rd1_data(tb_rd1_data),
      .tb_rd1_side(tb_rd1_side),
      .tb_rd1_tag(tb_rd1_tag),
      .ts_rd0_valid(ts_rd0_valid),
      .ts_rd0_tag(ts_rd0_tag),
      .ts_rd1_valid(ts_rd1_valid),
      .ts_rd1_tag(ts_rd1_tag),
      .to_room(to_room),
      .to_low(to_low),
      .to_choose(to_choose),
      .to_ev_last(to_ev_last),
      .to_ev_bytes(to_ev_bytes)
  );

  // Buffer and queue manager model: cells, chains and packets
  int c_queue[CELLS];
  int c_seq[CELLS];
  int c_index[CELLS];
  int c_len[CELLS];
  int c_next[CELLS];
  bit c_eop[CELLS];
  bit c_live[CELLS];
  int free_cells[BANKS][$];
  int alloc_bank;

  int q_tail[QUEUES];
  int q_head[QUEUES];
  int q_pkts[QUEUES];
  int q_enq_seq[QUEUES];
  int q_sent_seq[QUEUES];
  int q_len[QUEUES][$];

  // Read returns in flight, two stages per read port
  bit ret_valid[2][2];
  int ret_cell[2][2];
  int ret_tag[2][2];

  // Read walk of each port
  bit rd_busy[PORTS];
  int rd_expect[PORTS];
  int rd_prev_return[PORTS];
  int rd_wait_max[PORTS];

  // Port monitors
  bit mon_in_frame[PORTS];
  bit mon_started[PORTS];
  int mon_queue[PORTS];
  int mon_seq[PORTS];
  int mon_offset[PORTS];
  int mon_len[PORTS];
  int mon_gaps[PORTS];
  longint bytes_class[PORTS][CLASSES];
  longint bytes_queue[QUEUES];
  longint sent_beats[PORTS];
  longint work_cycles[PORTS];
  longint low_cycles[PORTS];
  longint packets_sent;

  // Pause history
  bit pause_prev[64];
  longint pause_since[64];
  longint pause_low_at[64];
  longint pause_rise[64];
  int pause_worst;
  int pause_hits;

  // Shaper model for the jumbo case
  longint bucket16;
  longint bucket_positive_at;
  longint bucket_turned_at;
  bit bucket_positive;
  int shaped_queue;
  int shaped_rate;
  int shaped_burst;
  int shaped_starts;
  int shaped_gap_max;

  // Stimulus settings
  int size_mode;
  int fill_depth;
  bit fill_on;
  bit fill_port[PORTS];
  bit fill_class[CLASSES];
  int write_mode;
  int write_run_left;
  int write_run_bank;
  int attack_port;
  int tready_mode;
  int pause_rate;
  int jumbo_queue;

  longint cyc;
  longint reset_cyc;
  int errors;
  string phase;

  int failures_of[string];

  task automatic fail(input string msg, input string kind = "check");
    errors++;
    if (failures_of.exists(kind)) failures_of[kind]++;
    else failures_of[kind] = 1;
    $error("cycle %0d %s: %s", cyc, phase, msg);
  endtask

  function automatic logic [7:0] pbyte(input int q, input int seq, input int i);
    if (i == 0) return 8'(q);
    if (i == 1) return 8'(seq);
    if (i == 2) return 8'(seq >> 8);
    return 8'(q * 29 + seq * 7 + i * 13 + (i >> 8) * 3);
  endfunction

  function automatic int draw_len();
    case (size_mode)
      0: return 64;
      1: return 65;
      2: return ($urandom_range(99, 0) < 5) ? JUMBO : $urandom_range(1518, 60);
      3: return $urandom_range(JUMBO, 4000);
      4: return $urandom_range(300, 60);
      5: return JUMBO;
      default: return $urandom_range(1518, 60);
    endcase
  endfunction

  // Take a free cell_id, round robin over banks, or from one bank
  function automatic int take_cell(input int bank);
    int b;
    if (bank >= 0 && free_cells[bank].size() > 0) return free_cells[bank].pop_front();
    for (int i = 0; i < BANKS; i++) begin
      b = (alloc_bank + 1 + i) % BANKS;
      if (free_cells[b].size() > 0) begin
        alloc_bank = b;
        return free_cells[b].pop_front();
      end
    end
    return -1;
  endfunction

  function automatic int free_total();
    int n = 0;
    for (int b = 0; b < BANKS; b++) n += free_cells[b].size();
    return n;
  endfunction

  // Enqueue one packet of len bytes; the next cell_id of each cell_id from bank_step on
  function automatic bit enqueue(input int q, input int len, input int bank_start);
    int n, cell_id, next;
    n = (len + 63) / 64;
    if (free_total() < n + 8) return 0;
    cell_id = q_tail[q];
    for (int k = 0; k < n; k++) begin
      next = take_cell(bank_start < 0 ? -1 : (bank_start + k + 1) % BANKS);
      c_queue[cell_id] = q;
      c_seq[cell_id] = q_enq_seq[q];
      c_index[cell_id] = k;
      c_len[cell_id] = len;
      c_next[cell_id] = next;
      c_eop[cell_id] = (k == n - 1);
      c_live[cell_id] = 1'b1;
      cell_id = next;
    end
    c_live[cell_id] = 1'b0;
    q_tail[q] = cell_id;
    q_len[q].push_back(len);
    q_enq_seq[q]++;
    q_pkts[q]++;
    return 1;
  endfunction

  task automatic model_reset();
    for (int b = 0; b < BANKS; b++) free_cells[b].delete();
    for (int c = 0; c < CELLS; c++) begin
      c_live[c] = 1'b0;
      if (c >= QUEUES) free_cells[c % BANKS].push_back(c);
    end
    for (int q = 0; q < QUEUES; q++) begin
      q_tail[q] = q;
      q_head[q] = q;
      q_pkts[q] = 0;
      q_len[q].delete();
      q_enq_seq[q] = 0;
      q_sent_seq[q] = 0;
    end
    for (int r = 0; r < 2; r++) for (int s = 0; s < 2; s++) ret_valid[r][s] = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      rd_busy[p] = 1'b0;
      mon_in_frame[p] = 1'b0;
      mon_started[p] = 1'b0;
    end
    alloc_bank = 0;
  endtask

  function automatic logic [511:0] cell_data(input int cell_id);
    logic [511:0] d;
    for (int i = 0; i < 64; i++)
      d[8*i+:8] = pbyte(c_queue[cell_id], c_seq[cell_id], 64 * c_index[cell_id] + i);
    return d;
  endfunction

  function automatic logic [18:0] cell_side(input int cell_id);
    logic [18:0] s;
    s = '0;
    s[11:0] = 12'(c_next[cell_id]);
    s[12] = c_eop[cell_id];
    if (c_eop[cell_id]) s[18:13] = 6'((c_len[cell_id] - 1) % 64);
    return s;
  endfunction

  // Check one read request against the port's walk
  task automatic check_read(input int r, input bit valid, input int cell_id, input int tag);
    int p, q;
    if (!valid) return;
    q = tag & 63;
    p = q >> 3;
    if (tag[6]) fail($sformatf("read %0d carries the walker tag", r));
    if (!c_live[cell_id]) fail($sformatf("port %0d reads cell %0d, which holds no packet", p, cell_id));
    else if (c_queue[cell_id] != q)
      fail($sformatf("port %0d reads cell %0d of queue %0d with tag queue %0d", p, cell_id,
                     c_queue[cell_id], q));
    if (rd_busy[p]) begin
      if (cell_id != rd_expect[p])
        fail($sformatf("port %0d reads cell %0d, its packet's next cell is %0d", p, cell_id,
                       rd_expect[p]));
    end else begin
      if (c_index[cell_id] != 0 || cell_id != q_head[q])
        fail($sformatf("port %0d starts queue %0d at cell %0d, the head is %0d", p, q, cell_id,
                       q_head[q]));
      if (q_pkts[q] == 0) fail($sformatf("port %0d starts queue %0d with no packet", p, q));
      rd_busy[p] = 1'b1;
      note_start(p, q);
    end
    if (int'(cyc - rd_prev_return[p]) > rd_wait_max[p] && c_index[cell_id] != 0)
      rd_wait_max[p] = int'(cyc - rd_prev_return[p]);
    rd_expect[p] = -1;
  endtask

  // Pause corner and shaper gap at a packet's first read
  task automatic note_start(input int p, input int q);
    int bit_index;
    longint due;
    bit_index = 8 * p + (q & 7);
    if (pause[bit_index] && cyc - pause_rise[bit_index] <= 3) pause_hits++;
    if (q == shaped_queue) begin
      // The bucket must have been positive within the last few cycles
      if (bucket16 <= 0 && cyc - bucket_positive_at > 16)
        fail($sformatf("queue %0d started with its bucket at %0d/16 since cycle %0d", q, bucket16,
                       bucket_positive_at));
      if (shaped_starts > 0 && bucket16 > 0 && int'(cyc - bucket_turned_at) > shaped_gap_max)
        shaped_gap_max = int'(cyc - bucket_turned_at);
      shaped_starts++;
    end
  endtask

  // Apply one read return at the end of its cycle
  task automatic apply_return(input int cell_id);
    int q, p, bytes;
    q = c_queue[cell_id];
    p = q >> 3;
    bytes = c_eop[cell_id] ? ((c_len[cell_id] - 1) % 64) + 1 : 64;
    if (q == shaped_queue) bucket16 -= 16 * bytes;
    rd_prev_return[p] = int'(cyc);
    if (c_eop[cell_id]) begin
      q_pkts[q]--;
      q_head[q] = c_next[cell_id];
      rd_busy[p] = 1'b0;
    end else rd_expect[p] = c_next[cell_id];
    c_live[cell_id] = 1'b0;
    free_cells[cell_id % BANKS].push_back(cell_id);
  endtask

  // Follow every beat on every port against the packets enqueued
  task automatic monitor_ports();
    int q, seq, n, expect_keep_bytes;
    logic [63:0] d;
    logic [7:0] k;
    for (int p = 0; p < PORTS; p++) begin
      bit has_work = 1'b0;
      for (int c = 0; c < CLASSES; c++) if (q_pkts[8 * p + c] > 0) has_work = 1'b1;
      if (m_axis_tready[p] && (has_work || m_axis_tvalid[p])) work_cycles[p]++;
      if (!m_axis_tready[p]) low_cycles[p]++;
      if (mon_in_frame[p] && !m_axis_tvalid[p]) mon_gaps[p]++;

      // A packet starts when its first beat is presented
      if (m_axis_tvalid[p] && !mon_in_frame[p] && !mon_started[p]) begin
        mon_started[p] = 1'b1;
        q = m_axis_tdata[64*p+:8];
        seq = m_axis_tdata[64*p+8+:16];
        check_pause_bound(p, q & 7);
      end
      if (!(m_axis_tvalid[p] && m_axis_tready[p])) continue;

      sent_beats[p]++;
      d = m_axis_tdata[64*p+:64];
      k = m_axis_tkeep[8*p+:8];
      if (!mon_in_frame[p]) begin
        q = d[7:0];
        seq = d[23:8];
        if (q >= QUEUES || (q >> 3) != p) begin
          fail($sformatf("port %0d sends a packet of queue %0d", p, q));
          q = 8 * p;
        end
        if (q_len[q].size() == 0) begin
          fail($sformatf("port %0d sends a packet of queue %0d that holds none", p, q));
          mon_len[p] = 64;
        end else begin
          if (seq != (q_sent_seq[q] & 16'hFFFF))
            fail($sformatf("port %0d sends packet %0d of queue %0d, expected %0d", p, seq, q,
                           q_sent_seq[q]));
          mon_len[p] = q_len[q].pop_front();
        end
        mon_queue[p] = q;
        mon_seq[p] = q_sent_seq[q];
        q_sent_seq[q]++;
        mon_offset[p] = 0;
        mon_in_frame[p] = 1'b1;
      end
      q = mon_queue[p];
      n = mon_len[p] - mon_offset[p];
      expect_keep_bytes = n > 8 ? 8 : n;
      if (k != 8'((1 << expect_keep_bytes) - 1))
        fail($sformatf("port %0d TKEEP %02h at byte %0d of a %0d-byte packet", p, k,
                       mon_offset[p], mon_len[p]));
      if (m_axis_tlast[p] != (n <= 8))
        fail($sformatf("port %0d TLAST %0b at byte %0d of a %0d-byte packet", p,
                       m_axis_tlast[p], mon_offset[p], mon_len[p]));
      for (int i = 0; i < expect_keep_bytes; i++)
        if (d[8*i+:8] !== pbyte(q, mon_seq[p], mon_offset[p] + i)) begin
          fail($sformatf("port %0d queue %0d packet %0d byte %0d is %02h, expected %02h", p, q,
                         mon_seq[p], mon_offset[p] + i, d[8*i+:8],
                         pbyte(q, mon_seq[p], mon_offset[p] + i)));
          break;
        end
      bytes_class[p][q&7] += expect_keep_bytes;
      bytes_queue[q] += expect_keep_bytes;
      mon_offset[p] += 8;
      if (m_axis_tlast[p] || n <= 8) begin
        mon_in_frame[p] = 1'b0;
        mon_started[p] = 1'b0;
        packets_sent++;
      end
    end
  endtask

  // No packet of a class starts later than the bound after its pause, plus
  // one cycle for each cycle that TREADY was low in between
  task automatic check_pause_bound(input int p, input int c);
    int bit_index, late;
    bit_index = 8 * p + c;
    if (!pause[bit_index]) return;
    late = int'(cyc - pause_since[bit_index] - (low_cycles[p] - pause_low_at[bit_index]));
    if (late > pause_worst) pause_worst = late;
    if (late > PAUSE_BOUND)
      fail($sformatf("port %0d class %0d starts %0d cycles after its pause was sampled", p, c,
                     late));
  endtask

  // Per-cycle stimulus
  task automatic drive_writes();
    int b;
    case (write_mode)
      0: ti_wr_bank_valid_s2 = 1'b0;
      1: begin
        ti_wr_bank_valid_s2 = 1'b1;
        ti_wr_bank_s2 = 4'(cyc);
      end
      2: begin
        if (write_run_left == 0) begin
          write_run_bank = $urandom_range(15, 0);
          write_run_left = $urandom_range(5, 1);
        end
        write_run_left--;
        ti_wr_bank_valid_s2 = $urandom_range(9, 0) != 0;
        ti_wr_bank_s2 = 4'(write_run_bank);
      end
      default: begin
        // Runs of five writes on the bank of the attacked port's next cell_id
        if (write_run_left == 0) begin
          b = rd_busy[attack_port] && rd_expect[attack_port] >= 0 ? rd_expect[attack_port] % BANKS
              : $urandom_range(15, 0);
          if (b == write_run_bank) b = (b + 1) % BANKS;
          write_run_bank = b;
          write_run_left = 5;
        end
        write_run_left--;
        ti_wr_bank_valid_s2 = 1'b1;
        ti_wr_bank_s2 = 4'(write_run_bank);
      end
    endcase
  endtask

  task automatic drive_tready();
    for (int p = 0; p < PORTS; p++)
      case (tready_mode)
        0: m_axis_tready[p] = 1'b1;
        1: m_axis_tready[p] = $urandom_range(99, 0) < 70;
        // A 25GbE MAC takes 25 of 25.6 Gb/s
        default: m_axis_tready[p] = (cyc % 128) >= 3;
      endcase
  endtask

  task automatic drive_pause();
    for (int i = 0; i < 64; i++) begin
      if (pause_rate > 0 && $urandom_range(pause_rate, 0) == 0) pause[i] = ~pause[i];
      if (pause_rate == 0) pause[i] = 1'b0;
    end
  endtask

  task automatic fill_queues();
    int len;
    if (!fill_on) return;
    for (int q = 0; q < QUEUES; q++) begin
      if (!fill_port[q>>3] || !fill_class[q&7]) continue;
      if (q_pkts[q] < fill_depth) begin
        len = (q == jumbo_queue) ? JUMBO : draw_len();
        void'(enqueue(q, len, -1));
      end
    end
  endtask

  // One cycle: drive at the falling edge, observe, then update the model
  task automatic cycle();
    @(negedge clk);
    cyc++;

    for (int q = 0; q < QUEUES; q++) begin
      tq_ready[q] = q_pkts[q] >= 1;
      tq_ready2[q] = q_pkts[q] >= 2;
      tq_head[12*q+:12] = 12'(q_head[q]);
    end

    tb_rd0_valid = ret_valid[0][1];
    tb_rd1_valid = ret_valid[1][1];
    if (ret_valid[0][1]) begin
      tb_rd0_data = cell_data(ret_cell[0][1]);
      tb_rd0_side = cell_side(ret_cell[0][1]);
      tb_rd0_tag = 7'(ret_tag[0][1]);
    end
    if (ret_valid[1][1]) begin
      tb_rd1_data = cell_data(ret_cell[1][1]);
      tb_rd1_side = cell_side(ret_cell[1][1]);
      tb_rd1_tag = 7'(ret_tag[1][1]);
    end

    drive_writes();
    drive_tready();
    drive_pause();

    // Pause as sampled at this cycle's edge
    for (int i = 0; i < 64; i++) begin
      if (pause[i] && !pause_prev[i]) begin
        pause_since[i] = cyc;
        pause_low_at[i] = low_cycles[i>>3];
        pause_rise[i] = cyc;
      end
      pause_prev[i] = pause[i];
    end

    // Shaper model, refilled every 64 cycles
    if (shaped_queue >= 0) begin
      if ((cyc - reset_cyc) % 64 == 0) begin
        bucket16 += shaped_rate;
        if (bucket16 > 16 * shaped_burst) bucket16 = 16 * shaped_burst;
      end
      if (bucket16 > 0) begin
        if (!bucket_positive) bucket_turned_at = cyc;
        bucket_positive = 1'b1;
        bucket_positive_at = cyc;
      end else bucket_positive = 1'b0;
    end

    monitor_ports();

    // Reads of this cycle: distinct banks, away from the write bank
    check_read(0, ts_rd0_valid, ts_rd0_cell, ts_rd0_tag);
    check_read(1, ts_rd1_valid, ts_rd1_cell, ts_rd1_tag);
    if (ts_rd0_valid && ts_rd1_valid && ts_rd0_cell[3:0] == ts_rd1_cell[3:0])
      fail($sformatf("two reads on bank %0d", ts_rd0_cell[3:0]));

    if (ret_valid[0][1]) apply_return(ret_cell[0][1]);
    if (ret_valid[1][1]) apply_return(ret_cell[1][1]);
    for (int r = 0; r < 2; r++) begin
      ret_valid[r][1] = ret_valid[r][0];
      ret_cell[r][1] = ret_cell[r][0];
      ret_tag[r][1] = ret_tag[r][0];
    end
    ret_valid[0][0] = ts_rd0_valid;
    ret_cell[0][0] = ts_rd0_cell;
    ret_tag[0][0] = ts_rd0_tag;
    ret_valid[1][0] = ts_rd1_valid;
    ret_cell[1][0] = ts_rd1_cell;
    ret_tag[1][0] = ts_rd1_tag;

    fill_queues();
  endtask

  // Reset the units between phases, so deficits and buckets start afresh
  task automatic reset_units();
    rst_n = 1'b0;
    repeat (3) cycle();
    model_reset();
    rst_n = 1'b1;
    reset_cyc = cyc;
    cycle();
  endtask

  task automatic run(input int n);
    repeat (n) cycle();
  endtask

  task automatic clear_figures();
    for (int p = 0; p < PORTS; p++) begin
      sent_beats[p] = 0;
      work_cycles[p] = 0;
      mon_gaps[p] = 0;
      rd_wait_max[p] = 0;
      for (int c = 0; c < CLASSES; c++) bytes_class[p][c] = 0;
    end
    for (int q = 0; q < QUEUES; q++) bytes_queue[q] = 0;
  endtask

  task automatic set_defaults();
    fill_on = 1'b0;
    fill_depth = 3;
    for (int p = 0; p < PORTS; p++) fill_port[p] = 1'b1;
    for (int c = 0; c < CLASSES; c++) fill_class[c] = 1'b1;
    write_mode = 1;
    write_run_left = 0;
    tready_mode = 0;
    pause_rate = 0;
    jumbo_queue = -1;
    shaped_queue = -1;
    tr_sp = '0;
    for (int c = 0; c < CLASSES; c++) tr_quantum[16*c+:16] = 16'd2048;
    for (int p = 0; p < PORTS; p++) begin
      tr_port_rate[16*p+:16] = 16'd0;
      tr_port_burst[16*p+:16] = 16'd9216;
    end
  endtask

  task automatic set_queue_shaper(input int q, input int rate, input int burst);
    cycle();
    tr_queue_sel = 6'(q);
    tr_qcfg_rate = 16'(rate);
    tr_qcfg_burst = 16'(burst);
    tr_qcfg_wr = 1'b1;
    cycle();
    tr_qcfg_wr = 1'b0;
    repeat (2) cycle();
    if (ts_qcfg_rate != 16'(rate) || ts_qcfg_burst != 16'(burst))
      fail($sformatf("queue %0d shaper reads back rate %0d burst %0d, written %0d and %0d", q,
                     ts_qcfg_rate, ts_qcfg_burst, rate, burst));
  endtask

  // Stop the sources, release pause and wait for every packet to leave
  task automatic drain(input int limit);
    int left;
    bit busy;
    fill_on = 1'b0;
    pause_rate = 0;
    tready_mode = 0;
    for (int n = 0; n < limit; n++) begin
      cycle();
      busy = 1'b0;
      for (int q = 0; q < QUEUES; q++) if (q_pkts[q] != 0) busy = 1'b1;
      for (int p = 0; p < PORTS; p++) if (mon_in_frame[p] || m_axis_tvalid[p] || rd_busy[p]) busy = 1'b1;
      if (!busy) break;
    end
    left = 0;
    for (int q = 0; q < QUEUES; q++)
      if (q_sent_seq[q] != q_enq_seq[q]) begin
        left++;
        $display("%s: queue %0d sent %0d of %0d packets", phase, q, q_sent_seq[q], q_enq_seq[q]);
      end
    if (left != 0) fail($sformatf("%0d queues still hold packets %0d cycles after the sources stopped", left, limit));
    $display("%s: drained at cycle %0d, %0d packets sent so far", phase, cyc, packets_sent);
  endtask

  task automatic throughput(input string name, input int mode);
    real ratio, worst;
    phase = name;
    set_defaults();
    size_mode = mode;
    fill_on = 1'b1;
    $display("%s: every queue backlogged, TREADY high, a write on every cycle", phase);
    run(1000);
    clear_figures();
    run(WINDOW);
    worst = 100.0;
    for (int p = 0; p < PORTS; p++) begin
      ratio = 100.0 * sent_beats[p] / work_cycles[p];
      if (ratio < worst) worst = ratio;
      $display("%s: port %0d sent %0d beats on %0d cycles with work, %0.2f%%", phase, p,
               sent_beats[p], work_cycles[p], ratio);
      if (ratio < 99.0) fail($sformatf("port %0d sent on %0.2f%% of its cycles, below 99%%", p, ratio));
      if (mon_gaps[p] != 0) fail($sformatf("port %0d dropped TVALID %0d times inside a packet", p, mon_gaps[p]));
    end
    $display("%s: lowest port %0.2f%%", phase, worst);
    drain(20000);
  endtask

  // Review finding 2: every tail lined up in one bank, written on consecutive cycles
  task automatic aligned_tails();
    int q;
    phase = "aligned";
    set_defaults();
    size_mode = 1;
    fill_on = 1'b1;
    fill_port[0] = 1'b0;
    attack_port = 0;
    $display("%s: port 0 reads jumbo packets while write runs of 5 sit on its next cell's bank", phase);
    run(200);
    clear_figures();
    write_mode = 3;
    for (int n = 0; n < 4; n++) begin
      void'(enqueue(0, JUMBO, $urandom_range(15, 0)));
    end
    run(4 * 1152 + 400);
    for (int p = 0; p < PORTS; p++) begin
      $display("%s: port %0d longest wait from a return to its next read %0d cycles (waits for room included), %0d gaps", phase, p,
               rd_wait_max[p], mon_gaps[p]);
      if (mon_gaps[p] != 0) fail($sformatf("port %0d dropped TVALID %0d times inside a packet", p, mon_gaps[p]));
    end
    if (bytes_queue[0] != 4 * JUMBO)
      fail($sformatf("port 0 sent %0d bytes of its four jumbo packets", bytes_queue[0]));
    drain(20000);

    // Every port starts jumbo packets at once, so all eight are low together
    phase = "aligned_all";
    set_defaults();
    reset_units();
    write_mode = 3;
    for (int c = 1; c < CLASSES; c++) fill_class[c] = 1'b0;
    size_mode = 5;
    fill_depth = 2;
    fill_on = 1'b1;
    clear_figures();
    $display("%s: all eight ports start jumbo packets together, write runs aimed at port 0", phase);
    run(8000);
    for (int p = 0; p < PORTS; p++) begin
      $display("%s: port %0d longest wait from a return to its next read %0d cycles (waits for room included), %0d gaps",
               phase, p, rd_wait_max[p], mon_gaps[p]);
      if (mon_gaps[p] != 0) fail($sformatf("port %0d dropped TVALID %0d times inside a packet", p, mon_gaps[p]));
    end
    drain(40000);
  endtask

  task automatic dwrr_shares(input string name, input int mode, input int base, input int ports,
                             input bit bound_only);
    longint total;
    real share, target, worst;
    int qsum, worst_port, worst_class, slack;
    phase = name;
    set_defaults();
    reset_units();
    size_mode = mode;
    fill_on = 1'b1;
    fill_depth = ports < PORTS ? 2 : 3;
    for (int p = 0; p < PORTS; p++) fill_port[p] = p < ports;
    qsum = 0;
    for (int c = 0; c < CLASSES; c++) begin
      tr_quantum[16*c+:16] = 16'(base * (c + 1));
      qsum += base * (c + 1);
    end
    $display("%s: every class backlogged on every port, QUANTUM[c] = %0d x (c + 1)", phase, base);
    run(2000);
    clear_figures();
    run(WINDOW);
    worst = 0.0;
    for (int p = 0; p < ports; p++) begin
      total = 0;
      for (int c = 0; c < CLASSES; c++) total += bytes_class[p][c];
      for (int c = 0; c < CLASSES; c++) begin
        share = 100.0 * bytes_class[p][c] / total;
        target = 100.0 * base * (c + 1) / qsum;
        if (share - target > worst || target - share > worst) begin
          worst = share > target ? share - target : target - share;
          worst_port = p;
          worst_class = c;
        end
        if (!bound_only && (share - target > 2.0 || target - share > 2.0))
          fail($sformatf("port %0d class %0d has %0.2f%% of the bytes, its quantum %0.2f%%", p, c,
                         share, target), "dwrr share");
        // Deficit round robin keeps each class within a packet and a quantum of its share
        slack = JUMBO + base * (c + 1);
        if (bound_only && (bytes_class[p][c] > target * total / 100.0 + slack ||
                           bytes_class[p][c] < target * total / 100.0 - slack))
          fail($sformatf("port %0d class %0d sent %0d bytes, its share is %0.0f", p, c,
                         bytes_class[p][c], target * total / 100.0));
      end
      $display("%s: port %0d bytes by class %0d %0d %0d %0d %0d %0d %0d %0d", phase, p,
               bytes_class[p][0], bytes_class[p][1], bytes_class[p][2], bytes_class[p][3],
               bytes_class[p][4], bytes_class[p][5], bytes_class[p][6], bytes_class[p][7]);
    end
    $display("%s: largest difference from the quantum share %0.2f points (port %0d class %0d)",
             phase, worst, worst_port, worst_class);
    drain(40000);
  endtask

  // Strict priority: SP classes 7 and 6, class 7 held to a quarter of the port
  task automatic strict_priority();
    longint rest;
    phase = "sp";
    set_defaults();
    reset_units();
    size_mode = 4;
    for (int p = 0; p < PORTS; p++) set_queue_shaper(8 * p + 7, 2048, 2048);
    tr_sp = 8'hC0;
    fill_on = 1'b1;
    $display("%s: classes 7 and 6 strict, class 7 shaped to 6.4 Gb/s on every port", phase);
    run(3000);
    clear_figures();
    run(WINDOW);
    for (int p = 0; p < PORTS; p++) begin
      rest = 0;
      for (int c = 0; c < 6; c++) rest += bytes_class[p][c];
      $display("%s: port %0d class 7 %0d bytes, class 6 %0d, classes 0 to 5 %0d", phase, p,
               bytes_class[p][7], bytes_class[p][6], rest);
      if (rest != 0) fail($sformatf("port %0d sent %0d bytes of DWRR classes beside a backlogged strict class", p, rest));
      if (bytes_class[p][7] < 0.99 * 2 * WINDOW || bytes_class[p][7] > 1.01 * 2 * WINDOW)
        fail($sformatf("port %0d class 7 sent %0d bytes, rate gives %0d", p, bytes_class[p][7], 2 * WINDOW));
      $display("%s: port %0d busy on %0.2f%% of the cycles", phase, p,
               100.0 * (bytes_class[p][6] + bytes_class[p][7] + rest) / (8.0 * WINDOW));
    end
    for (int p = 0; p < PORTS; p++) set_queue_shaper(8 * p + 7, 0, 9216);
    drain(20000);
  endtask

  // A shaped queue and a shaped port, measured after their burst
  task automatic shapers();
    real rate_q, rate_p;
    phase = "shaper";
    set_defaults();
    reset_units();
    size_mode = 4;
    set_queue_shaper(8 * 3 + 5, 4096, 4096);
    tr_sp = 8'h20;
    tr_port_rate[16*2+:16] = 16'd4096;
    tr_port_burst[16*2+:16] = 16'd4096;
    fill_on = 1'b1;
    $display("%s: queue 29 (port 3, class 5, strict) and port 2 shaped to 12.8 Gb/s", phase);
    run(3000);
    clear_figures();
    run(WINDOW);
    rate_q = 100.0 * bytes_queue[29] / (4.0 * WINDOW);
    rate_p = 0;
    for (int c = 0; c < CLASSES; c++) rate_p += bytes_class[2][c];
    rate_p = 100.0 * rate_p / (4.0 * WINDOW);
    $display("%s: queue 29 sent %0d bytes, %0.2f%% of its rate", phase, bytes_queue[29], rate_q);
    $display("%s: port 2 sent %0.2f%% of its rate", phase, rate_p);
    if (rate_q < 99.0 || rate_q > 101.0) fail($sformatf("queue 29 ran at %0.2f%% of its rate", rate_q));
    if (rate_p < 99.0 || rate_p > 101.0) fail($sformatf("port 2 ran at %0.2f%% of its rate", rate_p));
    set_queue_shaper(29, 0, 9216);
    tr_port_rate[16*2+:16] = 16'd0;
    drain(20000);
  endtask

  // A jumbo drives a queue's bucket far below zero
  task automatic shaper_negative();
    phase = "negative";
    set_defaults();
    reset_units();
    size_mode = 4;
    fill_port[6] = 1'b0;
    shaped_rate = 2048;
    shaped_burst = 2048;
    // Set the burst while unshaped, so the bucket starts full at the new burst
    set_queue_shaper(8 * 6 + 1, 0, shaped_burst);
    set_queue_shaper(8 * 6 + 1, shaped_rate, shaped_burst);
    bucket16 = 16 * shaped_burst;
    bucket_positive_at = cyc;
    bucket_turned_at = cyc;
    bucket_positive = 1'b1;
    shaped_starts = 0;
    shaped_gap_max = 0;
    shaped_queue = 8 * 6 + 1;
    for (int n = 0; n < 4; n++) void'(enqueue(shaped_queue, JUMBO, -1));
    fill_on = 1'b1;
    $display("%s: queue 49 at 6.4 Gb/s with a 2,048-byte burst sends four jumbo packets", phase);
    run(4 * 4608 + 2000);
    $display("%s: %0d packets started, each within %0d cycles of its bucket turning positive",
             phase, shaped_starts, shaped_gap_max);
    if (shaped_starts != 4) fail($sformatf("%0d of 4 jumbo packets started", shaped_starts));
    if (shaped_gap_max > 80) fail($sformatf("a start came %0d cycles after the bucket turned positive", shaped_gap_max));
    shaped_queue = -1;
    set_queue_shaper(8 * 6 + 1, 0, 9216);
    drain(20000);
  endtask

  task automatic pause_bound();
    phase = "pause";
    set_defaults();
    size_mode = 2;
    fill_on = 1'b1;
    pause_rate = 300;
    tready_mode = 1;
    pause_worst = 0;
    pause_hits = 0;
    $display("%s: random pause on every port and class, random TREADY", phase);
    run(WINDOW);
    pause_rate = 0;
    tready_mode = 2;
    pause_rate = 60;
    size_mode = 0;
    $display("%s: frequent pause, 64-byte packets, TREADY paced as a 25GbE MAC", phase);
    run(WINDOW / 2);
    $display("%s: latest start after a pause was sampled %0d cycles (bound %0d)", phase, pause_worst,
             PAUSE_BOUND);
    $display("%s: %0d packets started with their pause raised in the 3 cycles before the first read",
             phase, pause_hits);
    if (pause_hits == 0) fail("no packet started with its pause raised just before its commit");
    drain(40000);
  endtask

  // Quanta, strict priority and rates rewritten while traffic runs
  task automatic rewrite();
    phase = "rewrite";
    set_defaults();
    size_mode = 2;
    fill_on = 1'b1;
    tready_mode = 1;
    write_mode = 2;
    $display("%s: quanta, SP, port and queue shapers rewritten every few hundred cycles", phase);
    for (int n = 0; n < 30; n++) begin
      run($urandom_range(600, 100));
      for (int c = 0; c < CLASSES; c++) tr_quantum[16*c+:16] = 16'($urandom_range(9000, 64));
      tr_sp = 8'($urandom_range(255, 0)) & 8'hA1;
      for (int p = 0; p < PORTS; p++) begin
        tr_port_rate[16*p+:16] = ($urandom_range(3, 0) == 0) ? 16'($urandom_range(8192, 256)) : 16'd0;
        tr_port_burst[16*p+:16] = 16'($urandom_range(9216, 64));
      end
      set_queue_shaper($urandom_range(63, 0), $urandom_range(1, 0) * $urandom_range(8192, 256),
                       $urandom_range(9216, 64));
    end
    for (int q = 0; q < QUEUES; q++) set_queue_shaper(q, 0, 9216);
    set_defaults();
    drain(60000);
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    reset_cyc = 0;
    packets_sent = 0;
    phase = "reset";
    shaped_queue = -1;
    for (int i = 0; i < 64; i++) begin
      pause_prev[i] = 1'b0;
      pause_rise[i] = -100;
    end
    model_reset();
    set_defaults();
    #0.5 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

`ifndef SCH_PHASES
 `define SCH_PHASES 255
`endif
    if (`SCH_PHASES & 1) begin
      throughput("thru64", 0);
      throughput("thru65", 1);
      throughput("thrumix", 2);
    end
    if (`SCH_PHASES & 2) aligned_tails();
    if (`SCH_PHASES & 4) begin
      dwrr_shares("dwrr", 6, 256, PORTS, 1'b0);
      dwrr_shares("dwrr_jumbo", 3, 128, 2, 1'b1);
      strict_priority();
    end
    if (`SCH_PHASES & 8) begin
      shapers();
      shaper_negative();
    end
    if (`SCH_PHASES & 16) pause_bound();
    if (`SCH_PHASES & 32) rewrite();

    $display("sch: %0d packets sent over %0d cycles", packets_sent, cyc);
    foreach (failures_of[kind]) $display("sch: %0d failures of: %s", failures_of[kind], kind);
    if (errors == 0) $display("PASS: pal_tm_sch with pal_tm_out unit test");
    else begin
      $display("sch: %0d checks failed", errors);
      $fatal(1, "FAIL: pal_tm_sch with pal_tm_out unit test, %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    wait (cyc >= 400000);
    $fatal(1, "sch: watchdog expired at cycle %0d in %s", cyc, phase);
  end

endmodule
