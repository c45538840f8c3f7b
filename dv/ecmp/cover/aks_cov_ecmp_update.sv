// ============================================================================
// aks_cov_ecmp_update.sv
// Test-plan cover points of the command engine
// ============================================================================

module aks_cov_ecmp_update
  import aks_ecmp_pkg::*;
#(
    localparam int unsigned CMD_LEVEL_W    = $clog2(CMD_FIFO_DEPTH + 1),
    localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_FIFO_DEPTH + 1)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              ready_i,
    input logic         [   CMD_LEVEL_W-1:0] cmd_level_i,
    input logic         [STATUS_LEVEL_W-1:0] status_free_i,
    input logic                              status_valid_i,
    input status_code_e                      status_code_i
);

  // --------------------------------------------------------------------------
  // Status codes pushed
  // --------------------------------------------------------------------------
  status_ok_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_valid_i && status_code_i == ST_OK);
  status_active_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  status_valid_i && status_code_i == ST_ACTIVE);
  status_bad_index_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  status_valid_i && status_code_i == ST_BAD_INDEX);
  status_bad_range_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  status_valid_i && status_code_i == ST_BAD_RANGE);
  status_bad_opcode_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  status_valid_i && status_code_i == ST_BAD_OPCODE);

  // --------------------------------------------------------------------------
  // Full queues
  // --------------------------------------------------------------------------
  // A command past the sweep waits at the head with no status place free
  status_full_waiting_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  ready_i && cmd_level_i != '0 && status_free_i == '0);
  cmd_fifo_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(cmd_level_i) == CMD_FIFO_DEPTH);

endmodule
