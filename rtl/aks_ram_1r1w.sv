// ============================================================================
// aks_ram_1r1w.sv
// RAM wrapper with one read and one write port
// ============================================================================

`include "aks_assert.svh"

module aks_ram_1r1w #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Behavioural model: registered read, a read of the address being written
  // in the same cycle returns the old contents
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  assign rdata_o = rdata_q;

  // Assertions
  `AKS_ASSERT(waddr_in_range_a, we_i |-> (int'(waddr_i) < DEPTH))
  `AKS_ASSERT(raddr_in_range_a, re_i |-> (int'(raddr_i) < DEPTH))
  `AKS_ASSERT_KNOWN(we_known_a, we_i)
  `AKS_ASSERT_KNOWN(re_known_a, re_i)

endmodule
