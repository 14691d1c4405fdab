// Traffic manager register map

localparam PAL_TM_APB_ADDR_W = 12;
localparam PAL_TM_APB_DATA_W = 32;

// Control, status and interrupt
localparam [11:0] PAL_TM_REG_CTRL = 12'h000;
localparam [11:0] PAL_TM_REG_STATUS = 12'h004;
localparam [11:0] PAL_TM_REG_IRQ_STATUS = 12'h008;
localparam [11:0] PAL_TM_REG_IRQ_ENABLE = 12'h00C;

// Block settings and pool status
localparam [11:0] PAL_TM_REG_SHARED = 12'h010;
localparam [11:0] PAL_TM_REG_MAX_LEN = 12'h014;
localparam [11:0] PAL_TM_REG_LOSSLESS = 12'h018;
localparam [11:0] PAL_TM_REG_SP = 12'h01C;
localparam [11:0] PAL_TM_REG_POOL = 12'h020;

// Per-queue window
localparam [11:0] PAL_TM_REG_QUEUE_SEL = 12'h030;
localparam [11:0] PAL_TM_REG_QUEUE_RATE = 12'h034;
localparam [11:0] PAL_TM_REG_QUEUE_BURST = 12'h038;
localparam [11:0] PAL_TM_REG_QUEUE_CELLS = 12'h03C;
localparam [11:0] PAL_TM_REG_QUEUE_BYTES = 12'h040;

// Per-class arrays, class c at base + 4c
localparam [11:0] PAL_TM_REG_MIN = 12'h080;
localparam [11:0] PAL_TM_REG_ALPHA = 12'h0A0;
localparam [11:0] PAL_TM_REG_HEADROOM = 12'h0C0;
localparam [11:0] PAL_TM_REG_XON_DELTA = 12'h0E0;
localparam [11:0] PAL_TM_REG_QUANTUM = 12'h100;
localparam [11:0] PAL_TM_REG_CLASS_USE = 12'h120;

// Per-port arrays, port p at base + 4p
localparam [11:0] PAL_TM_REG_PORT_RATE = 12'h140;
localparam [11:0] PAL_TM_REG_PORT_BURST = 12'h160;

// Counter arrays, entry i at base + 4i
localparam [11:0] PAL_TM_REG_TAKEN = 12'h200;
localparam [11:0] PAL_TM_REG_DROPPED = 12'h220;
localparam [11:0] PAL_TM_REG_SENT_PKTS = 12'h240;
localparam [11:0] PAL_TM_REG_SENT_BYTES = 12'h260;
localparam [11:0] PAL_TM_REG_CUTS = 12'h280;

// CUTS entries; 0 to 4 follow the cut cause codes
localparam PAL_TM_CNT_ABORT = 0;
localparam PAL_TM_CNT_OVERSIZE = 1;
localparam PAL_TM_CNT_KEEP_FAULT = 2;
localparam PAL_TM_CNT_LOSSY_CUT = 3;
localparam PAL_TM_CNT_OVERRUN = 4;
localparam PAL_TM_CNT_RESET_DROP = 5;
localparam PAL_TM_CUT_COUNTERS = 6;

// CTRL fields
localparam PAL_TM_CTRL_ENABLE_BIT = 0;

// STATUS fields
localparam PAL_TM_STATUS_XOFF_LSB = 0;

// POOL fields
localparam PAL_TM_POOL_FREE_LSB = 0;
localparam PAL_TM_POOL_SHARED_USED_LSB = 16;

// QUEUE_CELLS and CLASS_USE fields
localparam PAL_TM_QUEUE_CELLS_LSB = 0;
localparam PAL_TM_QUEUE_PKTS_LSB = 16;
localparam PAL_TM_CLASS_USE_CELLS_LSB = 0;
localparam PAL_TM_CLASS_USE_HEADROOM_LSB = 16;

// Field widths
localparam PAL_TM_CELLS_FIELD_W = 13;
localparam PAL_TM_MAX_LEN_FIELD_W = 14;
localparam PAL_TM_QUEUE_SEL_W = 6;
localparam PAL_TM_QUEUE_BYTES_W = 19;

// Interrupt causes
localparam PAL_TM_IRQ_OVERRUN_BIT = 0;
localparam PAL_TM_IRQ_KEEP_FAULT_BIT = 1;
localparam PAL_TM_IRQ_OVERSIZE_BIT = 2;
localparam PAL_TM_IRQ_W = 3;

// Reset values; SHARED is what the other reset values leave
localparam PAL_TM_RST_ENABLE = 1'b1;
localparam [12:0] PAL_TM_RST_SHARED = 13'd2808;
localparam [13:0] PAL_TM_RST_MAX_LEN = 14'd9216;
localparam [7:0] PAL_TM_RST_LOSSLESS = 8'h3F;
localparam [7:0] PAL_TM_RST_SP = 8'h00;
localparam [12:0] PAL_TM_RST_MIN_LOSSLESS = 13'd144;
localparam [12:0] PAL_TM_RST_MIN_LOSSY = 13'd16;
localparam [3:0] PAL_TM_RST_ALPHA = 4'd6;
localparam [12:0] PAL_TM_RST_HEADROOM = 13'd16;
localparam [12:0] PAL_TM_RST_XON_DELTA = 13'd16;
localparam [15:0] PAL_TM_RST_QUANTUM = 16'd2048;
localparam [15:0] PAL_TM_RST_RATE = 16'd0;
localparam [15:0] PAL_TM_RST_BURST = 16'd9216;
