// Flit link flit layout

// Byte positions in a flit
localparam PAL_FL_HDR_BYTE = 236;
localparam PAL_FL_CRC_BYTE = 244;
localparam PAL_FL_PAR_BYTE = 248;
localparam PAL_FL_CRC_LEN = 244;

// The same fields as bit offsets within beat 3
localparam PAL_FL_B3_HDR_LSB = 352;
localparam PAL_FL_B3_CRC_LSB = 416;
localparam PAL_FL_B3_PAR_LSB = 448;
localparam PAL_FL_B3_PAYLOAD_BITS = 352;

// Header word, 64 bits, little-endian from byte 236
localparam PAL_FL_HDR_W = 64;
localparam PAL_FL_HDR_SEQ_LSB = 0;
localparam PAL_FL_HDR_ACK_LSB = 10;
localparam PAL_FL_HDR_TYPE_LSB = 20;
localparam PAL_FL_HDR_NAK_LSB = 23;
localparam PAL_FL_HDR_NAK_FIRST_LSB = 25;
localparam PAL_FL_HDR_NAK_CNT_LSB = 35;
localparam PAL_FL_HDR_TAG_LSB = 39;
localparam PAL_FL_HDR_ECHO_LSB = 49;
localparam PAL_FL_HDR_RSVD_LSB = 59;
localparam PAL_FL_HDR_RSVD_W = 5;

// Flit types; 4 to 7 are impossible
localparam PAL_FL_TYPE_W = 3;
localparam [2:0] PAL_FL_TYPE_DATA = 3'd0;
localparam [2:0] PAL_FL_TYPE_CTRL = 3'd1;
localparam [2:0] PAL_FL_TYPE_INIT = 3'd2;
localparam [2:0] PAL_FL_TYPE_INIT_ACK = 3'd3;

// NAK kinds; 3 is impossible
localparam PAL_FL_NAK_W = 2;
localparam [1:0] PAL_FL_NAK_NONE = 2'd0;
localparam [1:0] PAL_FL_NAK_SEL = 2'd1;
localparam [1:0] PAL_FL_NAK_GOBACK = 2'd2;
