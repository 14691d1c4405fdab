// Receive checker

module pal_rxchk #(
    parameter SEQ_W = 10,
    parameter DUP_WINDOW = 128
) (
    clk,
    rst_n,
    phy_rx_valid,
    phy_rx_flit_start,
    phy_rx_data,
    phy_link_up,
    lk_state,
    lk_flush,
    lk_relink,
    lk_cfg_rx_alloc,
    rp_oldest,
    rp_next_seq,
    rp_flush_busy,
    co_ledger_sent,
    co_ledger_rcvd,
    rb_used,
    rc_acc_valid,
    rc_acc_class,
    rc_acc_slots,
    rc_acc_eop,
    rc_acc_payload,
    rc_ack_valid,
    rc_ack_seq,
    rc_ack_nak,
    rc_cred_valid,
    rc_cred_field,
    rc_nak_req,
    rc_ack_local,
    rc_init_valid,
    rc_init_subtype,
    rc_init_tag,
    rc_init_echo,
    rc_init_active,
    rc_normal_valid,
    rc_crc_err,
    rc_seq_err,
    rc_hdr_err,
    rc_dup,
    rc_nak_rcvd,
    rc_flit_rcvd
);

  `include "pal_params.vh"
  `include "pal_flit.vh"

  localparam HEADER_W = 8 * (PAL_SLOT0_BYTE - PAL_HDR_BYTE);
  localparam CRED_FIELD_W = 2 * PAL_CRED_ENTRY_W;

  input wire clk;
  input wire rst_n;

  input wire phy_rx_valid;
  input wire phy_rx_flit_start;
  input wire [PAL_DATA_W-1:0] phy_rx_data;
  input wire phy_link_up;

  input wire [PAL_LK_W-1:0] lk_state;
  input wire lk_flush;
  input wire lk_relink;
  input wire [PAL_CLASSES*PAL_ALLOC_W-1:0] lk_cfg_rx_alloc;
  input wire [SEQ_W-1:0] rp_oldest;
  input wire [SEQ_W-1:0] rp_next_seq;
  input wire rp_flush_busy;
  input wire [PAL_CLASSES*PAL_TOTAL_W-1:0] co_ledger_sent;
  input wire [PAL_CLASSES*PAL_TOTAL_W-1:0] co_ledger_rcvd;
  input wire [PAL_CLASSES*PAL_ALLOC_W-1:0] rb_used;

  output wire rc_acc_valid;
  output wire [PAL_CLASS_W-1:0] rc_acc_class;
  output wire [PAL_SLOT_W-1:0] rc_acc_slots;
  output wire [PAL_EOP_W-1:0] rc_acc_eop;
  output wire [PAL_PAYLOAD_BITS-1:0] rc_acc_payload;
  output wire rc_ack_valid;
  output wire [SEQ_W-1:0] rc_ack_seq;
  output wire rc_ack_nak;
  output wire rc_cred_valid;
  output wire [CRED_FIELD_W-1:0] rc_cred_field;
  output wire rc_nak_req;
  output wire [SEQ_W-1:0] rc_ack_local;
  output wire rc_init_valid;
  output wire [PAL_CLASS_W-1:0] rc_init_subtype;
  output wire [PAL_TAG_W-1:0] rc_init_tag;
  output wire [PAL_TAG_W-1:0] rc_init_echo;
  output wire rc_init_active;
  output wire rc_normal_valid;
  output wire rc_crc_err;
  output wire rc_seq_err;
  output wire rc_hdr_err;
  output wire rc_dup;
  output wire rc_nak_rcvd;
  output wire rc_flit_rcvd;

  // Flit handed from capture to checks
  wire rc_flit_done_s1;
  wire rc_flit_cut_s1;
  wire [HEADER_W-1:0] rc_flit_header;
  wire [CRED_FIELD_W-1:0] rc_flit_cred;
  wire rc_flit_crc_ok;

  pal_rxchk_beat u_beat (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_flit_start(phy_rx_flit_start),
      .phy_rx_data(phy_rx_data),
      .phy_link_up(phy_link_up),
      .rc_flit_done_s1(rc_flit_done_s1),
      .rc_flit_cut_s1(rc_flit_cut_s1),
      .rc_flit_header(rc_flit_header),
      .rc_flit_cred(rc_flit_cred),
      .rc_flit_crc_ok(rc_flit_crc_ok),
      .rc_acc_payload(rc_acc_payload)
  );

  pal_rxchk_check #(
      .SEQ_W(SEQ_W),
      .DUP_WINDOW(DUP_WINDOW)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .rc_flit_done_s1(rc_flit_done_s1),
      .rc_flit_cut_s1(rc_flit_cut_s1),
      .rc_flit_header(rc_flit_header),
      .rc_flit_cred(rc_flit_cred),
      .rc_flit_crc_ok(rc_flit_crc_ok),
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

endmodule
