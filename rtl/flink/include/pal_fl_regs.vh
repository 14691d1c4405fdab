// Flit link register map

localparam PAL_FL_APB_ADDR_W = 12;
localparam PAL_FL_APB_DATA_W = 32;

// Control, status and interrupt
localparam [11:0] PAL_FL_REG_CTRL = 12'h000;
localparam [11:0] PAL_FL_REG_STATUS = 12'h004;
localparam [11:0] PAL_FL_REG_IRQ_STATUS = 12'h008;
localparam [11:0] PAL_FL_REG_IRQ_ENABLE = 12'h00C;

// Settings
localparam [11:0] PAL_FL_REG_WINDOW = 12'h010;
localparam [11:0] PAL_FL_REG_REPLAY_TIMER = 12'h014;
localparam [11:0] PAL_FL_REG_NAK_RETRY = 12'h018;
localparam [11:0] PAL_FL_REG_ACK_BOUND = 12'h01C;
localparam [11:0] PAL_FL_REG_REFRESH = 12'h020;
localparam [11:0] PAL_FL_REG_RETRAIN_THRESH = 12'h024;
localparam [11:0] PAL_FL_REG_RETRAIN_LIMIT = 12'h028;
localparam [11:0] PAL_FL_REG_RETRAIN_TIMEOUT = 12'h02C;

// Read-only state
localparam [11:0] PAL_FL_REG_TAGS = 12'h030;
localparam [11:0] PAL_FL_REG_TX_SEQ = 12'h034;
localparam [11:0] PAL_FL_REG_RX_SEQ = 12'h038;

// Event counters, counter i at base + 4i
localparam [11:0] PAL_FL_REG_COUNTERS = 12'h100;
localparam PAL_FL_CNT_CORR_BYTES = 0;
localparam PAL_FL_CNT_CORR_FLITS = 1;
localparam PAL_FL_CNT_UNCORR = 2;
localparam PAL_FL_CNT_CRC_ERR = 3;
localparam PAL_FL_CNT_HDR_ERR = 4;
localparam PAL_FL_CNT_CUT = 5;
localparam PAL_FL_CNT_DUP = 6;
localparam PAL_FL_CNT_SNAK_SENT = 7;
localparam PAL_FL_CNT_GNAK_SENT = 8;
localparam PAL_FL_CNT_SNAK_RCVD = 9;
localparam PAL_FL_CNT_GNAK_RCVD = 10;
localparam PAL_FL_CNT_REPLAYED = 11;
localparam PAL_FL_CNT_TIMER_REWIND = 12;
localparam PAL_FL_CNT_RETRAIN = 13;
localparam PAL_FL_CNT_TX_LOST = 14;
localparam PAL_FL_CNT_RX_LOST = 15;
localparam PAL_FL_CNT_FRAMING = 16;
localparam PAL_FL_COUNTERS = 17;

// CTRL fields, write one to start
localparam PAL_FL_CTRL_REINIT_BIT = 0;
localparam PAL_FL_CTRL_RETRAIN_BIT = 1;

// STATUS fields
localparam PAL_FL_STATUS_STATE_LSB = 0;
localparam PAL_FL_STATUS_LINK_UP_BIT = 4;
localparam PAL_FL_STATUS_RETRAIN_REQ_BIT = 5;
localparam PAL_FL_STATUS_REWINDS_LSB = 8;
localparam PAL_FL_STATUS_RETRAINS_LSB = 16;

// TAGS fields
localparam PAL_FL_TAGS_LOCAL_LSB = 0;
localparam PAL_FL_TAGS_PEER_LSB = 16;
localparam PAL_FL_TAGS_PEER_VALID_BIT = 31;

// TX_SEQ and RX_SEQ fields
localparam PAL_FL_TX_SEQ_OLDEST_LSB = 0;
localparam PAL_FL_TX_SEQ_NEXT_LSB = 16;
localparam PAL_FL_RX_SEQ_EXPECTED_LSB = 0;
localparam PAL_FL_RX_SEQ_DELIVER_LSB = 16;

// Interrupt causes
localparam PAL_FL_IRQ_FAILED_BIT = 0;
localparam PAL_FL_IRQ_LOST_BIT = 1;
localparam PAL_FL_IRQ_FRAMING_BIT = 2;
localparam PAL_FL_IRQ_W = 3;

// Reset values
localparam [7:0] PAL_FL_RST_WINDOW = 8'd128;
localparam [15:0] PAL_FL_RST_REPLAY_TIMER = 16'd1024;
localparam [15:0] PAL_FL_RST_NAK_RETRY = 16'd200;
localparam [15:0] PAL_FL_RST_ACK_BOUND = 16'd32;
localparam [15:0] PAL_FL_RST_REFRESH = 16'd256;
localparam [7:0] PAL_FL_RST_RETRAIN_THRESH = 8'd8;
localparam [7:0] PAL_FL_RST_RETRAIN_LIMIT = 8'd4;
localparam [19:0] PAL_FL_RST_RETRAIN_TIMEOUT = 20'd8192;
