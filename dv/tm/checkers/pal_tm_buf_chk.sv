// Cell buffer assertions

module pal_tm_buf_chk (
    input logic clk,
    input logic rst_n,
    input logic ti_alloc_take_s2,
    input logic ti_wr_valid_s3,
    input logic [11:0] ti_wr_cell_s3,
    input logic [18:0] ti_wr_side_s3,
    input logic ti_wr_release_s3,
    input logic ti_enq_valid_s3,
    input logic [11:0] ti_enq_head_s3,
    input logic ti_cut_valid_s3,
    input logic [11:0] ti_cut_last_s3,
    input logic ts_rd0_valid,
    input logic [11:0] ts_rd0_cell,
    input logic ts_rd1_valid,
    input logic [11:0] ts_rd1_cell,
    input logic tb_alloc_valid,
    input logic [11:0] tb_alloc_cell,
    input logic tb_rd0_valid,
    input logic [18:0] tb_rd0_side,
    input logic tb_rd1_valid,
    input logic [18:0] tb_rd1_side,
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
    input logic [11:0] free_cell2,
    input logic [1:0] free_walk,
    input logic [16*7-1:0] reserved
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

  // Owner of every cell, from the buffer's own ports. A cut's written cells
  // are known here only once the walker reads them.
  typedef enum logic [2:0] {
    OWN_FREE,
    OWN_RESERVED,
    OWN_WRITTEN,
    OWN_READING,
    OWN_RETURNING
  } owner_t;

  owner_t owner[CELLS];
  logic [18:0] side[CELLS];
  int reserved_in[16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CELLS; c++) owner[c] <= (c < QUEUES) ? OWN_RESERVED : OWN_FREE;
      for (int b = 0; b < 16; b++) reserved_in[b] <= QUEUES / 16;
    end else begin
      automatic int count[16];
      for (int b = 0; b < 16; b++) count[b] = reserved_in[b];
      if (ti_alloc_take_s2 && tb_alloc_valid) begin
        owner[tb_alloc_cell] <= OWN_RESERVED;
        count[bank(tb_alloc_cell)]++;
      end
      if (ti_wr_valid_s3 && ti_wr_release_s3) begin
        owner[ti_wr_cell_s3] <= OWN_WRITTEN;
        count[bank(ti_wr_cell_s3)]--;
      end
      if (ti_enq_valid_s3) begin
        owner[ti_enq_head_s3] <= OWN_WRITTEN;
        count[bank(ti_enq_head_s3)]--;
      end
      if (ti_cut_valid_s3) begin
        owner[ti_cut_last_s3] <= OWN_RETURNING;
        count[bank(ti_cut_last_s3)]--;
      end
      if (ts_rd0_valid) owner[ts_rd0_cell] <= OWN_READING;
      if (ts_rd1_valid) owner[ts_rd1_cell] <= OWN_READING;
      if (walk_valid) owner[walk_cell] <= OWN_RETURNING;
      if (tb_free0_valid) owner[free_cell0] <= OWN_FREE;
      if (tb_free1_valid) owner[free_cell1] <= OWN_FREE;
      if (tb_free2_valid) owner[free_cell2] <= OWN_FREE;
      for (int b = 0; b < 16; b++) reserved_in[b] <= count[b];
    end
  end

  always @(posedge clk) begin
    if (ti_wr_valid_s3) side[ti_wr_cell_s3] <= ti_wr_side_s3;
  end

  // Every cell moves free, reserved, written, read, free: a take finds a
  // free cell, a write or a release a reserved one, a read a written one
  a_own_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      ti_alloc_take_s2 && tb_alloc_valid |-> owner[tb_alloc_cell] == OWN_FREE)
  else $error("pal_tm_buf: cell %0h taken while not free", tb_alloc_cell);

  a_own_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ti_wr_valid_s3 |-> owner[ti_wr_cell_s3] == OWN_RESERVED)
  else $error("pal_tm_buf: cell %0h written while not reserved", ti_wr_cell_s3);

  a_own_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n)
      ti_enq_valid_s3 |-> owner[ti_enq_head_s3] == OWN_RESERVED)
  else $error("pal_tm_buf: enqueued head %0h was not reserved", ti_enq_head_s3);

  a_own_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      ti_cut_valid_s3 |-> owner[ti_cut_last_s3] == OWN_RESERVED)
  else $error("pal_tm_buf: cut last cell %0h was not reserved", ti_cut_last_s3);

  // A head may be read in the cycle of its own enqueue
  a_own_read0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_rd0_valid |-> owner[ts_rd0_cell] == OWN_WRITTEN
      || (ti_enq_valid_s3 && ti_enq_head_s3 == ts_rd0_cell))
  else $error("pal_tm_buf: read of cell %0h, which is not written (owner %0d)", ts_rd0_cell, owner[ts_rd0_cell]);

  a_own_read1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_rd1_valid |-> owner[ts_rd1_cell] == OWN_WRITTEN
      || (ti_enq_valid_s3 && ti_enq_head_s3 == ts_rd1_cell))
  else $error("pal_tm_buf: read of cell %0h, which is not written (owner %0d)", ts_rd1_cell, owner[ts_rd1_cell]);

  a_own_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid |-> owner[walk_cell] == OWN_WRITTEN)
  else $error("pal_tm_buf: walker read of cell %0h, which is not written", walk_cell);

  // A return frees its own read, the walker its own cells
  a_own_free0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_free0_valid |-> owner[free_cell0] == (free_walk[0] ? OWN_RETURNING : OWN_READING))
  else $error("pal_tm_buf: cell %0h freed from the wrong owner", free_cell0);

  a_own_free1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_free1_valid |-> owner[free_cell1] == (free_walk[1] ? OWN_RETURNING : OWN_READING))
  else $error("pal_tm_buf: cell %0h freed from the wrong owner", free_cell1);

  a_own_free2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_free2_valid |-> owner[free_cell2] == OWN_RETURNING)
  else $error("pal_tm_buf: cut last cell %0h freed from the wrong owner", free_cell2);

  // The allocator's reserved counts match the reserved cells of each bank
  generate
    for (genvar b = 0; b < 16; b++) begin : g_reserved
      a_reserved :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(reserved[b*7+:7]) == reserved_in[b])
      else $error("pal_tm_buf: bank %0d counts %0d reserved, shadow %0d",
                  b, reserved[b*7+:7], reserved_in[b]);
    end
  endgenerate

  // A port read returns the side field written for its cell
  a_side0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_rd0_valid |-> tb_rd0_side == side[free_cell0])
  else $error("pal_tm_buf: cell %0h returned side %0h, written %0h",
              free_cell0, tb_rd0_side, side[free_cell0]);

  a_side1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_rd1_valid |-> tb_rd1_side == side[free_cell1])
  else $error("pal_tm_buf: cell %0h returned side %0h, written %0h",
              free_cell1, tb_rd1_side, side[free_cell1]);

