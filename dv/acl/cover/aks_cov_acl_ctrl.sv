// ============================================================================
// aks_cov_acl_ctrl.sv
// Test-plan cover points of control and status
// ============================================================================

module aks_cov_acl_ctrl
  import aks_acl_pkg::*;
#(
    localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_FIFO_DEPTH + 1)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      cmd_refused_i,
    input logic [STATUS_LEVEL_W-1:0] status_free_i
);

  cmd_fifo_refused_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_refused_i);
  status_fifo_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_free_i == '0);

endmodule
