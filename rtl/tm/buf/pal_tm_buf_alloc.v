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
  reg [BANKS-1:0] after_last;
  wire [BANKS-1:0] below_cap;
  wire [BANKS-1:0] not_written;
  wire [BANKS-1:0] pref_req;
  wire [BANKS-1:0] cap_req;
  wire [BANKS-1:0] pick_req;
  wire [BANK_W-1:0] late_bank;
  wire [BANK_W-1:0] early_bank;
  wire [BANK_W-1:0] pick_bank;
  wire late_found;
  wire early_found;
  wire take_now;

  // Eligible banks, from the three rules in order
  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_elig
      assign below_cap[g]   = reserved[g] < CAP;
      assign not_written[g] = !(wr_bank_valid_s3 && (wr_bank_s3 == g[BANK_W-1:0]));
    end
  endgenerate

  assign pref_req = cand_valid & below_cap & not_written;
  assign cap_req  = cand_valid & below_cap;
  assign pick_req = (|pref_req) ? pref_req : ((|cap_req) ? cap_req : cand_valid);

  // Round robin: the first eligible bank after the last take, else the first of all
  pal_ffs #(
      .N(BANKS),
      .W(BANK_W)
  ) u_pick_late (
      .in   (pick_req & after_last),
      .found(late_found),
      .index(late_bank)
  );

  pal_ffs #(
      .N(BANKS),
      .W(BANK_W)
  ) u_pick_early (
      .in   (pick_req),
      .found(early_found),
      .index(early_bank)
  );

  assign pick_bank = late_found ? late_bank : early_bank;
  assign alloc_valid = |cand_valid;
  assign alloc_cell = {cand_row[pick_bank*ROW_W+:ROW_W], pick_bank};
  assign take_now = take && early_found;

  // Move the order on at each take: mark the banks after the one taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_last <= {BANKS{1'b0}};
    else if (take_now)
      after_last <= ~(({{(BANKS - 1) {1'b0}}, 1'b1} << pick_bank << 1) - {{(BANKS - 1) {1'b0}}, 1'b1});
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
          .alloc     (take_now && (pick_bank == g[BANK_W-1:0])),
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

      // Form both outcomes of the take ahead of the late pick
      wire [RSV_W-1:0] kept;
      wire [RSV_W-1:0] bumped;
      assign kept   = reserved[g] - {{(RSV_W - 2) {1'b0}}, released};
      assign bumped = kept + {{(RSV_W - 1) {1'b0}}, 1'b1};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) reserved[g] <= RSV_AT_RESET;
        else if (take_now && (pick_bank == g[BANK_W-1:0])) reserved[g] <= bumped;
        else reserved[g] <= kept;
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
      free_cells <= free_cells + {{(CNT_W - 2) {1'b0}}, freed} - {{(CNT_W - 1) {1'b0}}, take_now};
  end

endmodule
