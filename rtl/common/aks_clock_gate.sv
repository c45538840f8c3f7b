// ============================================================================
// aks_clock_gate.sv
// Integrated clock-gate wrapper
// ============================================================================

`include "aks_assert.svh"

module aks_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef AKS_ASAP7_MACROS

  // --------------------------------------------------------------------------
  // Platform cell
  // --------------------------------------------------------------------------
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

`else

  // --------------------------------------------------------------------------
  // Latch model
  // --------------------------------------------------------------------------
  // The gated clock is a plain AND of the input clock, with no assignment
  // that waits for the NBA region, so a flop on clk_o samples data launched
  // from clk_i at the same edge before that data changes.
  logic enable_latch;

  always_latch begin
    if (!clk_i) begin
      enable_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_latch;

`endif

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // The gate has no reset, so these hold from the first clock edge on. An
  // unknown enable would make the gated clock unknown.
  `AKS_ASSERT_KNOWN(enable_known_a, en_i, clk_i, 1'b1)
  `AKS_ASSERT_KNOWN(test_enable_known_a, test_en_i, clk_i, 1'b1)

endmodule
