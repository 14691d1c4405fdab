// Admission assertions

module pal_tm_adm_chk (
    input logic clk,
    input logic rst_n,
    input logic ti_adm_valid_s1,
    input logic ta_ans_valid_s2,
    input logic [1:0] ta_ans_s2,
    input logic tr_enable,
    input logic [7:0] tr_lossless,
    input logic [7:0] ta_xoff,
    input logic [12:0] ta_shared_used,
    input logic [12:0] tr_shared,
    // Internal state of admission
    input logic req_first_s2,
    input logic [5:0] req_queue_s2
);

  localparam logic [1:0] ANS_TAKE = 2'd0;
  localparam logic [1:0] ANS_DROP = 2'd1;
  localparam logic [1:0] ANS_CUT = 2'd2;

  // Exactly one answer a cycle after each request
  a_answer_timing :
  assert property (@(posedge clk) disable iff (!rst_n) ta_ans_valid_s2 == $past(ti_adm_valid_s1))
  else $error("pal_tm_adm: answer out of step with its request");

  a_answer_code :
  assert property (@(posedge clk) disable iff (!rst_n) ta_ans_valid_s2 |-> ta_ans_s2 != 2'd3)
  else $error("pal_tm_adm: answer code 3");

  // Drops only at first beats, and never of a lossless packet while enabled
  a_drop_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ta_ans_valid_s2 && ta_ans_s2 == ANS_DROP |-> req_first_s2)
  else $error("pal_tm_adm: drop of a later beat");

  a_lossless_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ta_ans_valid_s2 && tr_enable && tr_lossless[req_queue_s2[2:0]] |-> ta_ans_s2 != ANS_DROP)
  else $error("pal_tm_adm: lossless class %0d dropped", req_queue_s2[2:0]);

  // XOFF only for lossless classes
  a_xoff_lossless :
  assert property (@(posedge clk) disable iff (!rst_n) (ta_xoff & ~tr_lossless) == 8'd0)
  else $error("pal_tm_adm: XOFF %02h on a lossy class", ta_xoff);

  // The pool grows only below SHARED, as it was when the charge was decided
  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n, 2) && ta_shared_used > $past(ta_shared_used) |-> ta_shared_used <= $past(tr_shared, 2))
  else $error("pal_tm_adm: shared use %0d past SHARED %0d", ta_shared_used, $past(tr_shared, 2));

endmodule

bind pal_tm_adm pal_tm_adm_chk u_pal_tm_adm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ti_adm_valid_s1(ti_adm_valid_s1),
    .ta_ans_valid_s2(ta_ans_valid_s2),
    .ta_ans_s2      (ta_ans_s2),
    .tr_enable      (tr_enable),
    .tr_lossless    (tr_lossless),
    .ta_xoff        (ta_xoff),
    .ta_shared_used (ta_shared_used),
    .tr_shared      (tr_shared),
    .req_first_s2   (req_first_s2),
    .req_queue_s2   (req_queue_s2)
);
