// Packer scheduler

module pal_pack_sched (
    clk,
    rst_n,
    adm_q_count,
    adm_q_cell,
    adm_q_eop,
    co_credit_avail,
    co_ctrl_req,
    co_ctrl_more,
    rp_window_open,
    rp_next_seq,
    rp_send_seq,
    rp_rpl_valid,
    rp_rpl_seq,
    rp_rpl_class,
    rp_rpl_start,
    rp_rpl_slots,
    rp_rpl_eop,
    rp_rpl_cells,
    lk_state,
    lk_tx_en,
    lk_flush,
    lk_ctrl_req,
    lk_ctrl_subtype,
    lk_ctrl_tag,
    lk_ctrl_echo,
    lk_ctrl_active,
    lk_cfg_quantum,
    phy_link_up,
    fetch_busy,
    pipe_busy,
    ahead_busy,
    hold_wait,
    hold_empty,
    fields_busy,
    pk_deq_valid,
    pk_deq_class,
    pk_deq_count,
    pk_free_valid,
    pk_free_cell,
    pk_free_class,
    pk_commit_valid,
    pk_commit_class,
    pk_commit_start,
    pk_commit_slots,
    pk_commit_eop,
    pk_commit_cells,
    pk_rpl_take,
    pk_sent_valid,
    pk_sent_class,
    pk_sent_cells,
    pk_ctrl_done,
    pk_lost,
    job_go,
    job_kind,
    job_seq,
    job_type,
    job_slots,
    job_eop,
    job_start,
    job_cells,
    job_count,
    job_carry_in,
    job_carry_out,
    job_echo,
    job_active,
    job_ahead,
    hold_go,
    link_stop
);

  `include "pal_params.vh"
  `include "pal_flit.vh"

  localparam START_W = 2;
  localparam COUNT_W = 3;
  localparam KIND_W = 2;

  localparam [KIND_W-1:0] KIND_NEW = 2'd0;
  localparam [KIND_W-1:0] KIND_REPLAY = 2'd1;
  localparam [KIND_W-1:0] KIND_NORMAL = 2'd2;
  localparam [KIND_W-1:0] KIND_INIT = 2'd3;
  localparam VIS_INDEX_W = 2;
  localparam SLOT_SUM_W = COUNT_W + START_W;
  localparam SPAN_W = PAL_SLOT_W + 1;
  localparam CELLS_W = PAL_FLIT_CELLS * PAL_TX_CELL_W;
  localparam VIS_W = PAL_HEAD_VIS * PAL_TX_CELL_W;

  localparam DEFICIT_W = 12;
  localparam DEFICIT_FLOOR_CELLS = 16;
  localparam [DEFICIT_W-1:0] DEFICIT_FLOOR = {DEFICIT_W{1'b0}} - DEFICIT_FLOOR_CELLS[DEFICIT_W-1:0];

  localparam [COUNT_W-1:0] ONE_CELL = 3'd1;
  localparam [COUNT_W-1:0] CELLS_MAX = PAL_NEW_CELLS[COUNT_W-1:0];
  localparam [START_W-1:0] CARRY_FULL = 2'd3;
  localparam [PAL_SLOT_W-1:0] SLOTS_FULL = PAL_SLOTS[PAL_SLOT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [PAL_CLASSES*PAL_HEAD_CNT_W-1:0] adm_q_count;
  input wire [PAL_CLASSES*VIS_W-1:0] adm_q_cell;
  input wire [PAL_CLASSES*PAL_HEAD_VIS-1:0] adm_q_eop;
  input wire [PAL_CLASSES*PAL_TOTAL_W-1:0] co_credit_avail;
  input wire co_ctrl_req;
  input wire co_ctrl_more;
  input wire rp_window_open;
  input wire [PAL_SEQ_W-1:0] rp_next_seq;
  input wire [PAL_SEQ_W-1:0] rp_send_seq;
  input wire rp_rpl_valid;
  input wire [PAL_SEQ_W-1:0] rp_rpl_seq;
  input wire [PAL_CLASS_W-1:0] rp_rpl_class;
  input wire [START_W-1:0] rp_rpl_start;
  input wire [PAL_SLOT_W-1:0] rp_rpl_slots;
  input wire [PAL_EOP_W-1:0] rp_rpl_eop;
  input wire [CELLS_W-1:0] rp_rpl_cells;
  input wire [PAL_LK_W-1:0] lk_state;
  input wire lk_tx_en;
  input wire lk_flush;
  input wire lk_ctrl_req;
  input wire [PAL_CLASS_W-1:0] lk_ctrl_subtype;
  input wire [PAL_TAG_W-1:0] lk_ctrl_tag;
  input wire [PAL_TAG_W-1:0] lk_ctrl_echo;
  input wire lk_ctrl_active;
  input wire [PAL_CLASSES*PAL_QUANTUM_W-1:0] lk_cfg_quantum;
  input wire phy_link_up;
  input wire fetch_busy;
  input wire pipe_busy;
  input wire ahead_busy;
  input wire hold_wait;
  input wire hold_empty;
  input wire fields_busy;
  output reg pk_deq_valid;
  output reg [PAL_CLASS_W-1:0] pk_deq_class;
  output reg [COUNT_W-1:0] pk_deq_count;
  output reg pk_free_valid;
  output reg [PAL_TX_CELL_W-1:0] pk_free_cell;
  output reg [PAL_CLASS_W-1:0] pk_free_class;
  output reg pk_commit_valid;
  output reg [PAL_CLASS_W-1:0] pk_commit_class;
  output reg [START_W-1:0] pk_commit_start;
  output reg [PAL_SLOT_W-1:0] pk_commit_slots;
  output reg [PAL_EOP_W-1:0] pk_commit_eop;
  output reg [CELLS_W-1:0] pk_commit_cells;
  output reg pk_rpl_take;
  output reg pk_sent_valid;
  output reg [PAL_CLASS_W-1:0] pk_sent_class;
  output reg [COUNT_W-1:0] pk_sent_cells;
  output reg pk_ctrl_done;
  output reg pk_lost;
  output wire job_go;
  output reg [KIND_W-1:0] job_kind;
  output reg [PAL_SEQ_W-1:0] job_seq;
  output reg [PAL_CLASS_W-1:0] job_type;
  output reg [PAL_SLOT_W-1:0] job_slots;
  output reg [PAL_EOP_W-1:0] job_eop;
  output reg [START_W-1:0] job_start;
  output reg [CELLS_W-1:0] job_cells;
  output reg [COUNT_W-1:0] job_count;
  output reg job_carry_in;
  output reg job_carry_out;
  output reg [PAL_TAG_W-1:0] job_echo;
  output reg job_active;
  output wire job_ahead;
  output wire hold_go;
  output wire link_stop;

  // Carry cell and per-class scheduling state
  reg carry_valid;
  reg [PAL_CLASS_W-1:0] carry_class;
  reg [START_W-1:0] carry_slots;
  reg [PAL_TX_CELL_W-1:0] carry_cell;
  reg carry_eop;
  reg carry_reload;
  reg [PAL_CLASSES-1:0] open_packet;
  reg [PAL_CLASSES-1:0] drain;
  reg [PAL_CLASSES*DEFICIT_W-1:0] deficit;
  reg [PAL_CLASS_W-1:0] current;

  // Class choice and cell counts made one cycle ahead of the commit
  reg pick_ready_s1;
  reg [PAL_CLASS_W-1:0] pick_class_s1;
  reg pick_replenish_s1;
  reg [PAL_CLASSES-1:0] pick_eligible_s1;
  reg [PAL_CLASSES*COUNT_W-1:0] fit_s1;
  reg [PAL_CLASSES*DEFICIT_W-1:0] refill_s1;

  // Pick the first set bit at or after a starting class
  function [PAL_CLASS_W:0] rr_pick;
    input [PAL_CLASSES-1:0] mask;
    input [PAL_CLASS_W-1:0] first;
    integer i;
    reg [PAL_CLASS_W-1:0] index;
    begin
      rr_pick = {(PAL_CLASS_W + 1) {1'b0}};
      for (i = PAL_CLASSES - 1; i >= 0; i = i - 1) begin
        index = first + i[PAL_CLASS_W-1:0];
        if (mask[index]) rr_pick = {1'b1, index};
      end
    end
  endfunction

  // Per-class eligibility and cell counts
  reg [PAL_CLASSES-1:0] eligible;
  reg [PAL_CLASSES-1:0] positive;
  reg [PAL_CLASSES-1:0] refill_positive;
  reg [PAL_CLASSES*DEFICIT_W-1:0] refill;
  reg [PAL_CLASSES-1:0] empty;
  reg [PAL_CLASSES*COUNT_W-1:0] fit_cells;
  reg [PAL_CLASSES-1:0] drain_ready;
  integer c;
  reg [PAL_HEAD_CNT_W-1:0] count_c;
  reg [PAL_TOTAL_W-1:0] credit_c;
  reg [COUNT_W-1:0] count_capped;
  reg [COUNT_W-1:0] credit_capped;
  reg [COUNT_W-1:0] room;
  reg [COUNT_W-1:0] fit;
  reg [DEFICIT_W-1:0] deficit_c;
  reg [DEFICIT_W-1:0] refill_c;
  reg deq_last;

  always @* begin
    eligible = {PAL_CLASSES{1'b0}};
    positive = {PAL_CLASSES{1'b0}};
    refill_positive = {PAL_CLASSES{1'b0}};
    refill = {PAL_CLASSES * DEFICIT_W{1'b0}};
    empty = {PAL_CLASSES{1'b0}};
    fit_cells = {PAL_CLASSES * COUNT_W{1'b0}};
    drain_ready = {PAL_CLASSES{1'b0}};
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      count_c = adm_q_count[c*PAL_HEAD_CNT_W+:PAL_HEAD_CNT_W];
      credit_c = co_credit_avail[c*PAL_TOTAL_W+:PAL_TOTAL_W];
      count_capped = (count_c > PAL_NEW_CELLS) ? CELLS_MAX : count_c[COUNT_W-1:0];
      credit_capped = (credit_c > PAL_NEW_CELLS) ? CELLS_MAX : credit_c[COUNT_W-1:0];

      // Take one cell less behind a full carry, because four more would
      // leave a whole cell over and the carry holds at most three slots
      room = (carry_valid && carry_class == c[PAL_CLASS_W-1:0] && carry_slots == CARRY_FULL) ?
          CELLS_MAX - ONE_CELL : CELLS_MAX;

      fit = count_capped;
      if (credit_capped < fit) fit = credit_capped;
      if (room < fit) fit = room;
      fit_cells[c*COUNT_W+:COUNT_W] = fit;

      deq_last = pk_deq_valid && pk_deq_class == c[PAL_CLASS_W-1:0];
      eligible[c] = count_c != 0 && credit_c != 0 && !drain[c] && !deq_last;
      empty[c] = count_c == 0 && !(carry_valid && carry_class == c[PAL_CLASS_W-1:0]);
      drain_ready[c] = drain[c] && count_c != 0 && !deq_last;
      deficit_c = deficit[c*DEFICIT_W+:DEFICIT_W];
      refill_c = deficit_c + {{(DEFICIT_W - PAL_QUANTUM_W) {1'b0}},
                              lk_cfg_quantum[c*PAL_QUANTUM_W+:PAL_QUANTUM_W]};
      positive[c] = !deficit_c[DEFICIT_W-1] && deficit_c != 0;
      refill_positive[c] = !refill_c[DEFICIT_W-1] && refill_c != 0;
      refill[c*DEFICIT_W+:DEFICIT_W] = refill_c;
    end
  end

  // Deficit round robin choice for the next cycle
  wire [PAL_CLASS_W:0] pick_positive = rr_pick(eligible & positive, current);
  wire [PAL_CLASSES-1:0] refill_set = (|(eligible & refill_positive)) ?
      (eligible & refill_positive) : eligible;
  wire [PAL_CLASS_W:0] pick_refill = rr_pick(refill_set, current + 1'b1);
  wire pick_replenish = !carry_valid && !pick_positive[PAL_CLASS_W];
  wire [PAL_CLASS_W-1:0] pick_class = carry_valid ? carry_class :
      (pick_positive[PAL_CLASS_W] ? pick_positive[PAL_CLASS_W-1:0] : pick_refill[PAL_CLASS_W-1:0]);
  wire pick_ready = carry_valid || pick_refill[PAL_CLASS_W];

  // Commit from the registered choice. Count and credit only grow between
  // the two cycles, except through this packer's own commits, which are at
  // least four cycles apart, so the registered fit never overspends.
  wire [PAL_CLASS_W-1:0] new_class = pick_class_s1;
  wire new_ready = pick_ready_s1;
  wire data_ready = rp_rpl_valid || (rp_window_open && (carry_valid || |eligible));

  // The replay descriptor drops for a cycle whenever its pointer moves, so a
  // pointer behind the next number also holds back new flits
  wire replay_pending = rp_rpl_valid || rp_send_seq != rp_next_seq;

  // Skip the first cycle of a retrain, in which the replay descriptor can
  // still be the one from before the pointer moved to the oldest flit
  reg retrain_q;
  reg active_q;
  wire retrain_state = lk_state == PAL_LK_RETRAIN;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retrain_q <= 1'b0;
      active_q  <= 1'b0;
    end else begin
      retrain_q <= retrain_state;
      active_q  <= lk_state == PAL_LK_ACTIVE;
    end
  end

  // Stop every flit in the fetch, beat and hold stages as ACTIVE ends in
  // RETRAIN or FAILED. A flit cut there is replayed, never finished.
  assign link_stop = active_q && (retrain_state || lk_state == PAL_LK_FAILED);

  // Boundary priority
  wire can_commit = !fetch_busy && !lk_flush && phy_link_up;
  wire ctrl_state = lk_state == PAL_LK_INIT || lk_state == PAL_LK_ACTIVE;
  wire data_state = lk_tx_en && lk_state == PAL_LK_ACTIVE;
  wire ctrl_sel = lk_ctrl_req && ctrl_state;
  wire replay_sel = !ctrl_sel && data_state && rp_rpl_valid;
  wire new_sel = !ctrl_sel && data_state && !replay_pending && rp_window_open && new_ready;

  // Fetch the first replayed flit while the link retrains, into the hold
  // of the beat stage
  wire ahead_sel = retrain_state && retrain_q && rp_rpl_valid && hold_empty;
  wire ahead_go = ahead_sel && !fetch_busy && !pipe_busy && !lk_flush;

  // Send the held flit at the first data boundary, and let a flit behind it
  // commit in the same cycle, because its beats come four cycles later. No
  // data flit commits while a flit fetched ahead is on its way to the hold.
  assign hold_go = hold_wait && !ctrl_sel && data_state && phy_link_up && !fetch_busy &&
      !pipe_busy && !lk_flush;
  wire hold_clear = (!hold_wait && !ahead_busy) || hold_go;

  wire ctrl_go = can_commit && ctrl_sel;
  wire replay_go = can_commit && replay_sel && hold_clear;
  wire new_go = can_commit && new_sel && hold_clear;

  // A flit in the pipeline, or one that starts from the hold, takes the
  // fields only at the edge that ends its header beat, up to three cycles
  // after this boundary, so the request then says nothing of the flit after
  // it. Commit a control flit behind it only on the request for one more,
  // which leaves out the totals that the fields now offered carry. A class
  // that shows only in this cycle still holds back a control flit.
  wire fields_wait = pipe_busy || hold_go || fields_busy;
  wire ctrl_wanted = fields_wait ? co_ctrl_more : co_ctrl_req;
  wire normal_go = can_commit && !ctrl_go && !new_go && data_state && !data_ready &&
      ctrl_wanted && hold_clear;
  assign job_go = ctrl_go || replay_go || new_go || normal_go || ahead_go;
  assign job_ahead = ahead_sel;

  // Layout of the new flit
  wire [COUNT_W-1:0] take = fit_s1[new_class*COUNT_W+:COUNT_W];
  wire [VIS_W-1:0] head_cells = adm_q_cell[new_class*VIS_W+:VIS_W];
  wire [PAL_HEAD_VIS-1:0] head_eop = adm_q_eop[new_class*PAL_HEAD_VIS+:PAL_HEAD_VIS];
  wire [START_W-1:0] carry_in = carry_valid ? carry_slots : {START_W{1'b0}};
  wire [SLOT_SUM_W-1:0] total = {{COUNT_W{1'b0}}, carry_in} + {take, {START_W{1'b0}}};
  wire carry_next = total > PAL_SLOTS;
  wire [PAL_SLOT_W-1:0] new_slots = carry_next ? SLOTS_FULL : total[PAL_SLOT_W-1:0];
  wire [COUNT_W-1:0] done_cells = carry_next ? take - ONE_CELL : take;
  wire [VIS_INDEX_W-1:0] last_index = take[VIS_INDEX_W-1:0] - 1'b1;
  wire [PAL_TX_CELL_W-1:0] last_cell = head_cells[last_index*PAL_TX_CELL_W+:PAL_TX_CELL_W];
  wire last_eop = head_eop[last_index];
  reg [PAL_HEAD_VIS-1:0] done_mask;
  reg [VIS_W-1:0] take_cells;
  integer k;

  always @* begin
    for (k = 0; k < PAL_HEAD_VIS; k = k + 1) begin
      done_mask[k] = k < done_cells;
      take_cells[k*PAL_TX_CELL_W+:PAL_TX_CELL_W] = (k < take) ?
          head_cells[k*PAL_TX_CELL_W+:PAL_TX_CELL_W] : {PAL_TX_CELL_W{1'b0}};
    end
  end

  wire [PAL_HEAD_VIS-1:0] done_eop = head_eop & done_mask;
  wire [PAL_EOP_W-1:0] new_eop = carry_valid ? {done_eop[PAL_EOP_W-2:0], carry_eop} : done_eop;
  wire [START_W-1:0] new_start = carry_valid ? ({START_W{1'b0}} - carry_slots) : {START_W{1'b0}};
  wire [CELLS_W-1:0] new_cells = carry_valid ? {take_cells, carry_cell} :
      {{PAL_TX_CELL_W{1'b0}}, take_cells};
  wire [COUNT_W-1:0] new_count = carry_valid ? take + ONE_CELL : take;

  // Count the cells of a replayed flit
  wire [SPAN_W-1:0] replay_span = {{(SPAN_W - START_W) {1'b0}}, rp_rpl_start} +
      {1'b0, rp_rpl_slots};
  wire [COUNT_W-1:0] replay_count = replay_span[SPAN_W-1:START_W] +
      {{(COUNT_W - 1) {1'b0}}, replay_span[START_W-1:0] != {START_W{1'b0}}};

  // Job handed to the fetch stage, chosen without the commit gate
  always @* begin
    job_kind = KIND_NEW;
    job_seq = rp_next_seq;
    job_type = new_class;
    job_slots = new_slots;
    job_eop = new_eop;
    job_start = new_start;
    job_cells = new_cells;
    job_count = new_count;
    job_carry_in = carry_valid && !carry_reload;
    job_carry_out = carry_next;
    job_echo = {PAL_TAG_W{1'b0}};
    job_active = 1'b0;
    if (ctrl_sel) begin
      job_kind = KIND_INIT;
      job_seq = lk_ctrl_tag;
      job_type = lk_ctrl_subtype;
      job_slots = {PAL_SLOT_W{1'b0}};
      job_eop = {PAL_EOP_W{1'b0}};
      job_start = {START_W{1'b0}};
      job_cells = {CELLS_W{1'b0}};
      job_count = {COUNT_W{1'b0}};
      job_carry_in = 1'b0;
      job_carry_out = 1'b0;
      job_echo = lk_ctrl_echo;
      job_active = lk_ctrl_active;
    end else if (replay_sel || ahead_sel) begin
      job_kind = KIND_REPLAY;
      job_seq = rp_rpl_seq;
      job_type = rp_rpl_class;
      job_slots = rp_rpl_slots;
      job_eop = rp_rpl_eop;
      job_start = rp_rpl_start;
      job_cells = rp_rpl_cells;
      job_count = replay_count;
      job_carry_in = 1'b0;
      job_carry_out = 1'b0;
    end else if (!new_sel) begin
      job_kind = KIND_NORMAL;
      job_seq = rp_send_seq;
      job_type = PAL_CTRL_NORMAL;
      job_slots = {PAL_SLOT_W{1'b0}};
      job_eop = {PAL_EOP_W{1'b0}};
      job_start = {START_W{1'b0}};
      job_cells = {CELLS_W{1'b0}};
      job_count = {COUNT_W{1'b0}};
      job_carry_in = 1'b0;
      job_carry_out = 1'b0;
    end
  end

  // Drain open packets after a flush, lowest class first
  wire drain_found;
  wire [PAL_CLASS_W-1:0] drain_class;

  pal_ffs #(
      .N(PAL_CLASSES),
      .W(PAL_CLASS_W)
  ) u_drain_pick (
      .in(drain_ready),
      .found(drain_found),
      .index(drain_class)
  );

  wire drain_go = drain_found && !new_go && !lk_flush;
  wire [PAL_TX_CELL_W-1:0] drain_cell = adm_q_cell[drain_class*VIS_W+:PAL_TX_CELL_W];
  wire drain_eop = adm_q_eop[drain_class*PAL_HEAD_VIS];

  // Next deficits. The refilled value was summed in the pick cycle, and no
  // commit falls between, so the deficit it came from still holds.
  reg [PAL_CLASSES*DEFICIT_W-1:0] deficit_next;
  reg [DEFICIT_W-1:0] value;
  integer d;

  always @* begin
    deficit_next = deficit;
    for (d = 0; d < PAL_CLASSES; d = d + 1) begin
      value = deficit[d*DEFICIT_W+:DEFICIT_W];
      if (pick_replenish_s1 && pick_eligible_s1[d]) value = refill_s1[d*DEFICIT_W+:DEFICIT_W];
      if (empty[d] && !value[DEFICIT_W-1]) value = {DEFICIT_W{1'b0}};
      if (new_class == d[PAL_CLASS_W-1:0]) value = value - {{(DEFICIT_W - COUNT_W) {1'b0}}, take};
      if ($signed(value) < $signed(DEFICIT_FLOOR)) value = DEFICIT_FLOOR;
      deficit_next[d*DEFICIT_W+:DEFICIT_W] = value;
    end
  end

  // Scheduling state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_valid <= 1'b0;
      carry_class <= {PAL_CLASS_W{1'b0}};
      carry_slots <= {START_W{1'b0}};
      carry_cell <= {PAL_TX_CELL_W{1'b0}};
      carry_eop <= 1'b0;
      carry_reload <= 1'b0;
      open_packet <= {PAL_CLASSES{1'b0}};
      drain <= {PAL_CLASSES{1'b0}};
      deficit <= {PAL_CLASSES * DEFICIT_W{1'b0}};
      current <= {PAL_CLASS_W{1'b0}};
      pick_ready_s1 <= 1'b0;
      pick_class_s1 <= {PAL_CLASS_W{1'b0}};
      pick_replenish_s1 <= 1'b0;
      pick_eligible_s1 <= {PAL_CLASSES{1'b0}};
      fit_s1 <= {PAL_CLASSES * COUNT_W{1'b0}};
      refill_s1 <= {PAL_CLASSES * DEFICIT_W{1'b0}};
    end else if (lk_flush) begin
      carry_valid <= 1'b0;
      carry_reload <= 1'b0;
      open_packet <= {PAL_CLASSES{1'b0}};
      drain <= drain | open_packet;
      deficit <= {PAL_CLASSES * DEFICIT_W{1'b0}};
      current <= {PAL_CLASS_W{1'b0}};
      pick_ready_s1 <= 1'b0;
    end else begin
      // Drop the choice in a commit cycle, because it saw the old state
      pick_ready_s1 <= pick_ready && !new_go;
      pick_class_s1 <= pick_class;
      pick_replenish_s1 <= pick_replenish;
      pick_eligible_s1 <= eligible;
      fit_s1 <= fit_cells;
      refill_s1 <= refill;
      // Read the carry cell again in the next new flit after a stop, because
      // a stopped flit may not have brought its slots to the carry register
      if (link_stop && (fetch_busy || pipe_busy)) carry_reload <= 1'b1;
      else if (new_go) carry_reload <= 1'b0;

      if (new_go) begin
        carry_valid <= carry_next;
        carry_class <= new_class;
        carry_slots <= total[START_W-1:0] - PAL_SLOTS[START_W-1:0];
        if (take != {COUNT_W{1'b0}}) begin
          carry_cell <= last_cell;
          carry_eop <= last_eop;
          open_packet[new_class] <= !last_eop;
        end
        deficit <= deficit_next;
        current <= new_class;
      end
      if (drain_go && drain_eop) drain[drain_class] <= 1'b0;
    end
  end

  // Commit, dequeue, credit and free outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_deq_valid <= 1'b0;
      pk_deq_class <= {PAL_CLASS_W{1'b0}};
      pk_deq_count <= {COUNT_W{1'b0}};
      pk_free_valid <= 1'b0;
      pk_free_cell <= {PAL_TX_CELL_W{1'b0}};
      pk_free_class <= {PAL_CLASS_W{1'b0}};
      pk_lost <= 1'b0;
      pk_commit_valid <= 1'b0;
      pk_commit_class <= {PAL_CLASS_W{1'b0}};
      pk_commit_start <= {START_W{1'b0}};
      pk_commit_slots <= {PAL_SLOT_W{1'b0}};
      pk_commit_eop <= {PAL_EOP_W{1'b0}};
      pk_commit_cells <= {CELLS_W{1'b0}};
      pk_sent_valid <= 1'b0;
      pk_sent_class <= {PAL_CLASS_W{1'b0}};
      pk_sent_cells <= {COUNT_W{1'b0}};
      pk_rpl_take <= 1'b0;
      pk_ctrl_done <= 1'b0;
    end else begin
      pk_commit_valid <= new_go;
      pk_sent_valid <= new_go && take != {COUNT_W{1'b0}};
      pk_rpl_take <= replay_go || ahead_go;
      pk_ctrl_done <= ctrl_go;
      pk_deq_valid <= (new_go && take != {COUNT_W{1'b0}}) || drain_go;
      pk_free_valid <= (lk_flush && carry_valid) || drain_go;
      pk_lost <= (lk_flush && carry_valid) || drain_go;
      if (new_go) begin
        pk_commit_class <= new_class;
        pk_commit_start <= new_start;
        pk_commit_slots <= new_slots;
        pk_commit_eop <= new_eop;
        pk_commit_cells <= new_cells;
        pk_sent_class <= new_class;
        pk_sent_cells <= take;
        pk_deq_class <= new_class;
        pk_deq_count <= take;
      end else if (drain_go) begin
        pk_deq_class <= drain_class;
        pk_deq_count <= ONE_CELL;
      end
      if (lk_flush) begin
        pk_free_cell  <= carry_cell;
        pk_free_class <= carry_class;
      end else if (drain_go) begin
        pk_free_cell  <= drain_cell;
        pk_free_class <= drain_class;
      end
    end
  end

endmodule
