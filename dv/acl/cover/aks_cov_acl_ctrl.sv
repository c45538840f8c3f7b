// ============================================================================
// aks_cov_acl_ctrl.sv
// Test-plan cover points of control and status
// ============================================================================

module aks_cov_acl_ctrl (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_refused_i,
    input logic status_push_ready_i
);

  cmd_fifo_refused_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_refused_i);
  status_fifo_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !status_push_ready_i);

endmodule
