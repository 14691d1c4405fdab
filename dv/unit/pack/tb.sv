// Packer unit testbench

`timescale 1ns / 1ps

module tb;

  import "DPI-C" function int unsigned pal_zlib_crc32(
    input bit [2047:0] data,
    input int unsigned len
  );

  localparam int CELLS = 2048;
  localparam int CLASSES = 8;
  localparam logic [2:0] DOWN = 3'd0;
  localparam logic [2:0] INIT = 3'd1;
  localparam logic [2:0] ACTIVE = 3'd2;
  localparam logic [2:0] RETRAIN = 3'd3;
  localparam logic [2:0] FAILED = 3'd4;
  localparam int HIST = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // DUT inputs
  logic [31:0] adm_q_count;
  logic [351:0] adm_q_cell;
  logic [31:0] adm_q_eop;
  logic [511:0] adm_rd_data;
  logic [95:0] co_credit_avail;
  logic [9:0] co_ack_seq;
  logic co_nak;
  logic [15:0] co_cred0;
  logic [15:0] co_cred1;
  logic co_ctrl_req;
  logic co_ctrl_more;
  logic rp_window_open;
  logic [9:0] rp_next_seq;
  logic [9:0] rp_send_seq;
  logic rp_rpl_valid;
  logic [9:0] rp_rpl_seq;
  logic [2:0] rp_rpl_class;
  logic [1:0] rp_rpl_start;
  logic [3:0] rp_rpl_slots;
  logic [3:0] rp_rpl_eop;
  logic [54:0] rp_rpl_cells;
  logic [2:0] lk_state;
  logic lk_tx_en;
  logic lk_flush;
  logic lk_ctrl_req;
  logic [2:0] lk_ctrl_subtype;
  logic [9:0] lk_ctrl_tag;
  logic [9:0] lk_ctrl_echo;
  logic lk_ctrl_active;
  logic [63:0] lk_cfg_quantum;
  logic phy_link_up;

  // DUT outputs
  wire phy_tx_valid;
  wire phy_tx_flit_start;
  wire [511:0] phy_tx_data;
  wire pk_deq_valid;
  wire [2:0] pk_deq_class;
  wire [2:0] pk_deq_count;
  wire pk_rd_valid;
  wire [10:0] pk_rd_cell;
  wire pk_free_valid;
  wire [10:0] pk_free_cell;
  wire [2:0] pk_free_class;
  wire pk_commit_valid;
  wire [2:0] pk_commit_class;
  wire [1:0] pk_commit_start;
  wire [3:0] pk_commit_slots;
  wire [3:0] pk_commit_eop;
  wire [54:0] pk_commit_cells;
  wire pk_rpl_take;
  wire pk_sent_valid;
  wire [2:0] pk_sent_class;
  wire [2:0] pk_sent_cells;
  wire pk_fields_take;
  wire pk_ctrl_done;
  wire pk_tx_idle;
  wire pk_flit_sent;
  wire pk_nak_sent;
  wire pk_lost;

  pal_pack dut (
      .clk(clk),
      .rst_n(rst_n),
      .adm_q_count(adm_q_count),
      .adm_q_cell(adm_q_cell),
      .adm_q_eop(adm_q_eop),
      .adm_rd_data(adm_rd_data),
      .co_credit_avail(co_credit_avail),
      .co_ack_seq(co_ack_seq),
      .co_nak(co_nak),
      .co_cred0(co_cred0),
      .co_cred1(co_cred1),
      .co_ctrl_req(co_ctrl_req),
      .co_ctrl_more(co_ctrl_more),
      .rp_window_open(rp_window_open),
      .rp_next_seq(rp_next_seq),
      .rp_send_seq(rp_send_seq),
      .rp_rpl_valid(rp_rpl_valid),
      .rp_rpl_seq(rp_rpl_seq),
      .rp_rpl_class(rp_rpl_class),
      .rp_rpl_start(rp_rpl_start),
      .rp_rpl_slots(rp_rpl_slots),
      .rp_rpl_eop(rp_rpl_eop),
      .rp_rpl_cells(rp_rpl_cells),
      .lk_state(lk_state),
      .lk_tx_en(lk_tx_en),
      .lk_flush(lk_flush),
      .lk_ctrl_req(lk_ctrl_req),
      .lk_ctrl_subtype(lk_ctrl_subtype),
      .lk_ctrl_tag(lk_ctrl_tag),
      .lk_ctrl_echo(lk_ctrl_echo),
      .lk_ctrl_active(lk_ctrl_active),
      .lk_cfg_quantum(lk_cfg_quantum),
      .phy_link_up(phy_link_up),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx_flit_start(phy_tx_flit_start),
      .phy_tx_data(phy_tx_data),
      .pk_deq_valid(pk_deq_valid),
      .pk_deq_class(pk_deq_class),
      .pk_deq_count(pk_deq_count),
      .pk_rd_valid(pk_rd_valid),
      .pk_rd_cell(pk_rd_cell),
      .pk_free_valid(pk_free_valid),
      .pk_free_cell(pk_free_cell),
      .pk_free_class(pk_free_class),
      .pk_commit_valid(pk_commit_valid),
      .pk_commit_class(pk_commit_class),
      .pk_commit_start(pk_commit_start),
      .pk_commit_slots(pk_commit_slots),
      .pk_commit_eop(pk_commit_eop),
      .pk_commit_cells(pk_commit_cells),
      .pk_rpl_take(pk_rpl_take),
      .pk_sent_valid(pk_sent_valid),
      .pk_sent_class(pk_sent_class),
      .pk_sent_cells(pk_sent_cells),
      .pk_fields_take(pk_fields_take),
      .pk_ctrl_done(pk_ctrl_done),
      .pk_tx_idle(pk_tx_idle),
      .pk_flit_sent(pk_flit_sent),
      .pk_nak_sent(pk_nak_sent),
      .pk_lost(pk_lost)
  );

  // Test knobs, set by the phases
  int enq_pct[CLASSES];
  int pkt_max;
  int qlen_max;
  int credit_limit;
  int credit_pct;
  int window;
  int ack_delay;
  bit acks_on;
  int ctrl_pct;
  int field_pct;
  int hc_stall_pct;
  int window_shut_pct;
  bit more_off;
  bit model_on;

  // Counters and results
  int errors;
  int checks;
  int now;
  int data_flits;
  int full_flits;
  int ctrl_flits;
  int ctrl_behind;
  int ctrl_behind_hold;
  int init_flits;
  int replay_flits;
  int cut_flits;
  int valid_beats;
  int freed_cells;
  int drained_cells;
  int n_falls;
  int n_reloads;
  int n_stops_busy;
  int class_cells[CLASSES];

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", now, msg);
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // Admission model: cell memory, class queues and head caches
  logic [511:0] mem[CELLS];
  bit cell_busy[CELLS];
  int free_pool[$];
  int qcell[CLASSES][$];
  bit qeop[CLASSES][$];
  int hc[CLASSES];
  int pkt_left[CLASSES];

  // Class slot streams: dequeued cells and next slot to send
  int stream_cell[CLASSES][$];
  bit stream_eop[CLASSES][$];
  int stream_pos[CLASSES];
  bit last_deq_eop[CLASSES];
  bit drain[CLASSES];
  bit expect_free[CELLS];
  int expect_free_count;

  // Far-end credit and replay stand-ins
  int credit[CLASSES];
  int next_seq;
  int oldest;
  int unacked;
  int replay_ptr;
  bit replaying;
  int replay_gap;
  int last_take;
  typedef struct {
    bit valid;
    int cls;
    int start;
    int slots;
    int eop;
    int cells[5];
    int ncells;
    logic [1919:0] payload;
    int sent;
    int sent_at;
    logic [2047:0] image;
  } desc_t;
  desc_t ring[1024];
  desc_t ring_old[1024];
  int flush_at = -100;

  // Coalescer stand-in: fields latched at each take
  typedef struct {
    logic [9:0] ack;
    bit nak;
    logic [31:0] cred;
    int at;
  } fields_t;
  fields_t fields_q  [$];
  fields_t fields_old[$];

  // The coalescer binds the fields offered in the cycle in which the packer
  // marks a header, outside a flush, and takes them at the edge that ends
  // the header beat if the link is up then. The packer drives the marked
  // header in the next cycle unless the link is down in the marking cycle
  // or it is the first cycle that leaves ACTIVE for RETRAIN or FAILED.
  bit was_active;
  bit coal_take;
  bit mark_q;
  bit drop_q;
  bit bound_q;
  fields_t bound_fl;
  int n_dropped_headers;
  int n_refused;

  // INIT requests committed
  typedef struct {
    logic [2:0] subtype;
    logic [9:0] tag;
    logic [9:0] echo;
    bit active;
  } init_t;
  init_t init_q[$];

  // History of what the packer saw in each cycle
  int h_count[HIST][CLASSES];
  int h_credit[HIST][CLASSES];
  bit h_window[HIST];
  bit h_rpl[HIST];
  bit h_tx_en[HIST];
  logic [2:0] h_state[HIST];
  bit h_co_req[HIST];
  bit h_co_more[HIST];
  bit h_pipe_busy[HIST];
  bit h_fields_start[HIST];
  bit h_lk_req[HIST];
  int h_send_seq[HIST];
  bit h_data_ready[HIST];
  bit h_deq_valid[HIST];
  int h_deq_class[HIST];
  int h_vis_time[CLASSES];
  int disturb_until;

  // Outputs sampled at the edge for the stimulus
  bit m_rd_valid;
  int m_rd_cell;
  bit m_fields_take;
  bit m_ctrl_done;
  bit m_rpl_take;

  // Read data pipe
  logic [511:0] rd_pipe0;
  logic [511:0] rd_pipe1;
  bit rd_pipe0_v;
  bit rd_pipe1_v;

  // Flit assembly
  logic [2047:0] flit;
  int beat_no;
  int flit_start_time;
  int first_beat_time;
  int idle_latency;

  function automatic logic [2:0] rnd3();
    return 3'($urandom_range(7));
  endfunction

  task automatic model_reset();
    free_pool.delete();
    for (int i = 0; i < CELLS; i++) begin
      cell_busy[i]   = 0;
      expect_free[i] = 0;
      free_pool.push_back(i);
    end
    free_pool.shuffle();
    expect_free_count = 0;
    for (int c = 0; c < CLASSES; c++) begin
      qcell[c].delete();
      qeop[c].delete();
      hc[c] = 0;
      pkt_left[c] = 0;
      stream_cell[c].delete();
      stream_eop[c].delete();
      stream_pos[c] = 0;
      last_deq_eop[c] = 1;
      drain[c] = 0;
      credit[c] = credit_limit;
    end
    next_seq = 0;
    oldest = 0;
    unacked = 0;
    replaying = 0;
    replay_gap = 0;
    for (int s = 0; s < 1024; s++) ring[s].valid = 0;
    fields_q.delete();
    mark_q = 0;
    bound_q = 0;
    init_q.delete();
    beat_no = 0;
  endtask

  // Release the cells whose last slot a flit carried
  task automatic release_flit(input int seq);
    desc_t d;
    d = ring[seq];
    for (int j = 0; j < d.ncells; j++) begin
      if (4 * j + 3 <= d.start + d.slots - 1) begin
        check(cell_busy[d.cells[j]], $sformatf("ack frees idle cell %0d", d.cells[j]));
        cell_busy[d.cells[j]] = 0;
        free_pool.push_back(d.cells[j]);
      end
    end
  endtask

  // Model of a flush: descriptors dropped, carry and open packets discarded
  task automatic model_flush();
    while (unacked > 0) begin
      release_flit(oldest);
      oldest = (oldest + 1) % 1024;
      unacked--;
    end
    for (int c = 0; c < CLASSES; c++) begin
      if (stream_pos[c] % 4 != 0) begin
        int cc;
        cc = stream_cell[c][stream_pos[c]/4];
        expect_free[cc] = 1;
        expect_free_count++;
      end
      drain[c] = !last_deq_eop[c];
      last_deq_eop[c] = 1;
      stream_cell[c].delete();
      stream_eop[c].delete();
      stream_pos[c] = 0;
    end
    next_seq = 0;
    oldest = 0;
    replaying = 0;
    ring_old = ring;
    fields_old = fields_q;
    flush_at = now;
    for (int s = 0; s < 1024; s++) ring[s].valid = 0;
    fields_q.delete();
  endtask

  function automatic bit carry_class(output int cls);
    for (int c = 0; c < CLASSES; c++) begin
      if (stream_pos[c] % 4 != 0) begin
        cls = c;
        return 1;
      end
    end
    return 0;
  endfunction

  // Checks of a committed data flit against the model
  task automatic on_commit();
    int c, k, start, m, fit, slots, first, nc, cnt, cr, ccls, dh, dp, eop;
    logic [1919:0] payload;
    int cells[5];
    c  = pk_commit_class;
    dh = (now - 1) % HIST;
    // The class and its cell count are chosen in the cycle before the commit
    dp = (now - 2) % HIST;
    check(model_on, "commit while the model is off");
    check(h_tx_en[dh] && h_window[dh] && !h_rpl[dh] && h_state[dh] == ACTIVE,
          "commit without tx enable, open window or with a replay pending");
    check(!drain[c], $sformatf("commit of class %0d while its packet tail drains", c));
    if (carry_class(ccls)) check(c == ccls, $sformatf("carry class %0d skipped for %0d", ccls, c));
    start = stream_pos[c] % 4;
    k = (start == 0) ? 0 : 4 - start;
    m = pk_sent_valid ? int'(pk_sent_cells) : 0;
    cnt = h_count[dp][c];
    cr = h_credit[dp][c];
    fit = (k == 3) ? 3 : 4;
    if (cnt < fit) fit = cnt;
    if (cr < fit) fit = cr;
    check(m == fit, $sformatf(
          "class %0d took %0d new cells, rule gives %0d (count %0d credit %0d carry %0d)",
          c,
          m,
          fit,
          cnt,
          cr,
          k
          ));
    check(k != 0 || m != 0, "empty flit committed");
    check(pk_sent_valid == (m != 0) && (!pk_sent_valid || pk_sent_class == c), "sent report");
    check(pk_deq_valid == (m != 0) && (m == 0 || (pk_deq_class == c && pk_deq_count == m)),
          "dequeue does not match the commit");
    check(m <= credit[c], "credit overspent");
    credit[c] -= m;
    // Dequeue into the class stream
    for (int i = 0; i < m; i++) begin
      stream_cell[c].push_back(qcell[c][0]);
      stream_eop[c].push_back(qeop[c][0]);
      last_deq_eop[c] = qeop[c][0];
      qcell[c].pop_front();
      qeop[c].pop_front();
    end
    hc[c] -= m;
    class_cells[c] += m;
    slots = k + 4 * m;
    if (slots > 15) slots = 15;
    check(pk_commit_slots == slots, $sformatf("slot count %0d, expected %0d", pk_commit_slots, slots
          ));
    check(pk_commit_start == start, $sformatf("start %0d, expected %0d", pk_commit_start, start));
    first = stream_pos[c] / 4;
    nc = (start + slots + 3) / 4;
    for (int j = 0; j < 5; j++) begin
      cells[j] = (j < nc) ? stream_cell[c][first+j] : 0;
      check(pk_commit_cells[11*j+:11] == cells[j], $sformatf(
            "descriptor cell %0d is %0d, expected %0d", j, pk_commit_cells[11*j+:11], cells[j]));
    end
    eop = 0;
    k   = 0;
    for (int j = 0; j < nc; j++) begin
      if (4 * (first + j) + 3 <= stream_pos[c] + slots - 1) begin
        if (stream_eop[c][first+j]) eop |= 1 << k;
        k++;
      end
    end
    check(pk_commit_eop == eop, $sformatf("EOP mask %b, expected %b", pk_commit_eop, 4'(eop)));
    payload = '0;
    for (int s = 0; s < slots; s++) begin
      int p;
      p = stream_pos[c] + s;
      payload[128*s+:128] = mem[stream_cell[c][p/4]][128*(p%4)+:128];
    end
    ring[next_seq].valid = 1;
    ring[next_seq].cls = c;
    ring[next_seq].start = start;
    ring[next_seq].slots = slots;
    ring[next_seq].eop = eop;
    ring[next_seq].cells = cells;
    ring[next_seq].ncells = nc;
    ring[next_seq].payload = payload;
    ring[next_seq].sent = 0;
    stream_pos[c] += slots;
    next_seq = (next_seq + 1) % 1024;
    unacked++;
  endtask

  // Decode and check one flit from the PHY
  // A flit already on the wire when a flush arrives leaves as it was built,
  // so it is checked against the descriptors and fields from before the flush
  task automatic on_flit(input logic [2047:0] f, input int start_time);
    desc_t ring_now[1024];
    fields_t fields_now[$];
    bit from_old;
    from_old = start_time <= flush_at + 2 && start_time > flush_at - 4;
    if (from_old) begin
      ring_now = ring;
      fields_now = fields_q;
      ring = ring_old;
      fields_q = fields_old;
    end
    on_flit_built(f, start_time);
    if (from_old) begin
      ring_old = ring;
      fields_old = fields_q;
      ring = ring_now;
      fields_q = fields_now;
    end
  endtask

  task automatic on_flit_built(input logic [2047:0] f, input int start_time);
    logic [31:0] hdr;
    int seq, ack, slots, typ, eop, dh;
    bit nak;
    logic [31:0] cred, crc0, crc1;
    fields_t fl;
    hdr   = f[31:0];
    seq   = hdr[9:0];
    ack   = hdr[19:10];
    nak   = hdr[20];
    typ   = hdr[23:21];
    slots = hdr[27:24];
    eop   = hdr[31:28];
    cred  = f[8*244+:32];
    crc0  = pal_zlib_crc32(f, 128);
    crc1  = pal_zlib_crc32(f >> 1024, 120);
    check(f[8*248+:32] == crc0, $sformatf("seq %0d CRC0 %h, zlib %h", seq, f[8*248+:32], crc0));
    check(f[8*252+:32] == crc1, $sformatf("seq %0d CRC1 %h, zlib %h", seq, f[8*252+:32], crc1));
    dh = (start_time - 6) % HIST;
    if (slots == 0 && typ != 0) begin
      init_flits++;
      check(init_q.size() != 0, "INIT flit without a committed request");
      if (init_q.size() != 0) begin
        check(
            typ == init_q[0].subtype && seq == init_q[0].tag && ack == init_q[0].echo &&
              !nak && eop == 0 && cred == {31'd0, init_q[0].active},
            "INIT flit fields");
        init_q.pop_front();
      end
      return;
    end
    // Fields of a flit that a link event cut after its first beat are dropped
    while (fields_q.size() != 0 && fields_q[0].at < start_time) begin
      check(fields_q[0].at <= disturb_until, $sformatf(
            "fields taken at %0d never sent", fields_q[0].at));
      void'(fields_q.pop_front());
    end
    check(fields_q.size() != 0 && fields_q[0].at == start_time,
          "normal flit without a field take at its first beat");
    if (fields_q.size() != 0) begin
      fl = fields_q.pop_front();
      check(ack == fl.ack && nak == fl.nak && cred == fl.cred, $sformatf(
            "seq %0d fields ack %0d nak %0d cred %h, taken %0d %0d %h",
            seq,
            ack,
            nak,
            cred,
            fl.ack,
            fl.nak,
            fl.cred
            ));
    end
    if (slots == 0) begin
      ctrl_flits++;
      check(typ == 0 && eop == 0, "control flit type field");
      check(h_co_req[dh] && h_state[dh] == ACTIVE && !h_data_ready[dh] && !h_lk_req[dh], $sformatf(
            "control flit at %0d without request or with data ready", start_time));
      // Behind a flit that has not yet taken the fields, only a request for
      // one more control flit counts. A flit takes them at the edge that ends
      // its header beat, so one whose header beat falls in the six cycles
      // from this flit's commit was still ahead of its take.
      begin
        bit ahead;
        ahead = 0;
        for (int d = 0; d < 6; d++) if (h_fields_start[(start_time - 6 + d) % HIST]) ahead = 1;
        if (ahead && !h_pipe_busy[dh]) ctrl_behind_hold++;
        if (h_pipe_busy[dh] || ahead) begin
          ctrl_behind++;
          check(h_co_more[dh], $sformatf(
                "control flit at %0d behind a flit whose fields are not yet taken, without a request for one more",
                start_time));
        end
      end
      check(seq == h_send_seq[dh], $sformatf("control seq %0d, expected %0d", seq, h_send_seq[dh]));
      return;
    end
    data_flits++;
    if (slots == 15) full_flits++;
    if (!ring[seq].valid) begin
      fail($sformatf("data flit seq %0d has no descriptor", seq));
      return;
    end
    check(typ == ring[seq].cls && slots == ring[seq].slots && eop == ring[seq].eop, $sformatf(
          "seq %0d header class %0d slots %0d eop %0d", seq, typ, slots, eop));
    check(f[32+:1920] == ring[seq].payload, $sformatf(
          "seq %0d payload differs from the class stream", seq));
    if (ring[seq].sent != 0) begin
      logic [2047:0] a, b;
      replay_flits++;
      a = f;
      b = ring[seq].image;
      a[20:10] = '0;
      b[20:10] = '0;
      a[2047:8*244] = '0;
      b[2047:8*244] = '0;
      check(a == b, $sformatf("replayed seq %0d differs from its first copy", seq));
    end else begin
      ring[seq].image   = f;
      ring[seq].sent_at = now;
    end
    ring[seq].sent++;
  endtask

  // Per-cycle models
  int ccls;
  bit any_ready;

  always @(posedge clk) begin
    now++;
    m_rd_valid = rst_n && pk_rd_valid;
    m_rd_cell = pk_rd_cell;
    coal_take = rst_n && bound_q && phy_tx_flit_start && phy_link_up;
    m_fields_take = coal_take;
    m_ctrl_done = rst_n && pk_ctrl_done;
    m_rpl_take = rst_n && pk_rpl_take;
    if (!rst_n) begin
      beat_no = 0;
    end else begin
      // History of the cycle that just ended
      for (int c = 0; c < CLASSES; c++) begin
        h_count[now%HIST][c]  = adm_q_count[4*c+:4];
        h_credit[now%HIST][c] = co_credit_avail[12*c+:12];
      end
      h_window[now%HIST] = rp_window_open;
      h_rpl[now%HIST] = rp_rpl_valid;
      h_tx_en[now%HIST] = lk_tx_en;
      h_state[now%HIST] = lk_state;
      h_co_req[now%HIST] = co_ctrl_req;
      h_co_more[now%HIST] = co_ctrl_more;
      h_pipe_busy[now%HIST] = dut.tags_busy;
      h_fields_start[now%HIST] = mark_q && phy_tx_flit_start;
      h_lk_req[now%HIST] = lk_ctrl_req;
      h_send_seq[now%HIST] = rp_send_seq;
      h_deq_valid[now%HIST] = pk_deq_valid;
      h_deq_class[now%HIST] = pk_deq_class;
      any_ready = rp_rpl_valid && lk_tx_en;
      if (lk_tx_en && rp_window_open && !rp_rpl_valid) begin
        if (carry_class(ccls)) any_ready = 1;
        for (int c = 0; c < CLASSES; c++)
        if (adm_q_count[4*c+:4] != 0 && co_credit_avail[12*c+:12] != 0 && !drain[c] &&
              !(pk_deq_valid && pk_deq_class == c))
          any_ready = 1;
      end
      h_data_ready[now%HIST] = any_ready;

      // PHY monitor
      if (phy_tx_valid) valid_beats++;
      if (phy_tx_valid && phy_tx_flit_start) begin
        if (beat_no != 0) begin
          check(now <= disturb_until, "flit cut short without a link event");
          cut_flits++;
        end
        flit = '0;
        flit[511:0] = phy_tx_data;
        beat_no = 1;
        flit_start_time = now;
        if (first_beat_time == 0) first_beat_time = now;
      end else if (phy_tx_valid && beat_no != 0) begin
        flit[512*beat_no+:512] = phy_tx_data;
        beat_no++;
        if (beat_no == 4) begin
          on_flit(flit, flit_start_time);
          beat_no = 0;
        end
      end else if (phy_tx_valid) begin
        fail("beat without a flit start");
      end else if (beat_no != 0) begin
        check(now <= disturb_until, "flit cut short without a link event");
        cut_flits++;
        beat_no = 0;
      end

      // A marked header is driven in the next cycle, and only a normal one
      if (phy_tx_valid && phy_tx_flit_start) begin
        bit init_header;
        init_header = phy_tx_data[27:24] == 4'd0 && phy_tx_data[23:21] != 3'd0;
        if (mark_q) check(!init_header, "INIT header left after a field mark");
        else check(init_header, "normal header left without a field mark in the cycle before");
      end else if (mark_q) begin
        check(drop_q, $sformatf("header marked at %0d with the link up was not driven", now - 1));
      end

      // Commit, replay take, control done
      if (pk_commit_valid) on_commit();
      else if (pk_deq_valid) begin
        int c;
        c = pk_deq_class;
        check(drain[c] && pk_deq_count == 1, $sformatf("dequeue of class %0d outside a commit", c));
        check(pk_free_valid && pk_free_cell == qcell[c][0] && pk_free_class == c,
              "drain dequeue without the matching free");
        if (qeop[c][0]) drain[c] = 0;
        expect_free[qcell[c][0]] = 1;
        expect_free_count++;
        drained_cells++;
        qcell[c].pop_front();
        qeop[c].pop_front();
        hc[c]--;
      end
      if (pk_free_valid) begin
        check(expect_free[pk_free_cell], $sformatf("unexpected free of cell %0d", pk_free_cell));
        check(pk_lost, "free without lost count");
        expect_free[pk_free_cell] = 0;
        expect_free_count--;
        freed_cells++;
        cell_busy[pk_free_cell] = 0;
        free_pool.push_back(pk_free_cell);
      end
      if (pk_rpl_take) begin
        check(replaying && rp_rpl_valid, "replay taken while none offered");
        replay_ptr = (replay_ptr + 1) % 1024;
        // Hold the next descriptor back for up to four cycles, as the replay
        // controller does when an ack moves its pointer
        replay_gap = $urandom_range(4, 1);
        last_take  = now;
        if (replay_ptr == next_seq) replaying = 0;
      end
      if (pk_ctrl_done) begin
        init_t r;
        r.subtype = lk_ctrl_subtype;
        r.tag = lk_ctrl_tag;
        r.echo = lk_ctrl_echo;
        r.active = lk_ctrl_active;
        init_q.push_back(r);
      end
      if (mark_q && !phy_tx_flit_start) n_dropped_headers++;
      if (bound_q && phy_tx_flit_start && !phy_link_up) n_refused++;
      // A header marked in a flush cycle takes nothing, but it still leaves
      // with the fields of its marking cycle and is checked against them
      if (mark_q && phy_tx_flit_start && phy_link_up) begin
        fields_t fl;
        fl    = bound_fl;
        fl.at = now;
        // A flit that starts in the two cycles after the flush model ran is
        // judged with the fields from before the flush
        if (now > flush_at && now - flush_at <= 2) fields_old.push_back(fl);
        else fields_q.push_back(fl);
      end
      if (pk_sent_valid && !pk_commit_valid) fail("credit taken without a commit");
    end

    // Bind the fields of a header marked in this cycle
    mark_q = rst_n && pk_fields_take;
    drop_q = !phy_link_up || (was_active && (lk_state == RETRAIN || lk_state == FAILED));
    bound_q = mark_q && !lk_flush;
    bound_fl.ack = co_ack_seq;
    bound_fl.nak = co_nak;
    bound_fl.cred = {co_cred1, co_cred0};
    was_active = rst_n && lk_state == ACTIVE;
  end

  // Stimulus for the next cycle
  always @(posedge clk) begin
    #0.1;
    if (model_on) begin
      // Ingress into the queues
      for (int c = 0; c < CLASSES; c++) begin
        if ($urandom_range(
                99
            ) < enq_pct[c] && free_pool.size() > 0 && qcell[c].size() < qlen_max) begin
          int new_cell;
          new_cell = free_pool.pop_front();
          check(!cell_busy[new_cell], "allocated a busy cell");
          cell_busy[new_cell] = 1;
          for (int w = 0; w < 16; w++) mem[new_cell][32*w+:32] = $urandom;
          if (pkt_left[c] == 0) pkt_left[c] = $urandom_range(pkt_max, 1);
          pkt_left[c]--;
          qcell[c].push_back(new_cell);
          qeop[c].push_back(pkt_left[c] == 0);
        end
      end

      // Head cache refill, one cell per class per cycle
      for (int c = 0; c < CLASSES; c++) begin
        if (hc[c] < 8 && hc[c] < qcell[c].size() && $urandom_range(99) >= hc_stall_pct) begin
          if (hc[c] == 0) h_vis_time[c] = now;
          hc[c]++;
        end
      end

      // Credit returned by the far end
      for (int c = 0; c < CLASSES; c++)
      if (credit[c] < credit_limit && $urandom_range(99) < credit_pct) credit[c]++;

      // Acks of flits seen on the wire
      if (acks_on && unacked > 0 && !replaying && now - last_take > 12 && ring[oldest].sent != 0 &&
          now - ring[oldest].sent_at > ack_delay) begin
        release_flit(oldest);
        oldest = (oldest + 1) % 1024;
        unacked--;
      end

      // Coalescer fields and control requests
      if (m_fields_take) co_ctrl_req <= 1'b0;
      else if (lk_state == ACTIVE && $urandom_range(999) < ctrl_pct) co_ctrl_req <= 1'b1;
      co_ctrl_more <= !more_off && co_ctrl_req && !m_fields_take && $urandom_range(1) == 0;
      if ($urandom_range(99) < field_pct) begin
        co_ack_seq <= 10'($urandom);
        co_nak <= $urandom_range(3) == 0;
        co_cred0 <= 16'($urandom);
        co_cred1 <= 16'($urandom);
      end
    end

    // Drive the admission outputs
    for (int c = 0; c < CLASSES; c++) begin
      adm_q_count[4*c+:4] <= 4'(hc[c]);
      for (int k = 0; k < 4; k++) begin
        adm_q_cell[44*c+11*k+:11] <= (k < hc[c]) ? 11'(qcell[c][k]) : 11'($urandom);
        adm_q_eop[4*c+k] <= (k < hc[c]) ? qeop[c][k] : 1'($urandom);
      end
      co_credit_avail[12*c+:12] <= 12'(credit[c]);
    end

    // Read data three cycles after the request
    adm_rd_data <= rd_pipe1_v ? rd_pipe1 : {16{$urandom}};
    rd_pipe1   = rd_pipe0;
    rd_pipe1_v = rd_pipe0_v;
    rd_pipe0_v = m_rd_valid;
    rd_pipe0   = mem[m_rd_cell];

    // Replay stand-in outputs
    if (replay_gap > 0) replay_gap--;
    rp_next_seq <= 10'(next_seq);
    rp_window_open <= unacked < window && $urandom_range(99) >= window_shut_pct;
    rp_send_seq <= replaying ? 10'(replay_ptr) : 10'(next_seq);
    if (replaying && replay_gap == 0 && !m_rpl_take) begin
      rp_rpl_valid <= 1'b1;
      rp_rpl_seq   <= 10'(replay_ptr);
      rp_rpl_class <= 3'(ring[replay_ptr].cls);
      rp_rpl_start <= 2'(ring[replay_ptr].start);
      rp_rpl_slots <= 4'(ring[replay_ptr].slots);
      rp_rpl_eop   <= 4'(ring[replay_ptr].eop);
      for (int j = 0; j < 5; j++) rp_rpl_cells[11*j+:11] <= 11'(ring[replay_ptr].cells[j]);
    end else begin
      rp_rpl_valid <= 1'b0;
    end

    // Link control request handshake
    if (m_ctrl_done) lk_ctrl_req <= 1'b0;
  end

  // Phase helpers
  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_link(input logic [2:0] state, input bit up);
    @(posedge clk);
    #0.2;
    lk_state <= state;
    phy_link_up <= up;
    lk_tx_en <= up && state == ACTIVE;
  endtask

  task automatic start_replay();
    wait (!replaying);
    @(posedge clk);
    #0.2;
    if (unacked > 0) begin
      replay_ptr = oldest;
      replaying  = 1;
      replay_gap = 0;
    end
  endtask

  // Move the replay pointer back to the oldest flit in the cycle a retrain
  // starts. The descriptor shown in that cycle is still the old one, and the
  // next one comes two cycles later.
  task automatic rewind_replay();
    replay_ptr = oldest;
    replaying  = unacked > 0;
    replay_gap = 2;
  endtask

  // Drop the link for a number of cycles without a request, from the cycle
  // the caller is in. Link control leaves ACTIVE in the next cycle, and the
  // replay controller moves its pointer to the oldest flit.
  task automatic link_fall(input int down);
    phy_link_up <= 1'b0;
    disturb_until = now + 8;
    n_falls++;
    @(posedge clk);
    #0.2;
    lk_state <= RETRAIN;
    lk_tx_en <= 1'b0;
    rewind_replay();
    if (down == 1) phy_link_up <= 1'b1;

    // The packer drops every flit in flight in the first RETRAIN cycle
    @(posedge clk);
    #0.1;
    check(!dut.fetch_busy && !dut.tags_busy && !dut.beat_busy && !dut.u_beat.live &&
            dut.u_beat.hold_empty, "packer not empty in the cycle after the stop");
    #0.1;
    if (down > 1) begin
      cycles(down - 2);
      if (down > 2) #0.2;
      phy_link_up <= 1'b1;
      @(posedge clk);
      #0.2;
    end
    lk_state <= ACTIVE;
    lk_tx_en <= 1'b1;
  endtask

  task automatic send_init(input logic [2:0] subtype, input int tag, input int echo,
                           input bit active);
    @(posedge clk);
    #0.2;
    lk_ctrl_req <= 1'b1;
    lk_ctrl_subtype <= subtype;
    lk_ctrl_tag <= 10'(tag);
    lk_ctrl_echo <= 10'(echo);
    lk_ctrl_active <= active;
    wait (pk_ctrl_done);
    @(posedge clk);
  endtask

  task automatic wait_idle(input int limit);
    int n;
    n = 0;
    while (!(pk_tx_idle && beat_no == 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(n < limit, "packer did not go idle");
  endtask

  task automatic quiet_knobs();
    for (int c = 0; c < CLASSES; c++) enq_pct[c] = 0;
    ctrl_pct = 0;
    window_shut_pct = 0;
    hc_stall_pct = 0;
  endtask

  task automatic drain_all(input int limit);
    int n;
    quiet_knobs();
    n = 0;
    while (n < limit) begin
      bit empty;
      empty = 1;
      for (int c = 0; c < CLASSES; c++)
      if (qcell[c].size() != 0 || stream_pos[c] % 4 != 0) empty = 0;
      if (empty && unacked == 0 && pk_tx_idle && beat_no == 0 && !replaying) break;
      @(posedge clk);
      n++;
    end
    check(n < limit, "traffic did not drain");
  endtask

  // Count beats and full flits over a window of cycles
  task automatic measure(input string name, input int n, input int target_pct);
    int beats0, data0, full0, pct, fullpct;
    beats0 = valid_beats;
    data0  = data_flits;
    full0  = full_flits;
    cycles(n);
    pct = 100 * (valid_beats - beats0) / n;
    fullpct = (data_flits == data0) ? 0 : 100 * (full_flits - full0) / (data_flits - data0);
    $display("[%0d] %s: %0d%% of cycles carry a beat, %0d%% of %0d data flits full", now, name,
             pct, fullpct, data_flits - data0);
    check(pct >= target_pct && fullpct >= target_pct, $sformatf("%s below %0d%%", name, target_pct
          ));
  endtask

  int seed;
  int lat;
  int fall_lengths[6] = '{1, 2, 3, 5, 9, 40};

  // Count stops that cut a flit and new flits that read their carry again
  always @(posedge clk) begin
    if (rst_n && dut.u_sched.link_stop && (dut.fetch_busy || dut.tags_busy)) n_stops_busy++;
    if (rst_n && dut.u_sched.new_go && dut.u_sched.carry_valid && dut.u_sched.carry_reload)
      n_reloads++;
  end
  int total[CLASSES];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    now = 0;
    pkt_max = 4;
    qlen_max = 64;
    credit_limit = 128;
    credit_pct = 50;
    window = 96;
    ack_delay = 20;
    acks_on = 1;
    ctrl_pct = 0;
    field_pct = 30;
    hc_stall_pct = 0;
    window_shut_pct = 0;
    quiet_knobs();
    model_on = 0;
    disturb_until = 0;
    first_beat_time = 0;
    for (int c = 0; c < CLASSES; c++) lk_cfg_quantum[8*c+:8] = 8'd16;
    co_ack_seq = '0;
    co_nak = 0;
    co_cred0 = '0;
    co_cred1 = '0;
    co_ctrl_req = 0;
    co_ctrl_more = 0;
    rp_window_open = 0;
    rp_next_seq = '0;
    rp_send_seq = '0;
    rp_rpl_valid = 0;
    rp_rpl_seq = '0;
    rp_rpl_class = '0;
    rp_rpl_start = '0;
    rp_rpl_slots = '0;
    rp_rpl_eop = '0;
    rp_rpl_cells = '0;
    lk_state = ACTIVE;
    lk_tx_en = 1;
    lk_flush = 0;
    lk_ctrl_req = 0;
    lk_ctrl_subtype = '0;
    lk_ctrl_tag = '0;
    lk_ctrl_echo = '0;
    lk_ctrl_active = 0;
    phy_link_up = 1;
    rd_pipe0_v = 0;
    rd_pipe1_v = 0;
    model_reset();

    // Phase 1: work visible in the first cycle after reset is chosen in that
    // cycle and committed in the next
    $display("[%0d] phase 1: commit in the second cycle after reset", now);
    model_on = 1;
    enq_pct[3] = 100;
    pkt_max = 2;
    cycles(4);
    enq_pct[3] = 0;
    cycles(8);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #0.2;
    check(!pk_commit_valid && !pk_deq_valid, "commit before the class choice after reset");
    @(posedge clk);
    #0.2;
    check(pk_commit_valid && pk_deq_valid, "no commit in the second cycle after reset");
    cycles(8);
    check(first_beat_time != 0, "no beat after reset");
    drain_all(400);

    // Phase 2: idle latency from head-cache visibility to the first beat
    $display("[%0d] phase 2: idle latency", now);
    for (int i = 0; i < 5; i++) begin
      int c, t0;
      c = $urandom_range(7);
      cycles(20);
      first_beat_time = 0;
      enq_pct[c] = 100;
      // Raise a control request in the cycle the cell shows
      #0.15;
      if (i % 2 == 1) co_ctrl_req <= 1'b1;
      @(posedge clk);
      #0.2;
      enq_pct[c] = 0;
      wait (first_beat_time != 0);
      lat = first_beat_time - h_vis_time[c] - 1;
      $display("[%0d] class %0d latency from head-cache visibility to beat 0: %0d cycles", now, c,
               lat);
      check(lat <= 7, $sformatf("idle latency %0d above 7 cycles", lat));
      drain_all(400);
    end

    // Phase 3: INIT handshake with data queued
    $display("[%0d] phase 3: INIT state sends only INIT and INIT_ACK", now);
    set_link(DOWN, 1);
    enq_pct[1] = 30;
    enq_pct[5] = 30;
    cycles(30);
    set_link(INIT, 1);
    send_init(3'd1, 7, 0, 0);
    cycles(10);
    send_init(3'd2, 7, 33, 0);
    cycles(40);
    begin
      int d0;
      d0 = data_flits;
      cycles(20);
      check(data_flits == d0, "data flit sent in INIT");
    end
    set_link(ACTIVE, 1);
    send_init(3'd2, 7, 33, 1);
    drain_all(2000);
    check(init_q.size() == 0, "INIT flit missing on the wire");

    // Phase 4: one class loaded
    $display("[%0d] phase 4: one class loaded", now);
    credit_pct = 100;
    qlen_max = 200;
    enq_pct[6] = 100;
    pkt_max = 9;
    cycles(100);
    measure("one class", 2000, 100);
    drain_all(2000);

    // Phase 5: all classes loaded, quanta 16 to 64
    $display("[%0d] phase 5: all classes loaded", now);
    for (int c = 0; c < CLASSES; c++) begin
      lk_cfg_quantum[8*c+:8] = 8'(16 * (1 + c % 4));
      enq_pct[c] = 100;
      class_cells[c] = 0;
    end
    qlen_max = 64;
    cycles(100);
    for (int c = 0; c < CLASSES; c++) total[c] = class_cells[c];
    measure("all classes", 4000, 100);
    begin
      int sum;
      int qsum;
      sum  = 0;
      qsum = 0;
      for (int c = 0; c < CLASSES; c++) begin
        total[c] = class_cells[c] - total[c];
        sum += total[c];
        qsum += 16 * (1 + c % 4);
      end
      for (int c = 0; c < CLASSES; c++) begin
        int expect_cells;
        expect_cells = sum * 16 * (1 + c % 4) / qsum;
        $display("[%0d] class %0d quantum %0d: %0d cells, %0d expected from the quanta", now, c,
                 16 * (1 + c % 4), total[c], expect_cells);
        check(total[c] * 100 >= expect_cells * 85 && total[c] * 100 <= expect_cells * 115,
              $sformatf("class %0d share off its quantum", c));
      end
    end
    drain_all(4000);

    // Phase 6: random traffic with stalls, replays and control requests
    $display("[%0d] phase 6: random traffic", now);
    for (int round = 0; round < 6; round++) begin
      for (int c = 0; c < CLASSES; c++) begin
        enq_pct[c] = $urandom_range(40);
        lk_cfg_quantum[8*c+:8] = 8'($urandom_range(40, 1));
      end
      pkt_max = $urandom_range(12, 1);
      credit_pct = $urandom_range(20, 2);
      credit_limit = $urandom_range(16, 1);
      window = $urandom_range(12, 1);
      ack_delay = $urandom_range(60, 5);
      ctrl_pct = 30;
      hc_stall_pct = $urandom_range(50);
      window_shut_pct = $urandom_range(30);
      for (int i = 0; i < 4; i++) begin
        cycles($urandom_range(400, 100));
        start_replay();
      end
      $display("[%0d] round %0d: %0d data, %0d control, %0d replayed flits so far", now, round,
               data_flits, ctrl_flits, replay_flits);
    end
    credit_limit = 128;
    window = 96;
    drain_all(6000);

    // Phase 7: retrain with flits in flight
    $display("[%0d] phase 7: retrain", now);
    credit_pct = 100;
    for (int c = 0; c < CLASSES; c++) enq_pct[c] = 30;
    acks_on = 0;
    cycles(300);
    @(posedge clk);
    #0.2;
    lk_tx_en <= 1'b0;
    wait_idle(40);
    for (int c = 0; c < CLASSES; c++) enq_pct[c] = 0;
    set_link(RETRAIN, 0);
    disturb_until = now + 4;
    start_replay();
    cycles(200);
    first_beat_time = 0;
    set_link(ACTIVE, 1);
    co_ctrl_req <= 1'b1;
    begin
      int t_en;
      t_en = now;
      wait (first_beat_time != 0);
      lat = first_beat_time - t_en - 1;
      $display("[%0d] first replayed beat %0d cycles after tx enable", now, lat);
      check(lat <= 8, $sformatf("first replayed beat %0d cycles after tx enable", lat));
    end
    acks_on = 1;
    drain_all(6000);

    // Phase 8: link loss in mid-flit, then recovery by replay
    $display("[%0d] phase 8: link lost under traffic", now);
    for (int c = 0; c < CLASSES; c++) enq_pct[c] = 40;
    acks_on = 0;
    cycles(201);
    disturb_until = now + 8;
    set_link(RETRAIN, 0);
    for (int c = 0; c < CLASSES; c++) enq_pct[c] = 0;
    wait_idle(40);
    start_replay();
    cycles(50);
    set_link(ACTIVE, 1);
    acks_on = 1;
    drain_all(6000);

    // Phase 8b: link events while the first replayed flit is fetched ahead
    $display("[%0d] phase 8b: link events during the fetch ahead", now);
    for (int k = 0; k < 16; k++) begin
      int t_en;
      int wait_up;
      for (int c = 0; c < CLASSES; c++) enq_pct[c] = 40;
      acks_on = 0;
      cycles($urandom_range(200, 100));
      @(posedge clk);
      #0.2;
      lk_tx_en <= 1'b0;
      wait_idle(40);
      for (int c = 0; c < CLASSES; c++) enq_pct[c] = 0;
      set_link(RETRAIN, 0);
      rewind_replay();
      disturb_until = now + 4;
      case (k % 4)
        0, 3: begin
          // Link-up early in the fetch or long after it
          wait_up = (k % 4 == 0) ? $urandom_range(14) : 100;
          cycles(wait_up);
          first_beat_time = 0;
          set_link(ACTIVE, 1);
          co_ctrl_req <= 1'b1;
          t_en = now;
          wait (first_beat_time != 0);
          lat = first_beat_time - t_en - 1;
          $display(
              "[%0d] link up %0d cycles into the retrain, first replayed beat %0d cycles later",
              now, wait_up, lat);
          check(lat <= 8, $sformatf("first replayed beat %0d cycles after tx enable", lat));
        end
        1: begin
          // Link up for one cycle, then a second retrain
          cycles(40);
          set_link(ACTIVE, 1);
          set_link(RETRAIN, 0);
          rewind_replay();
          disturb_until = now + 8;
          cycles(40);
          set_link(ACTIVE, 1);
        end
        default: begin
          // Flush while the flit waits for link-up
          cycles(40);
          @(posedge clk);
          #0.2;
          lk_flush <= 1'b1;
          disturb_until = now + 6;
          @(posedge clk);
          #0.2;
          lk_flush <= 1'b0;
          lk_state <= INIT;
          model_flush();
          cycles(50);
          set_link(ACTIVE, 1);
        end
      endcase
      acks_on = 1;
      drain_all(6000);
      check(expect_free_count == 0, $sformatf(
            "%0d cells not freed after the link events", expect_free_count));
    end

    // Phase 8c: link falls in each beat of a new flit, at a flit boundary
    // and in each beat of a replayed flit. No beat of the cut flit may follow,
    // and every flit in flight is replayed whole after link-up.
    $display("[%0d] phase 8c: link falls mid-flit, at a boundary and in a replay", now);
    n_falls = 0;
    n_reloads = 0;
    n_stops_busy = 0;
    n_dropped_headers = 0;
    for (int k = 0; k < 60; k++) begin
      int where;
      int down;
      int offset;
      where = k % 10;
      down = fall_lengths[$urandom_range(5)];
      for (int c = 0; c < CLASSES; c++) enq_pct[c] = 60;
      pkt_max = 6;
      acks_on = 0;
      cycles($urandom_range(120, 40));
      if (where >= 5) begin
        // Replay from the oldest flit and fall inside a replayed flit
        start_replay();
        wait (pk_rpl_take);
      end
      do begin
        @(posedge clk);
        #0.2;
      end while (!(phy_tx_valid && phy_tx_flit_start));
      // Beat 0 is on the wire in this cycle; where 4 falls after beat 3
      offset = (where < 5) ? where : where - 5;
      if (offset > 0) begin
        cycles(offset);
        #0.2;
      end
      link_fall(down);
      for (int c = 0; c < CLASSES; c++) enq_pct[c] = 0;
      cycles(60);
      acks_on = 1;
      drain_all(6000);
      check(expect_free_count == 0, $sformatf(
            "%0d cells not freed after the link falls", expect_free_count));
    end
    $display("[%0d] %0d link falls, %0d cut a flit in the packer, %0d new flits read their carry again",
             now, n_falls, n_stops_busy, n_reloads);
    check(n_stops_busy > 0 && n_reloads > 0, "link fall never cut a flit or reread a carry");
    $display("[%0d] %0d marked headers dropped by a link fall, none of their fields taken", now,
             n_dropped_headers);
    check(n_dropped_headers > 0, "link fall never dropped a marked header");

    // Phase 8d: one unacked flit, replayed from the hold with a control
    // request up and no request for one more. The PHY refuses the header
    // beat at the edge in every other round. No control flit may commit
    // before the held flit has taken the fields.
    $display("[%0d] phase 8d: header beat of a held replay refused at the edge", now);
    n_refused = 0;
    begin
      int behind0;
      behind0 = ctrl_behind_hold;
      for (int k = 0; k < 8; k++) begin
        int d0;
        int c;
        drain_all(6000);
        acks_on = 0;
        pkt_max = 1;
        c = (3 * k) % CLASSES;
        d0 = data_flits;
        @(posedge clk);
        enq_pct[c] = 100;
        @(posedge clk);
        enq_pct[c] = 0;
        wait (data_flits > d0);
        check(unacked == 1, $sformatf("%0d flits unacked before the retrain, expected 1", unacked));
        @(posedge clk);
        #0.2;
        lk_tx_en <= 1'b0;
        wait_idle(40);
        set_link(RETRAIN, 0);
        rewind_replay();
        disturb_until = now + 4;
        cycles(40);
        check(dut.u_beat.hold_wait, "replayed flit not waiting in the hold");
        more_off = 1;
        set_link(ACTIVE, 1);
        co_ctrl_req <= 1'b1;
        do begin
          @(posedge clk);
          #0.2;
        end while (!(phy_tx_valid && phy_tx_flit_start));
        check(mark_q, "held flit's header beat without a field mark");
        if (k % 2 == 1) link_fall($urandom_range(3, 1));
        cycles(60);
        more_off = 0;
        acks_on = 1;
        drain_all(6000);
      end
      $display("[%0d] %0d header beats refused at the edge, %0d control flits checked behind a held flit",
               now, n_refused, ctrl_behind_hold - behind0);
      check(n_refused >= 4, "fewer than four header beats refused at the edge");
    end

    // Phase 9: flush with open packets and a carry
    $display("[%0d] phase 9: flush", now);
    for (int f = 0; f < 4; f++) begin
      pkt_max = 12;
      for (int c = 0; c < CLASSES; c++) enq_pct[c] = 25;
      acks_on = 1;
      cycles($urandom_range(300, 100));
      @(posedge clk);
      #0.2;
      lk_tx_en <= 1'b0;
      lk_flush <= 1'b1;
      disturb_until = now + 6;
      @(posedge clk);
      #0.2;
      lk_flush <= 1'b0;
      lk_state <= INIT;
      model_flush();
      cycles(100);
      set_link(ACTIVE, 1);
      cycles(100);
      drain_all(6000);
      check(expect_free_count == 0, $sformatf(
            "%0d cells not freed after the flush", expect_free_count));
      for (int c = 0; c < CLASSES; c++)
      check(!drain[c], $sformatf("class %0d tail not drained", c));
    end

    // Phase 10: reset in mid-traffic
    $display("[%0d] phase 10: reset under traffic", now);
    for (int c = 0; c < CLASSES; c++) enq_pct[c] = 40;
    ctrl_pct = 20;
    cycles(333);
    @(negedge clk);
    rst_n = 1'b0;
    model_on = 0;
    cycles(3);
    model_reset();
    co_ctrl_req = 0;
    co_ctrl_more = 0;
    lk_ctrl_req = 0;
    @(negedge clk);
    rst_n = 1'b1;
    model_on = 1;
    cycles(500);
    drain_all(6000);

    // Final accounting
    begin
      int held;
      held = 0;
      for (int i = 0; i < CELLS; i++) held += cell_busy[i];
      check(held == 0, $sformatf("%0d cells still held at the end", held));
    end
    $display("[%0d] %0d data flits (%0d full), %0d replayed, %0d control, %0d INIT, %0d cut", now,
             data_flits, full_flits, replay_flits, ctrl_flits, init_flits, cut_flits);
    $display("[%0d] flush: %0d cells freed by the packer, %0d of them drained packet tails", now,
             freed_cells, drained_cells);
    check(freed_cells > drained_cells && drained_cells > 0,
          "flush phase freed no carry or no tail");
    $display("[%0d] %0d control flits committed behind a busy pipeline", now, ctrl_behind);
    check(ctrl_behind > 0, "no control flit committed behind a busy pipeline");
    $display("%0d checks, %0d passed, %0d failed", checks, checks - errors, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  // Overall time limit
  initial begin
    #2000000;
    $error("time limit reached");
    $finish;
  end

endmodule
