// ============================================================================
// aks_cov_ecmp_intake.sv
// Test-plan cover points of the request intake
// ============================================================================

module aks_cov_ecmp_intake (
    input logic clk_i,
    input logic rst_ni,
    input logic request_valid_i,
    input logic take_bubble_i,
    input logic force_i
);

  // Forced past a waiting request after UPDATE_WAIT, and taken with no request offered
  bubble_forced_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  take_bubble_i && force_i && request_valid_i);
  bubble_idle_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_bubble_i && !request_valid_i);

endmodule
