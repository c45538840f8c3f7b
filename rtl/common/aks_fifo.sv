// ============================================================================
// aks_fifo.sv
// Flop-based synchronous FIFO
// ============================================================================

`include "aks_assert.svh"

module aks_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_valid_i,
    output logic               push_ready_o,
    input  logic [  WIDTH-1:0] push_data_i,
    output logic               pop_valid_o,
    input  logic               pop_ready_i,
    output logic [  WIDTH-1:0] pop_data_o,
    output logic [LEVEL_W-1:0] level_o
);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q, wr_ptr_d;
  logic [PTR_W-1:0] rd_ptr_q, rd_ptr_d;
  logic [LEVEL_W-1:0] level_q, level_d;
  logic push, pop;

  assign push_ready_o = (level_q != LEVEL_W'(DEPTH));
  assign pop_valid_o  = (level_q != '0);
  assign level_o      = level_q;

  // A read pointer past the last entry returns zero. It cannot occur after
  // reset, but at a depth that is not a power of two its x could not be
  // matched by any netlist in an equivalence check.
  assign pop_data_o   = (32'(rd_ptr_q) < DEPTH) ? storage_q[rd_ptr_q] : '0;

  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;

  // Pointer and level update
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    level_d  = level_q;
    if (push) begin
      wr_ptr_d = (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop) begin
      rd_ptr_d = (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      level_d = level_q + 1'b1;
    end else if (pop && !push) begin
      level_d = level_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      level_q  <= level_d;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[wr_ptr_q] <= push_data_i;
    end
  end

  // Assertions
  `AKS_ASSERT_STATIC(depth_positive_a, DEPTH >= 1)
  `AKS_ASSERT(level_in_range_a, level_q <= LEVEL_W'(DEPTH))
  `AKS_ASSERT_KNOWN(pop_valid_known_a, pop_valid_o)
  `AKS_ASSERT(pop_data_known_a, pop_valid_o |-> !$isunknown(pop_data_o))

endmodule
