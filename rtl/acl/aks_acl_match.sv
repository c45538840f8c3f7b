// ============================================================================
// aks_acl_match.sv
// Match array: entry banks, write decode and hit vector
// ============================================================================

`include "aks_assert.svh"

module aks_acl_match
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = 512,
    parameter int unsigned BANK_COUNT  = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Stage K to M
    input  slot_t                                k_slot_i,
    input  logic  [ BANK_COUNT-1:0][MATCH_W-1:0] k_key_i,
    input  logic  [ BANK_COUNT-1:0][MATCH_W-1:0] k_mask_i,
    // Stage M to T1
    output slot_t                                m_slot_o,
    output logic  [ENTRY_COUNT-1:0]              m_hit_o
);

  localparam int unsigned BANK_ENTRY_COUNT = ENTRY_COUNT / BANK_COUNT;
  localparam int unsigned ENTRY_W = $clog2(ENTRY_COUNT);

  // ==========================================================================
  // Slot decode
  // ==========================================================================
  logic                   lookup;
  logic                   entry_write;
  logic                   write_valid;
  logic [ENTRY_COUNT-1:0] write;

  assign lookup = k_slot_i.valid && !k_slot_i.bubble;
  assign entry_write = k_slot_i.valid && k_slot_i.bubble &&
      (k_slot_i.op == OP_WRITE_ENTRY || k_slot_i.op == OP_CLEAR_ENTRY);
  assign write_valid = (k_slot_i.op == OP_WRITE_ENTRY);

  // Index decode for the clock gates, straight from the K register. The
  // decode is a small part of the cycle, so the write stays in M beside the
  // compare and needs no earlier stage.
  for (genvar e = 0; e < ENTRY_COUNT; e++) begin : g_decode
    assign write[e] = entry_write && (k_slot_i.index == ENTRY_INDEX_W'(e));
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  for (genvar b = 0; b < BANK_COUNT; b++) begin : g_bank
    aks_acl_bank #(
        .ENTRY_COUNT(BANK_ENTRY_COUNT)
    ) u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .lookup_i     (lookup),
        .key_i        (k_key_i[b]),
        .mask_i       (k_mask_i[b]),
        .write_i      (write[b*BANK_ENTRY_COUNT+:BANK_ENTRY_COUNT]),
        .write_valid_i(write_valid),
        .hit_o        (m_hit_o[b*BANK_ENTRY_COUNT+:BANK_ENTRY_COUNT])
    );
  end

  // ==========================================================================
  // Slot register
  // ==========================================================================
  slot_t m_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_slot_q <= '0;
    end else begin
      m_slot_q <= k_slot_i;
    end
  end

  assign m_slot_o = m_slot_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(bank_split_a, BANK_COUNT >= 1 && ENTRY_COUNT % BANK_COUNT == 0)
  `AKS_ASSERT_STATIC(index_width_a, ENTRY_W <= ENTRY_INDEX_W)

  // Entry writes come only from a WRITE_ENTRY or CLEAR_ENTRY bubble at M,
  // for the entry that it names, one entry at a time
  `AKS_ASSERT(write_onehot_a, $onehot0(write))
  `AKS_ASSERT(write_by_bubble_a, write != '0 |-> entry_write && write[k_slot_i.index[ENTRY_W-1:0]])
  `AKS_ASSERT(bubble_writes_a, entry_write |-> write != '0)
  `AKS_ASSERT(entry_index_a, entry_write |-> int'(k_slot_i.index) < ENTRY_COUNT)

  // Known outputs
  `AKS_ASSERT_KNOWN(slot_valid_known_a, m_slot_o.valid)
  `AKS_ASSERT(slot_known_a, m_slot_o.valid |-> !$isunknown(m_slot_o))
  `AKS_ASSERT_KNOWN(hit_known_a, m_hit_o)
  `AKS_ASSERT(hit_for_key_a, !(m_slot_o.valid && !m_slot_o.bubble) |-> m_hit_o == '0)

endmodule
