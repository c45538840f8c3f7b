// ============================================================================
// aks_cb_ram_fifo.sv
// RAM-based FIFO with a prefetched head
// ============================================================================

`include "aks_assert.svh"

module aks_cb_ram_fifo #(
    parameter  int unsigned WIDTH  = 24,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             pop_valid_o,
    input  logic             pop_i,
    output logic [WIDTH-1:0] pop_data_o
);

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] unread;
  logic             head_valid_q;
  logic             fetch;

  // --------------------------------------------------------------------------
  // Head prefetch
  // --------------------------------------------------------------------------
  // Only entries written at an earlier edge count as unread, so a fetch never
  // reads the address that is being written in the same cycle.
  assign unread      = wr_ptr_q - rd_ptr_q;
  assign fetch       = (unread != '0) && (!head_valid_q || pop_i);
  assign pop_valid_o = head_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      head_valid_q <= fetch || (head_valid_q && !pop_i);
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  // The read register of the RAM holds the head, because it only loads on a
  // fetch.
  aks_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_i),
      .waddr_i(wr_ptr_q[ADDR_W-1:0]),
      .wdata_i(push_data_i),
      .re_i   (fetch),
      .raddr_i(rd_ptr_q[ADDR_W-1:0]),
      .rdata_o(pop_data_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(depth_power_of_two_a, DEPTH == (1 << ADDR_W))
`ifndef AKS_ASSERT_OFF
  logic [PTR_W-1:0] occupancy;
  assign occupancy = unread + PTR_W'(head_valid_q);
`endif
  `AKS_ASSERT(occupancy_in_range_a, occupancy <= PTR_W'(DEPTH))
  `AKS_ASSERT_NEVER(push_when_full_a, push_i && (occupancy == PTR_W'(DEPTH)))
  `AKS_ASSERT_NEVER(pop_when_empty_a, pop_i && !head_valid_q)
  `AKS_ASSERT_KNOWN(push_known_a, push_i)
  `AKS_ASSERT_KNOWN(pop_known_a, pop_i)
  `AKS_ASSERT(pop_data_known_a, pop_valid_o |-> !$isunknown(pop_data_o))
  `AKS_ASSERT(head_holds_a, pop_valid_o && !pop_i |=> pop_valid_o && $stable(pop_data_o))

endmodule
