// Port output unit testbench

`timescale 1ns / 1ps

module tb;

  localparam int PORTS = 8;
  localparam int OUT_CELLS = 4;
  localparam int LOW_BEATS = 16;
  localparam int CHOOSE_CELLS = 3;
  localparam int W = 9;
  localparam int JUMBO = 9216;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  logic [PORTS-1:0] m_axis_tready = '0;
  logic tb_rd0_valid = 1'b0;
  logic [511:0] tb_rd0_data = '0;
  logic [18:0] tb_rd0_side = '0;
  logic [6:0] tb_rd0_tag = '0;
  logic tb_rd1_valid = 1'b0;
  logic [511:0] tb_rd1_data = '0;
  logic [18:0] tb_rd1_side = '0;
  logic [6:0] tb_rd1_tag = '0;
  logic ts_rd0_valid = 1'b0;
  logic [6:0] ts_rd0_tag = '0;
  logic ts_rd1_valid = 1'b0;
  logic [6:0] ts_rd1_tag = '0;

  wire [PORTS-1:0] m_axis_tvalid;
  wire [PORTS*64-1:0] m_axis_tdata;
  wire [PORTS*8-1:0] m_axis_tkeep;
  wire [PORTS-1:0] m_axis_tlast;
  wire [PORTS-1:0] to_room;
  wire [PORTS-1:0] to_low;
  wire [PORTS-1:0] to_choose;
  wire [PORTS-1:0] to_ev_last;
  wire [PORTS*4-1:0] to_ev_bytes;

  pal_tm_out dut (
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

  // Packets waiting for each port, and the packet each port reads
  int pend_len[PORTS][$];
  int pend_id[PORTS][$];
  int next_id;
  bit rd_open[PORTS];
  int rd_len[PORTS];
  int rd_id[PORTS];
  int rd_cell[PORTS];
  bit rd_flight[PORTS];
  longint rd_ready_at[PORTS];
  longint rd_idle_at[PORTS];
  longint rd_want_at[PORTS];
  int rd_delay_fixed[PORTS][$];

  // Reads granted, requested the cycle after and returned two cycles later
  bit req_valid[2];
  int req_port[2];
  int req_id[2];
  int req_cell[2];
  int req_len[2];
  bit ret_valid[2][2];
  int ret_port[2][2];
  int ret_id[2][2];
  int ret_cell[2][2];
  int ret_len[2][2];
  logic [511:0] ret_junk[2][2];

  // Port model: packets read, cells and beats held
  int sent_len[PORTS][$];
  int sent_id[PORTS][$];
  int held_cells[PORTS];
  int held_beats[PORTS];
  int flight_cells[PORTS];
  bit in_frame[PORTS];
  int frame_len[PORTS];
  int frame_id[PORTS];
  int frame_offset[PORTS];
  bit prev_valid[PORTS];
  bit prev_ready[PORTS];
  logic [63:0] prev_data[PORTS];
  logic [7:0] prev_keep[PORTS];
  bit prev_last[PORTS];

  // MAC pacing at 25 of 25.6 Gb/s, with 20 bytes of preamble and gap per frame
  int mac_credit[PORTS];
  int ready_mode[PORTS];

  // Figures
  longint beats_sent[PORTS];
  longint bytes_sent;
  longint packets_done;
  longint ev_bytes;
  longint ev_last;
  int gaps[PORTS];
  int max_wait;
  int delay_mode;
  int size_mode;
  int reads_per_cycle;

  longint cyc;
  int errors;
  string phase;

  int failures_of[string];

  task automatic fail(input string msg, input string kind = "check");
    errors++;
    if (failures_of.exists(kind)) failures_of[kind]++;
    else failures_of[kind] = 1;
    $error("cycle %0d %s: %s", cyc, phase, msg);
  endtask

  function automatic logic [7:0] pbyte(input int id, input int i);
    return 8'(id * 31 + i * 7 + (i >> 8) * 5 + 1);
  endfunction

  function automatic int draw_len();
    int r;
    case (size_mode)
      0: return 64;
      1: return 65;
      2: begin
        r = $urandom_range(9, 0);
        if (r < 3) return $urandom_range(130, 1);
        if (r < 8) return $urandom_range(1518, 60);
        return $urandom_range(JUMBO, 1519);
      end
      default: return $urandom_range(JUMBO, 2048);
    endcase
  endfunction

  function automatic int cells_of(input int len);
    return (len + 63) / 64;
  endfunction

  function automatic int delay_of(input int p, input int cell_index);
    int r;
    if (rd_delay_fixed[p].size() > cell_index) return rd_delay_fixed[p][cell_index];
    case (delay_mode)
      0: return 0;
      1: begin
        r = $urandom_range(99, 0);
        if (r < 70) return 0;
        if (r < 90) return $urandom_range(3, 1);
        return $urandom_range(5, 4);
      end
      default: return W;
    endcase
  endfunction

  task automatic model_reset();
    for (int p = 0; p < PORTS; p++) begin
      pend_len[p].delete();
      pend_id[p].delete();
      sent_len[p].delete();
      sent_id[p].delete();
      rd_open[p] = 1'b0;
      rd_flight[p] = 1'b0;
      rd_idle_at[p] = 0;
      rd_want_at[p] = 0;
      held_cells[p] = 0;
      held_beats[p] = 0;
      flight_cells[p] = 0;
      in_frame[p] = 1'b0;
      prev_valid[p] = 1'b0;
      mac_credit[p] = 0;
    end
    for (int r = 0; r < 2; r++) begin
      req_valid[r] = 1'b0;
      ret_valid[r][0] = 1'b0;
      ret_valid[r][1] = 1'b0;
    end
  endtask

  function automatic logic [511:0] cell_data(input int id, input int cell_index,
                                             input logic [511:0] junk, input int len);
    logic [511:0] d;
    d = junk;
    for (int i = 0; i < 64; i++)
      if (64 * cell_index + i < len) d[8*i+:8] = pbyte(id, 64 * cell_index + i);
    return d;
  endfunction

  function automatic logic [18:0] cell_side(input int cell_index, input int len);
    logic [18:0] s;
    s = 19'($urandom) & 19'hFFF;
    if (cell_index == cells_of(len) - 1) begin
      s[12] = 1'b1;
      s[18:13] = 6'((len - 1) % 64);
    end
    return s;
  endfunction

  // Check the port's flags against the cells and beats it holds
  task automatic check_flags(input int p);
    int room_cells, last_cell_out, offset, len;
    // A cell whose last beat sits in the output register may already be gone
    last_cell_out = 0;
    if (m_axis_tvalid[p] && (in_frame[p] || sent_len[p].size() > 0)) begin
      offset = in_frame[p] ? frame_offset[p] : 0;
      len = in_frame[p] ? frame_len[p] : sent_len[p][0];
      if ((offset / 8) % 8 == 7 || offset + 8 >= len) last_cell_out = 1;
    end
    room_cells = held_cells[p] + flight_cells[p];
    if (to_room[p] && room_cells - last_cell_out >= OUT_CELLS)
      fail($sformatf("port %0d to_room high with %0d cells held and %0d in flight", p,
                     held_cells[p], flight_cells[p]));
    if (!to_room[p] && room_cells < OUT_CELLS - 1)
      fail($sformatf("port %0d to_room low with %0d cells held and %0d in flight", p,
                     held_cells[p], flight_cells[p]));
    if (to_choose[p] && held_cells[p] - last_cell_out >= CHOOSE_CELLS)
      fail($sformatf("port %0d to_choose high with %0d cells held", p, held_cells[p]));
    if (!to_choose[p] && held_cells[p] < CHOOSE_CELLS - 1)
      fail($sformatf("port %0d to_choose low with %0d cells held", p, held_cells[p]));
    if (to_low[p] && held_beats[p] > LOW_BEATS + 1)
      fail($sformatf("port %0d to_low high with %0d beats held", p, held_beats[p]));
    // Once the packet's last cell is held the port needs no read, so to_low
    // is checked only while cells of the packet on the wire are still to come
    if (!to_low[p] && in_frame[p] && rd_open[p] && rd_id[p] == frame_id[p] &&
        held_beats[p] < LOW_BEATS - 2)
      fail($sformatf("port %0d to_low low inside a packet with %0d beats held", p,
                     held_beats[p]));
  endtask

  // Watch one port's beats against the packets read for it
  task automatic monitor(input int p);
    logic [63:0] d;
    logic [7:0] k;
    int n, nb;
    d = m_axis_tdata[64*p+:64];
    k = m_axis_tkeep[8*p+:8];

    // A beat not taken stays as it was
    if (prev_valid[p] && !prev_ready[p]) begin
      if (!m_axis_tvalid[p]) fail($sformatf("port %0d dropped TVALID before TREADY", p));
      else if (d !== prev_data[p] || k !== prev_keep[p] || m_axis_tlast[p] !== prev_last[p])
        fail($sformatf("port %0d changed a beat before TREADY", p));
    end
    if (in_frame[p] && !m_axis_tvalid[p]) gaps[p]++;
    prev_valid[p] = m_axis_tvalid[p];
    prev_ready[p] = m_axis_tready[p];
    prev_data[p] = d;
    prev_keep[p] = k;
    prev_last[p] = m_axis_tlast[p];

    if (!(m_axis_tvalid[p] && m_axis_tready[p])) return;
    beats_sent[p]++;
    if (!in_frame[p]) begin
      if (sent_len[p].size() == 0) begin
        fail($sformatf("port %0d sends a beat with no packet read", p));
        return;
      end
      frame_len[p] = sent_len[p].pop_front();
      frame_id[p] = sent_id[p].pop_front();
      frame_offset[p] = 0;
      in_frame[p] = 1'b1;
    end
    n = frame_len[p] - frame_offset[p];
    nb = n > 8 ? 8 : n;
    if (k !== 8'((1 << nb) - 1))
      fail($sformatf("port %0d TKEEP %02h at byte %0d of a %0d-byte packet", p, k,
                     frame_offset[p], frame_len[p]));
    if (m_axis_tlast[p] !== (n <= 8))
      fail($sformatf("port %0d TLAST %0b at byte %0d of a %0d-byte packet", p, m_axis_tlast[p],
                     frame_offset[p], frame_len[p]));
    for (int i = 0; i < nb; i++)
      if (d[8*i+:8] !== pbyte(frame_id[p], frame_offset[p] + i)) begin
        fail($sformatf("port %0d packet %0d byte %0d is %02h, expected %02h", p, frame_id[p],
                       frame_offset[p] + i, d[8*i+:8], pbyte(frame_id[p], frame_offset[p] + i)));
        break;
      end
    bytes_sent += nb;
    held_beats[p]--;
    if ((frame_offset[p] / 8) % 8 == 7 || n <= 8) held_cells[p]--;
    frame_offset[p] += 8;
    if (n <= 8) begin
      in_frame[p] = 1'b0;
      packets_done++;
    end
  endtask

  // The read engine's stand-in: commit, then one read at a time per port
  task automatic grant_reads();
    int order[PORTS];
    int granted, p, j, t;
    // Serve the ports that have waited longest first, ties in random order
    for (int i = 0; i < PORTS; i++) order[i] = i;
    for (int i = PORTS - 1; i > 0; i--) begin
      j = $urandom_range(i, 0);
      t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    for (int i = 1; i < PORTS; i++)
      for (int m = i; m > 0 && rd_want_at[order[m]] < rd_want_at[order[m-1]]; m--) begin
        t = order[m];
        order[m] = order[m-1];
        order[m-1] = t;
      end
    granted = 0;
    req_valid[0] = 1'b0;
    req_valid[1] = 1'b0;
    for (int i = 0; i < PORTS; i++) begin
      p = order[i];
      // A port is idle from the cycle after its last read returns
      if (!rd_open[p] && cyc >= rd_idle_at[p] && to_choose[p] && pend_len[p].size() > 0) begin
        rd_open[p] = 1'b1;
        rd_len[p] = pend_len[p].pop_front();
        rd_id[p] = pend_id[p].pop_front();
        rd_cell[p] = 0;
        rd_ready_at[p] = cyc + delay_of(p, 0);
        rd_want_at[p] = cyc;
        sent_len[p].push_back(rd_len[p]);
        sent_id[p].push_back(rd_id[p]);
      end
      // A wait counts only while the port has room
      if (rd_open[p] && !rd_flight[p] && !to_room[p] && rd_want_at[p] < cyc) rd_want_at[p] = cyc;
      if (granted == reads_per_cycle || !rd_open[p] || rd_flight[p] || !to_room[p]) continue;
      if (cyc < rd_ready_at[p]) continue;
      if (cyc - rd_want_at[p] > max_wait) max_wait = int'(cyc - rd_want_at[p]);
      req_valid[granted] = 1'b1;
      req_port[granted] = p;
      req_id[granted] = rd_id[p];
      req_cell[granted] = rd_cell[p];
      req_len[granted] = rd_len[p];
      rd_flight[p] = 1'b1;
      granted++;
    end
  endtask

  task automatic drive_ready();
    for (int p = 0; p < PORTS; p++)
      case (ready_mode[p])
        0: m_axis_tready[p] = 1'b1;
        1: begin
          mac_credit[p] += 125;
          if (mac_credit[p] > 16 * 64) mac_credit[p] = 16 * 64;
          m_axis_tready[p] = mac_credit[p] >= 16 * 8;
        end
        default: m_axis_tready[p] = $urandom_range(1, 0);
      endcase
  endtask

  task automatic cycle();
    @(negedge clk);
    cyc++;

    // Requests granted last cycle, returns of two cycles back
    ts_rd0_valid = req_valid[0];
    ts_rd0_tag = 7'({req_port[0], 3'($urandom)});
    ts_rd1_valid = req_valid[1];
    ts_rd1_tag = 7'({req_port[1], 3'($urandom)});
    tb_rd0_valid = ret_valid[0][1];
    tb_rd1_valid = ret_valid[1][1];
    if (ret_valid[0][1]) begin
      tb_rd0_data = cell_data(ret_id[0][1], ret_cell[0][1], ret_junk[0][1], ret_len[0][1]);
      tb_rd0_side = cell_side(ret_cell[0][1], ret_len[0][1]);
      tb_rd0_tag = 7'({ret_port[0][1], 3'($urandom)});
    end else begin
      tb_rd0_data = {16{$urandom}};
      tb_rd0_tag = 7'($urandom);
      tb_rd0_side = 19'($urandom);
    end
    if (ret_valid[1][1]) begin
      tb_rd1_data = cell_data(ret_id[1][1], ret_cell[1][1], ret_junk[1][1], ret_len[1][1]);
      tb_rd1_side = cell_side(ret_cell[1][1], ret_len[1][1]);
      tb_rd1_tag = 7'({ret_port[1][1], 3'($urandom)});
    end else begin
      tb_rd1_data = {16{$urandom}};
      tb_rd1_tag = 7'($urandom);
      tb_rd1_side = 19'($urandom);
    end
    drive_ready();

    for (int p = 0; p < PORTS; p++) begin
      check_flags(p);
      monitor(p);
      if (m_axis_tvalid[p] && m_axis_tready[p] && ready_mode[p] == 1)
        mac_credit[p] -= 16 * 8 + (m_axis_tlast[p] ? 16 * 20 : 0);
    end
    for (int p = 0; p < PORTS; p++) begin
      if (to_ev_last[p]) ev_last++;
      ev_bytes += to_ev_bytes[4*p+:4];
    end

    // Apply returns and requests at the end of the cycle
    for (int r = 0; r < 2; r++) begin
      if (ret_valid[r][1]) begin
        int p, beats;
        p = ret_port[r][1];
        beats = (ret_len[r][1] - 64 * ret_cell[r][1] + 7) / 8;
        held_cells[p]++;
        held_beats[p] += beats > 8 ? 8 : beats;
        flight_cells[p]--;
        rd_flight[p] = 1'b0;
        rd_cell[p]++;
        if (rd_cell[p] == cells_of(rd_len[p])) begin
          rd_open[p] = 1'b0;
          rd_idle_at[p] = cyc + 1;
        end
        else begin
          rd_ready_at[p] = cyc + delay_of(p, rd_cell[p]);
          rd_want_at[p] = cyc;
        end
      end
    end
    for (int r = 0; r < 2; r++) begin
      ret_valid[r][1] = ret_valid[r][0];
      ret_port[r][1] = ret_port[r][0];
      ret_id[r][1] = ret_id[r][0];
      ret_cell[r][1] = ret_cell[r][0];
      ret_len[r][1] = ret_len[r][0];
      ret_junk[r][1] = ret_junk[r][0];
    end
    ret_valid[0][0] = ts_rd0_valid;
    ret_valid[1][0] = ts_rd1_valid;
    for (int r = 0; r < 2; r++) begin
      if (!req_valid[r]) continue;
      ret_port[r][0] = req_port[r];
      ret_id[r][0] = req_id[r];
      ret_cell[r][0] = req_cell[r];
      ret_len[r][0] = req_len[r];
      ret_junk[r][0] = {16{$urandom}};
      flight_cells[req_port[r]]++;
    end
    grant_reads();
  endtask

  task automatic feed(input int packets);
    for (int p = 0; p < PORTS; p++)
      for (int n = 0; n < packets; n++) begin
        pend_len[p].push_back(draw_len());
        pend_id[p].push_back(next_id++);
      end
  endtask

  // Run until every packet is out
  task automatic run_out(input int limit);
    bit busy;
    int n;
    for (n = 0; n < limit; n++) begin
      cycle();
      busy = 1'b0;
      for (int p = 0; p < PORTS; p++)
        if (pend_len[p].size() != 0 || rd_open[p] || sent_len[p].size() != 0 || in_frame[p])
          busy = 1'b1;
      if (!busy) break;
    end
    if (n == limit) fail($sformatf("packets still queued after %0d cycles", limit));

    // Let the event pulses of the last beats through
    repeat (4) cycle();
  endtask

  task automatic clear_figures();
    for (int p = 0; p < PORTS; p++) begin
      gaps[p] = 0;
      beats_sent[p] = 0;
    end
    max_wait = 0;
  endtask

  task automatic report_gaps();
    int total;
    total = 0;
    for (int p = 0; p < PORTS; p++) total += gaps[p];
    $display("%s: %0d packets out, longest wait for a read %0d cycles, %0d cycles with TVALID low inside a packet",
             phase, packets_done, max_wait, total);
    for (int p = 0; p < PORTS; p++)
      if (gaps[p] != 0)
        fail($sformatf("port %0d dropped TVALID on %0d cycles inside packets", p, gaps[p]), "no gap");
  endtask

  task automatic set_ready(input int a, input int b, input int c);
    for (int p = 0; p < PORTS; p++) ready_mode[p] = p < 3 ? a : p < 6 ? b : c;
  endtask

  task automatic phase_run(input string name, input int sizes, input int delays, input int packets,
                           input int a, input int b, input int c);
    phase = name;
    size_mode = sizes;
    delay_mode = delays;
    set_ready(a, b, c);
    clear_figures();
    $display("%s: %0d packets per port", phase, packets);
    feed(packets);
    run_out(400000);
    report_gaps();
  endtask

  // One packet per port with fixed read delays
  task automatic directed(input string name, input int len, input int d2, input int d3, input int d4);
    phase = name;
    delay_mode = 0;
    set_ready(0, 0, 0);
    clear_figures();
    rd_delay_fixed[0].delete();
    rd_delay_fixed[0].push_back(0);
    rd_delay_fixed[0].push_back(d2);
    rd_delay_fixed[0].push_back(d3);
    rd_delay_fixed[0].push_back(d4);
    pend_len[0].push_back(len);
    pend_id[0].push_back(next_id++);
    $display("%s: a %0d-byte packet on port 0, read delays 0 %0d %0d %0d", phase, len, d2, d3, d4);
    run_out(20000);
    for (int p = 0; p < PORTS; p++) rd_delay_fixed[p].delete();
    report_gaps();
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    next_id = 1;
    packets_done = 0;
    bytes_sent = 0;
    ev_bytes = 0;
    ev_last = 0;
    reads_per_cycle = 2;
    phase = "reset";
    model_reset();
    set_ready(0, 0, 0);
    #0.5 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    for (int p = 0; p < PORTS; p++)
      if (m_axis_tvalid[p] || to_ev_last[p]) fail($sformatf("port %0d active in reset", p));
    rst_n = 1'b1;

`ifdef OUT_TWO_LATE
    directed("third_fourth_late", 1024, 0, W, W);
