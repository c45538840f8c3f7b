// ============================================================================
// aks_rr_arb.sv
// Round-robin arbiter with one-hot grant
// ============================================================================

`include "aks_assert.svh"

module aks_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic             advance_i,
    output logic             valid_o,
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o
);

  logic [N-1:0] mask_q, mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick;

  assign masked_req = req_i & mask_q;
  assign pick       = (masked_req != '0) ? masked_req : req_i;
  assign valid_o    = (req_i != '0);

  // Lowest request at or above the priority pointer
  always_comb begin
    gnt_o     = '0;
    gnt_idx_o = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (pick[i]) begin
        gnt_o     = '0;
        gnt_o[i]  = 1'b1;
        gnt_idx_o = IDX_W'(i);
      end
    end
  end

  // Priority moves past the accepted grant
  always_comb begin
    mask_d = mask_q;
    if (advance_i && valid_o) begin
      for (int i = 0; i < N; i++) begin
        mask_d[i] = (IDX_W'(i) > gnt_idx_o);
      end
      if (mask_d == '0) begin
        mask_d = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  // Assertions
  `AKS_ASSERT(grant_onehot_a, $onehot0(gnt_o))
  `AKS_ASSERT(grant_requested_a, (gnt_o & ~req_i) == '0)
  `AKS_ASSERT(grant_when_request_a, valid_o == (gnt_o != '0))

endmodule
