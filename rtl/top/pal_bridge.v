// Palau-D2D bridge top level

module pal_bridge (
    input  wire         clk,
    input  wire         rst_n,

    // Ingress stream and die credits
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [511:0] s_axis_tdata,
    input  wire [2:0]   s_axis_tid,
    input  wire         s_axis_tlast,
    output wire         die_credit_valid,
    output wire [2:0]   die_credit_class,

    // Egress stream
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire [511:0] m_axis_tdata,
    output wire [2:0]   m_axis_tid,
    output wire         m_axis_tlast,
    output wire         m_axis_tuser,
    input  wire [7:0]   m_xoff,

    // PHY
    output wire         phy_tx_valid,
    output wire         phy_tx_flit_start,
    output wire [511:0] phy_tx_data,
    input  wire         phy_rx_valid,
    input  wire         phy_rx_flit_start,
    input  wire [511:0] phy_rx_data,
    input  wire         phy_link_up,
    output wire         phy_retrain_req,
    input  wire         phy_retrain_ack,

    // APB and interrupt
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [11:0]  paddr,
    input  wire [31:0]  pwdata,
    output wire [31:0]  prdata,
    output wire         pready,
    output wire         pslverr,
    output wire         irq
);

`include "pal_params.vh"
`include "pal_flit.vh"

    // Link control
    wire [PAL_LK_W-1:0] lk_state;
    wire lk_tx_en;
    wire lk_flush;
    wire lk_retrain_start;
    wire lk_relink;
    wire lk_ctrl_req;
    wire [2:0] lk_ctrl_subtype;
    wire [PAL_TAG_W-1:0] lk_ctrl_tag;
    wire [PAL_TAG_W-1:0] lk_ctrl_echo;
    wire lk_ctrl_active;

    // Configuration
    wire [PAL_CLASSES*PAL_COUNT_W-1:0] lk_cfg_min;
    wire [PAL_CLASSES*PAL_ALPHA_W-1:0] lk_cfg_alpha;
    wire [PAL_CLASSES*PAL_COUNT_W-1:0] lk_cfg_cap;
    wire [PAL_CLASSES*PAL_QUANTUM_W-1:0] lk_cfg_quantum;
    wire [PAL_CLASSES*PAL_ALLOC_W-1:0] lk_cfg_rx_alloc;
    wire [PAL_CLASSES*PAL_ALLOC_W-1:0] lk_cfg_credit_limit;
    wire [PAL_COUNT_W-1:0] lk_cfg_be_max;
    wire [PAL_WINDOW_W-1:0] lk_cfg_window;
    wire [PAL_TIMER_W-1:0] lk_cfg_replay_timer;
    wire [PAL_THRESH_W-1:0] lk_cfg_replay_thresh;
    wire [PAL_TIMER_W-1:0] lk_cfg_coal_bound;
    wire [PAL_TIMER_W-1:0] lk_cfg_refresh;

    // Admission to packer
    wire [PAL_CLASSES*PAL_HEAD_CNT_W-1:0] adm_q_count;
    wire [PAL_CLASSES*PAL_HEAD_VIS*PAL_TX_CELL_W-1:0] adm_q_cell;
    wire [PAL_CLASSES*PAL_HEAD_VIS-1:0] adm_q_eop;
    wire [PAL_CELL_BITS-1:0] adm_rd_data;
    wire adm_be_drop;
    wire adm_oversize;
    wire adm_credit_err;

    // Packer to admission
    wire pk_deq_valid;
    wire [PAL_CLASS_W-1:0] pk_deq_class;
    wire [2:0] pk_deq_count;
    wire pk_rd_valid;
    wire [PAL_TX_CELL_W-1:0] pk_rd_cell;
    wire pk_free_valid;
    wire [PAL_TX_CELL_W-1:0] pk_free_cell;
    wire [PAL_CLASS_W-1:0] pk_free_class;

    // Packer to replay controller
    wire pk_commit_valid;
    wire [PAL_CLASS_W-1:0] pk_commit_class;
    wire [1:0] pk_commit_start;
    wire [PAL_SLOT_W-1:0] pk_commit_slots;
    wire [3:0] pk_commit_eop;
    wire [PAL_FLIT_CELLS*PAL_TX_CELL_W-1:0] pk_commit_cells;
    wire pk_rpl_take;

    // Packer to coalescer and link control
    wire pk_sent_valid;
    wire [PAL_CLASS_W-1:0] pk_sent_class;
    wire [2:0] pk_sent_cells;
    wire pk_fields_take;
    wire pk_ctrl_done;
    wire pk_tx_idle;
    wire pk_flit_sent;
    wire pk_nak_sent;
    wire pk_lost;

    // Replay controller
    wire rp_window_open;
    wire [PAL_SEQ_W-1:0] rp_next_seq;
    wire [PAL_SEQ_W-1:0] rp_send_seq;
    wire [PAL_SEQ_W-1:0] rp_oldest;
    wire rp_rpl_valid;
    wire [PAL_SEQ_W-1:0] rp_rpl_seq;
    wire [PAL_CLASS_W-1:0] rp_rpl_class;
    wire [1:0] rp_rpl_start;
    wire [PAL_SLOT_W-1:0] rp_rpl_slots;
    wire [3:0] rp_rpl_eop;
    wire [PAL_FLIT_CELLS*PAL_TX_CELL_W-1:0] rp_rpl_cells;
    wire [3:0] rp_free_valid;
    wire [4*PAL_TX_CELL_W-1:0] rp_free_cell;
    wire [PAL_CLASS_W-1:0] rp_free_class;
    wire [2:0] rp_lost_cnt;
    wire rp_rewind;
    wire rp_timer_replay;
    wire rp_retrain_req;
    wire rp_unacked;
    wire rp_ack_progress;
    wire rp_flush_busy;

    // Receive checker
    wire rc_acc_valid;
    wire [PAL_CLASS_W-1:0] rc_acc_class;
    wire [PAL_SLOT_W-1:0] rc_acc_slots;
    wire [3:0] rc_acc_eop;
    wire [PAL_PAYLOAD_BITS-1:0] rc_acc_payload;
    wire rc_ack_valid;
    wire [PAL_SEQ_W-1:0] rc_ack_seq;
    wire rc_ack_nak;
    wire rc_cred_valid;
    wire [31:0] rc_cred_field;
    wire rc_nak_req;
    wire [PAL_SEQ_W-1:0] rc_ack_local;
    wire rc_init_valid;
    wire [2:0] rc_init_subtype;
    wire [PAL_TAG_W-1:0] rc_init_tag;
    wire [PAL_TAG_W-1:0] rc_init_echo;
    wire rc_init_active;
    wire rc_normal_valid;
    wire rc_crc_err;
    wire rc_seq_err;
    wire rc_hdr_err;
    wire rc_dup;
    wire rc_nak_rcvd;
    wire rc_flit_rcvd;

    // Coalescer
    wire [PAL_SEQ_W-1:0] co_ack_seq;
    wire co_nak;
    wire [PAL_CRED_ENTRY_W-1:0] co_cred0;
    wire [PAL_CRED_ENTRY_W-1:0] co_cred1;
    wire co_ctrl_req;
    wire co_ctrl_more;
    wire [PAL_CLASSES*PAL_TOTAL_W-1:0] co_credit_avail;
    wire [PAL_CLASSES*PAL_TOTAL_W-1:0] co_ledger_sent;
    wire [PAL_CLASSES*PAL_TOTAL_W-1:0] co_ledger_rcvd;

    // Receive buffer
    wire rb_release_valid;
    wire [PAL_CLASS_W-1:0] rb_release_class;
    wire [PAL_CLASSES*PAL_ALLOC_W-1:0] rb_used;

    pal_adm u_adm (
        .clk(clk),
        .rst_n(rst_n),
        .s_axis_tvalid(s_axis_tvalid),
        .s_axis_tready(s_axis_tready),
        .s_axis_tdata(s_axis_tdata),
        .s_axis_tid(s_axis_tid),
        .s_axis_tlast(s_axis_tlast),
        .die_credit_valid(die_credit_valid),
        .die_credit_class(die_credit_class),
        .lk_cfg_min(lk_cfg_min),
        .lk_cfg_alpha(lk_cfg_alpha),
        .lk_cfg_cap(lk_cfg_cap),
        .lk_cfg_be_max(lk_cfg_be_max),
        .pk_deq_valid(pk_deq_valid),
        .pk_deq_class(pk_deq_class),
        .pk_deq_count(pk_deq_count),
        .pk_rd_valid(pk_rd_valid),
        .pk_rd_cell(pk_rd_cell),
        .pk_free_valid(pk_free_valid),
        .pk_free_cell(pk_free_cell),
        .pk_free_class(pk_free_class),
        .rp_free_valid(rp_free_valid),
        .rp_free_cell(rp_free_cell),
        .rp_free_class(rp_free_class),
        .adm_q_count(adm_q_count),
        .adm_q_cell(adm_q_cell),
        .adm_q_eop(adm_q_eop),
        .adm_rd_data(adm_rd_data),
        .adm_be_drop(adm_be_drop),
        .adm_oversize(adm_oversize),
        .adm_credit_err(adm_credit_err)
    );

    pal_pack u_pack (
        .clk(clk),
        .rst_n(rst_n),
        .adm_q_count(adm_q_count),
        .adm_q_cell(adm_q_cell),
        .adm_q_eop(adm_q_eop),
        .adm_rd_data(adm_rd_data),
        .co_credit_avail(co_credit_avail),
        .co_ack_seq(co_ack_seq),
        .co_nak(co_nak),
        .co_cred0(co_cred0),
        .co_cred1(co_cred1),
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
        .lk_flush(lk_flush),
        .lk_ctrl_req(lk_ctrl_req),
        .lk_ctrl_subtype(lk_ctrl_subtype),
        .lk_ctrl_tag(lk_ctrl_tag),
        .lk_ctrl_echo(lk_ctrl_echo),
        .lk_ctrl_active(lk_ctrl_active),
        .lk_cfg_quantum(lk_cfg_quantum),
        .phy_link_up(phy_link_up),
        .phy_tx_valid(phy_tx_valid),
        .phy_tx_flit_start(phy_tx_flit_start),
        .phy_tx_data(phy_tx_data),
        .pk_deq_valid(pk_deq_valid),
        .pk_deq_class(pk_deq_class),
        .pk_deq_count(pk_deq_count),
        .pk_rd_valid(pk_rd_valid),
        .pk_rd_cell(pk_rd_cell),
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
        .pk_fields_take(pk_fields_take),
        .pk_ctrl_done(pk_ctrl_done),
        .pk_tx_idle(pk_tx_idle),
        .pk_flit_sent(pk_flit_sent),
        .pk_nak_sent(pk_nak_sent),
        .pk_lost(pk_lost)
    );

    pal_rpl u_rpl (
        .clk(clk),
        .rst_n(rst_n),
        .pk_commit_valid(pk_commit_valid),
        .pk_commit_class(pk_commit_class),
        .pk_commit_start(pk_commit_start),
        .pk_commit_slots(pk_commit_slots),
        .pk_commit_eop(pk_commit_eop),
        .pk_commit_cells(pk_commit_cells),
        .pk_rpl_take(pk_rpl_take),
        .rc_ack_valid(rc_ack_valid),
        .rc_ack_seq(rc_ack_seq),
        .rc_ack_nak(rc_ack_nak),
        .lk_state(lk_state),
        .lk_flush(lk_flush),
        .lk_retrain_start(lk_retrain_start),
        .phy_link_up(phy_link_up),
        .lk_cfg_window(lk_cfg_window),
        .lk_cfg_replay_timer(lk_cfg_replay_timer),
        .lk_cfg_replay_thresh(lk_cfg_replay_thresh),
        .rp_window_open(rp_window_open),
        .rp_next_seq(rp_next_seq),
        .rp_send_seq(rp_send_seq),
        .rp_oldest(rp_oldest),
        .rp_rpl_valid(rp_rpl_valid),
        .rp_rpl_seq(rp_rpl_seq),
        .rp_rpl_class(rp_rpl_class),
        .rp_rpl_start(rp_rpl_start),
        .rp_rpl_slots(rp_rpl_slots),
        .rp_rpl_eop(rp_rpl_eop),
        .rp_rpl_cells(rp_rpl_cells),
        .rp_free_valid(rp_free_valid),
        .rp_free_cell(rp_free_cell),
        .rp_free_class(rp_free_class),
        .rp_lost_cnt(rp_lost_cnt),
        .rp_rewind(rp_rewind),
        .rp_timer_replay(rp_timer_replay),
        .rp_retrain_req(rp_retrain_req),
        .rp_unacked(rp_unacked),
        .rp_ack_progress(rp_ack_progress),
        .rp_flush_busy(rp_flush_busy)
    );

    pal_rxchk u_rxchk (
        .clk(clk),
        .rst_n(rst_n),
        .phy_rx_valid(phy_rx_valid),
        .phy_rx_flit_start(phy_rx_flit_start),
        .phy_rx_data(phy_rx_data),
        .phy_link_up(phy_link_up),
        .lk_state(lk_state),
        .lk_flush(lk_flush),
        .lk_relink(lk_relink),
        .lk_cfg_rx_alloc(lk_cfg_rx_alloc),
        .rp_oldest(rp_oldest),
        .rp_next_seq(rp_next_seq),
        .rp_flush_busy(rp_flush_busy),
        .co_ledger_sent(co_ledger_sent),
        .co_ledger_rcvd(co_ledger_rcvd),
        .rb_used(rb_used),
        .rc_acc_valid(rc_acc_valid),
        .rc_acc_class(rc_acc_class),
        .rc_acc_slots(rc_acc_slots),
        .rc_acc_eop(rc_acc_eop),
        .rc_acc_payload(rc_acc_payload),
        .rc_ack_valid(rc_ack_valid),
        .rc_ack_seq(rc_ack_seq),
        .rc_ack_nak(rc_ack_nak),
        .rc_cred_valid(rc_cred_valid),
        .rc_cred_field(rc_cred_field),
        .rc_nak_req(rc_nak_req),
        .rc_ack_local(rc_ack_local),
        .rc_init_valid(rc_init_valid),
        .rc_init_subtype(rc_init_subtype),
        .rc_init_tag(rc_init_tag),
        .rc_init_echo(rc_init_echo),
        .rc_init_active(rc_init_active),
        .rc_normal_valid(rc_normal_valid),
        .rc_crc_err(rc_crc_err),
        .rc_seq_err(rc_seq_err),
        .rc_hdr_err(rc_hdr_err),
        .rc_dup(rc_dup),
        .rc_nak_rcvd(rc_nak_rcvd),
        .rc_flit_rcvd(rc_flit_rcvd)
    );

    pal_coal u_coal (
        .clk(clk),
        .rst_n(rst_n),
        .rc_ack_local(rc_ack_local),
        .rc_nak_req(rc_nak_req),
        .rc_dup(rc_dup),
        .rc_cred_valid(rc_cred_valid),
        .rc_cred_field(rc_cred_field),
        .rb_release_valid(rb_release_valid),
        .rb_release_class(rb_release_class),
        .pk_sent_valid(pk_sent_valid),
        .pk_sent_class(pk_sent_class),
        .pk_sent_cells(pk_sent_cells),
        .pk_fields_take(pk_fields_take),
        .phy_tx_flit_start(phy_tx_flit_start),
        .phy_link_up(phy_link_up),
        .lk_state(lk_state),
        .lk_flush(lk_flush),
        .lk_cfg_credit_limit(lk_cfg_credit_limit),
        .lk_cfg_coal_bound(lk_cfg_coal_bound),
        .lk_cfg_refresh(lk_cfg_refresh),
        .co_ack_seq(co_ack_seq),
        .co_nak(co_nak),
        .co_cred0(co_cred0),
        .co_cred1(co_cred1),
        .co_ctrl_req(co_ctrl_req),
        .co_ctrl_more(co_ctrl_more),
        .co_credit_avail(co_credit_avail),
        .co_ledger_sent(co_ledger_sent),
        .co_ledger_rcvd(co_ledger_rcvd)
    );

    pal_rxbuf u_rxbuf (
        .clk(clk),
        .rst_n(rst_n),
        .rc_acc_valid(rc_acc_valid),
        .rc_acc_class(rc_acc_class),
        .rc_acc_slots(rc_acc_slots),
        .rc_acc_eop(rc_acc_eop),
        .rc_acc_payload(rc_acc_payload),
        .lk_flush(lk_flush),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tready(m_axis_tready),
        .m_axis_tdata(m_axis_tdata),
        .m_axis_tid(m_axis_tid),
        .m_axis_tlast(m_axis_tlast),
        .m_axis_tuser(m_axis_tuser),
        .m_xoff(m_xoff),
        .rb_release_valid(rb_release_valid),
        .rb_release_class(rb_release_class),
        .rb_used(rb_used)
    );

    pal_lnk u_lnk (
        .clk(clk),
        .rst_n(rst_n),
        .psel(psel),
        .penable(penable),
        .pwrite(pwrite),
        .paddr(paddr),
        .pwdata(pwdata),
        .prdata(prdata),
        .pready(pready),
        .pslverr(pslverr),
        .irq(irq),
        .phy_link_up(phy_link_up),
        .phy_retrain_req(phy_retrain_req),
        .phy_retrain_ack(phy_retrain_ack),
        .rc_init_valid(rc_init_valid),
        .rc_init_subtype(rc_init_subtype),
        .rc_init_tag(rc_init_tag),
        .rc_init_echo(rc_init_echo),
        .rc_init_active(rc_init_active),
        .rc_normal_valid(rc_normal_valid),
        .rp_retrain_req(rp_retrain_req),
        .rp_unacked(rp_unacked),
        .rp_ack_progress(rp_ack_progress),
        .rp_flush_busy(rp_flush_busy),
        .pk_ctrl_done(pk_ctrl_done),
        .pk_tx_idle(pk_tx_idle),
        .pk_commit_valid(pk_commit_valid),
        .rc_crc_err(rc_crc_err),
        .rc_seq_err(rc_seq_err),
        .rc_hdr_err(rc_hdr_err),
        .rc_dup(rc_dup),
        .rc_nak_rcvd(rc_nak_rcvd),
        .rc_flit_rcvd(rc_flit_rcvd),
        .pk_nak_sent(pk_nak_sent),
        .pk_flit_sent(pk_flit_sent),
        .pk_lost(pk_lost),
        .rp_rewind(rp_rewind),
        .rp_timer_replay(rp_timer_replay),
        .rp_lost_cnt(rp_lost_cnt),
        .adm_be_drop(adm_be_drop),
        .adm_oversize(adm_oversize),
        .adm_credit_err(adm_credit_err),
        .lk_state(lk_state),
        .lk_tx_en(lk_tx_en),
        .lk_flush(lk_flush),
        .lk_retrain_start(lk_retrain_start),
        .lk_relink(lk_relink),
        .lk_ctrl_req(lk_ctrl_req),
        .lk_ctrl_subtype(lk_ctrl_subtype),
        .lk_ctrl_tag(lk_ctrl_tag),
        .lk_ctrl_echo(lk_ctrl_echo),
        .lk_ctrl_active(lk_ctrl_active),
        .lk_cfg_min(lk_cfg_min),
        .lk_cfg_alpha(lk_cfg_alpha),
        .lk_cfg_cap(lk_cfg_cap),
        .lk_cfg_quantum(lk_cfg_quantum),
        .lk_cfg_rx_alloc(lk_cfg_rx_alloc),
        .lk_cfg_credit_limit(lk_cfg_credit_limit),
        .lk_cfg_be_max(lk_cfg_be_max),
        .lk_cfg_window(lk_cfg_window),
        .lk_cfg_replay_timer(lk_cfg_replay_timer),
        .lk_cfg_replay_thresh(lk_cfg_replay_thresh),
        .lk_cfg_coal_bound(lk_cfg_coal_bound),
        .lk_cfg_refresh(lk_cfg_refresh)
    );

endmodule
