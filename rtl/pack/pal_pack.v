// Flit packer

module pal_pack (
    clk,
    rst_n,
    adm_q_count,
    adm_q_cell,
    adm_q_eop,
    adm_rd_data,
    co_credit_avail,
    co_ack_seq,
    co_nak,
    co_cred0,
    co_cred1,
    co_ctrl_req,
    co_ctrl_more,
    rp_window_open,
    rp_next_seq,
    rp_send_seq,
    rp_rpl_valid,
    rp_rpl_seq,
    rp_rpl_class,
    rp_rpl_start,
    rp_rpl_slots,
    rp_rpl_eop,
    rp_rpl_cells,
    lk_state,
    lk_tx_en,
    lk_flush,
    lk_ctrl_req,
    lk_ctrl_subtype,
    lk_ctrl_tag,
    lk_ctrl_echo,
    lk_ctrl_active,
    lk_cfg_quantum,
    phy_link_up,
    phy_tx_valid,
    phy_tx_flit_start,
    phy_tx_data,
    pk_deq_valid,
    pk_deq_class,
    pk_deq_count,
    pk_rd_valid,
    pk_rd_cell,
    pk_free_valid,
    pk_free_cell,
    pk_free_class,
    pk_commit_valid,
    pk_commit_class,
    pk_commit_start,
    pk_commit_slots,
    pk_commit_eop,
    pk_commit_cells,
    pk_rpl_take,
    pk_sent_valid,
    pk_sent_class,
    pk_sent_cells,
    pk_fields_take,
    pk_ctrl_done,
    pk_tx_idle,
    pk_flit_sent,
    pk_nak_sent,
    pk_lost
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

  input wire clk;
  input wire rst_n;
  input wire [PAL_CLASSES*PAL_HEAD_CNT_W-1:0] adm_q_count;
  input wire [PAL_CLASSES*PAL_HEAD_VIS*PAL_TX_CELL_W-1:0] adm_q_cell;
  input wire [PAL_CLASSES*PAL_HEAD_VIS-1:0] adm_q_eop;
  input wire [PAL_CELL_BITS-1:0] adm_rd_data;
  input wire [PAL_CLASSES*PAL_TOTAL_W-1:0] co_credit_avail;
  input wire [PAL_SEQ_W-1:0] co_ack_seq;
  input wire co_nak;
  input wire [PAL_CRED_ENTRY_W-1:0] co_cred0;
  input wire [PAL_CRED_ENTRY_W-1:0] co_cred1;
  input wire co_ctrl_req;
  input wire co_ctrl_more;
  input wire rp_window_open;
  input wire [PAL_SEQ_W-1:0] rp_next_seq;
  input wire [PAL_SEQ_W-1:0] rp_send_seq;
  input wire rp_rpl_valid;
  input wire [PAL_SEQ_W-1:0] rp_rpl_seq;
  input wire [PAL_CLASS_W-1:0] rp_rpl_class;
  input wire [START_W-1:0] rp_rpl_start;
  input wire [PAL_SLOT_W-1:0] rp_rpl_slots;
  input wire [PAL_EOP_W-1:0] rp_rpl_eop;
  input wire [CELLS_W-1:0] rp_rpl_cells;
  input wire [PAL_LK_W-1:0] lk_state;
  input wire lk_tx_en;
  input wire lk_flush;
  input wire lk_ctrl_req;
  input wire [PAL_CLASS_W-1:0] lk_ctrl_subtype;
  input wire [PAL_TAG_W-1:0] lk_ctrl_tag;
  input wire [PAL_TAG_W-1:0] lk_ctrl_echo;
  input wire lk_ctrl_active;
  input wire [PAL_CLASSES*PAL_QUANTUM_W-1:0] lk_cfg_quantum;
  input wire phy_link_up;
  output wire phy_tx_valid;
  output wire phy_tx_flit_start;
  output wire [PAL_DATA_W-1:0] phy_tx_data;
  output wire pk_deq_valid;
  output wire [PAL_CLASS_W-1:0] pk_deq_class;
  output wire [COUNT_W-1:0] pk_deq_count;
  output wire pk_rd_valid;
  output wire [PAL_TX_CELL_W-1:0] pk_rd_cell;
  output wire pk_free_valid;
  output wire [PAL_TX_CELL_W-1:0] pk_free_cell;
  output wire [PAL_CLASS_W-1:0] pk_free_class;
  output wire pk_commit_valid;
  output wire [PAL_CLASS_W-1:0] pk_commit_class;
  output wire [START_W-1:0] pk_commit_start;
  output wire [PAL_SLOT_W-1:0] pk_commit_slots;
  output wire [PAL_EOP_W-1:0] pk_commit_eop;
  output wire [CELLS_W-1:0] pk_commit_cells;
  output wire pk_rpl_take;
  output wire pk_sent_valid;
  output wire [PAL_CLASS_W-1:0] pk_sent_class;
  output wire [COUNT_W-1:0] pk_sent_cells;
  output wire pk_fields_take;
  output wire pk_ctrl_done;
  output reg pk_tx_idle;
  output wire pk_flit_sent;
  output wire pk_nak_sent;
  output wire pk_lost;

  // Job from the commit stage
  wire job_go;
  wire [KIND_W-1:0] job_kind;
  wire [PAL_SEQ_W-1:0] job_seq;
  wire [PAL_CLASS_W-1:0] job_type;
  wire [PAL_SLOT_W-1:0] job_slots;
  wire [PAL_EOP_W-1:0] job_eop;
  wire [START_W-1:0] job_start;
  wire [CELLS_W-1:0] job_cells;
  wire [COUNT_W-1:0] job_count;
  wire job_carry_in;
  wire job_carry_out;
  wire [PAL_TAG_W-1:0] job_echo;
  wire job_active;
  wire job_ahead;

  // Replayed flit held in the beat stage
  wire hold_go;
  wire link_stop;
  wire hold_wait;
  wire hold_empty;
  wire ahead_busy;
  wire fields_busy;

  // Hold a flush until the flit on the wire has left, so no flit is cut short
  wire wire_busy;
  wire flush_hold;
  wire flush_apply;
  reg flush_pend;

  assign flush_hold  = lk_flush || flush_pend;
  assign flush_apply = flush_hold && !wire_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_pend <= 1'b0;
    else flush_pend <= flush_hold && !flush_apply;
  end

  // Empty the pipeline on a flush or a stop at link fall
  wire pipe_clear = flush_apply || link_stop;

  // Step tags at the read data
  wire fetch_busy;
  wire tags_busy;
  wire beat_busy;
  wire tag_valid;
  wire tag_read;
  wire tag_beat;
  wire [INDEX_W-1:0] tag_index;
  wire [START_W-1:0] tag_start;
  wire tag_use_carry;
  wire tag_capture;
  wire [WORDS-1:0] tag_words;
  wire [KIND_W-1:0] tag_kind;
  wire [PAL_SEQ_W-1:0] tag_seq;
  wire [PAL_CLASS_W-1:0] tag_type;
  wire [PAL_SLOT_W-1:0] tag_slots;
  wire [PAL_EOP_W-1:0] tag_eop;
  wire [PAL_TAG_W-1:0] tag_echo;
  wire tag_active;
  wire tag_ahead;

  pal_pack_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .adm_q_count(adm_q_count),
      .adm_q_cell(adm_q_cell),
      .adm_q_eop(adm_q_eop),
      .co_credit_avail(co_credit_avail),
      .co_ctrl_req(co_ctrl_req),
      .co_ctrl_more(co_ctrl_more),
      .rp_window_open(rp_window_open),
      .rp_next_seq(rp_next_seq),
      .rp_send_seq(rp_send_seq),
      .rp_rpl_valid(rp_rpl_valid),
      .rp_rpl_seq(rp_rpl_seq),
      .rp_rpl_class(rp_rpl_class),
      .rp_rpl_start(rp_rpl_start),
      .rp_rpl_slots(rp_rpl_slots),
      .rp_rpl_eop(rp_rpl_eop),
      .rp_rpl_cells(rp_rpl_cells),
      .lk_state(lk_state),
      .lk_tx_en(lk_tx_en),
      .lk_flush(flush_apply),
      .lk_ctrl_req(lk_ctrl_req && !flush_hold),
      .lk_ctrl_subtype(lk_ctrl_subtype),
      .lk_ctrl_tag(lk_ctrl_tag),
      .lk_ctrl_echo(lk_ctrl_echo),
      .lk_ctrl_active(lk_ctrl_active),
      .lk_cfg_quantum(lk_cfg_quantum),
      .phy_link_up(phy_link_up),
      .fetch_busy(fetch_busy),
      .pipe_busy(tags_busy),
      .ahead_busy(ahead_busy),
      .hold_wait(hold_wait),
      .hold_empty(hold_empty),
      .fields_busy(fields_busy),
      .pk_deq_valid(pk_deq_valid),
      .pk_deq_class(pk_deq_class),
      .pk_deq_count(pk_deq_count),
      .pk_free_valid(pk_free_valid),
      .pk_free_cell(pk_free_cell),
      .pk_free_class(pk_free_class),
      .pk_commit_valid(pk_commit_valid),
      .pk_commit_class(pk_commit_class),
      .pk_commit_start(pk_commit_start),
      .pk_commit_slots(pk_commit_slots),
      .pk_commit_eop(pk_commit_eop),
      .pk_commit_cells(pk_commit_cells),
      .pk_rpl_take(pk_rpl_take),
      .pk_sent_valid(pk_sent_valid),
      .pk_sent_class(pk_sent_class),
      .pk_sent_cells(pk_sent_cells),
      .pk_ctrl_done(pk_ctrl_done),
      .pk_lost(pk_lost),
      .job_go(job_go),
      .job_kind(job_kind),
      .job_seq(job_seq),
      .job_type(job_type),
      .job_slots(job_slots),
      .job_eop(job_eop),
      .job_start(job_start),
      .job_cells(job_cells),
      .job_count(job_count),
      .job_carry_in(job_carry_in),
      .job_carry_out(job_carry_out),
      .job_echo(job_echo),
      .job_active(job_active),
      .job_ahead(job_ahead),
      .hold_go(hold_go),
      .link_stop(link_stop)
  );

  pal_pack_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .clear(pipe_clear),
      .job_go(job_go),
      .job_kind(job_kind),
      .job_seq(job_seq),
      .job_type(job_type),
      .job_slots(job_slots),
      .job_eop(job_eop),
      .job_start(job_start),
      .job_cells(job_cells),
      .job_count(job_count),
      .job_carry_in(job_carry_in),
      .job_carry_out(job_carry_out),
      .job_echo(job_echo),
      .job_active(job_active),
      .job_ahead(job_ahead),
      .pk_rd_valid(pk_rd_valid),
      .pk_rd_cell(pk_rd_cell),
      .fetch_busy(fetch_busy),
      .tags_busy(tags_busy),
      .ahead_busy(ahead_busy),
      .tag_valid(tag_valid),
      .tag_read(tag_read),
      .tag_beat(tag_beat),
      .tag_index(tag_index),
      .tag_start(tag_start),
      .tag_use_carry(tag_use_carry),
      .tag_capture(tag_capture),
      .tag_words(tag_words),
      .tag_kind(tag_kind),
      .tag_seq(tag_seq),
      .tag_type(tag_type),
      .tag_slots(tag_slots),
      .tag_eop(tag_eop),
      .tag_echo(tag_echo),
      .tag_active(tag_active),
      .tag_ahead(tag_ahead)
  );

  pal_pack_beat u_beat (
      .clk(clk),
      .rst_n(rst_n),
      .clear(pipe_clear),
      .lk_state(lk_state),
      .lk_tx_en(lk_tx_en),
      .phy_link_up(phy_link_up),
      .adm_rd_data(adm_rd_data),
      .co_ack_seq(co_ack_seq),
      .co_nak(co_nak),
      .co_cred0(co_cred0),
      .co_cred1(co_cred1),
      .tag_valid(tag_valid),
      .tag_read(tag_read),
      .tag_beat(tag_beat),
      .tag_index(tag_index),
      .tag_start(tag_start),
      .tag_use_carry(tag_use_carry),
      .tag_capture(tag_capture),
      .tag_words(tag_words),
      .tag_kind(tag_kind),
      .tag_seq(tag_seq),
      .tag_type(tag_type),
      .tag_slots(tag_slots),
      .tag_eop(tag_eop),
      .tag_echo(tag_echo),
      .tag_active(tag_active),
      .tag_ahead(tag_ahead),
      .hold_go(hold_go),
      .hold_wait(hold_wait),
      .hold_empty(hold_empty),
      .beat_busy(beat_busy),
      .wire_busy(wire_busy),
      .fields_busy(fields_busy),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx_flit_start(phy_tx_flit_start),
      .phy_tx_data(phy_tx_data),
      .pk_fields_take(pk_fields_take),
      .pk_flit_sent(pk_flit_sent),
      .pk_nak_sent(pk_nak_sent)
  );

  // Report idle one cycle after the pipeline empties. A flit waiting in the
  // hold counts as idle, so a retrain can start while it waits for link-up.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pk_tx_idle <= 1'b1;
    else pk_tx_idle <= !(job_go || hold_go || fetch_busy || tags_busy || beat_busy);
  end

endmodule
