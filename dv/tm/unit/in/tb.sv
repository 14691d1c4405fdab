// Traffic manager ingress unit testbench

`timescale 1ns / 1ps

module tb;

  localparam int CLASSES = 8;
  localparam int QUEUES = 64;
  localparam int CELLS = 4096;
  localparam int ANS_TAKE = 0;
  localparam int ANS_DROP = 1;
  localparam int ANS_CUT = 2;
  localparam int CUT_ABORT = 0;
  localparam int CUT_OVERSIZE = 1;
  localparam int CUT_KEEP = 2;
  localparam int CUT_LOSSY = 3;
  localparam int CUT_OVERRUN = 4;
  localparam int MAX_CYCLES = 300000;

  // Event kinds
  localparam int EV_TAKE = 0;
  localparam int EV_DROP = 1;
  localparam int EV_CUT = 2;
  localparam int EV_RESET_DROP = 3;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // Unit inputs
  logic s_axis_tvalid = 1'b0;
  logic [511:0] s_axis_tdata = '0;
  logic [63:0] s_axis_tkeep = '0;
  logic s_axis_tlast = 1'b0;
  logic [2:0] s_axis_tid = '0;
  logic [2:0] s_axis_tdest = '0;
  logic s_axis_tuser = 1'b0;
  logic ta_ans_valid_s2 = 1'b0;
  logic [1:0] ta_ans_s2 = '0;
  logic [11:0] tb_alloc_cell = '0;
  logic [13:0] tr_max_len = 14'd9216;
  logic [7:0] tr_lossless = 8'h3F;

  // Unit outputs
  logic s_axis_tready;
  logic ti_adm_valid_s1;
  logic ti_adm_first_s1;
  logic [5:0] ti_adm_queue_s1;
  logic ti_alloc_take_s2;
  logic ti_wr_bank_valid_s2;
  logic [3:0] ti_wr_bank_s2;
  logic ti_wr_valid_s3;
  logic [11:0] ti_wr_cell_s3;
  logic [511:0] ti_wr_data_s3;
  logic [18:0] ti_wr_side_s3;
  logic ti_wr_release_s3;
  logic ti_enq_valid_s3;
  logic [5:0] ti_enq_queue_s3;
  logic [11:0] ti_enq_head_s3;
  logic [7:0] ti_enq_cells_s3;
  logic [13:0] ti_enq_bytes_s3;
  logic ti_cut_valid_s3;
  logic [11:0] ti_cut_first_s3;
  logic [11:0] ti_cut_last_s3;
  logic [7:0] ti_cut_cells_s3;
  logic [5:0] ti_cut_queue_s3;
  logic ti_ev_take;
  logic ti_ev_drop;
  logic [2:0] ti_ev_class;
  logic ti_ev_cut;
  logic [2:0] ti_ev_cut_cause;
  logic ti_ev_reset_drop;

  pal_tm_in u_in (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .s_axis_tdata       (s_axis_tdata),
      .s_axis_tkeep       (s_axis_tkeep),
      .s_axis_tlast       (s_axis_tlast),
      .s_axis_tid         (s_axis_tid),
      .s_axis_tdest       (s_axis_tdest),
      .s_axis_tuser       (s_axis_tuser),
      .ta_ans_valid_s2    (ta_ans_valid_s2),
      .ta_ans_s2          (ta_ans_s2),
      .tb_alloc_cell      (tb_alloc_cell),
      .tr_max_len         (tr_max_len),
      .tr_lossless        (tr_lossless),
      .ti_adm_valid_s1    (ti_adm_valid_s1),
      .ti_adm_first_s1    (ti_adm_first_s1),
      .ti_adm_queue_s1    (ti_adm_queue_s1),
      .ti_alloc_take_s2   (ti_alloc_take_s2),
      .ti_wr_bank_valid_s2(ti_wr_bank_valid_s2),
      .ti_wr_bank_s2      (ti_wr_bank_s2),
      .ti_wr_valid_s3     (ti_wr_valid_s3),
      .ti_wr_cell_s3      (ti_wr_cell_s3),
      .ti_wr_data_s3      (ti_wr_data_s3),
      .ti_wr_side_s3      (ti_wr_side_s3),
      .ti_wr_release_s3   (ti_wr_release_s3),
      .ti_enq_valid_s3    (ti_enq_valid_s3),
      .ti_enq_queue_s3    (ti_enq_queue_s3),
      .ti_enq_head_s3     (ti_enq_head_s3),
      .ti_enq_cells_s3    (ti_enq_cells_s3),
      .ti_enq_bytes_s3    (ti_enq_bytes_s3),
      .ti_cut_valid_s3    (ti_cut_valid_s3),
      .ti_cut_first_s3    (ti_cut_first_s3),
      .ti_cut_last_s3     (ti_cut_last_s3),
      .ti_cut_cells_s3    (ti_cut_cells_s3),
      .ti_cut_queue_s3    (ti_cut_queue_s3),
      .ti_ev_take         (ti_ev_take),
      .ti_ev_drop         (ti_ev_drop),
      .ti_ev_class        (ti_ev_class),
      .ti_ev_cut          (ti_ev_cut),
      .ti_ev_cut_cause    (ti_ev_cut_cause),
      .ti_ev_reset_drop   (ti_ev_reset_drop)
  );

  // One beat as it transferred
  typedef struct {
    bit valid;
    logic [511:0] data;
    logic [63:0] keep;
    bit last;
    int cls;
    int dest;
    bit user;
  } beat_t;

  // Expected stage 3 outputs of one cycle
  typedef struct {
    bit wr;
    int wr_cell;
    logic [511:0] wr_data;
    int wr_side;
    bit wr_release;
    bit enq;
    int enq_queue;
    int enq_head;
    int enq_cells;
    int enq_bytes;
    bit cut;
    int cut_first;
    int cut_last;
    int cut_cells;
    int cut_queue;
  } s3_t;

  // Expected event, with the cycle it was formed in
  typedef struct {
    int kind;
    int arg;
    int cycle;
    bit optional;
  } event_t;

  // Class contexts of the reference model
  localparam int CTX_IDLE = 0;
  localparam int CTX_OPEN = 1;
  localparam int CTX_DISCARD = 2;
  int ctx_state[CLASSES];
  bit ctx_after_reset[CLASSES];
  int ctx_queue[CLASSES];
  int ctx_bytes[CLASSES];
  int ctx_max[CLASSES];
  int ctx_first[CLASSES];
  int ctx_second[CLASSES];
  int ctx_next[CLASSES];
  int ctx_cells[CLASSES];
  int tail[QUEUES];

  // Allocator and cell bookkeeping
  int free_list[$];
  int cell_next[CELLS];
  int offered;
  int release_due[$];
  int release_cycle[$];

  // Pipeline of the model
  beat_t s1, s2;
  bit s1_asks, s2_asks;
  bit s2_first;
  int s2_ans;
  s3_t s3_exp;
  event_t events[$];

  // Admission policy, percent
  int p_drop;
  int p_cut_first;
  int p_cut_later;

  // Results
  int errors = 0;
  int msgs = 0;
  int cycle = 0;
  int n_ctx_fwd;
  int n_e1_beats;
  int n_fwd_refused;
  bit first_after_reset;
  int n_beats, n_enq, n_drop, n_cut[5], n_reset_drop, n_write, n_fwd;
  int last_enq_queue, last_enq_cycle;

  task automatic fail(input string msg);
    errors++;
    if (msgs < 40) $error("in cycle %0d: %s", cycle, msg);
    msgs++;
  endtask

  function automatic int keep_bytes(input logic [63:0] keep);
    int n = 0;
    while (n < 64 && keep[n]) n++;
    return n;
  endfunction

  function automatic bit keep_fault(input logic [63:0] keep, input bit last);
    int n = keep_bytes(keep);
    if (!last) return keep != '1;
    if (n == 0) return 1;
    return (keep >> n) != 0;
  endfunction

  function automatic bit lossless_class(input int c);
    return tr_lossless[c];
  endfunction

  function automatic void expect_event(input int kind, input int arg, input bit optional = 0);
    event_t e;
    e.kind = kind;
    e.arg = arg;
    e.cycle = cycle;
    e.optional = optional;
    events.push_back(e);
  endfunction

  // Hand a packet's cells back after a delay, as the ports or the walker would
  function automatic void release_later(input int cell_id, input int delay);
    release_due.push_back(cell_id);
    release_cycle.push_back(cycle + delay);
  endfunction

  function automatic void release_chain(input int first, input int cells, input int delay);
    int c = first;
    for (int i = 0; i < cells; i++) begin
      release_later(c, delay);
      c = cell_next[c];
    end
  endfunction

  function automatic void cut_context(input int c, input int cause, input bit last);
    if (cause >= 0) expect_event(EV_CUT, cause);
    if (cause >= 0) n_cut[cause]++;
    ctx_state[c] = last ? CTX_IDLE : CTX_DISCARD;
    ctx_after_reset[c] = 0;
  endfunction

  // Stage 1: classify a beat against its context
  task automatic stage1(input beat_t b, output bit asks, output bit first);
    int c = b.cls;
    bit abort = b.user && b.last;
    asks = 0;
    first = 0;
    if (!b.valid) return;
    if (ctx_state[c] == CTX_DISCARD) return;
    if (abort) return;
    if (keep_fault(b.keep, b.last)) return;
    if (ctx_state[c] == CTX_IDLE) begin
      if (keep_bytes(b.keep) > int'(tr_max_len)) return;
      first = 1;
      asks = 1;
      return;
    end
    if (ctx_bytes[c] + keep_bytes(b.keep) > ctx_max[c]) return;
    asks = 1;
  endtask

  // Stage 2: settle a beat with its answer and the offered cell
  task automatic stage2(input beat_t b, input bit asks, input bit first, input int ans,
                        output bit take, output s3_t e);
    int c = b.cls;
    bit abort = b.user && b.last;
    int nbytes = keep_bytes(b.keep);
    e = '{default: 0};
    take = 0;
    if (!b.valid) return;

    // Discarding contexts end at TLAST
    if (ctx_state[c] == CTX_DISCARD) begin
      if (b.last) begin
        if (ctx_after_reset[c]) begin
          expect_event(EV_RESET_DROP, c, abort);
          n_reset_drop++;
        end
        ctx_state[c] = CTX_IDLE;
        ctx_after_reset[c] = 0;
      end
      return;
    end

    // Cuts found by the ingress itself
    if (!asks) begin
      int cause = abort ? CUT_ABORT : keep_fault(b.keep, b.last) ? CUT_KEEP : CUT_OVERSIZE;
      if (ctx_state[c] == CTX_OPEN) begin
        e.cut = 1;
        e.cut_first = ctx_second[c];
        e.cut_last = ctx_next[c];
        e.cut_cells = ctx_cells[c];
        e.cut_queue = ctx_queue[c];
        release_chain(ctx_second[c], ctx_cells[c], 20);
      end
      if (abort && ctx_state[c] == CTX_IDLE) begin
        expect_event(EV_CUT, CUT_ABORT);
        n_cut[CUT_ABORT]++;
        return;
      end
      cut_context(c, cause, b.last);
      return;
    end

    // Admission's answer
    if (first) begin
      ctx_queue[c] = 8 * b.dest + c;
      ctx_max[c] = int'(tr_max_len);
      ctx_bytes[c] = 0;
      ctx_cells[c] = 0;
    end
    if (ans == ANS_DROP) begin
      expect_event(EV_DROP, c);
      n_drop++;
      ctx_state[c] = b.last ? CTX_IDLE : CTX_DISCARD;
      return;
    end
    if (ans == ANS_CUT) begin
      if (!first) begin
        e.cut = 1;
        e.cut_first = ctx_second[c];
        e.cut_last = ctx_next[c];
        e.cut_cells = ctx_cells[c];
        e.cut_queue = ctx_queue[c];
        release_chain(ctx_second[c], ctx_cells[c], 20);
      end
      cut_context(c, lossless_class(c) ? CUT_OVERRUN : CUT_LOSSY, b.last);
      return;
    end

    // Taken: write the beat's cell with the offered one as its successor
    take = 1;
    e.wr = 1;
    e.wr_cell = first ? tail[ctx_queue[c]] : ctx_next[c];
    e.wr_data = b.data;
    e.wr_side = offered | (b.last << 12) | ((b.last ? nbytes - 1 : 0) << 13);
    e.wr_release = !first;
    cell_next[e.wr_cell] = offered;
    n_write++;
    if (first) begin
      expect_event(EV_TAKE, c);
      ctx_first[c] = e.wr_cell;
      ctx_second[c] = offered;
      ctx_state[c] = CTX_OPEN;
    end
    ctx_cells[c]++;
    ctx_bytes[c] += nbytes;
    ctx_next[c] = offered;
    if (b.last) begin
      e.enq = 1;
      e.enq_queue = ctx_queue[c];
      e.enq_head = ctx_first[c];
      e.enq_cells = ctx_cells[c];
      e.enq_bytes = ctx_bytes[c];
      if (first && last_enq_queue == ctx_queue[c] && last_enq_cycle == cycle - 1) n_fwd++;
      last_enq_queue = ctx_queue[c];
      last_enq_cycle = cycle;
      tail[ctx_queue[c]] = offered;
      ctx_state[c] = CTX_IDLE;
      n_enq++;
      release_chain(ctx_first[c], ctx_cells[c], $urandom_range(60, 5));
    end
  endtask

  // Source: one open packet per class, beats interleaved across classes
  bit src_open[CLASSES];
  int src_left[CLASSES];
  int src_dest[CLASSES];
  int src_abort_at[CLASSES];
  int src_fault_at[CLASSES];
  int src_len_lo, src_len_hi;
  int src_p_valid;
  int src_p_abort;
  int src_p_fault;
  int src_p_idle_abort;
  int src_fixed_class;
  int src_fixed_dest;
  bit src_on;
  beat_t held_beat;
  bit holding;

  function automatic beat_t make_beat(input int c);
    beat_t b;
    int bytes;
    bit first = !src_open[c];
    b.valid = 1;
    b.cls = c;
    b.user = 0;
    for (int w = 0; w < 16; w++) b.data[w*32+:32] = $urandom;
    if (!src_open[c]) begin
      src_open[c] = 1;
      src_left[c] = $urandom_range(src_len_hi, src_len_lo);
      src_dest[c] = src_fixed_dest >= 0 ? src_fixed_dest : $urandom_range(7);
      src_abort_at[c] = ($urandom_range(99) < src_p_abort) ? $urandom_range(src_left[c], 1) : 0;
      src_fault_at[c] = ($urandom_range(99) < src_p_fault) ? $urandom_range(src_left[c], 1) : 0;
      if ($urandom_range(99) < src_p_idle_abort) begin
        src_open[c] = 0;
        b.user = 1;
        b.last = 1;
        b.keep = {$urandom, $urandom};
        b.dest = $urandom_range(7);
        return b;
      end
    end
    b.dest = (first || $urandom_range(1)) ? src_dest[c] : $urandom_range(7);
    bytes = src_left[c] > 64 ? 64 : src_left[c];
    src_left[c] -= bytes;
    b.last = (src_left[c] == 0);
    b.keep = b.last ? (64'hFFFF_FFFF_FFFF_FFFF >> (64 - bytes)) : '1;
    if (src_abort_at[c] != 0 && src_left[c] < src_abort_at[c]) begin
      b.user = 1;
      b.last = 1;
      b.keep = {$urandom, $urandom};
    end else if (src_fault_at[c] != 0 && src_left[c] < src_fault_at[c]) begin
      src_fault_at[c] = 0;
      case ($urandom_range(2))
        0: b.keep[$urandom_range(63)] = 1'b0;
        1: b.keep = b.last ? 64'd0 : b.keep;
        default: b.keep = b.last ? (b.keep | (64'd1 << 63)) & ~64'd1 : b.keep & ~(64'd1 << 40);
      endcase
      if (!keep_fault(b.keep, b.last)) b.keep[0] = 1'b0;
    end
    if (b.last) src_open[c] = 0;

    // TUSER without TLAST must be ignored
    if (!b.last && $urandom_range(15) == 0) b.user = 1;
    return b;
  endfunction

  function automatic bit src_all_open();
    for (int c = 0; c < CLASSES; c++) if (!src_open[c]) return 0;
    return 1;
  endfunction

  function automatic beat_t next_beat();
    beat_t b;
    int c;
    b.valid = 0;
    if (!src_on || $urandom_range(99) >= src_p_valid) return b;
    c = src_fixed_class >= 0 ? src_fixed_class : $urandom_range(CLASSES - 1);
    return make_beat(c);
  endfunction

  task automatic drive_beat(input beat_t b);
    s_axis_tvalid = b.valid;
    s_axis_tdata = b.data;
    s_axis_tkeep = b.keep;
    s_axis_tlast = b.last;
    s_axis_tid = 3'(b.cls);
    s_axis_tdest = 3'(b.dest);
    s_axis_tuser = b.user;
  endtask

  // Compare the stage 3 outputs with the model
  task automatic check_s3(input s3_t e);
    if (ti_wr_valid_s3 !== e.wr) fail($sformatf("write valid %b, model %b", ti_wr_valid_s3, e.wr));
    else if (e.wr) begin
      if (ti_wr_cell_s3 != e.wr_cell)
        fail($sformatf("write cell %0d, model %0d", ti_wr_cell_s3, e.wr_cell));
      if (ti_wr_data_s3 !== e.wr_data) fail("write data differs from the beat");
      if (ti_wr_side_s3 != e.wr_side)
        fail($sformatf("side field %05h, model %05h", ti_wr_side_s3, e.wr_side));
      if (ti_wr_release_s3 !== e.wr_release)
        fail($sformatf("release %b, model %b", ti_wr_release_s3, e.wr_release));
    end
    if (ti_enq_valid_s3 !== e.enq) fail($sformatf("enqueue %b, model %b", ti_enq_valid_s3, e.enq));
    else if (e.enq) begin
      if (ti_enq_queue_s3 != e.enq_queue || ti_enq_head_s3 != e.enq_head ||
          ti_enq_cells_s3 != e.enq_cells || ti_enq_bytes_s3 != e.enq_bytes)
        fail($sformatf(
             "enqueue queue %0d head %0d cells %0d bytes %0d, model %0d %0d %0d %0d",
             ti_enq_queue_s3, ti_enq_head_s3, ti_enq_cells_s3, ti_enq_bytes_s3, e.enq_queue,
             e.enq_head, e.enq_cells, e.enq_bytes));
    end
    if (ti_cut_valid_s3 !== e.cut) fail($sformatf("cut valid %b, model %b", ti_cut_valid_s3, e.cut));
    else if (e.cut) begin
      if (ti_cut_first_s3 != e.cut_first || ti_cut_last_s3 != e.cut_last ||
          ti_cut_cells_s3 != e.cut_cells || ti_cut_queue_s3 != e.cut_queue)
        fail($sformatf(
             "cut chain first %0d last %0d cells %0d queue %0d, model %0d %0d %0d %0d",
             ti_cut_first_s3, ti_cut_last_s3, ti_cut_cells_s3, ti_cut_queue_s3, e.cut_first,
             e.cut_last, e.cut_cells, e.cut_queue));
    end
  endtask

  // Match the unit's event with the oldest expected ones
  task automatic check_events();
    int kind = -1, arg = 0;
    if (ti_ev_take) begin
      kind = EV_TAKE;
      arg = ti_ev_class;
    end
    if (ti_ev_drop) begin
      kind = EV_DROP;
      arg = ti_ev_class;
    end
    if (ti_ev_cut) begin
      kind = EV_CUT;
      arg = ti_ev_cut_cause;
    end
    if (ti_ev_reset_drop) begin
      if (kind >= 0) fail("reset drop with another event");
      kind = EV_RESET_DROP;
      arg = -1;
    end
    if (kind >= 0) begin
      int hit = -1;
      for (int i = 0; i < events.size() && i < 8 && hit < 0; i++)
        if (events[i].kind == kind && (arg < 0 || events[i].arg == arg)) hit = i;
      if (hit < 0) fail($sformatf("event %0d (%0d) not expected", kind, arg));
      else events.delete(hit);
    end
    while (events.size() > 0 && cycle - events[0].cycle > 6) begin
      if (!events[0].optional)
        fail($sformatf("event %0d (%0d) of cycle %0d missing", events[0].kind, events[0].arg,
                       events[0].cycle));
      void'(events.pop_front());
    end
  endtask

  // One cycle: inputs at the falling edge, outputs read after them
  task automatic step();
    bit take_exp, asks, first;
    s3_t e;
    beat_t b;
    @(negedge clk);
    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "in: cycle watchdog expired at cycle %0d", cycle);

    // Cells back from ports and walker
    while (release_cycle.size() > 0 && release_cycle[0] <= cycle) begin
      free_list.push_back(release_due.pop_front());
      void'(release_cycle.pop_front());
    end

    // Admission's answer to last cycle's request, and the offered cell
    ta_ans_valid_s2 = s2_asks;
    ta_ans_s2 = 2'(s2_ans);
    if (free_list.size() == 0) $fatal(1, "in: free list empty");
    begin
      int k = $urandom_range(free_list.size() - 1);
      offered = free_list[k];
      tb_alloc_cell = 12'(offered);
    end

    // Source beat of this cycle, held while TREADY is low
    if (!holding) held_beat = next_beat();
    drive_beat(held_beat);
    #0.1;

    // First edge after reset takes nothing
    if (first_after_reset) begin
      if (s_axis_tready !== 1'b0) fail("TREADY high at the first edge after reset");
      if (held_beat.valid) n_e1_beats++;
      first_after_reset = 0;
    end

    // Stage 3 of the beat two cycles older
    check_s3(s3_exp);
    check_events();

    // Stage 2
    if (s2_asks) begin
      if (!ti_wr_bank_valid_s2) fail("write bank not raised for a beat that asked admission");
    end else if (ti_wr_bank_valid_s2) begin
      fail("write bank raised for a cycle with no beat that asked admission");
    end
    stage2(s2, s2_asks, s2_first, s2_ans, take_exp, e);
    if (ti_alloc_take_s2 !== take_exp)
      fail($sformatf("take %b, model %b", ti_alloc_take_s2, take_exp));
    if (take_exp) begin
      if (ti_wr_bank_s2 != e.wr_cell % 16)
        fail($sformatf("write bank %0d, model %0d", ti_wr_bank_s2, e.wr_cell % 16));
      foreach (free_list[i])
        if (free_list[i] == offered) begin
          free_list.delete(i);
          break;
        end
    end
    s3_exp = e;

    // Stage 1
    if (s1.valid && s2.valid && s1.cls == s2.cls && ctx_state[s1.cls] == CTX_OPEN) n_ctx_fwd++;
    if (s1.valid && s2.valid && s1.cls == s2.cls && s2_asks && s2_ans != ANS_TAKE && !s2.last)
      n_fwd_refused++;
    stage1(s1, asks, first);
    if (ti_adm_valid_s1 !== asks)
      fail($sformatf("request %b, model %b (class %0d)", ti_adm_valid_s1, asks, s1.cls));
    else if (asks) begin
      if (ti_adm_first_s1 !== first) fail($sformatf("request first %b, model %b", ti_adm_first_s1, first));
      if (ti_adm_queue_s1 != 8 * (first ? s1.dest : ctx_queue[s1.cls] / 8) + s1.cls)
        fail($sformatf("request queue %0d, model %0d", ti_adm_queue_s1,
                       8 * (first ? s1.dest : ctx_queue[s1.cls] / 8) + s1.cls));
    end

    // Admission policy for the request, answered next cycle
    s2 = s1;
    s2_asks = asks;
    s2_first = first;
    s2_ans = ANS_TAKE;
    if (asks) begin
      int r = $urandom_range(99);
      if (first && r < p_drop) s2_ans = ANS_DROP;
      else if (first && r < p_drop + p_cut_first) s2_ans = ANS_CUT;
      else if (!first && r < p_cut_later) s2_ans = ANS_CUT;
    end

    // Beat that transfers at this edge
    holding = held_beat.valid && !s_axis_tready;
    if (s_axis_tready === 1'b1 && held_beat.valid) begin
      s1 = held_beat;
      n_beats++;
    end else s1.valid = 0;
  endtask

  task automatic run(input int n);
    repeat (n) step();
  endtask

  task automatic model_reset();
    free_list = {};
    for (int i = QUEUES; i < CELLS; i++) free_list.push_back(i);
    release_due = {};
    release_cycle = {};
    for (int q = 0; q < QUEUES; q++) tail[q] = q;
    for (int c = 0; c < CLASSES; c++) begin
      ctx_state[c] = CTX_DISCARD;
      ctx_after_reset[c] = 1;
    end
    s1.valid = 0;
    s2.valid = 0;
    s1_asks = 0;
    s2_asks = 0;
    s3_exp = '{default: 0};
    events = {};
    last_enq_queue = -1;
  endtask

  // Reset with the source's beat held through it
  task automatic do_reset(input int hold);
    @(negedge clk);
    rst_n = 0;
    ta_ans_valid_s2 = 0;
    repeat (hold) begin
      @(negedge clk);
      if (s_axis_tready !== 1'b0) fail("TREADY high in reset");
    end

    // Release between edges, so the next step is the first cycle after reset
    @(posedge clk);
    #0.5 rst_n = 1;
    model_reset();
    holding = held_beat.valid;
    first_after_reset = 1;
  endtask

  task automatic quiet();
    src_on = 0;
    src_len_lo = 1;
    src_len_hi = 600;
    src_p_valid = 100;
    src_p_abort = 0;
    src_p_fault = 0;
    src_p_idle_abort = 0;
    src_fixed_class = -1;
    src_fixed_dest = -1;
    p_drop = 0;
    p_cut_first = 0;
    p_cut_later = 0;
  endtask

  // Finish every class's packet, then clear the discards of a reset
  task automatic settle();
    bit open;
    int guard = 0;
    src_p_abort = 0;
    src_p_fault = 0;
    src_p_idle_abort = 0;
    do begin
      open = 0;
      for (int c = 0; c < CLASSES; c++) open |= src_open[c];
      if (open) begin
        for (int c = 0; c < CLASSES; c++)
          if (src_open[c]) src_fixed_class = c;
      end
      src_on = open;
      step();
      guard++;
    end while ((open || holding) && guard < 5000);
    src_on = 0;
    src_fixed_class = -1;
    run(10);
    if (events.size() != 0) fail("expected events left over");
  endtask

  // Close each context's reset discard with a one-beat packet
  task automatic open_contexts();
    int save_lo = src_len_lo, save_hi = src_len_hi;
    src_len_lo = 1;
    src_len_hi = 64;
    src_on = 1;
    for (int c = 0; c < CLASSES; c++) begin
      src_fixed_class = c;
      step();
    end
    src_on = 0;
    src_fixed_class = -1;
    src_len_lo = save_lo;
    src_len_hi = save_hi;
    run(4);
  endtask

  int enq_base, beat_base, cycle_base;

  // Change MAX_LEN with no first beat in the pipeline, and packets open
  task automatic set_max_len(input int value);
    int save = src_p_valid;
    src_p_valid = 0;
    run(3);
    tr_max_len = 14'(value);
    run(3);
    src_p_valid = save;
  endtask

  initial begin
    rst_n = 1'b0;
    quiet();
    n_ctx_fwd = 0;
    n_e1_beats = 0;
    n_fwd_refused = 0;
    first_after_reset = 0;
    holding = 0;
    held_beat.valid = 0;
    for (int c = 0; c < CLASSES; c++) src_open[c] = 0;

    $display("in: reset, and a beat in the first cycle after it");
    do_reset(3);
    src_on = 1;
    src_fixed_class = 2;
    src_len_lo = 200;
    src_len_hi = 200;
    step();
    src_fixed_class = -1;
    src_len_lo = 1;
    src_len_hi = 64;
    run(20);
    settle();
    if (n_reset_drop == 0) fail("no reset discard counted");

    $display("in: all classes interleaved beat by beat, every answer a take");
    quiet();
    src_on = 1;
    src_len_lo = 1;
    src_len_hi = 2000;
    beat_base = n_beats;
    cycle_base = cycle;
    run(5000);
    settle();
    $display("in: %0d beats in %0d cycles", n_beats - beat_base, cycle - cycle_base);
    if (n_beats - beat_base < 5000) fail("ingress did not take a beat in every cycle");

    $display("in: 64-byte packets of every class at one packet per cycle");
    quiet();
    src_on = 1;
    src_len_lo = 64;
    src_len_hi = 64;
    enq_base = n_enq;
    run(3000);
    settle();
    $display("in: %0d packets enqueued", n_enq - enq_base);
    if (n_enq - enq_base < 3000) fail("fewer than one 64-byte packet per cycle");

    $display("in: back-to-back one-beat packets on one queue");
    quiet();
    src_on = 1;
    src_fixed_class = 3;
    src_fixed_dest = 5;
    src_len_lo = 1;
    src_len_hi = 64;
    n_fwd = 0;
    run(500);
    settle();
    $display("in: %0d first beats took the tail just allocated", n_fwd);
    if (n_fwd < 400) fail("too few back-to-back packets on one queue");

    $display("in: drops and admission cuts at first and later beats");
    quiet();
    src_on = 1;
    src_len_lo = 1;
    src_len_hi = 1500;
    p_drop = 20;
    p_cut_first = 5;
    p_cut_later = 3;
    run(3000);
    settle();
    tr_lossless = 8'h0F;
    run(3000);
    settle();
    tr_lossless = 8'h3F;
    $display("in: %0d drops, %0d lossy cuts, %0d overruns", n_drop, n_cut[CUT_LOSSY],
             n_cut[CUT_OVERRUN]);
    if (n_drop == 0 || n_cut[CUT_LOSSY] == 0 || n_cut[CUT_OVERRUN] == 0)
      fail("drop, lossy cut or overrun not reached");

    $display("in: abort beats at first and middle beats, TKEEP faults");
    quiet();
    src_on = 1;
    src_len_lo = 1;
    src_len_hi = 1500;
    src_p_abort = 20;
    src_p_fault = 15;
    src_p_idle_abort = 10;
    run(6000);
    settle();
    $display("in: %0d aborts, %0d TKEEP faults", n_cut[CUT_ABORT], n_cut[CUT_KEEP]);
    if (n_cut[CUT_ABORT] < 20 || n_cut[CUT_KEEP] < 20) fail("too few aborts or TKEEP faults");

    $display("in: packets that grow past MAX_LEN");
    quiet();
    src_on = 1;
    tr_max_len = 14'd1000;
    src_len_lo = 600;
    src_len_hi = 1400;
    run(4000);
    set_max_len(40);
    run(2000);
    settle();
    tr_max_len = 14'd9216;
    src_len_lo = 8000;
    src_len_hi = 9400;
    run(6000);
    settle();
    $display("in: %0d oversize cuts", n_cut[CUT_OVERSIZE]);
    if (n_cut[CUT_OVERSIZE] < 10) fail("too few oversize cuts");

    $display("in: reset with a beat of every class held in the middle of a packet");
    for (int k = 0; k < 4; k++) begin
      quiet();
      src_on = 1;
      src_len_lo = 2000;
      src_len_hi = 9216;
      p_drop = 10;
      p_cut_later = 2;
      run($urandom_range(200, 20));
      begin
        int guard = 0;
        while (!src_all_open() && guard < 2000) begin
          step();
          guard++;
        end
        if (!src_all_open()) fail("classes not all in the middle of a packet before reset");
      end
      begin
        int base, open;
        base = n_reset_drop;
        open = 0;
        for (int c = 0; c < CLASSES; c++) open += src_open[c];
        do_reset($urandom_range(4, 1));
        src_on = 1;
        p_drop = 0;
        p_cut_later = 0;
        run(300);
        settle();
        open_contexts();
        $display("in: %0d packets open at the reset, %0d reset discards counted", open,
                 n_reset_drop - base);
        if (n_reset_drop - base != CLASSES) fail("not every class counted one reset discard");
      end
    end

    $display("in: random traffic with every cause");
    quiet();
    src_on = 1;
    src_p_valid = 90;
    src_len_lo = 1;
    src_len_hi = 3000;
    src_p_abort = 5;
    src_p_fault = 5;
    src_p_idle_abort = 3;
    p_drop = 10;
    p_cut_first = 3;
    p_cut_later = 1;
    tr_max_len = 14'd2500;
    run(20000);
    settle();
    tr_max_len = 14'd9216;

    $display("in: %0d cycles, %0d beats, %0d writes, %0d enqueues, %0d drops", cycle, n_beats,
             n_write, n_enq, n_drop);
    $display("in: cuts abort %0d, oversize %0d, TKEEP %0d, lossy %0d, overrun %0d, reset discards %0d",
             n_cut[0], n_cut[1], n_cut[2], n_cut[3], n_cut[4], n_reset_drop);
    $display("in: %0d beats followed a refused beat of their class in the cycle before",
             n_fwd_refused);
    if (n_fwd_refused < 20) fail("too few beats right after a drop or cut of their packet");
    $display("in: %0d beats presented at the first edge after a reset", n_e1_beats);
    if (n_e1_beats < 5) fail("too few beats at the first edge after reset");
    $display("in: %0d beats followed a beat of their open packet in the cycle before", n_ctx_fwd);
    if (n_ctx_fwd < 1000) fail("too few beats of one packet on consecutive cycles");
    if (errors == 0) $display("PASS: pal_tm_in unit test, %0d cycles", cycle);
    else $fatal(1, "FAIL: pal_tm_in unit test, %0d errors", errors);
    $finish;
  end

endmodule
