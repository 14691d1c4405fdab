// CRC slice left open for the unit proof

module pal_crc32_slice #(
    parameter BYTES = 64
) (
    input  wire [       31:0] crc_in,
    input  wire [8*BYTES-1:0] data,
    output wire [       31:0] crc_out
);

  // Leave the result undriven so the proof treats it as a free value
  wire [31:0] crc_free;
  assign crc_out = crc_free;

endmodule
