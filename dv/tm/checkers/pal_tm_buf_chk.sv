// Cell buffer assertions

module pal_tm_buf_chk (
    input logic clk,
    input logic rst_n,
    input logic ti_alloc_take_s2,
    input logic ti_wr_valid_s3,
    input logic [11:0] ti_wr_cell_s3,
    input logic ts_rd0_valid,
    input logic [11:0] ts_rd0_cell,
    input logic ts_rd1_valid,
    input logic [11:0] ts_rd1_cell,
    input logic tb_alloc_valid,
    input logic [11:0] tb_alloc_cell,
    input logic tb_free0_valid,
    input logic tb_free1_valid,
    input logic tb_free2_valid,
    input logic [12:0] tb_free_cells,
    // Internal state of the buffer
    input logic walk_valid,
    input logic [11:0] walk_cell,
    input logic chain_push,
    input logic chain_ready,
    input logic [11:0] free_cell0,
    input logic [11:0] free_cell1,
    input logic [11:0] free_cell2
);

  localparam int CELLS = 4096;
  localparam int QUEUES = 64;

  function automatic logic [3:0] bank(input logic [11:0] number);
    return number[3:0];
  endfunction

  // Reads never meet each other or the write on one bank
  a_reads_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_rd0_valid && ts_rd1_valid |-> bank(ts_rd0_cell) != bank(ts_rd1_cell))
  else $error("pal_tm_buf: two reads on bank %0d", bank(ts_rd0_cell));

  a_read0_off_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_rd0_valid && ti_wr_valid_s3 |-> bank(ts_rd0_cell) != bank(ti_wr_cell_s3))
  else $error("pal_tm_buf: read 0 meets the write on bank %0d", bank(ts_rd0_cell));

  a_read1_off_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_rd1_valid && ti_wr_valid_s3 |-> bank(ts_rd1_cell) != bank(ti_wr_cell_s3))
  else $error("pal_tm_buf: read 1 meets the write on bank %0d", bank(ts_rd1_cell));

  a_walk_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid |-> !(ts_rd0_valid && ts_rd1_valid)
      && !(ts_rd0_valid && bank(ts_rd0_cell) == bank(walk_cell))
      && !(ts_rd1_valid && bank(ts_rd1_cell) == bank(walk_cell))
      && !(ti_wr_valid_s3 && bank(ti_wr_cell_s3) == bank(walk_cell)))
  else $error("pal_tm_buf: walker read meets another access on bank %0d", bank(walk_cell));

  // A take needs an offered cell, and a cut chain always finds room
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) ti_alloc_take_s2 |-> tb_alloc_valid)
  else $error("pal_tm_buf: take without an offered cell");

  a_chain_room :
  assert property (@(posedge clk) disable iff (!rst_n) chain_push |-> chain_ready)
  else $error("pal_tm_buf: discard walker chain FIFO overflow");

  // Shadow of cell ownership: a cell is taken only while free and freed only while in use
  bit in_use[CELLS];
  int used;

  initial begin
    for (int c = 0; c < CELLS; c++) in_use[c] = (c < QUEUES);
    used = QUEUES;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CELLS; c++) in_use[c] = (c < QUEUES);
      used = QUEUES;
    end else begin
      if (tb_free0_valid) begin
        a_free0_used : assert (in_use[free_cell0])
        else $error("pal_tm_buf: cell %0h freed twice", free_cell0);
        in_use[free_cell0] = 1'b0;
        used--;
      end
      if (tb_free1_valid) begin
        a_free1_used : assert (in_use[free_cell1])
        else $error("pal_tm_buf: cell %0h freed twice", free_cell1);
        in_use[free_cell1] = 1'b0;
        used--;
      end
      if (tb_free2_valid) begin
        a_free2_used : assert (in_use[free_cell2])
        else $error("pal_tm_buf: cell %0h freed twice", free_cell2);
        in_use[free_cell2] = 1'b0;
        used--;
      end
      if (ti_alloc_take_s2 && tb_alloc_valid) begin
        a_take_free : assert (!in_use[tb_alloc_cell])
        else $error("pal_tm_buf: cell %0h taken while in use", tb_alloc_cell);
        in_use[tb_alloc_cell] = 1'b1;
        used++;
      end
    end
  end

  // The free count matches the shadow, one cycle behind the frees
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) tb_free_cells == CELLS - used)
  else $error("pal_tm_buf: free count %0d, shadow %0d", tb_free_cells, CELLS - used);

endmodule

bind pal_tm_buf pal_tm_buf_chk u_pal_tm_buf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ti_alloc_take_s2(ti_alloc_take_s2),
    .ti_wr_valid_s3  (ti_wr_valid_s3),
    .ti_wr_cell_s3   (ti_wr_cell_s3),
    .ts_rd0_valid    (ts_rd0_valid),
    .ts_rd0_cell     (ts_rd0_cell),
    .ts_rd1_valid    (ts_rd1_valid),
    .ts_rd1_cell     (ts_rd1_cell),
    .tb_alloc_valid  (tb_alloc_valid),
    .tb_alloc_cell   (tb_alloc_cell),
    .tb_free0_valid  (tb_free0_valid),
    .tb_free1_valid  (tb_free1_valid),
    .tb_free2_valid  (tb_free2_valid),
    .tb_free_cells   (tb_free_cells),
    .walk_valid      (walk_valid),
    .walk_cell       (walk_cell),
    .chain_push      (u_walk.chain_push),
    .chain_ready     (u_walk.chain_ready),
    .free_cell0      (ret_cell_s2[11:0]),
    .free_cell1      (ret_cell_s2[23:12]),
    .free_cell2      (last_free_cell)
);
