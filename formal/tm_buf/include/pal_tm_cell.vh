// Traffic manager cell side field and read tags for the buffer proofs

// Side field: NEXT, EOP, BYTES less one
localparam PAL_TM_SIDE_W = 5;
localparam PAL_TM_SIDE_NEXT_LSB = 0;
localparam PAL_TM_SIDE_NEXT_W = 3;
localparam PAL_TM_SIDE_EOP_BIT = 3;
localparam PAL_TM_SIDE_BYTES_LSB = 4;
localparam PAL_TM_SIDE_BYTES_W = 1;

// Read tag
localparam PAL_TM_TAG_W = 2;
localparam PAL_TM_TAG_QUEUE_LSB = 0;
localparam PAL_TM_TAG_QUEUE_W = 1;
localparam PAL_TM_TAG_WALK_BIT = 1;

// Cut causes
localparam PAL_TM_CUT_W = 3;
localparam [2:0] PAL_TM_CUT_ABORT = 3'd0;
localparam [2:0] PAL_TM_CUT_OVERSIZE = 3'd1;
localparam [2:0] PAL_TM_CUT_KEEP = 3'd2;
localparam [2:0] PAL_TM_CUT_LOSSY = 3'd3;
localparam [2:0] PAL_TM_CUT_OVERRUN = 3'd4;

// Admission answers
localparam PAL_TM_ADM_W = 2;
localparam [1:0] PAL_TM_ADM_TAKE = 2'd0;
localparam [1:0] PAL_TM_ADM_DROP = 2'd1;
localparam [1:0] PAL_TM_ADM_CUT = 2'd2;
