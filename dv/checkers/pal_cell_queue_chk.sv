// Cell queue checker

module pal_cell_queue_chk #(
    parameter int CELLS   = 2048,
    parameter int CELL_W  = 11,
    parameter int CLASSES = 8,
    parameter int CLASS_W = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            clear,
    input logic                            enq_valid,
    input logic [             CLASS_W-1:0] enq_class,
    input logic                            deq_valid,
    input logic [             CLASS_W-1:0] deq_class,
    input logic [                     2:0] deq_count,
    input logic [           CLASSES*4-1:0] head_count,
    input logic [CLASSES*(CELL_W+1)-1:0] q_len
);

  localparam int LEN_W = CELL_W + 1;

  logic [CLASSES-1:0] cache_over;
  logic [CLASSES-1:0] cache_beyond_len;
  logic               deq_beyond;
  int                 total;

  always_comb begin
    total = 0;
    for (int c = 0; c < CLASSES; c++) begin
      cache_over[c] = head_count[c*4+:4] > 4'd8;
      cache_beyond_len[c] = {8'd0, head_count[c*4+:4]} > q_len[c*LEN_W+:LEN_W];
      total += q_len[c*LEN_W+:LEN_W];
    end
    deq_beyond = deq_valid && (deq_count > head_count[deq_class*4+:4]);
  end

  a_deq_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |-> deq_count inside {[1 : 4]})
  else $error("pal_cell_queue: dequeue count %0d out of range", deq_count);

  a_deq_within_cache :
  assert property (@(posedge clk) disable iff (!rst_n) !deq_beyond)
  else $error("pal_cell_queue: dequeue of more cells than cached");

  a_cache_size :
  assert property (@(posedge clk) disable iff (!rst_n) cache_over == '0)
  else $error("pal_cell_queue: head cache above eight cells");

  a_cache_within_queue :
  assert property (@(posedge clk) disable iff (!rst_n) cache_beyond_len == '0)
  else $error("pal_cell_queue: head cache holds more cells than the queue");

  a_total_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) total <= CELLS)
  else $error("pal_cell_queue: queues hold %0d cells", total);

  genvar g;
  generate
    for (g = 0; g < CLASSES; g++) begin : g_len
      wire [LEN_W-1:0] len = q_len[g*LEN_W+:LEN_W];
      wire enq_here = enq_valid && enq_class == g;
      wire [2:0] deq_here = (deq_valid && deq_class == g) ? deq_count : 3'd0;

      logic [LEN_W-1:0] len_expect;
      logic             expect_valid;

      // Expected length from the last cycle's operations
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          expect_valid <= 1'b0;
          len_expect   <= '0;
        end else begin
          expect_valid <= 1'b1;
          len_expect   <= clear ? '0 : len + enq_here - deq_here;
        end
      end

      a_len_consistent :
      assert property (@(posedge clk) disable iff (!rst_n) expect_valid |-> len == len_expect)
      else $error("pal_cell_queue: class %0d length does not follow its enqueues and dequeues", g);
    end
  endgenerate

endmodule

bind pal_cell_queue pal_cell_queue_chk #(
    .CELLS  (CELLS),
    .CELL_W (CELL_W),
    .CLASSES(CLASSES),
    .CLASS_W(CLASS_W)
) u_pal_cell_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .enq_valid (enq_valid),
    .enq_class (enq_class),
    .deq_valid (deq_valid),
    .deq_class (deq_class),
    .deq_count (deq_count),
    .head_count(head_count),
    .q_len     (q_len)
);
