// Decoder CRC and header checks

module pal_fl_dec_check (
    clk,
    rst_n,
    dec_done_s2,
    dec_slot_s2,
    dec_uncorr_s2,
    dec_fixes_s2,
    dec_val_s2,
    dec_match_s2,
    dec_crc_s1,
    dec_hdr_s1,
    dec_crc_field_s1,
    fr_oldest,
    fr_next_tx,
    fq_expected,
    dec_done_s4,
    dec_slot_s4,
    dec_deliver_s4,
    fd_rx_valid,
    fd_rx_type,
    fd_rx_seq,
    fd_rx_ack,
    fd_rx_nak,
    fd_rx_nak_first,
    fd_rx_nak_cnt,
    fd_rx_tag,
    fd_rx_echo,
    fd_ev_corr_bytes,
    fd_ev_corr_flit,
    fd_ev_uncorr,
    fd_ev_crc_err,
    fd_ev_hdr_err
);

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"

  localparam CRC_W = 32;
  localparam PARTS = PAL_FL_BEATS;
  localparam SYN_W = 8 * PAL_FL_RS_LANES;
  localparam MATCH_W = PAL_FL_RS_LANES * PAL_FL_RS_N;
  localparam CHECKED_BYTES = PAL_FL_PAR_BYTE;
  localparam FIELDS_W = PAL_FL_HDR_RSVD_LSB;
  localparam LAST_PART_BYTES = PAL_FL_CRC_LEN - (PAL_FL_BEATS - 1) * PAL_FL_BEAT_BYTES;
  localparam SPAN_W = PAL_FL_SEQ_W + 1;
  localparam [CRC_W-1:0] CRC_ZERO = {CRC_W{1'b0}};
  localparam [PAL_FL_SEQ_W-1:0] SEQ_ONE = {{(PAL_FL_SEQ_W - 1) {1'b0}}, 1'b1};
  localparam [PAL_FL_SEQ_W-1:0] RX_SPAN = PAL_FL_RX_SPAN;
  localparam [PAL_FL_SEQ_W-1:0] DUP_FROM = (1 << PAL_FL_SEQ_W) - PAL_FL_DUP_SPAN;
  localparam [PAL_FL_NAK_W-1:0] NAK_IMPOSSIBLE = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire dec_done_s2;
  input wire dec_slot_s2;
  input wire dec_uncorr_s2;
  input wire [PAL_FL_CORR_W-1:0] dec_fixes_s2;
  input wire [SYN_W-1:0] dec_val_s2;
  input wire [MATCH_W-1:0] dec_match_s2;
  input wire [CRC_W-1:0] dec_crc_s1;
  input wire [FIELDS_W-1:0] dec_hdr_s1;
  input wire [CRC_W-1:0] dec_crc_field_s1;

  input wire [PAL_FL_SEQ_W-1:0] fr_oldest;
  input wire [PAL_FL_SEQ_W-1:0] fr_next_tx;
  input wire [PAL_FL_SEQ_W-1:0] fq_expected;

  output reg dec_done_s4;
  output reg dec_slot_s4;
  output wire dec_deliver_s4;

  output reg fd_rx_valid;
  output reg [PAL_FL_TYPE_W-1:0] fd_rx_type;
  output reg [PAL_FL_SEQ_W-1:0] fd_rx_seq;
  output reg [PAL_FL_SEQ_W-1:0] fd_rx_ack;
  output reg [PAL_FL_NAK_W-1:0] fd_rx_nak;
  output reg [PAL_FL_SEQ_W-1:0] fd_rx_nak_first;
  output reg [PAL_FL_NAK_CNT_W-1:0] fd_rx_nak_cnt;
  output reg [PAL_FL_TAG_W-1:0] fd_rx_tag;
  output reg [PAL_FL_TAG_W-1:0] fd_rx_echo;
  output reg [PAL_FL_CORR_W-1:0] fd_ev_corr_bytes;
  output reg fd_ev_corr_flit;
  output reg fd_ev_uncorr;
  output reg fd_ev_crc_err;
  output reg fd_ev_hdr_err;

  // Error pattern of the checked bytes. Byte i sits in lane i mod 4 at
  // position i div 4, found by the match of power 63 - i div 4.
  wire [8*CHECKED_BYTES-1:0] error_s2;

  genvar i;
  generate
    for (i = 0; i < CHECKED_BYTES; i = i + 1) begin : g_byte
      localparam LANE = i % PAL_FL_RS_LANES;
      localparam POWER = PAL_FL_RS_N - 1 - i / PAL_FL_RS_LANES;
      assign error_s2[8*i+:8] = dec_val_s2[8*LANE+:8] & {8{dec_match_s2[PAL_FL_RS_N*LANE+POWER]}};
    end
  endgenerate

  // CRC contribution of the error pattern, a beat at a time from zero. The
  // CRC is linear, so the corrected flit's CRC register is the received one
  // XOR this contribution.
  wire [CRC_W*PARTS-1:0] part;

  pal_crc32_slice #(
      .BYTES(PAL_FL_BEAT_BYTES)
  ) u_part0 (
      .crc_in (CRC_ZERO),
      .data   (error_s2[0+:PAL_FL_DATA_W]),
      .crc_out(part[0+:CRC_W])
  );

  pal_crc32_slice #(
      .BYTES(PAL_FL_BEAT_BYTES)
  ) u_part1 (
      .crc_in (CRC_ZERO),
      .data   (error_s2[PAL_FL_DATA_W+:PAL_FL_DATA_W]),
      .crc_out(part[CRC_W+:CRC_W])
  );

  pal_crc32_slice #(
      .BYTES(PAL_FL_BEAT_BYTES)
  ) u_part2 (
      .crc_in (CRC_ZERO),
      .data   (error_s2[2*PAL_FL_DATA_W+:PAL_FL_DATA_W]),
      .crc_out(part[2*CRC_W+:CRC_W])
  );

  pal_crc32_slice #(
      .BYTES(LAST_PART_BYTES)
  ) u_part3 (
      .crc_in (CRC_ZERO),
      .data   (error_s2[3*PAL_FL_DATA_W+:8*LAST_PART_BYTES]),
      .crc_out(part[3*CRC_W+:CRC_W])
  );

  // Correct the header and CRC field. The received CRC and fields are held
  // until the next flit's last beat, four cycles on at the earliest.
  wire [FIELDS_W-1:0] hdr_s2 = dec_hdr_s1 ^ error_s2[8*PAL_FL_HDR_BYTE+:FIELDS_W];
  wire [CRC_W-1:0] crc_field_s2 = dec_crc_field_s1 ^ error_s2[8*PAL_FL_CRC_BYTE+:CRC_W];

  // Stage 3: partial CRCs, corrected header and CRC field
  reg done_s3;
  reg slot_s3;
  reg uncorr_s3;
  reg [PAL_FL_CORR_W-1:0] fixes_s3;
  reg [CRC_W*PARTS-1:0] part_s3;
  reg [CRC_W-1:0] crc_rx_s3;
  reg [FIELDS_W-1:0] hdr_s3;
  reg [CRC_W-1:0] crc_field_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_s3 <= 1'b0;
    else done_s3 <= dec_done_s2;
  end

  always @(posedge clk) begin
    slot_s3      <= dec_slot_s2;
    uncorr_s3    <= dec_uncorr_s2;
    fixes_s3     <= dec_fixes_s2;
    part_s3      <= part;
    crc_rx_s3    <= dec_crc_s1;
    hdr_s3       <= hdr_s2;
    crc_field_s3 <= crc_field_s2;
  end

  // Move each part past the bytes that follow it
  wire [CRC_W-1:0] moved0;
  wire [CRC_W-1:0] moved1;
  wire [CRC_W-1:0] moved2;

  pal_crc32_shift #(
      .BYTES(2 * PAL_FL_BEAT_BYTES + LAST_PART_BYTES)
  ) u_move0 (
      .crc_in (part_s3[0+:CRC_W]),
      .crc_out(moved0)
  );

  pal_crc32_shift #(
      .BYTES(PAL_FL_BEAT_BYTES + LAST_PART_BYTES)
  ) u_move1 (
      .crc_in (part_s3[CRC_W+:CRC_W]),
      .crc_out(moved1)
  );

  pal_crc32_shift #(
      .BYTES(LAST_PART_BYTES)
  ) u_move2 (
      .crc_in (part_s3[2*CRC_W+:CRC_W]),
      .crc_out(moved2)
  );

  wire [CRC_W-1:0] crc_reg = crc_rx_s3 ^ moved0 ^ moved1 ^ moved2 ^ part_s3[3*CRC_W+:CRC_W];
  wire crc_ok = (~crc_reg == crc_field_s3);

  // Split the header
  wire [PAL_FL_TYPE_W-1:0] hdr_type = hdr_s3[PAL_FL_HDR_TYPE_LSB+:PAL_FL_TYPE_W];
  wire [PAL_FL_NAK_W-1:0] hdr_nak = hdr_s3[PAL_FL_HDR_NAK_LSB+:PAL_FL_NAK_W];
  wire [PAL_FL_NAK_CNT_W-1:0] hdr_nak_cnt = hdr_s3[PAL_FL_HDR_NAK_CNT_LSB+:PAL_FL_NAK_CNT_W];
  wire hdr_flow = (hdr_type == PAL_FL_TYPE_DATA) | (hdr_type == PAL_FL_TYPE_CTRL);

  // Judge the fields that need no link state
  wire type_bad = (hdr_type != PAL_FL_TYPE_DATA) & (hdr_type != PAL_FL_TYPE_CTRL) &
      (hdr_type != PAL_FL_TYPE_INIT) & (hdr_type != PAL_FL_TYPE_INIT_ACK);
  wire nak_bad = hdr_flow & (hdr_nak == NAK_IMPOSSIBLE);
  wire cnt_bad = hdr_flow & (hdr_nak == PAL_FL_NAK_SEL) & (hdr_nak_cnt == {PAL_FL_NAK_CNT_W{1'b0}});

  // Stage 4: CRC result and the header
  reg uncorr_s4;
  reg [PAL_FL_CORR_W-1:0] fixes_s4;
  reg crc_ok_s4;
  reg fixed_bad_s4;
  reg [FIELDS_W-1:0] hdr_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_done_s4 <= 1'b0;
    else dec_done_s4 <= done_s3;
  end

  always @(posedge clk) begin
    dec_slot_s4  <= slot_s3;
    uncorr_s4    <= uncorr_s3;
    fixes_s4     <= fixes_s3;
    crc_ok_s4    <= crc_ok;
    fixed_bad_s4 <= type_bad | nak_bad | cnt_bad;
    hdr_s4       <= hdr_s3;
  end

  wire [PAL_FL_SEQ_W-1:0] seq_s4 = hdr_s4[PAL_FL_HDR_SEQ_LSB+:PAL_FL_SEQ_W];
  wire [PAL_FL_SEQ_W-1:0] ack_s4 = hdr_s4[PAL_FL_HDR_ACK_LSB+:PAL_FL_SEQ_W];
  wire [PAL_FL_TYPE_W-1:0] type_s4 = hdr_s4[PAL_FL_HDR_TYPE_LSB+:PAL_FL_TYPE_W];
  wire [PAL_FL_NAK_W-1:0] nak_s4 = hdr_s4[PAL_FL_HDR_NAK_LSB+:PAL_FL_NAK_W];
  wire [PAL_FL_SEQ_W-1:0] nak_first_s4 = hdr_s4[PAL_FL_HDR_NAK_FIRST_LSB+:PAL_FL_SEQ_W];
  wire [PAL_FL_NAK_CNT_W-1:0] nak_cnt_s4 = hdr_s4[PAL_FL_HDR_NAK_CNT_LSB+:PAL_FL_NAK_CNT_W];
  wire is_data_s4 = (type_s4 == PAL_FL_TYPE_DATA);
  wire is_ctrl_s4 = (type_s4 == PAL_FL_TYPE_CTRL);

  // Judge ack and NAK against the local sender's range
  wire [PAL_FL_SEQ_W-1:0] sent_span = fr_next_tx - fr_oldest;
  wire [PAL_FL_SEQ_W-1:0] ack_off = ack_s4 - fr_oldest + SEQ_ONE;
  wire [PAL_FL_SEQ_W-1:0] nak_off = nak_first_s4 - fr_oldest + SEQ_ONE;
  wire [SPAN_W-1:0] nak_end = {1'b0, nak_off} + {{(SPAN_W - PAL_FL_NAK_CNT_W) {1'b0}}, nak_cnt_s4};
  wire ack_in = (ack_off <= sent_span);
  wire nak_in = (nak_s4 != PAL_FL_NAK_SEL) | (nak_end <= {1'b0, sent_span} + SEQ_ONE);

  // Judge the sequence number against E
  wire [PAL_FL_SEQ_W-1:0] seq_off = seq_s4 - fq_expected;
  wire data_in = (seq_off < RX_SPAN) | (seq_off >= DUP_FROM);
  wire ctrl_in = (seq_off <= RX_SPAN);
  wire seq_in = (is_data_s4 & data_in) | (is_ctrl_s4 & ctrl_in);

  wire flow_s4 = is_data_s4 | is_ctrl_s4;
  wire hdr_bad = fixed_bad_s4 | (flow_s4 & ~(ack_in & nak_in & seq_in));
  wire pass = dec_done_s4 & ~uncorr_s4 & crc_ok_s4 & ~hdr_bad;

  assign dec_deliver_s4 = pass & is_data_s4;

  // Outcome of the flit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_rx_valid      <= 1'b0;
      fd_ev_corr_bytes <= {PAL_FL_CORR_W{1'b0}};
      fd_ev_corr_flit  <= 1'b0;
      fd_ev_uncorr     <= 1'b0;
      fd_ev_crc_err    <= 1'b0;
      fd_ev_hdr_err    <= 1'b0;
    end else begin
      fd_rx_valid      <= pass;
      fd_ev_corr_bytes <= (dec_done_s4 & ~uncorr_s4) ? fixes_s4 : {PAL_FL_CORR_W{1'b0}};
      fd_ev_corr_flit  <= dec_done_s4 & ~uncorr_s4 & (fixes_s4 != {PAL_FL_CORR_W{1'b0}});
      fd_ev_uncorr     <= dec_done_s4 & uncorr_s4;
      fd_ev_crc_err    <= dec_done_s4 & ~uncorr_s4 & ~crc_ok_s4;
      fd_ev_hdr_err    <= dec_done_s4 & ~uncorr_s4 & crc_ok_s4 & hdr_bad;
    end
  end

  always @(posedge clk) begin
    if (dec_done_s4) begin
      fd_rx_type      <= type_s4;
      fd_rx_seq       <= seq_s4;
      fd_rx_ack       <= ack_s4;
      fd_rx_nak       <= nak_s4;
      fd_rx_nak_first <= nak_first_s4;
      fd_rx_nak_cnt   <= nak_cnt_s4;
      fd_rx_tag       <= hdr_s4[PAL_FL_HDR_TAG_LSB+:PAL_FL_TAG_W];
      fd_rx_echo      <= hdr_s4[PAL_FL_HDR_ECHO_LSB+:PAL_FL_TAG_W];
    end
  end

endmodule