`else
    phase_run("sizes", 2, 0, 60, 0, 0, 0);
    phase_run("paced", 2, 0, 40, 0, 1, 2);
    phase_run("short", 0, 0, 300, 2, 2, 1);
    phase_run("short65", 1, 0, 300, 0, 1, 2);
    phase_run("delays", 2, 1, 60, 0, 0, 0);
    phase_run("delays_paced", 2, 1, 40, 1, 1, 2);
    directed("second_late", 1024, W, 0, 0);
    directed("third_late", 1024, 0, W, 0);
    directed("short_late", 65, W, 0, 0);
`endif

    $display("out: %0d packets and %0d bytes sent, events counted %0d packets and %0d bytes",
             packets_done, bytes_sent, ev_last, ev_bytes);
    if (ev_last != packets_done || ev_bytes != bytes_sent)
      fail("to_ev_last or to_ev_bytes disagree with the beats sent");

    foreach (failures_of[kind]) $display("out: %0d failures of: %s", failures_of[kind], kind);
    if (errors == 0) $display("PASS: pal_tm_out unit test");
    else begin
      $display("out: %0d checks failed", errors);
      $fatal(1, "FAIL: pal_tm_out unit test, %0d errors", errors);
    end
    $finish;
  end

  initial begin
    wait (cyc >= 600000);
    $fatal(1, "out: watchdog expired at cycle %0d in %s", cyc, phase);
  end

endmodule
