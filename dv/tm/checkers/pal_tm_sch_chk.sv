// Scheduler and read engine assertions

module pal_tm_sch_chk (
    input logic clk,
    input logic rst_n,
    input logic ts_rd0_valid,
    input logic [11:0] ts_rd0_cell,
    input logic [6:0] ts_rd0_tag,
    input logic ts_rd1_valid,
    input logic [11:0] ts_rd1_cell,
    input logic [6:0] ts_rd1_tag,
    input logic ti_wr_bank_valid_s2,
    input logic [3:0] ti_wr_bank_s2,
    input logic [63:0] tq_ready,
    input logic tb_rd0_valid,
    input logic [6:0] tb_rd0_tag,
    input logic tb_rd1_valid,
    input logic [6:0] tb_rd1_tag
);

  // Reads go to two ports, away from the bank written with them
  a_port_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ts_rd0_valid -> !ts_rd0_tag[6]) && (ts_rd1_valid -> !ts_rd1_tag[6]))
  else $error("pal_tm_sch: read with the walker's tag");

  a_two_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_rd0_valid && ts_rd1_valid |-> ts_rd0_tag[5:3] != ts_rd1_tag[5:3])
  else $error("pal_tm_sch: two reads for port %0d", ts_rd0_tag[5:3]);

  a_read0_off_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_rd0_valid && $past(ti_wr_bank_valid_s2) |-> ts_rd0_cell[3:0] != $past(ti_wr_bank_s2))
  else $error("pal_tm_sch: read 0 on the bank named for the write");

  a_read1_off_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_rd1_valid && $past(ti_wr_bank_valid_s2) |-> ts_rd1_cell[3:0] != $past(ti_wr_bank_s2))
  else $error("pal_tm_sch: read 1 on the bank named for the write");

  // A port has one read in flight: track issue to return per port
  logic [7:0] in_flight;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= 8'd0;
    else begin
      for (int p = 0; p < 8; p++) begin
        if ((ts_rd0_valid && ts_rd0_tag[5:3] == p) || (ts_rd1_valid && ts_rd1_tag[5:3] == p))
          in_flight[p] <= 1'b1;
        else if ((tb_rd0_valid && tb_rd0_tag[5:3] == p) || (tb_rd1_valid && tb_rd1_tag[5:3] == p))
          in_flight[p] <= 1'b0;
      end
    end
  end

  a_one_read0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_rd0_valid |-> !in_flight[ts_rd0_tag[5:3]])
  else $error("pal_tm_sch: port %0d read while one is in flight", ts_rd0_tag[5:3]);

  a_one_read1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_rd1_valid |-> !in_flight[ts_rd1_tag[5:3]])
  else $error("pal_tm_sch: port %0d read while one is in flight", ts_rd1_tag[5:3]);

  // A read returns exactly two cycles after its request
  a_return0 :
  assert property (@(posedge clk) disable iff (!rst_n) ts_rd0_valid |-> ##2 tb_rd0_valid && tb_rd0_tag == $past(ts_rd0_tag, 2))
  else $error("pal_tm_sch: read 0 did not return in two cycles");

  a_return1 :
  assert property (@(posedge clk) disable iff (!rst_n) ts_rd1_valid |-> ##2 tb_rd1_valid && tb_rd1_tag == $past(ts_rd1_tag, 2))
  else $error("pal_tm_sch: read 1 did not return in two cycles");

endmodule

bind pal_tm_sch pal_tm_sch_chk u_pal_tm_sch_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ts_rd0_valid       (ts_rd0_valid),
    .ts_rd0_cell        (ts_rd0_cell),
    .ts_rd0_tag         (ts_rd0_tag),
    .ts_rd1_valid       (ts_rd1_valid),
    .ts_rd1_cell        (ts_rd1_cell),
    .ts_rd1_tag         (ts_rd1_tag),
    .ti_wr_bank_valid_s2(ti_wr_bank_valid_s2),
    .ti_wr_bank_s2      (ti_wr_bank_s2),
    .tq_ready           (tq_ready),
    .tb_rd0_valid       (tb_rd0_valid),
    .tb_rd0_tag         (tb_rd0_tag),
    .tb_rd1_valid       (tb_rd1_valid),
    .tb_rd1_tag         (tb_rd1_tag)
);
