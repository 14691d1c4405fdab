// Decoder beat delivery

module pal_fl_dec_out (
    clk,
    rst_n,
    dec_done_s4,
    dec_slot_s4,
    dec_deliver_s4,
    dec_rd_slot,
    dec_rd_beat,
    dec_rd_data,
    fd_beat_valid,
    fd_beat_idx,
    fd_beat_data
);

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"

  localparam LINK_BYTES_W = PAL_FL_DATA_W - PAL_FL_B3_PAYLOAD_BITS;
  localparam [PAL_FL_BEAT_W-1:0] FIRST_BEAT = 2'd0;
  localparam [PAL_FL_BEAT_W-1:0] LAST_BEAT = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire dec_done_s4;
  input wire dec_slot_s4;
  input wire dec_deliver_s4;

  output wire dec_rd_slot;
  output wire [PAL_FL_BEAT_W-1:0] dec_rd_beat;
  input wire [PAL_FL_DATA_W-1:0] dec_rd_data;

  output reg fd_beat_valid;
  output reg [PAL_FL_BEAT_W-1:0] fd_beat_idx;
  output reg [PAL_FL_DATA_W-1:0] fd_beat_data;

  // Delivery state
  reg                     slot_q;
  reg                     more_q;
  reg [PAL_FL_BEAT_W-1:0] next_q;

  // Read beat 0 of every flit that reaches the outcome, so the read does not
  // wait for the header checks. Delivery of the previous flit has read its
  // last beat by then.
  assign dec_rd_slot = dec_done_s4 ? dec_slot_s4 : slot_q;
  assign dec_rd_beat = dec_done_s4 ? FIRST_BEAT : next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_beat_valid <= 1'b0;
      fd_beat_idx   <= FIRST_BEAT;
      more_q        <= 1'b0;
      next_q        <= FIRST_BEAT;
      slot_q        <= 1'b0;
    end else begin
      if (dec_deliver_s4) begin
        fd_beat_valid <= 1'b1;
        fd_beat_idx   <= FIRST_BEAT;
        more_q        <= 1'b1;
        next_q        <= FIRST_BEAT + 1'b1;
        slot_q        <= dec_slot_s4;
      end else if (more_q) begin
        fd_beat_valid <= 1'b1;
        fd_beat_idx   <= next_q;
        more_q        <= (next_q != LAST_BEAT);
        next_q        <= next_q + 1'b1;
      end else begin
        fd_beat_valid <= 1'b0;
      end
    end
  end

  // Zero the link layer's bytes of beat 3
  always @(posedge clk) begin
    if (dec_done_s4 || more_q) begin
      fd_beat_data <= dec_rd_data;
      if (dec_rd_beat == LAST_BEAT) begin
        fd_beat_data[PAL_FL_B3_PAYLOAD_BITS+:LINK_BYTES_W] <= {LINK_BYTES_W{1'b0}};
      end
    end
  end

endmodule
