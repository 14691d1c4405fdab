// Packer cell reads and step tags

module pal_pack_fetch (
    clk,
    rst_n,
    lk_flush,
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
    pk_rd_valid,
    pk_rd_cell,
    fetch_busy,
    tags_busy,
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
    tag_active
);

  `include "pal_params.vh"
  `include "pal_flit.vh"

  localparam START_W = 2;
  localparam COUNT_W = 3;
  localparam KIND_W = 2;
  localparam INDEX_W = 2;

  localparam CELLS_W = PAL_FLIT_CELLS * PAL_TX_CELL_W;
  localparam WORDS = PAL_BEAT_BYTES / 4;
  localparam TAG_W = 1 + 1 + INDEX_W + START_W + 1 + 1 + WORDS + KIND_W + PAL_SEQ_W +
      PAL_CLASS_W + PAL_SLOT_W + PAL_EOP_W + PAL_TAG_W + 1;
  localparam DEPTH = PAL_TX_RD_LAT;
  localparam STEPS = 8;

  input wire clk;
  input wire rst_n;
  input wire lk_flush;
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
  output reg pk_rd_valid;
  output reg [PAL_TX_CELL_W-1:0] pk_rd_cell;
  output wire fetch_busy;
  output wire tags_busy;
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

  // Job in progress
  reg job_valid;
  reg [2:0] job_step_q;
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
  wire [2:0] step = job_valid ? job_step_q : {2'b00, job_carry_in};

  // Decode the step: a flit with a start offset forms beat b from cells b and b+1
  wire lead = start != 2'd0;
  wire [2:0] last_step = lead ? 3'd4 : 3'd3;
  wire read = issue && step < count && !(step == 3'd0 && carry_in);
  wire beat = issue && step >= {2'b00, lead};
  wire [1:0] index = step[1:0] - {1'b0, lead};
  wire use_carry = carry_in && step == 3'd1;
  wire capture = carry_out && step == count - 3'd1;

  // Pad the cell list to every step value, so no read can index past it
  wire [STEPS*PAL_TX_CELL_W-1:0] cells_padded = {
    {(STEPS - PAL_FLIT_CELLS) * PAL_TX_CELL_W{1'b0}}, cells
  };
  wire [PAL_TX_CELL_W-1:0] read_cell = cells_padded[step*PAL_TX_CELL_W+:PAL_TX_CELL_W];

  // Payload words of this beat, flit word 1 to 4 * slots
  reg [WORDS-1:0] words;
  reg [6:0] word_number;
  integer w;

  always @* begin
    for (w = 0; w < WORDS; w = w + 1) begin
      word_number = {index, 4'd0} + w[6:0];
      words[w] = word_number != 7'd0 && word_number <= {1'b0, slots, 2'b00};
    end
  end

  assign fetch_busy = job_valid;

  // Job register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
      job_step_q <= 3'd0;
      job_kind_q <= 2'd0;
      job_seq_q <= {PAL_SEQ_W{1'b0}};
      job_type_q <= 3'd0;
      job_slots_q <= {PAL_SLOT_W{1'b0}};
      job_eop_q <= 4'd0;
      job_start_q <= 2'd0;
      job_cells_q <= {CELLS_W{1'b0}};
      job_count_q <= 3'd0;
      job_carry_in_q <= 1'b0;
      job_carry_out_q <= 1'b0;
      job_echo_q <= {PAL_TAG_W{1'b0}};
      job_active_q <= 1'b0;
    end else if (lk_flush) begin
      job_valid <= 1'b0;
    end else begin
      job_valid  <= issue && step != last_step;
      job_step_q <= step + 3'd1;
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
      end
    end
  end

  // Cell read request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_rd_valid <= 1'b0;
      pk_rd_cell  <= {PAL_TX_CELL_W{1'b0}};
    end else begin
      pk_rd_valid <= read && !lk_flush;
      if (read) pk_rd_cell <= read_cell;
    end
  end

  // Step tags, delayed to meet the read data
  reg [DEPTH:0] valid_pipe;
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
      tag_pipe   <= {(DEPTH + 1) * TAG_W{1'b0}};
    end else if (lk_flush) begin
      valid_pipe <= {(DEPTH + 1) {1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[DEPTH-1:0], issue};
      tag_pipe   <= {tag_pipe[DEPTH*TAG_W-1:0], tag_in};
    end
  end

  assign tags_busy = |valid_pipe;
  assign tag_valid = valid_pipe[DEPTH];
  assign {tag_read, tag_beat, tag_index, tag_start, tag_use_carry, tag_capture, tag_words,
          tag_kind, tag_seq, tag_type, tag_slots, tag_eop, tag_echo, tag_active} =
      tag_pipe[DEPTH*TAG_W+:TAG_W];

endmodule
