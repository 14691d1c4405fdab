// Replay controller checker

module pal_fl_rpl_chk #(
    parameter SEQ_W   = 10,
    parameter IDX_W   = 7,
    parameter DATA_W  = 512,
    parameter SHARE_W = 96,
    parameter QDEPTH  = 8,
    parameter QADDR_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic fk_flush,
    input logic fk_retrain_start,
    input logic [15:0] fk_replay_timer,
    input logic [7:0] fk_retrain_thresh,
    input logic [SEQ_W-1:0] ft_new_seq,
    input logic [SHARE_W-1:0] ft_new_share,
    input logic ft_beat_valid,
    input logic [1:0] ft_beat_idx,
    input logic [SEQ_W-1:0] ft_beat_seq,
    input logic [DATA_W-1:0] ft_beat_data,
    input logic fe_new_take,
    input logic fe_rpl_take,
    input logic fr_rpl_valid,
    input logic [SEQ_W-1:0] fr_rpl_seq,
    input logic [SHARE_W-1:0] fr_rpl_share,
    input logic fr_beat_valid,
    input logic [1:0] fr_beat_idx,
    input logic [DATA_W-1:0] fr_beat_data,
    input logic [IDX_W:0] fr_unacked,
    input logic [SEQ_W-1:0] fr_oldest,
    input logic [SEQ_W-1:0] fr_next_tx,
    input logic fr_retrain_req,
    input logic [7:0] fr_rewinds,
    input logic gb_act,
    input logic tr_valid,
    input logic [SEQ_W-1:0] cand_seq,
    input logic hd_valid,
    input logic [QADDR_W:0] rest_cnt,
    input logic [1:0] bank_wr,
    input logic [1:0] bank_rd
);

  localparam int FLITS = 1 << IDX_W;

  typedef logic [SEQ_W-1:0] seq_t;

  function automatic seq_t off(input seq_t a, input seq_t b);
    return seq_t'(a - b);
  endfunction

  // Shadow of every share written
  logic [SHARE_W-1:0] share_shadow[FLITS];

  always_ff @(posedge clk) begin
    if (fe_new_take && !fk_flush) share_shadow[ft_new_seq[IDX_W-1:0]] <= ft_new_share;
  end

  a_share_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      fr_rpl_valid |-> fr_rpl_share == share_shadow[fr_rpl_seq[IDX_W-1:0]])
  else $error("rpl: share presented with flit %0d is not its own", fr_rpl_seq);

  // Shadow of every beat written, with the number that wrote it
  logic [DATA_W-1:0] shadow[FLITS][4];
  seq_t shadow_seq[FLITS][4];
  logic shadow_ok[FLITS][4];
  seq_t rpl_seq_q[4];
  logic replay_read_ok;
  logic [1:0] beat_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FLITS; f++) for (int b = 0; b < 4; b++) shadow_ok[f][b] <= 1'b0;
    end else if (ft_beat_valid) begin
      shadow[ft_beat_seq[IDX_W-1:0]][ft_beat_idx] <= ft_beat_data;
      shadow_seq[ft_beat_seq[IDX_W-1:0]][ft_beat_idx] <= ft_beat_seq;
      shadow_ok[ft_beat_seq[IDX_W-1:0]][ft_beat_idx] <= 1'b1;
    end
  end

  // Number of the flit whose beat is on the replay output
  always_ff @(posedge clk) begin
    if (fe_rpl_take && fr_rpl_valid) rpl_seq_q[0] <= fr_rpl_seq;
    for (int k = 1; k < 4; k++) rpl_seq_q[k] <= rpl_seq_q[k-1];
  end

  always_comb begin
    seq_t s;
    beat_pos = fr_beat_idx;
    s = rpl_seq_q[beat_pos];
    replay_read_ok = !fr_beat_valid || (shadow_ok[s[IDX_W-1:0]][beat_pos]
        && shadow_seq[s[IDX_W-1:0]][beat_pos] == s
        && shadow[s[IDX_W-1:0]][beat_pos] == fr_beat_data);
  end

  // Every unacked flit stays readable until acked: a replay returns the
  // beats written for its own number, never those of a later flit
  a_replay_reads_own :
  assert property (@(posedge clk) disable iff (!rst_n) replay_read_ok)
  else
    $error(
        "rpl: replayed beat %0d of flit %0d differs from its write",
        fr_beat_idx,
        rpl_seq_q[beat_pos]
    );

  // A replay never reads a released entry
  a_replay_live :
  assert property (@(posedge clk) disable iff (!rst_n) fr_rpl_valid |-> off(
      fr_rpl_seq, fr_oldest
  ) < off(
      fr_next_tx, fr_oldest
  ))
  else $error("rpl: flit %0d presented outside the unacked range", fr_rpl_seq);

  a_replay_cand :
  assert property (@(posedge clk) disable iff (!rst_n)
      fr_rpl_valid |-> (gb_act || tr_valid) && fr_rpl_seq == cand_seq)
  else $error("rpl: presented flit %0d is not the candidate %0d", fr_rpl_seq, cand_seq);

  // A retrain start goes back to the oldest unacked flit and presents it
  // from the next cycle, ready for the first boundary after link-up
  a_retrain_goback :
  assert property (@(posedge clk) disable iff (!rst_n)
      fk_retrain_start && !fk_flush && !fe_new_take |=>
      fr_rpl_valid == (fr_unacked != 0) && (!fr_rpl_valid || fr_rpl_seq == fr_oldest))
  else $error("rpl: flit %0d presented after a retrain start, oldest %0d", fr_rpl_seq, fr_oldest);

  // The window never exceeds the replay buffer
  a_unacked :
  assert property (@(posedge clk) disable iff (!rst_n)
      fr_unacked <= FLITS && fr_unacked == (IDX_W + 1)'(off(
      fr_next_tx, fr_oldest
  )))
  else $error("rpl: %0d unacked, oldest %0d, next %0d", fr_unacked, fr_oldest, fr_next_tx);

  // Encoder side of the contract
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fe_rpl_take |-> fr_rpl_valid)
  else $error("rpl: replay take without a presented flit");

  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(fe_rpl_take && fe_new_take))
  else $error("rpl: new and replay take at one boundary");

  a_take_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_rpl_take || fe_new_take |=> !(fe_rpl_take || fe_new_take) [* 3])
  else $error("rpl: boundaries closer than four cycles");

  a_new_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_new_take && !fk_flush |-> ft_new_seq == fr_next_tx)
  else $error("rpl: new flit %0d taken with next %0d", ft_new_seq, fr_next_tx);

  // Banks never see a read and a write in one cycle
  a_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_wr & bank_rd) == 2'b00)
  else $error("rpl: bank read and write in one cycle");

  // Queue and count bounds
  a_queue :
  assert property (@(posedge clk) disable iff (!rst_n) int'(hd_valid) + int'(rest_cnt) <= QDEPTH)
  else $error("rpl: selective queue over its depth");

  a_fails_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fr_unacked == 0 |-> fr_rewinds == 0)
  else $error("rpl: failed-replay count %0d with nothing unacked", fr_rewinds);

  a_fails_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) fk_retrain_start |=> fr_rewinds == 0)
  else $error("rpl: failed-replay count kept across a retrain start");

  a_retrain_req :
  assert property (@(posedge clk) disable iff (!rst_n) fr_retrain_req |-> fr_rewinds > $past(
      fk_retrain_thresh
  ))
  else $error("rpl: retrain requested with count %0d", fr_rewinds);

