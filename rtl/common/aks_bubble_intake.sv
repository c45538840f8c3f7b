// ============================================================================
// aks_bubble_intake.sv
// Result credits and request or bubble choice
// ============================================================================

`include "aks_assert.svh"

module aks_bubble_intake #(
    parameter int unsigned CREDITS = 16
) (
    input  logic clk_i,
    input  logic rst_ni,
    // Request stream
    input  logic s_valid_i,
    output logic s_ready_o,
    input  logic open_i,
    // Bubbles from the command engine
    input  logic issue_valid_i,
    input  logic issue_force_i,
    output logic issue_ready_o,
    // Result credit
    input  logic credit_return_i,
    // Choice of the cycle
    output logic take_request_o,
    output logic take_bubble_o,
    output logic credits_full_o
);

  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam logic [CREDIT_W-1:0] CREDIT_FULL = CREDIT_W'(CREDITS);

  // ==========================================================================
  // Request handshake or bubble
  // ==========================================================================
  logic                take_request;
  logic                take_bubble;
  logic [CREDIT_W-1:0] credit_q;
  logic [CREDIT_W-1:0] credit_d;
  logic                has_credit_q;

  // The ready path uses the registered credit flag, never the request's valid
  assign s_ready_o      = open_i && has_credit_q && !issue_force_i;
  assign take_request   = s_valid_i && s_ready_o;
  assign take_bubble    = issue_valid_i && !take_request;
  assign issue_ready_o  = take_bubble;

  assign take_request_o = take_request;
  assign take_bubble_o  = take_bubble;

  // ==========================================================================
  // Result credits
  // ==========================================================================
  assign credit_d       = credit_q - CREDIT_W'(take_request) + CREDIT_W'(credit_return_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q     <= CREDIT_FULL;
      has_credit_q <= 1'b1;
    end else begin
      credit_q     <= credit_d;
      has_credit_q <= (credit_d != '0);
    end
  end

  assign credits_full_o = (credit_q == CREDIT_FULL);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(credit_count_a, CREDITS >= 1)

  // Request stream
  `AKS_ASSERT(ready_closed_a, !open_i || issue_force_i || credit_q == '0 |-> !s_ready_o)

  // Credits
  `AKS_ASSERT(credit_range_a, credit_q <= CREDIT_FULL)
  `AKS_ASSERT(has_credit_match_a, has_credit_q == (credit_q != '0))
  `AKS_ASSERT_NEVER(request_without_credit_a, take_request && credit_q == '0)
  `AKS_ASSERT_NEVER(return_when_full_a, credit_return_i && credit_q == CREDIT_FULL)

  // Bubbles
  `AKS_ASSERT_NEVER(bubble_with_request_a, take_bubble && take_request)
  `AKS_ASSERT(bubble_when_free_a, issue_valid_i && !take_request |-> issue_ready_o)
  `AKS_ASSERT(force_with_bubble_a, issue_force_i |-> issue_valid_i)

  // Outputs
  `AKS_ASSERT_KNOWN(ready_known_a, {s_ready_o, issue_ready_o})
  `AKS_ASSERT_KNOWN(choice_known_a, {take_request_o, take_bubble_o, credits_full_o})

endmodule
