// ============================================================================
// aks_acl_resolve.sv
// Entry priorities and pipelined best-priority tree
// ============================================================================

`include "aks_assert.svh"

module aks_acl_resolve
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = 512,
    parameter int unsigned BANK_COUNT  = 4
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Stage M
    input  slot_t                     m_slot_i,
    input  logic    [ENTRY_COUNT-1:0] m_hit_i,
    // Last tree stage
    output slot_t                     t_slot_o,
    output winner_t                   t_winner_o
);

  // --------------------------------------------------------------------------
  // Tree shape
  // --------------------------------------------------------------------------
  localparam int unsigned TREE_W = $clog2(ENTRY_COUNT);
  localparam int unsigned STAGE_COUNT = tree_stages(ENTRY_COUNT);
  localparam int unsigned LEAF_W = 1 + PRIORITY_W;
  localparam int unsigned ROOT_W = TREE_W + 1 + PRIORITY_W;

  // Levels spread evenly over the stages, lighter stages first
  function automatic int unsigned stage_levels(int unsigned stage);
    return (TREE_W + stage) / STAGE_COUNT;
  endfunction

  function automatic int unsigned levels_before(int unsigned stage);
    int unsigned total;
    total = 0;
    for (int unsigned s = 0; s < stage; s++) begin
      total += stage_levels(s);
    end
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // Entry priorities
  // --------------------------------------------------------------------------
  logic                                   priority_write;
  logic [ENTRY_COUNT-1:0]                 priority_we;
  logic [ENTRY_COUNT-1:0][PRIORITY_W-1:0] entry_priority;
  logic [ENTRY_COUNT-1:0][    LEAF_W-1:0] leaf;

  assign priority_write = m_slot_i.valid && m_slot_i.bubble && m_slot_i.op == OP_WRITE_ENTRY;

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_entry
    logic                  entry_clk;
    logic [PRIORITY_W-1:0] priority_q;

    assign priority_we[entry] = priority_write && m_slot_i.index == ENTRY_INDEX_W'(entry);

    aks_clock_gate u_clock_gate (
        .clk_i    (clk_i),
        .en_i     (priority_we[entry]),
        .test_en_i(1'b0),
        .clk_o    (entry_clk)
    );

    // Data only, not reset: a key never wins this entry before it is written
    always_ff @(posedge entry_clk) begin
      priority_q <= m_slot_i.rule_priority;
    end

    assign entry_priority[entry] = priority_q;
    assign leaf[entry] = {m_hit_i[entry], priority_q & {PRIORITY_W{m_hit_i[entry]}}};
  end

  // --------------------------------------------------------------------------
  // Slot beside the tree
  // --------------------------------------------------------------------------
  logic  [STAGE_COUNT-1:0] slot_valid_q;
  slot_t [STAGE_COUNT-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q[0] <= m_slot_i.valid;
      for (int stage = 1; stage < STAGE_COUNT; stage++) begin
        slot_valid_q[stage] <= slot_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_slot_i.valid) begin
      slot_q[0] <= m_slot_i;
    end
    for (int stage = 1; stage < STAGE_COUNT; stage++) begin
      if (slot_valid_q[stage-1]) begin
        slot_q[stage] <= slot_q[stage-1];
      end
    end
  end

  always_comb begin
    t_slot_o       = slot_q[STAGE_COUNT-1];
    t_slot_o.valid = slot_valid_q[STAGE_COUNT-1];
  end

  // --------------------------------------------------------------------------
  // Tree stages T1 to Tn
  // --------------------------------------------------------------------------
  for (genvar stage = 0; stage < STAGE_COUNT; stage++) begin : g_stage
    localparam int unsigned NODE_COUNT = ENTRY_COUNT >> levels_before(stage);
    localparam int unsigned LEVELS = stage_levels(stage);
    localparam int unsigned INDEX_IN_W = levels_before(stage);
    localparam int unsigned NODE_IN_W = INDEX_IN_W + LEAF_W;
    localparam int unsigned OUT_COUNT = NODE_COUNT >> LEVELS;
    localparam int unsigned NODE_OUT_W = NODE_IN_W + LEVELS;

    logic                                  key;
    logic [NODE_COUNT-1:0][ NODE_IN_W-1:0] node_in;
    logic [ OUT_COUNT-1:0][NODE_OUT_W-1:0] node_out;

    if (stage == 0) begin : g_first
      assign key     = m_slot_i.valid && !m_slot_i.bubble;
      assign node_in = leaf;
    end else begin : g_next
      assign key     = slot_valid_q[stage-1] && !slot_q[stage-1].bubble;
      assign node_in = g_stage[stage-1].node_out;
    end

    aks_acl_tree_stage #(
        .NODE_COUNT(NODE_COUNT),
        .LEVELS    (LEVELS),
        .INDEX_IN_W(INDEX_IN_W)
    ) u_stage (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .key_i (key),
        .node_i(node_in),
        .node_o(node_out)
    );
  end

  // --------------------------------------------------------------------------
  // Winner
  // --------------------------------------------------------------------------
  logic [    ROOT_W-1:0] root;
  logic [PRIORITY_W-1:0] root_priority;

  assign root             = g_stage[STAGE_COUNT-1].node_out;
  assign root_priority    = root[PRIORITY_W-1:0];
  assign t_winner_o.hit   = root[PRIORITY_W];
  assign t_winner_o.index = ENTRY_INDEX_W'(root[ROOT_W-1-:TREE_W]);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(
      entry_count_a,
      ENTRY_COUNT >= ENTRY_MIN && ENTRY_COUNT <= ENTRY_MAX && ENTRY_COUNT == (1 << TREE_W))
  `AKS_ASSERT_STATIC(levels_cover_tree_a, levels_before(STAGE_COUNT) == TREE_W)
  `AKS_ASSERT_STATIC(stage_levels_a, stage_levels(STAGE_COUNT - 1) <= TREE_LEVELS_PER_STAGE)

  // Banks are aligned subtrees, so each bank resolves before the banks meet
  `AKS_ASSERT_STATIC(
      banks_aligned_a,
      BANK_COUNT >= 1 && BANK_COUNT <= ENTRY_COUNT && (BANK_COUNT & (BANK_COUNT - 1)) == 0)

  `AKS_ASSERT_KNOWN(slot_valid_known_a, m_slot_i.valid)
  `AKS_ASSERT(slot_known_a, m_slot_i.valid |-> !$isunknown({m_slot_i.bubble, m_slot_i.op}))
  `AKS_ASSERT(hit_known_a, m_slot_i.valid && !m_slot_i.bubble |-> !$isunknown(m_hit_i))
  `AKS_ASSERT(write_index_a, priority_write |-> 32'(m_slot_i.index) < ENTRY_COUNT)

  // Priorities are written only through the gate of the entry that a
  // WRITE_ENTRY bubble at T1 names, and every other entry holds its value
  `AKS_ASSERT(priority_we_onehot_a, $onehot0(priority_we))
  `AKS_ASSERT(priority_we_source_a, priority_we != '0 |-> priority_write)
  `AKS_ASSERT(priority_written_a, priority_write |=> entry_priority[$past(m_slot_i.index)] == $past
                                  (m_slot_i.rule_priority))

`ifndef AKS_ASSERT_OFF
  logic [ENTRY_COUNT-1:0][PRIORITY_W-1:0] keep_mask;
  logic [ENTRY_COUNT-1:0][PRIORITY_W-1:0] kept_priority;
  logic [ENTRY_COUNT-1:0][PRIORITY_W-1:0] kept_priority_q;

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_keep
    assign keep_mask[entry] = {PRIORITY_W{!priority_we[entry]}};
  end

  // Unwritten entries stay unknown, so the comparison is exact on X
  assign kept_priority = entry_priority & keep_mask;

  always_ff @(posedge clk_i) begin
    kept_priority_q <= kept_priority;
  end

  `AKS_ASSERT(priority_hold_a, (entry_priority & $past(keep_mask)) === kept_priority_q)
`endif

  // A key that hits gets a known winner whose entry holds a written priority
  `AKS_ASSERT_KNOWN(t_valid_known_a, t_slot_o.valid)
  `AKS_ASSERT(t_slot_known_a, t_slot_o.valid |-> !$isunknown({t_slot_o.bubble, t_slot_o.op}))
  `AKS_ASSERT(winner_known_a, t_slot_o.valid && !t_slot_o.bubble |-> !$isunknown(t_winner_o))
  `AKS_ASSERT(winner_priority_known_a, t_winner_o.hit |-> !$isunknown(root_priority))
  `AKS_ASSERT(bubble_misses_a, t_slot_o.valid && t_slot_o.bubble |-> !t_winner_o.hit)

endmodule
