// Queue manager assertions

module pal_tm_qm_chk (
    input logic clk,
    input logic rst_n,
    input logic ti_enq_valid_s3,
    input logic [5:0] ti_enq_queue_s3,
    input logic [7:0] ti_enq_cells_s3,
    input logic [13:0] ti_enq_bytes_s3,
    input logic tb_rd0_valid,
    input logic [18:0] tb_rd0_side,
    input logic [6:0] tb_rd0_tag,
    input logic tb_rd1_valid,
    input logic [18:0] tb_rd1_side,
    input logic [6:0] tb_rd1_tag,
    input logic [63:0] tq_ready,
    input logic [63:0] tq_ready2
);

  // Shadow counts per queue
  int pkts[64];
  int cells[64];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < 64; q++) begin
        pkts[q] = 0;
        cells[q] = 0;
      end
    end else begin
      if (tb_rd0_valid) begin
        a_rd0_held : assert (cells[tb_rd0_tag[5:0]] > 0)
        else $error("pal_tm_qm: read return on empty queue %0d", tb_rd0_tag[5:0]);
        a_rd0_eop_held : assert (!tb_rd0_side[12] || pkts[tb_rd0_tag[5:0]] > 0)
        else $error("pal_tm_qm: last cell returned with no packet on queue %0d", tb_rd0_tag[5:0]);
        cells[tb_rd0_tag[5:0]]--;
        if (tb_rd0_side[12]) pkts[tb_rd0_tag[5:0]]--;
      end
      if (tb_rd1_valid) begin
        a_rd1_held : assert (cells[tb_rd1_tag[5:0]] > 0)
        else $error("pal_tm_qm: read return on empty queue %0d", tb_rd1_tag[5:0]);
        a_rd1_eop_held : assert (!tb_rd1_side[12] || pkts[tb_rd1_tag[5:0]] > 0)
        else $error("pal_tm_qm: last cell returned with no packet on queue %0d", tb_rd1_tag[5:0]);
        cells[tb_rd1_tag[5:0]]--;
        if (tb_rd1_side[12]) pkts[tb_rd1_tag[5:0]]--;
      end
      if (ti_enq_valid_s3) begin
        cells[ti_enq_queue_s3] += ti_enq_cells_s3;
        pkts[ti_enq_queue_s3]++;
      end
    end
  end

  // Packets of each queue in enqueue order, by cells and last-cell bytes
  int order_cells[64][$];
  int order_last[64][$];
  int leaving[64];
  int head_cells[64];
  int head_last[64];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < 64; q++) begin
        order_cells[q].delete();
        order_last[q].delete();
        leaving[q] <= 0;
      end
    end else begin
      if (tb_rd0_valid && tb_rd0_side[12]) begin
        void'(order_cells[tb_rd0_tag[5:0]].pop_front());
        void'(order_last[tb_rd0_tag[5:0]].pop_front());
      end
      if (tb_rd1_valid && tb_rd1_side[12]) begin
        void'(order_cells[tb_rd1_tag[5:0]].pop_front());
        void'(order_last[tb_rd1_tag[5:0]].pop_front());
      end
      if (ti_enq_valid_s3) begin
        order_cells[ti_enq_queue_s3].push_back(int'(ti_enq_cells_s3));
        order_last[ti_enq_queue_s3].push_back(int'((ti_enq_bytes_s3 - 14'd1) % 14'd64));
      end
      for (int q = 0; q < 64; q++) begin
        if ((tb_rd0_valid && tb_rd0_tag[5:0] == q) || (tb_rd1_valid && tb_rd1_tag[5:0] == q))
          leaving[q] <= ((tb_rd0_valid && tb_rd0_tag[5:0] == q && tb_rd0_side[12])
              || (tb_rd1_valid && tb_rd1_tag[5:0] == q && tb_rd1_side[12])) ? 0 : leaving[q] + 1;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < 64; q++) begin
      head_cells[q] = (order_cells[q].size() > 0) ? order_cells[q][0] : -1;
      head_last[q]  = (order_last[q].size() > 0) ? order_last[q][0] : -1;
    end
  end

  // A packet's last cell returns after as many cells as the queue's oldest
  // packet has, with that packet's last-cell bytes
  a_order0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_rd0_valid && tb_rd0_side[12] |-> leaving[tb_rd0_tag[5:0]] + 1 == head_cells[tb_rd0_tag[5:0]]
      && int'(tb_rd0_side[18:13]) == head_last[tb_rd0_tag[5:0]])
  else $error("pal_tm_qm: queue %0d packet left out of order", tb_rd0_tag[5:0]);

  a_order1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_rd1_valid && tb_rd1_side[12] |-> leaving[tb_rd1_tag[5:0]] + 1 == head_cells[tb_rd1_tag[5:0]]
      && int'(tb_rd1_side[18:13]) == head_last[tb_rd1_tag[5:0]])
  else $error("pal_tm_qm: queue %0d packet left out of order", tb_rd1_tag[5:0]);

  // Two returns of one cycle belong to two queues
  a_returns_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_rd0_valid && tb_rd1_valid |-> tb_rd0_tag[5:0] != tb_rd1_tag[5:0])
  else $error("pal_tm_qm: two returns on queue %0d", tb_rd0_tag[5:0]);

  // Walker reads never reach the queue manager
  a_port_reads_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tb_rd0_valid -> !tb_rd0_tag[6]) && (tb_rd1_valid -> !tb_rd1_tag[6]))
  else $error("pal_tm_qm: walker read returned to the queue manager");

  // An enqueued packet has between one and 144 cells and 1 to 9,216 bytes
  a_enq_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      ti_enq_valid_s3 |-> ti_enq_cells_s3 >= 1 && ti_enq_cells_s3 <= 144
      && ti_enq_bytes_s3 >= 1 && ti_enq_bytes_s3 <= 9216
      && (ti_enq_bytes_s3 + 63) / 64 == ti_enq_cells_s3)
  else $error("pal_tm_qm: enqueue of %0d cells and %0d bytes", ti_enq_cells_s3, ti_enq_bytes_s3);

  // The ready flags follow the packet counts
  generate
    for (genvar q = 0; q < 64; q++) begin : g_ready
      a_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          tq_ready[q] == (pkts[q] > 0) && tq_ready2[q] == (pkts[q] > 1))
      else $error("pal_tm_qm: ready flags of queue %0d disagree with %0d packets", q, pkts[q]);
    end
  endgenerate

endmodule

bind pal_tm_qm pal_tm_qm_chk u_pal_tm_qm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ti_enq_valid_s3(ti_enq_valid_s3),
    .ti_enq_queue_s3(ti_enq_queue_s3),
    .ti_enq_cells_s3(ti_enq_cells_s3),
    .ti_enq_bytes_s3(ti_enq_bytes_s3),
    .tb_rd0_valid   (tb_rd0_valid),
    .tb_rd0_side    (tb_rd0_side),
    .tb_rd0_tag     (tb_rd0_tag),
    .tb_rd1_valid   (tb_rd1_valid),
    .tb_rd1_side    (tb_rd1_side),
    .tb_rd1_tag     (tb_rd1_tag),
    .tq_ready       (tq_ready),
    .tq_ready2      (tq_ready2)
);
