// ============================================================================
// aks_acl_bank.sv
// One bank of ternary entries with per-entry clock gates
// ============================================================================

`include "aks_assert.svh"

module aks_acl_bank
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = 128
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Slot at M
    input  logic                   lookup_i,
    input  logic [    MATCH_W-1:0] key_i,
    input  logic [    MATCH_W-1:0] mask_i,
    input  logic [ENTRY_COUNT-1:0] write_i,
    input  logic                   write_valid_i,
    // Hits at T1
    output logic [ENTRY_COUNT-1:0] hit_o
);

  // ==========================================================================
  // Entries
  // ==========================================================================
  logic [ENTRY_COUNT-1:0] valid;
  logic [ENTRY_COUNT-1:0] match;

  for (genvar e = 0; e < ENTRY_COUNT; e++) begin : g_entry
    logic               entry_clk;
    logic               valid_q;
    logic [MATCH_W-1:0] value_q;
    logic [MATCH_W-1:0] mask_q;

    aks_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (write_i[e]),
        .test_en_i(1'b0),
        .clk_o    (entry_clk)
    );

    // Storage, written only by a bubble at M
    always_ff @(posedge entry_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= write_valid_i;
      end
    end

    // A CLEAR_ENTRY bubble also loads value and mask, which nothing reads
    // while the entry is invalid. This leaves the data pins without a hold
    // multiplexer.
    always_ff @(posedge entry_clk) begin
      value_q <= key_i;
      mask_q  <= mask_i;
    end

    // Ternary compare
    assign valid[e] = valid_q;
    assign match[e] = valid_q && (((key_i ^ value_q) & mask_q) == '0);

    // The gate passes an edge only for a write, and a write stores the bubble.
    // The checks take no $past of the gated flops, because Verilator samples
    // those late and would report writes that did not happen.
    `AKS_ASSERT(gate_edge_a, write_i[e], entry_clk)
    `AKS_ASSERT(valid_written_a, write_i[e] |=> valid_q == $past(write_valid_i))
    `AKS_ASSERT(value_written_a, write_i[e] && write_valid_i |=> value_q == $past(key_i))
    `AKS_ASSERT(mask_written_a, write_i[e] && write_valid_i |=> mask_q == $past(mask_i))
  end

  // ==========================================================================
  // Hit vector
  // ==========================================================================
  logic [ENTRY_COUNT-1:0] hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else begin
      hit_q <= lookup_i ? match : '0;
    end
  end

  assign hit_o = hit_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(entry_count_a, ENTRY_COUNT >= 1)

  `AKS_ASSERT(write_onehot_a, $onehot0(write_i))
  `AKS_ASSERT_NEVER(write_with_lookup_a, lookup_i && write_i != '0)
  `AKS_ASSERT_KNOWN(write_known_a, write_i)
  `AKS_ASSERT_KNOWN(lookup_known_a, lookup_i)
  `AKS_ASSERT(key_known_a, lookup_i || write_i != '0 |-> !$isunknown(key_i))
  `AKS_ASSERT(mask_known_a, write_i != '0 |-> !$isunknown(mask_i))
  `AKS_ASSERT_KNOWN(hit_known_a, hit_o)
  `AKS_ASSERT(hit_valid_a, (hit_o & ~valid) == '0)
  `AKS_ASSERT(hit_lookup_a, !lookup_i |=> hit_o == '0)

endmodule
