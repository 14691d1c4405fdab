// Decoder flit store and correction

module pal_fl_dec_store (
    clk,
    dec_wr_en,
    dec_wr_slot,
    dec_wr_beat,
    dec_wr_data,
    dec_done_s1,
    dec_slot_s1,
    dec_syn0_s1,
    dec_loc_match_s1,
    dec_rd_slot,
    dec_rd_beat,
    dec_rd_data
);

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"

  localparam SLOTS = 2;
  localparam SYN_W = 8 * PAL_FL_RS_LANES;
  localparam MATCH_W = PAL_FL_RS_LANES * PAL_FL_RS_N;
  localparam FLIT_W = PAL_FL_BEATS * PAL_FL_DATA_W;
  localparam BEAT_SYMBOLS = PAL_FL_BEAT_BYTES / PAL_FL_RS_LANES;

  input wire clk;

  input wire dec_wr_en;
  input wire dec_wr_slot;
  input wire [PAL_FL_BEAT_W-1:0] dec_wr_beat;
  input wire [PAL_FL_DATA_W-1:0] dec_wr_data;

  input wire dec_done_s1;
  input wire dec_slot_s1;
  input wire [SYN_W-1:0] dec_syn0_s1;
  input wire [MATCH_W-1:0] dec_loc_match_s1;

  input wire dec_rd_slot;
  input wire [PAL_FL_BEAT_W-1:0] dec_rd_beat;
  output wire [PAL_FL_DATA_W-1:0] dec_rd_data;

  // Spread error values over a beat. Byte n of beat b sits in lane n mod 4
  // at position 16b + n div 4, found by the match of power 63 minus that.
  function [PAL_FL_DATA_W-1:0] fix_beat;
    input [SYN_W-1:0] val;
    input [MATCH_W-1:0] match;
    input [PAL_FL_BEAT_W-1:0] beat;
    integer n;
    integer lane;
    integer power;
    begin
      for (n = 0; n < PAL_FL_BEAT_BYTES; n = n + 1) begin
        lane = n % PAL_FL_RS_LANES;
        power = PAL_FL_RS_N - 1 - BEAT_SYMBOLS * beat - n / PAL_FL_RS_LANES;
        fix_beat[8*n+:8] = val[8*lane+:8] & {8{match[PAL_FL_RS_N*lane+power]}};
      end
    end
  endfunction

  // Received beats and the error values and locations of two flits. A slot
  // is rewritten no earlier than the cycle after its last read, because
  // flits are at least four cycles apart.
  wire [ FLIT_W-1:0] slot_flit [0:SLOTS-1];
  wire [  SYN_W-1:0] slot_val  [0:SLOTS-1];
  wire [MATCH_W-1:0] slot_match[0:SLOTS-1];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      reg [ FLIT_W-1:0] flit_q;
      reg [  SYN_W-1:0] val_q;
      reg [MATCH_W-1:0] match_q;

      always @(posedge clk) begin
        if (dec_wr_en && dec_wr_slot == slot) begin
          flit_q[PAL_FL_DATA_W*dec_wr_beat+:PAL_FL_DATA_W] <= dec_wr_data;
        end
        if (dec_done_s1 && dec_slot_s1 == slot) begin
          val_q   <= dec_syn0_s1;
          match_q <= dec_loc_match_s1;
        end
      end

      assign slot_flit[slot]  = flit_q;
      assign slot_val[slot]   = val_q;
      assign slot_match[slot] = match_q;
    end
  endgenerate

  // Correct one beat for delivery
  wire [FLIT_W-1:0] rd_flit = slot_flit[dec_rd_slot];

  assign dec_rd_data = rd_flit[PAL_FL_DATA_W*dec_rd_beat+:PAL_FL_DATA_W] ^ fix_beat(
      slot_val[dec_rd_slot], slot_match[dec_rd_slot], dec_rd_beat
  );

endmodule
