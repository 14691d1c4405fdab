// Receive beat capture and CRC

module pal_rxchk_beat (
    clk,
    rst_n,
    phy_rx_valid,
    phy_rx_flit_start,
    phy_rx_data,
    phy_link_up,
    rc_flit_done_s1,
    rc_flit_cut_s1,
    rc_flit_header,
    rc_flit_cred,
    rc_flit_crc_ok,
    rc_acc_payload
);

  `include "pal_params.vh"
  `include "pal_flit.vh"

  localparam HEADER_W = 8 * (PAL_SLOT0_BYTE - PAL_HDR_BYTE);
  localparam CRED_FIELD_W = 2 * PAL_CRED_ENTRY_W;

  input wire clk;
  input wire rst_n;

  input wire phy_rx_valid;
  input wire phy_rx_flit_start;
  input wire [PAL_DATA_W-1:0] phy_rx_data;
  input wire phy_link_up;

  output reg rc_flit_done_s1;
  output reg rc_flit_cut_s1;
  output wire [HEADER_W-1:0] rc_flit_header;
  output wire [CRED_FIELD_W-1:0] rc_flit_cred;
  output wire rc_flit_crc_ok;
  output reg [PAL_PAYLOAD_BITS-1:0] rc_acc_payload;

  localparam CRC_W = 32;
  localparam BEAT_W = 2;
  localparam [BEAT_W-1:0] BEAT_HEADER = 2'd0;
  localparam [BEAT_W-1:0] BEAT_CRC0 = 2'd1;
  localparam [BEAT_W-1:0] BEAT_CRC1 = 2'd2;
  localparam [BEAT_W-1:0] LAST_BEAT = 2'd3;
  localparam LAST_BEAT_BYTE = (PAL_FLIT_BEATS - 1) * PAL_BEAT_BYTES;
  localparam TAIL_LSB = (PAL_CRED_BYTE - LAST_BEAT_BYTE) * 8;
  localparam TAIL_W = PAL_DATA_W - TAIL_LSB;
  localparam CRC0_LSB = (PAL_CRC0_BYTE - PAL_CRED_BYTE) * 8;
  localparam CRC1_LSB = (PAL_CRC1_BYTE - PAL_CRED_BYTE) * 8;
  localparam HEAD_W = PAL_SLOT0_BYTE * 8;
  localparam BEAT0_PAY_W = PAL_DATA_W - HEAD_W;
  localparam BEAT1_PAY_LSB = BEAT0_PAY_W;
  localparam BEAT2_PAY_LSB = BEAT1_PAY_LSB + PAL_DATA_W;
  localparam BEAT3_PAY_LSB = BEAT2_PAY_LSB + PAL_DATA_W;
  localparam BEAT3_PAY_W = PAL_PAYLOAD_BITS - BEAT3_PAY_LSB;
  localparam LAST_CRC_BYTES = PAL_CRC0_BYTE - LAST_BEAT_BYTE;

  // Beat framing
  reg               in_flit_q;
  reg  [BEAT_W-1:0] beat_idx_q;

  wire              beat = phy_rx_valid & phy_link_up;
  wire              beat_start = beat & phy_rx_flit_start;
  wire              beat_cont = beat & ~phy_rx_flit_start & in_flit_q;
  wire              beat_take = beat_start | beat_cont;
  wire [BEAT_W-1:0] beat_idx = beat_start ? {BEAT_W{1'b0}} : beat_idx_q;
  wire              beat_last = beat_cont & (beat_idx_q == LAST_BEAT);
  wire              flit_cut = in_flit_q & ~beat_cont;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flit_q  <= 1'b0;
      beat_idx_q <= {BEAT_W{1'b0}};
    end else if (beat_start) begin
      in_flit_q  <= 1'b1;
      beat_idx_q <= BEAT_CRC0;
    end else if (beat_cont) begin
      in_flit_q  <= ~beat_last;
      beat_idx_q <= beat_idx_q + 1'b1;
    end else begin
      in_flit_q <= 1'b0;
    end
  end

  // Flit events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_flit_done_s1 <= 1'b0;
      rc_flit_cut_s1  <= 1'b0;
    end else begin
      rc_flit_done_s1 <= beat_last | flit_cut;
      rc_flit_cut_s1  <= flit_cut;
    end
  end

  // Per-beat CRC slices
  reg  [CRC_W-1:0] crc_run_q;
  reg  [CRC_W-1:0] crc0_q;
  reg  [CRC_W-1:0] crc1_q;
  wire [CRC_W-1:0] crc_beat_in = (beat_idx == BEAT_CRC0) ? crc_run_q : PAL_CRC_PRESET;
  wire [CRC_W-1:0] crc_beat;
  wire [CRC_W-1:0] crc_last;

  pal_crc32_slice #(
      .BYTES(PAL_BEAT_BYTES)
  ) u_crc_beat (
      .crc_in (crc_beat_in),
      .data   (phy_rx_data),
      .crc_out(crc_beat)
  );

  pal_crc32_slice #(
      .BYTES(LAST_CRC_BYTES)
  ) u_crc_last (
      .crc_in (crc_run_q),
      .data   (phy_rx_data[8*LAST_CRC_BYTES-1:0]),
      .crc_out(crc_last)
  );

  always @(posedge clk) begin
    if (beat_take) begin
      case (beat_idx)
        BEAT_HEADER: crc_run_q <= crc_beat;
        BEAT_CRC0: crc0_q <= crc_beat;
        BEAT_CRC1: crc_run_q <= crc_beat;
        default: crc1_q <= crc_last;
      endcase
    end
  end

  // Hold beats 0, 1 and the tail
  reg [PAL_DATA_W-1:0] beat0_q;
  reg [PAL_DATA_W-1:0] beat1_q;
  reg [    TAIL_W-1:0] tail_q;

  always @(posedge clk) begin
    if (beat_take && beat_idx == BEAT_HEADER) beat0_q <= phy_rx_data;
    if (beat_take && beat_idx == BEAT_CRC0) beat1_q <= phy_rx_data;
    if (beat_take && beat_idx == LAST_BEAT) tail_q <= phy_rx_data[PAL_DATA_W-1:TAIL_LSB];
  end

  // Assemble the payload. Beats 2 and 3 go straight to the output, because
  // the next flit cannot overwrite them before this one is accepted.
  always @(posedge clk) begin
    if (beat_take && beat_idx == BEAT_CRC1) begin
      rc_acc_payload[BEAT2_PAY_LSB+:PAL_DATA_W] <= phy_rx_data;
    end
    if (beat_take && beat_idx == LAST_BEAT) begin
      rc_acc_payload[BEAT3_PAY_LSB+:BEAT3_PAY_W] <= phy_rx_data[BEAT3_PAY_W-1:0];
      rc_acc_payload[BEAT1_PAY_LSB+:PAL_DATA_W] <= beat1_q;
      rc_acc_payload[0+:BEAT0_PAY_W] <= beat0_q[PAL_DATA_W-1:HEAD_W];
    end
  end

  // Compare CRCs
  assign rc_flit_header = beat0_q[8*PAL_HDR_BYTE+:HEADER_W];
  assign rc_flit_cred = tail_q[CRED_FIELD_W-1:0];
  assign rc_flit_crc_ok = (~crc0_q == tail_q[CRC0_LSB+:CRC_W]) & (~crc1_q == tail_q[CRC1_LSB+:CRC_W]);

endmodule
