// Traffic manager sizes for the buffer proofs

// Ports, classes and queues; queue = {port, class}
localparam PAL_TM_PORTS = 1;
localparam PAL_TM_PORT_W = 1;
localparam PAL_TM_CLASSES = 2;
localparam PAL_TM_CLASS_W = 1;
localparam PAL_TM_QUEUES = 2;
localparam PAL_TM_QUEUE_W = 1;
localparam PAL_TM_QUEUE_CLASS_LSB = 0;
localparam PAL_TM_QUEUE_PORT_LSB = 1;

// Ingress beats of two bytes, so that a cell's data holds its packet's tag
localparam PAL_TM_DATA_W = 3;
localparam PAL_TM_KEEP_W = 2;
localparam PAL_TM_BEAT_BYTES = 2;
localparam PAL_TM_BYTE_W = 1;

// Port beats
localparam PAL_TM_PORT_DATA_W = 3;
localparam PAL_TM_PORT_KEEP_W = 1;
localparam PAL_TM_CELL_BEATS = 2;
localparam PAL_TM_CELL_BEAT_W = 1;

// Cell buffer; cell = {row, bank}
localparam PAL_TM_CELLS = 8;
localparam PAL_TM_CELL_W = 3;
localparam PAL_TM_BANKS = 2;
localparam PAL_TM_BANK_W = 1;
localparam PAL_TM_ROWS = 4;
localparam PAL_TM_ROW_W = 2;
localparam PAL_TM_CELL_BANK_LSB = 0;
localparam PAL_TM_CELL_ROW_LSB = 1;
localparam PAL_TM_CELL_CNT_W = 4;

// Data and side macros of one bank
localparam PAL_TM_DATA_MACROS = 1;
localparam PAL_TM_SIDE_RAM_W = 6;

// Reserved cells: both tails and one open packet's next cell
localparam PAL_TM_RESERVED = 3;
localparam PAL_TM_ALLOC_CAP = 2;
localparam PAL_TM_RSV_CNT_W = 3;

localparam PAL_TM_WRITE_RUN = 2;

// Read ports and read latency
localparam PAL_TM_READS = 2;
localparam PAL_TM_RD_LAT = 2;

// Packet lengths
localparam PAL_TM_MAX_LEN = 14;
localparam PAL_TM_LEN_W = 4;
localparam PAL_TM_PKT_CELLS_MAX = 7;
localparam PAL_TM_PKT_CELL_W = 3;

// Accounting
localparam PAL_TM_ALPHA_W = 4;
localparam PAL_TM_ALPHA_ONE = 6;
localparam PAL_TM_ALPHA_MAX = 9;
localparam PAL_TM_THRESH_AGE = 2;
localparam PAL_TM_XOFF_BEATS = 5;
localparam PAL_TM_XOFF_DELAY = 3;
localparam PAL_TM_HEADROOM_MIN = 9;

// Queue counts
localparam PAL_TM_PKT_CNT_W = 3;
localparam PAL_TM_QBYTE_W = 5;

// Discard walker
localparam PAL_TM_WALK_DEPTH = 2;
localparam PAL_TM_WALK_ADDR_W = 1;
localparam PAL_TM_WALK_URGENT = 1;

// Port output FIFO
localparam PAL_TM_OUT_CELLS = 4;
localparam PAL_TM_OUT_ADDR_W = 2;
localparam PAL_TM_OUT_LOW_BEATS = 4;

// Scheduler
localparam PAL_TM_QUANTUM_W = 16;
localparam PAL_TM_DEFICIT_W = 20;
localparam PAL_TM_RATE_W = 16;
localparam PAL_TM_RATE_FRAC_W = 4;
localparam PAL_TM_BURST_W = 16;
localparam PAL_TM_TOKEN_W = 22;
localparam PAL_TM_TICK = 64;
localparam PAL_TM_TICK_W = 6;

localparam PAL_TM_PAUSE_W = 2;

// Statistics counters
localparam PAL_TM_CNT_W = 32;
localparam PAL_TM_BYTE_CNT_W = 32;
