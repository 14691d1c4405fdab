// Cell buffer and queue manager proof harness

module pal_tm_buf_fv (
    input logic clk,
    input logic beat,
    input logic beat_last,
    input logic beat_cut,
    input logic beat_queue,
    input logic beat_bytes,
    input logic [1:0] rd_go,
    input logic [1:0] rd_slot
);

  `include "pal_tm_params.vh"
  `include "pal_tm_cell.vh"

  localparam int CELLS = PAL_TM_CELLS;
  localparam int CELL_W = PAL_TM_CELL_W;
  localparam int BANKS = PAL_TM_BANKS;
  localparam int BANK_W = PAL_TM_BANK_W;
  localparam int ROW_W = PAL_TM_ROW_W;
  localparam int QUEUES = PAL_TM_QUEUES;
  localparam int QUEUE_W = PAL_TM_QUEUE_W;
  localparam int DATA_W = PAL_TM_DATA_W;
  localparam int SIDE_W = PAL_TM_SIDE_W;
  localparam int TAG_W = PAL_TM_TAG_W;
  localparam int PCELL_W = PAL_TM_PKT_CELL_W;
  localparam int CNT_W = PAL_TM_CELL_CNT_W;
  localparam int RSV_W = PAL_TM_RSV_CNT_W;

  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [DATA_W-1:0] tag_t;

  // Cell owners
  typedef logic [2:0] owner_t;
  localparam owner_t FREE = 3'd0;
  localparam owner_t RESERVED = 3'd1;
  localparam owner_t OPEN = 3'd2;
  localparam owner_t QUEUED = 3'd3;
  localparam owner_t READING = 3'd4;
  localparam owner_t WALKER = 3'd5;

  // Reset in the first cycle only
  logic init = 1'b1;
  wire rst_n = !init;
  always @(posedge clk) init <= 1'b0;

  logic checking = 1'b0;
  always @(posedge clk) checking <= !init;

  function automatic logic [BANK_W-1:0] bank(input cell_t number);
    return number[PAL_TM_CELL_BANK_LSB+:BANK_W];
  endfunction

  function automatic logic [ROW_W-1:0] row(input cell_t number);
    return number[PAL_TM_CELL_ROW_LSB+:ROW_W];
  endfunction

  // Ingress stand-in: the tail table and one open packet
  cell_t [QUEUES-1:0] tail;
  logic open;
  logic [QUEUE_W-1:0] open_queue;
  cell_t open_first;
  cell_t open_second;
  cell_t open_next;
  logic [PCELL_W-1:0] open_cells;
  tag_t open_tag;
  tag_t [QUEUES-1:0] enq_count;

  wire tb_alloc_valid;
  wire [CELL_W-1:0] tb_alloc_cell;

  // Stage 2: a beat that asked admission names its bank and takes the
  // offered cell. It is cut when admission cuts it or no cell is offered.
  wire [QUEUE_W-1:0] queue_s2 = open ? open_queue : beat_queue;
  wire cell_t fill_s2 = open ? open_next : tail[queue_s2];
  wire beat_s2 = beat && !init;
  wire take_s2 = beat_s2 && !beat_cut && tb_alloc_valid;
  wire cut_s2 = beat_s2 && open && !take_s2;
  wire tag_t tag_s2 = open ? open_tag : enq_count[queue_s2];
  wire [PCELL_W-1:0] cells_s2 = open ? open_cells + 1'b1 : PCELL_W'(1);

  // Stage 3 registers
  logic wr_valid_s3;
  cell_t wr_cell_s3;
  logic [DATA_W-1:0] wr_data_s3;
  logic [SIDE_W-1:0] wr_side_s3;
  logic wr_release_s3;
  logic enq_valid_s3;
  logic [QUEUE_W-1:0] enq_queue_s3;
  cell_t enq_head_s3;
  logic [PCELL_W-1:0] enq_cells_s3;
  logic [PAL_TM_LEN_W-1:0] enq_bytes_s3;
  logic cut_valid_s3;
  cell_t cut_first_s3;
  cell_t cut_last_s3;
  logic [PCELL_W-1:0] cut_cells_s3;
  logic [QUEUE_W-1:0] cut_queue_s3;

  always @(posedge clk) begin
    if (init) begin
      wr_valid_s3  <= 1'b0;
      enq_valid_s3 <= 1'b0;
      cut_valid_s3 <= 1'b0;
      open <= 1'b0;
      for (int q = 0; q < QUEUES; q++) begin
        tail[q] <= cell_t'(q);
        enq_count[q] <= '0;
      end
    end else begin
      wr_valid_s3  <= take_s2;
      enq_valid_s3 <= take_s2 && beat_last;
      cut_valid_s3 <= cut_s2;

      if (take_s2) begin
        if (beat_last) begin
          tail[queue_s2] <= tb_alloc_cell;
          enq_count[queue_s2] <= enq_count[queue_s2] + 1'b1;
          open <= 1'b0;
        end else begin
          open <= 1'b1;
          open_queue <= queue_s2;
          open_next <= tb_alloc_cell;
          open_cells <= cells_s2;
          if (!open) begin
            open_first <= fill_s2;
            open_second <= tb_alloc_cell;
            open_tag <= tag_s2;
          end
        end
      end else if (cut_s2) begin
        open <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    wr_cell_s3 <= fill_s2;
    wr_data_s3 <= tag_s2;
    wr_side_s3 <= {beat_last ? beat_bytes : 1'b0, beat_last, tb_alloc_cell};
    wr_release_s3 <= open;
    enq_queue_s3 <= queue_s2;
    enq_head_s3 <= open ? open_first : fill_s2;
    enq_cells_s3 <= cells_s2;
    enq_bytes_s3 <= PAL_TM_LEN_W'((cells_s2 - 1'b1) * PAL_TM_BEAT_BYTES + beat_bytes + 1'b1);
    cut_first_s3 <= open_second;
    cut_last_s3 <= open_next;
    cut_cells_s3 <= open_cells;
    cut_queue_s3 <= open_queue;
  end

  // Read engine stand-in: reader q walks the packets of queue q, one read
  // in flight, on the slot the solver picks
  wire [QUEUES-1:0] tq_ready;
  wire [QUEUES-1:0] tq_ready2;
  wire [QUEUES*CELL_W-1:0] tq_head;

  logic [1:0] busy;
  logic [1:0] in_flight;
  logic [1:0] have_next;
  cell_t [1:0] next_cell;
  logic [1:0] go;
  cell_t [1:0] go_cell;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      go[r] = rd_go[r] && !init && !in_flight[r] && (busy[r] ? have_next[r] : tq_ready[r]);
      go_cell[r] = busy[r] ? next_cell[r] : tq_head[r*CELL_W+:CELL_W];
    end
  end

  // Reads take distinct slots and distinct banks, away from the write
  assume property (@(posedge clk) !(go[0] && go[1]) || rd_slot[0] != rd_slot[1]);
  assume property (@(posedge clk) !(go[0] && go[1]) || bank(go_cell[0]) != bank(go_cell[1]));
  assume property (@(posedge clk) !(go[0] && wr_valid_s3) || bank(go_cell[0]) != bank(wr_cell_s3));
  assume property (@(posedge clk) !(go[1] && wr_valid_s3) || bank(go_cell[1]) != bank(wr_cell_s3));

  logic ts_rd0_valid;
  cell_t ts_rd0_cell;
  logic [TAG_W-1:0] ts_rd0_tag;
  logic ts_rd1_valid;
  cell_t ts_rd1_cell;
  logic [TAG_W-1:0] ts_rd1_tag;

  always_comb begin
    ts_rd0_valid = 1'b0;
    ts_rd0_cell  = go_cell[0];
    ts_rd0_tag   = '0;
    ts_rd1_valid = 1'b0;
    ts_rd1_cell  = go_cell[1];
    ts_rd1_tag   = TAG_W'(1);
    for (int r = 0; r < 2; r++) begin
      if (go[r] && !rd_slot[r]) begin
        ts_rd0_valid = 1'b1;
        ts_rd0_cell  = go_cell[r];
        ts_rd0_tag   = TAG_W'(r);
      end
      if (go[r] && rd_slot[r]) begin
        ts_rd1_valid = 1'b1;
        ts_rd1_cell  = go_cell[r];
        ts_rd1_tag   = TAG_W'(r);
      end
    end
  end

  // Follow each read to its return
  logic [1:0] rd_s1;
  logic [1:0] rd_s2;
  logic [1:0] slot_s1;
  logic [1:0] slot_s2;
  cell_t [1:0] rd_cell_s1;
  cell_t [1:0] rd_cell_s2;

  wire tb_rd0_valid;
  wire [DATA_W-1:0] tb_rd0_data;
  wire [SIDE_W-1:0] tb_rd0_side;
  wire [TAG_W-1:0] tb_rd0_tag;
  wire tb_rd1_valid;
  wire [DATA_W-1:0] tb_rd1_data;
  wire [SIDE_W-1:0] tb_rd1_side;
  wire [TAG_W-1:0] tb_rd1_tag;

  logic [1:0] ret;
  logic [1:0][SIDE_W-1:0] ret_side;
  logic [1:0][DATA_W-1:0] ret_data;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      ret[r] = rd_s2[r];
      ret_side[r] = slot_s2[r] ? tb_rd1_side : tb_rd0_side;
      ret_data[r] = slot_s2[r] ? tb_rd1_data : tb_rd0_data;
    end
  end

  always @(posedge clk) begin
    if (init) begin
      busy <= '0;
      in_flight <= '0;
      have_next <= '0;
      rd_s1 <= '0;
      rd_s2 <= '0;
    end else begin
      rd_s1 <= go;
      rd_s2 <= rd_s1;
      for (int r = 0; r < 2; r++) begin
        if (go[r]) begin
          busy[r] <= 1'b1;
          in_flight[r] <= 1'b1;
          have_next[r] <= 1'b0;
        end else if (ret[r]) begin
          in_flight[r] <= 1'b0;
          if (ret_side[r][PAL_TM_SIDE_EOP_BIT]) busy[r] <= 1'b0;
          else have_next[r] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    slot_s1 <= rd_slot;
    slot_s2 <= slot_s1;
    for (int r = 0; r < 2; r++) begin
      rd_cell_s1[r] <= go_cell[r];
      rd_cell_s2[r] <= rd_cell_s1[r];
      if (ret[r]) next_cell[r] <= ret_side[r][PAL_TM_SIDE_NEXT_LSB+:CELL_W];
    end
  end

  // Units under proof
  wire tb_free0_valid;
  wire [QUEUE_W-1:0] tb_free0_queue;
  wire tb_free1_valid;
  wire [QUEUE_W-1:0] tb_free1_queue;
  wire tb_free2_valid;
  wire [QUEUE_W-1:0] tb_free2_queue;
  wire tb_walk_urgent;
  wire [CNT_W-1:0] tb_free_cells;
  wire [PAL_TM_CELL_CNT_W-1:0] tq_occ_cells;
  wire [PAL_TM_PKT_CNT_W-1:0] tq_occ_pkts;
  wire [PAL_TM_QBYTE_W-1:0] tq_occ_bytes;

  pal_tm_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .ti_alloc_take_s2(take_s2),
      .ti_wr_bank_valid_s2(beat_s2),
      .ti_wr_bank_s2(bank(fill_s2)),
      .ti_wr_valid_s3(wr_valid_s3),
      .ti_wr_cell_s3(wr_cell_s3),
      .ti_wr_data_s3(wr_data_s3),
      .ti_wr_side_s3(wr_side_s3),
      .ti_wr_release_s3(wr_release_s3),
      .ti_enq_valid_s3(enq_valid_s3),
      .ti_enq_head_s3(enq_head_s3),
      .ti_cut_valid_s3(cut_valid_s3),
      .ti_cut_first_s3(cut_first_s3),
      .ti_cut_last_s3(cut_last_s3),
      .ti_cut_cells_s3(cut_cells_s3),
      .ti_cut_queue_s3(cut_queue_s3),
      .ts_rd0_valid(ts_rd0_valid),
      .ts_rd0_cell(ts_rd0_cell),
      .ts_rd0_tag(ts_rd0_tag),
      .ts_rd1_valid(ts_rd1_valid),
      .ts_rd1_cell(ts_rd1_cell),
      .ts_rd1_tag(ts_rd1_tag),
      .tb_alloc_valid(tb_alloc_valid),
      .tb_alloc_cell(tb_alloc_cell),
      .tb_rd0_valid(tb_rd0_valid),
      .tb_rd0_data(tb_rd0_data),
      .tb_rd0_side(tb_rd0_side),
      .tb_rd0_tag(tb_rd0_tag),
      .tb_rd1_valid(tb_rd1_valid),
      .tb_rd1_data(tb_rd1_data),
      .tb_rd1_side(tb_rd1_side),
      .tb_rd1_tag(tb_rd1_tag),
      .tb_free0_valid(tb_free0_valid),
      .tb_free0_queue(tb_free0_queue),
      .tb_free1_valid(tb_free1_valid),
      .tb_free1_queue(tb_free1_queue),
      .tb_free2_valid(tb_free2_valid),
      .tb_free2_queue(tb_free2_queue),
      .tb_walk_urgent(tb_walk_urgent),
      .tb_free_cells(tb_free_cells)
  );

  pal_tm_qm u_qm (
      .clk(clk),
      .rst_n(rst_n),
      .ti_enq_valid_s3(enq_valid_s3),
      .ti_enq_queue_s3(enq_queue_s3),
      .ti_enq_cells_s3(enq_cells_s3),
      .ti_enq_bytes_s3(enq_bytes_s3),
      .tb_rd0_valid(tb_rd0_valid),
      .tb_rd0_side(tb_rd0_side),
      .tb_rd0_tag(tb_rd0_tag),
      .tb_rd1_valid(tb_rd1_valid),
      .tb_rd1_side(tb_rd1_side),
      .tb_rd1_tag(tb_rd1_tag),
      .tr_queue_sel('0),
      .tq_ready(tq_ready),
      .tq_ready2(tq_ready2),
      .tq_head(tq_head),
      .tq_occ_cells(tq_occ_cells),
      .tq_occ_pkts(tq_occ_pkts),
      .tq_occ_bytes(tq_occ_bytes)
  );

  // Hold a cut while the walker's chain FIFO could fill. It is two deep at
  // this size, so its depth is not part of the proof.
  assume property (@(posedge clk) !cut_s2
      || 32'(u_buf.u_walk.chain_count) + 32'(u_buf.u_walk.chain_push) < PAL_TM_WALK_DEPTH);

  // Frees of the cycle, as the buffer names them
  wire [2:0] free_valid = {tb_free2_valid, tb_free1_valid, tb_free0_valid};
  wire cell_t [2:0] free_cell;
  assign free_cell[0] = u_buf.ret_cell_s2[0*CELL_W+:CELL_W];
  assign free_cell[1] = u_buf.ret_cell_s2[1*CELL_W+:CELL_W];
  assign free_cell[2] = u_buf.last_free_cell;
  wire [2:0] free_walk = {1'b1, u_buf.ret_walk_s2};

  // Shadow of every cell's owner, side field and packet tag
  owner_t [CELLS-1:0] owner;
  logic [CELLS-1:0][SIDE_W-1:0] side;
  tag_t [CELLS-1:0] data;

  always @(posedge clk) begin
    if (init) begin
      for (int c = 0; c < CELLS; c++) owner[c] <= (c < QUEUES) ? RESERVED : FREE;
    end else begin
      for (int c = 0; c < CELLS; c++) begin
        if (take_s2 && tb_alloc_cell == cell_t'(c)) owner[c] <= RESERVED;
        if (wr_valid_s3 && wr_release_s3 && wr_cell_s3 == cell_t'(c)) owner[c] <= OPEN;
        if (enq_valid_s3 && (owner[c] == OPEN || enq_head_s3 == cell_t'(c)
            || wr_cell_s3 == cell_t'(c)))
          owner[c] <= QUEUED;
        if (cut_valid_s3 && (owner[c] == OPEN || cut_last_s3 == cell_t'(c))) owner[c] <= WALKER;
        for (int r = 0; r < 2; r++) if (go[r] && go_cell[r] == cell_t'(c)) owner[c] <= READING;
        for (int f = 0; f < 3; f++) if (free_valid[f] && free_cell[f] == cell_t'(c)) owner[c] <= FREE;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_valid_s3) begin
      side[wr_cell_s3] <= wr_side_s3;
      data[wr_cell_s3] <= wr_data_s3;
    end
  end

  // Packets of each queue that have left
  tag_t [QUEUES-1:0] out_count;
  always @(posedge clk) begin
    if (init) begin
      for (int q = 0; q < QUEUES; q++) out_count[q] <= '0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        if (ret[r] && ret_side[r][PAL_TM_SIDE_EOP_BIT]) out_count[r] <= out_count[r] + 1'b1;
      end
    end
  end

  // Counts of the shadow
  function automatic logic [CNT_W-1:0] count_owner(input owner_t kind);
    logic [CNT_W-1:0] n;
    n = '0;
    for (int c = 0; c < CELLS; c++) if (owner[c] == kind) n = n + 1'b1;
    return n;
  endfunction

  function automatic logic [RSV_W-1:0] count_reserved(input int b);
    logic [RSV_W-1:0] n;
    n = '0;
    for (int c = 0; c < CELLS; c++)
      if (owner[c] == RESERVED && bank(cell_t'(c)) == b) n = n + 1'b1;
    return n;
  endfunction

  // Free in a bitmap, or registered there from the cycle before
  wire [CELLS-1:0] in_map;
  generate
    for (genvar c = 0; c < CELLS; c++) begin : g_map
      assign in_map[c] = u_buf.u_alloc.g_map[c%BANKS].u_bitmap.map_keep[c/BANKS];
    end
  endgenerate

`ifdef PROVE_CELLS
  // A take finds a free cell, a write a reserved one, a port read a queued one
  a_take_free :
  assert property (@(posedge clk) !checking || !take_s2 || owner[tb_alloc_cell] == FREE);

  a_write_reserved :
  assert property (@(posedge clk) !checking || !wr_valid_s3 || owner[wr_cell_s3] == RESERVED);

  a_read_queued :
  assert property (@(posedge clk) !checking
      || (!go[0] || owner[go_cell[0]] == QUEUED) && (!go[1] || owner[go_cell[1]] == QUEUED));

  // The walker reads and frees only cut cells, a return frees only its read
  a_walk_owned :
  assert property (@(posedge clk) !checking || !u_buf.walk_valid || owner[u_buf.walk_cell] == WALKER);

  a_free0_owned :
  assert property (@(posedge clk) !checking || !free_valid[0]
      || owner[free_cell[0]] == (free_walk[0] ? WALKER : READING));

  a_free1_owned :
  assert property (@(posedge clk) !checking || !free_valid[1]
      || owner[free_cell[1]] == (free_walk[1] ? WALKER : READING));

  a_free2_owned :
  assert property (@(posedge clk) !checking || !free_valid[2] || owner[free_cell[2]] == WALKER);

  a_frees_apart :
  assert property (@(posedge clk) !checking
      || !(free_valid[0] && free_valid[1] && free_cell[0] == free_cell[1])
      && !(free_valid[0] && free_valid[2] && free_cell[0] == free_cell[2])
      && !(free_valid[1] && free_valid[2] && free_cell[1] == free_cell[2]));

  // The bitmaps hold exactly the free cells, and the counts agree
  generate
    for (genvar c = 0; c < CELLS; c++) begin : g_cell
      a_map :
      assert property (@(posedge clk) !checking || in_map[c] == (owner[c] == FREE));
    end
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      a_reserved :
      assert property (@(posedge clk) !checking
          || u_buf.u_alloc.reserved[b] == count_reserved(b));
    end
  endgenerate

  a_free_count :
  assert property (@(posedge clk) !checking || tb_free_cells == count_owner(FREE));
`endif

`ifdef PROVE_ORDER
  // Every port return carries the side field written for its cell and the
  // tag of its queue's oldest packet still to leave
  a_side0 :
  assert property (@(posedge clk) !checking || !ret[0] || ret_side[0] == side[rd_cell_s2[0]]);

  a_side1 :
  assert property (@(posedge clk) !checking || !ret[1] || ret_side[1] == side[rd_cell_s2[1]]);

  a_order0 :
  assert property (@(posedge clk) !checking || !ret[0] || ret_data[0] == out_count[0]);

  a_order1 :
  assert property (@(posedge clk) !checking || !ret[1] || ret_data[1] == out_count[1]);

  // Each read returns on its own slot two cycles later, tagged with its queue
  a_return :
  assert property (@(posedge clk) !checking
      || (!ret[0] || (slot_s2[0] ? tb_rd1_valid && tb_rd1_tag == TAG_W'(0) : tb_rd0_valid && tb_rd0_tag == TAG_W'(0)))
      && (!ret[1] || (slot_s2[1] ? tb_rd1_valid && tb_rd1_tag == TAG_W'(1) : tb_rd0_valid && tb_rd0_tag == TAG_W'(1))));
`endif

`ifdef COVER_REACH
  // Events that the bounded depths must reach
  logic reused = 1'b0;
  logic [CELLS-1:0] freed_once = '0;
  always @(posedge clk) begin
    for (int f = 0; f < 3; f++) if (free_valid[f]) freed_once[free_cell[f]] <= 1'b1;
    if (take_s2 && freed_once[tb_alloc_cell]) reused <= 1'b1;
  end

  c_walk_free :
  cover property (@(posedge clk) checking && (free_valid[0] && free_walk[0] || free_valid[1] && free_walk[1]));

  c_full :
  cover property (@(posedge clk) checking && !tb_alloc_valid);

  c_reuse :
  cover property (@(posedge clk) checking && reused);

  c_second_packet :
  cover property (@(posedge clk) checking && out_count[0] == 2'd2);

  c_both_slots :
  cover property (@(posedge clk) checking && tb_rd0_valid && tb_rd1_valid);
`endif

endmodule
