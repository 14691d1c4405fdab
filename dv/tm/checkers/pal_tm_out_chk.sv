// Port output assertions

module pal_tm_out_chk (
    input logic clk,
    input logic rst_n,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic [7:0] m_axis_tkeep,
    input logic m_axis_tlast,
    input logic ret_valid,
    input logic issue,
    input logic [2:0] count,
    input logic in_flight,
    input logic room
);

  // A beat is held unchanged until it transfers
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata)
      && $stable(m_axis_tkeep) && $stable(m_axis_tlast))
  else $error("pal_tm_out: beat changed before it transferred");

  // No gap inside a packet
  logic in_frame;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_frame <= 1'b0;
    else if (m_axis_tvalid && m_axis_tready) in_frame <= !m_axis_tlast;
  end

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame |-> m_axis_tvalid)
  else $error("pal_tm_out: TVALID dropped inside a packet");

  // Keep is all ones but on a last beat, where it is contiguous from byte 0
  a_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> (m_axis_tlast ? (m_axis_tkeep != 0 && ((m_axis_tkeep & (m_axis_tkeep + 8'd1)) == 0))
      : m_axis_tkeep == 8'hFF))
  else $error("pal_tm_out: TKEEP %02h on a beat with TLAST %b", m_axis_tkeep, m_axis_tlast);

  // The FIFO never overflows and a port has one read in flight
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count + in_flight <= 4)
  else $error("pal_tm_out: %0d cells held and %0d in flight", count, in_flight);

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !in_flight || ret_valid)
  else $error("pal_tm_out: second read issued with one in flight");

  a_issue_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> $past(room))
  else $error("pal_tm_out: read issued without room");

  a_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> in_flight)
  else $error("pal_tm_out: return with no read in flight");

  // Nothing is offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("pal_tm_out: TVALID in reset");

endmodule

bind pal_tm_out_port pal_tm_out_chk u_pal_tm_out_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .ret_valid    (ret_valid),
    .issue        (issue),
    .count        (count),
    .in_flight    (in_flight),
    .room         (room)
);
