// Packer beat stream proof properties

module pal_pack_fv (
    input wire clk,
    input wire rst_n,
    input wire live,
    input wire in_valid,
    input wire hold_out,
    input wire tag_ahead
);

  // Reset in the first cycle only
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* assume (rst_n == !init);

`ifdef COVER_PATHS
  // Reach a flit in progress from the hold and from a direct fetch ahead
  always @* if (!init) cover (live && hold_out);
  always @* if (!init) cover (live && in_valid && !hold_out && tag_ahead);
`else
  // A flit's beats leave back to back, so while more beats of a flit are due
  // the stage gets one every cycle. A pipeline clear lands at the edge after
  // the beat in hand, so it needs no case of its own.
  always @* if (!init) assert (!live || in_valid);
`endif

endmodule

bind pal_pack_beat pal_pack_fv u_pal_pack_fv (
    .clk(clk),
    .rst_n(rst_n),
    .live(live),
    .in_valid(in_valid),
    .hold_out(hold_out),
    .tag_ahead(tag_ahead)
);
