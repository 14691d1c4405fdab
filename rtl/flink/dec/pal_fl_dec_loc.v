// Decoder error locator

module pal_fl_dec_loc (
    clk,
    rst_n,
    dec_done_s1,
    dec_slot_s1,
    dec_syn0_s1,
    dec_syn1_s1,
    dec_loc_match_s1,
    dec_done_s2,
    dec_slot_s2,
    dec_uncorr_s2,
    dec_fixes_s2,
    dec_val_s2,
    dec_match_s2
);

  `include "pal_fl_params.vh"
  `include "pal_fl_gf.vh"

  localparam SYN_W = 8 * PAL_FL_RS_LANES;
  localparam MATCH_W = PAL_FL_RS_LANES * PAL_FL_RS_N;

  input wire clk;
  input wire rst_n;

  input wire dec_done_s1;
  input wire dec_slot_s1;
  input wire [SYN_W-1:0] dec_syn0_s1;
  input wire [SYN_W-1:0] dec_syn1_s1;

  output wire [MATCH_W-1:0] dec_loc_match_s1;
  output reg dec_done_s2;
  output reg dec_slot_s2;
  output wire dec_uncorr_s2;
  output wire [PAL_FL_CORR_W-1:0] dec_fixes_s2;
  output reg [SYN_W-1:0] dec_val_s2;
  output reg [MATCH_W-1:0] dec_match_s2;

  // Compare S1 with S0 times each power of alpha. Powers are distinct, so at
  // most one matches in a lane with S0 non-zero.
  wire [PAL_FL_RS_LANES-1:0] lane_clean;
  wire [PAL_FL_RS_LANES-1:0] lane_fixed;

  genvar lane;
  genvar p;
  generate
    for (lane = 0; lane < PAL_FL_RS_LANES; lane = lane + 1) begin : g_lane
      wire [7:0] syn0 = dec_syn0_s1[8*lane+:8];
      wire [7:0] syn1 = dec_syn1_s1[8*lane+:8];
      wire syn0_set = |syn0;
      wire [PAL_FL_RS_N-1:0] hit;
      for (p = 0; p < PAL_FL_RS_N; p = p + 1) begin : g_power
        localparam [7:0] POWER = gf_pow(p);
        assign hit[p] = syn0_set & (gf_mul(syn0, POWER) == syn1);
      end
      assign dec_loc_match_s1[PAL_FL_RS_N*lane+:PAL_FL_RS_N] = hit;
      assign lane_clean[lane] = ~syn0_set & ~|syn1;
      assign lane_fixed[lane] = |hit;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_done_s2 <= 1'b0;
    end else begin
      dec_done_s2 <= dec_done_s1;
    end
  end

  reg [PAL_FL_RS_LANES-1:0] lane_clean_s2;
  reg [PAL_FL_RS_LANES-1:0] lane_fixed_s2;

  always @(posedge clk) begin
    dec_slot_s2   <= dec_slot_s1;
    lane_clean_s2 <= lane_clean;
    lane_fixed_s2 <= lane_fixed;
    dec_val_s2    <= dec_syn0_s1;
    dec_match_s2  <= dec_loc_match_s1;
  end

  // Judge the flit and count the corrected bytes
  reg [PAL_FL_CORR_W-1:0] fixes;
  integer i;

  always @(*) begin
    fixes = {PAL_FL_CORR_W{1'b0}};
    for (i = 0; i < PAL_FL_RS_LANES; i = i + 1) begin
      fixes = fixes + {{(PAL_FL_CORR_W - 1) {1'b0}}, lane_fixed_s2[i]};
    end
  end

  assign dec_uncorr_s2 = ~&(lane_clean_s2 | lane_fixed_s2);
  assign dec_fixes_s2  = fixes;

endmodule
