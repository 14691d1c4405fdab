// CRC-32 slice

module pal_crc32_slice #(
    parameter BYTES = 64
) (
    input  wire [       31:0] crc_in,
    input  wire [8*BYTES-1:0] data,
    output wire [       31:0] crc_out
);

  `include "pal_crc32.vh"

  localparam CRC_W = 32;
  localparam BIT_INDEX_W = 5;

  // Build the mask of output bit j over the bit stream. The register contribution
  // reuses the first 32 stream columns, so BYTES must be at least 4.
  function [8*BYTES-1:0] crc_mask;
    input [BIT_INDEX_W-1:0] bit_j;
    integer k;
    reg [CRC_W-1:0] state;
    begin
      crc_mask = {8 * BYTES{1'b0}};
      state = PAL_CRC_POLY;
      for (k = 8 * BYTES - 1; k >= 0; k = k - 1) begin
        crc_mask[k] = state[bit_j];
        state = (state >> 1) ^ (state[0] ? PAL_CRC_POLY : {CRC_W{1'b0}});
      end
    end
  endfunction

  genvar j;
  generate
    for (j = 0; j < CRC_W; j = j + 1) begin : g_bit
      localparam [8*BYTES-1:0] MASK = crc_mask(j);
      assign crc_out[j] = (^(MASK & data)) ^ (^(MASK[CRC_W-1:0] & crc_in));
    end
  endgenerate

endmodule
