// Bridge sizes

// Traffic classes
localparam PAL_CLASSES = 8;
localparam PAL_CLASS_W = 3;
localparam PAL_LOSSLESS = 6;

// Beats, flits, slots and cells
localparam PAL_DATA_W = 512;
localparam PAL_BEAT_BYTES = 64;
localparam PAL_FLIT_BEATS = 4;
localparam PAL_FLIT_BYTES = 256;
localparam PAL_SLOTS = 15;
localparam PAL_SLOT_W = 4;
localparam PAL_SLOT_BYTES = 16;
localparam PAL_SLOT_BITS = 128;
localparam PAL_SLOTS_PER_CELL = 4;
localparam PAL_PAYLOAD_BITS = 1920;
localparam PAL_CELL_BITS = 512;
localparam PAL_FLIT_CELLS = 5;
localparam PAL_NEW_CELLS = 4;

// Transmit store
localparam PAL_TX_CELLS = 2048;
localparam PAL_TX_CELL_W = 11;
localparam PAL_TX_BANKS = 8;
localparam PAL_TX_BANK_W = 3;
localparam PAL_TX_RD_LAT = 3;

// Receive store
localparam PAL_RX_CELLS = 1024;
localparam PAL_RX_CELL_W = 10;
localparam PAL_RX_BANKS = 4;
localparam PAL_RX_BANK_W = 2;
localparam PAL_RX_RD_LAT = 3;

// Egress beats of one class that may transfer after its XOFF is sampled
localparam PAL_XOFF_BEATS = 5;

// Per-class head cache
localparam PAL_HEAD_CACHE = 8;
localparam PAL_HEAD_VIS = 4;
localparam PAL_HEAD_CNT_W = 4;

// Sequence space and replay window
localparam PAL_SEQ_W = 10;
localparam PAL_RING = 128;
localparam PAL_RING_W = 7;
localparam PAL_WINDOW_MAX = 96;
localparam PAL_WINDOW_W = 7;
localparam PAL_HEADROOM = 32;

// Credits and running totals
localparam PAL_TOTAL_W = 12;
localparam PAL_COUNT_W = 12;
localparam PAL_ALLOC_W = 11;
localparam PAL_ALPHA_W = 3;
localparam PAL_QUANTUM_W = 8;

// Link control
localparam PAL_TAG_W = 10;
localparam PAL_INIT_PERIOD = 32;
localparam PAL_TIMER_W = 16;
localparam PAL_RETRAIN_TIMER_W = 20;
localparam PAL_THRESH_W = 8;

// Link states
localparam PAL_LK_W = 3;
localparam PAL_LK_DOWN = 3'd0;
localparam PAL_LK_INIT = 3'd1;
localparam PAL_LK_ACTIVE = 3'd2;
localparam PAL_LK_RETRAIN = 3'd3;
localparam PAL_LK_FAILED = 3'd4;
