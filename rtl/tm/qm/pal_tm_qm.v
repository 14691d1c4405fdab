// Traffic manager queue manager

module pal_tm_qm (
    clk,
    rst_n,
    ti_enq_valid_s3,
    ti_enq_queue_s3,
    ti_enq_cells_s3,
    ti_enq_bytes_s3,
    tb_rd0_valid,
    tb_rd0_side,
    tb_rd0_tag,
    tb_rd1_valid,
    tb_rd1_side,
    tb_rd1_tag,
    tr_queue_sel,
    tq_ready,
    tq_ready2,
    tq_head,
    tq_occ_cells,
    tq_occ_pkts,
    tq_occ_bytes
);

  `include "pal_tm_params.vh"
  `include "pal_tm_cell.vh"

  localparam QUEUES = PAL_TM_QUEUES;
  localparam QUEUE_W = PAL_TM_QUEUE_W;
  localparam CELL_W = PAL_TM_CELL_W;
  localparam CNT_W = PAL_TM_CELL_CNT_W;
  localparam PKT_W = PAL_TM_PKT_CNT_W;
  localparam QBYTE_W = PAL_TM_QBYTE_W;
  localparam SIDE_W = PAL_TM_SIDE_W;
  localparam TAG_W = PAL_TM_TAG_W;

  localparam [CNT_W-1:0] CELL_ONE = 1;
  localparam [PKT_W-1:0] PKT_ONE = 1;
  localparam [QBYTE_W-1:0] FULL_CELL_BYTES = PAL_TM_BEAT_BYTES;
  localparam [QBYTE_W-1:0] BYTE_ONE = 1;

  input wire clk;
  input wire rst_n;

  // Enqueue from the ingress
  input wire ti_enq_valid_s3;
  input wire [QUEUE_W-1:0] ti_enq_queue_s3;
  input wire [PAL_TM_PKT_CELL_W-1:0] ti_enq_cells_s3;
  input wire [PAL_TM_LEN_W-1:0] ti_enq_bytes_s3;

  // Port read returns
  input wire tb_rd0_valid;
  input wire [SIDE_W-1:0] tb_rd0_side;
  input wire [TAG_W-1:0] tb_rd0_tag;
  input wire tb_rd1_valid;
  input wire [SIDE_W-1:0] tb_rd1_side;
  input wire [TAG_W-1:0] tb_rd1_tag;

  // Occupancy window
  input wire [QUEUE_W-1:0] tr_queue_sel;

  // Scheduler view
  output reg [QUEUES-1:0] tq_ready;
  output reg [QUEUES-1:0] tq_ready2;
  output wire [QUEUES*CELL_W-1:0] tq_head;

  // Register view
  output reg [CNT_W-1:0] tq_occ_cells;
  output reg [PKT_W-1:0] tq_occ_pkts;
  output reg [QBYTE_W-1:0] tq_occ_bytes;

  // Return fields
  wire [QUEUE_W-1:0] rd0_queue;
  wire [QUEUE_W-1:0] rd1_queue;
  wire rd0_eop;
  wire rd1_eop;
  wire [CELL_W-1:0] rd0_next;
  wire [CELL_W-1:0] rd1_next;
  wire [QBYTE_W-1:0] rd0_bytes;
  wire [QBYTE_W-1:0] rd1_bytes;

  assign rd0_queue = tb_rd0_tag[PAL_TM_TAG_QUEUE_LSB+:PAL_TM_TAG_QUEUE_W];
  assign rd1_queue = tb_rd1_tag[PAL_TM_TAG_QUEUE_LSB+:PAL_TM_TAG_QUEUE_W];
  assign rd0_eop = tb_rd0_side[PAL_TM_SIDE_EOP_BIT];
  assign rd1_eop = tb_rd1_side[PAL_TM_SIDE_EOP_BIT];
  assign rd0_next = tb_rd0_side[PAL_TM_SIDE_NEXT_LSB+:PAL_TM_SIDE_NEXT_W];
  assign rd1_next = tb_rd1_side[PAL_TM_SIDE_NEXT_LSB+:PAL_TM_SIDE_NEXT_W];

  // Bytes leaving with each returned cell
  assign rd0_bytes = rd0_eop
      ? {{(QBYTE_W - PAL_TM_SIDE_BYTES_W) {1'b0}}, tb_rd0_side[PAL_TM_SIDE_BYTES_LSB+:PAL_TM_SIDE_BYTES_W]} + BYTE_ONE
      : FULL_CELL_BYTES;
  assign rd1_bytes = rd1_eop
      ? {{(QBYTE_W - PAL_TM_SIDE_BYTES_W) {1'b0}}, tb_rd1_side[PAL_TM_SIDE_BYTES_LSB+:PAL_TM_SIDE_BYTES_W]} + BYTE_ONE
      : FULL_CELL_BYTES;

  // Per-queue state
  reg [ CELL_W-1:0] head_q [0:QUEUES-1];
  reg [  PKT_W-1:0] pkts_q [0:QUEUES-1];
  reg [  CNT_W-1:0] cells_q[0:QUEUES-1];
  reg [QBYTE_W-1:0] bytes_q[0:QUEUES-1];

  genvar q;
  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : g_queue
      localparam [QUEUE_W-1:0] QUEUE_ID = q;
      localparam [CELL_W-1:0] RESET_HEAD = q;

      wire enq_hit;
      wire rd0_hit;
      wire rd1_hit;
      wire eop_hit;
      wire [CELL_W-1:0] eop_next;
      wire [QBYTE_W-1:0] bytes_out;
      wire [PKT_W-1:0] pkts_next;
      wire [CNT_W-1:0] cells_in;
      wire [QBYTE_W-1:0] bytes_in;

      assign enq_hit = ti_enq_valid_s3 && (ti_enq_queue_s3 == QUEUE_ID);
      assign rd0_hit = tb_rd0_valid && (rd0_queue == QUEUE_ID);
      assign rd1_hit = tb_rd1_valid && (rd1_queue == QUEUE_ID);

      // One read of a queue returns per cycle, because a port has one read in flight
      assign eop_hit = (rd0_hit && rd0_eop) || (rd1_hit && rd1_eop);
      assign eop_next = rd1_hit ? rd1_next : rd0_next;
      assign bytes_out = rd1_hit ? rd1_bytes : (rd0_hit ? rd0_bytes : {QBYTE_W{1'b0}});

      assign cells_in = enq_hit ? {{(CNT_W - PAL_TM_PKT_CELL_W) {1'b0}}, ti_enq_cells_s3} : {CNT_W{1'b0}};
      assign bytes_in = enq_hit ? {{(QBYTE_W - PAL_TM_LEN_W) {1'b0}}, ti_enq_bytes_s3} : {QBYTE_W{1'b0}};

      // Enqueue and a last return on one queue both apply
      assign pkts_next = pkts_q[q] + (enq_hit ? PKT_ONE : {PKT_W{1'b0}})
          - (eop_hit ? PKT_ONE : {PKT_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q[q] <= RESET_HEAD;
          pkts_q[q] <= {PKT_W{1'b0}};
          cells_q[q] <= {CNT_W{1'b0}};
          bytes_q[q] <= {QBYTE_W{1'b0}};
          tq_ready[q] <= 1'b0;
          tq_ready2[q] <= 1'b0;
        end else begin
          if (eop_hit) head_q[q] <= eop_next;
          pkts_q[q] <= pkts_next;
          cells_q[q] <= cells_q[q] + cells_in - ((rd0_hit || rd1_hit) ? CELL_ONE : {CNT_W{1'b0}});
          bytes_q[q] <= bytes_q[q] + bytes_in - bytes_out;
          tq_ready[q] <= (pkts_next != {PKT_W{1'b0}});
          tq_ready2[q] <= (pkts_next > PKT_ONE);
        end
      end

      assign tq_head[q*CELL_W+:CELL_W] = head_q[q];
    end
  endgenerate

  // Register the window's queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_occ_cells <= {CNT_W{1'b0}};
      tq_occ_pkts  <= {PKT_W{1'b0}};
      tq_occ_bytes <= {QBYTE_W{1'b0}};
    end else begin
      tq_occ_cells <= cells_q[tr_queue_sel];
      tq_occ_pkts  <= pkts_q[tr_queue_sel];
      tq_occ_bytes <= bytes_q[tr_queue_sel];
    end
  end

endmodule
