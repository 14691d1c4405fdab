// Traffic manager cell allocator

module pal_tm_buf_alloc (
    clk,
    rst_n,
    take,
    wr_bank_valid_s3,
    wr_bank_s3,
    release_valid,
    release_cell,
    free_valid,
    free_cell,
    alloc_valid,
    alloc_cell,
    free_cells
);

  `include "pal_tm_params.vh"

  localparam BANKS = PAL_TM_BANKS;
  localparam BANK_W = PAL_TM_BANK_W;
  localparam ROWS = PAL_TM_ROWS;
  localparam ROW_W = PAL_TM_ROW_W;
  localparam CELL_W = PAL_TM_CELL_W;
  localparam CNT_W = PAL_TM_CELL_CNT_W;
  localparam RSV_W = PAL_TM_RSV_CNT_W;
  localparam RELEASES = 3;
  localparam FREES = 3;

  // Rows 0 to 3 of every bank are the queues' tails out of reset
  localparam RESET_ROWS = PAL_TM_QUEUES / BANKS;

  localparam integer FREE_AT_RESET_INT = PAL_TM_CELLS - PAL_TM_QUEUES;
  localparam [CNT_W-1:0] FREE_AT_RESET = FREE_AT_RESET_INT[CNT_W-1:0];
  localparam integer RESET_ROWS_INT = RESET_ROWS;
  localparam [RSV_W-1:0] RSV_AT_RESET = RESET_ROWS_INT[RSV_W-1:0];
  localparam integer CAP_INT = PAL_TM_ALLOC_CAP;
  localparam [RSV_W-1:0] CAP = CAP_INT[RSV_W-1:0];
  localparam integer LAST_BANK_INT = BANKS - 1;
  localparam [BANK_W-1:0] LAST_BANK = LAST_BANK_INT[BANK_W-1:0];

  input wire clk;
  input wire rst_n;

  // Take of the offered cell
  input wire take;

  // Bank written in this cycle
  input wire wr_bank_valid_s3;
  input wire [BANK_W-1:0] wr_bank_s3;

  // Reserved cells that stop being reserved
  input wire [RELEASES-1:0] release_valid;
  input wire [RELEASES*CELL_W-1:0] release_cell;

  // Cells returned to the bitmaps
  input wire [FREES-1:0] free_valid;
  input wire [FREES*CELL_W-1:0] free_cell;

  // Offered cell
  output wire alloc_valid;
  output wire [CELL_W-1:0] alloc_cell;
  output reg [CNT_W-1:0] free_cells;

  wire [BANKS-1:0] cand_valid;
  wire [BANKS*ROW_W-1:0] cand_row;
  reg [RSV_W-1:0] reserved[0:BANKS-1];
  reg [BANK_W-1:0] last_bank;
  wire [BANKS-1:0] below_cap;
  wire [BANKS-1:0] not_written;
  wire [BANKS-1:0] pref_req;
  wire [BANKS-1:0] cap_req;
  wire [BANKS-1:0] any_req;
  wire [BANKS-1:0] pick_req;
  wire [BANKS-1:0] pick;
  wire [BANK_W-1:0] pick_bank;
  wire pick_found;

  // Rank banks by the round-robin order after the last take
  function [BANKS-1:0] rr_pick;
    input [BANKS-1:0] req;
    input [BANK_W-1:0] last;
    reg [BANKS-1:0] above;
    reg [BANKS-1:0] req_above;
    begin
      above = ~(({{(BANKS - 1) {1'b0}}, 1'b1} << last << 1) -{{(BANKS - 1) {1'b0}}, 1'b1});
      req_above = req & above;
      if (|req_above) rr_pick = req_above & (~req_above + {{(BANKS - 1) {1'b0}}, 1'b1});
      else rr_pick = req & (~req + {{(BANKS - 1) {1'b0}}, 1'b1});
    end
  endfunction

  // Eligible banks, from the three rules in order
  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_elig
      assign below_cap[g]   = reserved[g] < CAP;
      assign not_written[g] = !(wr_bank_valid_s3 && (wr_bank_s3 == g[BANK_W-1:0]));
    end
  endgenerate

  assign pref_req = cand_valid & below_cap & not_written;
  assign cap_req = cand_valid & below_cap;
  assign any_req = cand_valid;
  assign pick_req = (|pref_req) ? pref_req : ((|cap_req) ? cap_req : any_req);
  assign pick = rr_pick(pick_req, last_bank);

  pal_ffs #(
      .N(BANKS),
      .W(BANK_W)
  ) u_pick_index (
      .in   (pick),
      .found(pick_found),
      .index(pick_bank)
  );

  assign alloc_valid = pick_found;
  assign alloc_cell  = {cand_row[pick_bank*ROW_W+:ROW_W], pick_bank};

  // Move the order on at each take
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_bank <= LAST_BANK;
    else if (take && pick_found) last_bank <= pick_bank;
  end

  // Free bitmaps, one per bank
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_map
      wire [FREES-1:0] bank_free;
      wire [FREES*ROW_W-1:0] bank_free_row;
      genvar f;
      for (f = 0; f < FREES; f = f + 1) begin : g_free
        assign bank_free[f] = free_valid[f]
            && (free_cell[f*CELL_W+PAL_TM_CELL_BANK_LSB+:BANK_W] == g[BANK_W-1:0]);
        assign bank_free_row[f*ROW_W+:ROW_W] = free_cell[f*CELL_W+PAL_TM_CELL_ROW_LSB+:ROW_W];
      end

      pal_cell_bitmap #(
          .ROWS     (ROWS),
          .ROW_W    (ROW_W),
          .FREES    (FREES),
          .USED_ROWS(RESET_ROWS)
      ) u_bitmap (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (1'b0),
          .alloc     (take && pick_found && pick[g]),
          .free_valid(bank_free),
          .free_row  (bank_free_row),
          .cand_valid(cand_valid[g]),
          .cand_row  (cand_row[g*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // Count reserved cells per bank
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_reserved
      reg [1:0] released;
      integer r;

      always @(*) begin
        released = 2'd0;
        for (r = 0; r < RELEASES; r = r + 1) begin
          if (release_valid[r] && (release_cell[r*CELL_W+PAL_TM_CELL_BANK_LSB+:BANK_W] == g[BANK_W-1:0]))
            released = released + 2'd1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) reserved[g] <= RSV_AT_RESET;
        else
          reserved[g] <= reserved[g] + {{(RSV_W - 1) {1'b0}}, take && pick_found && pick[g]}
            - {{(RSV_W - 2) {1'b0}}, released};
      end
    end
  endgenerate

  // Count free cells
  reg [1:0] freed;
  integer k;

  always @(*) begin
    freed = 2'd0;
    for (k = 0; k < FREES; k = k + 1) freed = freed + {1'b0, free_valid[k]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_cells <= FREE_AT_RESET;
    else
      free_cells <= free_cells + {{(CNT_W - 2) {1'b0}}, freed}
        - {{(CNT_W - 1) {1'b0}}, take && pick_found};
  end

endmodule
