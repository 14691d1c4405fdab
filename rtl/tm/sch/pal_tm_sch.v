// Traffic manager scheduler and read engine

module pal_tm_sch (
    clk,
    rst_n,
    pause,
    tq_ready,
    tq_ready2,
    tq_head,
    tb_rd0_valid,
    tb_rd0_side,
    tb_rd0_tag,
    tb_rd1_valid,
    tb_rd1_side,
    tb_rd1_tag,
    tb_walk_urgent,
    ti_wr_bank_valid_s2,
    ti_wr_bank_s2,
    to_room,
    to_low,
    to_choose,
    tr_sp,
    tr_quantum,
    tr_port_rate,
    tr_port_burst,
    tr_qcfg_wr,
    tr_qcfg_rate,
    tr_qcfg_burst,
    tr_queue_sel,
    ts_rd0_valid,
    ts_rd0_cell,
    ts_rd0_tag,
    ts_rd1_valid,
    ts_rd1_cell,
    ts_rd1_tag,
    ts_qcfg_rate,
    ts_qcfg_burst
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
  localparam CELL_W = PAL_TM_CELL_W;
  localparam BANK_W = PAL_TM_BANK_W;
  localparam SIDE_W = PAL_TM_SIDE_W;
  localparam TAG_W = PAL_TM_TAG_W;
  localparam RATE_W = PAL_TM_RATE_W;
  localparam BURST_W = PAL_TM_BURST_W;
  localparam QUANTUM_W = PAL_TM_QUANTUM_W;
  localparam TICK_W = PAL_TM_TICK_W;
  localparam BYTES_W = PAL_TM_SIDE_BYTES_W + 1;

  localparam [BYTES_W-1:0] FULL_CELL = PAL_TM_BEAT_BYTES;
  localparam [BYTES_W-1:0] BYTES_ONE = 1;
  localparam [TICK_W-1:0] TICK_ONE = 1;

  input wire clk;
  input wire rst_n;

  input wire [PAL_TM_PAUSE_W-1:0] pause;

  // Queue manager
  input wire [QUEUES-1:0] tq_ready;
  input wire [QUEUES-1:0] tq_ready2;
  input wire [QUEUES*CELL_W-1:0] tq_head;

  // Buffer
  input wire tb_rd0_valid;
  input wire [SIDE_W-1:0] tb_rd0_side;
  input wire [TAG_W-1:0] tb_rd0_tag;
  input wire tb_rd1_valid;
  input wire [SIDE_W-1:0] tb_rd1_side;
  input wire [TAG_W-1:0] tb_rd1_tag;
  input wire tb_walk_urgent;

  // Bank written in the next cycle
  input wire ti_wr_bank_valid_s2;
  input wire [BANK_W-1:0] ti_wr_bank_s2;

  // Port output
  input wire [PORTS-1:0] to_room;
  input wire [PORTS-1:0] to_low;
  input wire [PORTS-1:0] to_choose;

  // Settings
  input wire [CLASSES-1:0] tr_sp;
  input wire [CLASSES*QUANTUM_W-1:0] tr_quantum;
  input wire [PORTS*RATE_W-1:0] tr_port_rate;
  input wire [PORTS*BURST_W-1:0] tr_port_burst;
  input wire tr_qcfg_wr;
  input wire [RATE_W-1:0] tr_qcfg_rate;
  input wire [BURST_W-1:0] tr_qcfg_burst;
  input wire [QUEUE_W-1:0] tr_queue_sel;

  // Reads
  output reg ts_rd0_valid;
  output reg [CELL_W-1:0] ts_rd0_cell;
  output reg [TAG_W-1:0] ts_rd0_tag;
  output reg ts_rd1_valid;
  output reg [CELL_W-1:0] ts_rd1_cell;
  output reg [TAG_W-1:0] ts_rd1_tag;

  // Queue shaper settings of the selected queue
  output reg [RATE_W-1:0] ts_qcfg_rate;
  output reg [BURST_W-1:0] ts_qcfg_burst;

  // Register pause, sampled from here on
  reg [PAL_TM_PAUSE_W-1:0] pause_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pause_q <= {PAL_TM_PAUSE_W{1'b0}};
    else pause_q <= pause;
  end

  // Shaper refill interval
  reg [TICK_W-1:0] tick_count;
  reg tick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= {TICK_W{1'b0}};
      tick <= 1'b0;
    end else begin
      tick_count <= tick_count + TICK_ONE;
      tick <= (tick_count == {TICK_W{1'b1}});
    end
  end

  // Queue shaper settings, written through the indirect window
  reg [RATE_W-1:0] queue_rate[0:QUEUES-1];
  reg [BURST_W-1:0] queue_burst[0:QUEUES-1];
  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        queue_rate[q]  <= PAL_TM_RST_RATE;
        queue_burst[q] <= PAL_TM_RST_BURST;
      end
    end else if (tr_qcfg_wr) begin
      queue_rate[tr_queue_sel]  <= tr_qcfg_rate;
      queue_burst[tr_queue_sel] <= tr_qcfg_burst;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_qcfg_rate  <= PAL_TM_RST_RATE;
      ts_qcfg_burst <= PAL_TM_RST_BURST;
    end else begin
      ts_qcfg_rate  <= queue_rate[tr_queue_sel];
      ts_qcfg_burst <= queue_burst[tr_queue_sel];
    end
  end

  // Returns by port
  wire [BYTES_W-1:0] rd0_bytes;
  wire [BYTES_W-1:0] rd1_bytes;

  assign rd0_bytes = tb_rd0_side[PAL_TM_SIDE_EOP_BIT]
      ? {1'b0, tb_rd0_side[PAL_TM_SIDE_BYTES_LSB+:PAL_TM_SIDE_BYTES_W]} + BYTES_ONE : FULL_CELL;
  assign rd1_bytes = tb_rd1_side[PAL_TM_SIDE_EOP_BIT]
      ? {1'b0, tb_rd1_side[PAL_TM_SIDE_BYTES_LSB+:PAL_TM_SIDE_BYTES_W]} + BYTES_ONE : FULL_CELL;

  // Ports of the reads granted one to three cycles ago, by read slot. Stage
  // 1 is the cycle of the request, stage 3 that of its return.
  reg [PORTS-1:0] sent0_s1;
  reg [PORTS-1:0] sent1_s1;
  reg [PORTS-1:0] sent0_s2;
  reg [PORTS-1:0] sent1_s2;
  reg [PORTS-1:0] sent0_s3;
  reg [PORTS-1:0] sent1_s3;

  // Ports
  wire [PORTS-1:0] want;
  wire [PORTS*CELL_W-1:0] want_cell;
  wire [PORTS*CLASS_W-1:0] want_class;
  wire [PORTS*CLASS_W-1:0] cur_class;
  wire [PORTS-1:0] grant0;
  wire [PORTS-1:0] grant1;
  wire [PORTS-1:0] port_tokens;
  wire [QUEUES-1:0] queue_tokens;
  wire [PORTS-1:0] ret_valid;
  wire [PORTS-1:0] ret_eop;
  wire [PORTS*CELL_W-1:0] ret_next;
  wire [PORTS*BYTES_W-1:0] ret_bytes;

  genvar p;
  genvar c;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire hit0;
      wire hit1;

      // A port has one read in flight, so at most one return is its own. The
      // engine knows which port each return belongs to from its own reads
      // two cycles before, which keeps the tag decode off the next grant.
      assign hit0 = sent0_s3[p];
      assign hit1 = sent1_s3[p];
      assign ret_valid[p] = hit0 || hit1;
      assign ret_eop[p] = hit1 ? tb_rd1_side[PAL_TM_SIDE_EOP_BIT] : tb_rd0_side[PAL_TM_SIDE_EOP_BIT];
      assign ret_next[p*CELL_W+:CELL_W] = hit1 ? tb_rd1_side[PAL_TM_SIDE_NEXT_LSB+:PAL_TM_SIDE_NEXT_W]
          : tb_rd0_side[PAL_TM_SIDE_NEXT_LSB+:PAL_TM_SIDE_NEXT_W];
      assign ret_bytes[p*BYTES_W+:BYTES_W] = hit1 ? rd1_bytes : rd0_bytes;

      pal_tm_sch_port u_port (
          .clk         (clk),
          .rst_n       (rst_n),
          .ready       (tq_ready[p*CLASSES+:CLASSES]),
          .ready2      (tq_ready2[p*CLASSES+:CLASSES]),
          .pause       (pause_q[p*CLASSES+:CLASSES]),
          .queue_tokens(queue_tokens[p*CLASSES+:CLASSES]),
          .port_tokens (port_tokens[p]),
          .sp          (tr_sp),
          .quantum     (tr_quantum),
          .choose_ok   (to_choose[p]),
          .room        (to_room[p]),
          .heads       (tq_head[p*CLASSES*CELL_W+:CLASSES*CELL_W]),
          .ret_valid   (ret_valid[p]),
          .ret_eop     (ret_eop[p]),
          .ret_next    (ret_next[p*CELL_W+:CELL_W]),
          .ret_bytes   (ret_bytes[p*BYTES_W+:BYTES_W]),
          .grant       (grant0[p] || grant1[p]),
          .want        (want[p]),
          .want_cell   (want_cell[p*CELL_W+:CELL_W]),
          .want_class  (want_class[p*CLASS_W+:CLASS_W]),
          .cur_class   (cur_class[p*CLASS_W+:CLASS_W])
      );

      pal_tm_sch_bucket u_port_bucket (
          .clk         (clk),
          .rst_n       (rst_n),
          .tick        (tick),
          .rate        (tr_port_rate[p*RATE_W+:RATE_W]),
          .burst       (tr_port_burst[p*BURST_W+:BURST_W]),
          .charge      (ret_valid[p]),
          .charge_bytes(ret_bytes[p*BYTES_W+:BYTES_W]),
          .has_tokens  (port_tokens[p])
      );

      for (c = 0; c < CLASSES; c = c + 1) begin : g_queue
        pal_tm_sch_bucket u_queue_bucket (
            .clk         (clk),
            .rst_n       (rst_n),
            .tick        (tick),
            .rate        (queue_rate[p*CLASSES+c]),
            .burst       (queue_burst[p*CLASSES+c]),
            .charge      (ret_valid[p] && (cur_class[p*CLASS_W+:CLASS_W] == c[CLASS_W-1:0])),
            .charge_bytes(ret_bytes[p*BYTES_W+:BYTES_W]),
            .has_tokens  (queue_tokens[p*CLASSES+c])
        );
      end
    end
  endgenerate

  // Read engine: two reads to banks other than each other's and the write's
  wire [PORTS-1:0] bank_ok;
  wire [PORTS*BANK_W-1:0] want_bank;

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_bank
      assign want_bank[p*BANK_W+:BANK_W] = want_cell[p*CELL_W+PAL_TM_CELL_BANK_LSB+:BANK_W];
      assign bank_ok[p] = !(ti_wr_bank_valid_s2 && (want_bank[p*BANK_W+:BANK_W] == ti_wr_bank_s2));
    end
  endgenerate

  reg [PORTS-1:0] after_last;
  wire [PORTS-1:0] able;
  wire [PORTS-1:0] first_pool;
  wire [PORTS-1:0] first_pick;
  wire [PORTS-1:0] second_able;
  wire [PORTS-1:0] second_pool;
  wire [PORTS-1:0] second_pick;
  wire [PORT_W-1:0] first_late;
  wire [PORT_W-1:0] first_early;
  wire [PORT_W-1:0] second_late;
  wire [PORT_W-1:0] second_early;
  wire [PORT_W-1:0] first_port;
  wire [PORT_W-1:0] second_port;
  wire first_late_found;
  wire first_found;
  wire second_late_found;
  wire second_found;

  // Round robin after the last granted port, low ports first: the first
  // requester after the last grant, else the first of all
  assign able = want & bank_ok;
  assign first_pool = (|(able & to_low)) ? (able & to_low) : able;

  pal_ffs #(
      .N(PORTS),
      .W(PORT_W)
  ) u_first_late (
      .in   (first_pool & after_last),
      .found(first_late_found),
      .index(first_late)
  );

  pal_ffs #(
      .N(PORTS),
      .W(PORT_W)
  ) u_first_early (
      .in   (first_pool),
      .found(first_found),
      .index(first_early)
  );

  assign first_port = first_late_found ? first_late : first_early;
  assign first_pick = first_found ? ({{(PORTS - 1) {1'b0}}, 1'b1} << first_port) : {PORTS{1'b0}};

  // Compare every pair of banks ahead of the first pick, so that the second
  // pick waits only on the one-hot first pick
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_second
      wire [PORTS-1:0] same_bank;
      genvar o;
      for (o = 0; o < PORTS; o = o + 1) begin : g_pair
        assign same_bank[o] = (want_bank[p*BANK_W+:BANK_W] == want_bank[o*BANK_W+:BANK_W]);
      end
      assign second_able[p] = able[p] && !first_pick[p] && !(|(first_pick & same_bank))
          && (!tb_walk_urgent || to_low[p]);
    end
  endgenerate

  assign second_pool = (|(second_able & to_low)) ? (second_able & to_low) : second_able;

  pal_ffs #(
      .N(PORTS),
      .W(PORT_W)
  ) u_second_late (
      .in   (second_pool & after_last),
      .found(second_late_found),
      .index(second_late)
  );

  pal_ffs #(
      .N(PORTS),
      .W(PORT_W)
  ) u_second_early (
      .in   (second_pool),
      .found(second_found),
      .index(second_early)
  );

  assign second_port = second_late_found ? second_late : second_early;
  assign second_pick = second_found ? ({{(PORTS - 1) {1'b0}}, 1'b1} << second_port) : {PORTS{1'b0}};

  assign grant0 = first_pick;
  assign grant1 = second_pick;

  // Select each granted port's cell and class by its one-hot pick
  reg [CELL_W-1:0] first_cell;
  reg [CELL_W-1:0] second_cell;
  reg [CLASS_W-1:0] first_class;
  reg [CLASS_W-1:0] second_class;
  integer m;

  always @(*) begin
    first_cell   = {CELL_W{1'b0}};
    second_cell  = {CELL_W{1'b0}};
    first_class  = {CLASS_W{1'b0}};
    second_class = {CLASS_W{1'b0}};
    for (m = 0; m < PORTS; m = m + 1) begin
      first_cell   = first_cell | (want_cell[m*CELL_W+:CELL_W] & {CELL_W{first_pick[m]}});
      second_cell  = second_cell | (want_cell[m*CELL_W+:CELL_W] & {CELL_W{second_pick[m]}});
      first_class  = first_class | (want_class[m*CLASS_W+:CLASS_W] & {CLASS_W{first_pick[m]}});
      second_class = second_class | (want_class[m*CLASS_W+:CLASS_W] & {CLASS_W{second_pick[m]}});
    end
  end

  // Move the order on past the first grant, and track each slot's port to its return
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_last <= {PORTS{1'b0}};
      sent0_s1   <= {PORTS{1'b0}};
      sent1_s1   <= {PORTS{1'b0}};
      sent0_s2   <= {PORTS{1'b0}};
      sent1_s2   <= {PORTS{1'b0}};
      sent0_s3   <= {PORTS{1'b0}};
      sent1_s3   <= {PORTS{1'b0}};
    end else begin
      if (first_found)
        after_last <= ~(({{(PORTS - 1) {1'b0}}, 1'b1} << first_port << 1)
          - {{(PORTS - 1) {1'b0}}, 1'b1});
      sent0_s1 <= first_pick;
      sent1_s1 <= second_pick;
      sent0_s2 <= sent0_s1;
      sent1_s2 <= sent1_s1;
      sent0_s3 <= sent0_s2;
      sent1_s3 <= sent1_s2;
    end
  end

  // Register the granted reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_rd0_valid <= 1'b0;
      ts_rd1_valid <= 1'b0;
    end else begin
      ts_rd0_valid <= first_found;
      ts_rd1_valid <= second_found;
    end
  end

  always @(posedge clk) begin
    ts_rd0_cell <= first_cell;
    ts_rd0_tag  <= {1'b0, first_port, first_class};
    ts_rd1_cell <= second_cell;
    ts_rd1_tag  <= {1'b0, second_port, second_class};
  end

endmodule
