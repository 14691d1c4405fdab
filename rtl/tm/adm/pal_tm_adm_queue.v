// Traffic manager lossy queue accounting

module pal_tm_adm_queue (
    clk,
    rst_n,
    min,
    threshold,
    charge_min,
    charge_shared,
    frees,
    min_open,
    shared_open,
    shared_dec
);

  `include "pal_tm_params.vh"

  localparam CNT_W = PAL_TM_CELL_CNT_W;
  localparam T_W = CNT_W + 3;

  localparam [CNT_W-1:0] ONE = 1;
  localparam [CNT_W-1:0] ZERO = 0;

  input wire clk;
  input wire rst_n;

  // Settings of the queue's class
  input wire [CNT_W-1:0] min;
  input wire [T_W-1:0] threshold;

  // Charge of this cycle and frees of the queue's cells
  input wire charge_min;
  input wire charge_shared;
  input wire [1:0] frees;

  // Which counts can take the next charge
  output reg min_open;
  output reg shared_open;

  // Shared cells returned this cycle
  output wire [1:0] shared_dec;

  reg [CNT_W-1:0] min_used;
  reg [CNT_W-1:0] shared_used;

  // Return frees to shared, then the minimum
  wire [1:0] min_dec;
  wire [CNT_W-1:0] min_freed;
  wire [CNT_W-1:0] shared_freed;
  wire [CNT_W-1:0] min_charged;
  wire [CNT_W-1:0] shared_charged;

  assign shared_dec = ({{(CNT_W - 2) {1'b0}}, frees} <= shared_used) ? frees : shared_used[1:0];
  assign min_dec = frees - shared_dec;

  assign min_freed = min_used - {{(CNT_W - 2) {1'b0}}, min_dec};
  assign shared_freed = shared_used - {{(CNT_W - 2) {1'b0}}, shared_dec};
  assign min_charged = min_freed + ONE;
  assign shared_charged = shared_freed + ONE;

  // Update the counts and both open flags, the charge selecting late
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_used <= ZERO;
      shared_used <= ZERO;
      min_open <= 1'b0;
      shared_open <= 1'b0;
    end else begin
      min_used <= charge_min ? min_charged : min_freed;
      shared_used <= charge_shared ? shared_charged : shared_freed;
      min_open <= charge_min ? (min_charged < min) : (min_freed < min);
      shared_open <= charge_shared ? ({3'b000, shared_charged} < threshold)
          : ({3'b000, shared_freed} < threshold);
    end
  end

endmodule
