// Traffic manager lossless class accounting

module pal_tm_adm_class (
    clk,
    rst_n,
    lossless,
    min,
    headroom,
    xon_delta,
    threshold,
    charge,
    charge_min,
    charge_shared,
    charge_headroom,
    frees,
    min_open,
    shared_open,
    headroom_open,
    shared_dec,
    cells,
    headroom_used,
    xoff
);

  `include "pal_tm_params.vh"

  localparam CNT_W = PAL_TM_CELL_CNT_W;
  localparam T_W = CNT_W + 3;

  localparam [CNT_W-1:0] ONE = 1;
  localparam [CNT_W-1:0] ZERO = 0;

  input wire clk;
  input wire rst_n;

  // Settings
  input wire lossless;
  input wire [CNT_W-1:0] min;
  input wire [CNT_W-1:0] headroom;
  input wire [CNT_W-1:0] xon_delta;
  input wire [T_W-1:0] threshold;

  // Charge of this cycle and frees of the class's cells
  input wire charge;
  input wire charge_min;
  input wire charge_shared;
  input wire charge_headroom;
  input wire [1:0] frees;

  // Which counts can take the next charge
  output reg min_open;
  output reg shared_open;
  output reg headroom_open;

  // Shared cells returned this cycle
  output wire [1:0] shared_dec;

  output reg [CNT_W-1:0] cells;
  output wire [CNT_W-1:0] headroom_used;
  output reg xoff;

  reg [CNT_W-1:0] min_used;
  reg [CNT_W-1:0] shared_used;
  reg [CNT_W-1:0] head_used;

  // Return frees to headroom, then shared, then the minimum
  wire [1:0] returned;
  wire [1:0] head_dec;
  wire [1:0] after_head;
  wire [1:0] min_dec;
  wire [CNT_W-1:0] min_freed;
  wire [CNT_W-1:0] shared_freed;
  wire [CNT_W-1:0] head_freed;

  assign returned = lossless ? frees : 2'd0;
  assign head_dec = ({{(CNT_W - 2) {1'b0}}, returned} <= head_used) ? returned : head_used[1:0];
  assign after_head = returned - head_dec;
  assign shared_dec = ({{(CNT_W - 2) {1'b0}}, after_head} <= shared_used) ? after_head : shared_used[1:0];
  assign min_dec = after_head - shared_dec;

  assign min_freed = min_used - {{(CNT_W - 2) {1'b0}}, min_dec};
  assign shared_freed = shared_used - {{(CNT_W - 2) {1'b0}}, shared_dec};
  assign head_freed = head_used - {{(CNT_W - 2) {1'b0}}, head_dec};

  // Both outcomes of the charge, selected late
  wire [CNT_W-1:0] min_charged;
  wire [CNT_W-1:0] shared_charged;
  wire [CNT_W-1:0] head_charged;
  wire [CNT_W-1:0] min_next;
  wire [CNT_W-1:0] shared_next;
  wire [CNT_W-1:0] head_next;

  assign min_charged = min_freed + ONE;
  assign shared_charged = shared_freed + ONE;
  assign head_charged = head_freed + ONE;

  assign min_next = (charge && charge_min) ? min_charged : min_freed;
  assign shared_next = (charge && charge_shared) ? shared_charged : shared_freed;
  assign head_next = (charge && charge_headroom) ? head_charged : head_freed;

  // Open flags for the next answer
  wire min_open_keep;
  wire min_open_charged;
  wire shared_open_keep;
  wire shared_open_charged;
  wire head_open_keep;
  wire head_open_charged;

  assign min_open_keep = min_freed < min;
  assign min_open_charged = min_charged < min;
  assign shared_open_keep = {3'b000, shared_freed} < threshold;
  assign shared_open_charged = {3'b000, shared_charged} < threshold;
  assign head_open_keep = head_freed < headroom;
  assign head_open_charged = head_charged < headroom;

  // XON once the headroom is empty and shared use is back under the threshold
  wire xon_keep;
  wire xon_charged;
  assign xon_keep = (shared_freed == ZERO)
      || ({3'b000, shared_freed} + {3'b000, xon_delta} <= threshold);
  assign xon_charged = ({3'b000, shared_charged} + {3'b000, xon_delta} <= threshold);

  wire xon;
  assign xon = (head_freed == ZERO) && ((charge && charge_shared) ? xon_charged : xon_keep);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_used <= ZERO;
      shared_used <= ZERO;
      head_used <= ZERO;
      cells <= ZERO;
      min_open <= 1'b0;
      shared_open <= 1'b0;
      headroom_open <= 1'b0;
      xoff <= 1'b0;
    end else begin
      min_used <= min_next;
      shared_used <= shared_next;
      head_used <= head_next;
      cells <= cells + {{(CNT_W - 1) {1'b0}}, charge} - {{(CNT_W - 2) {1'b0}}, frees};
      min_open <= (charge && charge_min) ? min_open_charged : min_open_keep;
      shared_open <= (charge && charge_shared) ? shared_open_charged : shared_open_keep;
      headroom_open <= (charge && charge_headroom) ? head_open_charged : head_open_keep;
      if (!lossless) xoff <= 1'b0;
      else if (charge && charge_headroom) xoff <= 1'b1;
      else if (xon) xoff <= 1'b0;
    end
  end

  assign headroom_used = head_used;

endmodule
