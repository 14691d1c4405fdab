// Receive egress scheduler

module pal_rxbuf_egress (
    clk,
    rst_n,
    lk_flush,
    head_count,
    head_cell,
    head_eop,
    deq_valid,
    deq_class,
    rd_valid,
    rd_cell,
    rd_ready,
    rd_data,
    read_taken,
    read_class,
    free_valid,
    free_cell,
    rb_release_valid,
    rb_release_class,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tid,
    m_axis_tlast,
    m_axis_tuser,
    m_xoff
);

  `include "pal_params.vh"

  input wire clk;
  input wire rst_n;
  input wire lk_flush;
  input wire [PAL_CLASSES*PAL_HEAD_CNT_W-1:0] head_count;
  input wire [PAL_CLASSES*PAL_RX_CELL_W-1:0] head_cell;
  input wire [PAL_CLASSES-1:0] head_eop;
  output wire deq_valid;
  output wire [PAL_CLASS_W-1:0] deq_class;
  output wire rd_valid;
  output wire [PAL_RX_CELL_W-1:0] rd_cell;
  input wire rd_ready;
  input wire [PAL_CELL_BITS-1:0] rd_data;
  output wire read_taken;
  output wire [PAL_CLASS_W-1:0] read_class;
  output wire free_valid;
  output wire [PAL_RX_CELL_W-1:0] free_cell;
  output wire rb_release_valid;
  output wire [PAL_CLASS_W-1:0] rb_release_class;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [PAL_DATA_W-1:0] m_axis_tdata;
  output wire [PAL_CLASS_W-1:0] m_axis_tid;
  output wire m_axis_tlast;
  output wire m_axis_tuser;
  input wire [PAL_CLASSES-1:0] m_xoff;

  localparam CW = PAL_RX_CELL_W;
  localparam CNT_W = PAL_HEAD_CNT_W;
  localparam LAST_CLASS = PAL_CLASSES - 1;

  // Beats of one class past the scheduler, which bounds the beats that can
  // still leave after its XOFF is sampled. The limit covers the five cycles
  // from scheduling a beat to scheduling again in its place, so one class
  // alone runs at one beat per cycle.
  localparam CLASS_LIMIT = PAL_XOFF_BEATS;
  localparam FLIGHT_W = 3;

  // Beats past the scheduler in all. The output FIFO must hold every one of
  // them when TREADY stays low, and six cover the five-cycle loop at full rate.
  localparam OUT_DEPTH = 6;
  localparam OUT_ADDR_W = 3;
  localparam TOTAL_W = 3;
  localparam OUT_W = PAL_CELL_BITS + PAL_CLASS_W + 2;

  reg     [              PAL_CLASSES-1:0] xoff_s1;

  // Read request, and the entry behind it
  reg                                     req_valid;
  reg                                     req_abort;
  reg     [              PAL_CLASS_W-1:0] req_class;
  reg     [                       CW-1:0] req_cell;
  reg                                     req_eop;
  reg                                     back_valid;
  reg                                     back_abort;
  reg     [              PAL_CLASS_W-1:0] back_class;
  reg     [                       CW-1:0] back_cell;
  reg                                     back_eop;

  // Tags matching the store read latency
  reg     [            PAL_RX_RD_LAT-1:0] tag_valid;
  reg     [            PAL_RX_RD_LAT-1:0] tag_abort;
  reg     [            PAL_RX_RD_LAT-1:0] tag_eop;
  reg     [PAL_RX_RD_LAT*PAL_CLASS_W-1:0] tag_class;

  // Release
  reg                                     rel_valid;
  reg     [              PAL_CLASS_W-1:0] rel_class;

  // Scheduler state
  reg     [     PAL_CLASSES*FLIGHT_W-1:0] flight;
  reg     [                  TOTAL_W-1:0] flight_total;
  reg     [              PAL_CLASSES-1:0] room_q;
  reg                                     total_room_q;
  reg     [              PAL_CLASSES-1:0] pkt_open;
  reg     [              PAL_CLASSES-1:0] abort_pending;
  reg                                     turn_valid;
  reg     [              PAL_CLASS_W-1:0] turn_class;

  wire                                    req_fire;
  wire                                    req_take;
  wire                                    req_drop;
  wire                                    back_drop;
  wire                                    pop;
  reg     [              PAL_CLASSES-1:0] pop_class;
  reg     [     PAL_CLASSES*FLIGHT_W-1:0] flight_next;
  wire    [                  TOTAL_W-1:0] flight_total_next;
  reg     [              PAL_CLASSES-1:0] cell_req;
  reg     [              PAL_CLASSES-1:0] abort_req;
  wire                                    issue_ok;

  reg     [              PAL_CLASS_W-1:0] rr_last;
  reg     [              PAL_CLASSES-1:0] rr_after;
  wire    [            2*PAL_CLASSES-1:0] rr_req;
  wire                                    rr_advance;
  wire                                    abort_found;
  wire    [              PAL_CLASS_W-1:0] abort_class;
  wire    [              PAL_CLASS_W-1:0] rr_class;
  wire                                    rr_found;

  // The top bit of the pick only tells which half of the request vector won
  // verilator lint_off UNUSEDSIGNAL
  wire    [                PAL_CLASS_W:0] rr_index;
  // verilator lint_on UNUSEDSIGNAL

  wire                                    turn_go;

  reg                                     sched_valid;
  reg                                     sched_abort;
  reg     [              PAL_CLASS_W-1:0] sched_class;
  wire    [                       CW-1:0] sched_cell;
  wire                                    sched_eop;

  wire                                    beat_valid;
  wire    [                    OUT_W-1:0] beat_data;
  wire                                    out_in_valid;
  wire                                    out_valid;
  wire    [                    OUT_W-1:0] out_head;
  wire    [                    OUT_W-1:0] out_data;

  // The flight limits keep the output FIFO from filling, which the checker
  // confirms on these two
  // verilator lint_off UNUSEDSIGNAL
  wire                                    out_in_ready;
  wire    [                 OUT_ADDR_W:0] out_count;
  // verilator lint_on UNUSEDSIGNAL

  integer                                 c;

  // Sample XOFF
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) xoff_s1 <= {PAL_CLASSES{1'b0}};
    else xoff_s1 <= m_xoff;
  end

  // Read request outcome. Abort beats skip the store. A flush drops a request
  // that has not been taken, because its cell is cleared with the store.
  assign req_fire = req_valid & (req_abort | rd_ready);
  assign req_take = req_fire & ~lk_flush;
  assign req_drop = req_valid & lk_flush;
  assign back_drop = back_valid & lk_flush;
  assign rd_valid = req_valid & ~req_abort;
  assign rd_cell = req_cell;
  assign read_taken = req_take & ~req_abort;
  assign read_class = req_class;

  // Beats leaving the port. A beat frees its place at the next edge, which
  // keeps TREADY out of the scheduler and the queues.
  assign pop = m_axis_tvalid & m_axis_tready;

  always @(*) begin
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      pop_class[c] = pop & (m_axis_tid == c[PAL_CLASS_W-1:0]);
    end
  end

  // The entry behind the request lets the scheduler go on without waiting
  // for the store's rd_ready, which depends on the write steering.
  assign issue_ok = ~lk_flush & ~back_valid & total_room_q;

  // Requests per class. A class owing an abort beat never reaches the cell
  // choice, because its abort request wins whenever its cells could go.
  always @(*) begin
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      abort_req[c] = abort_pending[c] & ~xoff_s1[c] & room_q[c];
      cell_req[c]  = (head_count[c*CNT_W+:CNT_W] != {CNT_W{1'b0}}) & ~xoff_s1[c] & room_q[c];
    end
  end

  pal_ffs #(
      .N(PAL_CLASSES),
      .W(PAL_CLASS_W)
  ) u_abort_pick (
      .in   (abort_req),
      .found(abort_found),
      .index(abort_class)
  );

  // Pick round robin by one search over the classes after the last one
  // served, then over all classes. This keeps an arbiter's carry chain off
  // the path into the queue.
  always @(*) begin
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      rr_after[c] = c[PAL_CLASS_W-1:0] > rr_last;
    end
  end

  assign rr_req = {cell_req, cell_req & rr_after};

  pal_ffs #(
      .N(2 * PAL_CLASSES),
      .W(PAL_CLASS_W + 1)
  ) u_rr_pick (
      .in   (rr_req),
      .found(rr_found),
      .index(rr_index)
  );

  assign rr_class = rr_index[PAL_CLASS_W-1:0];

  // Abort beats first, then the class holding the turn, then round robin
  assign turn_go    = turn_valid & cell_req[turn_class];
  assign rr_advance = issue_ok & ~abort_found & ~turn_go & rr_found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_last <= LAST_CLASS[PAL_CLASS_W-1:0];
    else if (rr_advance) rr_last <= rr_class;
  end

  always @(*) begin
    sched_valid = 1'b0;
    sched_abort = 1'b0;
    sched_class = rr_class;
    if (issue_ok) begin
      if (abort_found) begin
        sched_valid = 1'b1;
        sched_abort = 1'b1;
        sched_class = abort_class;
      end else if (turn_go) begin
        sched_valid = 1'b1;
        sched_class = turn_class;
      end else if (rr_found) begin
        sched_valid = 1'b1;
      end
    end
  end

  assign sched_cell = head_cell[sched_class*CW+:CW];
  assign sched_eop  = head_eop[sched_class];
  assign deq_valid  = sched_valid & ~sched_abort;
  assign deq_class  = sched_class;

  // Load the read request, from the entry behind it first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_abort <= 1'b0;
      req_class <= {PAL_CLASS_W{1'b0}};
      req_cell  <= {CW{1'b0}};
      req_eop   <= 1'b0;
    end else if (lk_flush) begin
      req_valid <= 1'b0;
    end else if (req_valid && !req_fire) begin
      req_valid <= 1'b1;
    end else if (back_valid) begin
      req_valid <= 1'b1;
      req_abort <= back_abort;
      req_class <= back_class;
      req_cell  <= back_cell;
      req_eop   <= back_eop;
    end else if (sched_valid) begin
      req_valid <= 1'b1;
      req_abort <= sched_abort;
      req_class <= sched_class;
      req_cell  <= sched_cell;
      req_eop   <= sched_eop | sched_abort;
    end else begin
      req_valid <= 1'b0;
    end
  end

  // Park a scheduled cell while the request waits for the store
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid <= 1'b0;
      back_abort <= 1'b0;
      back_class <= {PAL_CLASS_W{1'b0}};
      back_cell  <= {CW{1'b0}};
      back_eop   <= 1'b0;
    end else if (lk_flush) begin
      back_valid <= 1'b0;
    end else if (back_valid) begin
      back_valid <= ~req_fire;
    end else if (sched_valid && req_valid && !req_fire) begin
      back_valid <= 1'b1;
      back_abort <= sched_abort;
      back_class <= sched_class;
      back_cell  <= sched_cell;
      back_eop   <= sched_eop | sched_abort;
    end
  end

  // Track turn, open packets and aborts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_valid    <= 1'b0;
      turn_class    <= {PAL_CLASS_W{1'b0}};
      pkt_open      <= {PAL_CLASSES{1'b0}};
      abort_pending <= {PAL_CLASSES{1'b0}};
    end else if (lk_flush) begin
      turn_valid <= 1'b0;
      pkt_open   <= {PAL_CLASSES{1'b0}};
      for (c = 0; c < PAL_CLASSES; c = c + 1) begin
        abort_pending[c] <= abort_pending[c] | pkt_open[c]
            | (req_valid & req_abort & (req_class == c[PAL_CLASS_W-1:0]))
            | (back_valid & back_abort & (back_class == c[PAL_CLASS_W-1:0]));
      end
    end else begin
      if (sched_valid && !sched_abort) begin
        turn_valid <= ~sched_eop;
        turn_class <= sched_class;
      end
      if (sched_valid && sched_abort) begin
        abort_pending[sched_class] <= 1'b0;
      end
      if (req_take && !req_abort) begin
        pkt_open[req_class] <= ~req_eop;
      end
    end
  end

  // Count beats past the scheduler
  always @(*) begin
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      flight_next[c*FLIGHT_W+:FLIGHT_W] = flight[c*FLIGHT_W+:FLIGHT_W]
          + {{(FLIGHT_W - 1) {1'b0}}, sched_valid && sched_class == c[PAL_CLASS_W-1:0]}
          - {{(FLIGHT_W - 1) {1'b0}}, pop_class[c]}
          - {{(FLIGHT_W - 1) {1'b0}}, req_drop && req_class == c[PAL_CLASS_W-1:0]}
          - {{(FLIGHT_W - 1) {1'b0}}, back_drop && back_class == c[PAL_CLASS_W-1:0]};
    end
  end

  assign flight_total_next = flight_total + {{(TOTAL_W - 1) {1'b0}}, sched_valid}
      - {{(TOTAL_W - 1) {1'b0}}, pop} - {{(TOTAL_W - 1) {1'b0}}, req_drop}
      - {{(TOTAL_W - 1) {1'b0}}, back_drop};

  // Register the room left with the counts, so that no compare sits between
  // the counters and the class choice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight       <= {(PAL_CLASSES * FLIGHT_W) {1'b0}};
      flight_total <= {TOTAL_W{1'b0}};
      room_q       <= {PAL_CLASSES{1'b1}};
      total_room_q <= 1'b1;
    end else begin
      flight       <= flight_next;
      flight_total <= flight_total_next;
      for (c = 0; c < PAL_CLASSES; c = c + 1) begin
        room_q[c] <= flight_next[c*FLIGHT_W+:FLIGHT_W] < CLASS_LIMIT;
      end
      total_room_q <= flight_total_next < OUT_DEPTH;
    end
  end

  // Follow the store's read latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= {PAL_RX_RD_LAT{1'b0}};
      tag_abort <= {PAL_RX_RD_LAT{1'b0}};
      tag_eop   <= {PAL_RX_RD_LAT{1'b0}};
      tag_class <= {(PAL_RX_RD_LAT * PAL_CLASS_W) {1'b0}};
    end else begin
      tag_valid <= {tag_valid[PAL_RX_RD_LAT-2:0], req_take};
      tag_abort <= {tag_abort[PAL_RX_RD_LAT-2:0], req_abort};
      tag_eop   <= {tag_eop[PAL_RX_RD_LAT-2:0], req_eop};
      tag_class <= {tag_class[(PAL_RX_RD_LAT-1)*PAL_CLASS_W-1:0], req_class};
    end
  end

  // Free the cell in the cycle its read is taken. The store offers it for a
  // write two cycles later, after the macro read, and a flit checked against
  // rb_used in the next cycle then still finds it.
  assign free_valid = read_taken;
  assign free_cell  = req_cell;

  // Release its credit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid <= 1'b0;
      rel_class <= {PAL_CLASS_W{1'b0}};
    end else begin
      rel_valid <= read_taken;
      if (read_taken) rel_class <= req_class;
    end
  end

  assign rb_release_valid = rel_valid;
  assign rb_release_class = rel_class;

  // Beat from the store
  assign beat_valid = tag_valid[PAL_RX_RD_LAT-1];
  assign beat_data = {
    tag_abort[PAL_RX_RD_LAT-1],
    tag_eop[PAL_RX_RD_LAT-1],
    tag_class[(PAL_RX_RD_LAT-1)*PAL_CLASS_W+:PAL_CLASS_W],
    tag_abort[PAL_RX_RD_LAT-1] ? {PAL_CELL_BITS{1'b0}} : rd_data
  };

  // Present the beat at once while the output FIFO is empty, and keep it in
  // the FIFO unless TREADY takes it in that cycle. The port is driven from
  // registers through one select, and TREADY only loads the FIFO and the
  // flight counters.
  assign out_in_valid = beat_valid & (out_valid | ~m_axis_tready);

  pal_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (out_in_valid),
      .in_ready (out_in_ready),
      .in_data  (beat_data),
      .out_valid(out_valid),
      .out_ready(m_axis_tready),
      .out_data (out_head),
      .count    (out_count)
  );

  assign m_axis_tvalid = out_valid | beat_valid;
  assign out_data      = out_valid ? out_head : beat_data;

  assign m_axis_tuser  = out_data[OUT_W-1];
  assign m_axis_tlast  = out_data[OUT_W-2];
  assign m_axis_tid    = out_data[PAL_CELL_BITS+:PAL_CLASS_W];
  assign m_axis_tdata  = out_data[PAL_CELL_BITS-1:0];

endmodule
