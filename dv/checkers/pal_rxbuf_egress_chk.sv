// Receive egress checker

module pal_rxbuf_egress_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         lk_flush,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [511:0] m_axis_tdata,
    input logic [  2:0] m_axis_tid,
    input logic         m_axis_tlast,
    input logic         m_axis_tuser,
    input logic [  7:0] m_xoff,
    input logic         rd_valid,
    input logic [  9:0] rd_cell,
    input logic         rd_ready,
    input logic         req_valid,
    input logic         req_abort,
    input logic [  2:0] req_class,
    input logic         back_valid,
    input logic [  2:0] tag_valid,
    input logic         out_in_valid,
    input logic         out_in_ready,
    input logic [  3:0] out_count,
    input logic [ 23:0] flight,
    input logic [  2:0] flight_total,
    input logic [  7:0] room_q,
    input logic         total_room_q,
    input logic [  7:0] pkt_open,
    input logic [  7:0] abort_pending,
    input logic         sched_valid,
    input logic         sched_abort,
    input logic [  2:0] sched_class
);

  localparam int CLASS_LIMIT = 5;
  localparam int FLIGHT_W = 3;
  localparam int OUT_DEPTH = 6;

  int         follow      [8];
  logic [7:0] xoff_q;
  logic       flight_over;
  logic [7:0] room_want;

  // Egress beats hold until taken
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tid
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  // Abort beats are empty packet ends
  a_abort_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser |-> m_axis_tlast && m_axis_tdata == '0);

  // A refused read is retried unchanged
  a_read_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready && !lk_flush |=> rd_valid && $stable(
      rd_cell
  ));

  // The output FIFO never overflows
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_in_valid |-> out_in_ready);

  // Flight counts match the pipeline
  a_flight_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(flight_total) == int'(req_valid) + int'(back_valid) + $countones(
      tag_valid
  ) + int'(out_count));

  // The entry behind the request fills only while the request waits
  a_back_behind :
  assert property (@(posedge clk) disable iff (!rst_n) back_valid |-> req_valid);

  always_comb begin
    flight_over = 1'b0;
    for (int c = 0; c < 8; c++) begin
      if (int'(flight[c*FLIGHT_W+:FLIGHT_W]) > CLASS_LIMIT) flight_over = 1'b1;
      room_want[c] = int'(flight[c*FLIGHT_W+:FLIGHT_W]) < CLASS_LIMIT;
    end
  end

  a_flight_limits :
  assert property (@(posedge clk) disable iff (!rst_n) flight_total <= OUT_DEPTH && !flight_over);

  // The registered room follows the counts
  a_room_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      room_q == room_want && total_room_q == (int'(flight_total) < OUT_DEPTH));

  // A class waiting for its abort beat has no open packet and gets no cell
  a_abort_closed :
  assert property (@(posedge clk) disable iff (!rst_n) (abort_pending & pkt_open) == 8'd0);

  a_abort_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_valid && !sched_abort |-> !abort_pending[sched_class]);

  // Nothing new for a class whose XOFF was sampled high
  a_xoff_sched :
  assert property (@(posedge clk) disable iff (!rst_n) sched_valid |-> !xoff_q[sched_class]);

  // At most five beats of a class follow its sampled XOFF
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xoff_q <= '0;
      for (int c = 0; c < 8; c++) follow[c] <= 0;
    end else begin
      xoff_q <= m_xoff;
      for (int c = 0; c < 8; c++) begin
        if (!xoff_q[c]) follow[c] <= 0;
        else if (m_axis_tvalid && m_axis_tready && m_axis_tid == c[2:0]) follow[c] <= follow[c] + 1;
      end
    end
  end

  for (genvar c = 0; c < 8; c++) begin : g_follow
    a_xoff_follow :
    assert property (@(posedge clk) disable iff (!rst_n) follow[c] <= CLASS_LIMIT);
  end

  c_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready);

  c_back_used :
  cover property (@(posedge clk) disable iff (!rst_n) back_valid);

  c_abort_sent :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tready && m_axis_tuser);

  // One class fills its whole share of the pipeline
  for (genvar c = 0; c < 8; c++) begin : g_full
    c_class_full :
    cover property (@(posedge clk) disable iff (!rst_n) int'(flight[c*FLIGHT_W+:FLIGHT_W]) == CLASS_LIMIT);
  end

endmodule

bind pal_rxbuf_egress pal_rxbuf_egress_chk u_egress_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lk_flush     (lk_flush),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tid   (m_axis_tid),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .m_xoff       (m_xoff),
    .rd_valid     (rd_valid),
    .rd_cell      (rd_cell),
    .rd_ready     (rd_ready),
    .req_valid    (req_valid),
    .req_abort    (req_abort),
    .req_class    (req_class),
    .back_valid   (back_valid),
    .tag_valid    (tag_valid),
    .out_in_valid (out_in_valid),
    .out_in_ready (out_in_ready),
    .out_count    (out_count),
    .flight       (flight),
    .flight_total (flight_total),
    .room_q       (room_q),
    .total_room_q (total_room_q),
    .pkt_open     (pkt_open),
    .abort_pending(abort_pending),
    .sched_valid  (sched_valid),
    .sched_abort  (sched_abort),
    .sched_class  (sched_class)
);