endmodule

bind pal_tm_buf pal_tm_buf_chk u_pal_tm_buf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ti_alloc_take_s2(ti_alloc_take_s2),
    .ti_wr_valid_s3  (ti_wr_valid_s3),
    .ti_wr_cell_s3   (ti_wr_cell_s3),
    .ti_wr_side_s3   (ti_wr_side_s3),
    .ti_wr_release_s3(ti_wr_release_s3),
    .ti_enq_valid_s3 (ti_enq_valid_s3),
    .ti_enq_head_s3  (ti_enq_head_s3),
    .ti_cut_valid_s3 (ti_cut_valid_s3),
    .ti_cut_last_s3  (ti_cut_last_s3),
    .ts_rd0_valid    (ts_rd0_valid),
    .ts_rd0_cell     (ts_rd0_cell),
    .ts_rd1_valid    (ts_rd1_valid),
    .ts_rd1_cell     (ts_rd1_cell),
    .tb_alloc_valid  (tb_alloc_valid),
    .tb_alloc_cell   (tb_alloc_cell),
    .tb_rd0_valid    (tb_rd0_valid),
    .tb_rd0_side     (tb_rd0_side),
    .tb_rd1_valid    (tb_rd1_valid),
    .tb_rd1_side     (tb_rd1_side),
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
    .free_cell2      (last_free_cell),
    .free_walk       (ret_walk_s2),
    .reserved        ({
        u_alloc.reserved[15],
        u_alloc.reserved[14],
        u_alloc.reserved[13],
        u_alloc.reserved[12],
        u_alloc.reserved[11],
        u_alloc.reserved[10],
        u_alloc.reserved[9],
        u_alloc.reserved[8],
        u_alloc.reserved[7],
        u_alloc.reserved[6],
        u_alloc.reserved[5],
        u_alloc.reserved[4],
        u_alloc.reserved[3],
        u_alloc.reserved[2],
        u_alloc.reserved[1],
        u_alloc.reserved[0]
    })
);
