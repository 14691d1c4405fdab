// Traffic manager registers

module pal_tm_regs (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    ti_ev_take,
    ti_ev_drop,
    ti_ev_class,
    ti_ev_cut,
    ti_ev_cut_cause,
    ti_ev_reset_drop,
    to_ev_last,
    to_ev_bytes,
    ta_xoff,
    ta_shared_used,
    ta_class_cells,
    ta_class_headroom,
    tb_free_cells,
    tq_occ_cells,
    tq_occ_pkts,
    tq_occ_bytes,
    ts_qcfg_rate,
    ts_qcfg_burst,
    tr_enable,
    tr_shared,
    tr_max_len,
    tr_lossless,
    tr_sp,
    tr_min,
    tr_alpha,
    tr_headroom,
    tr_xon_delta,
    tr_quantum,
    tr_port_rate,
    tr_port_burst,
    tr_qcfg_wr,
    tr_qcfg_rate,
    tr_qcfg_burst,
    tr_queue_sel
);

  `include "pal_tm_params.vh"
  `include "pal_tm_cell.vh"
  `include "pal_tm_regs.vh"

  localparam CLASSES = PAL_TM_CLASSES;
  localparam CLASS_W = PAL_TM_CLASS_W;
  localparam PORTS = PAL_TM_PORTS;
  localparam QUEUE_W = PAL_TM_QUEUE_W;
  localparam CNT_W = PAL_TM_CELL_CNT_W;
  localparam PKT_W = PAL_TM_PKT_CNT_W;
  localparam QBYTE_W = PAL_TM_QBYTE_W;
  localparam LEN_W = PAL_TM_LEN_W;
  localparam ALPHA_W = PAL_TM_ALPHA_W;
  localparam QUANTUM_W = PAL_TM_QUANTUM_W;
  localparam RATE_W = PAL_TM_RATE_W;
  localparam BURST_W = PAL_TM_BURST_W;
  localparam ADDR_W = PAL_TM_APB_ADDR_W;
  localparam DATA_W = PAL_TM_APB_DATA_W;
  localparam CNT32_W = PAL_TM_CNT_W;
  localparam IRQ_W = PAL_TM_IRQ_W;
  localparam CUTS = PAL_TM_CUT_COUNTERS;

  // Word index within a 32-byte array
  localparam INDEX_W = 3;
  localparam [LEN_W-1:0] MAX_LEN_ONE = 1;

  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [ADDR_W-1:0] paddr;
  input wire [DATA_W-1:0] pwdata;
  output reg [DATA_W-1:0] prdata;
  output reg pready;
  output reg pslverr;
  output reg irq;

  // Events
  input wire ti_ev_take;
  input wire ti_ev_drop;
  input wire [CLASS_W-1:0] ti_ev_class;
  input wire ti_ev_cut;
  input wire [PAL_TM_CUT_W-1:0] ti_ev_cut_cause;
  input wire ti_ev_reset_drop;
  input wire [PORTS-1:0] to_ev_last;
  input wire [PORTS*4-1:0] to_ev_bytes;

  // Status
  input wire [CLASSES-1:0] ta_xoff;
  input wire [CNT_W-1:0] ta_shared_used;
  input wire [CLASSES*CNT_W-1:0] ta_class_cells;
  input wire [CLASSES*CNT_W-1:0] ta_class_headroom;
  input wire [CNT_W-1:0] tb_free_cells;
  input wire [CNT_W-1:0] tq_occ_cells;
  input wire [PKT_W-1:0] tq_occ_pkts;
  input wire [QBYTE_W-1:0] tq_occ_bytes;
  input wire [RATE_W-1:0] ts_qcfg_rate;
  input wire [BURST_W-1:0] ts_qcfg_burst;

  // Settings
  output reg tr_enable;
  output reg [CNT_W-1:0] tr_shared;
  output reg [LEN_W-1:0] tr_max_len;
  output reg [CLASSES-1:0] tr_lossless;
  output reg [CLASSES-1:0] tr_sp;
  output wire [CLASSES*CNT_W-1:0] tr_min;
  output wire [CLASSES*ALPHA_W-1:0] tr_alpha;
  output wire [CLASSES*CNT_W-1:0] tr_headroom;
  output wire [CLASSES*CNT_W-1:0] tr_xon_delta;
  output wire [CLASSES*QUANTUM_W-1:0] tr_quantum;
  output wire [PORTS*RATE_W-1:0] tr_port_rate;
  output wire [PORTS*BURST_W-1:0] tr_port_burst;
  output reg tr_qcfg_wr;
  output reg [RATE_W-1:0] tr_qcfg_rate;
  output reg [BURST_W-1:0] tr_qcfg_burst;
  output reg [QUEUE_W-1:0] tr_queue_sel;

  // Access decode
  wire setup;
  wire access;
  wire wr;
  wire write;
  wire [INDEX_W-1:0] index;
  wire [ADDR_W-1:0] base;
  wire aligned;
  wire pslverr_now;

  assign setup = psel && !penable;
  assign access = psel && penable && pready;
  assign wr = access && pwrite && !pslverr_now;

  // Counters clear on any write to their own address, which implies a hit
  assign write = access && pwrite;
  assign index = paddr[2+:INDEX_W];
  assign base = {paddr[ADDR_W-1:2+INDEX_W], {(2 + INDEX_W) {1'b0}}};
  assign aligned = (paddr[1:0] == 2'b00);

  // Array and single registers hit by the address
  wire hit_min;
  wire hit_alpha;
  wire hit_headroom;
  wire hit_xon;
  wire hit_quantum;
  wire hit_class_use;
  wire hit_port_rate;
  wire hit_port_burst;
  wire hit_taken;
  wire hit_dropped;
  wire hit_sent_pkts;
  wire hit_sent_bytes;
  wire hit_cuts;
  wire hit_single;

  assign hit_min = aligned && (base == PAL_TM_REG_MIN);
  assign hit_alpha = aligned && (base == PAL_TM_REG_ALPHA);
  assign hit_headroom = aligned && (base == PAL_TM_REG_HEADROOM);
  assign hit_xon = aligned && (base == PAL_TM_REG_XON_DELTA);
  assign hit_quantum = aligned && (base == PAL_TM_REG_QUANTUM);
  assign hit_class_use = aligned && (base == PAL_TM_REG_CLASS_USE);
  assign hit_port_rate = aligned && (base == PAL_TM_REG_PORT_RATE);
  assign hit_port_burst = aligned && (base == PAL_TM_REG_PORT_BURST);
  assign hit_taken = aligned && (base == PAL_TM_REG_TAKEN);
  assign hit_dropped = aligned && (base == PAL_TM_REG_DROPPED);
  assign hit_sent_pkts = aligned && (base == PAL_TM_REG_SENT_PKTS);
  assign hit_sent_bytes = aligned && (base == PAL_TM_REG_SENT_BYTES);
  assign hit_cuts = aligned && (base == PAL_TM_REG_CUTS) && (index < CUTS[INDEX_W-1:0]);

  assign hit_single = (paddr == PAL_TM_REG_CTRL) || (paddr == PAL_TM_REG_STATUS)
      || (paddr == PAL_TM_REG_IRQ_STATUS) || (paddr == PAL_TM_REG_IRQ_ENABLE)
      || (paddr == PAL_TM_REG_SHARED) || (paddr == PAL_TM_REG_MAX_LEN)
      || (paddr == PAL_TM_REG_LOSSLESS) || (paddr == PAL_TM_REG_SP) || (paddr == PAL_TM_REG_POOL)
      || (paddr == PAL_TM_REG_QUEUE_SEL) || (paddr == PAL_TM_REG_QUEUE_RATE)
      || (paddr == PAL_TM_REG_QUEUE_BURST) || (paddr == PAL_TM_REG_QUEUE_CELLS)
      || (paddr == PAL_TM_REG_QUEUE_BYTES);

  assign pslverr_now = !(hit_single || hit_min || hit_alpha || hit_headroom || hit_xon || hit_quantum
      || hit_class_use || hit_port_rate || hit_port_burst || hit_taken || hit_dropped
      || hit_sent_pkts || hit_sent_bytes || hit_cuts);

  // Ready out of reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pready <= 1'b0;
    else pready <= 1'b1;
  end

  // Per-class and per-port settings
  reg [CNT_W-1:0] min_q[0:CLASSES-1];
  reg [ALPHA_W-1:0] alpha_q[0:CLASSES-1];
  reg [CNT_W-1:0] headroom_q[0:CLASSES-1];
  reg [CNT_W-1:0] xon_q[0:CLASSES-1];
  reg [QUANTUM_W-1:0] quantum_q[0:CLASSES-1];
  reg [RATE_W-1:0] port_rate_q[0:PORTS-1];
  reg [BURST_W-1:0] port_burst_q[0:PORTS-1];

  genvar g;
  generate
    for (g = 0; g < CLASSES; g = g + 1) begin : g_class
      wire selected;
      assign selected = (index == g[INDEX_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          min_q[g] <= PAL_TM_RST_LOSSLESS[g] ? PAL_TM_RST_MIN_LOSSLESS : PAL_TM_RST_MIN_LOSSY;
          alpha_q[g] <= PAL_TM_RST_ALPHA;
          headroom_q[g] <= PAL_TM_RST_HEADROOM;
          xon_q[g] <= PAL_TM_RST_XON_DELTA;
          quantum_q[g] <= PAL_TM_RST_QUANTUM;
        end else if (wr && selected) begin
          if (hit_min) min_q[g] <= pwdata[CNT_W-1:0];
          if (hit_alpha) alpha_q[g] <= pwdata[ALPHA_W-1:0];
          if (hit_headroom) headroom_q[g] <= pwdata[CNT_W-1:0];
          if (hit_xon) xon_q[g] <= pwdata[CNT_W-1:0];
          if (hit_quantum) quantum_q[g] <= pwdata[QUANTUM_W-1:0];
        end
      end

      assign tr_min[g*CNT_W+:CNT_W] = min_q[g];
      assign tr_alpha[g*ALPHA_W+:ALPHA_W] = alpha_q[g];
      assign tr_headroom[g*CNT_W+:CNT_W] = headroom_q[g];
      assign tr_xon_delta[g*CNT_W+:CNT_W] = xon_q[g];
      assign tr_quantum[g*QUANTUM_W+:QUANTUM_W] = quantum_q[g];
    end

    for (g = 0; g < PORTS; g = g + 1) begin : g_port
      wire selected;
      assign selected = (index == g[INDEX_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_rate_q[g]  <= PAL_TM_RST_RATE;
          port_burst_q[g] <= PAL_TM_RST_BURST;
        end else if (wr && selected) begin
          if (hit_port_rate) port_rate_q[g] <= pwdata[RATE_W-1:0];
          if (hit_port_burst) port_burst_q[g] <= pwdata[BURST_W-1:0];
        end
      end

      assign tr_port_rate[g*RATE_W+:RATE_W] = port_rate_q[g];
      assign tr_port_burst[g*BURST_W+:BURST_W] = port_burst_q[g];
    end
  endgenerate

  // Block settings
  reg  [IRQ_W-1:0] irq_status;
  reg  [IRQ_W-1:0] irq_enable;
  wire [LEN_W-1:0] max_len_write;

  // Clamp MAX_LEN to 1 to 9,216 on the whole written value
  assign max_len_write = (pwdata > {{(DATA_W - LEN_W) {1'b0}}, PAL_TM_RST_MAX_LEN})
      ? PAL_TM_RST_MAX_LEN : ((pwdata == {DATA_W{1'b0}}) ? MAX_LEN_ONE : pwdata[LEN_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_enable <= PAL_TM_RST_ENABLE;
      tr_shared <= PAL_TM_RST_SHARED;
      tr_max_len <= PAL_TM_RST_MAX_LEN;
      tr_lossless <= PAL_TM_RST_LOSSLESS;
      tr_sp <= PAL_TM_RST_SP;
      tr_queue_sel <= {QUEUE_W{1'b0}};
      irq_enable <= {IRQ_W{1'b0}};
    end else if (wr) begin
      if (paddr == PAL_TM_REG_CTRL) tr_enable <= pwdata[PAL_TM_CTRL_ENABLE_BIT];
      if (paddr == PAL_TM_REG_SHARED) tr_shared <= pwdata[CNT_W-1:0];
      if (paddr == PAL_TM_REG_MAX_LEN) tr_max_len <= max_len_write;
      if (paddr == PAL_TM_REG_LOSSLESS) tr_lossless <= pwdata[CLASSES-1:0];
      if (paddr == PAL_TM_REG_SP) tr_sp <= pwdata[CLASSES-1:0];
      if (paddr == PAL_TM_REG_QUEUE_SEL) tr_queue_sel <= pwdata[QUEUE_W-1:0];
      if (paddr == PAL_TM_REG_IRQ_ENABLE) irq_enable <= pwdata[IRQ_W-1:0];
    end
  end

  // Queue shaper window: a write of one field keeps the other
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_qcfg_wr <= 1'b0;
      tr_qcfg_rate <= PAL_TM_RST_RATE;
      tr_qcfg_burst <= PAL_TM_RST_BURST;
    end else begin
      tr_qcfg_wr <= wr && ((paddr == PAL_TM_REG_QUEUE_RATE) || (paddr == PAL_TM_REG_QUEUE_BURST));
      tr_qcfg_rate <= (paddr == PAL_TM_REG_QUEUE_RATE) ? pwdata[RATE_W-1:0] : ts_qcfg_rate;
      tr_qcfg_burst <= (paddr == PAL_TM_REG_QUEUE_BURST) ? pwdata[BURST_W-1:0] : ts_qcfg_burst;
    end
  end

  // Interrupt status: a hardware set wins over a clear
  reg  [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_status_next;
  wire [IRQ_W-1:0] irq_enable_next;

  always @(*) begin
    irq_set = {IRQ_W{1'b0}};
    if (ti_ev_cut) begin
      if (ti_ev_cut_cause == PAL_TM_CUT_OVERRUN) irq_set[PAL_TM_IRQ_OVERRUN_BIT] = 1'b1;
      if (ti_ev_cut_cause == PAL_TM_CUT_KEEP) irq_set[PAL_TM_IRQ_KEEP_FAULT_BIT] = 1'b1;
      if (ti_ev_cut_cause == PAL_TM_CUT_OVERSIZE) irq_set[PAL_TM_IRQ_OVERSIZE_BIT] = 1'b1;
    end
  end

  assign irq_status_next = irq_set
      | (irq_status & ~((wr && (paddr == PAL_TM_REG_IRQ_STATUS)) ? pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}}));
  assign irq_enable_next = (wr && (paddr == PAL_TM_REG_IRQ_ENABLE)) ? pwdata[IRQ_W-1:0] : irq_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {IRQ_W{1'b0}};
      irq <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq <= |(irq_status_next & irq_enable_next);
    end
  end

  // Counters: a write clears, and an increment in the same cycle stays
  reg [CNT32_W-1:0] taken[0:CLASSES-1];
  reg [CNT32_W-1:0] dropped[0:CLASSES-1];
  reg [CNT32_W-1:0] sent_pkts[0:PORTS-1];
  reg [CNT32_W-1:0] sent_bytes[0:PORTS-1];
  reg [CNT32_W-1:0] cuts[0:CUTS-1];

  generate
    for (g = 0; g < CLASSES; g = g + 1) begin : g_class_cnt
      wire selected;
      wire take_inc;
      wire drop_inc;
      assign selected = write && (index == g[INDEX_W-1:0]);
      assign take_inc = ti_ev_take && (ti_ev_class == g[CLASS_W-1:0]);
      assign drop_inc = ti_ev_drop && (ti_ev_class == g[CLASS_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          taken[g]   <= {CNT32_W{1'b0}};
          dropped[g] <= {CNT32_W{1'b0}};
        end else begin
          taken[g] <= (selected && hit_taken) ? {{(CNT32_W - 1) {1'b0}}, take_inc}
              : taken[g] + {{(CNT32_W - 1) {1'b0}}, take_inc};
          dropped[g] <= (selected && hit_dropped) ? {{(CNT32_W - 1) {1'b0}}, drop_inc}
              : dropped[g] + {{(CNT32_W - 1) {1'b0}}, drop_inc};
        end
      end
    end

    for (g = 0; g < PORTS; g = g + 1) begin : g_port_cnt
      wire selected;
      assign selected = write && (index == g[INDEX_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sent_pkts[g]  <= {CNT32_W{1'b0}};
          sent_bytes[g] <= {CNT32_W{1'b0}};
        end else begin
          sent_pkts[g] <= (selected && hit_sent_pkts) ? {{(CNT32_W - 1) {1'b0}}, to_ev_last[g]}
              : sent_pkts[g] + {{(CNT32_W - 1) {1'b0}}, to_ev_last[g]};
          sent_bytes[g] <= (selected && hit_sent_bytes) ? {{(CNT32_W - 4) {1'b0}}, to_ev_bytes[g*4+:4]}
              : sent_bytes[g] + {{(CNT32_W - 4) {1'b0}}, to_ev_bytes[g*4+:4]};
        end
      end
    end

    for (g = 0; g < CUTS; g = g + 1) begin : g_cut_cnt
      wire selected;
      wire inc;
      assign selected = write && hit_cuts && (index == g[INDEX_W-1:0]);
      if (g == PAL_TM_CNT_RESET_DROP) begin : g_reset_drop
        assign inc = ti_ev_reset_drop;
      end else begin : g_cause
        assign inc = ti_ev_cut && (ti_ev_cut_cause == g[PAL_TM_CUT_W-1:0]);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) cuts[g] <= {CNT32_W{1'b0}};
        else if (selected) cuts[g] <= {{(CNT32_W - 1) {1'b0}}, inc};
        else cuts[g] <= cuts[g] + {{(CNT32_W - 1) {1'b0}}, inc};
      end
    end
  endgenerate

  // Read data, captured in the setup cycle
  reg [DATA_W-1:0] read_value;
  integer k;

  always @(*) begin
    read_value = {DATA_W{1'b0}};
    if (hit_min) read_value[CNT_W-1:0] = min_q[index];
    if (hit_alpha) read_value[ALPHA_W-1:0] = alpha_q[index];
    if (hit_headroom) read_value[CNT_W-1:0] = headroom_q[index];
    if (hit_xon) read_value[CNT_W-1:0] = xon_q[index];
    if (hit_quantum) read_value[QUANTUM_W-1:0] = quantum_q[index];
    if (hit_class_use) begin
      read_value[PAL_TM_CLASS_USE_CELLS_LSB+:CNT_W] = ta_class_cells[index*CNT_W+:CNT_W];
      read_value[PAL_TM_CLASS_USE_HEADROOM_LSB+:CNT_W] = ta_class_headroom[index*CNT_W+:CNT_W];
    end
    if (hit_port_rate) read_value[RATE_W-1:0] = port_rate_q[index];
    if (hit_port_burst) read_value[BURST_W-1:0] = port_burst_q[index];
    if (hit_taken) read_value = taken[index];
    if (hit_dropped) read_value = dropped[index];
    if (hit_sent_pkts) read_value = sent_pkts[index];
    if (hit_sent_bytes) read_value = sent_bytes[index];
    for (k = 0; k < CUTS; k = k + 1) begin
      if (hit_cuts && (index == k[INDEX_W-1:0])) read_value = cuts[k];
    end
    case (paddr)
      PAL_TM_REG_CTRL: read_value[PAL_TM_CTRL_ENABLE_BIT] = tr_enable;
      PAL_TM_REG_STATUS: read_value[PAL_TM_STATUS_XOFF_LSB+:CLASSES] = ta_xoff;
      PAL_TM_REG_IRQ_STATUS: read_value[IRQ_W-1:0] = irq_status;
      PAL_TM_REG_IRQ_ENABLE: read_value[IRQ_W-1:0] = irq_enable;
      PAL_TM_REG_SHARED: read_value[CNT_W-1:0] = tr_shared;
      PAL_TM_REG_MAX_LEN: read_value[LEN_W-1:0] = tr_max_len;
      PAL_TM_REG_LOSSLESS: read_value[CLASSES-1:0] = tr_lossless;
      PAL_TM_REG_SP: read_value[CLASSES-1:0] = tr_sp;
      PAL_TM_REG_POOL: begin
        read_value[PAL_TM_POOL_FREE_LSB+:CNT_W] = tb_free_cells;
        read_value[PAL_TM_POOL_SHARED_USED_LSB+:CNT_W] = ta_shared_used;
      end
      PAL_TM_REG_QUEUE_SEL: read_value[QUEUE_W-1:0] = tr_queue_sel;
      PAL_TM_REG_QUEUE_RATE: read_value[RATE_W-1:0] = ts_qcfg_rate;
      PAL_TM_REG_QUEUE_BURST: read_value[BURST_W-1:0] = ts_qcfg_burst;
      PAL_TM_REG_QUEUE_CELLS: begin
        read_value[PAL_TM_QUEUE_CELLS_LSB+:CNT_W] = tq_occ_cells;
        read_value[PAL_TM_QUEUE_PKTS_LSB+:PKT_W]  = tq_occ_pkts;
      end
      PAL_TM_REG_QUEUE_BYTES: read_value[QBYTE_W-1:0] = tq_occ_bytes;
      default: ;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata  <= {DATA_W{1'b0}};
      pslverr <= 1'b0;
    end else if (setup) begin
      prdata  <= pwrite ? {DATA_W{1'b0}} : read_value;
      pslverr <= pslverr_now;
    end
  end

endmodule
