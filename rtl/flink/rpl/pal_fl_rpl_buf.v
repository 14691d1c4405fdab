// Replay buffer banks and beat stream

module pal_fl_rpl_buf (
    clk,
    rst_n,
    rb_new_slot,
    ft_new_share,
    ft_beat_valid,
    ft_beat_idx,
    rb_beat_slot,
    ft_beat_data,
    rb_new_take,
    rb_take,
    rb_take_slot,
    rb_share_ren,
    rb_share_raddr,
    rb_share_rdata,
    fr_beat_valid,
    fr_beat_idx,
    fr_beat_data
);

  parameter IDX_W = 7;
  parameter DATA_W = 512;
  parameter SHARE_W = 96;

  `include "pal_fl_params.vh"

  localparam FLITS = 1 << IDX_W;
  localparam ROW_W = IDX_W + 1;
  localparam ROWS = 2 * FLITS;
  localparam [PAL_FL_BEAT_W-1:0] BEAT_FIRST = 2'd0;
  localparam [PAL_FL_BEAT_W-1:0] BEAT_LAST = 2'd3;

  input wire clk;
  input wire rst_n;

  // New flits from the transmit interface
  input wire [IDX_W-1:0] rb_new_slot;
  input wire [SHARE_W-1:0] ft_new_share;
  input wire ft_beat_valid;
  input wire [PAL_FL_BEAT_W-1:0] ft_beat_idx;
  input wire [IDX_W-1:0] rb_beat_slot;
  input wire [DATA_W-1:0] ft_beat_data;
  input wire rb_new_take;

  // Replay take and share lookup
  input wire rb_take;
  input wire [IDX_W-1:0] rb_take_slot;
  input wire rb_share_ren;
  input wire [IDX_W-1:0] rb_share_raddr;
  output wire [SHARE_W-1:0] rb_share_rdata;

  // Replayed beats
  output reg fr_beat_valid;
  output reg [PAL_FL_BEAT_W-1:0] fr_beat_idx;
  output wire [DATA_W-1:0] fr_beat_data;

  // Replay read stream. A flit taken before or with a flush still leaves whole.
  reg rs_busy_q;
  reg [PAL_FL_BEAT_W-1:0] rs_beat_q;
  reg [IDX_W-1:0] rs_slot_q;
  reg rd_bank_s1;

  wire rd_en;
  wire [PAL_FL_BEAT_W-1:0] rd_beat;
  wire [IDX_W-1:0] rd_slot;
  wire [ROW_W-1:0] rd_row;
  wire [ROW_W-1:0] wr_row;
  wire [2*DATA_W-1:0] bank_rdata;

  // Read beat b of the taken flit in the b-th cycle from the take
  assign rd_en   = rb_take || rs_busy_q;
  assign rd_beat = rb_take ? BEAT_FIRST : rs_beat_q;
  assign rd_slot = rb_take ? rb_take_slot : rs_slot_q;
  assign rd_row  = {rd_slot, rd_beat[1]};
  assign wr_row  = {rb_beat_slot, ft_beat_idx[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_busy_q <= 1'b0;
      rs_beat_q <= BEAT_FIRST;
      rs_slot_q <= {IDX_W{1'b0}};
      rd_bank_s1 <= 1'b0;
      fr_beat_valid <= 1'b0;
      fr_beat_idx <= BEAT_FIRST;
    end else begin
      fr_beat_valid <= rd_en;
      if (rd_en) begin
        rd_bank_s1  <= rd_beat[0];
        fr_beat_idx <= rd_beat;
      end
      if (rb_take) begin
        rs_busy_q <= 1'b1;
        rs_beat_q <= BEAT_FIRST + 1'b1;
        rs_slot_q <= rb_take_slot;
      end else if (rs_busy_q) begin
        rs_busy_q <= rs_beat_q != BEAT_LAST;
        rs_beat_q <= rs_beat_q + 1'b1;
      end
    end
  end

  // Two banks, beats 0 and 2 in bank 0 and beats 1 and 3 in bank 1. The
  // boundaries are four cycles apart, so a bank never sees a read and a
  // write in one cycle.
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire wr_here;
      wire rd_here;
      assign wr_here = ft_beat_valid && (ft_beat_idx[0] == b[0]);
      assign rd_here = rd_en && (rd_beat[0] == b[0]);

      pal_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (DATA_W),
          .ADDR_W(ROW_W)
      ) u_bank (
          .clk  (clk),
          .ce   (wr_here || rd_here),
          .we   (wr_here),
          .addr (wr_here ? wr_row : rd_row),
          .wdata(ft_beat_data),
          .rdata(bank_rdata[b*DATA_W+:DATA_W])
      );
    end
  endgenerate

  assign fr_beat_data = rd_bank_s1 ? bank_rdata[DATA_W+:DATA_W] : bank_rdata[0+:DATA_W];

  // Payload shares beside the banks
  pal_ram_1r1w #(
      .DEPTH (FLITS),
      .WIDTH (SHARE_W),
      .ADDR_W(IDX_W)
  ) u_share (
      .clk  (clk),
      .ren  (rb_share_ren),
      .raddr(rb_share_raddr),
      .rdata(rb_share_rdata),
      .wen  (rb_new_take),
      .waddr(rb_new_slot),
      .wdata(ft_new_share)
  );

endmodule
