// CRC-32 zero-byte shift

module pal_crc32_shift #(
    parameter BYTES = 64
) (
    input  wire [31:0] crc_in,
    output wire [31:0] crc_out
);

  `include "pal_crc32.vh"

  localparam CRC_W = 32;
  localparam BIT_INDEX_W = 5;

  // Build the mask of output bit j over the register after BYTES zero bytes
  function [CRC_W-1:0] shift_mask;
    input [BIT_INDEX_W-1:0] bit_j;
    integer k;
    reg [CRC_W-1:0] state;
    begin
      shift_mask = {CRC_W{1'b0}};
      state = PAL_CRC_POLY;
      for (k = 8 * BYTES - 1; k >= 0; k = k - 1) begin
        if (k < CRC_W) shift_mask[k] = state[bit_j];
        state = (state >> 1) ^ (state[0] ? PAL_CRC_POLY : {CRC_W{1'b0}});
      end
    end
  endfunction

  genvar j;
  generate
    for (j = 0; j < CRC_W; j = j + 1) begin : g_bit
      localparam [CRC_W-1:0] MASK = shift_mask(j);
      assign crc_out[j] = ^(MASK & crc_in);
    end
  endgenerate

endmodule
