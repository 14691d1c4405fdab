// Flit link decoder assertions

module pal_fl_dec_chk (
    input logic clk,
    input logic rst_n,
    input logic phy_rx_valid,
    input logic phy_rx_flit_start,
    input logic [511:0] phy_rx_data,
    input logic phy_link_up,
    input logic fd_rx_valid,
    input logic [2:0] fd_rx_type,
    input logic fd_beat_valid,
    input logic [1:0] fd_beat_idx,
    input logic [511:0] fd_beat_data,
    input logic [2:0] fd_ev_corr_bytes,
    input logic fd_ev_corr_flit,
    input logic fd_ev_uncorr,
    input logic fd_ev_crc_err,
    input logic fd_ev_hdr_err,
    input logic fd_ev_cut,
    // Internal state of the decoder
    input logic done_s4,
    input logic delivering
);

  localparam int OUTCOME_AFTER = 5;
  localparam logic [2:0] TYPE_DATA = 3'd0;

  // Multiply in GF(2^8) with the field polynomial 0x11D
  function automatic logic [7:0] gf_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] p;
    p = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) p ^= a;
      a = {a[6:0], 1'b0} ^ (a[7] ? 8'h1D : 8'h00);
    end
    return p;
  endfunction

  // Uncorrectable by the code: a lane with one syndrome zero and the other
  // not, or with S1 / S0 not a power of alpha from 0 to 63
  function automatic logic uncorrectable(input logic [2047:0] f);
    logic [7:0] s0, s1, c, x;
    logic hit;
    for (int k = 0; k < 4; k++) begin
      s0 = '0;
      s1 = '0;
      for (int j = 0; j < 64; j++) begin
        c  = f[8*(4*j+k)+:8];
        s0 = s0 ^ c;
        s1 = gf_mul(s1, 8'h02) ^ c;
      end
      if (s0 == 0 && s1 == 0) continue;
      if (s0 == 0 || s1 == 0) return 1'b1;
      hit = 1'b0;
      x   = s0;
      for (int p = 0; p < 64; p++) begin
        if (x == s1) hit = 1'b1;
        x = gf_mul(x, 8'h02);
      end
      if (!hit) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Frame the input from the rules alone and judge whole flits. The first
  // edge after reset takes no beat.
  logic sh_ready;
  logic sh_in_flit;
  logic [1:0] sh_beat;
  logic [2047:0] sh_flit;
  logic sh_done;
  logic sh_uncorr;
  logic sh_cut;

  wire beat = sh_ready && phy_rx_valid && phy_link_up;
  wire beat_cont = beat && !phy_rx_flit_start && sh_in_flit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_ready <= 1'b0;
      sh_in_flit <= 1'b0;
      sh_beat <= '0;
      sh_done <= 1'b0;
      sh_uncorr <= 1'b0;
      sh_cut <= 1'b0;
    end else begin
      logic [2047:0] whole;
      whole = sh_flit;
      whole[1536+:512] = phy_rx_data;
      sh_ready <= 1'b1;
      sh_done <= beat_cont && sh_beat == 2'd3;
      sh_uncorr <= beat_cont && sh_beat == 2'd3 && uncorrectable(whole);
      sh_cut <= sh_in_flit && !beat_cont;
      if (beat && phy_rx_flit_start) begin
        sh_in_flit <= 1'b1;
        sh_beat <= 2'd1;
        sh_flit[0+:512] <= phy_rx_data;
      end else if (beat_cont) begin
        sh_in_flit <= sh_beat != 2'd3;
        sh_beat <= sh_beat + 2'd1;
        sh_flit[512*sh_beat+:512] <= phy_rx_data;
      end else begin
        sh_in_flit <= 1'b0;
      end
    end
  end

  wire outcome = fd_rx_valid || fd_ev_uncorr || fd_ev_crc_err || fd_ev_hdr_err;

  // Nothing comes out in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !outcome && !fd_beat_valid && !fd_ev_cut);

  // One outcome for every whole flit, five cycles after its last beat
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fd_rx_valid, fd_ev_uncorr, fd_ev_crc_err, fd_ev_hdr_err}
  ));
  a_outcome_due :
  assert property (@(posedge clk) disable iff (!rst_n) sh_done |-> ##(OUTCOME_AFTER-1) outcome);
  a_outcome_owed :
  assert property (@(posedge clk) disable iff (!rst_n) outcome |-> $past(
      sh_done, OUTCOME_AFTER - 1
  ));
  a_outcome_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) outcome |=> !outcome [* 3]);

  // An uncorrectable flit is never passed
  a_uncorr :
  assert property (@(posedge clk) disable iff (!rst_n)
      sh_uncorr |-> ##(OUTCOME_AFTER - 1) fd_ev_uncorr && !fd_rx_valid);
  a_uncorr_owed :
  assert property (@(posedge clk) disable iff (!rst_n) fd_ev_uncorr |-> $past(
      sh_uncorr, OUTCOME_AFTER - 1
  ));

  // Corrections count only in flits that reached the CRC check
  a_corr_range :
  assert property (@(posedge clk) disable iff (!rst_n) fd_ev_corr_bytes <= 3'd4);
  a_corr_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      fd_ev_corr_flit == (fd_ev_corr_bytes != 3'd0));
  a_corr_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      fd_ev_corr_flit |-> fd_rx_valid || fd_ev_crc_err || fd_ev_hdr_err);

  // Cuts, one cycle after the beat that was missing
  a_cut :
  assert property (@(posedge clk) disable iff (!rst_n) fd_ev_cut == sh_cut);

  // A passing data flit's beats follow on four consecutive cycles
  a_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      fd_rx_valid && fd_rx_type == TYPE_DATA |-> fd_beat_valid && fd_beat_idx == 2'd0 ##1
      fd_beat_valid && fd_beat_idx == 2'd1 ##1 fd_beat_valid && fd_beat_idx == 2'd2 ##1
      fd_beat_valid && fd_beat_idx == 2'd3 ##1 !fd_beat_valid || fd_beat_idx == 2'd0);
  a_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fd_beat_valid && fd_beat_idx == 2'd0 |-> fd_rx_valid && fd_rx_type == TYPE_DATA);
  a_beat_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      fd_beat_valid && fd_beat_idx != 2'd3 |=> fd_beat_valid && fd_beat_idx == $past(
      fd_beat_idx
  ) + 2'd1);
  a_beat_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      fd_beat_valid && fd_beat_idx == 2'd3 |-> fd_beat_data[511:352] == '0);

  // A flit reaching the outcome never meets a delivery still reading the store
  a_store_free :
  assert property (@(posedge clk) disable iff (!rst_n) done_s4 |-> !delivering);

endmodule

bind pal_fl_dec pal_fl_dec_chk u_pal_fl_dec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phy_rx_valid(phy_rx_valid),
    .phy_rx_flit_start(phy_rx_flit_start),
    .phy_rx_data(phy_rx_data),
    .phy_link_up(phy_link_up),
    .fd_rx_valid(fd_rx_valid),
    .fd_rx_type(fd_rx_type),
    .fd_beat_valid(fd_beat_valid),
    .fd_beat_idx(fd_beat_idx),
    .fd_beat_data(fd_beat_data),
    .fd_ev_corr_bytes(fd_ev_corr_bytes),
    .fd_ev_corr_flit(fd_ev_corr_flit),
    .fd_ev_uncorr(fd_ev_uncorr),
    .fd_ev_crc_err(fd_ev_crc_err),
    .fd_ev_hdr_err(fd_ev_hdr_err),
    .fd_ev_cut(fd_ev_cut),
    .done_s4(dec_done_s4),
    .delivering(u_out.more_q)
);
