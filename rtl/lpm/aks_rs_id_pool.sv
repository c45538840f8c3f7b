// ============================================================================
// aks_rs_id_pool.sv
// AXI read ID pool with prefetched free ID
// ============================================================================

`include "aks_assert.svh"

module aks_rs_id_pool #(
    parameter  int unsigned ID_COUNT   = 256,
    parameter  int unsigned FREE_COUNT = ID_COUNT,
    localparam int unsigned ID_W       = $clog2(ID_COUNT)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Prefetched free ID
    output logic            avail_o,
    output logic [ID_W-1:0] id_o,
    input  logic            take_i,
    // Returned ID
    input  logic            free_i,
    input  logic [ID_W-1:0] free_id_i
);

  // --------------------------------------------------------------------------
  // Free bitmap and prefetch register
  // --------------------------------------------------------------------------
  // A set bit marks a free ID. The prefetched ID is cleared from the bitmap when
  // it is loaded, so find-first never offers it twice. IDs from FREE_COUNT up
  // are kept by the port for its own use and are never free here.
  logic [ID_COUNT-1:0] free_q, free_d;
  logic next_valid_q, next_valid_d;
  logic [ID_W-1:0] next_id_q, next_id_d;
  logic            found;
  logic [ID_W-1:0] found_id;
  logic            load;

  aks_find_first #(
      .WIDTH(ID_COUNT)
  ) u_find_first (
      .in_i   (free_q),
      .valid_o(found),
      .idx_o  (found_id)
  );

  assign avail_o = next_valid_q;
  assign id_o    = next_id_q;
  assign load    = !next_valid_q || take_i;

  always_comb begin
    free_d       = free_q;
    next_valid_d = next_valid_q;
    next_id_d    = next_id_q;
    if (load) begin
      next_valid_d = found;
      if (found) begin
        next_id_d        = found_id;
        free_d[found_id] = 1'b0;
      end
    end
    if (free_i) begin
      free_d[free_id_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= ID_COUNT'({FREE_COUNT{1'b1}});
      next_valid_q <= 1'b0;
      next_id_q    <= '0;
    end else begin
      free_q       <= free_d;
      next_valid_q <= next_valid_d;
      next_id_q    <= next_id_d;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(id_count_power_of_two_a, ID_COUNT == (1 << ID_W))
  `AKS_ASSERT_STATIC(free_count_fits_a, FREE_COUNT > 0 && FREE_COUNT <= ID_COUNT)
  `AKS_ASSERT(free_in_range_a, free_i |-> 32'(free_id_i) < FREE_COUNT)
  `AKS_ASSERT(take_when_avail_a, take_i |-> avail_o)
  `AKS_ASSERT(free_not_free_a, free_i |-> !free_q[free_id_i])
  `AKS_ASSERT(free_not_prefetched_a, free_i && next_valid_q |-> free_id_i != next_id_q)
  `AKS_ASSERT_KNOWN(take_known_a, take_i)
  `AKS_ASSERT_KNOWN(free_known_a, free_i)
  `AKS_ASSERT(free_id_known_a, free_i |-> !$isunknown(free_id_i))

`ifndef AKS_ASSERT_OFF
  // Free, prefetched and outstanding IDs always sum to ID_COUNT
  logic [ID_W:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + (ID_W + 1)'(take_i) - (ID_W + 1)'(free_i);
    end
  end

  `AKS_ASSERT(id_count_kept_a, $countones(free_q)
              + 32'(next_valid_q) + 32'(outstanding_q) == FREE_COUNT)
`endif

endmodule
