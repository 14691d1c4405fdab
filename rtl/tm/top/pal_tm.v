// Traffic manager

module pal_tm (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tid,
    s_axis_tdest,
    s_axis_tuser,
    xoff,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    pause,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq
);

  `include "pal_tm_params.vh"
  `include "pal_tm_cell.vh"
  `include "pal_tm_regs.vh"

  localparam PORTS = PAL_TM_PORTS;
  localparam PORT_W = PAL_TM_PORT_W;
  localparam CLASSES = PAL_TM_CLASSES;
  localparam CLASS_W = PAL_TM_CLASS_W;
  localparam QUEUES = PAL_TM_QUEUES;
  localparam QUEUE_W = PAL_TM_QUEUE_W;
  localparam DATA_W = PAL_TM_DATA_W;
  localparam KEEP_W = PAL_TM_KEEP_W;
  localparam CELL_W = PAL_TM_CELL_W;
  localparam BANK_W = PAL_TM_BANK_W;
  localparam SIDE_W = PAL_TM_SIDE_W;
  localparam TAG_W = PAL_TM_TAG_W;
  localparam CNT_W = PAL_TM_CELL_CNT_W;
  localparam LEN_W = PAL_TM_LEN_W;
  localparam PCELL_W = PAL_TM_PKT_CELL_W;
  localparam BEAT_W = PAL_TM_PORT_DATA_W;
  localparam PKEEP_W = PAL_TM_PORT_KEEP_W;
  localparam ALPHA_W = PAL_TM_ALPHA_W;
  localparam QUANTUM_W = PAL_TM_QUANTUM_W;
  localparam RATE_W = PAL_TM_RATE_W;
  localparam BURST_W = PAL_TM_BURST_W;

  input wire clk;
  input wire rst_n;

  // Ingress
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [DATA_W-1:0] s_axis_tdata;
  input wire [KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [CLASS_W-1:0] s_axis_tid;
  input wire [PORT_W-1:0] s_axis_tdest;
  input wire s_axis_tuser;
  output wire [CLASSES-1:0] xoff;

  // Ports
  output wire [PORTS-1:0] m_axis_tvalid;
  input wire [PORTS-1:0] m_axis_tready;
  output wire [PORTS*BEAT_W-1:0] m_axis_tdata;
  output wire [PORTS*PKEEP_W-1:0] m_axis_tkeep;
  output wire [PORTS-1:0] m_axis_tlast;
  input wire [PAL_TM_PAUSE_W-1:0] pause;

  // APB and interrupt
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PAL_TM_APB_ADDR_W-1:0] paddr;
  input wire [PAL_TM_APB_DATA_W-1:0] pwdata;
  output wire [PAL_TM_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Ingress to admission, buffer and queues
  wire ti_adm_valid_s1;
  wire ti_adm_first_s1;
  wire [QUEUE_W-1:0] ti_adm_queue_s1;
  wire ti_alloc_take_s2;
  wire ti_wr_bank_valid_s2;
  wire [BANK_W-1:0] ti_wr_bank_s2;
  wire ti_wr_valid_s3;
  wire [CELL_W-1:0] ti_wr_cell_s3;
  wire [DATA_W-1:0] ti_wr_data_s3;
  wire [SIDE_W-1:0] ti_wr_side_s3;
  wire ti_wr_release_s3;
  wire ti_enq_valid_s3;
  wire [QUEUE_W-1:0] ti_enq_queue_s3;
  wire [CELL_W-1:0] ti_enq_head_s3;
  wire [PCELL_W-1:0] ti_enq_cells_s3;
  wire [LEN_W-1:0] ti_enq_bytes_s3;
  wire ti_cut_valid_s3;
  wire [CELL_W-1:0] ti_cut_first_s3;
  wire [CELL_W-1:0] ti_cut_last_s3;
  wire [PCELL_W-1:0] ti_cut_cells_s3;
  wire [QUEUE_W-1:0] ti_cut_queue_s3;
  wire ti_ev_take;
  wire ti_ev_drop;
  wire [CLASS_W-1:0] ti_ev_class;
  wire ti_ev_cut;
  wire [PAL_TM_CUT_W-1:0] ti_ev_cut_cause;
  wire ti_ev_reset_drop;

  // Admission
  wire ta_ans_valid_s2;
  wire [PAL_TM_ADM_W-1:0] ta_ans_s2;
  wire [CLASSES-1:0] ta_xoff;
  wire [CNT_W-1:0] ta_shared_used;
  wire [CLASSES*CNT_W-1:0] ta_class_cells;
  wire [CLASSES*CNT_W-1:0] ta_class_headroom;

  // Buffer
  wire tb_alloc_valid;
  wire [CELL_W-1:0] tb_alloc_cell;
  wire tb_rd0_valid;
  wire [DATA_W-1:0] tb_rd0_data;
  wire [SIDE_W-1:0] tb_rd0_side;
  wire [TAG_W-1:0] tb_rd0_tag;
  wire tb_rd1_valid;
  wire [DATA_W-1:0] tb_rd1_data;
  wire [SIDE_W-1:0] tb_rd1_side;
  wire [TAG_W-1:0] tb_rd1_tag;
  wire tb_free0_valid;
  wire [QUEUE_W-1:0] tb_free0_queue;
  wire tb_free1_valid;
  wire [QUEUE_W-1:0] tb_free1_queue;
  wire tb_free2_valid;
  wire [QUEUE_W-1:0] tb_free2_queue;
  wire tb_walk_urgent;
  wire [CNT_W-1:0] tb_free_cells;

  // Queue manager
  wire [QUEUES-1:0] tq_ready;
  wire [QUEUES-1:0] tq_ready2;
  wire [QUEUES*CELL_W-1:0] tq_head;
  wire [CNT_W-1:0] tq_occ_cells;
  wire [PAL_TM_PKT_CNT_W-1:0] tq_occ_pkts;
  wire [PAL_TM_QBYTE_W-1:0] tq_occ_bytes;

  // Scheduler
  wire ts_rd0_valid;
  wire [CELL_W-1:0] ts_rd0_cell;
  wire [TAG_W-1:0] ts_rd0_tag;
  wire ts_rd1_valid;
  wire [CELL_W-1:0] ts_rd1_cell;
  wire [TAG_W-1:0] ts_rd1_tag;
  wire [RATE_W-1:0] ts_qcfg_rate;
  wire [BURST_W-1:0] ts_qcfg_burst;

  // Port outputs
  wire [PORTS-1:0] to_room;
  wire [PORTS-1:0] to_low;
  wire [PORTS-1:0] to_choose;
  wire [PORTS-1:0] to_ev_last;
  wire [PORTS*4-1:0] to_ev_bytes;

  // Registers
  wire tr_enable;
  wire [CNT_W-1:0] tr_shared;
  wire [LEN_W-1:0] tr_max_len;
  wire [CLASSES-1:0] tr_lossless;
  wire [CLASSES-1:0] tr_sp;
  wire [CLASSES*CNT_W-1:0] tr_min;
  wire [CLASSES*ALPHA_W-1:0] tr_alpha;
  wire [CLASSES*CNT_W-1:0] tr_headroom;
  wire [CLASSES*CNT_W-1:0] tr_xon_delta;
  wire [CLASSES*QUANTUM_W-1:0] tr_quantum;
  wire [PORTS*RATE_W-1:0] tr_port_rate;
  wire [PORTS*BURST_W-1:0] tr_port_burst;
  wire tr_qcfg_wr;
  wire [RATE_W-1:0] tr_qcfg_rate;
  wire [BURST_W-1:0] tr_qcfg_burst;
  wire [QUEUE_W-1:0] tr_queue_sel;

  pal_tm_in u_in (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .s_axis_tdata       (s_axis_tdata),
      .s_axis_tkeep       (s_axis_tkeep),
      .s_axis_tlast       (s_axis_tlast),
      .s_axis_tid         (s_axis_tid),
      .s_axis_tdest       (s_axis_tdest),
      .s_axis_tuser       (s_axis_tuser),
      .ta_ans_valid_s2    (ta_ans_valid_s2),
      .ta_ans_s2          (ta_ans_s2),
      .tb_alloc_cell      (tb_alloc_cell),
      .tr_max_len         (tr_max_len),
      .tr_lossless        (tr_lossless),
      .ti_adm_valid_s1    (ti_adm_valid_s1),
      .ti_adm_first_s1    (ti_adm_first_s1),
      .ti_adm_queue_s1    (ti_adm_queue_s1),
      .ti_alloc_take_s2   (ti_alloc_take_s2),
      .ti_wr_bank_valid_s2(ti_wr_bank_valid_s2),
      .ti_wr_bank_s2      (ti_wr_bank_s2),
      .ti_wr_valid_s3     (ti_wr_valid_s3),
      .ti_wr_cell_s3      (ti_wr_cell_s3),
      .ti_wr_data_s3      (ti_wr_data_s3),
      .ti_wr_side_s3      (ti_wr_side_s3),
      .ti_wr_release_s3   (ti_wr_release_s3),
      .ti_enq_valid_s3    (ti_enq_valid_s3),
      .ti_enq_queue_s3    (ti_enq_queue_s3),
      .ti_enq_head_s3     (ti_enq_head_s3),
      .ti_enq_cells_s3    (ti_enq_cells_s3),
      .ti_enq_bytes_s3    (ti_enq_bytes_s3),
      .ti_cut_valid_s3    (ti_cut_valid_s3),
      .ti_cut_first_s3    (ti_cut_first_s3),
      .ti_cut_last_s3     (ti_cut_last_s3),
      .ti_cut_cells_s3    (ti_cut_cells_s3),
      .ti_cut_queue_s3    (ti_cut_queue_s3),
      .ti_ev_take         (ti_ev_take),
      .ti_ev_drop         (ti_ev_drop),
      .ti_ev_class        (ti_ev_class),
      .ti_ev_cut          (ti_ev_cut),
      .ti_ev_cut_cause    (ti_ev_cut_cause),
      .ti_ev_reset_drop   (ti_ev_reset_drop)
  );

  pal_tm_adm u_adm (
      .clk              (clk),
      .rst_n            (rst_n),
      .ti_adm_valid_s1  (ti_adm_valid_s1),
      .ti_adm_first_s1  (ti_adm_first_s1),
      .ti_adm_queue_s1  (ti_adm_queue_s1),
      .tb_alloc_valid   (tb_alloc_valid),
      .tb_free0_valid   (tb_free0_valid),
      .tb_free0_queue   (tb_free0_queue),
      .tb_free1_valid   (tb_free1_valid),
      .tb_free1_queue   (tb_free1_queue),
      .tb_free2_valid   (tb_free2_valid),
      .tb_free2_queue   (tb_free2_queue),
      .tr_enable        (tr_enable),
      .tr_shared        (tr_shared),
      .tr_lossless      (tr_lossless),
      .tr_min           (tr_min),
      .tr_alpha         (tr_alpha),
      .tr_headroom      (tr_headroom),
      .tr_xon_delta     (tr_xon_delta),
      .xoff             (xoff),
      .ta_ans_valid_s2  (ta_ans_valid_s2),
      .ta_ans_s2        (ta_ans_s2),
      .ta_xoff          (ta_xoff),
      .ta_shared_used   (ta_shared_used),
      .ta_class_cells   (ta_class_cells),
      .ta_class_headroom(ta_class_headroom)
  );

  pal_tm_buf u_buf (
      .clk                (clk),
      .rst_n              (rst_n),
      .ti_alloc_take_s2   (ti_alloc_take_s2),
      .ti_wr_bank_valid_s2(ti_wr_bank_valid_s2),
      .ti_wr_bank_s2      (ti_wr_bank_s2),
      .ti_wr_valid_s3     (ti_wr_valid_s3),
      .ti_wr_cell_s3      (ti_wr_cell_s3),
      .ti_wr_data_s3      (ti_wr_data_s3),
      .ti_wr_side_s3      (ti_wr_side_s3),
      .ti_wr_release_s3   (ti_wr_release_s3),
      .ti_enq_valid_s3    (ti_enq_valid_s3),
      .ti_enq_head_s3     (ti_enq_head_s3),
      .ti_cut_valid_s3    (ti_cut_valid_s3),
      .ti_cut_first_s3    (ti_cut_first_s3),
      .ti_cut_last_s3     (ti_cut_last_s3),
      .ti_cut_cells_s3    (ti_cut_cells_s3),
      .ti_cut_queue_s3    (ti_cut_queue_s3),
      .ts_rd0_valid       (ts_rd0_valid),
      .ts_rd0_cell        (ts_rd0_cell),
      .ts_rd0_tag         (ts_rd0_tag),
      .ts_rd1_valid       (ts_rd1_valid),
      .ts_rd1_cell        (ts_rd1_cell),
      .ts_rd1_tag         (ts_rd1_tag),
      .tb_alloc_valid     (tb_alloc_valid),
      .tb_alloc_cell      (tb_alloc_cell),
      .tb_rd0_valid       (tb_rd0_valid),
      .tb_rd0_data        (tb_rd0_data),
      .tb_rd0_side        (tb_rd0_side),
      .tb_rd0_tag         (tb_rd0_tag),
      .tb_rd1_valid       (tb_rd1_valid),
      .tb_rd1_data        (tb_rd1_data),
      .tb_rd1_side        (tb_rd1_side),
      .tb_rd1_tag         (tb_rd1_tag),
      .tb_free0_valid     (tb_free0_valid),
      .tb_free0_queue     (tb_free0_queue),
      .tb_free1_valid     (tb_free1_valid),
      .tb_free1_queue     (tb_free1_queue),
      .tb_free2_valid     (tb_free2_valid),
      .tb_free2_queue     (tb_free2_queue),
      .tb_walk_urgent     (tb_walk_urgent),
      .tb_free_cells      (tb_free_cells)
  );

  pal_tm_qm u_qm (
      .clk            (clk),
      .rst_n          (rst_n),
      .ti_enq_valid_s3(ti_enq_valid_s3),
      .ti_enq_queue_s3(ti_enq_queue_s3),
      .ti_enq_cells_s3(ti_enq_cells_s3),
      .ti_enq_bytes_s3(ti_enq_bytes_s3),
      .tb_rd0_valid   (tb_rd0_valid),
      .tb_rd0_side    (tb_rd0_side),
      .tb_rd0_tag     (tb_rd0_tag),
      .tb_rd1_valid   (tb_rd1_valid),
      .tb_rd1_side    (tb_rd1_side),
      .tb_rd1_tag     (tb_rd1_tag),
      .tr_queue_sel   (tr_queue_sel),
      .tq_ready       (tq_ready),
      .tq_ready2      (tq_ready2),
      .tq_head        (tq_head),
      .tq_occ_cells   (tq_occ_cells),
      .tq_occ_pkts    (tq_occ_pkts),
      .tq_occ_bytes   (tq_occ_bytes)
  );

  pal_tm_sch u_sch (
      .clk                (clk),
      .rst_n              (rst_n),
      .pause              (pause),
      .tq_ready           (tq_ready),
      .tq_ready2          (tq_ready2),
      .tq_head            (tq_head),
      .tb_rd0_valid       (tb_rd0_valid),
      .tb_rd0_side        (tb_rd0_side),
      .tb_rd0_tag         (tb_rd0_tag),
      .tb_rd1_valid       (tb_rd1_valid),
      .tb_rd1_side        (tb_rd1_side),
      .tb_rd1_tag         (tb_rd1_tag),
      .tb_walk_urgent     (tb_walk_urgent),
      .ti_wr_bank_valid_s2(ti_wr_bank_valid_s2),
      .ti_wr_bank_s2      (ti_wr_bank_s2),
      .to_room            (to_room),
      .to_low             (to_low),
      .to_choose          (to_choose),
      .tr_sp              (tr_sp),
      .tr_quantum         (tr_quantum),
      .tr_port_rate       (tr_port_rate),
      .tr_port_burst      (tr_port_burst),
      .tr_qcfg_wr         (tr_qcfg_wr),
      .tr_qcfg_rate       (tr_qcfg_rate),
      .tr_qcfg_burst      (tr_qcfg_burst),
      .tr_queue_sel       (tr_queue_sel),
      .ts_rd0_valid       (ts_rd0_valid),
      .ts_rd0_cell        (ts_rd0_cell),
      .ts_rd0_tag         (ts_rd0_tag),
      .ts_rd1_valid       (ts_rd1_valid),
      .ts_rd1_cell        (ts_rd1_cell),
      .ts_rd1_tag         (ts_rd1_tag),
      .ts_qcfg_rate       (ts_qcfg_rate),
      .ts_qcfg_burst      (ts_qcfg_burst)
  );

  pal_tm_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .tb_rd0_valid (tb_rd0_valid),
      .tb_rd0_data  (tb_rd0_data),
      .tb_rd0_side  (tb_rd0_side),
      .tb_rd0_tag   (tb_rd0_tag),
      .tb_rd1_valid (tb_rd1_valid),
      .tb_rd1_data  (tb_rd1_data),
      .tb_rd1_side  (tb_rd1_side),
      .tb_rd1_tag   (tb_rd1_tag),
      .ts_rd0_valid (ts_rd0_valid),
      .ts_rd0_tag   (ts_rd0_tag),
      .ts_rd1_valid (ts_rd1_valid),
      .ts_rd1_tag   (ts_rd1_tag),
      .to_room      (to_room),
      .to_low       (to_low),
      .to_choose    (to_choose),
      .to_ev_last   (to_ev_last),
      .to_ev_bytes  (to_ev_bytes)
  );

  pal_tm_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .ti_ev_take       (ti_ev_take),
      .ti_ev_drop       (ti_ev_drop),
      .ti_ev_class      (ti_ev_class),
      .ti_ev_cut        (ti_ev_cut),
      .ti_ev_cut_cause  (ti_ev_cut_cause),
      .ti_ev_reset_drop (ti_ev_reset_drop),
      .to_ev_last       (to_ev_last),
      .to_ev_bytes      (to_ev_bytes),
      .ta_xoff          (ta_xoff),
      .ta_shared_used   (ta_shared_used),
      .ta_class_cells   (ta_class_cells),
      .ta_class_headroom(ta_class_headroom),
      .tb_free_cells    (tb_free_cells),
      .tq_occ_cells     (tq_occ_cells),
      .tq_occ_pkts      (tq_occ_pkts),
      .tq_occ_bytes     (tq_occ_bytes),
      .ts_qcfg_rate     (ts_qcfg_rate),
      .ts_qcfg_burst    (ts_qcfg_burst),
      .tr_enable        (tr_enable),
      .tr_shared        (tr_shared),
      .tr_max_len       (tr_max_len),
      .tr_lossless      (tr_lossless),
      .tr_sp            (tr_sp),
      .tr_min           (tr_min),
      .tr_alpha         (tr_alpha),
      .tr_headroom      (tr_headroom),
      .tr_xon_delta     (tr_xon_delta),
      .tr_quantum       (tr_quantum),
      .tr_port_rate     (tr_port_rate),
      .tr_port_burst    (tr_port_burst),
      .tr_qcfg_wr       (tr_qcfg_wr),
      .tr_qcfg_rate     (tr_qcfg_rate),
      .tr_qcfg_burst    (tr_qcfg_burst),
      .tr_queue_sel     (tr_queue_sel)
  );

endmodule
