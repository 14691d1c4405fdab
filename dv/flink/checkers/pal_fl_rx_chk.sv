// Receive sequencer checker

module pal_fl_rx_chk #(
    parameter int SEQ_W   = 10,
    parameter int SPAN_W  = 7,
    parameter int DATA_W  = 512,
    parameter int CNT_W   = 4,
    parameter int QUEUE_W = 3,
    parameter int HELD_W  = 9
) (
    input logic clk,
    input logic rst_n,
    input logic fk_active,
    input logic fk_flush,
    input logic fd_rx_valid,
    input logic [2:0] fd_rx_type,
    input logic [SEQ_W-1:0] fd_rx_seq,
    input logic fd_beat_valid,
    input logic [1:0] fd_beat_idx,
    input logic [DATA_W-1:0] fd_beat_data,
    input logic m_axis_tvalid,
    input logic [DATA_W-1:0] m_axis_tdata,
    input logic m_axis_tlast,
    input logic [SEQ_W-1:0] fq_ack,
    input logic fq_nak_valid,
    input logic [1:0] fq_nak_kind,
    input logic [SEQ_W-1:0] fq_nak_first,
    input logic [CNT_W-1:0] fq_nak_cnt,
    input logic [SEQ_W-1:0] fq_expected,
    input logic [SEQ_W-1:0] fq_deliver,
    input logic [HELD_W-1:0] fq_held,
    input logic [(1<<SPAN_W)-1:0] held,
    input logic advance,
    input logic store,
    input logic [3:0] bank_ce,
    input logic [3:0] bank_we,
    input logic [4*(SPAN_W+1)-1:0] bank_addr,
    input logic [3:0] bank_read,
    input logic [3:0] bank_write_s1,
    input logic [3:0] bank_write_s2,
    input logic [QUEUE_W:0] q_count
);

  localparam int SEQS = 1 << SEQ_W;
  localparam int SPAN = 1 << SPAN_W;
  localparam int ROW_W = SPAN_W + 1;
  localparam int ROWS = 1 << ROW_W;
  localparam int DEPTH = 1 << QUEUE_W;
  localparam logic [2:0] T_DATA = 3'd0;
  localparam logic [1:0] K_SEL = 2'd1;
  localparam logic [1:0] K_GOBACK = 2'd2;

  typedef logic [SEQ_W-1:0] seq_t;

  typedef struct {
    bit valid;
    int seq;
    int epoch;
  } owner_t;

  function automatic seq_t off(input seq_t a, input seq_t b);
    return seq_t'(a - b);
  endfunction

  // Flush count, which tells the flits of one session from the next
  int epoch;

  // Accepted flits and their beats
  bit acc[SEQS];
  logic [DATA_W-1:0] acc_data[SEQS][4];
  int cap_seq;
  bit cap_on;

  // Numbers received in the window since E last passed them
  bit got[SEQS];

  // Delivered flit on the port
  int out_beat;
  int out_next;
  int out_cur;
  bit order_ok;
  bit content_ok;

  // Buffer rows: which flit wrote each, and the flit being read for delivery
  owner_t own[4][ROWS];
  owner_t own_next[4][ROWS];
  owner_t pend[4][$];
  owner_t deliv;
  int deliv_age;
  bit write_ok;
  bit row_ok;

  wire arrive = fd_rx_valid && fd_rx_type == T_DATA && fk_active && !fk_flush;
  wire first_arrival = arrive && off(fd_rx_seq, fq_expected) < SPAN && !acc[fd_rx_seq];
  wire pass_ok = !advance || fk_flush || got[fq_expected] || (arrive && fd_rx_seq == fq_expected);

  // Order, content and exactly-once of delivered flits
  always_comb begin
    order_ok   = 1'b1;
    content_ok = 1'b1;
    if (m_axis_tvalid) begin
      if (out_beat == 0) begin
        if (!acc[out_next[SEQ_W-1:0]]) order_ok = 1'b0;
        if (fq_deliver != seq_t'(out_next + 1)) order_ok = 1'b0;
        if (m_axis_tdata !== acc_data[out_next[SEQ_W-1:0]][0]) content_ok = 1'b0;
      end else if (m_axis_tdata !== acc_data[out_cur][out_beat]) content_ok = 1'b0;
      if (m_axis_tlast != (out_beat == 3)) order_ok = 1'b0;
    end else if (out_beat != 0) order_ok = 1'b0;
  end

  // Writes land on their own row and on no live entry
  function automatic bit live(input owner_t o);
    if (!o.valid) return 1'b0;
    if (o.epoch == epoch) return 1'b1;
    return deliv.valid && o.seq == deliv.seq && o.epoch == deliv.epoch;
  endfunction

  always_comb begin
    write_ok = 1'b1;
    row_ok   = 1'b1;
    for (int b = 0; b < 4; b++) begin
      if (bank_ce[b] && bank_we[b]) begin
        int r;
        r = int'(bank_addr[b*ROW_W+:ROW_W]);
        if (pend[b].size() == 0) row_ok = 1'b0;
        else if (r != pend[b][0].seq % ROWS) row_ok = 1'b0;
        if (live(own[b][r])) write_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= 0;
      for (int s = 0; s < SEQS; s++) begin
        acc[s] <= 1'b0;
        got[s] <= 1'b0;
      end
      for (int b = 0; b < 4; b++) begin
        for (int r = 0; r < ROWS; r++) own_next[b][r] = '{valid: 1'b0, seq: 0, epoch: 0};
        pend[b].delete();
      end
      own <= own_next;
      cap_on <= 1'b0;
      cap_seq <= 0;
      out_beat <= 0;
      out_next <= 0;
      out_cur <= 0;
      deliv <= '{valid: 1'b0, seq: 0, epoch: 0};
      deliv_age <= 0;
    end else begin
      // Capture the beats of a flit on its first arrival in the window
      if (first_arrival && fd_beat_valid && fd_beat_idx == 2'd0) begin
        cap_on <= 1'b1;
        cap_seq <= int'(fd_rx_seq);
        acc_data[fd_rx_seq][0] <= fd_beat_data;
      end else if (fd_beat_valid && cap_on && fd_beat_idx != 2'd0) begin
        acc_data[cap_seq][fd_beat_idx] <= fd_beat_data;
        if (fd_beat_idx == 2'd3) cap_on <= 1'b0;
      end else if (fd_beat_valid && fd_beat_idx == 2'd0) cap_on <= 1'b0;

      // Mark numbers as received, and clear them as E passes
      if (arrive && off(fd_rx_seq, fq_expected) < SPAN) got[fd_rx_seq] <= 1'b1;
      if (advance && !fk_flush) got[fq_expected] <= 1'b0;

      // Mark flits accepted and delivered
      if (first_arrival) acc[fd_rx_seq] <= 1'b1;
      if (m_axis_tvalid) begin
        if (out_beat == 0) begin
          acc[out_next[SEQ_W-1:0]] <= 1'b0;
          out_cur <= out_next;
          out_next <= (out_next + 1) % SEQS;
        end
        out_beat <= (out_beat + 1) % 4;
      end

      // Follow bank writes and delivery reads
      if (fd_rx_valid && store) begin
        for (int b = 0; b < 4; b++)
        pend[b].push_back('{valid: 1'b1, seq: int'(fd_rx_seq), epoch: epoch});
      end
      // Update the row owners in a copy and write it back whole. A
      // nonblocking write to an array of structures inside a loop does not
      // build in the coverage simulator.
      own_next = own;
      for (int b = 0; b < 4; b++) begin
        if (bank_ce[b] && bank_we[b] && pend[b].size() != 0) begin
          own_next[b][bank_addr[b*ROW_W+:ROW_W]] = pend[b].pop_front();
        end
        if (bank_ce[b] && !bank_we[b]) begin
          own_next[b][bank_addr[b*ROW_W+:ROW_W]].valid = 1'b0;
          if (b == 0) begin
            deliv <= own[0][bank_addr[0+:ROW_W]];
            deliv_age <= 0;
          end
        end
      end
      own <= own_next;
      if (deliv.valid) deliv_age <= deliv_age + 1;
      if (deliv.valid && deliv_age >= 3) deliv.valid <= 1'b0;

      // A flush starts a new session; the flit whose first beat has not left
      // is dropped with it
      if (fk_flush) begin
        epoch <= epoch + 1;
        for (int s = 0; s < SEQS; s++) begin
          acc[s] <= 1'b0;
          got[s] <= 1'b0;
        end
        out_next <= 0;
        if (deliv.valid && deliv_age == 0) deliv.valid <= 1'b0;
        if (first_arrival && fd_beat_valid && fd_beat_idx == 2'd0) cap_on <= 1'b0;
      end
    end
  end

  // Delivery: in order, each flit once, with the beats it arrived with
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("fl_rx: flit %0d delivered out of order, twice or unframed", out_next);

  a_content :
  assert property (@(posedge clk) disable iff (!rst_n) content_ok)
  else $error("fl_rx: flit %0d delivered with other data, beat %0d", out_next, out_beat);

  // E never passes a number that did not arrive
  a_no_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass_ok)
  else $error("fl_rx: E passed missing flit %0d", fq_expected);

  a_span :
  assert property (@(posedge clk) disable iff (!rst_n) off(fq_expected, fq_deliver) <= SPAN)
  else $error("fl_rx: E-D is %0d", off(fq_expected, fq_deliver));

  // Buffer writes
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) write_ok)
  else $error("fl_rx: write over a live buffer entry");

  a_write_row :
  assert property (@(posedge clk) disable iff (!rst_n) row_ok)
  else $error("fl_rx: buffer write on a row not its flit's");

  a_write_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read & (bank_write_s1 | bank_write_s2)) == 4'b0000)
  else $error("fl_rx: a write met a read on bank port %b", bank_read);

  // NAKs travel above the ack that goes with them
  a_nak_above_ack :
  assert property (@(posedge clk) disable iff (!rst_n) fq_nak_valid |->
      (fq_nak_kind == K_SEL && fq_nak_cnt != 0
          && int'(off(
      fq_nak_first, seq_t'(fq_ack + 1'b1)
  )) + int'(fq_nak_cnt) <= SPAN) ||
      (fq_nak_kind == K_GOBACK && fq_nak_first == seq_t'(fq_ack + 1'b1) && fq_nak_cnt == 0))
  else
    $error(
        "fl_rx: NAK kind %0d first %0d count %0d with ack %0d",
        fq_nak_kind,
        fq_nak_first,
        fq_nak_cnt,
        fq_ack
    );

  // Held count and NAK queue
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fq_held) == int'(off(
      fq_expected, fq_deliver
  )) + $countones(
      held
  ))
  else
    $error(
        "fl_rx: held %0d, E-D %0d, bitmap %0d",
        fq_held,
        off(
            fq_expected, fq_deliver
        ),
        $countones(
            held
        )
    );

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) q_count <= DEPTH)
  else $error("fl_rx: NAK queue holds %0d", q_count);

  // Decoder side: flits at least four cycles apart
  a_rx_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fd_rx_valid |=> !fd_rx_valid [* 3])
  else $error("fl_rx: flits closer than four cycles");

  // Delivered beats come on consecutive cycles
  a_beats :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tlast |=> m_axis_tvalid)
  else $error("fl_rx: delivered flit broken off");

