// Ingress assertions

module pal_tm_in_chk (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic ti_adm_valid_s1,
    input logic ta_ans_valid_s2,
    input logic ti_alloc_take_s2,
    input logic ti_wr_valid_s3,
    input logic ti_wr_release_s3,
    input logic ti_enq_valid_s3,
    input logic [7:0] ti_enq_cells_s3,
    input logic ti_cut_valid_s3,
    input logic [11:0] ti_cut_first_s3,
    input logic [11:0] ti_cut_last_s3,
    input logic [7:0] ti_cut_cells_s3,
    input logic ti_ev_take,
    input logic ti_ev_drop,
    input logic ti_ev_cut
);

  // Ready in every cycle after the first edge out of reset
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> s_axis_tready)
  else $error("pal_tm_in: TREADY low out of reset");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("pal_tm_in: TREADY in reset");

  // Every request is answered in the next cycle
  a_answered :
  assert property (@(posedge clk) disable iff (!rst_n) ti_adm_valid_s1 |=> ta_ans_valid_s2)
  else $error("pal_tm_in: request without an answer");

  // A take writes its cell a cycle later, and only a take writes
  a_take_writes :
  assert property (@(posedge clk) disable iff (!rst_n) ti_alloc_take_s2 |=> ti_wr_valid_s3)
  else $error("pal_tm_in: take without a write");

  a_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ti_wr_valid_s3 |-> $past(ti_alloc_take_s2))
  else $error("pal_tm_in: write without a take");

  // An enqueue comes with its last cell's write
  a_enq_writes :
  assert property (@(posedge clk) disable iff (!rst_n) ti_enq_valid_s3 |-> ti_wr_valid_s3)
  else $error("pal_tm_in: enqueue without a write");

  a_enq_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      ti_enq_valid_s3 |-> (ti_enq_cells_s3 == 8'd1) == !ti_wr_release_s3)
  else $error("pal_tm_in: enqueue of %0d cells with release %b", ti_enq_cells_s3, ti_wr_release_s3);

  // A cut writes nothing and hands over a chain that ends in its next cell
  a_cut_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) ti_cut_valid_s3 |-> !ti_wr_valid_s3)
  else $error("pal_tm_in: cut beat wrote a cell");

  a_cut_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      ti_cut_valid_s3 |-> ti_cut_cells_s3 >= 8'd1 && ti_cut_cells_s3 <= 8'd144
      && ((ti_cut_cells_s3 == 8'd1) == (ti_cut_first_s3 == ti_cut_last_s3)))
  else $error("pal_tm_in: cut chain of %0d cells", ti_cut_cells_s3);

  // One packet event per beat
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({ti_ev_take, ti_ev_drop, ti_ev_cut}))
  else $error("pal_tm_in: several packet events at once");

endmodule

bind pal_tm_in pal_tm_in_chk u_pal_tm_in_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .ti_adm_valid_s1 (ti_adm_valid_s1),
    .ta_ans_valid_s2 (ta_ans_valid_s2),
    .ti_alloc_take_s2(ti_alloc_take_s2),
    .ti_wr_valid_s3  (ti_wr_valid_s3),
    .ti_wr_release_s3(ti_wr_release_s3),
    .ti_enq_valid_s3 (ti_enq_valid_s3),
    .ti_enq_cells_s3 (ti_enq_cells_s3),
    .ti_cut_valid_s3 (ti_cut_valid_s3),
    .ti_cut_first_s3 (ti_cut_first_s3),
    .ti_cut_last_s3  (ti_cut_last_s3),
    .ti_cut_cells_s3 (ti_cut_cells_s3),
    .ti_ev_take      (ti_ev_take),
    .ti_ev_drop      (ti_ev_drop),
    .ti_ev_cut       (ti_ev_cut)
);
