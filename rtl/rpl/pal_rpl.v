// Replay controller

module pal_rpl (
    clk,
    rst_n,
    pk_commit_valid,
    pk_commit_class,
    pk_commit_start,
    pk_commit_slots,
    pk_commit_eop,
    pk_commit_cells,
    pk_rpl_take,
    rc_ack_valid,
    rc_ack_seq,
    rc_ack_nak,
    lk_state,
    lk_flush,
    lk_retrain_start,
    phy_link_up,
    lk_cfg_window,
    lk_cfg_replay_timer,
    lk_cfg_replay_thresh,
    rp_window_open,
    rp_next_seq,
    rp_send_seq,
    rp_oldest,
    rp_rpl_valid,
    rp_rpl_seq,
    rp_rpl_class,
    rp_rpl_start,
    rp_rpl_slots,
    rp_rpl_eop,
    rp_rpl_cells,
    rp_free_valid,
    rp_free_cell,
    rp_free_class,
    rp_lost_cnt,
    rp_rewind,
    rp_timer_replay,
    rp_retrain_req,
    rp_unacked,
    rp_ack_progress,
    rp_flush_busy
);

  parameter SEQ_W = 10;
  parameter RING_W = 7;
  parameter WINDOW_MAX = 96;
  parameter HEADROOM = 32;
  parameter CELL_W = 11;

  `include "pal_params.vh"
  `include "pal_flit.vh"

  localparam START_W = 2;
  localparam COUNT_W = 3;

  // Clock and reset
  input wire clk;
  input wire rst_n;

  // New flits from the packer
  input wire pk_commit_valid;
  input wire [PAL_CLASS_W-1:0] pk_commit_class;
  input wire [1:0] pk_commit_start;
  input wire [PAL_SLOT_W-1:0] pk_commit_slots;
  input wire [PAL_EOP_W-1:0] pk_commit_eop;
  input wire [PAL_FLIT_CELLS*CELL_W-1:0] pk_commit_cells;
  input wire pk_rpl_take;

  // Acks from the receive checker
  input wire rc_ack_valid;
  input wire [SEQ_W-1:0] rc_ack_seq;
  input wire rc_ack_nak;

  // Link control and registers
  input wire [PAL_LK_W-1:0] lk_state;
  input wire lk_flush;
  input wire lk_retrain_start;
  input wire phy_link_up;
  input wire [PAL_WINDOW_W-1:0] lk_cfg_window;
  input wire [PAL_TIMER_W-1:0] lk_cfg_replay_timer;
  input wire [PAL_THRESH_W-1:0] lk_cfg_replay_thresh;

  // Sequence state
  output reg rp_window_open;
  output reg [SEQ_W-1:0] rp_next_seq;
  output reg [SEQ_W-1:0] rp_send_seq;
  output reg [SEQ_W-1:0] rp_oldest;

  // Flit to replay
  output wire rp_rpl_valid;
  output wire [SEQ_W-1:0] rp_rpl_seq;
  output wire [PAL_CLASS_W-1:0] rp_rpl_class;
  output wire [START_W-1:0] rp_rpl_start;
  output wire [PAL_SLOT_W-1:0] rp_rpl_slots;
  output wire [PAL_EOP_W-1:0] rp_rpl_eop;
  output wire [PAL_FLIT_CELLS*CELL_W-1:0] rp_rpl_cells;

  // Cell frees
  output reg [PAL_NEW_CELLS-1:0] rp_free_valid;
  output reg [PAL_NEW_CELLS*CELL_W-1:0] rp_free_cell;
  output reg [PAL_CLASS_W-1:0] rp_free_class;
  output reg [COUNT_W-1:0] rp_lost_cnt;

  // Events and status
  output reg rp_rewind;
  output reg rp_timer_replay;
  output reg rp_retrain_req;
  output reg rp_unacked;
  output reg rp_ack_progress;
  output wire rp_flush_busy;

  // The walk frees a flit four cycles after its ack at the earliest. A packer
  // that takes a flit in the cycle its ack arrives has then issued its cell
  // reads before the cells can be reused.
  localparam RING = 1 << RING_W;
  localparam FREE_DELAY = 4;
  localparam CMP_W = ((SEQ_W > PAL_WINDOW_W) ? SEQ_W : PAL_WINDOW_W) + 1;
  localparam WALK_W = PAL_CLASS_W + COUNT_W + PAL_NEW_CELLS * CELL_W;
  localparam DESC_W = PAL_CLASS_W + START_W + PAL_SLOT_W + PAL_EOP_W + PAL_FLIT_CELLS * CELL_W;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam ROOM = RING - HEADROOM;
  localparam [PAL_WINDOW_W-1:0] WIN_MAX = WINDOW_MAX[PAL_WINDOW_W-1:0];
  localparam [PAL_WINDOW_W-1:0] WIN_MIN = 1;
  localparam [CMP_W-1:0] RING_ROOM = ROOM[CMP_W-1:0];
  localparam [PAL_THRESH_W-1:0] REWIND_SAT = {PAL_THRESH_W{1'b1}};

  // Sequence registers
  reg [SEQ_W-1:0] next_seq;
  reg [SEQ_W-1:0] oldest;
  reg [SEQ_W-1:0] walk_seq;
  reg [SEQ_W-1:0] rpl_ptr;
  reg [FREE_DELAY*SEQ_W-1:0] ack_line;
  reg flushing;

  // Timer and rewind count
  reg [PAL_TIMER_W-1:0] timer_cnt;
  reg [PAL_THRESH_W-1:0] rewind_cnt;

  // Read stage of the two rings
  reg rd_valid_s1;
  reg [SEQ_W-1:0] rd_seq_s1;
  reg rd_fresh_s1;
  reg [DESC_W-1:0] commit_desc_s1;
  reg take_ok_s1;
  reg walk_valid_s1;
  reg walk_lost_s1;
  wire [DESC_W-1:0] rd_desc;
  wire [WALK_W-1:0] walk_desc;

  // Commit fields
  wire [SEQ_W-1:0] next_inc;
  // The low bits of the end slot give the fill of the last cell and are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAL_SLOT_W:0] commit_end;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [COUNT_W-1:0] commit_frees;
  wire [DESC_W-1:0] commit_desc;
  wire [WALK_W-1:0] commit_walk;

  // Ack and rewind decode
  wire [SEQ_W-1:0] ack_next;
  wire [SEQ_W-1:0] ack_off;
  wire [SEQ_W-1:0] unacked_span;
  wire ack_ok;
  wire nak;
  wire [SEQ_W-1:0] oldest_ack;
  wire link_fall;
  wire retrain_move;
  wire flush_done;
  wire unacked_now;
  wire timer_run;
  wire [PAL_TIMER_W:0] timer_inc;
  wire timer_hit;
  wire rewind;
  wire repoint;

  // Replay pointer
  wire take;
  wire [SEQ_W-1:0] ptr_step;
  wire [SEQ_W-1:0] step_off;
  wire [SEQ_W-1:0] ptr_fwd;
  wire [SEQ_W-1:0] ptr_cand;

  // Walk over the ring
  wire [SEQ_W-1:0] walk_end;
  wire walk_go;
  wire walk_lost;

  // Next state
  reg [SEQ_W-1:0] next_nxt;
  reg [SEQ_W-1:0] oldest_nxt;
  reg [SEQ_W-1:0] walk_nxt;
  reg [SEQ_W-1:0] ptr_nxt;
  reg flushing_nxt;
  wire pending_nxt;
  wire [PAL_WINDOW_W-1:0] window_eff;
  wire [SEQ_W-1:0] window_used;
  wire [SEQ_W-1:0] ring_used;
  wire [PAL_THRESH_W-1:0] rewind_base;
  wire [PAL_THRESH_W-1:0] rewind_nxt;
  wire [COUNT_W-1:0] walk_count;
  reg [PAL_NEW_CELLS-1:0] walk_mask;

  // Describe a new flit
  assign next_inc = next_seq + SEQ_ONE;
  assign commit_end = {1'b0, pk_commit_slots} + {{(PAL_SLOT_W - 1) {1'b0}}, pk_commit_start};
  assign commit_frees = commit_end[PAL_SLOT_W:2];
  assign commit_desc = {
    pk_commit_class, pk_commit_start, pk_commit_slots, pk_commit_eop, pk_commit_cells
  };
  assign commit_walk = {pk_commit_class, commit_frees, pk_commit_cells[PAL_NEW_CELLS*CELL_W-1:0]};

  // Accept an ack that moves the oldest unacked flit forward
  assign ack_next = rc_ack_seq + SEQ_ONE;
  assign ack_off = ack_next - oldest;
  assign unacked_span = next_seq - oldest;
  assign ack_ok = rc_ack_valid && !flushing && !lk_flush && (ack_off != {SEQ_W{1'b0}})
      && (ack_off <= unacked_span);
  assign nak = rc_ack_valid && rc_ack_nak && !flushing && !lk_flush;
  assign oldest_ack = ack_ok ? ack_next : oldest;
  // Rewind for a retrain as soon as the link falls in ACTIVE, a cycle ahead
  // of the state change, so the first replayed flit is ready by link-up
  assign link_fall = (lk_state == PAL_LK_ACTIVE) && !phy_link_up;
  assign retrain_move = (lk_retrain_start || link_fall) && !flushing && !lk_flush;

  // Run the replay timer in ACTIVE while flits are unacked. A timer register
  // of 0 expires in every running cycle, like 1.
  assign unacked_now = !flushing && (oldest != next_seq);
  assign timer_run = (lk_state == PAL_LK_ACTIVE) && unacked_now && !lk_flush;
  assign timer_inc = {1'b0, timer_cnt} + 1'b1;
  assign timer_hit = timer_run && !ack_ok && !nak && (timer_inc >= {1'b0, lk_cfg_replay_timer});
  assign rewind = nak || timer_hit;
  assign repoint = rewind || retrain_move;

  // Step the replay pointer, or pull it up to an ack that passed it
  assign take = pk_rpl_take && take_ok_s1;
  assign ptr_step = rpl_ptr + {{(SEQ_W - 1) {1'b0}}, take};
  assign step_off = ptr_step - oldest;
  assign ptr_fwd = (ack_ok && (ack_off > step_off)) ? oldest_ack : ptr_step;
  assign ptr_cand = repoint ? oldest_ack : ptr_fwd;

  // Free acked descriptors after the delay line, all of them in a flush. The
  // oldest number stays frozen during a flush and marks the first lost flit.
  assign walk_end = flushing ? next_seq : ack_line[(FREE_DELAY-1)*SEQ_W+:SEQ_W];
  assign walk_go = walk_seq != walk_end;
  assign walk_lost = flushing && ((walk_seq - oldest) < unacked_span);
  assign flush_done = flushing && !walk_go && !walk_valid_s1 && !pk_commit_valid && !lk_flush;

  always @(*) begin
    flushing_nxt = flushing;
    next_nxt = pk_commit_valid ? next_inc : next_seq;
    oldest_nxt = oldest_ack;
    walk_nxt = walk_seq + {{(SEQ_W - 1) {1'b0}}, walk_go};
    ptr_nxt = ptr_cand;

    // Keep the pointer on the next new flit when no replay is left. A flit
    // committed as the link falls never leaves the packer, so a retrain
    // keeps the pointer on it.
    if (ptr_cand == next_seq && !retrain_move) ptr_nxt = next_nxt;

    // Hold the pointer on the next new flit during a flush
    if (lk_flush || flushing) begin
      flushing_nxt = 1'b1;
      ptr_nxt = next_nxt;
    end

    // Restart numbering when the flush walk is over
    if (flush_done) begin
      flushing_nxt = 1'b0;
      next_nxt = {SEQ_W{1'b0}};
      oldest_nxt = {SEQ_W{1'b0}};
      walk_nxt = {SEQ_W{1'b0}};
      ptr_nxt = {SEQ_W{1'b0}};
    end
  end

  assign pending_nxt = !flushing_nxt && (ptr_nxt != next_nxt);

  // Count rewinds since the last ack progress or entry to RETRAIN
  assign rewind_base = (ack_ok || lk_retrain_start) ? {PAL_THRESH_W{1'b0}} : rewind_cnt;
  assign rewind_nxt = lk_flush ? {PAL_THRESH_W{1'b0}} :
      (rewind && (rewind_base != REWIND_SAT)) ? rewind_base + 1'b1 : rewind_base;

  // Window limit, and room in the ring for the flits past the check. The
  // second term shuts the window while the walk trails the acks, so the
  // headroom flits never land on a descriptor that is still being freed.
  // A window register of 0 acts as 1.
  assign window_eff = (lk_cfg_window == {PAL_WINDOW_W{1'b0}}) ? WIN_MIN :
      (lk_cfg_window > WIN_MAX) ? WIN_MAX : lk_cfg_window;
  assign window_used = next_nxt - oldest_nxt;
  assign ring_used = next_nxt - walk_nxt;

  // Sequence state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq <= {SEQ_W{1'b0}};
      oldest <= {SEQ_W{1'b0}};
      walk_seq <= {SEQ_W{1'b0}};
      rpl_ptr <= {SEQ_W{1'b0}};
      ack_line <= {(FREE_DELAY * SEQ_W) {1'b0}};
      flushing <= 1'b0;
      timer_cnt <= {PAL_TIMER_W{1'b0}};
      rewind_cnt <= {PAL_THRESH_W{1'b0}};
    end else begin
      next_seq <= next_nxt;
      oldest <= oldest_nxt;
      walk_seq <= walk_nxt;
      rpl_ptr <= ptr_nxt;
      ack_line <= flush_done ? {(FREE_DELAY * SEQ_W) {1'b0}} :
          {ack_line[(FREE_DELAY-1)*SEQ_W-1:0], oldest_nxt};
      flushing <= flushing_nxt;
      rewind_cnt <= rewind_nxt;
      if (!timer_run || ack_ok || nak || timer_hit) timer_cnt <= {PAL_TIMER_W{1'b0}};
      else timer_cnt <= timer_inc[PAL_TIMER_W-1:0];
    end
  end

  // Status outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_window_open <= 1'b0;
      rp_next_seq <= {SEQ_W{1'b0}};
      rp_send_seq <= {SEQ_W{1'b0}};
      rp_oldest <= {SEQ_W{1'b0}};
      rp_unacked <= 1'b0;
      rp_ack_progress <= 1'b0;
      rp_rewind <= 1'b0;
      rp_timer_replay <= 1'b0;
      rp_retrain_req <= 1'b0;
    end else begin
      rp_window_open <= !flushing_nxt
          && ({{(CMP_W - SEQ_W) {1'b0}}, window_used} < {{(CMP_W - PAL_WINDOW_W) {1'b0}}, window_eff})
          && ({{(CMP_W - SEQ_W) {1'b0}}, ring_used} < RING_ROOM);
      rp_next_seq <= next_nxt;
      rp_send_seq <= ptr_nxt;
      rp_oldest <= oldest_nxt;
      rp_unacked <= !flushing_nxt && (oldest_nxt != next_nxt);
      rp_ack_progress <= ack_ok;
      rp_rewind <= rewind;
      rp_timer_replay <= timer_hit;
      rp_retrain_req <= rewind_nxt > lk_cfg_replay_thresh;
    end
  end

  assign rp_flush_busy = flushing;

  // Replay copy of the ring
  pal_ram_1r1w #(
      .DEPTH (RING),
      .WIDTH (DESC_W),
      .ADDR_W(RING_W)
  ) u_rpl_ring (
      .clk  (clk),
      .ren  (pending_nxt),
      .raddr(ptr_nxt[RING_W-1:0]),
      .rdata(rd_desc),
      .wen  (pk_commit_valid),
      .waddr(next_seq[RING_W-1:0]),
      .wdata(commit_desc)
  );

  // Ack walk copy of the ring
  pal_ram_1r1w #(
      .DEPTH (RING),
      .WIDTH (WALK_W),
      .ADDR_W(RING_W)
  ) u_walk_ring (
      .clk  (clk),
      .ren  (walk_go),
      .raddr(walk_seq[RING_W-1:0]),
      .rdata(walk_desc),
      .wen  (pk_commit_valid),
      .waddr(next_seq[RING_W-1:0]),
      .wdata(commit_walk)
  );

  // Present the descriptor at the pointer in the cycle its read returns. The
  // ring is read again every cycle, which returns the same live entry, so
  // the fields stay put until the pointer moves. A retrain at the commit of
  // the only unacked flit reads the entry being written, which the ring
  // returns stale, so the written descriptor is taken instead.
  always @(posedge clk) begin
    commit_desc_s1 <= commit_desc;
  end

  // A take steps the pointer only while it still names the flit shown in
  // the cycle of the take. An ack or rewind that moved it wins.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      rd_seq_s1   <= {SEQ_W{1'b0}};
      rd_fresh_s1 <= 1'b0;
      take_ok_s1  <= 1'b0;
    end else begin
      rd_valid_s1 <= pending_nxt;
      rd_seq_s1 <= ptr_nxt;
      rd_fresh_s1 <= pk_commit_valid && retrain_move &&
          (ack_ok ? (ack_next == next_seq) : (oldest == next_seq));
      take_ok_s1 <= rd_valid_s1 && pending_nxt && (rd_seq_s1 == ptr_nxt);
    end
  end

  assign rp_rpl_valid = rd_valid_s1;
  assign rp_rpl_seq = rd_seq_s1;
  assign {rp_rpl_class, rp_rpl_start, rp_rpl_slots, rp_rpl_eop, rp_rpl_cells} =
      rd_fresh_s1 ? commit_desc_s1 : rd_desc;

  // Free the cells whose last slot the walked flit holds
  assign walk_count = walk_desc[PAL_NEW_CELLS*CELL_W+:COUNT_W];

  integer i;

  always @(*) begin
    for (i = 0; i < PAL_NEW_CELLS; i = i + 1) begin
      walk_mask[i] = i < walk_count;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_s1 <= 1'b0;
      walk_lost_s1  <= 1'b0;
      rp_free_valid <= {PAL_NEW_CELLS{1'b0}};
      rp_free_cell  <= {(PAL_NEW_CELLS * CELL_W) {1'b0}};
      rp_free_class <= {PAL_CLASS_W{1'b0}};
      rp_lost_cnt   <= {COUNT_W{1'b0}};
    end else begin
      walk_valid_s1 <= walk_go;
      walk_lost_s1  <= walk_lost;
      rp_free_valid <= walk_valid_s1 ? walk_mask : {PAL_NEW_CELLS{1'b0}};
      rp_lost_cnt   <= (walk_valid_s1 && walk_lost_s1) ? walk_count : {COUNT_W{1'b0}};
      if (walk_valid_s1) begin
        rp_free_cell  <= walk_desc[PAL_NEW_CELLS*CELL_W-1:0];
        rp_free_class <= walk_desc[WALK_W-1-:PAL_CLASS_W];
      end
    end
  end

endmodule
