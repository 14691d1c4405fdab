// Cell store bank free map

module pal_cell_bitmap #(
    parameter ROWS = 256,
    parameter ROW_W = 8,
    parameter FREES = 5,
    parameter USED_ROWS = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clear,
    input  wire                   alloc,
    input  wire [      FREES-1:0] free_valid,
    input  wire [FREES*ROW_W-1:0] free_row,
    output reg                    cand_valid,
    output reg  [      ROW_W-1:0] cand_row
);

  // Rows below USED_ROWS leave reset in use
  localparam [ROWS-1:0] RESET_MAP = {ROWS{1'b1}} << USED_ROWS;
  localparam integer USED_ROWS_INT = USED_ROWS;
  localparam [ROW_W-1:0] RESET_ROW = USED_ROWS_INT[ROW_W-1:0];

  reg     [       ROWS-1:0] free_map;
  reg     [      FREES-1:0] free_valid_s1;
  reg     [FREES*ROW_W-1:0] free_row_s1;
  reg     [       ROWS-1:0] freed_s1;
  reg     [       ROWS-1:0] taken;
  wire    [       ROWS-1:0] map_keep;
  wire    [       ROWS-1:0] map_take;
  wire                      keep_found;
  wire    [      ROW_W-1:0] keep_row;
  wire                      take_found;
  wire    [      ROW_W-1:0] take_row;
  integer                   k;

  // Register the frees to keep their decoders out of the search below. A
  // freed row becomes a candidate one cycle later and counts as free meanwhile.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_valid_s1 <= {FREES{1'b0}};
    else if (clear) free_valid_s1 <= {FREES{1'b0}};
    else free_valid_s1 <= free_valid;
  end

  always @(posedge clk) begin
    free_row_s1 <= free_row;
  end

  // Decode the rows freed last cycle
  always @(*) begin
    freed_s1 = {ROWS{1'b0}};
    for (k = 0; k < FREES; k = k + 1) begin
      if (free_valid_s1[k]) freed_s1[free_row_s1[k*ROW_W+:ROW_W]] = 1'b1;
    end
  end

  // Mark the row offered now
  always @(*) begin
    taken = {ROWS{1'b0}};
    taken[cand_row] = 1'b1;
  end

  // Search both outcomes of the allocation so that it selects late
  assign map_keep = free_map | freed_s1;
  assign map_take = (free_map & ~taken) | freed_s1;

  pal_ffs #(
      .N(ROWS),
      .W(ROW_W)
  ) u_ffs_keep (
      .in   (map_keep),
      .found(keep_found),
      .index(keep_row)
  );

  pal_ffs #(
      .N(ROWS),
      .W(ROW_W)
  ) u_ffs_take (
      .in   (map_take),
      .found(take_found),
      .index(take_row)
  );

  // Update the map and the next candidate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map   <= RESET_MAP;
      cand_valid <= 1'b1;
      cand_row   <= RESET_ROW;
    end else if (clear) begin
      free_map   <= RESET_MAP;
      cand_valid <= 1'b1;
      cand_row   <= RESET_ROW;
    end else if (alloc) begin
      free_map   <= map_take;
      cand_valid <= take_found;
      cand_row   <= take_row;
    end else begin
      free_map   <= map_keep;
      cand_valid <= keep_found;
      cand_row   <= keep_row;
    end
  end

endmodule
