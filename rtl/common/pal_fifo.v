// Flop FIFO with registered head

module pal_fifo #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             in_valid,
    output reg              in_ready,
    input  wire [WIDTH-1:0] in_data,
    output reg              out_valid,
    input  wire             out_ready,
    output reg  [WIDTH-1:0] out_data,
    output reg  [ ADDR_W:0] count
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST = LAST_INDEX[ADDR_W-1:0];
  localparam integer DEPTH_INT = DEPTH;
  localparam [ADDR_W:0] FULL = DEPTH_INT[ADDR_W:0];
  localparam [ADDR_W:0] ONE = {{ADDR_W{1'b0}}, 1'b1};

  reg  [ WIDTH-1:0] mem        [0:DEPTH-1];
  reg  [ADDR_W-1:0] wr_ptr;
  reg  [ADDR_W-1:0] rd_ptr;
  wire [ADDR_W-1:0] wr_ptr_inc;
  wire [ADDR_W-1:0] rd_ptr_inc;
  wire              push;
  wire              pop;
  reg  [  ADDR_W:0] count_next;

  assign push       = in_valid & in_ready;
  assign pop        = out_valid & out_ready;
  assign wr_ptr_inc = (wr_ptr == LAST) ? {ADDR_W{1'b0}} : wr_ptr + 1'b1;
  assign rd_ptr_inc = (rd_ptr == LAST) ? {ADDR_W{1'b0}} : rd_ptr + 1'b1;

  always @(*) begin
    case ({
      push, pop
    })
      2'b10:   count_next = count + ONE;
      2'b01:   count_next = count - ONE;
      default: count_next = count;
    endcase
  end

  // Pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= {ADDR_W{1'b0}};
      rd_ptr    <= {ADDR_W{1'b0}};
      count     <= {(ADDR_W + 1) {1'b0}};
      out_valid <= 1'b0;
      in_ready  <= 1'b0;
    end else if (clear) begin
      wr_ptr    <= {ADDR_W{1'b0}};
      rd_ptr    <= {ADDR_W{1'b0}};
      count     <= {(ADDR_W + 1) {1'b0}};
      out_valid <= 1'b0;
      in_ready  <= 1'b1;
    end else begin
      if (push) wr_ptr <= wr_ptr_inc;
      if (pop) rd_ptr <= rd_ptr_inc;
      count     <= count_next;
      out_valid <= count_next != {(ADDR_W + 1) {1'b0}};
      in_ready  <= count_next != FULL;
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) mem[wr_ptr] <= in_data;
  end

  // Select the entry after the head by compare, so a depth that is not a
  // power of two never reads past the array
  reg     [WIDTH-1:0] next_head;
  integer             k;

  always @(*) begin
    next_head = mem[0];
    for (k = 1; k < DEPTH; k = k + 1) begin
      if (rd_ptr_inc == k[ADDR_W-1:0]) next_head = mem[k];
    end
  end

  // Keep the head in a register. After a pop the next entry comes from the
  // array, or straight from the input when the array held only the head.
  always @(posedge clk) begin
    if (pop) begin
      if (count == ONE) out_data <= in_data;
      else out_data <= next_head;
    end else if (!out_valid) begin
      out_data <= in_data;
    end
  end

endmodule
