// Traffic manager port bundle

interface pal_tm_if (
    input logic clk
);

  logic rst_n;

  // Ingress
  logic s_tvalid;
  logic s_tready;
  logic [511:0] s_tdata;
  logic [63:0] s_tkeep;
  logic s_tlast;
  logic [2:0] s_tid;
  logic [2:0] s_tdest;
  logic s_tuser;
  logic [7:0] xoff;

  // Ports
  logic [7:0] m_tvalid;
  logic [7:0] m_tready;
  logic [511:0] m_tdata;
  logic [63:0] m_tkeep;
  logic [7:0] m_tlast;
  logic [63:0] pause;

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
