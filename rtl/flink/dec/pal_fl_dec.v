// Flit link decoder

module pal_fl_dec (
    clk,
    rst_n,
    phy_rx_valid,
    phy_rx_flit_start,
    phy_rx_data,
    phy_link_up,
    fr_oldest,
    fr_next_tx,
    fq_expected,
    fd_rx_valid,
    fd_rx_type,
    fd_rx_seq,
    fd_rx_ack,
    fd_rx_nak,
    fd_rx_nak_first,
    fd_rx_nak_cnt,
    fd_rx_tag,
    fd_rx_echo,
    fd_beat_valid,
    fd_beat_idx,
    fd_beat_data,
    fd_ev_corr_bytes,
    fd_ev_corr_flit,
    fd_ev_uncorr,
    fd_ev_crc_err,
    fd_ev_hdr_err,
    fd_ev_cut
);

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"

  localparam SYN_W = 8 * PAL_FL_RS_LANES;
  localparam MATCH_W = PAL_FL_RS_LANES * PAL_FL_RS_N;
  localparam CRC_W = 32;
  localparam FIELDS_W = PAL_FL_HDR_RSVD_LSB;

  input wire clk;
  input wire rst_n;

  input wire phy_rx_valid;
  input wire phy_rx_flit_start;
  input wire [PAL_FL_DATA_W-1:0] phy_rx_data;
  input wire phy_link_up;

  input wire [PAL_FL_SEQ_W-1:0] fr_oldest;
  input wire [PAL_FL_SEQ_W-1:0] fr_next_tx;
  input wire [PAL_FL_SEQ_W-1:0] fq_expected;

  output wire fd_rx_valid;
  output wire [PAL_FL_TYPE_W-1:0] fd_rx_type;
  output wire [PAL_FL_SEQ_W-1:0] fd_rx_seq;
  output wire [PAL_FL_SEQ_W-1:0] fd_rx_ack;
  output wire [PAL_FL_NAK_W-1:0] fd_rx_nak;
  output wire [PAL_FL_SEQ_W-1:0] fd_rx_nak_first;
  output wire [PAL_FL_NAK_CNT_W-1:0] fd_rx_nak_cnt;
  output wire [PAL_FL_TAG_W-1:0] fd_rx_tag;
  output wire [PAL_FL_TAG_W-1:0] fd_rx_echo;
  output wire fd_beat_valid;
  output wire [PAL_FL_BEAT_W-1:0] fd_beat_idx;
  output wire [PAL_FL_DATA_W-1:0] fd_beat_data;
  output wire [PAL_FL_CORR_W-1:0] fd_ev_corr_bytes;
  output wire fd_ev_corr_flit;
  output wire fd_ev_uncorr;
  output wire fd_ev_crc_err;
  output wire fd_ev_hdr_err;
  output wire fd_ev_cut;

  // Framing and syndromes
  wire dec_wr_en;
  wire dec_wr_slot;
  wire [PAL_FL_BEAT_W-1:0] dec_wr_beat;
  wire dec_done_s1;
  wire dec_slot_s1;
  wire [SYN_W-1:0] dec_syn0_s1;
  wire [SYN_W-1:0] dec_syn1_s1;
  wire [CRC_W-1:0] dec_crc_s1;
  wire [FIELDS_W-1:0] dec_hdr_s1;
  wire [CRC_W-1:0] dec_crc_field_s1;

  pal_fl_dec_frame u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_flit_start(phy_rx_flit_start),
      .phy_rx_data(phy_rx_data),
      .phy_link_up(phy_link_up),
      .dec_wr_en(dec_wr_en),
      .dec_wr_slot(dec_wr_slot),
      .dec_wr_beat(dec_wr_beat),
      .dec_done_s1(dec_done_s1),
      .dec_slot_s1(dec_slot_s1),
      .dec_syn0_s1(dec_syn0_s1),
      .dec_syn1_s1(dec_syn1_s1),
      .dec_crc_s1(dec_crc_s1),
      .dec_hdr_s1(dec_hdr_s1),
      .dec_crc_field_s1(dec_crc_field_s1),
      .fd_ev_cut(fd_ev_cut)
  );

  // Error location
  wire [MATCH_W-1:0] dec_loc_match_s1;
  wire dec_done_s2;
  wire dec_slot_s2;
  wire dec_uncorr_s2;
  wire [PAL_FL_CORR_W-1:0] dec_fixes_s2;
  wire [SYN_W-1:0] dec_val_s2;
  wire [MATCH_W-1:0] dec_match_s2;

  pal_fl_dec_loc u_loc (
      .clk(clk),
      .rst_n(rst_n),
      .dec_done_s1(dec_done_s1),
      .dec_slot_s1(dec_slot_s1),
      .dec_syn0_s1(dec_syn0_s1),
      .dec_syn1_s1(dec_syn1_s1),
      .dec_loc_match_s1(dec_loc_match_s1),
      .dec_done_s2(dec_done_s2),
      .dec_slot_s2(dec_slot_s2),
      .dec_uncorr_s2(dec_uncorr_s2),
      .dec_fixes_s2(dec_fixes_s2),
      .dec_val_s2(dec_val_s2),
      .dec_match_s2(dec_match_s2)
  );

  // Flit store and correction
  wire dec_rd_slot;
  wire [PAL_FL_BEAT_W-1:0] dec_rd_beat;
  wire [PAL_FL_DATA_W-1:0] dec_rd_data;

  pal_fl_dec_store u_store (
      .clk(clk),
      .dec_wr_en(dec_wr_en),
      .dec_wr_slot(dec_wr_slot),
      .dec_wr_beat(dec_wr_beat),
      .dec_wr_data(phy_rx_data),
      .dec_done_s1(dec_done_s1),
      .dec_slot_s1(dec_slot_s1),
      .dec_syn0_s1(dec_syn0_s1),
      .dec_loc_match_s1(dec_loc_match_s1),
      .dec_rd_slot(dec_rd_slot),
      .dec_rd_beat(dec_rd_beat),
      .dec_rd_data(dec_rd_data)
  );

  // CRC and header checks
  wire dec_done_s4;
  wire dec_slot_s4;
  wire dec_deliver_s4;

  pal_fl_dec_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .dec_done_s2(dec_done_s2),
      .dec_slot_s2(dec_slot_s2),
      .dec_uncorr_s2(dec_uncorr_s2),
      .dec_fixes_s2(dec_fixes_s2),
      .dec_val_s2(dec_val_s2),
      .dec_match_s2(dec_match_s2),
      .dec_crc_s1(dec_crc_s1),
      .dec_hdr_s1(dec_hdr_s1),
      .dec_crc_field_s1(dec_crc_field_s1),
      .fr_oldest(fr_oldest),
      .fr_next_tx(fr_next_tx),
      .fq_expected(fq_expected),
      .dec_done_s4(dec_done_s4),
      .dec_slot_s4(dec_slot_s4),
      .dec_deliver_s4(dec_deliver_s4),
      .fd_rx_valid(fd_rx_valid),
      .fd_rx_type(fd_rx_type),
      .fd_rx_seq(fd_rx_seq),
      .fd_rx_ack(fd_rx_ack),
      .fd_rx_nak(fd_rx_nak),
      .fd_rx_nak_first(fd_rx_nak_first),
      .fd_rx_nak_cnt(fd_rx_nak_cnt),
      .fd_rx_tag(fd_rx_tag),
      .fd_rx_echo(fd_rx_echo),
      .fd_ev_corr_bytes(fd_ev_corr_bytes),
      .fd_ev_corr_flit(fd_ev_corr_flit),
      .fd_ev_uncorr(fd_ev_uncorr),
      .fd_ev_crc_err(fd_ev_crc_err),
      .fd_ev_hdr_err(fd_ev_hdr_err)
  );

  // Beat delivery
  pal_fl_dec_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .dec_done_s4(dec_done_s4),
      .dec_slot_s4(dec_slot_s4),
      .dec_deliver_s4(dec_deliver_s4),
      .dec_rd_slot(dec_rd_slot),
      .dec_rd_beat(dec_rd_beat),
      .dec_rd_data(dec_rd_data),
      .fd_beat_valid(fd_beat_valid),
      .fd_beat_idx(fd_beat_idx),
      .fd_beat_data(fd_beat_data)
  );

endmodule
