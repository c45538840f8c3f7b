// ============================================================================
// aks_cov_ecmp_hash.sv
// Test-plan cover points of the flow hash
// ============================================================================

module aks_cov_ecmp_hash
  import aks_ecmp_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   request_i,
    input logic                   fragment_i,
    input logic [FIELD_COUNT-1:0] field_enable_i
);

  logic [FIELD_COUNT-1:0] alone;

  always_comb begin
    for (int field = 0; field < FIELD_COUNT; field++) begin
      alone[field] = request_i && field_enable_i == FIELD_COUNT'(1 << field);
    end
  end

  // A fragment at H, with a port field enabled that the fragment rule drops
  fragment_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  request_i && fragment_i &&
                  (field_enable_i[FIELD_SRC_PORT] || field_enable_i[FIELD_DST_PORT]));

  // A request hashed with one field enabled alone
  field_src_addr_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alone[FIELD_SRC_ADDR]);
  field_dst_addr_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alone[FIELD_DST_ADDR]);
  field_src_port_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alone[FIELD_SRC_PORT]);
  field_dst_port_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alone[FIELD_DST_PORT]);
  field_protocol_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alone[FIELD_PROTOCOL]);

endmodule
