// CRC-32 constants

// zlib CRC-32: reflected polynomial, preset and final inversion
localparam [31:0] PAL_CRC_POLY = 32'hEDB88320;
localparam [31:0] PAL_CRC_PRESET = 32'hFFFFFFFF;
