// One-read one-write RAM wrapper

module pal_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output reg  [ WIDTH-1:0] rdata,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

  localparam MACRO_LIMIT = 4096;
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = 7;

  generate
    if (DEPTH * WIDTH > MACRO_LIMIT) begin : g_macro
      // Pack narrow words four to a macro row and select them with the write mask
      localparam PACKED = (WIDTH <= 16) ? 1 : 0;
      localparam LANE_SH = PACKED ? 2 : 0;
      localparam LANES = PACKED ? 4 : 1;
      localparam COLS = PACKED ? 1 : (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_BITS = COLS * MACRO_WIDTH;
      localparam LANE_BITS = ROW_BITS / LANES;
      localparam ROW_W = ADDR_W - LANE_SH;
      localparam ROW_DEPTH = (DEPTH + LANES - 1) / LANES;
      localparam DEEP = (ROW_DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam MA_W = (ROW_W < MACRO_ADDR_W) ? ROW_W : MACRO_ADDR_W;
      localparam HI_W = (ROW_W > MACRO_ADDR_W) ? ROW_W - MACRO_ADDR_W : 1;
      localparam LSEL_W = PACKED ? 2 : 1;

      wire    [DEEP*ROW_BITS-1:0] deep_rdata;
      wire    [     ROW_BITS-1:0] row_wdata;
      wire    [     ROW_BITS-1:0] row_wmask;
      wire    [        ROW_W-1:0] rd_row;
      wire    [        ROW_W-1:0] wr_row;
      wire    [ MACRO_ADDR_W-1:0] rd_macro_addr;
      wire    [ MACRO_ADDR_W-1:0] wr_macro_addr;
      wire    [         HI_W-1:0] rd_hi;
      wire    [         HI_W-1:0] wr_hi;
      wire    [       LSEL_W-1:0] wr_lane;
      reg     [         HI_W-1:0] rd_hi_s1;
      reg     [     ROW_BITS-1:0] rd_row_data;
      integer                     d;

      assign rd_row = raddr[ADDR_W-1:LANE_SH];
      assign wr_row = waddr[ADDR_W-1:LANE_SH];

      if (PACKED) begin : g_lane
        assign wr_lane = waddr[1:0];
      end else begin : g_no_lane
        assign wr_lane = 1'b0;
      end

      if (ROW_W > MACRO_ADDR_W) begin : g_hi
        assign rd_hi = rd_row[ROW_W-1:MACRO_ADDR_W];
        assign wr_hi = wr_row[ROW_W-1:MACRO_ADDR_W];
        assign rd_macro_addr = rd_row[MACRO_ADDR_W-1:0];
        assign wr_macro_addr = wr_row[MACRO_ADDR_W-1:0];
      end else if (ROW_W == MACRO_ADDR_W) begin : g_fit
        assign rd_hi = 1'b0;
        assign wr_hi = 1'b0;
        assign rd_macro_addr = rd_row;
        assign wr_macro_addr = wr_row;
      end else begin : g_short
        assign rd_hi = 1'b0;
        assign wr_hi = 1'b0;
        assign rd_macro_addr = {{(MACRO_ADDR_W - MA_W) {1'b0}}, rd_row};
        assign wr_macro_addr = {{(MACRO_ADDR_W - MA_W) {1'b0}}, wr_row};
      end

      // Spread the word over every lane and enable only the addressed one
      wire [LANE_BITS-1:0] lane_wdata;
      wire [LANE_BITS-1:0] lane_wmask;
      reg [ROW_BITS-1:0] row_wmask_comb;
      integer l;

      if (WIDTH < LANE_BITS) begin : g_pad
        assign lane_wdata = {{(LANE_BITS - WIDTH) {1'b0}}, wdata};
        assign lane_wmask = {{(LANE_BITS - WIDTH) {1'b0}}, {WIDTH{1'b1}}};
      end else begin : g_full
        assign lane_wdata = wdata;
        assign lane_wmask = {LANE_BITS{1'b1}};
      end

      always @(*) begin
        for (l = 0; l < LANES; l = l + 1) begin
          row_wmask_comb[l*LANE_BITS+:LANE_BITS] = (wr_lane == l[LSEL_W-1:0]) ? lane_wmask : {LANE_BITS{1'b0}};
        end
      end

      assign row_wdata = {LANES{lane_wdata}};
      assign row_wmask = row_wmask_comb;

      always @(posedge clk) begin
        if (ren) rd_hi_s1 <= rd_hi;
      end

      // Select the macro row of the last read
      always @(*) begin
        rd_row_data = deep_rdata[ROW_BITS-1:0];
        for (d = 1; d < DEEP; d = d + 1) begin
          if (rd_hi_s1 == d[HI_W-1:0]) rd_row_data = deep_rdata[d*ROW_BITS+:ROW_BITS];
        end
      end

      // Select the lane of the last read
      if (PACKED) begin : g_lane_read
        reg [1:0] rd_lane_s1;

        always @(posedge clk) begin
          if (ren) rd_lane_s1 <= raddr[1:0];
        end

        always @(*) begin
          rdata = rd_row_data[rd_lane_s1*LANE_BITS+:WIDTH];
        end
      end else begin : g_row_read
        always @(*) begin
          rdata = rd_row_data[WIDTH-1:0];
        end
      end

      genvar dp, col;
      for (dp = 0; dp < DEEP; dp = dp + 1) begin : g_deep
        wire deep_ren;
        wire deep_wen;
        assign deep_ren = ren && (rd_hi == dp[HI_W-1:0]);
        assign deep_wen = wen && (wr_hi == dp[HI_W-1:0]);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (deep_ren),
              .wen_in   (deep_wen),
              .raddr_in (rd_macro_addr),
              .waddr_in (wr_macro_addr),
              .wdata_in (row_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (row_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(deep_rdata[dp*ROW_BITS+col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (wen) mem[waddr] <= wdata;
        if (ren) rdata <= mem[raddr];
      end
    end
  endgenerate

endmodule
