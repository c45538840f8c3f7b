// ============================================================================
// aks_ram_1rw.sv
// Single-port RAM wrapper
// ============================================================================

`include "aks_assert.svh"

module aks_ram_1rw #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Behavioural model: registered read, read data holds across writes
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  // Assertions
  `AKS_ASSERT(addr_in_range_a, req_i |-> (int'(addr_i) < DEPTH))
  `AKS_ASSERT_KNOWN(req_known_a, req_i)

endmodule
