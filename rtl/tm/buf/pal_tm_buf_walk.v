// Traffic manager discard walker

module pal_tm_buf_walk (
    clk,
    rst_n,
    cut_valid,
    cut_first,
    cut_last,
    cut_cells,
    cut_queue,
    slot_busy,
    busy_bank_valid,
    busy_bank,
    walk_valid,
    walk_cell,
    walk_queue,
    walk_port,
    walk_slot,
    ret_valid,
    ret_slot,
    ret_next,
    last_free_valid,
    last_free_cell,
    last_free_queue,
    urgent
);

  `include "pal_tm_params.vh"

  localparam CELL_W = PAL_TM_CELL_W;
  localparam BANK_W = PAL_TM_BANK_W;
  localparam QUEUE_W = PAL_TM_QUEUE_W;
  localparam PCELL_W = PAL_TM_PKT_CELL_W;
  localparam DEPTH = PAL_TM_WALK_DEPTH;
  localparam ADDR_W = PAL_TM_WALK_ADDR_W;
  localparam CHAIN_W = CELL_W + PCELL_W + QUEUE_W;
  localparam BUSY = 3;

  // Two chains are walked at once, so a read every cycle hides the read latency
  localparam SLOTS = 2;

  localparam [PCELL_W-1:0] PCELL_ONE = 1;
  localparam integer URGENT_INT = PAL_TM_WALK_URGENT;
  localparam [ADDR_W:0] URGENT = URGENT_INT[ADDR_W:0];

  input wire clk;
  input wire rst_n;

  // Chain handed over by a cut
  input wire cut_valid;
  input wire [CELL_W-1:0] cut_first;
  input wire [CELL_W-1:0] cut_last;
  input wire [PCELL_W-1:0] cut_cells;
  input wire [QUEUE_W-1:0] cut_queue;

  // Read slots and banks taken this cycle: the two port reads and the write
  input wire [1:0] slot_busy;
  input wire [BUSY-1:0] busy_bank_valid;
  input wire [BUSY*BANK_W-1:0] busy_bank;

  // Walker read
  output wire walk_valid;
  output wire [CELL_W-1:0] walk_cell;
  output wire [QUEUE_W-1:0] walk_queue;
  output wire walk_port;
  output wire walk_slot;

  // Walker read return
  input wire ret_valid;
  input wire ret_slot;
  input wire [CELL_W-1:0] ret_next;

  // The chain's unwritten last cell, freed without a read
  output reg last_free_valid;
  output reg [CELL_W-1:0] last_free_cell;
  output reg [QUEUE_W-1:0] last_free_queue;

  output reg urgent;

  // Chains waiting for a slot
  wire chain_push;
  wire chain_ready;
  wire chain_valid;
  wire chain_pop;
  wire [CHAIN_W-1:0] chain_head;
  wire [ADDR_W:0] chain_count;

  assign chain_push = cut_valid && (cut_cells != PCELL_ONE);

  pal_fifo #(
      .WIDTH (CHAIN_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_chains (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (chain_push),
      .in_ready (chain_ready),
      .in_data  ({cut_queue, cut_cells - PCELL_ONE, cut_first}),
      .out_valid(chain_valid),
      .out_ready(chain_pop),
      .out_data (chain_head),
      .count    (chain_count)
  );

  // Free the last cell at the handover
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_free_valid <= 1'b0;
      urgent <= 1'b0;
    end else begin
      last_free_valid <= cut_valid;
      urgent <= chain_count >= URGENT;
    end
  end

  always @(posedge clk) begin
    last_free_cell  <= cut_last;
    last_free_queue <= cut_queue;
  end

  // Walking slots
  reg [SLOTS-1:0] active;
  reg [SLOTS-1:0] in_flight;
  reg [CELL_W-1:0] slot_cell[0:SLOTS-1];
  reg [PCELL_W-1:0] slot_left[0:SLOTS-1];
  reg [QUEUE_W-1:0] slot_queue[0:SLOTS-1];
  reg prefer;

  wire [SLOTS-1:0] ready;
  wire [SLOTS-1:0] bank_clear;
  wire pick;
  wire port_free;
  wire load_slot;
  wire load_found;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_ready
      wire [BANK_W-1:0] bank;
      assign bank = slot_cell[s][PAL_TM_CELL_BANK_LSB+:BANK_W];
      assign bank_clear[s] = !(busy_bank_valid[0] && (busy_bank[0*BANK_W+:BANK_W] == bank))
          && !(busy_bank_valid[1] && (busy_bank[1*BANK_W+:BANK_W] == bank))
          && !(busy_bank_valid[2] && (busy_bank[2*BANK_W+:BANK_W] == bank));
      assign ready[s] = active[s] && !in_flight[s] && bank_clear[s];
    end
  endgenerate

  // Issue one read in a free slot, alternating between the walking chains
  assign port_free = !(slot_busy[0] && slot_busy[1]);
  assign pick = (ready[0] && ready[1]) ? prefer : ready[1];
  assign walk_valid = port_free && (|ready);
  assign walk_slot = pick;
  assign walk_port = slot_busy[0];
  assign walk_cell = slot_cell[pick];
  assign walk_queue = slot_queue[pick];

  // Load a waiting chain into an idle slot
  assign load_found = !active[0] || !active[1];
  assign load_slot = active[0];
  assign chain_pop = chain_valid && load_found;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      wire issue;
      wire returned;
      wire load;
      assign issue = walk_valid && (pick == s);
      assign returned = ret_valid && (ret_slot == s);
      assign load = chain_pop && (load_slot == s);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active[s] <= 1'b0;
          in_flight[s] <= 1'b0;
        end else begin
          if (load) active[s] <= 1'b1;
          else if (returned && (slot_left[s] == PCELL_ONE)) active[s] <= 1'b0;

          if (issue) in_flight[s] <= 1'b1;
          else if (returned) in_flight[s] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (load) begin
          slot_cell[s]  <= chain_head[0+:CELL_W];
          slot_left[s]  <= chain_head[CELL_W+:PCELL_W];
          slot_queue[s] <= chain_head[CELL_W+PCELL_W+:QUEUE_W];
        end else if (returned) begin
          slot_cell[s] <= ret_next;
          slot_left[s] <= slot_left[s] - PCELL_ONE;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) prefer <= 1'b0;
    else if (walk_valid) prefer <= !pick;
  end

endmodule
