// Traffic manager cell buffer

module pal_tm_buf (
    clk,
    rst_n,
    ti_alloc_take_s2,
    ti_wr_bank_valid_s2,
    ti_wr_bank_s2,
    ti_wr_valid_s3,
    ti_wr_cell_s3,
    ti_wr_data_s3,
    ti_wr_side_s3,
    ti_wr_release_s3,
    ti_enq_valid_s3,
    ti_enq_head_s3,
    ti_cut_valid_s3,
    ti_cut_first_s3,
    ti_cut_last_s3,
    ti_cut_cells_s3,
    ti_cut_queue_s3,
    ts_rd0_valid,
    ts_rd0_cell,
    ts_rd0_tag,
    ts_rd1_valid,
    ts_rd1_cell,
    ts_rd1_tag,
    tb_alloc_valid,
    tb_alloc_cell,
    tb_rd0_valid,
    tb_rd0_data,
    tb_rd0_side,
    tb_rd0_tag,
    tb_rd1_valid,
    tb_rd1_data,
    tb_rd1_side,
    tb_rd1_tag,
    tb_free0_valid,
    tb_free0_queue,
    tb_free1_valid,
    tb_free1_queue,
    tb_free2_valid,
    tb_free2_queue,
    tb_walk_urgent,
    tb_free_cells
);

  `include "pal_tm_params.vh"
  `include "pal_tm_cell.vh"

  localparam BANKS = PAL_TM_BANKS;
  localparam BANK_W = PAL_TM_BANK_W;
  localparam ROWS = PAL_TM_ROWS;
  localparam ROW_W = PAL_TM_ROW_W;
  localparam CELL_W = PAL_TM_CELL_W;
  localparam DATA_W = PAL_TM_DATA_W;
  localparam SIDE_W = PAL_TM_SIDE_W;
  localparam SIDE_RAM_W = PAL_TM_SIDE_RAM_W;
  localparam TAG_W = PAL_TM_TAG_W;
  localparam QUEUE_W = PAL_TM_QUEUE_W;
  localparam CNT_W = PAL_TM_CELL_CNT_W;
  localparam PORTS = PAL_TM_READS;

  input wire clk;
  input wire rst_n;

  // Ingress: allocation, write, enqueue and cut
  input wire ti_alloc_take_s2;
  input wire ti_wr_bank_valid_s2;
  input wire [BANK_W-1:0] ti_wr_bank_s2;
  input wire ti_wr_valid_s3;
  input wire [CELL_W-1:0] ti_wr_cell_s3;
  input wire [DATA_W-1:0] ti_wr_data_s3;
  input wire [SIDE_W-1:0] ti_wr_side_s3;
  input wire ti_wr_release_s3;
  input wire ti_enq_valid_s3;
  input wire [CELL_W-1:0] ti_enq_head_s3;
  input wire ti_cut_valid_s3;
  input wire [CELL_W-1:0] ti_cut_first_s3;
  input wire [CELL_W-1:0] ti_cut_last_s3;
  input wire [PAL_TM_PKT_CELL_W-1:0] ti_cut_cells_s3;
  input wire [QUEUE_W-1:0] ti_cut_queue_s3;

  // Read engine
  input wire ts_rd0_valid;
  input wire [CELL_W-1:0] ts_rd0_cell;
  input wire [TAG_W-1:0] ts_rd0_tag;
  input wire ts_rd1_valid;
  input wire [CELL_W-1:0] ts_rd1_cell;
  input wire [TAG_W-1:0] ts_rd1_tag;

  // Offered cell
  output wire tb_alloc_valid;
  output wire [CELL_W-1:0] tb_alloc_cell;

  // Port read returns
  output reg tb_rd0_valid;
  output reg [DATA_W-1:0] tb_rd0_data;
  output reg [SIDE_W-1:0] tb_rd0_side;
  output reg [TAG_W-1:0] tb_rd0_tag;
  output reg tb_rd1_valid;
  output reg [DATA_W-1:0] tb_rd1_data;
  output reg [SIDE_W-1:0] tb_rd1_side;
  output reg [TAG_W-1:0] tb_rd1_tag;

  // Frees to admission
  output reg tb_free0_valid;
  output reg [QUEUE_W-1:0] tb_free0_queue;
  output reg tb_free1_valid;
  output reg [QUEUE_W-1:0] tb_free1_queue;
  output wire tb_free2_valid;
  output wire [QUEUE_W-1:0] tb_free2_queue;

  output wire tb_walk_urgent;
  output wire [CNT_W-1:0] tb_free_cells;

  // Bank written this cycle, as named one cycle ahead
  reg wr_bank_valid_s3;
  reg [BANK_W-1:0] wr_bank_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_bank_valid_s3 <= 1'b0;
    else wr_bank_valid_s3 <= ti_wr_bank_valid_s2;
  end

  always @(posedge clk) begin
    wr_bank_s3 <= ti_wr_bank_s2;
  end

  // Discard walker
  wire walk_valid;
  wire [CELL_W-1:0] walk_cell;
  wire [QUEUE_W-1:0] walk_queue;
  wire walk_port;
  wire walk_slot;
  wire walk_ret_valid;
  wire walk_ret_slot;
  wire [CELL_W-1:0] walk_ret_next;
  wire [CELL_W-1:0] last_free_cell;

  pal_tm_buf_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .cut_valid(ti_cut_valid_s3),
      .cut_first(ti_cut_first_s3),
      .cut_last(ti_cut_last_s3),
      .cut_cells(ti_cut_cells_s3),
      .cut_queue(ti_cut_queue_s3),
      .slot_busy({ts_rd1_valid, ts_rd0_valid}),
      .busy_bank_valid({ti_wr_valid_s3, ts_rd1_valid, ts_rd0_valid}),
      .busy_bank({
        ti_wr_cell_s3[PAL_TM_CELL_BANK_LSB+:BANK_W],
        ts_rd1_cell[PAL_TM_CELL_BANK_LSB+:BANK_W],
        ts_rd0_cell[PAL_TM_CELL_BANK_LSB+:BANK_W]
      }),
      .walk_valid(walk_valid),
      .walk_cell(walk_cell),
      .walk_queue(walk_queue),
      .walk_port(walk_port),
      .walk_slot(walk_slot),
      .ret_valid(walk_ret_valid),
      .ret_slot(walk_ret_slot),
      .ret_next(walk_ret_next),
      .last_free_valid(tb_free2_valid),
      .last_free_cell(last_free_cell),
      .last_free_queue(tb_free2_queue),
      .urgent(tb_walk_urgent)
  );

  // Reads of this cycle, the walker in the slot the engine left free
  wire [PORTS-1:0] req_valid;
  wire [PORTS*CELL_W-1:0] req_cell;
  wire [PORTS*TAG_W-1:0] req_tag;
  wire [PORTS-1:0] req_walk;
  wire [TAG_W-1:0] walk_tag;

  assign walk_tag = {1'b1, walk_queue};

  assign req_valid[0] = ts_rd0_valid || (walk_valid && !walk_port);
  assign req_cell[0*CELL_W+:CELL_W] = ts_rd0_valid ? ts_rd0_cell : walk_cell;
  assign req_tag[0*TAG_W+:TAG_W] = ts_rd0_valid ? ts_rd0_tag : walk_tag;
  assign req_walk[0] = !ts_rd0_valid;

  assign req_valid[1] = ts_rd1_valid || (walk_valid && walk_port);
  assign req_cell[1*CELL_W+:CELL_W] = ts_rd1_valid ? ts_rd1_cell : walk_cell;
  assign req_tag[1*TAG_W+:TAG_W] = ts_rd1_valid ? ts_rd1_tag : walk_tag;
  assign req_walk[1] = !ts_rd1_valid;

  // Carry each read to its return
  reg [PORTS-1:0] ret_valid_s1;
  reg [PORTS*CELL_W-1:0] ret_cell_s1;
  reg [PORTS*TAG_W-1:0] ret_tag_s1;
  reg [PORTS-1:0] ret_walk_s1;
  reg [PORTS-1:0] ret_slot_s1;
  reg [PORTS-1:0] ret_valid_s2;
  reg [PORTS*CELL_W-1:0] ret_cell_s2;
  reg [PORTS-1:0] ret_walk_s2;
  reg [PORTS-1:0] ret_slot_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_s1 <= {PORTS{1'b0}};
      ret_valid_s2 <= {PORTS{1'b0}};
    end else begin
      ret_valid_s1 <= req_valid;
      ret_valid_s2 <= ret_valid_s1;
    end
  end

  always @(posedge clk) begin
    ret_cell_s1 <= req_cell;
    ret_tag_s1  <= req_tag;
    ret_walk_s1 <= req_walk;
    ret_slot_s1 <= {PORTS{walk_slot}};
    ret_cell_s2 <= ret_cell_s1;
    ret_walk_s2 <= ret_walk_s1;
    ret_slot_s2 <= ret_slot_s1;
  end

  // Banks: two data macros and one side macro each
  wire [BANKS*DATA_W-1:0] bank_data;
  wire [BANKS*SIDE_RAM_W-1:0] bank_side;
  wire [SIDE_RAM_W-1:0] wr_side_row;

  assign wr_side_row = {{(SIDE_RAM_W - SIDE_W) {1'b0}}, ti_wr_side_s3};

  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      wire wr_hit;
      wire rd0_hit;
      wire rd1_hit;
      wire [ROW_W-1:0] row;

      assign wr_hit = ti_wr_valid_s3 && (ti_wr_cell_s3[PAL_TM_CELL_BANK_LSB+:BANK_W] == g[BANK_W-1:0]);
      assign rd0_hit = req_valid[0] && (req_cell[0*CELL_W+PAL_TM_CELL_BANK_LSB+:BANK_W] == g[BANK_W-1:0]);
      assign rd1_hit = req_valid[1] && (req_cell[1*CELL_W+PAL_TM_CELL_BANK_LSB+:BANK_W] == g[BANK_W-1:0]);
      assign row = wr_hit ? ti_wr_cell_s3[PAL_TM_CELL_ROW_LSB+:ROW_W]
          : (rd0_hit ? req_cell[0*CELL_W+PAL_TM_CELL_ROW_LSB+:ROW_W]
          : req_cell[1*CELL_W+PAL_TM_CELL_ROW_LSB+:ROW_W]);

      pal_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (DATA_W),
          .ADDR_W(ROW_W)
      ) u_data (
          .clk  (clk),
          .ce   (wr_hit || rd0_hit || rd1_hit),
          .we   (wr_hit),
          .addr (row),
          .wdata(ti_wr_data_s3),
          .rdata(bank_data[g*DATA_W+:DATA_W])
      );

      pal_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (SIDE_RAM_W),
          .ADDR_W(ROW_W)
      ) u_side (
          .clk  (clk),
          .ce   (wr_hit || rd0_hit || rd1_hit),
          .we   (wr_hit),
          .addr (row),
          .wdata(wr_side_row),
          .rdata(bank_side[g*SIDE_RAM_W+:SIDE_RAM_W])
      );
    end
  endgenerate

  // Select each read's bank into the return registers
  wire [BANK_W-1:0] ret0_bank_s1;
  wire [BANK_W-1:0] ret1_bank_s1;
  assign ret0_bank_s1 = ret_cell_s1[0*CELL_W+PAL_TM_CELL_BANK_LSB+:BANK_W];
  assign ret1_bank_s1 = ret_cell_s1[1*CELL_W+PAL_TM_CELL_BANK_LSB+:BANK_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_rd0_valid   <= 1'b0;
      tb_rd1_valid   <= 1'b0;
      tb_free0_valid <= 1'b0;
      tb_free1_valid <= 1'b0;
    end else begin
      tb_rd0_valid   <= ret_valid_s1[0] && !ret_walk_s1[0];
      tb_rd1_valid   <= ret_valid_s1[1] && !ret_walk_s1[1];
      tb_free0_valid <= ret_valid_s1[0];
      tb_free1_valid <= ret_valid_s1[1];
    end
  end

  always @(posedge clk) begin
    tb_rd0_data <= bank_data[ret0_bank_s1*DATA_W+:DATA_W];
    tb_rd0_side <= bank_side[ret0_bank_s1*SIDE_RAM_W+:SIDE_W];
    tb_rd0_tag <= ret_tag_s1[0*TAG_W+:TAG_W];
    tb_free0_queue <= ret_tag_s1[0*TAG_W+PAL_TM_TAG_QUEUE_LSB+:QUEUE_W];
    tb_rd1_data <= bank_data[ret1_bank_s1*DATA_W+:DATA_W];
    tb_rd1_side <= bank_side[ret1_bank_s1*SIDE_RAM_W+:SIDE_W];
    tb_rd1_tag <= ret_tag_s1[1*TAG_W+:TAG_W];
    tb_free1_queue <= ret_tag_s1[1*TAG_W+PAL_TM_TAG_QUEUE_LSB+:QUEUE_W];
  end

  // Walker returns
  wire walk_ret0;
  assign walk_ret0 = ret_valid_s2[0] && ret_walk_s2[0];
  assign walk_ret_valid = walk_ret0 || (ret_valid_s2[1] && ret_walk_s2[1]);
  assign walk_ret_slot = walk_ret0 ? ret_slot_s2[0] : ret_slot_s2[1];
  assign walk_ret_next = walk_ret0 ? tb_rd0_side[PAL_TM_SIDE_NEXT_LSB+:PAL_TM_SIDE_NEXT_W]
      : tb_rd1_side[PAL_TM_SIDE_NEXT_LSB+:PAL_TM_SIDE_NEXT_W];

  // Allocator and free bitmaps
  pal_tm_buf_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .take(ti_alloc_take_s2),
      .wr_bank_valid_s3(wr_bank_valid_s3),
      .wr_bank_s3(wr_bank_s3),
      .release_valid({ti_cut_valid_s3, ti_enq_valid_s3, ti_wr_valid_s3 && ti_wr_release_s3}),
      .release_cell({ti_cut_last_s3, ti_enq_head_s3, ti_wr_cell_s3}),
      .free_valid({tb_free2_valid, tb_free1_valid, tb_free0_valid}),
      .free_cell({last_free_cell, ret_cell_s2[1*CELL_W+:CELL_W], ret_cell_s2[0*CELL_W+:CELL_W]}),
      .alloc_valid(tb_alloc_valid),
      .alloc_cell(tb_alloc_cell),
      .free_cells(tb_free_cells)
  );

endmodule
