// Packer beat stream proof harness

module pal_pack_fv (
    clk,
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
    phy_link_up
);

  `include "pal_params.vh"
  `include "pal_flit.vh"

  localparam START_W = 2;
  localparam COUNT_W = 3;
  localparam CELLS_W = PAL_FLIT_CELLS * PAL_TX_CELL_W;

  input wire clk;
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

  wire phy_tx_valid;
  wire phy_tx_flit_start;
  wire [PAL_DATA_W-1:0] phy_tx_data;
  wire pk_deq_valid;
  wire [PAL_CLASS_W-1:0] pk_deq_class;
  wire [COUNT_W-1:0] pk_deq_count;
  wire pk_rd_valid;
  wire [PAL_TX_CELL_W-1:0] pk_rd_cell;
  wire pk_free_valid;
  wire [PAL_TX_CELL_W-1:0] pk_free_cell;
  wire [PAL_CLASS_W-1:0] pk_free_class;
  wire pk_commit_valid;
  wire [PAL_CLASS_W-1:0] pk_commit_class;
  wire [START_W-1:0] pk_commit_start;
  wire [PAL_SLOT_W-1:0] pk_commit_slots;
  wire [PAL_EOP_W-1:0] pk_commit_eop;
  wire [CELLS_W-1:0] pk_commit_cells;
  wire pk_rpl_take;
  wire pk_sent_valid;
  wire [PAL_CLASS_W-1:0] pk_sent_class;
  wire [COUNT_W-1:0] pk_sent_cells;
  wire pk_fields_take;
  wire pk_ctrl_done;
  wire pk_tx_idle;
  wire pk_flit_sent;
  wire pk_nak_sent;
  wire pk_lost;

  // Reset in the first cycle only
  reg init = 1'b1;
  wire rst_n = !init;
  always @(posedge clk) init <= 1'b0;

  pal_pack u_dut (.*);

  // Beat stage state
  wire live = u_dut.u_beat.live;
  wire beat_in = u_dut.u_beat.in_valid;
  wire hold_out = u_dut.u_beat.hold_out;
  wire tag_ahead = u_dut.u_beat.tag_ahead;

`ifdef COVER_PATHS
  // Reach a flit in progress from the hold and from a direct fetch ahead
  always @* if (!init) cover (live && hold_out);
  always @* if (!init) cover (live && beat_in && !hold_out && tag_ahead);
`else
  // A flit's beats leave back to back, so while more beats of a flit are due
  // the stage gets one every cycle. A pipeline clear lands at the edge after
  // the beat in hand, so it needs no case of its own.
  always @* if (!init) assert (!live || beat_in);
`endif

endmodule
