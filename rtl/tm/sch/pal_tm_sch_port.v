// Traffic manager port scheduler

module pal_tm_sch_port (
    clk,
    rst_n,
    ready,
    ready2,
    pause,
    queue_tokens,
    port_tokens,
    sp,
    quantum,
    choose_ok,
    room,
    heads,
    ret_valid,
    ret_eop,
    ret_next,
    ret_bytes,
    grant,
    want,
    want_cell,
    want_class,
    cur_class
);

  `include "pal_tm_params.vh"
  `include "pal_tm_cell.vh"

  localparam CLASSES = PAL_TM_CLASSES;
  localparam CLASS_W = PAL_TM_CLASS_W;
  localparam CELL_W = PAL_TM_CELL_W;
  localparam QUANTUM_W = PAL_TM_QUANTUM_W;
  localparam DEFICIT_W = PAL_TM_DEFICIT_W;
  localparam BYTES_W = PAL_TM_SIDE_BYTES_W + 1;

  localparam signed [DEFICIT_W-1:0] DEFICIT_ZERO = 0;

  input wire clk;
  input wire rst_n;

  // Queue state of the port's eight classes
  input wire [CLASSES-1:0] ready;
  input wire [CLASSES-1:0] ready2;
  input wire [CLASSES-1:0] pause;
  input wire [CLASSES-1:0] queue_tokens;
  input wire port_tokens;

  // Settings
  input wire [CLASSES-1:0] sp;
  input wire [CLASSES*QUANTUM_W-1:0] quantum;

  // Output FIFO
  input wire choose_ok;
  input wire room;

  // Head cells of the port's queues
  input wire [CLASSES*CELL_W-1:0] heads;

  // Read return of this port
  input wire ret_valid;
  input wire ret_eop;
  input wire [CELL_W-1:0] ret_next;
  input wire [BYTES_W-1:0] ret_bytes;

  // Read engine
  input wire grant;
  output wire want;
  output wire [CELL_W-1:0] want_cell;
  output wire [CLASS_W-1:0] want_class;
  output reg [CLASS_W-1:0] cur_class;

  // Packet being read
  reg busy;
  reg need;
  reg [CELL_W-1:0] next_cell;

  // Candidates, registered from the queue state of this cycle. The queue
  // being read counts only with a second complete packet.
  reg [CLASSES-1:0] cand;
  reg [CLASSES-1:0] held;
  wire [CLASSES-1:0] ready_now;
  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_ready
      assign ready_now[c] = (busy && (cur_class == c[CLASS_W-1:0])) ? ready2[c] : ready[c];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand <= {CLASSES{1'b0}};
      held <= {CLASSES{1'b0}};
    end else begin
      cand <= ready_now & ~pause & queue_tokens;
      held <= ready_now;
    end
  end

  // Deficits and the DWRR pointer
  reg signed [DEFICIT_W-1:0] deficit[0:CLASSES-1];
  reg [CLASS_W-1:0] pointer;
  wire [CLASSES-1:0] positive;
  wire [CLASSES-1:0] refill_positive;
  wire [CLASSES-1:0] dwrr_cand;
  wire [CLASSES-1:0] eligible;
  wire [CLASSES-1:0] sp_cand;

  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_positive
      assign positive[c] = deficit[c] > DEFICIT_ZERO;
      assign refill_positive[c] = (deficit[c] + $signed(
          {{(DEFICIT_W - QUANTUM_W) {1'b0}}, quantum[c*QUANTUM_W+:QUANTUM_W]}
      )) > DEFICIT_ZERO;
    end
  endgenerate

  assign sp_cand   = cand & sp;
  assign dwrr_cand = cand & ~sp;

  // Refill in the cycle that finds no candidate above zero, and choose from
  // the grown deficits at once
  wire refill;
  assign refill   = port_tokens && !(|sp_cand) && !(|(dwrr_cand & positive)) && (|dwrr_cand);
  assign eligible = dwrr_cand & (refill ? refill_positive : positive);

  // Pick the highest strict-priority class
  reg sp_found;
  reg [CLASS_W-1:0] sp_class;
  integer k;
  always @(*) begin
    sp_found = 1'b0;
    sp_class = {CLASS_W{1'b0}};
    for (k = 0; k < CLASSES; k = k + 1) begin
      if (sp_cand[k]) begin
        sp_found = 1'b1;
        sp_class = k[CLASS_W-1:0];
      end
    end
  end

  // Pick the DWRR class: stay at the pointer, else the next eligible after it
  reg dwrr_found;
  reg [CLASS_W-1:0] dwrr_class;
  reg [CLASS_W-1:0] probe;
  integer step;
  always @(*) begin
    dwrr_found = eligible[pointer];
    dwrr_class = pointer;
    for (step = CLASSES - 1; step >= 1; step = step - 1) begin
      probe = pointer + step[CLASS_W-1:0];
      if (!eligible[pointer] && eligible[probe]) begin
        dwrr_found = 1'b1;
        dwrr_class = probe;
      end
    end
  end

  // Proposal for the next commit
  reg prop_valid;
  reg prop_dwrr;
  reg [CLASS_W-1:0] prop_class;
  reg [CELL_W-1:0] prop_cell;
  wire [CLASS_W-1:0] next_class;
  assign next_class = sp_found ? sp_class : dwrr_class;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_valid <= 1'b0;
      prop_dwrr  <= 1'b0;
      prop_class <= {CLASS_W{1'b0}};
    end else begin
      prop_valid <= port_tokens && (sp_found || dwrr_found);
      prop_dwrr  <= !sp_found;
      prop_class <= next_class;
    end
  end

  // Keep the proposed queue's head beside the proposal. The head of the
  // queue whose last read returns now moves at the end of this cycle, so
  // that queue's new head is the returned NEXT.
  always @(posedge clk) begin
    if (ret_valid && ret_eop && (next_class == cur_class)) prop_cell <= ret_next;
    else prop_cell <= heads[next_class*CELL_W+:CELL_W];
  end

  // Commit when idle, with room for a new packet. A port whose last cell
  // returns commits in the next cycle, so that the commit and the head it
  // reads come from registers.
  wire last_return;
  wire commit;
  assign last_return = ret_valid && ret_eop;
  assign commit = prop_valid && choose_ok && !busy;

  // Read of the next cell, from the register that its return loads, so that
  // no path runs from a read's return to the next grant
  wire more;
  wire [CELL_W-1:0] commit_cell;
  assign more = ret_valid && !ret_eop;
  assign commit_cell = prop_cell;
  assign want = room && (commit || (busy && need));
  assign want_cell = busy ? next_cell : commit_cell;
  assign want_class = busy ? cur_class : prop_class;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      need <= 1'b0;
      cur_class <= {CLASS_W{1'b0}};
      pointer <= {CLASS_W{1'b0}};
    end else begin
      if (commit) begin
        busy <= 1'b1;
        need <= !grant;
        cur_class <= prop_class;
        if (prop_dwrr) pointer <= prop_class;
      end else if (last_return) begin
        busy <= 1'b0;
        need <= 1'b0;
      end else if (more) begin
        need <= 1'b1;
      end else if (grant) begin
        need <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (commit) next_cell <= commit_cell;
    else if (more) next_cell <= ret_next;
  end

  // Charge bytes read, refill, and clear the deficit of a class with no complete packet
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_deficit
      wire signed [DEFICIT_W-1:0] base;
      wire signed [DEFICIT_W-1:0] add;
      wire signed [DEFICIT_W-1:0] sub;

      assign base = held[c] ? deficit[c] : DEFICIT_ZERO;
      assign add = (refill && dwrr_cand[c]) ? $signed(
          {{(DEFICIT_W - QUANTUM_W) {1'b0}}, quantum[c*QUANTUM_W+:QUANTUM_W]}
      ) : DEFICIT_ZERO;
      assign sub = (ret_valid && (cur_class == c[CLASS_W-1:0])) ? $signed(
          {{(DEFICIT_W - BYTES_W) {1'b0}}, ret_bytes}
      ) : DEFICIT_ZERO;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) deficit[c] <= DEFICIT_ZERO;
        else deficit[c] <= base + add - sub;
      end
    end
  endgenerate

endmodule
