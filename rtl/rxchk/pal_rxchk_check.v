// Receive header and sequence checks

module pal_rxchk_check #(
    parameter SEQ_W = 10,
    parameter DUP_WINDOW = 128
) (
    clk,
    rst_n,
    rc_flit_done_s1,
    rc_flit_cut_s1,
    rc_flit_header,
    rc_flit_cred,
    rc_flit_crc_ok,
    lk_state,
    lk_flush,
    lk_relink,
    lk_cfg_rx_alloc,
    rp_oldest,
    rp_next_seq,
    rp_flush_busy,
    co_ledger_sent,
    co_ledger_rcvd,
    rb_used,
    rc_acc_valid,
    rc_acc_class,
    rc_acc_slots,
    rc_acc_eop,
    rc_ack_valid,
    rc_ack_seq,
    rc_ack_nak,
    rc_cred_valid,
    rc_cred_field,
    rc_nak_req,
    rc_ack_local,
    rc_init_valid,
    rc_init_subtype,
    rc_init_tag,
    rc_init_echo,
    rc_init_active,
    rc_normal_valid,
    rc_crc_err,
    rc_seq_err,
    rc_hdr_err,
    rc_dup,
    rc_nak_rcvd,
    rc_flit_rcvd
);

  `include "pal_params.vh"
  `include "pal_flit.vh"

  localparam HEADER_W = 8 * (PAL_SLOT0_BYTE - PAL_HDR_BYTE);
  localparam CRED_ENTRIES = 2;
  localparam CRED_FIELD_W = CRED_ENTRIES * PAL_CRED_ENTRY_W;

  input wire clk;
  input wire rst_n;

  input wire rc_flit_done_s1;
  input wire rc_flit_cut_s1;
  input wire [HEADER_W-1:0] rc_flit_header;
  input wire [CRED_FIELD_W-1:0] rc_flit_cred;
  input wire rc_flit_crc_ok;

  input wire [PAL_LK_W-1:0] lk_state;
  input wire lk_flush;
  input wire lk_relink;
  input wire [PAL_CLASSES*PAL_ALLOC_W-1:0] lk_cfg_rx_alloc;
  input wire [SEQ_W-1:0] rp_oldest;
  input wire [SEQ_W-1:0] rp_next_seq;
  input wire rp_flush_busy;
  input wire [PAL_CLASSES*PAL_TOTAL_W-1:0] co_ledger_sent;
  input wire [PAL_CLASSES*PAL_TOTAL_W-1:0] co_ledger_rcvd;
  input wire [PAL_CLASSES*PAL_ALLOC_W-1:0] rb_used;

  output reg rc_acc_valid;
  output reg [PAL_CLASS_W-1:0] rc_acc_class;
  output reg [PAL_SLOT_W-1:0] rc_acc_slots;
  output reg [PAL_EOP_W-1:0] rc_acc_eop;
  output reg rc_ack_valid;
  output reg [SEQ_W-1:0] rc_ack_seq;
  output reg rc_ack_nak;
  output reg rc_cred_valid;
  output reg [CRED_FIELD_W-1:0] rc_cred_field;
  output reg rc_nak_req;
  output reg [SEQ_W-1:0] rc_ack_local;
  output reg rc_init_valid;
  output reg [PAL_CLASS_W-1:0] rc_init_subtype;
  output reg [PAL_TAG_W-1:0] rc_init_tag;
  output reg [PAL_TAG_W-1:0] rc_init_echo;
  output reg rc_init_active;
  output reg rc_normal_valid;
  output reg rc_crc_err;
  output reg rc_seq_err;
  output reg rc_hdr_err;
  output reg rc_dup;
  output reg rc_nak_rcvd;
  output reg rc_flit_rcvd;

  localparam [SEQ_W-1:0] SEQ_ONE = {{(SEQ_W - 1) {1'b0}}, 1'b1};
  localparam integer BEHIND_INT = (1 << SEQ_W) - DUP_WINDOW;
  localparam [SEQ_W-1:0] BEHIND_FROM = BEHIND_INT[SEQ_W-1:0];
  localparam CNT_W = PAL_ALLOC_W + 1;
  localparam CELLS_W = 3;
  localparam PART_W = 2;

  // Receive state
  reg [SEQ_W-1:0] expected_q;
  reg nak_sent_q;
  reg [PART_W-1:0] part_slots_q;
  reg [PAL_CLASS_W-1:0] part_class_q;

  // Split the header
  wire [SEQ_W-1:0] hdr_seq = rc_flit_header[PAL_HDR_SEQ_LSB+:SEQ_W];
  wire [SEQ_W-1:0] hdr_ack = rc_flit_header[PAL_HDR_ACK_LSB+:SEQ_W];
  wire hdr_nak = rc_flit_header[PAL_HDR_NAK_BIT];
  wire [PAL_CLASS_W-1:0] hdr_class = rc_flit_header[PAL_HDR_CLASS_LSB+:PAL_CLASS_W];
  wire [PAL_SLOT_W-1:0] hdr_slots = rc_flit_header[PAL_HDR_SLOTS_LSB+:PAL_SLOT_W];
  wire [PAL_EOP_W-1:0] hdr_eop = rc_flit_header[PAL_HDR_EOP_LSB+:PAL_EOP_W];
  wire hdr_ctrl = (hdr_slots == {PAL_SLOT_W{1'b0}});

  // Check the type field
  wire subtype_ok = (hdr_class == PAL_CTRL_NORMAL) |
      (((hdr_class == PAL_CTRL_INIT) | (hdr_class == PAL_CTRL_INIT_ACK)) & ~hdr_nak);
  wire type_ok = ~hdr_ctrl | (subtype_ok & (hdr_eop == {PAL_EOP_W{1'b0}}));

  // Classify the sequence number
  wire [SEQ_W-1:0] seq_dist = hdr_seq - expected_q;
  wire seq_expected = (seq_dist == {SEQ_W{1'b0}});
  wire seq_behind = (seq_dist >= BEHIND_FROM);

  // Check the ack range. The flush walk keeps the old session's numbers,
  // but the new session has sent nothing, so only the all-ones ack passes.
  wire [SEQ_W-1:0] ack_offset = hdr_ack - rp_oldest + SEQ_ONE;
  wire [SEQ_W-1:0] ack_span = rp_next_seq - rp_oldest;
  wire ack_none = (hdr_ack == {SEQ_W{1'b1}});
  wire ack_ok = rp_flush_busy ? ack_none : (ack_offset <= ack_span);

  // Check both credit totals
  reg [CRED_ENTRIES-1:0] cred_entry_ok;
  reg [PAL_CRED_ENTRY_W-1:0] cred_entry;
  reg [PAL_CLASS_W-1:0] cred_class;
  reg [PAL_TOTAL_W-1:0] cred_sent;
  reg [PAL_TOTAL_W-1:0] cred_rcvd;
  reg [PAL_TOTAL_W-1:0] cred_offset;
  reg [PAL_TOTAL_W-1:0] cred_span;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < CRED_ENTRIES; entry = entry + 1) begin
      cred_entry = rc_flit_cred[entry*PAL_CRED_ENTRY_W+:PAL_CRED_ENTRY_W];
      cred_class = cred_entry[PAL_CRED_CLASS_LSB+:PAL_CLASS_W];
      cred_sent = co_ledger_sent[cred_class*PAL_TOTAL_W+:PAL_TOTAL_W];
      cred_rcvd = co_ledger_rcvd[cred_class*PAL_TOTAL_W+:PAL_TOTAL_W];
      cred_offset = cred_entry[PAL_CRED_TOTAL_LSB+:PAL_TOTAL_W] - cred_rcvd;
      cred_span = cred_sent - cred_rcvd;
      cred_entry_ok[entry] = ~cred_entry[PAL_CRED_VALID_BIT] | (cred_offset <= cred_span);
    end
  end

  // Count the cells that complete in this flit
  wire [PAL_SLOT_W:0] slot_total = {{(PAL_SLOT_W - 1) {1'b0}}, part_slots_q} + {1'b0, hdr_slots};
  wire [CELLS_W-1:0] cells_done = slot_total[PAL_SLOT_W:PART_W];
  wire [PAL_EOP_W-1:0] eop_allowed = ~({PAL_EOP_W{1'b1}} << cells_done);

  // Check class, EOP mask and allocation
  wire class_ok = (part_slots_q == {PART_W{1'b0}}) | (hdr_class == part_class_q);
  wire eop_ok = ((hdr_eop & ~eop_allowed) == {PAL_EOP_W{1'b0}});
  wire [PAL_ALLOC_W-1:0] class_used = rb_used[hdr_class*PAL_ALLOC_W+:PAL_ALLOC_W];
  wire [PAL_ALLOC_W-1:0] class_alloc = lk_cfg_rx_alloc[hdr_class*PAL_ALLOC_W+:PAL_ALLOC_W];
  wire [CNT_W-1:0] class_need = {1'b0, class_used} + {{(CNT_W - CELLS_W) {1'b0}}, cells_done};
  wire alloc_ok = (class_need <= {1'b0, class_alloc});

  // Register the check results
  reg done_s2;
  reg cut_s2;
  reg crc_ok_s2;
  reg type_ok_s2;
  reg ctrl_s2;
  reg init_s2;
  reg seq_expected_s2;
  reg seq_behind_s2;
  reg range_ok_s2;
  reg data_ok_s2;
  reg flushed_s2;
  reg [HEADER_W-1:0] header_s2;
  reg [CRED_FIELD_W-1:0] cred_s2;
  reg [PART_W-1:0] part_next_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s2 <= 1'b0;
      cut_s2 <= 1'b0;
      crc_ok_s2 <= 1'b0;
      type_ok_s2 <= 1'b0;
      ctrl_s2 <= 1'b0;
      init_s2 <= 1'b0;
      seq_expected_s2 <= 1'b0;
      seq_behind_s2 <= 1'b0;
      range_ok_s2 <= 1'b0;
      data_ok_s2 <= 1'b0;
      flushed_s2 <= 1'b0;
      header_s2 <= {HEADER_W{1'b0}};
      cred_s2 <= {CRED_FIELD_W{1'b0}};
      part_next_s2 <= {PART_W{1'b0}};
    end else begin
      done_s2 <= rc_flit_done_s1;
      cut_s2 <= rc_flit_cut_s1;
      flushed_s2 <= lk_flush;
      if (rc_flit_done_s1) begin
        crc_ok_s2 <= rc_flit_crc_ok;
        type_ok_s2 <= type_ok;
        ctrl_s2 <= hdr_ctrl;
        init_s2 <= hdr_ctrl & (hdr_class != PAL_CTRL_NORMAL);
        seq_expected_s2 <= seq_expected;
        seq_behind_s2 <= seq_behind;
        range_ok_s2 <= ack_ok & (&cred_entry_ok);
        data_ok_s2 <= class_ok & eop_ok & alloc_ok;
        part_next_s2 <= slot_total[PART_W-1:0];
        header_s2 <= rc_flit_header;
        cred_s2 <= rc_flit_cred;
      end
    end
  end

  // Judge the flit. A flush between the checks and this stage makes the
  // sequence class stale, so such a flit is treated as arriving outside ACTIVE.
  wire active = (lk_state == PAL_LK_ACTIVE) & ~lk_flush & ~flushed_s2;
  wire complete = done_s2 & ~cut_s2;
  wire crc_bad = done_s2 & (cut_s2 | ~crc_ok_s2);
  wire header_ok = complete & crc_ok_s2 & type_ok_s2;
  wire type_bad = complete & crc_ok_s2 & ~type_ok_s2;
  wire init_flit = header_ok & init_s2;
  wire normal = header_ok & ~init_s2 & active;
  wire range_bad = normal & ~range_ok_s2;
  wire fields_used = normal & range_ok_s2;
  wire data_expected = fields_used & ~ctrl_s2 & seq_expected_s2;
  wire accept = data_expected & data_ok_s2;
  wire data_bad = data_expected & ~data_ok_s2;
  wire duplicate = fields_used & ~ctrl_s2 & seq_behind_s2;
  wire ahead = fields_used & ~seq_expected_s2 & ~seq_behind_s2;
  wire nak_cause = active & (crc_bad | type_bad | range_bad | data_bad | ahead);
  wire nak_open = nak_sent_q & ~lk_relink;

  // Update the receive state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q   <= {SEQ_W{1'b0}};
      rc_ack_local <= {SEQ_W{1'b1}};
      nak_sent_q   <= 1'b0;
      part_slots_q <= {PART_W{1'b0}};
      part_class_q <= {PAL_CLASS_W{1'b0}};
    end else if (lk_flush) begin
      expected_q   <= {SEQ_W{1'b0}};
      rc_ack_local <= {SEQ_W{1'b1}};
      nak_sent_q   <= 1'b0;
      part_slots_q <= {PART_W{1'b0}};
      part_class_q <= {PAL_CLASS_W{1'b0}};
    end else if (accept) begin
      expected_q   <= expected_q + SEQ_ONE;
      rc_ack_local <= expected_q;
      nak_sent_q   <= 1'b0;
      part_slots_q <= part_next_s2;
      part_class_q <= header_s2[PAL_HDR_CLASS_LSB+:PAL_CLASS_W];
    end else if (nak_cause) begin
      nak_sent_q <= 1'b1;
    end else if (lk_relink) begin
      nak_sent_q <= 1'b0;
    end
  end

  // Drive the outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_acc_valid <= 1'b0;
      rc_acc_class <= {PAL_CLASS_W{1'b0}};
      rc_acc_slots <= {PAL_SLOT_W{1'b0}};
      rc_acc_eop <= {PAL_EOP_W{1'b0}};
      rc_ack_valid <= 1'b0;
      rc_ack_seq <= {SEQ_W{1'b0}};
      rc_ack_nak <= 1'b0;
      rc_cred_valid <= 1'b0;
      rc_cred_field <= {CRED_FIELD_W{1'b0}};
      rc_nak_req <= 1'b0;
      rc_init_valid <= 1'b0;
      rc_init_subtype <= {PAL_CLASS_W{1'b0}};
      rc_init_tag <= {PAL_TAG_W{1'b0}};
      rc_init_echo <= {PAL_TAG_W{1'b0}};
      rc_init_active <= 1'b0;
      rc_normal_valid <= 1'b0;
      rc_crc_err <= 1'b0;
      rc_seq_err <= 1'b0;
      rc_hdr_err <= 1'b0;
      rc_dup <= 1'b0;
      rc_nak_rcvd <= 1'b0;
      rc_flit_rcvd <= 1'b0;
    end else begin
      rc_acc_valid <= accept;
      rc_ack_valid <= fields_used;
      rc_cred_valid <= fields_used;
      rc_normal_valid <= fields_used;
      rc_nak_req <= nak_cause & ~nak_open;
      rc_init_valid <= init_flit & (lk_state != PAL_LK_DOWN);
      rc_crc_err <= crc_bad;
      rc_seq_err <= ahead;
      rc_hdr_err <= type_bad | range_bad | data_bad;
      rc_dup <= duplicate;
      rc_nak_rcvd <= fields_used & header_s2[PAL_HDR_NAK_BIT];
      rc_flit_rcvd <= complete & crc_ok_s2;
      if (complete) begin
        rc_acc_class <= header_s2[PAL_HDR_CLASS_LSB+:PAL_CLASS_W];
        rc_acc_slots <= header_s2[PAL_HDR_SLOTS_LSB+:PAL_SLOT_W];
        rc_acc_eop <= header_s2[PAL_HDR_EOP_LSB+:PAL_EOP_W];
        rc_ack_seq <= header_s2[PAL_HDR_ACK_LSB+:SEQ_W];
        rc_ack_nak <= header_s2[PAL_HDR_NAK_BIT];
        rc_cred_field <= cred_s2;
        rc_init_subtype <= header_s2[PAL_HDR_CLASS_LSB+:PAL_CLASS_W];
        rc_init_tag <= header_s2[PAL_INIT_TAG_LSB+:PAL_TAG_W];
        rc_init_echo <= header_s2[PAL_INIT_ECHO_LSB+:PAL_TAG_W];
        rc_init_active <= cred_s2[PAL_INIT_ACTIVE_BIT];
      end
    end
  end

endmodule
