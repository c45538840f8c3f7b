// ============================================================================
// aks_cov_ctrl_status.sv
// Test-plan cover points of the control port
// ============================================================================

module aks_cov_ctrl_status
  import aks_lpm_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  write_go_i,
    input logic [REG_ADDR_W-1:0] write_addr_i,
    input logic [           3:0] write_strb_i,
    input logic                  cmd_push_ready_i,
    input logic [           1:0] bresp_i,
    input logic                  st_push_ready_i
);

  logic push_refused_q;

  // The response of a write shows in the cycle after its decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_refused_q <= 1'b0;
    end else begin
      push_refused_q <= write_go_i && (write_addr_i == REG_CMD_PUSH) && (write_strb_i == 4'hF)
                        && !cmd_push_ready_i;
    end
  end

  command_push_refused_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  push_refused_q && bresp_i == AXI_RESP_SLVERR);

  status_fifo_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !st_push_ready_i);

endmodule
