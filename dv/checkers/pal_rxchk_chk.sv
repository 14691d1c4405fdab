// Receive checker assertions

module pal_rxchk_chk #(
    parameter int SEQ_W = 10,
    parameter int DUP_WINDOW = 128
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] lk_state,
    input logic lk_flush,
    input logic lk_relink,
    input logic [8*11-1:0] lk_cfg_rx_alloc,
    input logic [SEQ_W-1:0] rp_oldest,
    input logic [SEQ_W-1:0] rp_next_seq,
    input logic rp_flush_busy,
    input logic [8*12-1:0] co_ledger_sent,
    input logic [8*12-1:0] co_ledger_rcvd,
    input logic [8*11-1:0] rb_used,
    input logic rc_acc_valid,
    input logic [2:0] rc_acc_class,
    input logic [3:0] rc_acc_slots,
    input logic rc_ack_valid,
    input logic rc_cred_valid,
    input logic rc_normal_valid,
    input logic rc_nak_req,
    input logic [SEQ_W-1:0] rc_ack_local,
    input logic rc_init_valid,
    input logic rc_crc_err,
    input logic rc_seq_err,
    input logic rc_hdr_err,
    input logic rc_dup,
    input logic rc_flit_rcvd,
    // Internal state of the checks
    input logic flit_done_s1,
    input logic flit_cut_s1,
    input logic [31:0] flit_header,
    input logic [31:0] flit_cred,
    input logic flit_crc_ok,
    input logic [SEQ_W-1:0] expected,
    input logic nak_sent
);

  localparam logic [2:0] ACTIVE = 3'd2;
  localparam int SPACE = 1 << SEQ_W;

  // Shadow of the accepted stream
  logic [SEQ_W-1:0] sh_expected;
  logic [1:0] sh_part_slots;
  logic [2:0] sh_part_class;
  logic sh_nak_open;
  logic sh_good_s2;
  logic sh_flush_s2;
  logic [SEQ_W-1:0] sh_seq_s2;

  // Judge a data flit from the rules, independent of the check pipeline. A
  // flush restarts the local numbers at 0 while the old ones are walked.
  function automatic logic fields_ok(input logic [31:0] h, input logic [31:0] cred);
    logic [SEQ_W-1:0] ack, oldest, next;
    logic [11:0] t, s, r;
    logic ok;
    ack = h[10+:SEQ_W];
    oldest = rp_flush_busy ? '0 : rp_oldest;
    next = rp_flush_busy ? '0 : rp_next_seq;
    ok = (h[27:24] != 4'd0) && (SEQ_W'(ack - oldest + 1'b1) <= SEQ_W'(next - oldest));
    for (int e = 0; e < 2; e++) begin
      t = cred[16*e+:12];
      s = co_ledger_sent[12*cred[16*e+12+:3]+:12];
      r = co_ledger_rcvd[12*cred[16*e+12+:3]+:12];
      if (cred[16*e+15] && (12'(t - r) > 12'(s - r))) ok = 0;
    end
    return ok;
  endfunction

  function automatic logic cells_ok(input logic [31:0] h);
    logic [3:0] slots, eop;
    logic [2:0] cls;
    logic [4:0] total;
    logic [2:0] done;
    logic ok;
    slots = h[27:24];
    eop = h[31:28];
    cls = h[23:21];
    total = sh_part_slots + slots;
    done = total[4:2];
    ok = 1;
    if (sh_part_slots != 0 && cls != sh_part_class) ok = 0;
    if ((eop >> done) != 0) ok = 0;
    if ({1'b0, rb_used[11*cls+:11]} + done > {1'b0, lk_cfg_rx_alloc[11*cls+:11]}) ok = 0;
    return ok;
  endfunction

  wire [SEQ_W-1:0] seq_dist = flit_header[SEQ_W-1:0] - sh_expected;
  wire fields_now = flit_done_s1 && !flit_cut_s1 && flit_crc_ok && fields_ok(
      flit_header, flit_cred
  );
  wire good_now = fields_now && seq_dist == '0 && cells_ok(flit_header);
  wire dup_now = fields_now && seq_dist >= SEQ_W'(SPACE - DUP_WINDOW);
  logic sh_dup_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_expected <= '0;
      sh_part_slots <= '0;
      sh_part_class <= '0;
      sh_nak_open <= 1'b0;
      sh_good_s2 <= 1'b0;
      sh_dup_s2 <= 1'b0;
      sh_flush_s2 <= 1'b0;
      sh_seq_s2 <= '0;
    end else begin
      sh_good_s2  <= good_now;
      sh_dup_s2   <= dup_now;
      sh_flush_s2 <= lk_flush;
      sh_seq_s2   <= flit_header[SEQ_W-1:0];
      if (lk_flush) begin
        sh_expected   <= '0;
        sh_part_slots <= '0;
        sh_part_class <= '0;
      end else if (rc_acc_valid) begin
        sh_expected   <= sh_expected + 1'b1;
        sh_part_slots <= 2'(sh_part_slots + rc_acc_slots);
        sh_part_class <= rc_acc_class;
      end
      if (lk_flush || lk_relink) sh_nak_open <= 1'b0;
      else if (rc_nak_req) sh_nak_open <= 1'b1;
      else if (rc_acc_valid) sh_nak_open <= 1'b0;
    end
  end

  wire active_decide = lk_state == ACTIVE && !lk_flush && !sh_flush_s2;
  wire good_decide = sh_good_s2 && active_decide;
  wire dup_decide = sh_dup_s2 && active_decide;

  // Complete flits reach the checks four cycles apart at least, which the
  // check pipeline and the proof harness rely on
  a_flit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_done_s1 && !flit_cut_s1 |=> !(flit_done_s1 && !flit_cut_s1) [* 3]);
  a_cut_done :
  assert property (@(posedge clk) disable iff (!rst_n) flit_cut_s1 |-> flit_done_s1);

  // Accept pulses are four cycles apart at least
  a_acc_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rc_acc_valid |=> !rc_acc_valid [* 3]);

  // Accept only in ACTIVE
  a_acc_active :
  assert property (@(posedge clk) disable iff (!rst_n) rc_acc_valid |-> $past(lk_state) == ACTIVE);

  // No NAK while the NAK state is set
  a_nak_state :
  assert property (@(posedge clk) disable iff (!rst_n) nak_sent && !lk_relink |=> !rc_nak_req);

  // One NAK per episode, seen from the outputs
  a_nak_episode :
  assert property (@(posedge clk) disable iff (!rst_n) rc_nak_req |-> !sh_nak_open);

  // A duplicate never NAKs
  a_dup_no_nak :
  assert property (@(posedge clk) disable iff (!rst_n) rc_dup |-> !rc_nak_req);
  a_dup_judged :
  assert property (@(posedge clk) disable iff (!rst_n) dup_decide |=> rc_dup && !rc_nak_req);

  // Expected number moves by one per accept, and only on accept or flush
  a_expected_step :
  assert property (@(posedge clk) disable iff (!rst_n) rc_acc_valid |-> expected == $past(
      expected
  ) + 1'b1);
  a_expected_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !rc_acc_valid && !$past(
      lk_flush
  ) |-> expected == $past(
      expected
  ));

  // Last accepted trails the expected number by one
  a_ack_local :
  assert property (@(posedge clk) disable iff (!rst_n) rc_ack_local == SEQ_W'(expected - 1'b1));

  // Accepted numbers are consecutive
  a_acc_order :
  assert property (@(posedge clk) disable iff (!rst_n) rc_acc_valid |-> rc_ack_local == $past(
      sh_seq_s2
  ) && rc_ack_local == SEQ_W'($past(
      rc_ack_local
  ) + 1'b1));

  // A correct expected flit is accepted three cycles after its last beat
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) good_decide |=> rc_acc_valid);

  // Nothing else is accepted
  a_acc_good :
  assert property (@(posedge clk) disable iff (!rst_n) rc_acc_valid |-> $past(good_decide));

  // Ack, credit and normal flags move together
  a_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_ack_valid == rc_cred_valid && rc_ack_valid == rc_normal_valid);
  a_acc_fields :
  assert property (@(posedge clk) disable iff (!rst_n) rc_acc_valid |-> rc_ack_valid);

  // One outcome per flit
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rc_acc_valid, rc_dup, rc_seq_err, rc_hdr_err, rc_crc_err, rc_init_valid}
  ));
  a_rcvd :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_acc_valid || rc_dup || rc_init_valid || rc_normal_valid |-> rc_flit_rcvd);

