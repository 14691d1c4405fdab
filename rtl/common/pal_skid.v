// Two-entry skid buffer

module pal_skid #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output reg              in_ready,
    input  wire [WIDTH-1:0] in_data,
    output reg              out_valid,
    input  wire             out_ready,
    output reg  [WIDTH-1:0] out_data
);

  reg              skid_valid;
  reg  [WIDTH-1:0] skid_data;
  reg              skid_valid_next;
  wire             push;
  wire             out_free;

  assign push     = in_valid & in_ready;
  assign out_free = ~out_valid | out_ready;

  always @(*) begin
    if (out_free) skid_valid_next = 1'b0;
    else skid_valid_next = skid_valid | push;
  end

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready   <= 1'b0;
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      in_ready   <= ~skid_valid_next;
      skid_valid <= skid_valid_next;
      if (out_free) out_valid <= skid_valid | push;
    end
  end

  // Data path
  always @(posedge clk) begin
    if (out_free) begin
      if (skid_valid) out_data <= skid_data;
      else if (push) out_data <= in_data;
    end
    if (!out_free && push) skid_data <= in_data;
  end

endmodule
