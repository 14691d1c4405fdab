// Flit link GF(2^8) arithmetic

// Multiply in GF(2^8)
function [7:0] gf_mul;
  input [7:0] a;
  input [7:0] b;
  integer i;
  reg [7:0] shifted;
  begin
    gf_mul  = 8'd0;
    shifted = a;
    for (i = 0; i < 8; i = i + 1) begin
      if (b[i]) gf_mul = gf_mul ^ shifted;
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? PAL_FL_GF_POLY : 8'd0);
    end
  end
endfunction

// Raise alpha to a power. Only localparams call it, so it never runs in
// simulation. Coverage is turned off here rather than in the exclusion
// file, which Verilator applies to the first inclusion of a file only.
// verilator coverage_off
function [7:0] gf_pow;
  input integer power;
  integer n;
  begin
    gf_pow = 8'h01;
    for (n = 0; n < power; n = n + 1) gf_pow = gf_mul(gf_pow, PAL_FL_GF_ALPHA);
  end
endfunction
// verilator coverage_on
