// ============================================================================
// aks_fv_clock.sv
// Clock that toggles in every formal step
// ============================================================================

module aks_fv_clock (
    input logic clk_i
);

  logic past_q = 1'b0;
  logic first_q = 1'b1;

  always @($global_clock) begin
    past_q  <= clk_i;
    first_q <= 1'b0;
  end

  always_comb begin
    if (!first_q) assume (clk_i != past_q);
  end

endmodule
