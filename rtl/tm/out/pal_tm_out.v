// Traffic manager port outputs

module pal_tm_out (
    clk,
    rst_n,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    tb_rd0_valid,
    tb_rd0_data,
    tb_rd0_side,
    tb_rd0_tag,
    tb_rd1_valid,
    tb_rd1_data,
    tb_rd1_side,
    tb_rd1_tag,
    ts_rd0_valid,
    ts_rd0_tag,
    ts_rd1_valid,
    ts_rd1_tag,
    to_room,
    to_low,
    to_choose,
    to_ev_last,
    to_ev_bytes
);

  `include "pal_tm_params.vh"
  `include "pal_tm_cell.vh"

  localparam PORTS = PAL_TM_PORTS;
  localparam PORT_W = PAL_TM_PORT_W;
  localparam DATA_W = PAL_TM_DATA_W;
  localparam BEAT_W = PAL_TM_PORT_DATA_W;
  localparam KEEP_W = PAL_TM_PORT_KEEP_W;
  localparam SIDE_W = PAL_TM_SIDE_W;
  localparam TAG_W = PAL_TM_TAG_W;
  localparam PORT_LSB = PAL_TM_TAG_QUEUE_LSB + PAL_TM_QUEUE_PORT_LSB;

  input wire clk;
  input wire rst_n;

  // Streams to the MACs
  output wire [PORTS-1:0] m_axis_tvalid;
  input wire [PORTS-1:0] m_axis_tready;
  output wire [PORTS*BEAT_W-1:0] m_axis_tdata;
  output wire [PORTS*KEEP_W-1:0] m_axis_tkeep;
  output wire [PORTS-1:0] m_axis_tlast;

  // Read returns
  input wire tb_rd0_valid;
  input wire [DATA_W-1:0] tb_rd0_data;
  input wire [SIDE_W-1:0] tb_rd0_side;
  input wire [TAG_W-1:0] tb_rd0_tag;
  input wire tb_rd1_valid;
  input wire [DATA_W-1:0] tb_rd1_data;
  input wire [SIDE_W-1:0] tb_rd1_side;
  input wire [TAG_W-1:0] tb_rd1_tag;

  // Reads issued
  input wire ts_rd0_valid;
  input wire [TAG_W-1:0] ts_rd0_tag;
  input wire ts_rd1_valid;
  input wire [TAG_W-1:0] ts_rd1_tag;

  output wire [PORTS-1:0] to_room;
  output wire [PORTS-1:0] to_low;
  output wire [PORTS-1:0] to_choose;
  output wire [PORTS-1:0] to_ev_last;
  output wire [PORTS*4-1:0] to_ev_bytes;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire hit0;
      wire hit1;
      wire issue;

      // Two returns of one cycle belong to two ports
      assign hit0 = tb_rd0_valid && (tb_rd0_tag[PORT_LSB+:PORT_W] == p[PORT_W-1:0]);
      assign hit1 = tb_rd1_valid && (tb_rd1_tag[PORT_LSB+:PORT_W] == p[PORT_W-1:0]);
      assign issue = (ts_rd0_valid && (ts_rd0_tag[PORT_LSB+:PORT_W] == p[PORT_W-1:0]))
          || (ts_rd1_valid && (ts_rd1_tag[PORT_LSB+:PORT_W] == p[PORT_W-1:0]));

      pal_tm_out_port u_port (
          .clk(clk),
          .rst_n(rst_n),
          .issue(issue),
          .ret_valid(hit0 || hit1),
          .ret_data(hit1 ? tb_rd1_data : tb_rd0_data),
          .ret_eop(hit1 ? tb_rd1_side[PAL_TM_SIDE_EOP_BIT] : tb_rd0_side[PAL_TM_SIDE_EOP_BIT]),
          .ret_code     (hit1 ? tb_rd1_side[PAL_TM_SIDE_BYTES_LSB+:PAL_TM_SIDE_BYTES_W]
              : tb_rd0_side[PAL_TM_SIDE_BYTES_LSB+:PAL_TM_SIDE_BYTES_W]),
          .m_axis_tvalid(m_axis_tvalid[p]),
          .m_axis_tready(m_axis_tready[p]),
          .m_axis_tdata(m_axis_tdata[p*BEAT_W+:BEAT_W]),
          .m_axis_tkeep(m_axis_tkeep[p*KEEP_W+:KEEP_W]),
          .m_axis_tlast(m_axis_tlast[p]),
          .room(to_room[p]),
          .low(to_low[p]),
          .choose(to_choose[p]),
          .ev_last(to_ev_last[p]),
          .ev_bytes(to_ev_bytes[p*4+:4])
      );
    end
  endgenerate

endmodule
