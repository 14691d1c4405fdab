// Receive checker proof harness

module pal_rxchk_fv (
    input logic clk,
    input logic rst_n,
    input logic flit_done_s1,
    input logic flit_cut_s1,
    input logic [31:0] flit_header,
    input logic [31:0] flit_cred,
    input logic flit_crc_ok,
    input logic [2:0] lk_state,
    input logic lk_flush,
    input logic lk_relink,
    input logic [8*11-1:0] lk_cfg_rx_alloc,
    input logic [3:0] rp_oldest,
    input logic [3:0] rp_next_seq,
    input logic rp_flush_busy,
    input logic [8*12-1:0] co_ledger_sent,
    input logic [8*12-1:0] co_ledger_rcvd,
    input logic [8*11-1:0] rb_used
);

  localparam int SEQ_W = 4;
  localparam int DUP_WINDOW = 8;
  localparam logic [2:0] ACTIVE = 3'd2;

  logic rc_acc_valid;
  logic [2:0] rc_acc_class;
  logic [3:0] rc_acc_slots;
  logic [3:0] rc_acc_eop;
  logic rc_ack_valid;
  logic [SEQ_W-1:0] rc_ack_seq;
  logic rc_ack_nak;
  logic rc_cred_valid;
  logic [31:0] rc_cred_field;
  logic rc_nak_req;
  logic [SEQ_W-1:0] rc_ack_local;
  logic rc_init_valid;
  logic [2:0] rc_init_subtype;
  logic [9:0] rc_init_tag;
  logic [9:0] rc_init_echo;
  logic rc_init_active;
  logic rc_normal_valid;
  logic rc_crc_err;
  logic rc_seq_err;
  logic rc_hdr_err;
  logic rc_dup;
  logic rc_nak_rcvd;
  logic rc_flit_rcvd;

  pal_rxchk_check #(
      .SEQ_W(SEQ_W),
      .DUP_WINDOW(DUP_WINDOW)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .rc_flit_done_s1(flit_done_s1),
      .rc_flit_cut_s1(flit_cut_s1),
      .rc_flit_header(flit_header),
      .rc_flit_cred(flit_cred),
      .rc_flit_crc_ok(flit_crc_ok),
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
      .rc_acc_eop(rc_acc_eop),
      .rc_ack_valid(rc_ack_valid),
      .rc_ack_seq(rc_ack_seq),
      .rc_ack_nak(rc_ack_nak),
      .rc_cred_valid(rc_cred_valid),
      .rc_cred_field(rc_cred_field),
      .rc_nak_req(rc_nak_req),
      .rc_ack_local(rc_ack_local),
      .rc_init_valid(rc_init_valid),
      .rc_init_subtype(rc_init_subtype),
      .rc_init_tag(rc_init_tag),
      .rc_init_echo(rc_init_echo),
      .rc_init_active(rc_init_active),
      .rc_normal_valid(rc_normal_valid),
      .rc_crc_err(rc_crc_err),
      .rc_seq_err(rc_seq_err),
      .rc_hdr_err(rc_hdr_err),
      .rc_dup(rc_dup),
      .rc_nak_rcvd(rc_nak_rcvd),
      .rc_flit_rcvd(rc_flit_rcvd)
  );

  // Start in reset
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  // Complete flits end at least three cycles apart. The beat framing keeps
  // them four apart, so this allows more than the design will see.
  logic [1:0] since_complete;
  wire complete_now = flit_done_s1 && !flit_cut_s1;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_complete <= 2'd3;
    else if (complete_now) since_complete <= 2'd0;
    else if (since_complete != 2'd3) since_complete <= since_complete + 2'd1;
  end
  always_comb if (rst_n) assume (!complete_now || since_complete >= 2'd2);

  // Judge a flit from the rules against the shadow state
  logic [SEQ_W-1:0] sh_next;
  logic [1:0] sh_part_slots;
  logic [2:0] sh_part_class;
  logic sh_nak_open;

  wire [SEQ_W-1:0] h_seq = flit_header[SEQ_W-1:0];
  wire [SEQ_W-1:0] h_ack = flit_header[10+:SEQ_W];
  wire [2:0] h_class = flit_header[23:21];
  wire [3:0] h_slots = flit_header[27:24];
  wire [3:0] h_eop = flit_header[31:28];
  wire [SEQ_W-1:0] h_dist = h_seq - sh_next;

  wire [11:0] total0 = flit_cred[11:0];
  wire [11:0] total1 = flit_cred[27:16];
  wire [11:0] sent0 = co_ledger_sent[12*flit_cred[14:12]+:12];
  wire [11:0] rcvd0 = co_ledger_rcvd[12*flit_cred[14:12]+:12];
  wire [11:0] sent1 = co_ledger_sent[12*flit_cred[30:28]+:12];
  wire [11:0] rcvd1 = co_ledger_rcvd[12*flit_cred[30:28]+:12];
  wire cred_fine = (!flit_cred[15] || 12'(total0 - rcvd0) <= 12'(sent0 - rcvd0)) &&
      (!flit_cred[31] || 12'(total1 - rcvd1) <= 12'(sent1 - rcvd1));
  wire [SEQ_W-1:0] ack_oldest = rp_flush_busy ? '0 : rp_oldest;
  wire [SEQ_W-1:0] ack_next = rp_flush_busy ? '0 : rp_next_seq;
  wire ack_fine = SEQ_W'(h_ack - ack_oldest + 1'b1) <= SEQ_W'(ack_next - ack_oldest);
  wire [4:0] slot_sum = {3'b000, sh_part_slots} + {1'b0, h_slots};
  wire [2:0] cells = slot_sum[4:2];
  wire cell_fine = (sh_part_slots == 2'd0 || h_class == sh_part_class) && ((h_eop >> cells) == 4'd0) &&
      ({1'b0, rb_used[11*h_class+:11]} + cells <= {1'b0, lk_cfg_rx_alloc[11*h_class+:11]});
  wire fields_fine = complete_now && flit_crc_ok && h_slots != 4'd0 && ack_fine && cred_fine;

  wire good_now = fields_fine && h_dist == '0 && cell_fine;
  wire dup_now = fields_fine && h_dist >= SEQ_W'((1 << SEQ_W) - DUP_WINDOW);

  `include "pal_rxchk_follow.svh"

  // Accepted numbers are consecutive: each accept carries the next number
  always_comb if (rst_n && !init) assert (!rc_acc_valid || seq_d == sh_next);
  always_comb
    if (rst_n && !init) assert (rc_ack_local == (rc_acc_valid ? sh_next : SEQ_W'(sh_next - 1'b1)));

  // One NAK per episode
  always_comb if (rst_n && !init) assert (!(rc_nak_req && sh_nak_open));

  // A duplicate never NAKs and is reported in ACTIVE
  always_comb if (rst_n && !init) assert (!dup_d || !rc_nak_req);
  always_comb if (rst_n && !init) assert (!(dup_d && active_d) || rc_dup);

  // Progress: a correct expected flit in ACTIVE is accepted two cycles after
  // its check event, three after its last beat, and nothing else is
  always_comb if (rst_n && !init) assert (rc_acc_valid == good_d);

endmodule
