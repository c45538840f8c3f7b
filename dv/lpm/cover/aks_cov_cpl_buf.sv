// ============================================================================
// aks_cov_cpl_buf.sv
// Test-plan cover points of the completion buffer
// ============================================================================

module aks_cov_cpl_buf
  import aks_lpm_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [PORT_COUNT-1:0] lane_valid_i,
    input logic [PORT_COUNT-1:0] lane_to_group_i
);

  // Every lane delivers a response in the same cycle
  lanes_all_taken_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lane_valid_i == '1);

  // Two or more lanes push a slot into the group-pending FIFO in one cycle
  group_pushes_together_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !$onehot0(lane_to_group_i));

endmodule
