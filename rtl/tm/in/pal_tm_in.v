// Traffic manager ingress

module pal_tm_in (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tid,
    s_axis_tdest,
    s_axis_tuser,
    ta_ans_valid_s2,
    ta_ans_s2,
    tb_alloc_cell,
    tr_max_len,
    tr_lossless,
    ti_adm_valid_s1,
    ti_adm_first_s1,
    ti_adm_queue_s1,
    ti_alloc_take_s2,
    ti_wr_bank_valid_s2,
    ti_wr_bank_s2,
    ti_wr_valid_s3,
    ti_wr_cell_s3,
    ti_wr_data_s3,
    ti_wr_side_s3,
    ti_wr_release_s3,
    ti_enq_valid_s3,
    ti_enq_queue_s3,
    ti_enq_head_s3,
    ti_enq_cells_s3,
    ti_enq_bytes_s3,
    ti_cut_valid_s3,
    ti_cut_first_s3,
    ti_cut_last_s3,
    ti_cut_cells_s3,
    ti_cut_queue_s3,
    ti_ev_take,
    ti_ev_drop,
    ti_ev_class,
    ti_ev_cut,
    ti_ev_cut_cause,
    ti_ev_reset_drop
);

  `include "pal_tm_params.vh"
  `include "pal_tm_cell.vh"

  localparam CLASSES = PAL_TM_CLASSES;
  localparam CLASS_W = PAL_TM_CLASS_W;
  localparam PORT_W = PAL_TM_PORT_W;
  localparam QUEUES = PAL_TM_QUEUES;
  localparam QUEUE_W = PAL_TM_QUEUE_W;
  localparam DATA_W = PAL_TM_DATA_W;
  localparam KEEP_W = PAL_TM_KEEP_W;
  localparam CELL_W = PAL_TM_CELL_W;
  localparam BANK_W = PAL_TM_BANK_W;
  localparam SIDE_W = PAL_TM_SIDE_W;
  localparam LEN_W = PAL_TM_LEN_W;
  localparam PCELL_W = PAL_TM_PKT_CELL_W;
  localparam BYTES_W = PAL_TM_SIDE_BYTES_W + 1;

  // Context states
  localparam [1:0] CTX_IDLE = 2'd0;
  localparam [1:0] CTX_OPEN = 2'd1;
  localparam [1:0] CTX_DISCARD = 2'd2;

  localparam [LEN_W-1:0] FULL_BEAT = PAL_TM_BEAT_BYTES;
  localparam [PCELL_W-1:0] PCELL_ONE = 1;
  localparam [BYTES_W-1:0] BYTES_ONE = 1;

  input wire clk;
  input wire rst_n;

  // Ingress stream
  input wire s_axis_tvalid;
  output reg s_axis_tready;
  input wire [DATA_W-1:0] s_axis_tdata;
  input wire [KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [CLASS_W-1:0] s_axis_tid;
  input wire [PORT_W-1:0] s_axis_tdest;
  input wire s_axis_tuser;

  // Admission and the allocator
  input wire ta_ans_valid_s2;
  input wire [PAL_TM_ADM_W-1:0] ta_ans_s2;
  input wire [CELL_W-1:0] tb_alloc_cell;

  // Settings
  input wire [LEN_W-1:0] tr_max_len;
  input wire [CLASSES-1:0] tr_lossless;

  // Admission request
  output wire ti_adm_valid_s1;
  output wire ti_adm_first_s1;
  output wire [QUEUE_W-1:0] ti_adm_queue_s1;

  // Allocation and the bank written next
  output wire ti_alloc_take_s2;
  output wire ti_wr_bank_valid_s2;
  output wire [BANK_W-1:0] ti_wr_bank_s2;

  // Cell write
  output reg ti_wr_valid_s3;
  output reg [CELL_W-1:0] ti_wr_cell_s3;
  output reg [DATA_W-1:0] ti_wr_data_s3;
  output reg [SIDE_W-1:0] ti_wr_side_s3;
  output reg ti_wr_release_s3;

  // Enqueue
  output reg ti_enq_valid_s3;
  output reg [QUEUE_W-1:0] ti_enq_queue_s3;
  output reg [CELL_W-1:0] ti_enq_head_s3;
  output reg [PCELL_W-1:0] ti_enq_cells_s3;
  output reg [LEN_W-1:0] ti_enq_bytes_s3;

  // Chain of a cut packet
  output reg ti_cut_valid_s3;
  output reg [CELL_W-1:0] ti_cut_first_s3;
  output reg [CELL_W-1:0] ti_cut_last_s3;
  output reg [PCELL_W-1:0] ti_cut_cells_s3;
  output reg [QUEUE_W-1:0] ti_cut_queue_s3;

  // Events
  output reg ti_ev_take;
  output reg ti_ev_drop;
  output reg [CLASS_W-1:0] ti_ev_class;
  output reg ti_ev_cut;
  output reg [PAL_TM_CUT_W-1:0] ti_ev_cut_cause;
  output reg ti_ev_reset_drop;

  // Class contexts
  reg [1:0] ctx_state[0:CLASSES-1];
  reg [CLASSES-1:0] ctx_after_reset;
  reg [QUEUE_W-1:0] ctx_queue[0:CLASSES-1];
  reg [CELL_W-1:0] ctx_next[0:CLASSES-1];
  reg [CELL_W-1:0] ctx_first[0:CLASSES-1];
  reg [CELL_W-1:0] ctx_second[0:CLASSES-1];
  reg [PCELL_W-1:0] ctx_cells[0:CLASSES-1];
  reg [LEN_W-1:0] ctx_bytes[0:CLASSES-1];
  reg [LEN_W-1:0] ctx_max_len[0:CLASSES-1];

  // Tail of each queue, the empty cell its next packet starts in
  reg [CELL_W-1:0] tail[0:QUEUES-1];

  // Accept a beat in every cycle out of reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_axis_tready <= 1'b0;
    else s_axis_tready <= 1'b1;
  end

  // Stage 1: beat registered
  reg valid_s1;
  reg [DATA_W-1:0] data_s1;
  reg [KEEP_W-1:0] keep_s1;
  reg last_s1;
  reg [CLASS_W-1:0] class_s1;
  reg [PORT_W-1:0] dest_s1;
  reg user_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= s_axis_tvalid && s_axis_tready;
  end

  always @(posedge clk) begin
    data_s1  <= s_axis_tdata;
    keep_s1  <= s_axis_tkeep;
    last_s1  <= s_axis_tlast;
    class_s1 <= s_axis_tid;
    dest_s1  <= s_axis_tdest;
    user_s1  <= s_axis_tuser;
  end

  // Stage 2 registers, declared here for the forwards into stage 1
  reg valid_s2;
  reg [DATA_W-1:0] data_s2;
  reg last_s2;
  reg [CLASS_W-1:0] class_s2;
  reg [QUEUE_W-1:0] queue_s2;
  reg first_s2;
  reg discard_s2;
  reg asked_s2;
  reg abort_s2;
  reg keep_fault_s2;
  reg oversize_s2;
  reg [LEN_W-1:0] bytes_s2;
  reg [LEN_W-1:0] max_len_s2;
  reg [PAL_TM_SIDE_BYTES_W-1:0] last_code_s2;
  reg [CELL_W-1:0] tail_s2;
  reg [BANK_W-1:0] wr_bank_s2;
  reg after_reset_s2;
  reg [1:0] state_next_s2;

  // Context as stage 2 leaves it
  wire same_class;
  wire [1:0] state_s1;
  wire [LEN_W-1:0] bytes_before_s1;
  wire [LEN_W-1:0] max_len_ctx_s1;

  assign same_class = valid_s2 && (class_s2 == class_s1);
  assign state_s1 = same_class ? state_next_s2 : ctx_state[class_s1];
  assign bytes_before_s1 = same_class ? bytes_s2 : ctx_bytes[class_s1];
  assign max_len_ctx_s1 = same_class ? max_len_s2 : ctx_max_len[class_s1];

  // Beat checks
  wire first_s1;
  wire discard_s1;
  wire abort_s1;
  wire keep_fault_s1;
  wire oversize_s1;
  wire [BYTES_W-1:0] beat_bytes_s1;
  wire [LEN_W-1:0] bytes_after_s1;
  wire [LEN_W-1:0] max_len_s1;
  wire [QUEUE_W-1:0] queue_s1;
  wire [QUEUE_W-1:0] ctx_queue_s1;
  reg [BYTES_W-1:0] keep_count;
  integer b;

  always @(*) begin
    keep_count = {BYTES_W{1'b0}};
    for (b = 0; b < KEEP_W; b = b + 1)
    keep_count = keep_count + {{(BYTES_W - 1) {1'b0}}, keep_s1[b]};
  end

  assign first_s1 = (state_s1 == CTX_IDLE);
  assign discard_s1 = (state_s1 == CTX_DISCARD);
  assign abort_s1 = user_s1 && last_s1;
  assign keep_fault_s1 = !abort_s1 && (last_s1 ? ((keep_s1 == {KEEP_W{1'b0}})
      || ((keep_s1 & (keep_s1 + {{(KEEP_W - 1) {1'b0}}, 1'b1})) != {KEEP_W{1'b0}}))
      : (keep_s1 != {KEEP_W{1'b1}}));
  assign beat_bytes_s1 = last_s1 ? keep_count : FULL_BEAT[BYTES_W-1:0];
  assign bytes_after_s1 = (first_s1 ? {LEN_W{1'b0}} : bytes_before_s1)
      + {{(LEN_W - BYTES_W) {1'b0}}, beat_bytes_s1};
  assign max_len_s1 = first_s1 ? tr_max_len : max_len_ctx_s1;
  assign oversize_s1 = !abort_s1 && !keep_fault_s1 && (bytes_after_s1 > max_len_s1);
  assign queue_s1 = first_s1 ? {dest_s1, class_s1} : ctx_queue_s1;

  // A packet's later beats keep the queue of its first beat
  assign ctx_queue_s1 = same_class ? queue_s2 : ctx_queue[class_s1];

  // Ask admission for every beat that would be taken
  assign ti_adm_valid_s1 = valid_s1 && !discard_s1 && !abort_s1 && !keep_fault_s1 && !oversize_s1;
  assign ti_adm_first_s1 = first_s1;
  assign ti_adm_queue_s1 = queue_s1;

  // Read the tail, taking a new tail from a last beat of the queue in stage 2
  wire take_s2;
  wire tail_forward;
  assign tail_forward = take_s2 && last_s2 && (queue_s2 == queue_s1);

  // Bank the beat will write, known in stage 1 so that the bank named for
  // the write leaves a register. A later beat of a packet whose beat in
  // stage 2 takes a cell writes that cell.
  wire [CELL_W-1:0] tail_next_s1;
  wire [BANK_W-1:0] next_bank_s1;
  wire [BANK_W-1:0] bank_next_s1;
  assign tail_next_s1 = tail_forward ? tb_alloc_cell : tail[queue_s1];
  assign next_bank_s1 = (same_class && take_s2) ? tb_alloc_cell[PAL_TM_CELL_BANK_LSB+:BANK_W]
      : ctx_next[class_s1][PAL_TM_CELL_BANK_LSB+:BANK_W];
  assign bank_next_s1 = first_s1 ? tail_next_s1[PAL_TM_CELL_BANK_LSB+:BANK_W] : next_bank_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      after_reset_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      after_reset_s2 <= same_class ? (after_reset_s2 && (state_next_s2 == CTX_DISCARD))
          : ctx_after_reset[class_s1];
    end
  end

  always @(posedge clk) begin
    data_s2 <= data_s1;
    last_s2 <= last_s1;
    class_s2 <= class_s1;
    queue_s2 <= queue_s1;
    first_s2 <= first_s1;
    discard_s2 <= discard_s1;
    asked_s2 <= ti_adm_valid_s1;
    abort_s2 <= abort_s1;
    keep_fault_s2 <= keep_fault_s1;
    oversize_s2 <= oversize_s1;
    bytes_s2 <= bytes_after_s1;
    max_len_s2 <= max_len_s1;
    last_code_s2 <= beat_bytes_s1[PAL_TM_SIDE_BYTES_W-1:0] - BYTES_ONE[PAL_TM_SIDE_BYTES_W-1:0];
    tail_s2 <= tail_next_s1;
    wr_bank_s2 <= bank_next_s1;
  end

  // Stage 2: admission's answer and the allocation
  wire [1:0] state_now;
  wire [CELL_W-1:0] cell_s2;
  wire ingress_cut;
  wire ans_take;
  wire ans_drop;
  wire ans_cut;
  wire cut_s2;
  wire [PCELL_W-1:0] cells_after;

  assign state_now = ctx_state[class_s2];
  assign cell_s2 = first_s2 ? tail_s2 : ctx_next[class_s2];
  assign ingress_cut = abort_s2 || keep_fault_s2 || oversize_s2;
  assign ans_take = asked_s2 && ta_ans_valid_s2 && (ta_ans_s2 == PAL_TM_ADM_TAKE);
  assign ans_drop = asked_s2 && ta_ans_valid_s2 && (ta_ans_s2 == PAL_TM_ADM_DROP);
  assign ans_cut = asked_s2 && ta_ans_valid_s2 && (ta_ans_s2 == PAL_TM_ADM_CUT);
  assign take_s2 = valid_s2 && ans_take;
  assign cut_s2 = valid_s2 && !discard_s2 && (ingress_cut || ans_cut);
  assign cells_after = first_s2 ? PCELL_ONE : ctx_cells[class_s2] + PCELL_ONE;

  assign ti_alloc_take_s2 = take_s2;
  assign ti_wr_bank_valid_s2 = valid_s2 && asked_s2;
  assign ti_wr_bank_s2 = wr_bank_s2;

  // Next state of the beat's context
  always @(*) begin
    if (!valid_s2) state_next_s2 = state_now;
    else if (take_s2) state_next_s2 = last_s2 ? CTX_IDLE : CTX_OPEN;
    else if (last_s2) state_next_s2 = CTX_IDLE;
    else state_next_s2 = CTX_DISCARD;
  end

  // Update the context
  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < CLASSES; c = c + 1) ctx_state[c] <= CTX_DISCARD;
      ctx_after_reset <= {CLASSES{1'b1}};
    end else if (valid_s2) begin
      ctx_state[class_s2] <= state_next_s2;
      if (state_next_s2 != CTX_DISCARD) ctx_after_reset[class_s2] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take_s2) begin
      ctx_next[class_s2]  <= tb_alloc_cell;
      ctx_cells[class_s2] <= cells_after;
      ctx_bytes[class_s2] <= bytes_s2;
      if (first_s2) begin
        ctx_queue[class_s2]   <= queue_s2;
        ctx_first[class_s2]   <= tail_s2;
        ctx_second[class_s2]  <= tb_alloc_cell;
        ctx_max_len[class_s2] <= max_len_s2;
      end
    end
  end

  // Move the queue's tail at a packet's last beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < QUEUES; c = c + 1) tail[c] <= c[CELL_W-1:0];
    end else if (take_s2 && last_s2) begin
      tail[queue_s2] <= tb_alloc_cell;
    end
  end

  // Stage 3: write, enqueue and cut. A 64-byte last beat wraps to code 63.
  wire [SIDE_W-1:0] side_s2;
  assign side_s2 = {last_s2 ? last_code_s2 : {PAL_TM_SIDE_BYTES_W{1'b0}}, last_s2, tb_alloc_cell};

  reg [PAL_TM_CUT_W-1:0] cause_s2;
  always @(*) begin
    if (abort_s2) cause_s2 = PAL_TM_CUT_ABORT;
    else if (keep_fault_s2) cause_s2 = PAL_TM_CUT_KEEP;
    else if (oversize_s2) cause_s2 = PAL_TM_CUT_OVERSIZE;
    else if (tr_lossless[class_s2]) cause_s2 = PAL_TM_CUT_OVERRUN;
    else cause_s2 = PAL_TM_CUT_LOSSY;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ti_wr_valid_s3 <= 1'b0;
      ti_enq_valid_s3 <= 1'b0;
      ti_cut_valid_s3 <= 1'b0;
      ti_ev_take <= 1'b0;
      ti_ev_drop <= 1'b0;
      ti_ev_cut <= 1'b0;
      ti_ev_reset_drop <= 1'b0;
    end else begin
      ti_wr_valid_s3 <= take_s2;
      ti_enq_valid_s3 <= take_s2 && last_s2;
      ti_cut_valid_s3 <= cut_s2 && !first_s2;
      ti_ev_take <= take_s2 && first_s2;
      ti_ev_drop <= valid_s2 && ans_drop;
      ti_ev_cut <= cut_s2;
      ti_ev_reset_drop <= valid_s2 && discard_s2 && last_s2 && after_reset_s2;
    end
  end

  always @(posedge clk) begin
    ti_wr_cell_s3 <= cell_s2;
    ti_wr_data_s3 <= data_s2;
    ti_wr_side_s3 <= side_s2;
    ti_wr_release_s3 <= !first_s2;
    ti_enq_queue_s3 <= queue_s2;
    ti_enq_head_s3 <= first_s2 ? tail_s2 : ctx_first[class_s2];
    ti_enq_cells_s3 <= cells_after;
    ti_enq_bytes_s3 <= bytes_s2;
    ti_cut_first_s3 <= (ctx_cells[class_s2] == PCELL_ONE) ? ctx_next[class_s2] : ctx_second[class_s2];
    ti_cut_last_s3 <= ctx_next[class_s2];
    ti_cut_cells_s3 <= ctx_cells[class_s2];
    ti_cut_queue_s3 <= ctx_queue[class_s2];
    ti_ev_class <= class_s2;
    ti_ev_cut_cause <= cause_s2;
  end

endmodule
