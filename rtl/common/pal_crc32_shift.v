// CRC-32 zero-byte shift

module pal_crc32_shift #(
    parameter BYTES = 64
) (
    input  wire [31:0] crc_in,
    output wire [31:0] crc_out
);

  `include "pal_flit.vh"

  // Build the mask of output bit j over the register after BYTES zero bytes
  function [31:0] shift_mask;
    input [4:0] bit_j;
    integer k;
    reg [31:0] state;
    begin
      shift_mask = 32'd0;
      state = PAL_CRC_POLY;
      for (k = 8 * BYTES - 1; k >= 0; k = k - 1) begin
        if (k < 32) shift_mask[k] = state[bit_j];
        state = (state >> 1) ^ (state[0] ? PAL_CRC_POLY : 32'd0);
      end
    end
  endfunction

  genvar j;
  generate
    for (j = 0; j < 32; j = j + 1) begin : g_bit
      localparam [31:0] MASK = shift_mask(j);
      assign crc_out[j] = ^(MASK & crc_in);
    end
  endgenerate

endmodule
