// Bench interfaces

// Clock and cycle count
interface pal_clk_if (
    input bit clk
);
  longint cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface

// Die side of one bridge: reset, ingress, die credits, egress and XOFF
interface pal_die_if (
    input bit clk
);
  logic rst_n;
  logic s_tvalid;
  logic s_tready;
  logic [511:0] s_tdata;
  logic [2:0] s_tid;
  logic s_tlast;
  logic credit_valid;
  logic [2:0] credit_class;
  logic m_tvalid;
  logic m_tready;
  logic [511:0] m_tdata;
  logic [2:0] m_tid;
  logic m_tlast;
  logic m_tuser;
  logic [7:0] m_xoff;
endinterface

// PHY side of one bridge
interface pal_phy_if (
    input bit clk
);
  logic rst_n;
  logic tx_valid;
  logic tx_start;
  logic [511:0] tx_data;
  logic rx_valid;
  logic rx_start;
  logic [511:0] rx_data;
  logic link_up;
  logic retrain_req;
  logic retrain_ack;
endinterface

// Register port and interrupt of one bridge
interface pal_apb_if (
    input bit clk
);
  logic rst_n;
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
