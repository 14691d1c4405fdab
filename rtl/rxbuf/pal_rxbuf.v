// Receive buffer

module pal_rxbuf (
    clk,
    rst_n,
    rc_acc_valid,
    rc_acc_class,
    rc_acc_slots,
    rc_acc_eop,
    rc_acc_payload,
    lk_flush,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tid,
    m_axis_tlast,
    m_axis_tuser,
    m_xoff,
    rb_release_valid,
    rb_release_class,
    rb_used
);

  `include "pal_params.vh"
  `include "pal_flit.vh"

  input wire clk;
  input wire rst_n;
  input wire rc_acc_valid;
  input wire [PAL_CLASS_W-1:0] rc_acc_class;
  input wire [PAL_SLOT_W-1:0] rc_acc_slots;
  input wire [PAL_EOP_W-1:0] rc_acc_eop;
  input wire [PAL_PAYLOAD_BITS-1:0] rc_acc_payload;
  input wire lk_flush;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [PAL_DATA_W-1:0] m_axis_tdata;
  output wire [PAL_CLASS_W-1:0] m_axis_tid;
  output wire m_axis_tlast;
  output wire m_axis_tuser;
  input wire [PAL_CLASSES-1:0] m_xoff;
  output wire rb_release_valid;
  output wire [PAL_CLASS_W-1:0] rb_release_class;
  output wire [PAL_CLASSES*PAL_ALLOC_W-1:0] rb_used;

  localparam PART_SLOTS = PAL_SLOTS_PER_CELL - 1;
  localparam PART_BITS = PART_SLOTS * PAL_SLOT_BITS;
  localparam STREAM_SLOTS = PAL_NEW_CELLS * PAL_SLOTS_PER_CELL + PART_SLOTS;
  localparam STREAM_BITS = STREAM_SLOTS * PAL_SLOT_BITS;
  localparam HOLD_BITS = PAL_NEW_CELLS * PAL_CELL_BITS;
  localparam TOTAL_W = PAL_SLOT_W + 1;
  localparam CELLS_W = 3;
  localparam INDEX_W = 2;
  localparam PART_W = 2;
  localparam [CELLS_W-1:0] ONE_CELL = 1;
  localparam CNT_W = PAL_HEAD_CNT_W;
  localparam CW = PAL_RX_CELL_W;

  // Partly received cell
  reg     [                     PART_W-1:0] part_count;
  reg     [                  PART_BITS-1:0] part_data;

  // Completed cells waiting for the store
  reg     [                  HOLD_BITS-1:0] hold_data;
  reg     [              PAL_NEW_CELLS-1:0] hold_eop;
  reg     [                PAL_CLASS_W-1:0] hold_class;
  reg     [                    CELLS_W-1:0] hold_left;
  reg     [                    INDEX_W-1:0] hold_index;
  wire    [              PAL_CELL_BITS-1:0] hold_cell;

  // Enqueue stage
  reg                                       enq_valid_s1;
  reg     [                PAL_CLASS_W-1:0] enq_class_s1;
  reg     [                         CW-1:0] enq_cell_s1;
  reg                                       enq_eop_s1;

  reg     [    PAL_CLASSES*PAL_ALLOC_W-1:0] used;

  wire                                      acc;
  wire    [                    TOTAL_W-1:0] acc_total;
  wire    [                    CELLS_W-1:0] acc_cells;
  reg     [                STREAM_BITS-1:0] acc_stream;
  reg     [                  PART_BITS-1:0] acc_part;

  wire                                      store_wr_valid;
  wire                                      store_wr_ready;
  wire    [                         CW-1:0] store_wr_cell;
  wire                                      store_wr_fire;
  wire                                      store_rd_valid;
  wire    [                         CW-1:0] store_rd_cell;
  wire                                      store_rd_ready;
  wire    [              PAL_CELL_BITS-1:0] store_rd_data;
  wire                                      store_free_valid;
  wire    [                         CW-1:0] store_free_cell;

  wire                                      queue_enq_valid;
  wire                                      queue_deq_valid;
  wire    [                PAL_CLASS_W-1:0] queue_deq_class;
  wire    [          PAL_CLASSES*CNT_W-1:0] queue_head_count;
  wire    [PAL_CLASSES*PAL_HEAD_VIS*CW-1:0] queue_head_cell;
  wire    [   PAL_CLASSES*PAL_HEAD_VIS-1:0] queue_head_eop;
  reg     [             PAL_CLASSES*CW-1:0] head_cell;
  reg     [                PAL_CLASSES-1:0] head_eop;

  wire                                      read_taken;
  wire    [                PAL_CLASS_W-1:0] read_class;

  // The egress reads only entry 0 of each head cache and times the store's
  // read data by its own tags. The counts serve the checker.
  // verilator lint_off UNUSEDSIGNAL
  wire                                      store_rd_data_valid;
  wire    [                           CW:0] store_free_count;
  wire    [         PAL_CLASSES*(CW+1)-1:0] queue_len;
  // verilator lint_on UNUSEDSIGNAL

  integer                                   c;

  // Continue the class's slot stream behind the held slots
  assign acc       = rc_acc_valid & ~lk_flush;
  assign acc_total = {{(TOTAL_W - PART_W) {1'b0}}, part_count} + {1'b0, rc_acc_slots};
  assign acc_cells = acc_total[TOTAL_W-1:PART_W];

  always @(*) begin
    acc_stream = {STREAM_BITS{1'b0}};
    case (part_count)
      2'd0: acc_stream[PAL_PAYLOAD_BITS-1:0] = rc_acc_payload;
      2'd1:
      acc_stream[PAL_PAYLOAD_BITS+PAL_SLOT_BITS-1:0] = {
        rc_acc_payload, part_data[PAL_SLOT_BITS-1:0]
      };
      2'd2:
      acc_stream[PAL_PAYLOAD_BITS+2*PAL_SLOT_BITS-1:0] = {
        rc_acc_payload, part_data[2*PAL_SLOT_BITS-1:0]
      };
      default: acc_stream[PAL_PAYLOAD_BITS+PART_BITS-1:0] = {rc_acc_payload, part_data};
    endcase
  end

  // Keep the slots past the last completed cell
  always @(*) begin
    case (acc_cells)
      3'd0: acc_part = acc_stream[0+:PART_BITS];
      3'd1: acc_part = acc_stream[PAL_CELL_BITS+:PART_BITS];
      3'd2: acc_part = acc_stream[2*PAL_CELL_BITS+:PART_BITS];
      3'd3: acc_part = acc_stream[3*PAL_CELL_BITS+:PART_BITS];
      default: acc_part = acc_stream[4*PAL_CELL_BITS+:PART_BITS];
    endcase
  end

  // Accept a flit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_count <= {PART_W{1'b0}};
      hold_left  <= {CELLS_W{1'b0}};
      hold_index <= {INDEX_W{1'b0}};
      hold_class <= {PAL_CLASS_W{1'b0}};
      hold_eop   <= {PAL_NEW_CELLS{1'b0}};
    end else if (lk_flush) begin
      part_count <= {PART_W{1'b0}};
      hold_left  <= {CELLS_W{1'b0}};
    end else if (acc) begin
      part_count <= acc_total[PART_W-1:0];
      hold_left  <= acc_cells;
      hold_index <= {INDEX_W{1'b0}};
      hold_class <= rc_acc_class;
      hold_eop   <= rc_acc_eop;
    end else if (store_wr_fire) begin
      hold_left  <= hold_left - 1'b1;
      hold_index <= hold_index + 1'b1;
      hold_eop   <= {1'b0, hold_eop[PAL_NEW_CELLS-1:1]};
    end
  end

  // Completed cells stay in place and are picked by index, so the 2,048-bit
  // register neither shifts on every write nor forms direct flop-to-flop
  // hold paths
  always @(posedge clk) begin
    if (acc) begin
      part_data <= acc_part;
      hold_data <= acc_stream[HOLD_BITS-1:0];
    end
  end

  assign hold_cell = hold_data[hold_index*PAL_CELL_BITS+:PAL_CELL_BITS];

  // Write one completed cell per cycle
  assign store_wr_valid = (hold_left != {CELLS_W{1'b0}}) & ~lk_flush;
  assign store_wr_fire = store_wr_valid & store_wr_ready;

  // Enqueue the cell written last cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid_s1 <= 1'b0;
      enq_class_s1 <= {PAL_CLASS_W{1'b0}};
      enq_cell_s1  <= {CW{1'b0}};
      enq_eop_s1   <= 1'b0;
    end else begin
      enq_valid_s1 <= store_wr_fire;
      if (store_wr_fire) begin
        enq_class_s1 <= hold_class;
        enq_cell_s1  <= store_wr_cell;
        enq_eop_s1   <= hold_eop[0];
      end
    end
  end

  assign queue_enq_valid = enq_valid_s1 & ~lk_flush;

  // Count cells held per class
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= {(PAL_CLASSES * PAL_ALLOC_W) {1'b0}};
    end else if (lk_flush) begin
      used <= {(PAL_CLASSES * PAL_ALLOC_W) {1'b0}};
    end else begin
      for (c = 0; c < PAL_CLASSES; c = c + 1) begin
        used[c*PAL_ALLOC_W+:PAL_ALLOC_W] <= used[c*PAL_ALLOC_W+:PAL_ALLOC_W]
            + ((acc && rc_acc_class == c[PAL_CLASS_W-1:0]) ? {{(PAL_ALLOC_W - CELLS_W) {1'b0}}, acc_cells} : {PAL_ALLOC_W{1'b0}})
            - ((read_taken && read_class == c[PAL_CLASS_W-1:0]) ? {{(PAL_ALLOC_W-1){1'b0}}, 1'b1} : {PAL_ALLOC_W{1'b0}});
      end
    end
  end

  assign rb_used = used;

  // Pick entry 0 of each head cache
  always @(*) begin
    for (c = 0; c < PAL_CLASSES; c = c + 1) begin
      head_cell[c*CW+:CW] = queue_head_cell[c*PAL_HEAD_VIS*CW+:CW];
      head_eop[c] = queue_head_eop[c*PAL_HEAD_VIS];
    end
  end

  pal_cell_store #(
      .CELLS     (PAL_RX_CELLS),
      .CELL_W    (PAL_RX_CELL_W),
      .BANKS     (PAL_RX_BANKS),
      .BANK_W    (PAL_RX_BANK_W),
      .WRITE_WINS(1),
      .FREES     (1)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (lk_flush),
      .wr_valid     (store_wr_valid),
      .wr_data      (hold_cell),
      .wr_ready     (store_wr_ready),
      .wr_cell      (store_wr_cell),
      .rd_valid     (store_rd_valid),
      .rd_cell      (store_rd_cell),
      .rd_ready     (store_rd_ready),
      .rd_data_valid(store_rd_data_valid),
      .rd_data      (store_rd_data),
      .free_valid   (store_free_valid),
      .free_cell    (store_free_cell),
      .free_count   (store_free_count)
  );

  pal_cell_queue #(
      .CELLS  (PAL_RX_CELLS),
      .CELL_W (PAL_RX_CELL_W),
      .CLASSES(PAL_CLASSES)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (lk_flush),
      .enq_valid (queue_enq_valid),
      .enq_class (enq_class_s1),
      .enq_cell  (enq_cell_s1),
      .enq_eop   (enq_eop_s1),
      .deq_valid (queue_deq_valid),
      .deq_class (queue_deq_class),
      .deq_count (ONE_CELL),
      .head_count(queue_head_count),
      .head_cell (queue_head_cell),
      .head_eop  (queue_head_eop),
      .q_len     (queue_len)
  );

  pal_rxbuf_egress u_egress (
      .clk             (clk),
      .rst_n           (rst_n),
      .lk_flush        (lk_flush),
      .head_count      (queue_head_count),
      .head_cell       (head_cell),
      .head_eop        (head_eop),
      .deq_valid       (queue_deq_valid),
      .deq_class       (queue_deq_class),
      .rd_valid        (store_rd_valid),
      .rd_cell         (store_rd_cell),
      .rd_ready        (store_rd_ready),
      .rd_data         (store_rd_data),
      .read_taken      (read_taken),
      .read_class      (read_class),
      .free_valid      (store_free_valid),
      .free_cell       (store_free_cell),
      .rb_release_valid(rb_release_valid),
      .rb_release_class(rb_release_class),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tid      (m_axis_tid),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tuser    (m_axis_tuser),
      .m_xoff          (m_xoff)
  );

endmodule