endmodule

bind pal_fl_rpl pal_fl_rpl_chk #(
    .SEQ_W  (SEQ_W),
    .IDX_W  (IDX_W),
    .DATA_W (DATA_W),
    .SHARE_W(SHARE_W),
    .QDEPTH (QDEPTH),
    .QADDR_W(QADDR_W)
) u_rpl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fk_flush(fk_flush),
    .fk_retrain_start(fk_retrain_start),
    .fk_replay_timer(fk_replay_timer),
    .fk_retrain_thresh(fk_retrain_thresh),
    .ft_new_seq(ft_new_seq),
    .ft_new_share(ft_new_share),
    .ft_beat_valid(ft_beat_valid),
    .ft_beat_idx(ft_beat_idx),
    .ft_beat_seq(ft_beat_seq),
    .ft_beat_data(ft_beat_data),
    .fe_new_take(fe_new_take),
    .fe_rpl_take(fe_rpl_take),
    .fr_rpl_valid(fr_rpl_valid),
    .fr_rpl_seq(fr_rpl_seq),
    .fr_rpl_share(fr_rpl_share),
    .fr_beat_valid(fr_beat_valid),
    .fr_beat_idx(fr_beat_idx),
    .fr_beat_data(fr_beat_data),
    .fr_unacked(fr_unacked),
    .fr_oldest(fr_oldest),
    .fr_next_tx(fr_next_tx),
    .fr_retrain_req(fr_retrain_req),
    .fr_rewinds(fr_rewinds),
    .gb_act(gb_act),
    .tr_valid(tr_valid),
    .cand_seq(cand_seq),
    .hd_valid(hd_valid_q),
    .rest_cnt(rest_cnt_q),
    .bank_wr({u_buf.g_bank[1].wr_here, u_buf.g_bank[0].wr_here}),
    .bank_rd({u_buf.g_bank[1].rd_here, u_buf.g_bank[0].rd_here})
);
