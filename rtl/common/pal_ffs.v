// Find first set

module pal_ffs #(
    parameter N = 8,
    parameter W = 3
) (
    input  wire [N-1:0] in,
    output wire         found,
    output wire [W-1:0] index
);

  // Tree depth, so that 2**LEVELS leaves cover N
  function integer levels_for;
    input integer count;
    integer span;
    begin
      levels_for = 0;
      span = 1;
      while (span < count) begin
        span = span * 2;
        levels_for = levels_for + 1;
      end
    end
  endfunction

  localparam LEVELS = levels_for(N);
  localparam LEAVES = 1 << LEVELS;
  localparam IDX_W = (LEVELS > 0) ? LEVELS : 1;

  // Heap of nodes: node 1 is the root, node k has children 2k and 2k+1, and
  // leaf i is node LEAVES+i. Each node keeps whether its span has a set bit
  // and the offset of the lowest one within the span.
  wire [2*LEAVES-1:1] node_found;
  wire [IDX_W-1:0] node_index[1:2*LEAVES-1];
  wire [IDX_W-1:0] root_index;

  genvar i;
  genvar level;
  genvar j;

  // Load the leaves, padding past N with zeros
  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_leaf
      if (i < N) begin : g_in
        assign node_found[LEAVES+i] = in[i];
      end else begin : g_pad
        assign node_found[LEAVES+i] = 1'b0;
      end
      assign node_index[LEAVES+i] = {IDX_W{1'b0}};
    end
  endgenerate

  // Merge pairs, the lower half winning; the upper half adds its offset bit
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      for (j = 0; j < (LEAVES >> level); j = j + 1) begin : g_node
        localparam K = (LEAVES >> level) + j;
        assign node_found[K] = node_found[2*K] | node_found[2*K+1];
        assign node_index[K] = node_found[2*K] ? node_index[2*K]
            : (node_index[2*K+1] | ({{(IDX_W - 1) {1'b0}}, 1'b1} << (level - 1)));
      end
    end
  endgenerate

  // Give index 0 when nothing is set
  assign found      = node_found[1];
  assign root_index = found ? node_index[1] : {IDX_W{1'b0}};

  generate
    if (W > IDX_W) begin : g_wide
      assign index = {{(W - IDX_W) {1'b0}}, root_index};
    end else begin : g_narrow
      assign index = root_index[W-1:0];
    end
  endgenerate

endmodule
