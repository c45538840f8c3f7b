// ============================================================================
// aks_cov_rs_port.sv
// Test-plan cover points of a read scheduler port
// ============================================================================

module aks_cov_rs_port (
    input logic clk_i,
    input logic rst_ni,
    input logic arb_valid_i,
    input logic id_avail_i,
    input logic entry_issue_i
);

  // A request waits because every AXI ID of the port is in flight
  id_pool_exhausted_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arb_valid_i && !id_avail_i);

  // A read of e takes the AR while a lookup or update read waits
  entry_read_ahead_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entry_issue_i && arb_valid_i);

endmodule
