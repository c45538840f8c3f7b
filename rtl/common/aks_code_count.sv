// ============================================================================
// aks_code_count.sv
// Wrapping event counters, one per status code
// ============================================================================

`include "aks_assert.svh"

module aks_code_count #(
    parameter int unsigned CODE_W     = 3,
    parameter int unsigned CODE_COUNT = 5,
    parameter int unsigned SLOTS      = 8,
    parameter int unsigned COUNT_W    = 32
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           event_i,
    input  logic [CODE_W-1:0]              code_i,
    output logic [ SLOTS-1:0][COUNT_W-1:0] count_o
);

  // Slots past the last code read zero
  for (genvar c = 0; c < SLOTS; c++) begin : g_code
    if (c < CODE_COUNT) begin : g_used
      logic [COUNT_W-1:0] count_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q <= '0;
        end else if (event_i && code_i == CODE_W'(c)) begin
          count_q <= count_q + 1'b1;
        end
      end

      assign count_o[c] = count_q;
    end else begin : g_unused
      assign count_o[c] = '0;
    end
  end

  // Assertions
  `AKS_ASSERT_STATIC(slots_fit_a, CODE_COUNT >= 1 && CODE_COUNT <= SLOTS && SLOTS <= 2 ** CODE_W)
  `AKS_ASSERT(code_range_a, event_i |-> 32'(code_i) < CODE_COUNT)
  `AKS_ASSERT_KNOWN(event_known_a, event_i)

endmodule
