// Packer beat stage

module pal_pack_beat (
    clk,
    rst_n,
    clear,
    lk_state,
    lk_tx_en,
    phy_link_up,
    adm_rd_data,
    co_ack_seq,
    co_nak,
    co_cred0,
    co_cred1,
    tag_valid,
    tag_read,
    tag_beat,
    tag_index,
    tag_start,
    tag_use_carry,
    tag_capture,
    tag_words,
    tag_kind,
    tag_seq,
    tag_type,
    tag_slots,
    tag_eop,
    tag_echo,
    tag_active,
    tag_ahead,
    hold_go,
    hold_wait,
    hold_empty,
    beat_busy,
    wire_busy,
    fields_busy,
    phy_tx_valid,
    phy_tx_flit_start,
    phy_tx_data,
    pk_fields_take,
    pk_flit_sent,
    pk_nak_sent
);

  `include "pal_params.vh"
  `include "pal_flit.vh"

  localparam START_W = 2;
  localparam KIND_W = 2;
  localparam INDEX_W = 2;

  localparam [KIND_W-1:0] KIND_NEW = 2'd0;
  localparam [KIND_W-1:0] KIND_REPLAY = 2'd1;
  localparam [KIND_W-1:0] KIND_NORMAL = 2'd2;
  localparam [KIND_W-1:0] KIND_INIT = 2'd3;

  localparam [INDEX_W-1:0] BEAT_HEADER = 2'd0;
  localparam [INDEX_W-1:0] BEAT_CRC0 = 2'd1;
  localparam [INDEX_W-1:0] BEAT_CRC1 = 2'd2;
  localparam [INDEX_W-1:0] BEAT_LAST = 2'd3;

  localparam HOLD_CNT_W = 3;
  localparam [HOLD_CNT_W-1:0] HOLD_ONE = 3'd1;
  localparam [HOLD_CNT_W-1:0] HOLD_FULL = 3'd4;
  localparam HOLD_BITS = PAL_FLIT_BEATS * PAL_DATA_W;

  localparam WORD_BYTES = 4;
  localparam WORD_BITS = 8 * WORD_BYTES;
  localparam WORDS = PAL_BEAT_BYTES / WORD_BYTES;
  localparam HEADER_BITS = 8 * PAL_SLOT0_BYTE;
  localparam CRC_W = 32;
  localparam CRED_FIELD_W = 2 * PAL_CRED_ENTRY_W;
  localparam CARRY_W = PAL_CELL_BITS - PAL_SLOT_BITS;
  localparam LAST_BEAT_BYTE = (PAL_FLIT_BEATS - 1) * PAL_BEAT_BYTES;
  localparam CRED_LSB = 8 * (PAL_CRED_BYTE - LAST_BEAT_BYTE);
  localparam TAIL_BYTES = PAL_CRC0_BYTE - LAST_BEAT_BYTE;
  localparam CRC0_LSB = 8 * TAIL_BYTES;

  // Only bytes 12 to 123 of a cell pair can reach a beat, because every beat
  // starts one header length ahead of a slot boundary
  localparam PAIR_LSB = PAL_SLOT_BITS - HEADER_BITS;
  localparam THIS_W = PAL_CELL_BITS - HEADER_BITS;
  localparam PAIR_W = THIS_W + PAL_CELL_BITS - PAIR_LSB;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [PAL_LK_W-1:0] lk_state;
  input wire lk_tx_en;
  input wire phy_link_up;
  input wire [PAL_CELL_BITS-1:0] adm_rd_data;
  input wire [PAL_SEQ_W-1:0] co_ack_seq;
  input wire co_nak;
  input wire [PAL_CRED_ENTRY_W-1:0] co_cred0;
  input wire [PAL_CRED_ENTRY_W-1:0] co_cred1;
  input wire tag_valid;
  input wire tag_read;
  input wire tag_beat;
  input wire [INDEX_W-1:0] tag_index;
  input wire [START_W-1:0] tag_start;
  input wire tag_use_carry;
  input wire tag_capture;
  input wire [WORDS-1:0] tag_words;
  input wire [KIND_W-1:0] tag_kind;
  input wire [PAL_SEQ_W-1:0] tag_seq;
  input wire [PAL_CLASS_W-1:0] tag_type;
  input wire [PAL_SLOT_W-1:0] tag_slots;
  input wire [PAL_EOP_W-1:0] tag_eop;
  input wire [PAL_TAG_W-1:0] tag_echo;
  input wire tag_active;
  input wire tag_ahead;
  input wire hold_go;
  output wire hold_wait;
  output wire hold_empty;
  output wire beat_busy;
  output wire wire_busy;
  output wire fields_busy;
  output reg phy_tx_valid;
  output reg phy_tx_flit_start;
  output reg [PAL_DATA_W-1:0] phy_tx_data;
  output reg pk_fields_take;
  output reg pk_flit_sent;
  output reg pk_nak_sent;

  // Previous cell and carry slots
  reg [PAL_CELL_BITS-1:PAIR_LSB] prev_cell;
  reg [CARRY_W-1:0] carry_data;

  // Shift the cell pair by the start offset
  wire [PAL_CELL_BITS-1:0] this_cell = tag_read ? adm_rd_data : {PAL_CELL_BITS{1'b0}};
  wire [PAL_CELL_BITS-1:PAIR_LSB] last_cell = tag_use_carry ?
      {carry_data, {HEADER_BITS{1'b0}}} : prev_cell;
  wire [PAIR_W-1:0] pair = {this_cell[THIS_W-1:0], last_cell};
  reg [PAL_DATA_W-1:0] shifted;
  reg [PAL_DATA_W-1:0] aligned;
  integer w;

  always @* begin
    case (tag_start)
      2'd0: shifted = pair[3*PAL_SLOT_BITS+:PAL_DATA_W];
      2'd1: shifted = pair[0+:PAL_DATA_W];
      2'd2: shifted = pair[PAL_SLOT_BITS+:PAL_DATA_W];
      default: shifted = pair[2*PAL_SLOT_BITS+:PAL_DATA_W];
    endcase

    // Mask words outside the payload
    for (w = 0; w < WORDS; w = w + 1) begin
      aligned[WORD_BITS*w+:WORD_BITS] = shifted[WORD_BITS*w+:WORD_BITS] & {WORD_BITS{tag_words[w]}};
    end
  end

  // Keep the cell for the next beat
  always @(posedge clk) begin
    if (tag_valid) prev_cell <= this_cell[PAL_CELL_BITS-1:PAIR_LSB];
    if (tag_valid && tag_capture) carry_data <= this_cell[PAL_CELL_BITS-1:PAL_SLOT_BITS];
  end

  // Replayed flit fetched ahead during a retrain, kept as four aligned beats
  // with beat 0 at the bottom
  reg [HOLD_CNT_W-1:0] hold_count;
  reg hold_sending;
  reg [HOLD_BITS-1:0] hold_beats;
  reg [PAL_SEQ_W-1:0] hold_seq;
  reg [PAL_CLASS_W-1:0] hold_type;
  reg [PAL_SLOT_W-1:0] hold_slots;
  reg [PAL_EOP_W-1:0] hold_eop;

  wire hold_store;
  wire hold_out = hold_go || hold_sending;
  wire [INDEX_W-1:0] hold_index = {INDEX_W{1'b0}} - hold_count[INDEX_W-1:0];

  assign hold_wait  = hold_count == HOLD_FULL && !hold_sending;
  assign hold_empty = hold_count == {HOLD_CNT_W{1'b0}} && !hold_sending;

  // Hold control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count <= {HOLD_CNT_W{1'b0}};
      hold_sending <= 1'b0;
      hold_seq <= {PAL_SEQ_W{1'b0}};
      hold_type <= {PAL_CLASS_W{1'b0}};
      hold_slots <= {PAL_SLOT_W{1'b0}};
      hold_eop <= {PAL_EOP_W{1'b0}};
    end else if (clear) begin
      hold_count   <= {HOLD_CNT_W{1'b0}};
      hold_sending <= 1'b0;
    end else begin
      if (hold_store) hold_count <= hold_count + HOLD_ONE;
      else if (hold_out) hold_count <= hold_count - HOLD_ONE;
      hold_sending <= hold_out && hold_count != HOLD_ONE;
      if (hold_store && tag_index == BEAT_HEADER) begin
        hold_seq   <= tag_seq;
        hold_type  <= tag_type;
        hold_slots <= tag_slots;
        hold_eop   <= tag_eop;
      end
    end
  end

  // Shift a beat in at the top as it arrives, and out at the bottom as it goes
  always @(posedge clk) begin
    if (hold_store || hold_out) hold_beats <= {aligned, hold_beats[HOLD_BITS-1:PAL_DATA_W]};
  end

  // Decide at beat 0 whether the flit goes on the wire. The scheduler starts
  // a held flit only where a data flit may start, so it needs no check here.
  wire kind_data = tag_kind == KIND_NEW || tag_kind == KIND_REPLAY;
  wire start_allowed = phy_link_up && (kind_data ? lk_tx_en :
      (tag_kind == KIND_NORMAL) ? (lk_tx_en && lk_state == PAL_LK_ACTIVE) :
      (lk_state == PAL_LK_INIT || lk_state == PAL_LK_ACTIVE));

  // A flit fetched ahead that reaches this stage with the link already open
  // goes straight on, because waiting for the whole flit would take longer
  reg ahead_direct;
  wire tag_direct = tag_ahead && (ahead_direct || (tag_index == BEAT_HEADER && start_allowed));
  wire tag_sent = tag_valid && tag_beat && (!tag_ahead || tag_direct);
  assign hold_store = tag_valid && tag_beat && tag_ahead && !tag_direct;
  wire first_beat = tag_sent && tag_index == BEAT_HEADER;
  reg live;
  wire beat_go = hold_go || ((tag_sent || hold_sending) &&
      (first_beat ? start_allowed : (live && phy_link_up)));

  // Held beats enter the beat stream while no tag arrives
  wire in_valid = tag_sent || hold_out;
  wire [INDEX_W-1:0] in_index = hold_out ? hold_index : tag_index;
  wire [PAL_DATA_W-1:0] in_data = hold_out ? hold_beats[PAL_DATA_W-1:0] : aligned;

  // Aligned beat stage
  reg s1_valid;
  reg [INDEX_W-1:0] s1_index;
  reg [PAL_DATA_W-1:0] s1_data;
  reg [KIND_W-1:0] s1_kind;
  reg [PAL_SEQ_W-1:0] s1_seq;
  reg [PAL_CLASS_W-1:0] s1_type;
  reg [PAL_SLOT_W-1:0] s1_slots;
  reg [PAL_EOP_W-1:0] s1_eop;
  reg [PAL_TAG_W-1:0] s1_echo;
  reg s1_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      ahead_direct <= 1'b0;
      s1_valid <= 1'b0;
      s1_index <= {INDEX_W{1'b0}};
      s1_kind <= {KIND_W{1'b0}};
      s1_seq <= {PAL_SEQ_W{1'b0}};
      s1_type <= {PAL_CLASS_W{1'b0}};
      s1_slots <= {PAL_SLOT_W{1'b0}};
      s1_eop <= {PAL_EOP_W{1'b0}};
      s1_echo <= {PAL_TAG_W{1'b0}};
      s1_active <= 1'b0;
      pk_fields_take <= 1'b0;
    end else if (clear) begin
      live <= 1'b0;
      ahead_direct <= 1'b0;
      s1_valid <= 1'b0;
      pk_fields_take <= 1'b0;
    end else begin
      if (tag_valid && tag_beat && tag_ahead) ahead_direct <= tag_direct && tag_index != BEAT_LAST;
      s1_valid <= beat_go;
      pk_fields_take <= first_beat && start_allowed && tag_kind != KIND_INIT;
      if (hold_go) pk_fields_take <= 1'b1;
      if (in_valid) begin
        s1_index <= in_index;
        live <= beat_go && in_index != BEAT_LAST;
      end
      if (first_beat) begin
        s1_kind <= tag_kind;
        s1_seq <= tag_seq;
        s1_type <= tag_type;
        s1_slots <= tag_slots;
        s1_eop <= tag_eop;
        s1_echo <= tag_echo;
        s1_active <= tag_active;
      end else if (hold_go) begin
        s1_kind  <= KIND_REPLAY;
        s1_seq   <= hold_seq;
        s1_type  <= hold_type;
        s1_slots <= hold_slots;
        s1_eop   <= hold_eop;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) s1_data <= in_data;
  end

  // Bind ack, NAK and credit fields as the header leaves
  wire s1_init = s1_kind == KIND_INIT;
  wire header_nak = s1_init ? 1'b0 : co_nak;
  wire [PAL_SEQ_W-1:0] header_ack = s1_init ? s1_echo : co_ack_seq;
  wire [HEADER_BITS-1:0] header = {s1_eop, s1_slots, s1_type, header_nak, header_ack, s1_seq};
  reg [CRED_FIELD_W-1:0] credit_field;
  reg nak_q;
  reg [CRC_W-1:0] crc_part;
  reg [CRC_W-1:0] crc0;
  reg [PAL_DATA_W-1:0] patched;

  always @* begin
    patched = s1_data;
    if (s1_index == BEAT_HEADER) patched[8*PAL_HDR_BYTE+:HEADER_BITS] = header;
    if (s1_index == BEAT_LAST) patched[CRED_LSB+:CRED_FIELD_W] = credit_field;
  end

  // CRC slices per beat
  wire [CRC_W-1:0] slice_in = (s1_index == BEAT_CRC0) ? crc_part : PAL_CRC_PRESET;
  wire [CRC_W-1:0] slice_out;
  wire [CRC_W-1:0] tail_out;

  pal_crc32_slice #(
      .BYTES(PAL_BEAT_BYTES)
  ) u_slice (
      .crc_in(slice_in),
      .data(patched),
      .crc_out(slice_out)
  );

  pal_crc32_slice #(
      .BYTES(TAIL_BYTES)
  ) u_tail (
      .crc_in(crc_part),
      .data(patched[CRC0_LSB-1:0]),
      .crc_out(tail_out)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_field <= {CRED_FIELD_W{1'b0}};
      nak_q <= 1'b0;
      crc_part <= {CRC_W{1'b0}};
      crc0 <= {CRC_W{1'b0}};
    end else if (s1_valid) begin
      case (s1_index)
        BEAT_HEADER: begin
          crc_part <= slice_out;
          nak_q <= header_nak;
          credit_field <= s1_init ? {{(CRED_FIELD_W - 1) {1'b0}}, s1_active} : {co_cred1, co_cred0};
        end
        BEAT_CRC0: crc0 <= ~slice_out;
        BEAT_CRC1: crc_part <= slice_out;
        default:   ;
      endcase
    end
  end

  // PHY output
  reg fields_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_tx_valid <= 1'b0;
      phy_tx_flit_start <= 1'b0;
      fields_start <= 1'b0;
      pk_flit_sent <= 1'b0;
      pk_nak_sent <= 1'b0;
    end else begin
      phy_tx_valid <= s1_valid && phy_link_up && !clear;
      phy_tx_flit_start <= s1_valid && phy_link_up && !clear && s1_index == BEAT_HEADER;
      fields_start <= pk_fields_take && phy_link_up && !clear;
      pk_flit_sent <= s1_valid && phy_link_up && !clear && s1_index == BEAT_LAST;
      pk_nak_sent <= s1_valid && phy_link_up && !clear && s1_index == BEAT_LAST && nak_q;
    end
  end

  // Put both CRCs on the last beat
  always @(posedge clk) begin
    if (s1_index == BEAT_LAST) phy_tx_data <= {~tail_out, crc0, patched[CRC0_LSB-1:0]};
    else phy_tx_data <= patched;
  end

  assign beat_busy = s1_valid;
  assign wire_busy = live || s1_valid;

  // Fields bound and not yet taken, until the edge that ends the header beat
  assign fields_busy = pk_fields_take || fields_start;

endmodule
