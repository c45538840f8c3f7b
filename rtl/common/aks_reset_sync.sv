// ============================================================================
// aks_reset_sync.sv
// Reset synchronizer, asynchronous assert and synchronous release
// ============================================================================

`include "aks_assert.svh"

module aks_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // Assertions
  `AKS_ASSERT_KNOWN(out_known_a, rst_no)

endmodule
