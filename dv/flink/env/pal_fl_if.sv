// Flit link port bundle

interface pal_fl_if (
    input logic clk
);

  logic rst_n;

  // Upper layer
  logic s_tvalid;
  logic s_tready;
  logic [511:0] s_tdata;
  logic s_tlast;
  logic m_tvalid;
  logic [511:0] m_tdata;
  logic m_tlast;

  // PHY
  logic tx_valid;
  logic tx_start;
  logic [511:0] tx_data;
  logic rx_valid;
  logic rx_start;
  logic [511:0] rx_data;
  logic link_up;
  logic retrain_req;
  logic retrain_ack;

  // APB and interrupt
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

endinterface
