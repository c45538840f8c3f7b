// ============================================================================
// aks_cov_cpl_buf.sv
// Test-plan cover points of the completion buffer
// ============================================================================

module aks_cov_cpl_buf
  import aks_lpm_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [BANK_COUNT-1:0][PORT_COUNT-1:0] bank_req_i
);

  // Two or more lanes want one bank in the same cycle
  logic conflict;

  always_comb begin
    conflict = 1'b0;
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      conflict |= !$onehot0(bank_req_i[bank]);
    end
  end

  bank_conflict_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) conflict);

endmodule
