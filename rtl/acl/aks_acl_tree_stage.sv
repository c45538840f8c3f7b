// ============================================================================
// aks_acl_tree_stage.sv
// One pipeline stage of the best-priority tree
// ============================================================================

`include "aks_assert.svh"

module aks_acl_tree_stage
  import aks_acl_pkg::*;
#(
    parameter  int unsigned NODE_COUNT  = 512,
    parameter  int unsigned LEVELS      = 3,
    parameter  int unsigned INDEX_IN_W  = 0,
    localparam int unsigned NODE_IN_W   = INDEX_IN_W + 1 + PRIORITY_W,
    localparam int unsigned OUT_COUNT   = NODE_COUNT >> LEVELS,
    localparam int unsigned INDEX_OUT_W = INDEX_IN_W + LEVELS,
    localparam int unsigned NODE_OUT_W  = INDEX_OUT_W + 1 + PRIORITY_W
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Slot of this stage holds a key
    input  logic                                  key_i,
    // Nodes {index, hit, priority}
    input  logic [NODE_COUNT-1:0][ NODE_IN_W-1:0] node_i,
    output logic [ OUT_COUNT-1:0][NODE_OUT_W-1:0] node_o
);

  localparam int unsigned HIT_BIT = PRIORITY_W;

  // --------------------------------------------------------------------------
  // Binary levels
  // --------------------------------------------------------------------------
  // Each node is the child it takes with one more index bit on top, and the
  // child taken holds the OR of both hit bits. Leaves without a hit carry a
  // zero priority, so no unwritten priority reaches a comparator.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = NODE_COUNT >> (level + 1);
    localparam int unsigned CHILD_W = NODE_IN_W + level;

    logic [2*COUNT-1:0][CHILD_W-1:0] child;
    logic [  COUNT-1:0][  CHILD_W:0] node;

    if (level == 0) begin : g_first
      assign child = node_i;
    end else begin : g_next
      assign child = g_level[level-1].node;
    end

    for (genvar k = 0; k < COUNT; k++) begin : g_node
      logic [CHILD_W-1:0] left;
      logic [CHILD_W-1:0] right;
      logic               take_right;

      assign left = child[2*k];
      assign right = child[2*k+1];

      // Lowest value wins, the left child on a tie
      assign take_right = right[HIT_BIT] &&
          (!left[HIT_BIT] || right[PRIORITY_W-1:0] < left[PRIORITY_W-1:0]);

      assign node[k] = take_right ? {1'b1, right} : {1'b0, left};
    end
  end

  // --------------------------------------------------------------------------
  // Stage register
  // --------------------------------------------------------------------------
  logic [OUT_COUNT-1:0][ NODE_OUT_W-1:0] level_out;
  logic [OUT_COUNT-1:0]                  hit_q;
  logic [OUT_COUNT-1:0][INDEX_OUT_W-1:0] index_q;
  logic [OUT_COUNT-1:0][ PRIORITY_W-1:0] priority_q;

  assign level_out = g_level[LEVELS-1].node;

  // Hits of a bubble are dropped, so the winner of a bubble is a miss
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else begin
      for (int k = 0; k < OUT_COUNT; k++) begin
        hit_q[k] <= key_i && level_out[k][HIT_BIT];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < OUT_COUNT; k++) begin
      index_q[k]    <= level_out[k][NODE_OUT_W-1-:INDEX_OUT_W];
      priority_q[k] <= level_out[k][PRIORITY_W-1:0];
    end
  end

  for (genvar k = 0; k < OUT_COUNT; k++) begin : g_out
    assign node_o[k] = {index_q[k], hit_q[k], priority_q[k]};
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(levels_in_range_a, LEVELS >= 1 && LEVELS <= TREE_LEVELS_PER_STAGE)
  `AKS_ASSERT_STATIC(nodes_divide_a, OUT_COUNT >= 1 && (OUT_COUNT << LEVELS) == NODE_COUNT)
  `AKS_ASSERT_STATIC(index_fits_a, INDEX_OUT_W <= ENTRY_INDEX_W)

  `AKS_ASSERT_KNOWN(key_known_a, key_i)
  `AKS_ASSERT(node_known_a, key_i |-> !$isunknown(node_i))

endmodule
