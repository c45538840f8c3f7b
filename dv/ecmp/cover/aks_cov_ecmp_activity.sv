// ============================================================================
// aks_cov_ecmp_activity.sv
// Test-plan cover points of the activity bits
// ============================================================================

module aks_cov_ecmp_activity
  import aks_ecmp_pkg::*;
#(
    parameter  int unsigned BUCKET_COUNT = 8192,
    localparam int unsigned ROW_ADDR_W   = $clog2(BUCKET_COUNT >> ROW_BIT_W)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  b_set_i,
    input logic                  b_read_activity_i,
    input logic [           3:0] b_select_i,
    input logic [ROW_ADDR_W-1:0] b_row_i,
    input logic [ ROW_BIT_W-1:0] b_bit_i,
    input logic [     ROW_W-1:0] b_clear_i
);

  // Forwarding sources at B, the slots one, two and three ahead
  localparam int unsigned FROM_R = 0;
  localparam int unsigned FROM_LAST = 1;
  localparam int unsigned FROM_PREV = 2;
  localparam int unsigned AHEAD = 3;

  // --------------------------------------------------------------------------
  // Requests that passed B in the last three cycles
  // --------------------------------------------------------------------------
  logic [AHEAD-1:0]                 set_q;
  logic [AHEAD-1:0][ROW_ADDR_W-1:0] row_q;
  logic [AHEAD-1:0][ ROW_BIT_W-1:0] bit_q;
  logic                             clear_meets_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= '0;
      row_q <= '0;
      bit_q <= '0;
    end else begin
      set_q <= {set_q[AHEAD-2:0], b_set_i};
      row_q <= {row_q[AHEAD-2:0], b_row_i};
      bit_q <= {bit_q[AHEAD-2:0], b_bit_i};
    end
  end

  always_comb begin
    clear_meets_set = 1'b0;
    for (int ahead = 0; ahead < AHEAD; ahead++) begin
      if (set_q[ahead] && row_q[ahead] == b_row_i && b_clear_i[bit_q[ahead]]) begin
        clear_meets_set = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // A request one, two and three slots behind a write of its row
  forward_one_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_set_i && b_select_i[FROM_R]);
  forward_two_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_set_i && b_select_i[FROM_LAST]);
  forward_three_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_set_i && b_select_i[FROM_PREV]);

  // A READ_ACTIVITY whose mask clears a bit that a request ahead set but has
  // not yet written to the RAM
  clear_meets_request_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_read_activity_i && clear_meets_set);

endmodule
