// ============================================================================
// aks_cov_range_write.sv
// Test-plan cover points of the range-write engine
// ============================================================================

module aks_cov_range_write
  import aks_lpm_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [CONTEXT_COUNT-1:0] ctx_busy_i,
    input logic [CONTEXT_COUNT-1:0] rsv_req_i,
    input logic                     q_rsv_ready_i,
    input logic [CONTEXT_COUNT-1:0] write_feasible_i,
    input logic [CONTEXT_COUNT-1:0] write_gnt_i,
    input logic [   PORT_COUNT-1:0] up_rsp_valid_i,
    input logic [   PORT_COUNT-1:0] up_rsp_urgent_i
);

  // The reset clears the contexts asynchronously, so the cover compares with
  // the state sampled at the edge before. Simulation starts it at zero.
  logic running_q = 1'b0;

  always_ff @(posedge clk_i) begin
    running_q <= rst_ni && (ctx_busy_i != '0);
  end

  // Only a collapse asks for a quarantine entry from a context
  collapse_quarantine_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsv_req_i != '0 && !q_rsv_ready_i);

  reset_in_flight_c :
  cover property (@(posedge clk_i) !rst_ni && running_q);

  // A blind write goes ahead of a waiting one of a lower-numbered context,
  // which round robin from context 0 would have taken first
  logic lower_waits;

  always_comb begin
    lower_waits = 1'b0;
    for (int c = 0; c < CONTEXT_COUNT; c++) begin
      if (write_gnt_i[c]) break;
      lower_waits = lower_waits || write_feasible_i[c];
    end
  end

  blind_order_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_gnt_i != '0 && lower_waits);

  // The modify stage takes a lane whose port holds a response of e while
  // another lane holds an update response
  urgent_lane_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (up_rsp_valid_i & up_rsp_urgent_i) != '0 && (up_rsp_valid_i & ~up_rsp_urgent_i) != '0);

endmodule
