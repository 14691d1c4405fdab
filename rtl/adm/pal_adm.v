// Admission and transmit buffer

module pal_adm (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tid,
    s_axis_tlast,
    die_credit_valid,
    die_credit_class,
    lk_cfg_min,
    lk_cfg_alpha,
    lk_cfg_cap,
    lk_cfg_be_max,
    pk_deq_valid,
    pk_deq_class,
    pk_deq_count,
    pk_rd_valid,
    pk_rd_cell,
    pk_free_valid,
    pk_free_cell,
    pk_free_class,
    rp_free_valid,
    rp_free_cell,
    rp_free_class,
    adm_q_count,
    adm_q_cell,
    adm_q_eop,
    adm_rd_data,
    adm_be_drop,
    adm_oversize,
    adm_credit_err
);

  `include "pal_params.vh"
  `include "pal_regs.vh"

  localparam COUNT_W = 3;
  localparam RP_FREES = 4;

  input wire clk;
  input wire rst_n;

  // Ingress stream and die credits
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [PAL_DATA_W-1:0] s_axis_tdata;
  input wire [PAL_CLASS_W-1:0] s_axis_tid;
  input wire s_axis_tlast;
  output wire die_credit_valid;
  output wire [PAL_CLASS_W-1:0] die_credit_class;

  // Configuration
  input wire [PAL_CLASSES*PAL_COUNT_W-1:0] lk_cfg_min;
  input wire [PAL_CLASSES*PAL_ALPHA_W-1:0] lk_cfg_alpha;
  input wire [PAL_CLASSES*PAL_COUNT_W-1:0] lk_cfg_cap;
  input wire [PAL_COUNT_W-1:0] lk_cfg_be_max;

  // Packer and replay controller
  input wire pk_deq_valid;
  input wire [PAL_CLASS_W-1:0] pk_deq_class;
  input wire [COUNT_W-1:0] pk_deq_count;
  input wire pk_rd_valid;
  input wire [PAL_TX_CELL_W-1:0] pk_rd_cell;
  input wire pk_free_valid;
  input wire [PAL_TX_CELL_W-1:0] pk_free_cell;
  input wire [PAL_CLASS_W-1:0] pk_free_class;
  input wire [RP_FREES-1:0] rp_free_valid;
  input wire [RP_FREES*PAL_TX_CELL_W-1:0] rp_free_cell;
  input wire [PAL_CLASS_W-1:0] rp_free_class;

  // Head caches, read data and events
  output wire [PAL_CLASSES*PAL_HEAD_CNT_W-1:0] adm_q_count;
  output wire [PAL_CLASSES*PAL_HEAD_VIS*PAL_TX_CELL_W-1:0] adm_q_cell;
  output wire [PAL_CLASSES*PAL_HEAD_VIS-1:0] adm_q_eop;
  output wire [PAL_CELL_BITS-1:0] adm_rd_data;
  output reg adm_be_drop;
  output reg adm_oversize;
  output reg adm_credit_err;

  localparam BEAT_W = PAL_DATA_W + PAL_CLASS_W + 1;
  localparam SKID_W = BEAT_W + 1;
  localparam UW = PAL_COUNT_W;
  localparam FREES = RP_FREES + 1;
  localparam BE_CLASSES = PAL_CLASSES - PAL_LOSSLESS;
  localparam [UW-1:0] ONE = {{(UW - 1) {1'b0}}, 1'b1};

  // Best-effort packet states
  localparam BE_W = 2;
  localparam [BE_W-1:0] BE_IDLE = 2'd0;
  localparam [BE_W-1:0] BE_PASS = 2'd1;
  localparam [BE_W-1:0] BE_DROP = 2'd2;
  localparam [BE_W-1:0] BE_CUT = 2'd3;

  // Count the credits the die holds, from the edge that samples each one
  // to the edge at which a beat uses it. A beat is judged at the edge it
  // transfers and carries the answer through the skid buffer, so a credit
  // issued while it waits is never its own.
  wire [PAL_LOSSLESS-1:0] cred_sampled;
  wire [PAL_LOSSLESS-1:0] cred_port;
  wire [PAL_LOSSLESS-1:0] cred_spend;
  reg [UW-1:0] cred_held[0:PAL_LOSSLESS-1];
  reg [PAL_LOSSLESS-1:0] cred_held_any;
  wire port_take = s_axis_tvalid && s_axis_tready;

  genvar d;
  generate
    for (d = 0; d < PAL_LOSSLESS; d = d + 1) begin : g_held
      wire [PAL_CLASS_W-1:0] cls = d[PAL_CLASS_W-1:0];
      wire [UW-1:0] held_more = cred_held[d] + ONE;
      wire [UW-1:0] held_less = cred_held[d] - ONE;
      wire held_many = cred_held[d][UW-1:1] != {(UW - 1) {1'b0}};
      assign cred_sampled[d] = die_credit_valid && (die_credit_class == cls);
      assign cred_port[d] = cred_held_any[d] || cred_sampled[d];
      assign cred_spend[d] = port_take && (s_axis_tid == cls) && cred_port[d];
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cred_held[d]     <= {UW{1'b0}};
          cred_held_any[d] <= 1'b0;
        end else if (cred_sampled[d] && !cred_spend[d]) begin
          cred_held[d]     <= held_more;
          cred_held_any[d] <= 1'b1;
        end else if (cred_spend[d] && !cred_sampled[d]) begin
          cred_held[d]     <= held_less;
          cred_held_any[d] <= held_many;
        end
      end
    end
  endgenerate

  // Pad the credit flags to every class, so a best-effort class reads a zero
  wire [PAL_CLASSES-1:0] cred_port_all = {{BE_CLASSES{1'b0}}, cred_port};
  wire                   port_credited = cred_port_all[s_axis_tid];

  // Ingress skid buffer
  wire                   beat_valid;
  wire                   beat_ready;
  wire [     SKID_W-1:0] beat;

  pal_skid #(
      .WIDTH(SKID_W)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axis_tvalid),
      .in_ready (s_axis_tready),
      .in_data  ({s_axis_tlast, s_axis_tid, s_axis_tdata, port_credited}),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat)
  );

  wire credited = beat[0];
  wire [PAL_DATA_W-1:0] beat_data = beat[PAL_DATA_W:1];
  wire [PAL_CLASS_W-1:0] beat_class = beat[PAL_DATA_W+1+:PAL_CLASS_W];
  wire beat_last = beat[BEAT_W];
  wire beat_lossless = beat_class < PAL_LOSSLESS;
  wire be_index = beat_class[0];

  // Best-effort state of the beat's class. The rest is the count of reserved
  // cells left after the beat's own cell.
  reg [BE_W-1:0] be_state[0:BE_CLASSES-1];
  reg [UW-1:0] be_rest[0:BE_CLASSES-1];
  wire [BE_W-1:0] beat_state = be_state[be_index];
  wire [UW-1:0] beat_rest = be_rest[be_index];

  // Packet limit less one, registered in the accounting
  wire [UW-1:0] be_max_less;

  // Accounting
  wire req_valid;
  wire req_hold;
  wire credit_turn;
  wire req_ok;
  wire req_ready;
  wire use_valid;

  // Store write port
  wire wr_valid;
  wire wr_ready;
  wire [PAL_TX_CELL_W-1:0] wr_cell;
  wire wr_fire = wr_valid && wr_ready;

  // Admit a beat unless the minimum of its class is changing, or it would
  // ask for a grant in a cycle given to die credits
  wire be_first = !beat_lossless && (beat_state == BE_IDLE);
  wire beat_go = beat_valid && !req_hold &&
      !(credit_turn && ((beat_lossless && !credited) || be_first));
  wire be_pass = !beat_lossless && (beat_state == BE_PASS);

  assign req_valid = beat_go && ((beat_lossless && !credited) || be_first);
  assign wr_valid = beat_go && (credited || ((beat_lossless || be_first) && req_ok) || be_pass);
  assign req_ready = req_valid && (!beat_lossless || wr_ready);
  // Spend the credit on the write's own terms, since a credited beat never
  // waits for a grant and the answer to a request is late in the cycle
  assign use_valid = credited && beat_go && wr_ready;
  assign beat_ready = beat_go && (wr_fire || (!beat_lossless &&
      ((be_first && !req_ok) || (beat_state == BE_DROP) || (beat_state == BE_CUT))));

  // Return the reservation at the last written beat. A one-cell packet
  // returns at its first beat, and only when it is granted, so the
  // accounting takes the two cases apart and the answer enters last.
  wire ret_pass = beat_go && be_pass && wr_ready && beat_last;
  wire ret_first = beat_go && be_first && wr_ready && beat_last;

  // Grant and return as they happen, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire req_take = req_ready && req_ok;
  wire ret_valid = ret_pass || (ret_first && req_ok);
  /* verilator lint_on UNUSEDSIGNAL */

  // Cut the packet at its reservation
  wire [UW-1:0] rest_now = be_first ? be_max_less : beat_rest;
  wire rest_zero = rest_now == {UW{1'b0}};
  wire beat_eop = beat_last || (!beat_lossless && rest_zero);

  // Form the reservation left in each best-effort class, and the count after
  // one more cell, before the beat's class is decoded
  wire [BE_CLASSES*UW-1:0] class_rest;
  wire [UW-1:0] class_rest_less[0:BE_CLASSES-1];
  genvar r;
  generate
    for (r = 0; r < BE_CLASSES; r = r + 1) begin : g_rest
      wire [UW-1:0] rest = (be_state[r] == BE_IDLE) ? be_max_less : be_rest[r];
      assign class_rest[r*UW+:UW] = rest;
      assign class_rest_less[r]   = rest - ONE;
    end
  endgenerate

  pal_adm_acct u_acct (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_min         (lk_cfg_min),
      .cfg_alpha       (lk_cfg_alpha),
      .cfg_cap         (lk_cfg_cap),
      .cfg_be_max      (lk_cfg_be_max),
      .be_max_less     (be_max_less),
      .req_valid       (req_valid),
      .req_class       (beat_class),
      .req_be          (!beat_lossless),
      .req_hold        (req_hold),
      .credit_turn     (credit_turn),
      .req_ok          (req_ok),
      .req_ready       (req_ready),
      .use_valid       (use_valid),
      .use_class       (beat_class),
      .ret_pass        (ret_pass),
      .ret_first       (ret_first),
      .ret_amount      (class_rest),
      .rp_free_valid   (rp_free_valid),
      .rp_free_class   (rp_free_class),
      .pk_free_valid   (pk_free_valid),
      .pk_free_class   (pk_free_class),
      .die_credit_valid(die_credit_valid),
      .die_credit_class(die_credit_class)
  );


  // Track best-effort packets
  integer            b;
  reg     [BE_W-1:0] state_next;
  reg     [  UW-1:0] rest_next;
  reg                drop_now;
  reg                cut_now;

  always @(*) begin
    state_next = beat_state;
    rest_next  = beat_rest;
    drop_now   = 1'b0;
    cut_now    = 1'b0;
    if (beat_go && !beat_lossless) begin
      case (beat_state)
        BE_IDLE: begin
          if (!req_ok) begin
            drop_now   = 1'b1;
            state_next = beat_last ? BE_IDLE : BE_DROP;
          end else if (!wr_ready) begin
            state_next = BE_PASS;
            rest_next  = rest_now;
          end else begin
            rest_next = class_rest_less[be_index];
            if (beat_last) begin
              state_next = BE_IDLE;
            end else if (rest_zero) begin
              cut_now    = 1'b1;
              state_next = BE_CUT;
            end else begin
              state_next = BE_PASS;
            end
          end
        end
        BE_PASS: begin
          if (wr_ready) begin
            rest_next = class_rest_less[be_index];
            if (beat_last) begin
              state_next = BE_IDLE;
            end else if (rest_zero) begin
              cut_now    = 1'b1;
              state_next = BE_CUT;
            end
          end
        end
        default: begin
          if (beat_last) state_next = BE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < BE_CLASSES; b = b + 1) begin
        be_state[b] <= BE_IDLE;
        be_rest[b]  <= {UW{1'b0}};
      end
    end else if (beat_go && !beat_lossless) begin
      be_state[be_index] <= state_next;
      be_rest[be_index]  <= rest_next;
    end
  end

  // Register event pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_be_drop    <= 1'b0;
      adm_oversize   <= 1'b0;
      adm_credit_err <= 1'b0;
    end else begin
      adm_be_drop    <= drop_now;
      adm_oversize   <= cut_now;
      adm_credit_err <= beat_lossless && !credited && wr_fire;
    end
  end

  // Store and queue status, read only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                     store_rd_ready;
  wire                                     store_rd_data_valid;
  wire [                  PAL_TX_CELL_W:0] store_free_count;
  wire [PAL_CLASSES*(PAL_TX_CELL_W+1)-1:0] queue_len;
  /* verilator lint_on UNUSEDSIGNAL */

  // Cell store
  pal_cell_store #(
      .CELLS     (PAL_TX_CELLS),
      .CELL_W    (PAL_TX_CELL_W),
      .BANKS     (PAL_TX_BANKS),
      .BANK_W    (PAL_TX_BANK_W),
      .WRITE_WINS(0),
      .FREES     (FREES)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (1'b0),
      .wr_valid     (wr_valid),
      .wr_data      (beat_data),
      .wr_ready     (wr_ready),
      .wr_cell      (wr_cell),
      .rd_valid     (pk_rd_valid),
      .rd_cell      (pk_rd_cell),
      .rd_ready     (store_rd_ready),
      .rd_data_valid(store_rd_data_valid),
      .rd_data      (adm_rd_data),
      .free_valid   ({pk_free_valid, rp_free_valid}),
      .free_cell    ({pk_free_cell, rp_free_cell}),
      .free_count   (store_free_count)
  );

  // Enqueue one cycle after the write
  reg                     enq_valid_s1;
  reg [  PAL_CLASS_W-1:0] enq_class_s1;
  reg [PAL_TX_CELL_W-1:0] enq_cell_s1;
  reg                     enq_eop_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) enq_valid_s1 <= 1'b0;
    else enq_valid_s1 <= wr_fire;
  end

  always @(posedge clk) begin
    enq_class_s1 <= beat_class;
    enq_cell_s1  <= wr_cell;
    enq_eop_s1   <= beat_eop;
  end

  pal_cell_queue #(
      .CELLS  (PAL_TX_CELLS),
      .CELL_W (PAL_TX_CELL_W),
      .CLASSES(PAL_CLASSES)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .enq_valid (enq_valid_s1),
      .enq_class (enq_class_s1),
      .enq_cell  (enq_cell_s1),
      .enq_eop   (enq_eop_s1),
      .deq_valid (pk_deq_valid),
      .deq_class (pk_deq_class),
      .deq_count (pk_deq_count),
      .head_count(adm_q_count),
      .head_cell (adm_q_cell),
      .head_eop  (adm_q_eop),
      .q_len     (queue_len)
  );

endmodule