endmodule

bind pal_rxchk pal_rxchk_chk #(
    .SEQ_W(SEQ_W),
    .DUP_WINDOW(DUP_WINDOW)
) u_pal_rxchk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lk_state(lk_state),
    .lk_flush(lk_flush),
    .lk_relink(lk_relink),
    .lk_cfg_rx_alloc(lk_cfg_rx_alloc),
    .rp_oldest(rp_oldest),
    .rp_next_seq(rp_next_seq),
    .rp_flush_busy(rp_flush_busy),
    .co_ledger_sent(co_ledger_sent),
    .co_ledger_rcvd(co_ledger_rcvd),
    .rb_used(rb_used),
    .rc_acc_valid(rc_acc_valid),
    .rc_acc_class(rc_acc_class),
    .rc_acc_slots(rc_acc_slots),
    .rc_ack_valid(rc_ack_valid),
    .rc_cred_valid(rc_cred_valid),
    .rc_normal_valid(rc_normal_valid),
    .rc_nak_req(rc_nak_req),
    .rc_ack_local(rc_ack_local),
    .rc_init_valid(rc_init_valid),
    .rc_crc_err(rc_crc_err),
    .rc_seq_err(rc_seq_err),
    .rc_hdr_err(rc_hdr_err),
    .rc_dup(rc_dup),
    .rc_flit_rcvd(rc_flit_rcvd),
    .flit_done_s1(rc_flit_done_s1),
    .flit_cut_s1(rc_flit_cut_s1),
    .flit_header(rc_flit_header),
    .flit_cred(rc_flit_cred),
    .flit_crc_ok(rc_flit_crc_ok),
    .expected(u_check.expected_q),
    .nak_sent(u_check.nak_sent_q)
);
