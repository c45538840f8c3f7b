// ============================================================================
// aks_cov_rw_context.sv
// Test-plan cover points of a range-write context
// ============================================================================

module aks_cov_rw_context
  import aks_lpm_pkg::*;
  import aks_rw_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input rw_ctx_state_e                     state_i,
    input logic          [VISIT_COUNT_W-1:0] visit_count_i,
    input logic                              b_error_i,
    input logic                              report_valid_i,
    input rw_report_t                        report_i
);

  logic fill_state;
  logic pointer_state;

  assign fill_state    = (state_i == CTX_FILL) || (state_i == CTX_FILL_WAIT);
  assign pointer_state = (state_i == CTX_POINTER) || (state_i == CTX_POINTER_WAIT);

  // Groups to visit
  visit_list_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  visit_count_i == VISIT_COUNT_W'(VISIT_DEPTH));

  // Write errors of a group-creating add
  fill_write_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_state && b_error_i);
  pointer_write_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pointer_state && b_error_i);

  // Failed read of e after a failed pointer or collapse write
  recheck_read_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  state_i == CTX_RECHECK_WAIT && report_valid_i && report_i.error);

endmodule
