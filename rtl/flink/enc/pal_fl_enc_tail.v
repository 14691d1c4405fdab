// Encoder header share of CRC and parity

module pal_fl_enc_tail (
    clk,
    enc_hdr_s1,
    enc_share_s1,
    enc_tail_s3
);

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"
  `include "pal_fl_gf.vh"

  localparam CRC_W = 32;
  localparam HDR_BYTES = PAL_FL_HDR_W / 8;
  localparam PAR_W = 8 * PAL_FL_RS_LANES * PAL_FL_RS_PARITY;
  localparam TAIL_BYTES = PAL_FL_FLIT_BYTES - PAL_FL_HDR_BYTE;
  localparam TAIL_W = 8 * TAIL_BYTES;
  localparam CODED_BYTES = PAL_FL_PAR_BYTE - PAL_FL_HDR_BYTE;
  localparam [7:0] GEN_ONE = 8'h01;

  input wire clk;
  input wire [PAL_FL_HDR_W-1:0] enc_hdr_s1;
  input wire [PAL_FL_SHARE_W-1:0] enc_share_s1;
  output reg [TAIL_W-1:0] enc_tail_s3;

  // Coefficient of x^1 (HIGH set) or x^0 of x^power mod g(x), g = (x+1)(x+alpha)
  function [7:0] rem_coef;
    input integer power;
    input high;
    integer n;
    reg [7:0] coef_hi;
    reg [7:0] coef_lo;
    reg [7:0] next_hi;
    begin
      coef_hi = 8'd0;
      coef_lo = GEN_ONE;
      for (n = 0; n < power; n = n + 1) begin
        next_hi = coef_lo ^ gf_mul(coef_hi, GEN_ONE ^ PAL_FL_GF_ALPHA);
        coef_lo = gf_mul(coef_hi, PAL_FL_GF_ALPHA);
        coef_hi = next_hi;
      end
      rem_coef = high ? coef_hi : coef_lo;
    end
  endfunction

  // Finish the CRC over the header
  wire [CRC_W-1:0] crc_reg;

  pal_crc32_slice #(
      .BYTES(HDR_BYTES)
  ) u_crc_hdr (
      .crc_in (enc_share_s1[PAL_FL_SHARE_CRC_LSB+:CRC_W]),
      .data   (enc_hdr_s1),
      .crc_out(crc_reg)
  );

  reg [PAL_FL_HDR_W-1:0] hdr_s2;
  reg [       CRC_W-1:0] crc_s2;
  reg [       PAR_W-1:0] par_share_s2;

  always @(posedge clk) begin
    hdr_s2       <= enc_hdr_s1;
    crc_s2       <= ~crc_reg;
    par_share_s2 <= enc_share_s1[PAL_FL_SHARE_PAR_LSB+:PAR_W];
  end

  // Add the header and CRC bytes to their interleaves' parity. Flit byte
  // 236+m sits at x^(4-m/4) in interleave m mod 4.
  wire [8*CODED_BYTES-1:0] coded_s2 = {crc_s2, hdr_s2};
  wire [8*CODED_BYTES-1:0] term_hi_s2;
  wire [8*CODED_BYTES-1:0] term_lo_s2;

  genvar m;
  generate
    for (m = 0; m < CODED_BYTES; m = m + 1) begin : g_coded
      localparam POWER = PAL_FL_RS_N - 1 - (PAL_FL_HDR_BYTE + m) / PAL_FL_RS_LANES;
      localparam [7:0] COEF_HI = rem_coef(POWER, 1'b1);
      localparam [7:0] COEF_LO = rem_coef(POWER, 1'b0);
      assign term_hi_s2[8*m+:8] = gf_mul(coded_s2[8*m+:8], COEF_HI);
      assign term_lo_s2[8*m+:8] = gf_mul(coded_s2[8*m+:8], COEF_LO);
    end
  endgenerate

  reg [PAR_W-1:0] par_s2;
  integer byte_m;
  integer lane;

  always @(*) begin
    par_s2 = par_share_s2;
    for (byte_m = 0; byte_m < CODED_BYTES; byte_m = byte_m + 1) begin
      lane = byte_m % PAL_FL_RS_LANES;
      par_s2[8*lane+:8] = par_s2[8*lane+:8] ^ term_hi_s2[8*byte_m+:8];
      par_s2[8*(lane+PAL_FL_RS_LANES)+:8] = par_s2[8*(lane+PAL_FL_RS_LANES)+:8] ^
          term_lo_s2[8*byte_m+:8];
    end
  end

  always @(posedge clk) begin
    enc_tail_s3 <= {par_s2, coded_s2};
  end

endmodule
