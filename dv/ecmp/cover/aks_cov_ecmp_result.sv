// ============================================================================
// aks_cov_ecmp_result.sv
// Test-plan cover points of the result stage
// ============================================================================

module aks_cov_ecmp_result (
    input logic clk_i,
    input logic rst_ni,
    input logic r_request_i,
    input logic r_group_ok_i,
    input logic r_bucket_valid_i,
    input logic res_valid_i,
    input logic res_ready_i,
    input logic fifo_full_i,
    input logic credit_zero_i
);

  // Results with each error status
  result_no_group_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_request_i && !r_group_ok_i);
  result_no_bucket_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  r_request_i && r_group_ok_i && !r_bucket_valid_i);

  // Result FIFO full under backpressure, with the intake out of credits
  result_full_no_credit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  res_valid_i && !res_ready_i && fifo_full_i && credit_zero_i);

endmodule
