// ============================================================================
// aks_cov_ecmp_bucket.sv
// Test-plan cover points of the bucket stage
// ============================================================================

module aks_cov_ecmp_bucket (
    input logic clk_i,
    input logic rst_ni,
    input logic b_if_idle_i,
    input logic b_idle_i
);

  // WRITE_BUCKET_IF_IDLE at B, on an idle bucket and on an active one
  if_idle_write_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_if_idle_i && b_idle_i);
  if_idle_active_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_if_idle_i && !b_idle_i);

endmodule
