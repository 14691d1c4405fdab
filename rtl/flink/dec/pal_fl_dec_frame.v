// Decoder receive framing and syndromes

module pal_fl_dec_frame (
    clk,
    rst_n,
    phy_rx_valid,
    phy_rx_flit_start,
    phy_rx_data,
    phy_link_up,
    dec_wr_en,
    dec_wr_slot,
    dec_wr_beat,
    dec_done_s1,
    dec_slot_s1,
    dec_syn0_s1,
    dec_syn1_s1,
    dec_crc_s1,
    dec_hdr_s1,
    dec_crc_field_s1,
    fd_ev_cut
);

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"
  `include "pal_crc32.vh"
  `include "pal_fl_gf.vh"

  localparam SYN_W = 8 * PAL_FL_RS_LANES;
  localparam CRC_W = 32;
  localparam FIELDS_W = PAL_FL_HDR_RSVD_LSB;
  localparam LAST_CRC_BYTES = PAL_FL_CRC_LEN - (PAL_FL_BEATS - 1) * PAL_FL_BEAT_BYTES;
  localparam BEAT_SYMBOLS = PAL_FL_BEAT_BYTES / PAL_FL_RS_LANES;
  localparam [PAL_FL_BEAT_W-1:0] FIRST_BEAT = 2'd0;
  localparam [PAL_FL_BEAT_W-1:0] SECOND_BEAT = 2'd1;
  localparam [PAL_FL_BEAT_W-1:0] LAST_BEAT = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire phy_rx_valid;
  input wire phy_rx_flit_start;
  input wire [PAL_FL_DATA_W-1:0] phy_rx_data;
  input wire phy_link_up;

  output wire dec_wr_en;
  output reg dec_wr_slot;
  output wire [PAL_FL_BEAT_W-1:0] dec_wr_beat;
  output reg dec_done_s1;
  output reg dec_slot_s1;
  output reg [SYN_W-1:0] dec_syn0_s1;
  output reg [SYN_W-1:0] dec_syn1_s1;
  output reg [CRC_W-1:0] dec_crc_s1;
  output reg [FIELDS_W-1:0] dec_hdr_s1;
  output reg [CRC_W-1:0] dec_crc_field_s1;
  output reg fd_ev_cut;

  // Beat framing. No beat is taken at the first edge after reset.
  reg                      ready_q;
  reg                      in_flit_q;
  reg  [PAL_FL_BEAT_W-1:0] beat_q;

  wire                     beat = ready_q & phy_rx_valid & phy_link_up;
  wire                     beat_start = beat & phy_rx_flit_start;
  wire                     beat_cont = beat & ~phy_rx_flit_start & in_flit_q;
  wire                     beat_last = beat_cont & (beat_q == LAST_BEAT);
  wire                     flit_cut = in_flit_q & ~beat_cont;

  assign dec_wr_en   = beat_start | beat_cont;
  assign dec_wr_beat = beat_start ? FIRST_BEAT : beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      in_flit_q   <= 1'b0;
      beat_q      <= FIRST_BEAT;
      dec_wr_slot <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (beat_start) begin
        in_flit_q <= 1'b1;
        beat_q    <= SECOND_BEAT;
      end else if (beat_cont) begin
        in_flit_q <= ~beat_last;
        beat_q    <= beat_q + 1'b1;
      end else begin
        in_flit_q <= 1'b0;
      end
      if (beat_last) dec_wr_slot <= ~dec_wr_slot;
    end
  end

  // Flit events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_done_s1 <= 1'b0;
      dec_slot_s1 <= 1'b0;
      fd_ev_cut   <= 1'b0;
    end else begin
      dec_done_s1 <= beat_last;
      if (beat_last) dec_slot_s1 <= dec_wr_slot;
      fd_ev_cut <= flit_cut;
    end
  end

  // Syndromes of this beat. Symbol i of a lane sits at x^(15-i) within the
  // beat, and the running S1 moves up by x^16 per beat.
  localparam [7:0] ALPHA_BEAT = gf_pow(BEAT_SYMBOLS);

  reg  [SYN_W-1:0] run_syn0_q;
  reg  [SYN_W-1:0] run_syn1_q;
  wire [SYN_W-1:0] syn0;
  wire [SYN_W-1:0] syn1;

  genvar lane;
  genvar sym;
  generate
    for (lane = 0; lane < PAL_FL_RS_LANES; lane = lane + 1) begin : g_lane
      wire [8*BEAT_SYMBOLS-1:0] term0;
      wire [8*BEAT_SYMBOLS-1:0] term1;
      for (sym = 0; sym < BEAT_SYMBOLS; sym = sym + 1) begin : g_sym
        localparam [7:0] WEIGHT = gf_pow(BEAT_SYMBOLS - 1 - sym);
        assign term0[8*sym+:8] = phy_rx_data[8*(PAL_FL_RS_LANES*sym+lane)+:8];
        assign term1[8*sym+:8] = gf_mul(term0[8*sym+:8], WEIGHT);
      end

      // Sum the lane's symbols
      reg [7:0] sum0;
      reg [7:0] sum1;
      integer i;
      always @(*) begin
        sum0 = 8'd0;
        sum1 = 8'd0;
        for (i = 0; i < BEAT_SYMBOLS; i = i + 1) begin
          sum0 = sum0 ^ term0[8*i+:8];
          sum1 = sum1 ^ term1[8*i+:8];
        end
      end

      // Continue the running syndromes
      wire [7:0] prev0 = (dec_wr_beat == FIRST_BEAT) ? 8'd0 : run_syn0_q[8*lane+:8];
      wire [7:0] prev1 = (dec_wr_beat == FIRST_BEAT) ? 8'd0 : gf_mul(
          run_syn1_q[8*lane+:8], ALPHA_BEAT
      );
      assign syn0[8*lane+:8] = prev0 ^ sum0;
      assign syn1[8*lane+:8] = prev1 ^ sum1;
    end
  endgenerate

  always @(posedge clk) begin
    if (dec_wr_en) begin
      run_syn0_q <= syn0;
      run_syn1_q <= syn1;
    end
    if (beat_last) begin
      dec_syn0_s1 <= syn0;
      dec_syn1_s1 <= syn1;
    end
  end

  // CRC of the received bytes 0 to 243, a beat at a time
  reg  [CRC_W-1:0] crc_run_q;
  wire [CRC_W-1:0] crc_beat_in = (dec_wr_beat == FIRST_BEAT) ? PAL_CRC_PRESET : crc_run_q;
  wire [CRC_W-1:0] crc_beat;
  wire [CRC_W-1:0] crc_last;

  pal_crc32_slice #(
      .BYTES(PAL_FL_BEAT_BYTES)
  ) u_crc_beat (
      .crc_in (crc_beat_in),
      .data   (phy_rx_data),
      .crc_out(crc_beat)
  );

  pal_crc32_slice #(
      .BYTES(LAST_CRC_BYTES)
  ) u_crc_last (
      .crc_in (crc_run_q),
      .data   (phy_rx_data[8*LAST_CRC_BYTES-1:0]),
      .crc_out(crc_last)
  );

  always @(posedge clk) begin
    if (dec_wr_en) crc_run_q <= crc_beat;
    if (beat_last) begin
      dec_crc_s1       <= crc_last;
      dec_hdr_s1       <= phy_rx_data[PAL_FL_B3_HDR_LSB+:FIELDS_W];
      dec_crc_field_s1 <= phy_rx_data[PAL_FL_B3_CRC_LSB+:CRC_W];
    end
  end

endmodule
