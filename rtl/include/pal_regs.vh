// APB register map

localparam PAL_APB_ADDR_W = 12;
localparam PAL_APB_DATA_W = 32;

// Global registers
localparam [11:0] PAL_REG_CTRL = 12'h000;
localparam [11:0] PAL_REG_STATUS = 12'h004;
localparam [11:0] PAL_REG_IRQ_STATUS = 12'h008;
localparam [11:0] PAL_REG_IRQ_ENABLE = 12'h00C;
localparam [11:0] PAL_REG_BE_MAX = 12'h010;
localparam [11:0] PAL_REG_WINDOW = 12'h014;
localparam [11:0] PAL_REG_REPLAY_TIMER = 12'h018;
localparam [11:0] PAL_REG_COAL_BOUND = 12'h01C;
localparam [11:0] PAL_REG_REFRESH = 12'h020;
localparam [11:0] PAL_REG_REPLAY_THRESH = 12'h024;
localparam [11:0] PAL_REG_RETRAIN_LIMIT = 12'h028;
localparam [11:0] PAL_REG_RETRAIN_TIMEOUT = 12'h02C;
localparam [11:0] PAL_REG_TAGS = 12'h030;

// Per-class arrays, eight words each, class c at base + 4c
localparam [11:0] PAL_REG_MIN = 12'h100;
localparam [11:0] PAL_REG_ALPHA = 12'h120;
localparam [11:0] PAL_REG_CREDIT_CAP = 12'h140;
localparam [11:0] PAL_REG_QUANTUM = 12'h160;
localparam [11:0] PAL_REG_RX_ALLOC = 12'h180;
localparam [11:0] PAL_REG_CREDIT_LIMIT = 12'h1A0;

// Event counters, counter i at base + 4i
localparam [11:0] PAL_REG_COUNTERS = 12'h200;
localparam PAL_CNT_CRC_ERR = 0;
localparam PAL_CNT_SEQ_ERR = 1;
localparam PAL_CNT_HDR_ERR = 2;
localparam PAL_CNT_DUP = 3;
localparam PAL_CNT_NAK_SENT = 4;
localparam PAL_CNT_NAK_RCVD = 5;
localparam PAL_CNT_REWIND = 6;
localparam PAL_CNT_TIMER_REPLAY = 7;
localparam PAL_CNT_RETRAIN = 8;
localparam PAL_CNT_FLIT_SENT = 9;
localparam PAL_CNT_FLIT_RCVD = 10;
localparam PAL_CNT_BE_DROP = 11;
localparam PAL_CNT_OVERSIZE = 12;
localparam PAL_CNT_CREDIT_ERR = 13;
localparam PAL_CNT_LOST_CELLS = 14;
localparam PAL_COUNTERS = 15;

// CTRL fields, write one to start
localparam PAL_CTRL_REINIT_BIT = 0;
localparam PAL_CTRL_RETRAIN_BIT = 1;

// STATUS fields
localparam PAL_STATUS_STATE_LSB = 0;
localparam PAL_STATUS_LINK_UP_BIT = 4;
localparam PAL_STATUS_RETRAIN_REQ_BIT = 5;
localparam PAL_STATUS_FLUSH_BIT = 6;
localparam PAL_STATUS_REWINDS_LSB = 8;
localparam PAL_STATUS_RETRAINS_LSB = 16;

// Interrupt causes
localparam PAL_IRQ_FAILED_BIT = 0;
localparam PAL_IRQ_LINK_DOWN_BIT = 1;
localparam PAL_IRQ_PEER_INIT_BIT = 2;
localparam PAL_IRQ_CREDIT_ERR_BIT = 3;
localparam PAL_IRQ_LOST_BIT = 4;
localparam PAL_IRQ_W = 5;

// Reset values
localparam [11:0] PAL_RST_BE_MAX = 12'd32;
localparam [6:0] PAL_RST_WINDOW = 7'd96;
localparam [15:0] PAL_RST_REPLAY_TIMER = 16'd512;
localparam [15:0] PAL_RST_COAL_BOUND = 16'd32;
localparam [15:0] PAL_RST_REFRESH = 16'd1024;
localparam [7:0] PAL_RST_REPLAY_THRESH = 8'd8;
localparam [7:0] PAL_RST_RETRAIN_LIMIT = 8'd4;
localparam [19:0] PAL_RST_RETRAIN_TIMEOUT = 20'd8192;
localparam [11:0] PAL_RST_MIN = 12'd64;
localparam [2:0] PAL_RST_ALPHA = 3'd3;
localparam [11:0] PAL_RST_CREDIT_CAP = 12'd64;
localparam [7:0] PAL_RST_QUANTUM = 8'd15;
localparam [10:0] PAL_RST_RX_ALLOC = 11'd128;
localparam [10:0] PAL_RST_CREDIT_LIMIT = 11'd128;
