// Palau flit link top level

module pal_flink (
    input  wire         clk,
    input  wire         rst_n,

    // Upper-layer transmit
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [511:0] s_axis_tdata,
    input  wire         s_axis_tlast,

    // Upper-layer receive
    output wire         m_axis_tvalid,
    output wire [511:0] m_axis_tdata,
    output wire         m_axis_tlast,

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

`include "pal_fl_params.vh"
`include "pal_fl_flit.vh"

    localparam SEQ_W = PAL_FL_SEQ_W;
    localparam DATA_W = PAL_FL_DATA_W;
    localparam SHARE_W = PAL_FL_SHARE_W;
    localparam BEAT_W = PAL_FL_BEAT_W;
    localparam TAG_W = PAL_FL_TAG_W;
    localparam TIMER_W = PAL_FL_TIMER_W;
    localparam THRESH_W = PAL_FL_THRESH_W;

    // Link control
    wire [PAL_FL_LK_W-1:0] fk_state;
    wire fk_active;
    wire fk_flush_tx;
    wire fk_flush_rpl;
    wire fk_flush_enc;
    wire fk_flush_rx;
    wire fk_linkup;
    wire fk_retrain_start;
    wire fk_send_init;
    wire fk_send_init_ack;
    wire [TAG_W-1:0] fk_tag;
    wire [TAG_W-1:0] fk_echo;
    wire [PAL_FL_WINDOW_W-1:0] fk_window;
    wire [TIMER_W-1:0] fk_replay_timer;
    wire [THRESH_W-1:0] fk_retrain_thresh;
    wire [TIMER_W-1:0] fk_nak_retry;
    wire [TIMER_W-1:0] fk_ack_bound;
    wire [TIMER_W-1:0] fk_refresh;

    // Transmit interface
    wire ft_new_valid;
    wire [SEQ_W-1:0] ft_new_seq;
    wire [SHARE_W-1:0] ft_new_share;
    wire ft_beat_valid;
    wire [BEAT_W-1:0] ft_beat_idx;
    wire [SEQ_W-1:0] ft_beat_seq;
    wire [DATA_W-1:0] ft_beat_data;
    wire [1:0] ft_buffered;
    wire ft_ev_framing;

    // Replay controller
    wire fr_rpl_valid;
    wire [SEQ_W-1:0] fr_rpl_seq;
    wire [SHARE_W-1:0] fr_rpl_share;
    wire fr_beat_valid;
    wire [BEAT_W-1:0] fr_beat_idx;
    wire [DATA_W-1:0] fr_beat_data;
    wire [PAL_FL_WINDOW_W-1:0] fr_unacked;
    wire [SEQ_W-1:0] fr_oldest;
    wire [SEQ_W-1:0] fr_next_tx;
    wire fr_retrain_req;
    wire fr_ack_progress;
    wire [THRESH_W-1:0] fr_rewinds;
    wire fr_ev_snak_rcvd;
    wire fr_ev_gnak_rcvd;
    wire fr_ev_timer_rewind;

    // Encoder
    wire fe_new_take;
    wire fe_rpl_take;
    wire fe_nak_take;
    wire fe_init_sent;
    wire fe_init_ack_sent;
    wire fe_ev_snak_sent;
    wire fe_ev_gnak_sent;
    wire fe_ev_replayed;

    // Decoder
    wire fd_rx_valid;
    wire [PAL_FL_TYPE_W-1:0] fd_rx_type;
    wire [SEQ_W-1:0] fd_rx_seq;
    wire [SEQ_W-1:0] fd_rx_ack;
    wire [PAL_FL_NAK_W-1:0] fd_rx_nak;
    wire [SEQ_W-1:0] fd_rx_nak_first;
    wire [PAL_FL_NAK_CNT_W-1:0] fd_rx_nak_cnt;
    wire [TAG_W-1:0] fd_rx_tag;
    wire [TAG_W-1:0] fd_rx_echo;
    wire fd_beat_valid;
    wire [BEAT_W-1:0] fd_beat_idx;
    wire [DATA_W-1:0] fd_beat_data;
    wire [PAL_FL_CORR_W-1:0] fd_ev_corr_bytes;
    wire fd_ev_corr_flit;
    wire fd_ev_uncorr;
    wire fd_ev_crc_err;
    wire fd_ev_hdr_err;
    wire fd_ev_cut;

    // Receive sequencer
    wire [SEQ_W-1:0] fq_ack;
    wire fq_nak_valid;
    wire [PAL_FL_NAK_W-1:0] fq_nak_kind;
    wire [SEQ_W-1:0] fq_nak_first;
    wire [PAL_FL_NAK_CNT_W-1:0] fq_nak_cnt;
    wire [SEQ_W-1:0] fq_expected;
    wire [SEQ_W-1:0] fq_deliver;
    wire [PAL_FL_HELD_W-1:0] fq_held;
    wire fq_ev_dup;

    pal_fl_tx u_tx (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_axis_tvalid(s_axis_tvalid),
        .s_axis_tready(s_axis_tready),
        .s_axis_tdata (s_axis_tdata),
        .s_axis_tlast (s_axis_tlast),
        .fk_active    (fk_active),
        .fk_flush     (fk_flush_tx),
        .fk_window    (fk_window),
        .fr_unacked   (fr_unacked),
        .fe_new_take  (fe_new_take),
        .ft_new_valid (ft_new_valid),
        .ft_new_seq   (ft_new_seq),
        .ft_new_share (ft_new_share),
        .ft_beat_valid(ft_beat_valid),
        .ft_beat_idx  (ft_beat_idx),
        .ft_beat_seq  (ft_beat_seq),
        .ft_beat_data (ft_beat_data),
        .ft_buffered  (ft_buffered),
        .ft_ev_framing(ft_ev_framing)
    );

    pal_fl_rpl u_rpl (
        .clk               (clk),
        .rst_n             (rst_n),
        .fk_active         (fk_active),
        .fk_flush          (fk_flush_rpl),
        .fk_retrain_start  (fk_retrain_start),
        .fk_replay_timer   (fk_replay_timer),
        .fk_retrain_thresh (fk_retrain_thresh),
        .ft_new_seq        (ft_new_seq),
        .ft_new_share      (ft_new_share),
        .ft_beat_valid     (ft_beat_valid),
        .ft_beat_idx       (ft_beat_idx),
        .ft_beat_seq       (ft_beat_seq),
        .ft_beat_data      (ft_beat_data),
        .fe_new_take       (fe_new_take),
        .fe_rpl_take       (fe_rpl_take),
        .fd_rx_valid       (fd_rx_valid),
        .fd_rx_type        (fd_rx_type),
        .fd_rx_ack         (fd_rx_ack),
        .fd_rx_nak         (fd_rx_nak),
        .fd_rx_nak_first   (fd_rx_nak_first),
        .fd_rx_nak_cnt     (fd_rx_nak_cnt),
        .fr_rpl_valid      (fr_rpl_valid),
        .fr_rpl_seq        (fr_rpl_seq),
        .fr_rpl_share      (fr_rpl_share),
        .fr_beat_valid     (fr_beat_valid),
        .fr_beat_idx       (fr_beat_idx),
        .fr_beat_data      (fr_beat_data),
        .fr_unacked        (fr_unacked),
        .fr_oldest         (fr_oldest),
        .fr_next_tx        (fr_next_tx),
        .fr_retrain_req    (fr_retrain_req),
        .fr_ack_progress   (fr_ack_progress),
        .fr_rewinds        (fr_rewinds),
        .fr_ev_snak_rcvd   (fr_ev_snak_rcvd),
        .fr_ev_gnak_rcvd   (fr_ev_gnak_rcvd),
        .fr_ev_timer_rewind(fr_ev_timer_rewind)
    );

    pal_fl_enc u_enc (
        .clk              (clk),
        .rst_n            (rst_n),
        .fk_active        (fk_active),
        .fk_flush         (fk_flush_enc),
        .fk_send_init     (fk_send_init),
        .fk_send_init_ack (fk_send_init_ack),
        .fk_tag           (fk_tag),
        .fk_echo          (fk_echo),
        .fk_ack_bound     (fk_ack_bound),
        .fk_refresh       (fk_refresh),
        .ft_new_valid     (ft_new_valid),
        .ft_new_seq       (ft_new_seq),
        .ft_new_share     (ft_new_share),
        .ft_beat_valid    (ft_beat_valid),
        .ft_beat_idx      (ft_beat_idx),
        .ft_beat_data     (ft_beat_data),
        .fr_rpl_valid     (fr_rpl_valid),
        .fr_rpl_seq       (fr_rpl_seq),
        .fr_rpl_share     (fr_rpl_share),
        .fr_beat_valid    (fr_beat_valid),
        .fr_beat_idx      (fr_beat_idx),
        .fr_beat_data     (fr_beat_data),
        .fr_next_tx       (fr_next_tx),
        .fq_ack           (fq_ack),
        .fq_nak_valid     (fq_nak_valid),
        .fq_nak_kind      (fq_nak_kind),
        .fq_nak_first     (fq_nak_first),
        .fq_nak_cnt       (fq_nak_cnt),
        .phy_link_up      (phy_link_up),
        .phy_tx_valid     (phy_tx_valid),
        .phy_tx_flit_start(phy_tx_flit_start),
        .phy_tx_data      (phy_tx_data),
        .fe_new_take      (fe_new_take),
        .fe_rpl_take      (fe_rpl_take),
        .fe_nak_take      (fe_nak_take),
        .fe_init_sent     (fe_init_sent),
        .fe_init_ack_sent (fe_init_ack_sent),
        .fe_ev_snak_sent  (fe_ev_snak_sent),
        .fe_ev_gnak_sent  (fe_ev_gnak_sent),
        .fe_ev_replayed   (fe_ev_replayed)
    );

    pal_fl_dec u_dec (
        .clk              (clk),
        .rst_n            (rst_n),
        .phy_rx_valid     (phy_rx_valid),
        .phy_rx_flit_start(phy_rx_flit_start),
        .phy_rx_data      (phy_rx_data),
        .phy_link_up      (phy_link_up),
        .fr_oldest        (fr_oldest),
        .fr_next_tx       (fr_next_tx),
        .fq_expected      (fq_expected),
        .fd_rx_valid      (fd_rx_valid),
        .fd_rx_type       (fd_rx_type),
        .fd_rx_seq        (fd_rx_seq),
        .fd_rx_ack        (fd_rx_ack),
        .fd_rx_nak        (fd_rx_nak),
        .fd_rx_nak_first  (fd_rx_nak_first),
        .fd_rx_nak_cnt    (fd_rx_nak_cnt),
        .fd_rx_tag        (fd_rx_tag),
        .fd_rx_echo       (fd_rx_echo),
        .fd_beat_valid    (fd_beat_valid),
        .fd_beat_idx      (fd_beat_idx),
        .fd_beat_data     (fd_beat_data),
        .fd_ev_corr_bytes (fd_ev_corr_bytes),
        .fd_ev_corr_flit  (fd_ev_corr_flit),
        .fd_ev_uncorr     (fd_ev_uncorr),
        .fd_ev_crc_err    (fd_ev_crc_err),
        .fd_ev_hdr_err    (fd_ev_hdr_err),
        .fd_ev_cut        (fd_ev_cut)
    );

    pal_fl_rx u_rx (
        .clk          (clk),
        .rst_n        (rst_n),
        .fk_active    (fk_active),
        .fk_flush     (fk_flush_rx),
        .fk_linkup    (fk_linkup),
        .fk_nak_retry (fk_nak_retry),
        .fd_rx_valid  (fd_rx_valid),
        .fd_rx_type   (fd_rx_type),
        .fd_rx_seq    (fd_rx_seq),
        .fd_beat_valid(fd_beat_valid),
        .fd_beat_idx  (fd_beat_idx),
        .fd_beat_data (fd_beat_data),
        .fe_nak_take  (fe_nak_take),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tdata (m_axis_tdata),
        .m_axis_tlast (m_axis_tlast),
        .fq_ack       (fq_ack),
        .fq_nak_valid (fq_nak_valid),
        .fq_nak_kind  (fq_nak_kind),
        .fq_nak_first (fq_nak_first),
        .fq_nak_cnt   (fq_nak_cnt),
        .fq_expected  (fq_expected),
        .fq_deliver   (fq_deliver),
        .fq_held      (fq_held),
        .fq_ev_dup    (fq_ev_dup)
    );

    pal_fl_lnk u_lnk (
        .clk               (clk),
        .rst_n             (rst_n),
        .psel              (psel),
        .penable           (penable),
        .pwrite            (pwrite),
        .paddr             (paddr),
        .pwdata            (pwdata),
        .prdata            (prdata),
        .pready            (pready),
        .pslverr           (pslverr),
        .irq               (irq),
        .phy_link_up       (phy_link_up),
        .phy_retrain_req   (phy_retrain_req),
        .phy_retrain_ack   (phy_retrain_ack),
        .fd_rx_valid       (fd_rx_valid),
        .fd_rx_type        (fd_rx_type),
        .fd_rx_seq         (fd_rx_seq),
        .fd_rx_ack         (fd_rx_ack),
        .fd_rx_tag         (fd_rx_tag),
        .fd_rx_echo        (fd_rx_echo),
        .fd_ev_corr_bytes  (fd_ev_corr_bytes),
        .fd_ev_corr_flit   (fd_ev_corr_flit),
        .fd_ev_uncorr      (fd_ev_uncorr),
        .fd_ev_crc_err     (fd_ev_crc_err),
        .fd_ev_hdr_err     (fd_ev_hdr_err),
        .fd_ev_cut         (fd_ev_cut),
        .fe_new_take       (fe_new_take),
        .fe_init_sent      (fe_init_sent),
        .fe_init_ack_sent  (fe_init_ack_sent),
        .fe_ev_snak_sent   (fe_ev_snak_sent),
        .fe_ev_gnak_sent   (fe_ev_gnak_sent),
        .fe_ev_replayed    (fe_ev_replayed),
        .ft_buffered       (ft_buffered),
        .ft_ev_framing     (ft_ev_framing),
        .fr_unacked        (fr_unacked),
        .fr_oldest         (fr_oldest),
        .fr_next_tx        (fr_next_tx),
        .fr_retrain_req    (fr_retrain_req),
        .fr_ack_progress   (fr_ack_progress),
        .fr_rewinds        (fr_rewinds),
        .fr_ev_snak_rcvd   (fr_ev_snak_rcvd),
        .fr_ev_gnak_rcvd   (fr_ev_gnak_rcvd),
        .fr_ev_timer_rewind(fr_ev_timer_rewind),
        .fq_expected       (fq_expected),
        .fq_deliver        (fq_deliver),
        .fq_held           (fq_held),
        .fq_ev_dup         (fq_ev_dup),
        .fk_state          (fk_state),
        .fk_active         (fk_active),
        .fk_flush_tx       (fk_flush_tx),
        .fk_flush_rpl      (fk_flush_rpl),
        .fk_flush_enc      (fk_flush_enc),
        .fk_flush_rx       (fk_flush_rx),
        .fk_linkup         (fk_linkup),
        .fk_retrain_start  (fk_retrain_start),
        .fk_send_init      (fk_send_init),
        .fk_send_init_ack  (fk_send_init_ack),
        .fk_tag            (fk_tag),
        .fk_echo           (fk_echo),
        .fk_window         (fk_window),
        .fk_replay_timer   (fk_replay_timer),
        .fk_retrain_thresh (fk_retrain_thresh),
        .fk_nak_retry      (fk_nak_retry),
        .fk_ack_bound      (fk_ack_bound),
        .fk_refresh        (fk_refresh)
    );

endmodule
