// Per-class cell queues with head caches

module pal_cell_queue #(
    parameter CELLS   = 2048,
    parameter CELL_W  = 11,
    parameter CLASSES = 8
) (
    clk,
    rst_n,
    clear,
    enq_valid,
    enq_class,
    enq_cell,
    enq_eop,
    deq_valid,
    deq_class,
    deq_count,
    head_count,
    head_cell,
    head_eop,
    q_len
);

  `include "pal_params.vh"

  localparam CLASS_W = (CLASSES > 4) ? 3 : (CLASSES > 2) ? 2 : 1;
  localparam CACHE = PAL_HEAD_CACHE;
  localparam CACHE_INDEX_W = 3;
  localparam VISIBLE = PAL_HEAD_VIS;
  localparam CNT_W = PAL_HEAD_CNT_W;
  localparam DEQ_W = 3;
  localparam ENTRY_W = CELL_W + 1;
  localparam LEN_W = CELL_W + 1;
  localparam [CNT_W-1:0] CACHE_FULL = CACHE;
  localparam [CNT_W-1:0] CACHE_LOW = VISIBLE;
  localparam [LEN_W-1:0] LEN_ONE = {{(LEN_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire enq_valid;
  input wire [CLASS_W-1:0] enq_class;
  input wire [CELL_W-1:0] enq_cell;
  input wire enq_eop;
  input wire deq_valid;
  input wire [CLASS_W-1:0] deq_class;
  input wire [DEQ_W-1:0] deq_count;
  output wire [CLASSES*CNT_W-1:0] head_count;
  output wire [CLASSES*VISIBLE*CELL_W-1:0] head_cell;
  output wire [CLASSES*VISIBLE-1:0] head_eop;
  output wire [CLASSES*LEN_W-1:0] q_len;

  // Head caches and list state
  reg  [  CNT_W-1:0] cache_count   [      0:CLASSES-1];
  reg  [ENTRY_W-1:0] cache_entry   [0:CLASSES*CACHE-1];
  reg  [  LEN_W-1:0] list_len      [      0:CLASSES-1];
  reg  [  LEN_W-1:0] queue_len     [      0:CLASSES-1];
  reg  [ CELL_W-1:0] list_head     [      0:CLASSES-1];
  reg                list_head_eop [      0:CLASSES-1];
  reg  [ CELL_W-1:0] list_tail     [      0:CLASSES-1];

  // Link read in flight
  reg                walk_pend_s1;
  reg  [CLASS_W-1:0] walk_class_s1;
  wire [ENTRY_W-1:0] link_rdata;

  // Choose the class to walk, emptiest caches first
  wire [CLASSES-1:0] walk_want;
  wire [CLASSES-1:0] walk_low;
  wire [CLASSES-1:0] walk_req;
  wire [CLASSES-1:0] walk_grant;
  wire               walk_valid;
  reg  [CLASS_W-1:0] walk_class;

  genvar g;
  generate
    for (g = 0; g < CLASSES; g = g + 1) begin : g_want
      assign walk_want[g] = (list_len[g] != {LEN_W{1'b0}}) && (cache_count[g] < CACHE_FULL);
      assign walk_low[g]  = walk_want[g] && (cache_count[g] < CACHE_LOW);
    end
  endgenerate

  assign walk_req = (|walk_low) ? walk_low : walk_want;

  pal_rr_arb #(
      .N(CLASSES)
  ) u_walk_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (walk_req),
      .advance    (1'b1),
      .grant      (walk_grant),
      .grant_valid(walk_valid)
  );

  integer c;
  always @(*) begin
    walk_class = {CLASS_W{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      if (walk_grant[c]) walk_class = c[CLASS_W-1:0];
    end
  end

  // List head, taken from the link read of the last cycle when one is due
  wire              head_from_ram;
  wire [CELL_W-1:0] walk_cell;
  wire              walk_eop;
  assign head_from_ram = walk_pend_s1 && (walk_class_s1 == walk_class);
  assign walk_cell = head_from_ram ? link_rdata[CELL_W-1:0] : list_head[walk_class];
  assign walk_eop = head_from_ram ? link_rdata[CELL_W] : list_head_eop[walk_class];

  // Enqueue goes straight to the cache when the list is empty and there is room
  wire enq_direct;
  wire enq_list;
  wire link_wen;
  assign enq_direct = enq_valid && (list_len[enq_class] == {LEN_W{1'b0}}) &&
      (cache_count[enq_class] < CACHE_FULL);
  assign enq_list = enq_valid && !enq_direct;
  assign link_wen = enq_list && (list_len[enq_class] != {LEN_W{1'b0}});

  pal_ram_1r1w #(
      .DEPTH (CELLS),
      .WIDTH (ENTRY_W),
      .ADDR_W(CELL_W)
  ) u_link (
      .clk  (clk),
      .ren  (walk_valid),
      .raddr(walk_cell),
      .rdata(link_rdata),
      .wen  (link_wen),
      .waddr(list_tail[enq_class]),
      .wdata({enq_eop, enq_cell})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_pend_s1  <= 1'b0;
      walk_class_s1 <= {CLASS_W{1'b0}};
    end else if (clear) begin
      walk_pend_s1 <= 1'b0;
    end else begin
      walk_pend_s1  <= walk_valid && (list_len[walk_class] > LEN_ONE);
      walk_class_s1 <= walk_class;
    end
  end

  // Per-class updates
  generate
    for (g = 0; g < CLASSES; g = g + 1) begin : g_class
      wire [CLASS_W-1:0] cls = g[CLASS_W-1:0];
      wire               walk_here = walk_valid && (walk_class == cls);
      wire               direct_here = enq_direct && (enq_class == cls);
      wire               list_here = enq_list && (enq_class == cls);
      wire               enq_here = enq_valid && (enq_class == cls);
      wire [  DEQ_W-1:0] deq_here = (deq_valid && (deq_class == cls)) ? deq_count : {DEQ_W{1'b0}};
      wire [  CNT_W-1:0] kept = cache_count[g] - {1'b0, deq_here};
      wire               push = walk_here || direct_here;
      wire [ENTRY_W-1:0] push_entry = walk_here ? {walk_eop, walk_cell} : {enq_eop, enq_cell};
      wire               ram_head = walk_pend_s1 && (walk_class_s1 == cls);

      // Shift out the dequeued entries and append the new one
      genvar e;
      for (e = 0; e < CACHE; e = e + 1) begin : g_entry
        wire [CNT_W-1:0] slot = e[CNT_W-1:0];
        wire [CACHE_INDEX_W-1:0] source = slot[CACHE_INDEX_W-1:0] + deq_here;
        always @(posedge clk) begin
          if (slot < kept) begin
            cache_entry[g*CACHE+e] <= cache_entry[g*CACHE+source];
          end else if ((slot == kept) && push) begin
            cache_entry[g*CACHE+e] <= push_entry;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cache_count[g] <= {CNT_W{1'b0}};
          list_len[g]    <= {LEN_W{1'b0}};
          queue_len[g]   <= {LEN_W{1'b0}};
        end else if (clear) begin
          cache_count[g] <= {CNT_W{1'b0}};
          list_len[g]    <= {LEN_W{1'b0}};
          queue_len[g]   <= {LEN_W{1'b0}};
        end else begin
          cache_count[g] <= kept + {{(CNT_W - 1) {1'b0}}, push};
          list_len[g] <= list_len[g] + {{(LEN_W - 1) {1'b0}}, list_here} -
              {{(LEN_W - 1) {1'b0}}, walk_here};
          queue_len[g] <= queue_len[g] + {{(LEN_W - 1) {1'b0}}, enq_here} -
              {{(LEN_W - DEQ_W) {1'b0}}, deq_here};
        end
      end

      // Head and tail pointers
      always @(posedge clk) begin
        if (list_here) list_tail[g] <= enq_cell;
        if (walk_here && (list_len[g] == LEN_ONE) && list_here) begin
          list_head[g]     <= enq_cell;
          list_head_eop[g] <= enq_eop;
        end else if (!walk_here && list_here && (list_len[g] == {LEN_W{1'b0}})) begin
          list_head[g]     <= enq_cell;
          list_head_eop[g] <= enq_eop;
        end else if (ram_head && !walk_here) begin
          list_head[g]     <= link_rdata[CELL_W-1:0];
          list_head_eop[g] <= link_rdata[CELL_W];
        end
      end

      // Outputs
      assign head_count[g*CNT_W+:CNT_W] = cache_count[g];
      assign q_len[g*LEN_W+:LEN_W] = queue_len[g];
      genvar v;
      for (v = 0; v < VISIBLE; v = v + 1) begin : g_vis
        assign head_cell[(g*VISIBLE+v)*CELL_W+:CELL_W] = cache_entry[g*CACHE+v][CELL_W-1:0];
        assign head_eop[g*VISIBLE+v] = cache_entry[g*CACHE+v][CELL_W];
      end
    end
  endgenerate

endmodule
