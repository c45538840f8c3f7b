// ============================================================================
// aks_status_fifo.sv
// Command status FIFO with its free count
// ============================================================================

`include "aks_assert.svh"

module aks_status_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_valid_i,
    input  logic [  WIDTH-1:0] push_data_i,
    input  logic               pop_i,
    output logic               head_valid_o,
    output logic [  WIDTH-1:0] head_o,
    output logic [LEVEL_W-1:0] level_o,
    output logic [LEVEL_W-1:0] free_o
);

  logic               push_ready;
  logic [LEVEL_W-1:0] level;

  aks_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (head_valid_o),
      .pop_ready_i (pop_i),
      .pop_data_o  (head_o),
      .level_o     (level)
  );

  // Taken from the registered level, so a push shows in the same cycle as
  // the command engine drops the command from its in-flight count
  assign level_o = level;
  assign free_o  = LEVEL_W'(DEPTH) - level;

  // Assertions
  `AKS_ASSERT_NEVER(overflow_a, push_valid_i && !push_ready)
  `AKS_ASSERT_NEVER(underflow_a, pop_i && !head_valid_o)
  `AKS_ASSERT(push_known_a, push_valid_i |-> !$isunknown(push_data_i))
  `AKS_ASSERT_KNOWN(control_known_a, {push_valid_i, pop_i, head_valid_o, free_o})

endmodule
