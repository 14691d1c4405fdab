// Flit layout

// Byte positions in a flit
localparam PAL_HDR_BYTE = 0;
localparam PAL_SLOT0_BYTE = 4;
localparam PAL_CRED_BYTE = 244;
localparam PAL_CRC0_BYTE = 248;
localparam PAL_CRC1_BYTE = 252;
localparam PAL_CRC0_LEN = 128;
localparam PAL_CRC1_START = 128;
localparam PAL_CRC1_LEN = 120;

// Header word
localparam PAL_HDR_SEQ_LSB = 0;
localparam PAL_HDR_ACK_LSB = 10;
localparam PAL_HDR_NAK_BIT = 20;
localparam PAL_HDR_CLASS_LSB = 21;
localparam PAL_HDR_SLOTS_LSB = 24;
localparam PAL_HDR_EOP_LSB = 28;
localparam PAL_EOP_W = 4;

// Control subtypes, carried in the class field of a flit with no slots
localparam PAL_CTRL_NORMAL = 3'd0;
localparam PAL_CTRL_INIT = 3'd1;
localparam PAL_CTRL_INIT_ACK = 3'd2;

// Credit entry, two to a credit field
localparam PAL_CRED_ENTRY_W = 16;
localparam PAL_CRED_TOTAL_LSB = 0;
localparam PAL_CRED_CLASS_LSB = 12;
localparam PAL_CRED_VALID_BIT = 15;

// INIT and INIT_ACK reuse the sequence, ack and credit fields
localparam PAL_INIT_TAG_LSB = 0;
localparam PAL_INIT_ECHO_LSB = 10;
localparam PAL_INIT_ACTIVE_BIT = 0;

`include "pal_crc32.vh"
