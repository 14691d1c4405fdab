// Flit link encoder

module pal_fl_enc (
    clk,
    rst_n,
    fk_active,
    fk_flush,
    fk_send_init,
    fk_send_init_ack,
    fk_tag,
    fk_echo,
    fk_ack_bound,
    fk_refresh,
    ft_new_valid,
    ft_new_seq,
    ft_new_share,
    ft_beat_valid,
    ft_beat_idx,
    ft_beat_data,
    fr_rpl_valid,
    fr_rpl_seq,
    fr_rpl_share,
    fr_beat_valid,
    fr_beat_idx,
    fr_beat_data,
    fr_next_tx,
    fq_ack,
    fq_nak_valid,
    fq_nak_kind,
    fq_nak_first,
    fq_nak_cnt,
    phy_link_up,
    phy_tx_valid,
    phy_tx_flit_start,
    phy_tx_data,
    fe_new_take,
    fe_rpl_take,
    fe_nak_take,
    fe_init_sent,
    fe_init_ack_sent,
    fe_ev_snak_sent,
    fe_ev_gnak_sent,
    fe_ev_replayed
);

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"
  `include "pal_crc32.vh"

  localparam CRC_W = 32;
  localparam TAIL_W = 8 * (PAL_FL_FLIT_BYTES - PAL_FL_HDR_BYTE);
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_NEW = 2'd0;
  localparam [KIND_W-1:0] KIND_RPL = 2'd1;
  localparam [KIND_W-1:0] KIND_GEN = 2'd2;
  localparam [PAL_FL_BEAT_W-1:0] FIRST_BEAT = 2'd0;
  localparam [PAL_FL_BEAT_W-1:0] LAST_BEAT = 2'd3;
  localparam [PAL_FL_SEQ_W-1:0] SEQ_ZERO = {PAL_FL_SEQ_W{1'b0}};
  localparam [PAL_FL_SEQ_W-1:0] ACK_NONE = {PAL_FL_SEQ_W{1'b1}};
  localparam [PAL_FL_TIMER_W-1:0] TIMER_MAX = {PAL_FL_TIMER_W{1'b1}};
  localparam [PAL_FL_TIMER_W-1:0] TIMER_ONE = {{(PAL_FL_TIMER_W - 1) {1'b0}}, 1'b1};
  localparam [PAL_FL_TIMER_W-1:0] TIMER_ZERO = {PAL_FL_TIMER_W{1'b0}};
  localparam [PAL_FL_TIMER_W:0] LEAD = 2;

  input wire clk;
  input wire rst_n;

  input wire fk_active;
  input wire fk_flush;
  input wire fk_send_init;
  input wire fk_send_init_ack;
  input wire [PAL_FL_TAG_W-1:0] fk_tag;
  input wire [PAL_FL_TAG_W-1:0] fk_echo;
  input wire [PAL_FL_TIMER_W-1:0] fk_ack_bound;
  input wire [PAL_FL_TIMER_W-1:0] fk_refresh;

  input wire ft_new_valid;
  input wire [PAL_FL_SEQ_W-1:0] ft_new_seq;
  input wire [PAL_FL_SHARE_W-1:0] ft_new_share;
  input wire ft_beat_valid;
  input wire [PAL_FL_BEAT_W-1:0] ft_beat_idx;
  input wire [PAL_FL_DATA_W-1:0] ft_beat_data;

  input wire fr_rpl_valid;
  input wire [PAL_FL_SEQ_W-1:0] fr_rpl_seq;
  input wire [PAL_FL_SHARE_W-1:0] fr_rpl_share;
  input wire fr_beat_valid;
  input wire [PAL_FL_BEAT_W-1:0] fr_beat_idx;
  input wire [PAL_FL_DATA_W-1:0] fr_beat_data;
  input wire [PAL_FL_SEQ_W-1:0] fr_next_tx;

  input wire [PAL_FL_SEQ_W-1:0] fq_ack;
  input wire fq_nak_valid;
  input wire [PAL_FL_NAK_W-1:0] fq_nak_kind;
  input wire [PAL_FL_SEQ_W-1:0] fq_nak_first;
  input wire [PAL_FL_NAK_CNT_W-1:0] fq_nak_cnt;

  input wire phy_link_up;
  output reg phy_tx_valid;
  output reg phy_tx_flit_start;
  output reg [PAL_FL_DATA_W-1:0] phy_tx_data;

  output wire fe_new_take;
  output wire fe_rpl_take;
  output wire fe_nak_take;
  output wire fe_init_sent;
  output wire fe_init_ack_sent;
  output reg fe_ev_snak_sent;
  output reg fe_ev_gnak_sent;
  output reg fe_ev_replayed;

  // Boundary state
  reg open_q;
  reg run_q;
  reg flow_q;
  reg [PAL_FL_BEAT_W-1:0] beat_q;
  reg [KIND_W-1:0] kind_q;
  reg [PAL_FL_HDR_W-1:0] hdr_s1;

  // Control flit timers
  reg [PAL_FL_SEQ_W-1:0] sent_ack_q;
  reg ack_held_q;
  reg [PAL_FL_TIMER_W-1:0] ack_wait_q;
  reg [PAL_FL_TIMER_W-1:0] idle_q;

  // A boundary is open when no flit is in progress or its last source beat
  // arrives now. A flit in progress always completes, even across a flush.
  // open_q holds that condition a cycle ahead, because the choice behind it
  // reaches the NAK queue and the beat counter drives hundreds of pins.
  wire boundary = open_q & ~fk_flush;

  // Send no beat of a flit whose first beat would leave in or just after a
  // cycle with the link down. It was bound before the link control saw the
  // fall, and after a drop of a cycle or two it would reach the peer ahead
  // of the go-back that already covers it. The flit keeps its four cycles,
  // so the sources stream their beats as usual.
  reg  link_up_q;
  wire first_now = run_q & (beat_q == FIRST_BEAT);
  wire mute_now = first_now & ~(phy_link_up & link_up_q);

  // Ack or NAK waiting to be sent. The wait, once begun, lasts until a data
  // or control flit carries it, even if the ack returns to the value sent.
  // Outside ACTIVE only an ack that differs from the one sent keeps waiting,
  // because the NAK queue is emptied at link-up. A due flit is chosen two
  // cycles early, so that its first beat leaves no earlier and no more than
  // four cycles later than the bound.
  wire ack_pending = (fq_ack != sent_ack_q) | (fk_active & (fq_nak_valid | ack_held_q));

  // A data or control flit carries its ack only if its first beat leaves,
  // so the ack sent takes it a cycle after the bind, once the mute is known.
  // A muted flit leaves the older ack and its wait running. The choice at a
  // boundary reads the wait without this step, because no boundary opens in
  // the cycle after a bind, which keeps phy_link_up off the path through
  // the choice into the NAK queue.
  wire [PAL_FL_SEQ_W-1:0] carried_ack = hdr_s1[PAL_FL_HDR_ACK_LSB+:PAL_FL_SEQ_W];
  wire carried = first_now & flow_q & ~mute_now;
  wire ack_waiting = carried ? ((fq_ack != carried_ack) | (fk_active & fq_nak_valid)) : ack_pending;

  wire [PAL_FL_TIMER_W:0] ack_wait_ahead = {1'b0, ack_wait_q} + LEAD;
  wire [PAL_FL_TIMER_W:0] idle_ahead = {1'b0, idle_q} + LEAD;
  wire ack_due = ack_pending & (ack_wait_ahead >= {1'b0, fk_ack_bound});
  wire refresh_due = fk_active & (idle_ahead >= {1'b0, fk_refresh});

  // Choose in priority order
  wire link_req = fk_send_init | fk_send_init_ack;
  wire pick_init_ack = boundary & fk_send_init_ack;
  wire pick_init = boundary & fk_send_init & ~fk_send_init_ack;
  wire flow_open = boundary & ~link_req & fk_active;
  wire pick_rpl = flow_open & fr_rpl_valid;
  wire pick_new = flow_open & ~fr_rpl_valid & ft_new_valid;
  wire pick_ctrl = flow_open & ~fr_rpl_valid & ~ft_new_valid & (ack_due | refresh_due);
  wire pick_flow = pick_rpl | pick_new | pick_ctrl;
  wire pick_link = pick_init | pick_init_ack;
  wire pick_any = pick_flow | pick_link;
  wire nak_bind = pick_flow & fq_nak_valid;

  // Tell the sources in the cycle of the choice, so each removes exactly
  // what it presented
  assign fe_new_take = pick_new;
  assign fe_rpl_take = pick_rpl;
  assign fe_nak_take = nak_bind;
  assign fe_init_sent = pick_init;
  assign fe_init_ack_sent = pick_init_ack;

  // Bind the header
  reg [ PAL_FL_HDR_W-1:0] hdr;
  reg [PAL_FL_TYPE_W-1:0] hdr_type;
  reg [ PAL_FL_SEQ_W-1:0] hdr_seq;
  always @(*) begin
    if (pick_init_ack) hdr_type = PAL_FL_TYPE_INIT_ACK;
    else if (pick_init) hdr_type = PAL_FL_TYPE_INIT;
    else if (pick_ctrl) hdr_type = PAL_FL_TYPE_CTRL;
    else hdr_type = PAL_FL_TYPE_DATA;

    if (pick_rpl) hdr_seq = fr_rpl_seq;
    else if (pick_new) hdr_seq = ft_new_seq;
    else if (pick_ctrl) hdr_seq = fr_next_tx;
    else if (pick_init_ack) hdr_seq = {{(PAL_FL_SEQ_W - 1) {1'b0}}, fk_active};
    else hdr_seq = SEQ_ZERO;

    hdr = {PAL_FL_HDR_W{1'b0}};
    hdr[PAL_FL_HDR_SEQ_LSB+:PAL_FL_SEQ_W] = hdr_seq;
    hdr[PAL_FL_HDR_TYPE_LSB+:PAL_FL_TYPE_W] = hdr_type;
    if (pick_flow) hdr[PAL_FL_HDR_ACK_LSB+:PAL_FL_SEQ_W] = fq_ack;
    if (nak_bind) begin
      hdr[PAL_FL_HDR_NAK_LSB+:PAL_FL_NAK_W] = fq_nak_kind;
      hdr[PAL_FL_HDR_NAK_FIRST_LSB+:PAL_FL_SEQ_W] = fq_nak_first;
      hdr[PAL_FL_HDR_NAK_CNT_LSB+:PAL_FL_NAK_CNT_W] = fq_nak_cnt;
    end
    if (pick_link) hdr[PAL_FL_HDR_TAG_LSB+:PAL_FL_TAG_W] = fk_tag;
    if (pick_init_ack) hdr[PAL_FL_HDR_ECHO_LSB+:PAL_FL_TAG_W] = fk_echo;
  end

  // Payload share of a flit with no payload
  wire [CRC_W-1:0] empty_crc;

  pal_crc32_shift #(
      .BYTES(PAL_FL_PAYLOAD_BYTES)
  ) u_empty_crc (
      .crc_in (PAL_CRC_PRESET),
      .crc_out(empty_crc)
  );

  wire [PAL_FL_SHARE_W-1:0] empty_share = {{(PAL_FL_SHARE_W - CRC_W) {1'b0}}, empty_crc};

  // Boundary and beat sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      run_q   <= 1'b0;
      flow_q  <= 1'b0;
      beat_q  <= FIRST_BEAT;
      kind_q  <= KIND_GEN;
    end else begin
      if (pick_any) open_q <= 1'b0;
      else if (run_q) open_q <= (beat_q == LAST_BEAT) | (beat_q == LAST_BEAT - 1'b1);
      else open_q <= 1'b1;

      if (pick_any) begin
        run_q  <= 1'b1;
        flow_q <= pick_flow;
        beat_q <= FIRST_BEAT;
        if (pick_new) kind_q <= KIND_NEW;
        else if (pick_rpl) kind_q <= KIND_RPL;
        else kind_q <= KIND_GEN;
      end else if (run_q) begin
        run_q  <= (beat_q != LAST_BEAT);
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Ack bound and refresh timers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_ack_q <= ACK_NONE;
      ack_held_q <= 1'b0;
      ack_wait_q <= TIMER_ZERO;
      idle_q     <= TIMER_ZERO;
    end else begin
      if (fk_flush) sent_ack_q <= ACK_NONE;
      else if (carried) sent_ack_q <= carried_ack;

      ack_held_q <= ack_waiting & ~fk_flush & ~pick_flow;

      if (fk_flush || !ack_waiting) ack_wait_q <= TIMER_ZERO;
      else if (carried) ack_wait_q <= TIMER_ONE;
      else if (ack_wait_q != TIMER_MAX) ack_wait_q <= ack_wait_q + TIMER_ONE;

      if (fk_flush || !fk_active) idle_q <= TIMER_ZERO;
      else if (pick_flow) idle_q <= TIMER_ONE;
      else if (idle_q != TIMER_MAX) idle_q <= idle_q + TIMER_ONE;
    end
  end

  // Count the NAKs sent
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ev_snak_sent <= 1'b0;
      fe_ev_gnak_sent <= 1'b0;
    end else begin
      fe_ev_snak_sent <= nak_bind & (fq_nak_kind == PAL_FL_NAK_SEL);
      fe_ev_gnak_sent <= nak_bind & (fq_nak_kind == PAL_FL_NAK_GOBACK);
    end
  end

  // Header and payload share of the flit in progress
  reg [PAL_FL_SHARE_W-1:0] share_s1;
  wire [TAIL_W-1:0] tail_s3;

  always @(posedge clk) begin
    if (pick_any) begin
      hdr_s1 <= hdr;
      if (pick_rpl) share_s1 <= fr_rpl_share;
      else if (pick_new) share_s1 <= ft_new_share;
      else share_s1 <= empty_share;
    end
  end

  pal_fl_enc_tail u_tail (
      .clk(clk),
      .enc_hdr_s1(hdr_s1),
      .enc_share_s1(share_s1),
      .enc_tail_s3(tail_s3)
  );

  // Register the link and mute the rest of a flit held back
  reg mute_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
      mute_q    <= 1'b0;
    end else begin
      link_up_q <= phy_link_up;
      if (mute_now) mute_q <= 1'b1;
      else if (beat_q == LAST_BEAT) mute_q <= 1'b0;
    end
  end

  // Count a data flit as replayed when its first beat leaves and its number
  // has left before. A new flit muted at a link fall never left, so its
  // go-back copy is the first of its number on the wire and is not counted.
  // The numbers restart a cycle after a flush, from a local copy of it to
  // keep load off the flush net. No flit is bound in the flush cycle, so no
  // first beat falls in the cycle after it.
  wire [PAL_FL_SEQ_W-1:0] out_seq = hdr_s1[PAL_FL_HDR_SEQ_LSB+:PAL_FL_SEQ_W];
  wire out_data = first_now & ~mute_now & (kind_q != KIND_GEN);
  reg [PAL_FL_SEQ_W-1:0] wire_next_q;
  reg flush_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_next_q    <= SEQ_ZERO;
      flush_q        <= 1'b0;
      fe_ev_replayed <= 1'b0;
    end else begin
      flush_q        <= fk_flush;
      fe_ev_replayed <= out_data & (out_seq != wire_next_q);
      if (flush_q) wire_next_q <= SEQ_ZERO;
      else if (out_data & (out_seq == wire_next_q)) wire_next_q <= out_seq + 1'b1;
    end
  end

  // PHY beats
  reg [PAL_FL_DATA_W-1:0] beat_src;
  reg [PAL_FL_DATA_W-1:0] beat_out;

  always @(*) begin
    case (kind_q)
      KIND_NEW: beat_src = ft_beat_data;
      KIND_RPL: beat_src = fr_beat_data;
      default:  beat_src = {PAL_FL_DATA_W{1'b0}};
    endcase
    beat_out = beat_src;
    if (beat_q == LAST_BEAT) beat_out[PAL_FL_B3_HDR_LSB+:TAIL_W] = tail_s3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_tx_valid      <= 1'b0;
      phy_tx_flit_start <= 1'b0;
    end else begin
      phy_tx_valid      <= run_q & ~mute_now & ~mute_q;
      phy_tx_flit_start <= first_now & ~mute_now;
    end
  end

  always @(posedge clk) begin
    if (run_q) phy_tx_data <= beat_out;
  end

endmodule
