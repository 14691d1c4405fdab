// Receive buffer checker

module pal_rxbuf_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lk_flush,
    input logic        rc_acc_valid,
    input logic [ 3:0] rc_acc_slots,
    input logic [ 3:0] rc_acc_eop,
    input logic [ 1:0] part_count,
    input logic [ 2:0] hold_left,
    input logic        store_wr_valid,
    input logic        store_wr_ready,
    input logic        store_wr_fire,
    input logic [10:0] store_free_count,
    input logic        store_free_valid,
    input logic        queue_enq_valid,
    input logic        queue_deq_valid,
    input logic [ 2:0] queue_deq_class,
    input logic [31:0] queue_head_count,
    input logic [87:0] rb_used,
    input logic        rb_release_valid
);

  localparam int CELLS = 1024;
  localparam int ALLOC_W = 11;

  logic [4:0] acc_total;
  int         used_sum;

  assign acc_total = {3'b000, part_count} + {1'b0, rc_acc_slots};

  always_comb begin
    used_sum = 0;
    for (int c = 0; c < 8; c++) used_sum += int'(rb_used[c*ALLOC_W+:ALLOC_W]);
  end

  // Completed cells never wait for a free cell
  a_write_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) store_wr_valid |-> store_wr_ready);

  // A flit arrives only after the last one's cells are written
  a_flit_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_acc_valid && !lk_flush |-> hold_left == 3'd0 || (hold_left == 3'd1 && store_wr_fire));

  // Accepted flits carry slots and name only completing cells
  a_flit_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_acc_valid |-> rc_acc_slots != 4'd0 && (rc_acc_eop >> acc_total[4:2]) == 4'd0);

  // Held cells are in the store or waiting to be written
  a_used_matches_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_sum == int'(hold_left) + CELLS - int'(store_free_count));

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used_sum <= CELLS);

  // Release pulses follow the frees by one cycle
  a_release_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) rb_release_valid == $past(store_free_valid));

  // Nothing reaches the store or the queues in a flush cycle
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_flush |-> !store_wr_valid && !queue_enq_valid && !queue_deq_valid);

  // Dequeue only from a class with a cached cell
  a_deq_cached :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_deq_valid |-> queue_head_count[queue_deq_class*4+:4] != 4'd0);

  // Store fill is reached
  c_store_nearly_full :
  cover property (@(posedge clk) disable iff (!rst_n) store_free_count < 11'd16);

endmodule

bind pal_rxbuf pal_rxbuf_chk u_rxbuf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lk_flush        (lk_flush),
    .rc_acc_valid    (rc_acc_valid),
    .rc_acc_slots    (rc_acc_slots),
    .rc_acc_eop      (rc_acc_eop),
    .part_count      (part_count),
    .hold_left       (hold_left),
    .store_wr_valid  (store_wr_valid),
    .store_wr_ready  (store_wr_ready),
    .store_wr_fire   (store_wr_fire),
    .store_free_count(store_free_count),
    .store_free_valid(store_free_valid),
    .queue_enq_valid (queue_enq_valid),
    .queue_deq_valid (queue_deq_valid),
    .queue_deq_class (queue_deq_class),
    .queue_head_count(queue_head_count),
    .rb_used         (rb_used),
    .rb_release_valid(rb_release_valid)
);
