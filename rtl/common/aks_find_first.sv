// ============================================================================
// aks_find_first.sv
// Lowest set bit by a binary tree
// ============================================================================

`include "aks_assert.svh"

module aks_find_first #(
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [WIDTH-1:0] in_i,
    output logic             valid_o,
    output logic [IDX_W-1:0] idx_o
);

  localparam int unsigned LEVELS = IDX_W;
  localparam int unsigned LEAVES = 1 << LEVELS;

  logic [LEAVES-1:0] node_valid[LEVELS+1];
  logic [ IDX_W-1:0] node_idx  [LEVELS+1] [LEAVES];

  // Each level halves the node count, preferring the lower half
  always_comb begin
    node_valid[0] = LEAVES'(in_i);
    for (int unsigned n = 0; n < LEAVES; n++) begin
      node_idx[0][n] = '0;
    end
    for (int unsigned level = 0; level < LEVELS; level++) begin
      node_valid[level+1] = '0;
      for (int unsigned n = 0; n < LEAVES; n++) begin
        node_idx[level+1][n] = '0;
      end
      for (int unsigned n = 0; n < (LEAVES >> (level + 1)); n++) begin
        node_valid[level+1][n] = node_valid[level][2*n] | node_valid[level][2*n+1];
        if (node_valid[level][2*n]) begin
          node_idx[level+1][n] = node_idx[level][2*n];
        end else begin
          node_idx[level+1][n] = node_idx[level][2*n+1] | IDX_W'(1 << level);
        end
      end
    end
  end

  assign valid_o = node_valid[LEVELS][0];
  assign idx_o   = node_idx[LEVELS][0];

  // Assertions
  `AKS_ASSERT_STATIC(width_at_least_two_a, WIDTH >= 2)
`ifndef AKS_ASSERT_OFF
  always_comb begin
    if (valid_o) begin
      lowest_bit_a : assert (in_i[idx_o] && ((in_i & ((WIDTH'(1) << idx_o) - 1'b1)) == '0));
    end
  end
`endif

endmodule
