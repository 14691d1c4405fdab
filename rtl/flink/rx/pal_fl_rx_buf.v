// Receive buffer and delivery

module pal_fl_rx_buf (
    clk,
    rst_n,
    fk_flush,
    fd_beat_valid,
    fd_beat_idx,
    fd_beat_data,
    store,
    store_row,
    bypass,
    read_start,
    read_row,
    first_out,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tlast
);

  parameter ROW_W = 8;
  parameter DATA_W = 512;

  `include "pal_fl_params.vh"

  localparam ROWS = 1 << ROW_W;
  localparam BEATS = PAL_FL_BEATS;
  localparam BEAT_W = PAL_FL_BEAT_W;
  localparam [BEAT_W-1:0] BEAT_FIRST = 0;
  localparam [BEAT_W-1:0] BEAT_ONE = 1;
  localparam [BEAT_W-1:0] BEAT_LAST = {BEAT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire fk_flush;

  // Decoder beats and their flit's fate
  input wire fd_beat_valid;
  input wire [BEAT_W-1:0] fd_beat_idx;
  input wire [DATA_W-1:0] fd_beat_data;
  input wire store;
  input wire [ROW_W-1:0] store_row;
  input wire bypass;

  // Stored flit delivery
  input wire read_start;
  input wire [ROW_W-1:0] read_row;

  // First beat leaving
  output wire first_out;

  // Upper layer
  output wire m_axis_tvalid;
  output wire [DATA_W-1:0] m_axis_tdata;
  output wire m_axis_tlast;

  // Arriving flit
  reg flit_store;
  reg [ROW_W-1:0] flit_row;
  reg flit_late;

  // Arrived beat and its late copy
  reg beat_valid_s1;
  reg [BEAT_W-1:0] beat_idx_s1;
  reg beat_store_s1;
  reg [ROW_W-1:0] beat_row_s1;
  reg [DATA_W-1:0] beat_data_s1;
  reg beat_write_s2;
  reg [BEAT_W-1:0] beat_idx_s2;
  reg [ROW_W-1:0] beat_row_s2;
  reg [DATA_W-1:0] beat_data_s2;

  // Delivery fetch and output stages
  reg fetch_on;
  reg [BEAT_W-1:0] fetch_beat;
  reg fetch_bypass;
  reg [ROW_W-1:0] fetch_row;
  reg out_valid_s1;
  reg [BEAT_W-1:0] out_idx_s1;
  reg out_bypass_s1;

  // Upper-layer outputs
  reg m_valid_q;
  reg m_last_q;
  reg [DATA_W-1:0] m_data_q;

  wire first_beat;
  wire beat_store;
  wire [ROW_W-1:0] beat_row;
  wire late_now;
  wire write_s1;
  wire start;
  wire cancel;
  wire fetch_now;
  wire [BEAT_W-1:0] fetch_idx_now;
  wire fetch_bypass_now;
  wire [ROW_W-1:0] fetch_row_now;
  wire [BEATS-1:0] bank_read;
  wire [BEATS-1:0] bank_write_s1;
  wire [BEATS-1:0] bank_write_s2;
  wire [BEATS-1:0] bank_ce;
  wire [BEATS-1:0] bank_we;
  wire [BEATS*ROW_W-1:0] bank_addr;
  wire [BEATS*DATA_W-1:0] bank_wdata;
  wire [BEATS*DATA_W-1:0] bank_rdata;
  reg [DATA_W-1:0] read_data;

  // Latch the flit's fate
  assign first_beat = fd_beat_valid && (fd_beat_idx == BEAT_FIRST);
  assign beat_store = first_beat ? store : flit_store;
  assign beat_row   = first_beat ? store_row : flit_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_store <= 1'b0;
      flit_row   <= {ROW_W{1'b0}};
    end else if (first_beat) begin
      flit_store <= store;
      flit_row   <= store_row;
    end
  end

  // Register the arriving beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      beat_idx_s1   <= {BEAT_W{1'b0}};
      beat_store_s1 <= 1'b0;
      beat_row_s1   <= {ROW_W{1'b0}};
    end else begin
      beat_valid_s1 <= fd_beat_valid;
      beat_idx_s1   <= fd_beat_idx;
      beat_store_s1 <= fd_beat_valid && beat_store;
      beat_row_s1   <= beat_row;
    end
  end

  always @(posedge clk) begin
    if (fd_beat_valid) beat_data_s1 <= fd_beat_data;
  end

  // A delivery read of bank 0 takes the port in the cycle the first beat would
  // be written. The flit's writes then all move one cycle later, which keeps
  // them off the read's later banks and off the next flit's writes.
  assign late_now = (beat_idx_s1 == BEAT_FIRST) ? read_start : flit_late;
  assign write_s1 = beat_valid_s1 && beat_store_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flit_late <= 1'b0;
    else if (beat_valid_s1 && beat_idx_s1 == BEAT_FIRST) flit_late <= read_start;
  end

  // Late write stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_write_s2 <= 1'b0;
      beat_idx_s2   <= {BEAT_W{1'b0}};
      beat_row_s2   <= {ROW_W{1'b0}};
    end else begin
      beat_write_s2 <= write_s1 && late_now;
      beat_idx_s2   <= beat_idx_s1;
      beat_row_s2   <= beat_row_s1;
    end
  end

  always @(posedge clk) begin
    if (write_s1 && late_now) beat_data_s2 <= beat_data_s1;
  end

  // Fetch one beat per cycle
  assign start = read_start || bypass;
  assign fetch_now = start || fetch_on;
  assign fetch_idx_now = start ? BEAT_FIRST : fetch_beat;
  assign fetch_bypass_now = start ? bypass : fetch_bypass;
  assign fetch_row_now = start ? read_row : fetch_row;

  // A flush drops the flit whose first beat has not left yet. A flit whose
  // first beat is on the port goes on to its last beat.
  assign cancel = fk_flush && out_valid_s1 && (out_idx_s1 == BEAT_FIRST);
  assign first_out = out_valid_s1 && (out_idx_s1 == BEAT_FIRST) && !fk_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_on     <= 1'b0;
      fetch_beat   <= {BEAT_W{1'b0}};
      fetch_bypass <= 1'b0;
      fetch_row    <= {ROW_W{1'b0}};
    end else if (cancel) begin
      fetch_on <= 1'b0;
    end else if (start) begin
      fetch_on     <= 1'b1;
      fetch_beat   <= BEAT_ONE;
      fetch_bypass <= bypass;
      fetch_row    <= read_row;
    end else if (fetch_on) begin
      fetch_on   <= fetch_beat != BEAT_LAST;
      fetch_beat <= fetch_beat + BEAT_ONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s1  <= 1'b0;
      out_idx_s1    <= {BEAT_W{1'b0}};
      out_bypass_s1 <= 1'b0;
    end else begin
      out_valid_s1  <= fetch_now && !cancel;
      out_idx_s1    <= fetch_idx_now;
      out_bypass_s1 <= fetch_bypass_now;
    end
  end

  // Banks, one per beat
  genvar b;
  generate
    for (b = 0; b < BEATS; b = b + 1) begin : g_bank
      assign bank_read[b] = fetch_now && !fetch_bypass_now && (fetch_idx_now == b);
      assign bank_write_s1[b] = write_s1 && !late_now && (beat_idx_s1 == b);
      assign bank_write_s2[b] = beat_write_s2 && (beat_idx_s2 == b);

      assign bank_ce[b] = bank_read[b] || bank_write_s1[b] || bank_write_s2[b];
      assign bank_we[b] = !bank_read[b];
      assign bank_addr[b*ROW_W+:ROW_W] = bank_read[b] ? fetch_row_now
          : (bank_write_s2[b] ? beat_row_s2 : beat_row_s1);
      assign bank_wdata[b*DATA_W+:DATA_W] = bank_write_s2[b] ? beat_data_s2 : beat_data_s1;

      pal_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (DATA_W),
          .ADDR_W(ROW_W)
      ) u_bank (
          .clk  (clk),
          .ce   (bank_ce[b]),
          .we   (bank_we[b]),
          .addr (bank_addr[b*ROW_W+:ROW_W]),
          .wdata(bank_wdata[b*DATA_W+:DATA_W]),
          .rdata(bank_rdata[b*DATA_W+:DATA_W])
      );
    end
  endgenerate

  // Output mux
  always @(*) begin
    case (out_idx_s1)
      2'd0: read_data = bank_rdata[0*DATA_W+:DATA_W];
      2'd1: read_data = bank_rdata[1*DATA_W+:DATA_W];
      2'd2: read_data = bank_rdata[2*DATA_W+:DATA_W];
      default: read_data = bank_rdata[3*DATA_W+:DATA_W];
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
      m_last_q  <= 1'b0;
    end else begin
      m_valid_q <= out_valid_s1 && !cancel;
      m_last_q  <= out_valid_s1 && (out_idx_s1 == BEAT_LAST);
    end
  end

  always @(posedge clk) begin
    if (out_valid_s1) m_data_q <= out_bypass_s1 ? beat_data_s1 : read_data;
  end

  assign m_axis_tvalid = m_valid_q;
  assign m_axis_tdata  = m_data_q;
  assign m_axis_tlast  = m_last_q;

endmodule
