// ============================================================================
// aks_cov_acl_update.sv
// Test-plan cover points of the command engine
// ============================================================================

module aks_cov_acl_update (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_valid_i,
    input logic hold_i,
    input logic status_credit_i
);

  // A command waits at the head for a status credit alone
  credit_hold_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  cmd_valid_i && !hold_i && !status_credit_i);

endmodule
