// ============================================================================
// aks_cov_acl_intake.sv
// Test-plan cover points of the key intake
// ============================================================================

module aks_cov_acl_intake
  import aks_acl_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input logic  key_valid_i,
    input logic  take_key_i,
    input logic  take_bubble_i,
    input logic  force_i,
    input slot_t i_slot_i,
    input slot_t k_slot_i
);

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  logic bubble_last_q;
  logic range_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bubble_last_q <= 1'b0;
    end else begin
      bubble_last_q <= take_bubble_i;
    end
  end

  assign range_write = i_slot_i.valid && i_slot_i.bubble && i_slot_i.op == OP_WRITE_RANGE;

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // Bubble in a free cycle, forced past waiting keys, and two in a row
  bubble_idle_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_bubble_i && !key_valid_i);
  bubble_forced_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_bubble_i && force_i && key_valid_i);
  bubble_burst_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_bubble_i && bubble_last_q);

  // WRITE_RANGE at K between two keys
  range_change_traffic_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  range_write && k_slot_i.valid && !k_slot_i.bubble && take_key_i);

endmodule
