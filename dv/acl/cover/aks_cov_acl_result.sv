// ============================================================================
// aks_cov_acl_result.sv
// Test-plan cover points of the result stage
// ============================================================================

module aks_cov_acl_result #(
    parameter int unsigned FIFO_DEPTH = 10,
    parameter int unsigned LEVEL_W    = 4
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               key_r_i,
    input logic               hit_r_i,
    input logic               res_valid_i,
    input logic               res_ready_i,
    input logic [LEVEL_W-1:0] level_i
);

  // A key at R that misses takes the default action
  miss_default_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) key_r_i && !hit_r_i);

  // The result FIFO holds as many results as the intake has credits, so a
  // full FIFO means that no credit is left
  backpressure_no_credit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  res_valid_i && !res_ready_i && 32'(level_i) == FIFO_DEPTH);

endmodule
