// Traffic manager sizes

// Ports, classes and queues; queue = {port, class}
localparam PAL_TM_PORTS = 8;
localparam PAL_TM_PORT_W = 3;
localparam PAL_TM_CLASSES = 8;
localparam PAL_TM_CLASS_W = 3;
localparam PAL_TM_QUEUES = 64;
localparam PAL_TM_QUEUE_W = 6;
localparam PAL_TM_QUEUE_CLASS_LSB = 0;
localparam PAL_TM_QUEUE_PORT_LSB = 3;

// Ingress beats
localparam PAL_TM_DATA_W = 512;
localparam PAL_TM_KEEP_W = 64;
localparam PAL_TM_BEAT_BYTES = 64;
localparam PAL_TM_BYTE_W = 6;

// Port beats
localparam PAL_TM_PORT_DATA_W = 64;
localparam PAL_TM_PORT_KEEP_W = 8;
localparam PAL_TM_CELL_BEATS = 8;
localparam PAL_TM_CELL_BEAT_W = 3;

// Cell buffer; cell = {row, bank}
localparam PAL_TM_CELLS = 4096;
localparam PAL_TM_CELL_W = 12;
localparam PAL_TM_BANKS = 16;
localparam PAL_TM_BANK_W = 4;
localparam PAL_TM_ROWS = 256;
localparam PAL_TM_ROW_W = 8;
localparam PAL_TM_CELL_BANK_LSB = 0;
localparam PAL_TM_CELL_ROW_LSB = 4;
localparam PAL_TM_CELL_CNT_W = 13;

// Data and side macros of one bank
localparam PAL_TM_DATA_MACROS = 2;
localparam PAL_TM_SIDE_RAM_W = 32;

// Reserved cells: every queue's empty tail and every open packet's next cell
localparam PAL_TM_RESERVED = 72;
localparam PAL_TM_ALLOC_CAP = 5;
localparam PAL_TM_RSV_CNT_W = 7;

// Longest run of writes to one bank while another bank is below the cap
// and has a free cell
localparam PAL_TM_WRITE_RUN = 5;

// Read ports and read latency, from request to returned data and side field
localparam PAL_TM_READS = 2;
localparam PAL_TM_RD_LAT = 2;

// Packet lengths
localparam PAL_TM_MAX_LEN = 9216;
localparam PAL_TM_LEN_W = 14;
localparam PAL_TM_PKT_CELLS_MAX = 144;
localparam PAL_TM_PKT_CELL_W = 8;

// Accounting
localparam PAL_TM_ALPHA_W = 4;
localparam PAL_TM_ALPHA_ONE = 6;
localparam PAL_TM_ALPHA_MAX = 9;
localparam PAL_TM_THRESH_AGE = 2;
localparam PAL_TM_XOFF_BEATS = 5;
localparam PAL_TM_XOFF_DELAY = 3;
localparam PAL_TM_HEADROOM_MIN = 9;

// Queue counts
localparam PAL_TM_PKT_CNT_W = 13;
localparam PAL_TM_QBYTE_W = 19;

// Discard walker
localparam PAL_TM_WALK_DEPTH = 16;
localparam PAL_TM_WALK_ADDR_W = 4;
localparam PAL_TM_WALK_URGENT = 8;

// Port output FIFO, in cells, and its low mark in beats
localparam PAL_TM_OUT_CELLS = 4;
localparam PAL_TM_OUT_ADDR_W = 2;
localparam PAL_TM_OUT_LOW_BEATS = 16;

// Scheduler: deficit round robin and token-bucket shapers
localparam PAL_TM_QUANTUM_W = 16;
localparam PAL_TM_DEFICIT_W = 20;
localparam PAL_TM_RATE_W = 16;
localparam PAL_TM_RATE_FRAC_W = 4;
localparam PAL_TM_BURST_W = 16;
localparam PAL_TM_TOKEN_W = 22;
localparam PAL_TM_TICK = 64;
localparam PAL_TM_TICK_W = 6;

// Pause inputs, bit 8p+c for class c on port p
localparam PAL_TM_PAUSE_W = 64;

// Statistics counters
localparam PAL_TM_CNT_W = 32;
localparam PAL_TM_BYTE_CNT_W = 32;
