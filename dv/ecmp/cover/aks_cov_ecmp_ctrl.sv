// ============================================================================
// aks_cov_ecmp_ctrl.sv
// Test-plan cover points of control and status
// ============================================================================

module aks_cov_ecmp_ctrl (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_refused_i
);

  // A COMMAND write refused because the command FIFO is full
  cmd_refused_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_refused_i);

endmodule
