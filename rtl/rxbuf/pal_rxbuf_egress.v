// Receive egress scheduler

module pal_rxbuf_egress (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lk_flush,
    input  wire [ 31:0] head_count,
    input  wire [ 79:0] head_cell,
    input  wire [  7:0] head_eop,
    output wire         deq_valid,
    output wire [  2:0] deq_class,
    output wire         rd_valid,
    output wire [  9:0] rd_cell,
    input  wire         rd_ready,
    input  wire [511:0] rd_data,
    output wire         read_taken,
    output wire [  2:0] read_class,
    output wire         free_valid,
    output wire [  9:0] free_cell,
    output wire         rb_release_valid,
    output wire [  2:0] rb_release_class,
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire [511:0] m_axis_tdata,
    output wire [  2:0] m_axis_tid,
    output wire         m_axis_tlast,
    output wire         m_axis_tuser,
    input  wire [  7:0] m_xoff
);

  `include "pal_params.vh"

  localparam CW = PAL_RX_CELL_W;
  localparam CNT_W = PAL_HEAD_CNT_W;

  // Beats of one class past the scheduler, which bounds the beats that can
  // still leave after its XOFF is sampled
  localparam CLASS_LIMIT = 3;
  localparam FLIGHT_W = 2;

  // Beats past the scheduler in all. The output FIFO must hold every one of
  // them when TREADY stays low, and six cover the five-cycle loop at full rate.
  localparam OUT_DEPTH = 6;
  localparam OUT_ADDR_W = 3;
  localparam TOTAL_W = 3;
  localparam OUT_W = PAL_CELL_BITS + PAL_CLASS_W + 2;

  reg     [              PAL_CLASSES-1:0] xoff_s1;

  // Read request, one entry
  reg                                     req_valid;
  reg                                     req_abort;
  reg     [              PAL_CLASS_W-1:0] req_class;
  reg     [                       CW-1:0] req_cell;
  reg                                     req_eop;

  // Tags matching the store read latency
  reg     [            PAL_TX_RD_LAT-1:0] tag_valid;
  reg     [            PAL_TX_RD_LAT-1:0] tag_abort;
  reg     [            PAL_TX_RD_LAT-1:0] tag_eop;
  reg     [PAL_TX_RD_LAT*PAL_CLASS_W-1:0] tag_class;

  // Release and free
  reg                                     rel_valid;
  reg     [              PAL_CLASS_W-1:0] rel_class;
  reg     [                       CW-1:0] rel_cell;

  // Scheduler state
  reg     [     PAL_CLASSES*FLIGHT_W-1:0] flight;
  reg     [                  TOTAL_W-1:0] flight_total;
  reg     [              PAL_CLASSES-1:0] pkt_open;
  reg     [              PAL_CLASSES-1:0] abort_pending;
  reg                                     turn_valid;
  reg     [              PAL_CLASS_W-1:0] turn_class;

  wire                                    req_fire;
  wire                                    req_take;
  wire                                    req_drop;
  wire                                    pop;
  reg     [              PAL_CLASSES-1:0] pop_class;
  reg     [              PAL_CLASSES-1:0] room;
  wire                                    total_room;
  reg     [              PAL_CLASSES-1:0] cell_req;
  reg     [              PAL_CLASSES-1:0] abort_req;
  wire                                    issue_ok;

  wire    [              PAL_CLASSES-1:0] rr_grant;
  wire                                    rr_valid;
  wire                                    rr_advance;
  wire                                    abort_found;
  wire    [              PAL_CLASS_W-1:0] abort_class;
  wire    [              PAL_CLASS_W-1:0] rr_class;
  wire                                    rr_found;
  wire                                    turn_go;

  reg                                     sched_valid;
  reg                                     sched_abort;
  reg     [              PAL_CLASS_W-1:0] sched_class;
  wire    [                       CW-1:0] sched_cell;
  wire                                    sched_eop;

  wire                                    out_in_valid;
  wire    [                    OUT_W-1:0] out_in_data;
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
  assign rd_valid = req_valid & ~req_abort;
  assign rd_cell = req_cell;
  assign read_taken = req_take & ~req_abort;
  assign read_class = req_class;

  // Room per class and in all, counting the beat leaving this cycle
  assign pop = m_axis_tvalid & m_axis_tready;

  always @(*) begin
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      pop_class[c] = pop & (m_axis_tid == c[PAL_CLASS_W-1:0]);
      room[c] = (flight[c*FLIGHT_W+:FLIGHT_W] < CLASS_LIMIT) | pop_class[c];
    end
  end

  assign total_room = (flight_total < OUT_DEPTH) | pop;
  assign issue_ok   = ~lk_flush & (~req_valid | req_fire) & total_room;

  // Requests per class. A class owing an abort beat never reaches the cell
  // choice, because its abort request wins whenever its cells could go.
  always @(*) begin
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      abort_req[c] = abort_pending[c] & ~xoff_s1[c] & room[c];
      cell_req[c]  = (head_count[c*CNT_W+:CNT_W] != {CNT_W{1'b0}}) & ~xoff_s1[c] & room[c];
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

  pal_rr_arb #(
      .N(PAL_CLASSES)
  ) u_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (cell_req),
      .advance    (rr_advance),
      .grant      (rr_grant),
      .grant_valid(rr_valid)
  );

  pal_ffs #(
      .N(PAL_CLASSES),
      .W(PAL_CLASS_W)
  ) u_rr_index (
      .in   (rr_grant),
      .found(rr_found),
      .index(rr_class)
  );

  // Abort beats first, then the class holding the turn, then round robin
  assign turn_go    = turn_valid & cell_req[turn_class];
  assign rr_advance = issue_ok & ~abort_found & ~turn_go & rr_valid;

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

  // Load the read request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_abort <= 1'b0;
      req_class <= {PAL_CLASS_W{1'b0}};
      req_cell  <= {CW{1'b0}};
      req_eop   <= 1'b0;
    end else if (lk_flush) begin
      req_valid <= 1'b0;
    end else if (sched_valid) begin
      req_valid <= 1'b1;
      req_abort <= sched_abort;
      req_class <= sched_class;
      req_cell  <= sched_cell;
      req_eop   <= sched_eop | sched_abort;
    end else if (req_fire) begin
      req_valid <= 1'b0;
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
            | (req_valid & req_abort & (req_class == c[PAL_CLASS_W-1:0]));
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
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight       <= {(PAL_CLASSES * FLIGHT_W) {1'b0}};
      flight_total <= {TOTAL_W{1'b0}};
    end else begin
      for (c = 0; c < PAL_CLASSES; c = c + 1) begin
        flight[c*FLIGHT_W+:FLIGHT_W] <= flight[c*FLIGHT_W+:FLIGHT_W]
            + ((sched_valid && sched_class == c[PAL_CLASS_W-1:0]) ? 2'd1 : 2'd0)
            - (pop_class[c] ? 2'd1 : 2'd0)
            - ((req_drop && req_class == c[PAL_CLASS_W-1:0]) ? 2'd1 : 2'd0);
      end
      flight_total <= flight_total + {2'b00, sched_valid} - {2'b00, pop} - {2'b00, req_drop};
    end
  end

  // Follow the store's read latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= {PAL_TX_RD_LAT{1'b0}};
      tag_abort <= {PAL_TX_RD_LAT{1'b0}};
      tag_eop   <= {PAL_TX_RD_LAT{1'b0}};
      tag_class <= {(PAL_TX_RD_LAT * PAL_CLASS_W) {1'b0}};
    end else begin
      tag_valid <= {tag_valid[PAL_TX_RD_LAT-2:0], req_take};
      tag_abort <= {tag_abort[PAL_TX_RD_LAT-2:0], req_abort};
      tag_eop   <= {tag_eop[PAL_TX_RD_LAT-2:0], req_eop};
      tag_class <= {tag_class[(PAL_TX_RD_LAT-1)*PAL_CLASS_W-1:0], req_class};
    end
  end

  // Free the cell read and release its credit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid <= 1'b0;
      rel_class <= {PAL_CLASS_W{1'b0}};
      rel_cell  <= {CW{1'b0}};
    end else begin
      rel_valid <= read_taken;
      if (read_taken) begin
        rel_class <= req_class;
        rel_cell  <= req_cell;
      end
    end
  end

  assign free_valid = rel_valid;
  assign free_cell = rel_cell;
  assign rb_release_valid = rel_valid;
  assign rb_release_class = rel_class;

  // Output FIFO
  assign out_in_valid = tag_valid[PAL_TX_RD_LAT-1];
  assign out_in_data = {
    tag_abort[PAL_TX_RD_LAT-1],
    tag_eop[PAL_TX_RD_LAT-1],
    tag_class[(PAL_TX_RD_LAT-1)*PAL_CLASS_W+:PAL_CLASS_W],
    tag_abort[PAL_TX_RD_LAT-1] ? {PAL_CELL_BITS{1'b0}} : rd_data
  };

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
      .in_data  (out_in_data),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign m_axis_tuser = out_data[OUT_W-1];
  assign m_axis_tlast = out_data[OUT_W-2];
  assign m_axis_tid   = out_data[PAL_CELL_BITS+:PAL_CLASS_W];
  assign m_axis_tdata = out_data[PAL_CELL_BITS-1:0];

endmodule
