// Banked cell store

module pal_cell_store #(
    parameter CELLS      = 2048,
    parameter CELL_W     = 11,
    parameter BANKS      = 8,
    parameter BANK_W     = 3,
    parameter WRITE_WINS = 0,
    parameter FREES      = 5,
    parameter CELL_BITS  = 512
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    clear,
    input  wire                    wr_valid,
    input  wire [   CELL_BITS-1:0] wr_data,
    output wire                    wr_ready,
    output wire [      CELL_W-1:0] wr_cell,
    input  wire                    rd_valid,
    input  wire [      CELL_W-1:0] rd_cell,
    output wire                    rd_ready,
    output reg                     rd_data_valid,
    output reg  [   CELL_BITS-1:0] rd_data,
    input  wire [       FREES-1:0] free_valid,
    input  wire [FREES*CELL_W-1:0] free_cell,
    output reg  [        CELL_W:0] free_count
);

  localparam ROWS = CELLS / BANKS;
  localparam ROW_W = CELL_W - BANK_W;
  localparam integer CELLS_INT = CELLS;
  localparam [CELL_W:0] ALL_FREE = CELLS_INT[CELL_W:0];

  // Request fields
  wire [BANK_W-1:0] rd_bank;
  wire [ ROW_W-1:0] rd_row;
  assign rd_bank = rd_cell[CELL_W-1:ROW_W];
  assign rd_row  = rd_cell[ROW_W-1:0];

  // Per-bank free candidates
  wire    [      BANKS-1:0] cand_valid;
  wire    [BANKS*ROW_W-1:0] cand_row;
  wire    [      BANKS-1:0] read_hit;
  wire    [      BANKS-1:0] bank_pref;
  wire    [      BANKS-1:0] bank_req;
  wire    [      BANKS-1:0] bank_grant;
  wire                      bank_found;
  wire                      wr_fire;
  wire                      rd_fire;
  reg     [     BANK_W-1:0] wr_bank;
  reg     [      ROW_W-1:0] wr_row;
  integer                   b;

  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_hit
      assign read_hit[g] = rd_valid && (rd_bank == g[BANK_W-1:0]);
    end
  endgenerate

  // Steer the write away from the bank being read
  assign bank_pref = cand_valid & ~read_hit;

  generate
    if (WRITE_WINS != 0) begin : g_write_wins
      assign bank_req = (|bank_pref) ? bank_pref : cand_valid;
    end else begin : g_read_wins
      assign bank_req = bank_pref;
    end
  endgenerate

  pal_rr_arb #(
      .N(BANKS)
  ) u_bank_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (bank_req),
      .advance    (wr_valid),
      .grant      (bank_grant),
      .grant_valid(bank_found)
  );

  always @(*) begin
    wr_bank = {BANK_W{1'b0}};
    wr_row  = {ROW_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      if (bank_grant[b]) begin
        wr_bank = b[BANK_W-1:0];
        wr_row  = cand_row[b*ROW_W+:ROW_W];
      end
    end
  end

  assign wr_ready = bank_found;
  assign wr_cell  = {wr_bank, wr_row};
  assign wr_fire  = wr_valid && bank_found;

  // Give up the read when the write had to take its bank
  generate
    if (WRITE_WINS != 0) begin : g_rd_yield
      assign rd_ready = !(wr_valid && |(bank_grant & read_hit));
    end else begin : g_rd_always
      assign rd_ready = 1'b1;
    end
  endgenerate

  assign rd_fire = rd_valid && rd_ready;

  // Free maps
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_map
      wire [FREES-1:0] bank_free;
      wire [FREES*ROW_W-1:0] bank_free_row;
      genvar f;
      for (f = 0; f < FREES; f = f + 1) begin : g_free
        assign bank_free[f] = free_valid[f] && (free_cell[f*CELL_W+ROW_W+:BANK_W] == g[BANK_W-1:0]);
        assign bank_free_row[f*ROW_W+:ROW_W] = free_cell[f*CELL_W+:ROW_W];
      end

      pal_cell_bitmap #(
          .ROWS (ROWS),
          .ROW_W(ROW_W),
          .FREES(FREES)
      ) u_bitmap (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clear),
          .alloc     (wr_fire && bank_grant[g]),
          .free_valid(bank_free),
          .free_row  (bank_free_row),
          .cand_valid(cand_valid[g]),
          .cand_row  (cand_row[g*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // Count free cells. A cell freed at the last edge is counted here one
  // cycle before its bank map offers it for a write.
  reg [CELL_W:0] freed_now;
  integer k;
  always @(*) begin
    freed_now = {(CELL_W + 1) {1'b0}};
    for (k = 0; k < FREES; k = k + 1) begin
      freed_now = freed_now + {{CELL_W{1'b0}}, free_valid[k]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_count <= ALL_FREE;
    else if (clear) free_count <= ALL_FREE;
    else free_count <= free_count + freed_now - {{CELL_W{1'b0}}, wr_fire};
  end

  // Register both accesses for the macros
  reg                 rd_fire_s1;
  reg [   BANK_W-1:0] rd_bank_s1;
  reg [    ROW_W-1:0] rd_row_s1;
  reg                 wr_fire_s1;
  reg [   BANK_W-1:0] wr_bank_s1;
  reg [    ROW_W-1:0] wr_row_s1;
  reg [CELL_BITS-1:0] wr_data_s1;
  reg                 rd_valid_s2;
  reg [   BANK_W-1:0] rd_bank_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_fire_s1    <= 1'b0;
      wr_fire_s1    <= 1'b0;
      rd_valid_s2   <= 1'b0;
      rd_data_valid <= 1'b0;
    end else begin
      rd_fire_s1    <= rd_fire;
      wr_fire_s1    <= wr_fire;
      rd_valid_s2   <= rd_fire_s1;
      rd_data_valid <= rd_valid_s2;
    end
  end

  always @(posedge clk) begin
    rd_bank_s1 <= rd_bank;
    rd_row_s1  <= rd_row;
    wr_bank_s1 <= wr_bank;
    wr_row_s1  <= wr_row;
    wr_data_s1 <= wr_data;
    rd_bank_s2 <= rd_bank_s1;
  end

  // Banks
  wire [BANKS*CELL_BITS-1:0] bank_rdata;

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      wire bank_rd;
      wire bank_wr;
      assign bank_rd = rd_fire_s1 && (rd_bank_s1 == g[BANK_W-1:0]);
      assign bank_wr = wr_fire_s1 && (wr_bank_s1 == g[BANK_W-1:0]);

      pal_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (CELL_BITS),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_rd || bank_wr),
          .we   (bank_wr),
          .addr (bank_wr ? wr_row_s1 : rd_row_s1),
          .wdata(wr_data_s1),
          .rdata(bank_rdata[g*CELL_BITS+:CELL_BITS])
      );
    end
  endgenerate

  // Select the bank that answered
  always @(posedge clk) begin
    rd_data <= bank_rdata[rd_bank_s2*CELL_BITS+:CELL_BITS];
  end

endmodule
