// Packer cell fetch

module pal_pack_fetch (
    clk,
    rst_n,
    clear,
    job_go,
    job_kind,
    job_seq,
    job_type,
    job_slots,
    job_eop,
    job_start,
    job_cells,
    job_count,
    job_carry_in,
    job_carry_out,
    job_echo,
    job_active,
    job_ahead,
    pk_rd_valid,
    pk_rd_cell,
    fetch_busy,
    tags_busy,
    ahead_busy,
    tag_valid,
    tag_read,
    tag_beat,
    tag_index,
    tag_start,
    tag_use_carry,
    tag_capture,
    tag_words,
    tag_kind,
    tag_seq,
    tag_type,
    tag_slots,
    tag_eop,
    tag_echo,
    tag_active,
    tag_ahead
);

  `include "pal_params.vh"
  `include "pal_flit.vh"

  localparam START_W = 2;
  localparam COUNT_W = 3;
  localparam KIND_W = 2;
  localparam INDEX_W = 2;

  localparam CELLS_W = PAL_FLIT_CELLS * PAL_TX_CELL_W;
  localparam WORD_BYTES = 4;
  localparam WORDS = PAL_BEAT_BYTES / WORD_BYTES;
  localparam TAG_W = 1 + 1 + INDEX_W + START_W + 1 + 1 + WORDS + KIND_W + PAL_SEQ_W +
      PAL_CLASS_W + PAL_SLOT_W + PAL_EOP_W + PAL_TAG_W + 1;
  localparam DEPTH = PAL_TX_RD_LAT;

  // Steps of one job, one per cell read or beat
  localparam STEP_W = 3;
  localparam STEPS = 1 << STEP_W;
  localparam [STEP_W-1:0] FIRST_STEP = 3'd0;
  localparam [STEP_W-1:0] LAST_STEP = 3'd3;
  localparam [STEP_W-1:0] LAST_STEP_LEAD = 3'd4;

  // Payload words, numbered across the flit
  localparam WORD_INDEX_W = 4;
  localparam SLOT_WORDS_W = 2;
  localparam WORD_NUMBER_W = INDEX_W + WORD_INDEX_W + 1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire job_go;
  input wire [KIND_W-1:0] job_kind;
  input wire [PAL_SEQ_W-1:0] job_seq;
  input wire [PAL_CLASS_W-1:0] job_type;
  input wire [PAL_SLOT_W-1:0] job_slots;
  input wire [PAL_EOP_W-1:0] job_eop;
  input wire [START_W-1:0] job_start;
  input wire [CELLS_W-1:0] job_cells;
  input wire [COUNT_W-1:0] job_count;
  input wire job_carry_in;
  input wire job_carry_out;
  input wire [PAL_TAG_W-1:0] job_echo;
  input wire job_active;
  input wire job_ahead;
  output reg pk_rd_valid;
  output reg [PAL_TX_CELL_W-1:0] pk_rd_cell;
  output wire fetch_busy;
  output wire tags_busy;
  output wire ahead_busy;
  output wire tag_valid;
  output wire tag_read;
  output wire tag_beat;
  output wire [INDEX_W-1:0] tag_index;
  output wire [START_W-1:0] tag_start;
  output wire tag_use_carry;
  output wire tag_capture;
  output wire [WORDS-1:0] tag_words;
  output wire [KIND_W-1:0] tag_kind;
  output wire [PAL_SEQ_W-1:0] tag_seq;
  output wire [PAL_CLASS_W-1:0] tag_type;
  output wire [PAL_SLOT_W-1:0] tag_slots;
  output wire [PAL_EOP_W-1:0] tag_eop;
  output wire [PAL_TAG_W-1:0] tag_echo;
  output wire tag_active;
  output wire tag_ahead;

  // Job in progress
  reg job_valid;
  reg [STEP_W-1:0] job_step_q;
  reg [KIND_W-1:0] job_kind_q;
  reg [PAL_SEQ_W-1:0] job_seq_q;
  reg [PAL_CLASS_W-1:0] job_type_q;
  reg [PAL_SLOT_W-1:0] job_slots_q;
  reg [PAL_EOP_W-1:0] job_eop_q;
  reg [START_W-1:0] job_start_q;
  reg [CELLS_W-1:0] job_cells_q;
  reg [COUNT_W-1:0] job_count_q;
  reg job_carry_in_q;
  reg job_carry_out_q;
  reg [PAL_TAG_W-1:0] job_echo_q;
  reg job_active_q;
  reg job_ahead_q;

  // Select the job that issues this cycle
  wire issue = job_valid || job_go;
  wire [KIND_W-1:0] kind = job_valid ? job_kind_q : job_kind;
  wire [PAL_SEQ_W-1:0] seq = job_valid ? job_seq_q : job_seq;
  wire [PAL_CLASS_W-1:0] flit_type = job_valid ? job_type_q : job_type;
  wire [PAL_SLOT_W-1:0] slots = job_valid ? job_slots_q : job_slots;
  wire [PAL_EOP_W-1:0] eop = job_valid ? job_eop_q : job_eop;
  wire [START_W-1:0] start = job_valid ? job_start_q : job_start;
  wire [CELLS_W-1:0] cells = job_valid ? job_cells_q : job_cells;
  wire [COUNT_W-1:0] count = job_valid ? job_count_q : job_count;
  wire carry_in = job_valid ? job_carry_in_q : job_carry_in;
  wire carry_out = job_valid ? job_carry_out_q : job_carry_out;
  wire [PAL_TAG_W-1:0] echo = job_valid ? job_echo_q : job_echo;
  wire active = job_valid ? job_active_q : job_active;
  wire ahead = job_valid ? job_ahead_q : job_ahead;
  wire [STEP_W-1:0] step = job_valid ? job_step_q : {{(STEP_W - 1) {1'b0}}, job_carry_in};

  // Decode the step. A flit with a start offset forms beat b from cells b and
  // b+1, so it takes one step more.
  wire lead = start != {START_W{1'b0}};
  wire [STEP_W-1:0] last_step = lead ? LAST_STEP_LEAD : LAST_STEP;
  wire read = issue && step < count && !(step == FIRST_STEP && carry_in);
  wire beat = issue && step >= {{(STEP_W - 1) {1'b0}}, lead};
  wire [INDEX_W-1:0] index = step[INDEX_W-1:0] - {{(INDEX_W - 1) {1'b0}}, lead};
  wire use_carry = carry_in && step == FIRST_STEP + 1'b1;
  wire capture = carry_out && step == count - 1'b1;

  // Pad the cell list to every step value, so no read can index past it
  wire [STEPS*PAL_TX_CELL_W-1:0] cells_padded = {
    {(STEPS - PAL_FLIT_CELLS) * PAL_TX_CELL_W{1'b0}}, cells
  };
  wire [PAL_TX_CELL_W-1:0] read_cell = cells_padded[step*PAL_TX_CELL_W+:PAL_TX_CELL_W];

  // Mark payload words of this beat, flit word 1 up to four per slot
  reg [WORDS-1:0] words;
  reg [WORD_NUMBER_W-1:0] word_number;
  integer w;

  always @* begin
    for (w = 0; w < WORDS; w = w + 1) begin
      word_number = {index, {WORD_INDEX_W{1'b0}}} + w[WORD_NUMBER_W-1:0];
      words[w] = word_number != {WORD_NUMBER_W{1'b0}} &&
          word_number <= {1'b0, slots, {SLOT_WORDS_W{1'b0}}};
    end
  end

  assign fetch_busy = job_valid;

  // Job register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
      job_step_q <= {STEP_W{1'b0}};
      job_kind_q <= {KIND_W{1'b0}};
      job_seq_q <= {PAL_SEQ_W{1'b0}};
      job_type_q <= {PAL_CLASS_W{1'b0}};
      job_slots_q <= {PAL_SLOT_W{1'b0}};
      job_eop_q <= {PAL_EOP_W{1'b0}};
      job_start_q <= {START_W{1'b0}};
      job_cells_q <= {CELLS_W{1'b0}};
      job_count_q <= {COUNT_W{1'b0}};
      job_carry_in_q <= 1'b0;
      job_carry_out_q <= 1'b0;
      job_echo_q <= {PAL_TAG_W{1'b0}};
      job_active_q <= 1'b0;
      job_ahead_q <= 1'b0;
    end else if (clear) begin
      job_valid <= 1'b0;
    end else begin
      job_valid  <= issue && step != last_step;
      job_step_q <= step + 1'b1;
      if (!job_valid) begin
        job_kind_q <= job_kind;
        job_seq_q <= job_seq;
        job_type_q <= job_type;
        job_slots_q <= job_slots;
        job_eop_q <= job_eop;
        job_start_q <= job_start;
        job_cells_q <= job_cells;
        job_count_q <= job_count;
        job_carry_in_q <= job_carry_in;
        job_carry_out_q <= job_carry_out;
        job_echo_q <= job_echo;
        job_active_q <= job_active;
        job_ahead_q <= job_ahead;
      end
    end
  end

  // Cell read request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_rd_valid <= 1'b0;
      pk_rd_cell  <= {PAL_TX_CELL_W{1'b0}};
    end else begin
      pk_rd_valid <= read && !clear;
      if (read) pk_rd_cell <= read_cell;
    end
  end

  // Step tags, delayed to meet the read data
  reg [DEPTH:0] valid_pipe;
  reg [DEPTH:0] ahead_pipe;
  reg [(DEPTH+1)*TAG_W-1:0] tag_pipe;
  wire [TAG_W-1:0] tag_in = {
    read,
    beat,
    index,
    start,
    use_carry,
    capture,
    words,
    kind,
    seq,
    flit_type,
    slots,
    eop,
    echo,
    active
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(DEPTH + 1) {1'b0}};
      ahead_pipe <= {(DEPTH + 1) {1'b0}};
      tag_pipe   <= {(DEPTH + 1) * TAG_W{1'b0}};
    end else if (clear) begin
      valid_pipe <= {(DEPTH + 1) {1'b0}};
      ahead_pipe <= {(DEPTH + 1) {1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[DEPTH-1:0], issue};
      ahead_pipe <= {ahead_pipe[DEPTH-1:0], issue && ahead};
      tag_pipe   <= {tag_pipe[DEPTH*TAG_W-1:0], tag_in};
    end
  end

  assign tags_busy = |valid_pipe;
  assign tag_valid = valid_pipe[DEPTH];
  assign tag_ahead = ahead_pipe[DEPTH];
  assign {tag_read, tag_beat, tag_index, tag_start, tag_use_carry, tag_capture, tag_words,
          tag_kind, tag_seq, tag_type, tag_slots, tag_eop, tag_echo, tag_active} =
      tag_pipe[DEPTH*TAG_W+:TAG_W];

  // A flit fetched ahead is somewhere between the fetch and the beat stage
  assign ahead_busy = (job_valid && job_ahead_q) || |ahead_pipe;

endmodule
