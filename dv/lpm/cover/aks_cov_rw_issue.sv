// ============================================================================
// aks_cov_rw_issue.sv
// Test-plan cover points of the command issue stage
// ============================================================================

module aks_cov_rw_issue
  import aks_lpm_pkg::*;
  import aks_rw_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input rw_issue_state_e                     state_i,
    input logic            [CONTEXT_COUNT-1:0] ctx_busy_i,
    input rw_range_t       [CONTEXT_COUNT-1:0] ctx_range_i,
    input rw_range_t                           range_i,
    input logic                                marker_push_i,
    input logic                                marker_done_i
);

  // A marker passes an empty epoch tracker in about five cycles, so a longer
  // wait means that lookups taken before it are still in flight
  localparam int unsigned MARKER_WAIT_MIN = 16;
  localparam int unsigned MARKER_WAIT_W = 5;

  // --------------------------------------------------------------------------
  // Range hazard at the head
  // --------------------------------------------------------------------------
  logic hazard;
  logic hazard_q;

  always_comb begin
    hazard = 1'b0;
    for (int c = 0; c < CONTEXT_COUNT; c++) begin
      hazard |= ctx_busy_i[c] && (ctx_range_i[c].vrf == range_i.vrf)
                && (ctx_range_i[c].first <= range_i.last) && (range_i.first <= ctx_range_i[c].last);
    end
    hazard &= (state_i == ISSUE_CHECK);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hazard_q <= 1'b0;
    end else begin
      hazard_q <= hazard;
    end
  end

  // --------------------------------------------------------------------------
  // Default-route marker in the epoch tracker
  // --------------------------------------------------------------------------
  logic                     marker_wait;
  logic [MARKER_WAIT_W-1:0] marker_wait_q;

  assign marker_wait = (state_i == ISSUE_DFLT_MARKER) && !marker_push_i && !marker_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_wait_q <= '0;
    end else if (!marker_wait) begin
      marker_wait_q <= '0;
    end else if (marker_wait_q != '1) begin
      marker_wait_q <= marker_wait_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // Held a second cycle, so that a bad or default-route command, which leaves
  // the check at once, does not count
  range_hazard_wait_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hazard && hazard_q);

  contexts_all_busy_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctx_busy_i == '1);

  marker_retire_wait_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  marker_wait && marker_wait_q >= MARKER_WAIT_W'(MARKER_WAIT_MIN));

endmodule
