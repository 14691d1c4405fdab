// Receive checker unit proof harness

module pal_rxchk_unit_fv (
    input logic clk,
    input logic rst_n,
    input logic phy_rx_valid,
    input logic phy_rx_flit_start,
    input logic [511:0] phy_rx_data,
    input logic phy_link_up,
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
  logic [1919:0] rc_acc_payload;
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

  pal_rxchk #(
      .SEQ_W(SEQ_W),
      .DUP_WINDOW(DUP_WINDOW)
  ) u_rxchk (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_flit_start(phy_rx_flit_start),
      .phy_rx_data(phy_rx_data),
      .phy_link_up(phy_link_up),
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
      .rc_acc_payload(rc_acc_payload),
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

  // Frame the PHY beats
  logic in_flit;
  logic [1:0] beat_next;
  logic [31:0] header;
  wire beat = phy_rx_valid && phy_link_up;
  wire start = beat && phy_rx_flit_start;
  wire last = beat && !phy_rx_flit_start && in_flit && beat_next == 2'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flit <= 1'b0;
      beat_next <= 2'd0;
      header <= '0;
    end else if (start) begin
      in_flit <= 1'b1;
      beat_next <= 2'd1;
      header <= phy_rx_data[31:0];
    end else if (beat && in_flit) begin
      in_flit   <= beat_next != 2'd3;
      beat_next <= beat_next + 2'd1;
    end else begin
      in_flit <= 1'b0;
    end
  end

  // Hold the ended flit for one cycle, when the range inputs are sampled
  logic done_e;
  logic [31:0] header_e;
  logic [31:0] cred_e;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_e   <= 1'b0;
      header_e <= '0;
      cred_e   <= '0;
    end else begin
      done_e   <= last;
      header_e <= header;
      cred_e   <= phy_rx_data[447:416];
    end
  end

  // Shadow state of the accepted stream and the NAK episode
  logic [SEQ_W-1:0] sh_next;
  logic [1:0] sh_part_slots;
  logic [2:0] sh_part_class;
  logic sh_nak_open;

  wire [SEQ_W-1:0] h_seq = header_e[SEQ_W-1:0];
  wire [SEQ_W-1:0] h_ack = header_e[10+:SEQ_W];
  wire [2:0] h_class = header_e[23:21];
  wire [3:0] h_slots = header_e[27:24];
  wire [3:0] h_eop = header_e[31:28];
  wire [SEQ_W-1:0] h_dist = h_seq - sh_next;

  wire [11:0] total0 = cred_e[11:0];
  wire [11:0] total1 = cred_e[27:16];
  wire [11:0] sent0 = co_ledger_sent[12*cred_e[14:12]+:12];
  wire [11:0] rcvd0 = co_ledger_rcvd[12*cred_e[14:12]+:12];
  wire [11:0] sent1 = co_ledger_sent[12*cred_e[30:28]+:12];
  wire [11:0] rcvd1 = co_ledger_rcvd[12*cred_e[30:28]+:12];
  wire cred_fine = (!cred_e[15] || 12'(total0 - rcvd0) <= 12'(sent0 - rcvd0)) &&
      (!cred_e[31] || 12'(total1 - rcvd1) <= 12'(sent1 - rcvd1));
  wire [SEQ_W-1:0] ack_oldest = rp_flush_busy ? '0 : rp_oldest;
  wire [SEQ_W-1:0] ack_next = rp_flush_busy ? '0 : rp_next_seq;
  wire ack_fine = SEQ_W'(h_ack - ack_oldest + 1'b1) <= SEQ_W'(ack_next - ack_oldest);
  wire [4:0] slot_sum = {3'b000, sh_part_slots} + {1'b0, h_slots};
  wire [2:0] cells = slot_sum[4:2];
  wire cell_fine = (sh_part_slots == 2'd0 || h_class == sh_part_class) && ((h_eop >> cells) == 4'd0) &&
      ({1'b0, rb_used[11*h_class+:11]} + cells <= {1'b0, lk_cfg_rx_alloc[11*h_class+:11]});
  wire fields_fine = done_e && h_slots != 4'd0 && ack_fine && cred_fine;
  wire good_now = fields_fine && h_dist == '0 && cell_fine;
  wire dup_now = fields_fine && h_dist >= SEQ_W'((1 << SEQ_W) - DUP_WINDOW);

  `include "pal_rxchk_follow.svh"

  // Accept pulses are four cycles apart at least
  logic [1:0] since_acc;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_acc <= 2'd3;
    else if (rc_acc_valid) since_acc <= 2'd0;
    else if (since_acc != 2'd3) since_acc <= since_acc + 2'd1;
  end
  always_comb if (rst_n && !init) assert (!rc_acc_valid || since_acc == 2'd3);

  // Accepted numbers are consecutive: each accept carries the next number
  always_comb if (rst_n && !init) assert (!rc_acc_valid || seq_d == sh_next);
  always_comb
    if (rst_n && !init) assert (rc_ack_local == (rc_acc_valid ? sh_next : SEQ_W'(sh_next - 1'b1)));

  // One NAK per episode
  always_comb if (rst_n && !init) assert (!(rc_nak_req && sh_nak_open));

  // A duplicate with good CRCs never NAKs and is reported in ACTIVE
  always_comb if (rst_n && !init) assert (!dup_d || rc_crc_err || !rc_nak_req);
  always_comb if (rst_n && !init) assert (!(dup_d && active_d && !rc_crc_err) || rc_dup);

  // Progress: a correct expected flit whose CRCs pass is accepted three cycles
  // after its last beat, and nothing else is accepted
  always_comb if (rst_n && !init) assert (rc_acc_valid == (good_d && !rc_crc_err));

endmodule
