// Cell store checker

module pal_cell_store_chk #(
    parameter int CELLS      = 2048,
    parameter int CELL_W     = 11,
    parameter int BANKS      = 8,
    parameter int BANK_W     = 3,
    parameter int WRITE_WINS = 0,
    parameter int FREES      = 5
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    wr_valid,
    input logic                    wr_ready,
    input logic [      CELL_W-1:0] wr_cell,
    input logic                    rd_valid,
    input logic [      CELL_W-1:0] rd_cell,
    input logic                    rd_ready,
    input logic                    rd_data_valid,
    input logic [       FREES-1:0] free_valid,
    input logic [FREES*CELL_W-1:0] free_cell,
    input logic [        CELL_W:0] free_count
);

  localparam int ROW_W = CELL_W - BANK_W;

  // Shadow of the cells in use
  bit used[CELLS];
  int used_total;
  logic bad_free;
  logic dup_free;
  logic bad_alloc;
  int freeing;
  int freeing_q;

  wire wr_fire = wr_valid && wr_ready;
  wire rd_fire = rd_valid && rd_ready;
  wire same_bank = rd_valid && (wr_cell[CELL_W-1:ROW_W] == rd_cell[CELL_W-1:ROW_W]);

  always_comb begin
    bad_free = 1'b0;
    dup_free = 1'b0;
    freeing = 0;
    for (int f = 0; f < FREES; f++) begin
      if (free_valid[f]) begin
        freeing++;
        if (!used[free_cell[f*CELL_W+:CELL_W]]) bad_free = 1'b1;
        for (int h = 0; h < f; h++) begin
          if (free_valid[h] && free_cell[h*CELL_W+:CELL_W] == free_cell[f*CELL_W+:CELL_W])
            dup_free = 1'b1;
        end
      end
    end
    bad_alloc = wr_fire && used[wr_cell];
  end

  // Cells freed last cycle are counted in free_count but not yet offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) freeing_q <= 0;
    else freeing_q <= freeing;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      for (int i = 0; i < CELLS; i++) used[i] <= 1'b0;
      used_total <= 0;
    end else begin
      for (int f = 0; f < FREES; f++) if (free_valid[f]) used[free_cell[f*CELL_W+:CELL_W]] <= 1'b0;
      if (wr_fire) used[wr_cell] <= 1'b1;
      used_total <= used_total + int'(wr_fire) - freeing;
    end
  end

  // A read must find its cell still held, so freed data is never fetched
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> used[rd_cell])
  else $error("read of free cell %0d", rd_cell);

  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_free)
  else $error("pal_cell_store: free of a cell that is not in use");

  a_no_same_cycle_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_free)
  else $error("pal_cell_store: one cell freed twice in a cycle");

  a_no_used_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_alloc)
  else $error("pal_cell_store: allocation of a cell in use");

  a_free_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == CELLS - used_total)
  else $error("pal_cell_store: free_count %0d, cells in use %0d", free_count, used_total);

  a_ready_needs_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ready |-> int'(free_count) > freeing_q)
  else $error("pal_cell_store: write ready with no free cell");

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> ##3 rd_data_valid)
  else $error("pal_cell_store: read data not three cycles after the read");

  a_no_stray_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid |-> $past(rd_fire, 3))
  else $error("pal_cell_store: read data without a read");

  generate
    if (WRITE_WINS == 0) begin : g_read_wins
      a_read_always_ready :
      assert property (@(posedge clk) disable iff (!rst_n) rd_ready)
      else $error("pal_cell_store: transmit read refused");

      a_write_steered :
      assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> !same_bank)
      else $error("pal_cell_store: write placed in the bank being read");
    end else begin : g_write_wins
      a_write_ready_any :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_ready == (int'(free_count) > freeing_q))
      else $error("pal_cell_store: receive write refused with a free cell");

      a_read_yields :
      assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |-> wr_fire && same_bank)
      else $error("pal_cell_store: receive read refused without a bank conflict");

      a_read_conflict :
      assert property (@(posedge clk) disable iff (!rst_n) wr_fire && same_bank |-> !rd_ready)
      else $error("pal_cell_store: read and write in one bank");
    end
  endgenerate

endmodule

bind pal_cell_store pal_cell_store_chk #(
    .CELLS     (CELLS),
    .CELL_W    (CELL_W),
    .BANKS     (BANKS),
    .BANK_W    (BANK_W),
    .WRITE_WINS(WRITE_WINS),
    .FREES     (FREES)
) u_pal_cell_store_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_cell      (wr_cell),
    .rd_valid     (rd_valid),
    .rd_cell      (rd_cell),
    .rd_ready     (rd_ready),
    .rd_data_valid(rd_data_valid),
    .free_valid   (free_valid),
    .free_cell    (free_cell),
    .free_count   (free_count)
);
