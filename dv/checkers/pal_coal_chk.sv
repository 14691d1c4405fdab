// Coalescer checker

module pal_coal_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lk_flush,
    input logic [ 2:0] lk_state,
    input logic        rc_nak_req,
    input logic        pk_fields_take,
    input logic        phy_tx_flit_start,
    input logic        phy_link_up,
    input logic        take,
    input logic [ 2:0] take0_class,
    input logic [ 2:0] take1_class,
    input logic [11:0] take0_total,
    input logic [11:0] take1_total,
    input logic [ 9:0] bound_ack,
    input logic [ 9:0] co_ack_seq,
    input logic        rb_release_valid,
    input logic [ 2:0] rb_release_class,
    input logic [87:0] lk_cfg_credit_limit,
    input logic [15:0] lk_cfg_coal_bound,
    input logic        co_nak,
    input logic [15:0] co_cred0,
    input logic [15:0] co_cred1,
    input logic        co_ctrl_req,
    input logic        co_ctrl_more,
    input logic [95:0] co_credit_avail,
    input logic [95:0] co_ledger_sent,
    input logic [95:0] co_ledger_rcvd,
    input logic [95:0] total,
    input logic [ 7:0] pending,
    input logic [63:0] older
);

  localparam logic [2:0] ACTIVE = 3'd2;

  logic [87:0] limit_q;
  logic        limit_moved;

  // The ledger bound holds from a flush or reset until the limit moves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q     <= '0;
      limit_moved <= 1'b0;
    end else begin
      limit_q <= lk_cfg_credit_limit;
      if (lk_flush) limit_moved <= 1'b0;
      else if (limit_q != lk_cfg_credit_limit) limit_moved <= 1'b1;
    end
  end

  for (genvar c = 0; c < 8; c++) begin : g_class
    logic [11:0] out;
    logic [11:0] lim_q;
    assign out   = co_ledger_sent[c*12+:12] - co_ledger_rcvd[c*12+:12];
    assign lim_q = {1'b0, limit_q[c*11+:11]};

    // Far-end credit stays within zero and the limit
    a_ledger_bound :
    assert property (@(posedge clk) disable iff (!rst_n || limit_moved) out <= lim_q);

    a_avail_range :
    assert property (@(posedge clk) disable iff (!rst_n) co_credit_avail[c*12+:12] <= lim_q);

    a_avail_value :
    assert property (@(posedge clk) disable iff (!rst_n)
        co_credit_avail[c*12+:12] == ((out > lim_q) ? 12'd0 : lim_q - out));

    // Count the cycles a total has waited since it changed or was carried
    logic [15:0] wait_q;
    wire carried = take && (take0_class == c || take1_class == c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_q <= '0;
      else if (lk_flush || carried || !pending[c]) wait_q <= '0;
      else if (wait_q != 16'hFFFF) wait_q <= wait_q + 16'd1;
    end

    // A total that has waited the bound keeps a control flit asked for
    a_total_due :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending[c] && wait_q >= $past(lk_cfg_coal_bound) && $past(lk_state) == ACTIVE &&
        !$past(lk_flush) |-> co_ctrl_req)
    else $error("coal: class %0d total has waited %0d cycles without a request", c, wait_q);

    // Totals move by one release at a time
    a_total_step :
    assert property (@(posedge clk) disable iff (!rst_n) !lk_flush |=> total[c*12+:12] == $past(
        total[c*12+:12]
    ) + 12'($past(
        rb_release_valid && rb_release_class == c
    )));
  end

  // A take happens at the edge that accepts the header beat of a flit that
  // was bound in the cycle before, outside a flush, and applies the fields
  // offered in that cycle
  a_take_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> phy_tx_flit_start && phy_link_up && $past(pk_fields_take) && !$past(lk_flush));

  a_accept_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n && pk_fields_take && !lk_flush) && phy_tx_flit_start && phy_link_up |-> take);

  a_take_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> {take1_class, take1_total, take0_class, take0_total, bound_ack} ==
      $past({co_cred1[14:0], co_cred0[14:0], co_ack_seq}));

  c_start_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(pk_fields_take) && phy_tx_flit_start && !phy_link_up);

  // Both entries are always valid
  a_entries_valid :
  assert property (@(posedge clk) disable iff (!rst_n) co_cred0[15] && co_cred1[15]);

  // Entry 0 walks the classes one step per take and restarts at a flush
  a_rotate_step :
  assert property (@(posedge clk) disable iff (!rst_n) take && !lk_flush |=>
      co_cred0[14:12] == $past(co_cred0[14:12]) + 3'd1);

  a_rotate_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !take && !lk_flush |=>
      co_cred0[14:12] == $past(co_cred0[14:12]));

  a_rotate_flush :
  assert property (@(posedge clk) disable iff (!rst_n) lk_flush |=> co_cred0[14:12] == 3'd0);

  // Entry 1 is the oldest pending class, or the next in the rotation
  // Pending classes that entry 1 may carry: every one but entry 0's
  wire [7:0] others = pending & ~(8'd1 << co_cred0[14:12]);

  a_entry1_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      |others |-> others[co_cred1[14:12]] &&
      (others & {older[56+co_cred1[14:12]], older[48+co_cred1[14:12]],
                 older[40+co_cred1[14:12]], older[32+co_cred1[14:12]],
                 older[24+co_cred1[14:12]], older[16+co_cred1[14:12]],
                 older[8+co_cred1[14:12]], older[co_cred1[14:12]]}) == 8'd0);

  a_entry1_rotate :
  assert property (@(posedge clk) disable iff (!rst_n)
      others == 8'd0 |-> co_cred1[14:12] == co_cred0[14:12] + 3'd1);

  a_entry1_other :
  assert property (@(posedge clk) disable iff (!rst_n) co_cred1[14:12] != co_cred0[14:12]);

  // Entries carry the current totals
  a_entry_totals :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_cred0[11:0] == total[co_cred0[14:12]*12+:12] &&
      co_cred1[11:0] == total[co_cred1[14:12]*12+:12]);

  // A NAK is cleared only by a take or a flush
  a_nak_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      co_nak && !take && !lk_flush |=> co_nak);

  a_nak_set :
  assert property (@(posedge clk) disable iff (!rst_n) rc_nak_req && !lk_flush |=> co_nak);

  // Control flits are asked for only in ACTIVE, and at once for a NAK
  a_req_active :
  assert property (@(posedge clk) disable iff (!rst_n) co_ctrl_req |-> $past(lk_state) == ACTIVE);

  a_req_nak :
  assert property (@(posedge clk) disable iff (!rst_n) co_nak && $past(
      lk_state
  ) == ACTIVE && !$past(
      lk_flush
  ) |-> co_ctrl_req);

  // One more control flit is asked for only within a request
  a_more_req :
  assert property (@(posedge clk) disable iff (!rst_n) co_ctrl_more |-> co_ctrl_req);

  c_more :
  cover property (@(posedge clk) disable iff (!rst_n) co_ctrl_more);

  c_clamped :
  cover property (@(posedge clk) disable iff (!rst_n) co_credit_avail[11:0] == 12'd0);

endmodule

bind pal_coal pal_coal_chk u_coal_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .lk_flush           (lk_flush),
    .lk_state           (lk_state),
    .rc_nak_req         (rc_nak_req),
    .pk_fields_take     (pk_fields_take),
    .phy_tx_flit_start  (phy_tx_flit_start),
    .phy_link_up        (phy_link_up),
    .take               (take),
    .take0_class        (take0_class),
    .take1_class        (take1_class),
    .take0_total        (take0_total),
    .take1_total        (take1_total),
    .bound_ack          (bound_ack),
    .co_ack_seq         (co_ack_seq),
    .rb_release_valid   (rb_release_valid),
    .rb_release_class   (rb_release_class),
    .lk_cfg_credit_limit(lk_cfg_credit_limit),
    .lk_cfg_coal_bound  (lk_cfg_coal_bound),
    .co_nak             (co_nak),
    .co_cred0           (co_cred0),
    .co_cred1           (co_cred1),
    .co_ctrl_req        (co_ctrl_req),
    .co_ctrl_more       (co_ctrl_more),
    .co_credit_avail    (co_credit_avail),
    .co_ledger_sent     (co_ledger_sent),
    .co_ledger_rcvd     (co_ledger_rcvd),
    .total              (total),
    .pending            (pending),
    .older              (older)
);
