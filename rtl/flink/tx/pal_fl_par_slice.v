// Reed-Solomon parity slice

module pal_fl_par_slice (
    par_in,
    data,
    par_out
);

  `include "pal_fl_params.vh"
  `include "pal_fl_gf.vh"

  localparam PAR_W = 8 * PAL_FL_RS_LANES * PAL_FL_RS_PARITY;
  localparam LANE_PAR_W = 8 * PAL_FL_RS_LANES;
  localparam LANE_SYMS = PAL_FL_BEAT_BYTES / PAL_FL_RS_LANES;

  // g(x) = (x + 1)(x + alpha) = x^2 + G1 x + G0
  localparam [7:0] G1 = 8'h01 ^ PAL_FL_GF_ALPHA;
  localparam [7:0] G0 = PAL_FL_GF_ALPHA;

  input wire [PAR_W-1:0] par_in;
  input wire [PAL_FL_DATA_W-1:0] data;
  output wire [PAR_W-1:0] par_out;

  // Reduce x^e modulo g(x) to {x coefficient, constant}
  function [15:0] x_pow;
    input integer e;
    integer k;
    reg [7:0] hi;
    reg [7:0] lo;
    reg [7:0] carry;
    begin
      hi = 8'h00;
      lo = 8'h01;
      for (k = 0; k < e; k = k + 1) begin
        carry = hi;
        hi = gf_mul(carry, G1) ^ lo;
        lo = gf_mul(carry, G0);
      end
      x_pow = {hi, lo};
    end
  endfunction

  // Pick the coefficient that feeds output bit p. Parity bytes 0 to 3 hold
  // each interleave's x coefficient and bytes 4 to 7 its constant.
  function [7:0] coef_of;
    input integer p;
    input [15:0] rem;
    begin
      coef_of = (p < LANE_PAR_W) ? rem[15:8] : rem[7:0];
    end
  endfunction

  // Mask of output bit p over the beat. Byte t of the beat is symbol t/4 of
  // interleave t mod 4, the coefficient of x^(15 - t/4) in the beat's share.
  function [PAL_FL_DATA_W-1:0] data_mask;
    input integer p;
    integer t;
    integer i;
    reg [7:0] coef;
    reg [7:0] prod;
    begin
      data_mask = {PAL_FL_DATA_W{1'b0}};
      for (t = 0; t < PAL_FL_BEAT_BYTES; t = t + 1) begin
        if ((t & 3) == ((p >> 3) & 3)) begin
          coef = coef_of(p, x_pow(LANE_SYMS - 1 - (t >> 2)));
          for (i = 0; i < 8; i = i + 1) begin
            prod = gf_mul(8'h01 << i, coef);
            data_mask[8*t+i] = prod[p&7];
          end
        end
      end
    end
  endfunction

  // Mask of output bit p over the incoming parity, which moves up by the
  // sixteen symbols of one beat: (r1 x + r0) x^16 mod g(x)
  function [PAR_W-1:0] par_mask;
    input integer p;
    integer lane;
    integer i;
    reg [7:0] from_hi;
    reg [7:0] from_lo;
    reg [7:0] prod;
    begin
      par_mask = {PAR_W{1'b0}};
      lane = (p >> 3) & 3;
      from_hi = coef_of(p, x_pow(LANE_SYMS + 1));
      from_lo = coef_of(p, x_pow(LANE_SYMS));
      for (i = 0; i < 8; i = i + 1) begin
        prod = gf_mul(8'h01 << i, from_hi);
        par_mask[8*lane+i] = prod[p&7];
        prod = gf_mul(8'h01 << i, from_lo);
        par_mask[LANE_PAR_W+8*lane+i] = prod[p&7];
      end
    end
  endfunction

  genvar p;
  generate
    for (p = 0; p < PAR_W; p = p + 1) begin : g_bit
      localparam [PAL_FL_DATA_W-1:0] DMASK = data_mask(p);
      localparam [PAR_W-1:0] PMASK = par_mask(p);
      assign par_out[p] = (^(DMASK & data)) ^ (^(PMASK & par_in));
    end
  endgenerate

endmodule
