// Flit link sizes

// Beats and flits
localparam PAL_FL_DATA_W = 512;
localparam PAL_FL_BEAT_BYTES = 64;
localparam PAL_FL_BEATS = 4;
localparam PAL_FL_BEAT_W = 2;
localparam PAL_FL_FLIT_BYTES = 256;
localparam PAL_FL_PAYLOAD_BYTES = 236;

// Sequence space
localparam PAL_FL_SEQ_W = 10;

// Replay buffer, window and selective replay queue
localparam PAL_FL_RPL_FLITS = 128;
localparam PAL_FL_RPL_IDX_W = 7;
localparam PAL_FL_WINDOW_MAX = 128;
localparam PAL_FL_WINDOW_W = 8;
localparam PAL_FL_RPLQ_DEPTH = 8;
localparam PAL_FL_RPLQ_ADDR_W = 3;

// Receive buffer, bitmap and NAK queue
localparam PAL_FL_RX_FLITS = 256;
localparam PAL_FL_RX_IDX_W = 8;
localparam PAL_FL_RX_SPAN = 128;
localparam PAL_FL_DUP_SPAN = 256;
localparam PAL_FL_HELD_W = 9;
localparam PAL_FL_NAKQ_DEPTH = 8;
localparam PAL_FL_NAKQ_ADDR_W = 3;
localparam PAL_FL_NAK_MAX = 15;
localparam PAL_FL_NAK_CNT_W = 4;

// Reed-Solomon code over GF(2^8): four interleaves of 64 symbols, 2 parity
localparam PAL_FL_RS_LANES = 4;
localparam PAL_FL_RS_N = 64;
localparam PAL_FL_RS_PARITY = 2;
localparam PAL_FL_GF_W = 8;
localparam [7:0] PAL_FL_GF_POLY = 8'h1D;
localparam [7:0] PAL_FL_GF_ALPHA = 8'h02;

// Payload share of the CRC and parity, kept with each flit
localparam PAL_FL_SHARE_W = 96;
localparam PAL_FL_SHARE_CRC_LSB = 0;
localparam PAL_FL_SHARE_PAR_LSB = 32;

// Link control
localparam PAL_FL_TAG_W = 10;
localparam PAL_FL_INIT_PERIOD = 32;
localparam PAL_FL_TIMER_W = 16;
localparam PAL_FL_RETRAIN_TIMER_W = 20;
localparam PAL_FL_THRESH_W = 8;

// Link states
localparam PAL_FL_LK_W = 3;
localparam PAL_FL_LK_DOWN = 3'd0;
localparam PAL_FL_LK_INIT = 3'd1;
localparam PAL_FL_LK_ACTIVE = 3'd2;
localparam PAL_FL_LK_RETRAIN = 3'd3;
localparam PAL_FL_LK_FAILED = 3'd4;

// Counter event widths
localparam PAL_FL_CORR_W = 3;
localparam PAL_FL_LOST_W = 8;
