// Single-port RAM wrapper

module pal_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  localparam MACRO_LIMIT = 4096;
  localparam MACRO_DEPTH = 256;
  localparam MACRO_WIDTH = 256;
  localparam MACRO_ADDR_W = 8;
  localparam NARROW_WIDTH = 32;

  generate
    if (DEPTH * WIDTH > MACRO_LIMIT && DEPTH == MACRO_DEPTH && WIDTH <= NARROW_WIDTH) begin : g_narrow
      wire [NARROW_WIDTH-1:0] macro_rdata;

      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr[MACRO_ADDR_W-1:0]),
          .wd_in  ({{(NARROW_WIDTH - WIDTH) {1'b0}}, wdata}),
          .rd_out (macro_rdata)
      );

      always @(*) rdata = macro_rdata[WIDTH-1:0];
    end else if (DEPTH * WIDTH > MACRO_LIMIT) begin : g_macro
      localparam ROWS = DEPTH / MACRO_DEPTH;
      localparam COLS = WIDTH / MACRO_WIDTH;
      localparam HI_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;

      wire    [ROWS*WIDTH-1:0] row_rdata;
      wire    [      HI_W-1:0] addr_hi;
      reg     [      HI_W-1:0] rd_row_s1;
      integer                  r;

      if (ADDR_W > MACRO_ADDR_W) begin : g_hi
        assign addr_hi = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_no_hi
        assign addr_hi = {HI_W{1'b0}};
      end

      // Remember which macro row answered the last read
      always @(posedge clk) begin
        if (ce && !we) rd_row_s1 <= addr_hi;
      end

      always @(*) begin
        rdata = row_rdata[WIDTH-1:0];
        for (r = 1; r < ROWS; r = r + 1) begin
          if (rd_row_s1 == r[HI_W-1:0]) rdata = row_rdata[r*WIDTH+:WIDTH];
        end
      end

      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_ce;
        assign row_ce = ce && (addr_hi == row[HI_W-1:0]);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row*WIDTH+col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (ce && we) mem[addr] <= wdata;
        if (ce && !we) rdata <= mem[addr];
      end
    end
  endgenerate

endmodule