endmodule

bind pal_fl_rx pal_fl_rx_chk #(
    .SEQ_W  (SEQ_W),
    .SPAN_W (SPAN_W),
    .DATA_W (DATA_W),
    .CNT_W  (CNT_W),
    .QUEUE_W(QUEUE_W),
    .HELD_W (HELD_W)
) u_fl_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fk_active(fk_active),
    .fk_flush(fk_flush),
    .fd_rx_valid(fd_rx_valid),
    .fd_rx_type(fd_rx_type),
    .fd_rx_seq(fd_rx_seq),
    .fd_beat_valid(fd_beat_valid),
    .fd_beat_idx(fd_beat_idx),
    .fd_beat_data(fd_beat_data),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .fq_ack(fq_ack),
    .fq_nak_valid(fq_nak_valid),
    .fq_nak_kind(fq_nak_kind),
    .fq_nak_first(fq_nak_first),
    .fq_nak_cnt(fq_nak_cnt),
    .fq_expected(fq_expected),
    .fq_deliver(fq_deliver),
    .fq_held(fq_held),
    .held(held),
    .advance(advance),
    .store(store),
    .bank_ce(u_buf.bank_ce),
    .bank_we(u_buf.bank_we),
    .bank_addr(u_buf.bank_addr),
    .bank_read(u_buf.bank_read),
    .bank_write_s1(u_buf.bank_write_s1),
    .bank_write_s2(u_buf.bank_write_s2),
    .q_count(u_nakq.q_count)
);
