// Traffic manager port output

module pal_tm_out_port (
    clk,
    rst_n,
    issue,
    ret_valid,
    ret_data,
    ret_eop,
    ret_code,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    room,
    low,
    choose,
    ev_last,
    ev_bytes
);

  `include "pal_tm_params.vh"
  `include "pal_tm_cell.vh"

  localparam DATA_W = PAL_TM_DATA_W;
  localparam BEAT_W = PAL_TM_PORT_DATA_W;
  localparam KEEP_W = PAL_TM_PORT_KEEP_W;
  localparam BEATS_W = PAL_TM_CELL_BEAT_W;
  localparam CODE_W = PAL_TM_SIDE_BYTES_W;
  localparam DEPTH = PAL_TM_OUT_CELLS;
  localparam ADDR_W = PAL_TM_OUT_ADDR_W;
  localparam LOW_W = BEATS_W + ADDR_W + 1;

  localparam [ADDR_W:0] COUNT_ONE = 1;
  localparam integer DEPTH_INT = DEPTH;
  localparam [ADDR_W:0] FULL = DEPTH_INT[ADDR_W:0];
  localparam [ADDR_W:0] CHOOSE_LIMIT = FULL - COUNT_ONE;
  localparam integer LOW_INT = PAL_TM_OUT_LOW_BEATS;
  localparam [LOW_W-1:0] LOW_BEATS = LOW_INT[LOW_W-1:0];
  localparam [BEATS_W-1:0] LAST_BEAT = {BEATS_W{1'b1}};
  localparam [BEATS_W-1:0] BEAT_ONE = 1;
  localparam [ADDR_W-1:0] ADDR_ONE = 1;

  input wire clk;
  input wire rst_n;

  // Read granted to this port, and its return
  input wire issue;
  input wire ret_valid;
  input wire [DATA_W-1:0] ret_data;
  input wire ret_eop;
  input wire [CODE_W-1:0] ret_code;

  // Stream to the MAC
  output reg m_axis_tvalid;
  input wire m_axis_tready;
  output reg [BEAT_W-1:0] m_axis_tdata;
  output reg [KEEP_W-1:0] m_axis_tkeep;
  output reg m_axis_tlast;

  // Flags to the read engine and scheduler
  output reg room;
  output reg low;
  output reg choose;

  // Sent beats
  output reg ev_last;
  output reg [3:0] ev_bytes;

  // Cell FIFO
  reg [DATA_W-1:0] cell_data[0:DEPTH-1];
  reg [DEPTH-1:0] cell_eop;
  reg [CODE_W-1:0] cell_code[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr;
  reg [ADDR_W-1:0] rd_ptr;
  reg [ADDR_W:0] count;
  reg [BEATS_W-1:0] beat;
  reg in_packet;
  reg in_flight;

  // Head cell and its current beat
  wire head_valid;
  wire head_eop;
  wire [CODE_W-1:0] head_code;
  wire [BEATS_W-1:0] head_last_beat;
  wire beat_is_last;
  wire start_ok;
  wire load;
  wire pop;

  assign head_valid = (count != {(ADDR_W + 1) {1'b0}});
  assign head_eop = cell_eop[rd_ptr];
  assign head_code = cell_code[rd_ptr];
  assign head_last_beat = head_eop ? head_code[CODE_W-1:CODE_W-BEATS_W] : LAST_BEAT;
  assign beat_is_last = (beat == head_last_beat);

  // Start a packet only when it cannot run dry, given the read engine's delay
  assign start_ok = head_eop || (count > COUNT_ONE) || in_flight || issue;

  assign load = head_valid && (in_packet || start_ok) && (!m_axis_tvalid || m_axis_tready);
  assign pop = load && beat_is_last;

  // Keep of a packet's last beat, from its byte count
  reg [KEEP_W-1:0] last_keep;
  integer k;
  always @(*) begin
    for (k = 0; k < KEEP_W; k = k + 1) last_keep[k] = (k <= head_code[BEATS_W-1:0]);
  end

  // Present the next beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
    end else if (load) begin
      m_axis_tvalid <= 1'b1;
    end else if (m_axis_tready) begin
      m_axis_tvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      m_axis_tdata <= cell_data[rd_ptr][beat*BEAT_W+:BEAT_W];
      m_axis_tkeep <= (head_eop && beat_is_last) ? last_keep : {KEEP_W{1'b1}};
      m_axis_tlast <= head_eop && beat_is_last;
    end
  end

  // Fill the FIFO from the returns
  always @(posedge clk) begin
    if (ret_valid) begin
      cell_data[wr_ptr] <= ret_data;
      cell_code[wr_ptr] <= ret_code;
    end
  end

  wire [ADDR_W:0] count_next;
  wire in_flight_next;
  assign count_next = count + {{ADDR_W{1'b0}}, ret_valid} - {{ADDR_W{1'b0}}, pop};
  assign in_flight_next = issue || (in_flight && !ret_valid);

  // Beats held after this cycle, counting eight for every cell behind the head
  wire in_packet_next;
  wire [BEATS_W-1:0] beat_next;
  wire [LOW_W-1:0] held_next;
  assign in_packet_next = load ? !(head_eop && beat_is_last) : in_packet;
  assign beat_next = load ? (beat_is_last ? {BEATS_W{1'b0}} : beat + BEAT_ONE) : beat;
  assign held_next = {count_next, {BEATS_W{1'b0}}} - {{(ADDR_W + 1) {1'b0}}, beat_next};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_eop <= {DEPTH{1'b0}};
      wr_ptr <= {ADDR_W{1'b0}};
      rd_ptr <= {ADDR_W{1'b0}};
      count <= {(ADDR_W + 1) {1'b0}};
      beat <= {BEATS_W{1'b0}};
      in_packet <= 1'b0;
      in_flight <= 1'b0;
      room <= 1'b0;
      low <= 1'b0;
      choose <= 1'b0;
    end else begin
      if (ret_valid) begin
        cell_eop[wr_ptr] <= ret_eop;
        wr_ptr <= wr_ptr + ADDR_ONE;
      end
      if (pop) rd_ptr <= rd_ptr + ADDR_ONE;
      beat <= beat_next;
      in_packet <= in_packet_next;
      count <= count_next;
      in_flight <= in_flight_next;
      room <= (count_next + {{ADDR_W{1'b0}}, in_flight_next}) < FULL;
      choose <= count_next < CHOOSE_LIMIT;
      low <= in_packet_next && (held_next < LOW_BEATS);
    end
  end

  // Count sent beats
  reg [3:0] sent_bytes;
  integer b;
  always @(*) begin
    sent_bytes = 4'd0;
    for (b = 0; b < KEEP_W; b = b + 1) sent_bytes = sent_bytes + {3'b000, m_axis_tkeep[b]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_last  <= 1'b0;
      ev_bytes <= 4'd0;
    end else begin
      ev_last  <= m_axis_tvalid && m_axis_tready && m_axis_tlast;
      ev_bytes <= (m_axis_tvalid && m_axis_tready) ? sent_bytes : 4'd0;
    end
  end

endmodule
