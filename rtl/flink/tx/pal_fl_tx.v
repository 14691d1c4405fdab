// Flit link transmit interface

module pal_fl_tx (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    fk_active,
    fk_flush,
    fk_window,
    fr_unacked,
    fe_new_take,
    ft_new_valid,
    ft_new_seq,
    ft_new_share,
    ft_beat_valid,
    ft_beat_idx,
    ft_beat_seq,
    ft_beat_data,
    ft_buffered,
    ft_ev_framing
);

  `include "pal_fl_params.vh"
  `include "pal_fl_flit.vh"
  `include "pal_crc32.vh"

  localparam SLOTS = 2;
  localparam SLOT_W = 1;
  localparam CNT_W = 2;
  localparam ADDR_W = SLOT_W + PAL_FL_BEAT_W;
  localparam BUF_DEPTH = SLOTS * PAL_FL_BEATS;
  localparam CRC_W = 32;
  localparam PAR_W = PAL_FL_SHARE_W - CRC_W;
  localparam LAST_BYTES = PAL_FL_B3_PAYLOAD_BITS / 8;
  localparam PAD_W = PAL_FL_DATA_W - PAL_FL_B3_PAYLOAD_BITS;

  input wire clk;
  input wire rst_n;

  // Upper layer
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [PAL_FL_DATA_W-1:0] s_axis_tdata;
  input wire s_axis_tlast;

  // Link control, replay and encoder
  input wire fk_active;
  input wire fk_flush;
  input wire [PAL_FL_WINDOW_W-1:0] fk_window;
  input wire [PAL_FL_WINDOW_W-1:0] fr_unacked;
  input wire fe_new_take;

  // Head of the input buffer
  output wire ft_new_valid;
  output wire [PAL_FL_SEQ_W-1:0] ft_new_seq;
  output reg [PAL_FL_SHARE_W-1:0] ft_new_share;

  // Beats of the taken flit
  output wire ft_beat_valid;
  output wire [PAL_FL_BEAT_W-1:0] ft_beat_idx;
  output wire [PAL_FL_SEQ_W-1:0] ft_beat_seq;
  output wire [PAL_FL_DATA_W-1:0] ft_beat_data;

  // Flush count and events
  output wire [CNT_W-1:0] ft_buffered;
  output wire ft_ev_framing;

  wire tc_wr_en;
  wire [ADDR_W-1:0] tc_wr_addr;
  wire tc_wr_first;
  wire tc_wr_last;
  wire tc_done;
  wire [SLOT_W-1:0] tc_done_slot;
  wire [SLOT_W-1:0] tc_head_nxt;
  wire tc_rd_en;
  wire [ADDR_W-1:0] tc_rd_addr;

  pal_fl_tx_ctl #(
      .SEQ_W(PAL_FL_SEQ_W)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .fk_active(fk_active),
      .fk_flush(fk_flush),
      .fk_window(fk_window),
      .fr_unacked(fr_unacked),
      .fe_new_take(fe_new_take),
      .ft_new_valid(ft_new_valid),
      .ft_new_seq(ft_new_seq),
      .ft_beat_valid(ft_beat_valid),
      .ft_beat_idx(ft_beat_idx),
      .ft_beat_seq(ft_beat_seq),
      .ft_buffered(ft_buffered),
      .ft_ev_framing(ft_ev_framing),
      .tc_wr_en(tc_wr_en),
      .tc_wr_addr(tc_wr_addr),
      .tc_wr_first(tc_wr_first),
      .tc_wr_last(tc_wr_last),
      .tc_done(tc_done),
      .tc_done_slot(tc_done_slot),
      .tc_head_nxt(tc_head_nxt),
      .tc_rd_en(tc_rd_en),
      .tc_rd_addr(tc_rd_addr)
  );

  // Clear the link layer's bytes of beat 3 as it enters
  wire [PAL_FL_DATA_W-1:0] in_data;
  assign in_data = tc_wr_last ? {{PAD_W{1'b0}}, s_axis_tdata[PAL_FL_B3_PAYLOAD_BITS-1:0]} :
      s_axis_tdata;

  // Input buffer, two flits of four beats
  pal_ram_1r1w #(
      .DEPTH (BUF_DEPTH),
      .WIDTH (PAL_FL_DATA_W),
      .ADDR_W(ADDR_W)
  ) u_buf (
      .clk  (clk),
      .ren  (tc_rd_en),
      .raddr(tc_rd_addr),
      .rdata(ft_beat_data),
      .wen  (tc_wr_en),
      .waddr(tc_wr_addr),
      .wdata(in_data)
  );

  // Payload share, accumulated beat by beat
  reg [CRC_W-1:0] crc_q;
  reg [PAR_W-1:0] par_q;
  wire [CRC_W-1:0] crc_base;
  wire [PAR_W-1:0] par_base;
  wire [CRC_W-1:0] crc_full;
  wire [CRC_W-1:0] crc_tail;
  wire [CRC_W-1:0] crc_nxt;
  wire [PAR_W-1:0] par_nxt;
  wire [PAL_FL_SHARE_W-1:0] share_new;

  assign crc_base = tc_wr_first ? PAL_CRC_PRESET : crc_q;
  assign par_base = tc_wr_first ? {PAR_W{1'b0}} : par_q;

  pal_crc32_slice #(
      .BYTES(PAL_FL_BEAT_BYTES)
  ) u_crc_full (
      .crc_in (crc_base),
      .data   (s_axis_tdata),
      .crc_out(crc_full)
  );

  pal_crc32_slice #(
      .BYTES(LAST_BYTES)
  ) u_crc_tail (
      .crc_in (crc_base),
      .data   (s_axis_tdata[PAL_FL_B3_PAYLOAD_BITS-1:0]),
      .crc_out(crc_tail)
  );

  pal_fl_par_slice u_par (
      .par_in (par_base),
      .data   (in_data),
      .par_out(par_nxt)
  );

  assign crc_nxt   = tc_wr_last ? crc_tail : crc_full;
  assign share_new = {par_nxt, crc_nxt};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= PAL_CRC_PRESET;
      par_q <= {PAR_W{1'b0}};
    end else if (tc_wr_en) begin
      crc_q <= crc_nxt;
      par_q <= par_nxt;
    end
  end

  // Keep each whole flit's share in its slot
  reg [PAL_FL_SHARE_W-1:0] slot_share_q[0:SLOTS-1];
  reg [PAL_FL_SHARE_W-1:0] head_share_nxt;
  integer s;

  always @(*) begin
    head_share_nxt = slot_share_q[tc_head_nxt];
    if (tc_done && (tc_done_slot == tc_head_nxt)) head_share_nxt = share_new;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) slot_share_q[s] <= {PAL_FL_SHARE_W{1'b0}};
      ft_new_share <= {PAL_FL_SHARE_W{1'b0}};
    end else begin
      if (tc_done) slot_share_q[tc_done_slot] <= share_new;
      ft_new_share <= head_share_nxt;
    end
  end

endmodule
