// ============================================================================
// aks_cov_acl_count.sv
// Test-plan cover points of the hit counters
// ============================================================================

module aks_cov_acl_count
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = 512
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input slot_t                             t_slot_i,
    input winner_t                           t_winner_i,
    input logic                              c2_access_i,
    input logic    [                    3:0] c2_select_i,
    input logic                              sweep_active_i,
    input logic    [$clog2(ENTRY_COUNT)-1:0] sweep_row_i
);

  // Forwarding sources of the counter unit, slots one, two and three ahead
  localparam int unsigned FROM_C3 = 0;
  localparam int unsigned FROM_LAST = 1;
  localparam int unsigned FROM_PREV = 2;

  // --------------------------------------------------------------------------
  // Slot kinds at C0 and the two slots ahead
  // --------------------------------------------------------------------------
  logic                     hit;
  logic                     read_clear;
  logic                     entry_write;
  logic                     entry_clear;
  logic [ENTRY_INDEX_W-1:0] entry;

  assign hit = t_slot_i.valid && !t_slot_i.bubble && t_winner_i.hit;
  assign read_clear = t_slot_i.valid && t_slot_i.bubble && t_slot_i.op == OP_READ_COUNTERS &&
      t_slot_i.clear;
  assign entry_write = t_slot_i.valid && t_slot_i.bubble && t_slot_i.op == OP_WRITE_ENTRY;
  assign entry_clear = t_slot_i.valid && t_slot_i.bubble && t_slot_i.op == OP_CLEAR_ENTRY;
  assign entry = t_slot_i.bubble ? t_slot_i.index : t_winner_i.index;

  logic                     hit_1_q;
  logic                     hit_2_q;
  logic                     read_clear_1_q;
  logic [ENTRY_INDEX_W-1:0] entry_1_q;
  logic [ENTRY_INDEX_W-1:0] entry_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_1_q        <= 1'b0;
      hit_2_q        <= 1'b0;
      read_clear_1_q <= 1'b0;
      entry_1_q      <= '0;
      entry_2_q      <= '0;
    end else begin
      hit_1_q        <= hit;
      hit_2_q        <= hit_1_q;
      read_clear_1_q <= read_clear;
      entry_1_q      <= entry;
      entry_2_q      <= entry_1_q;
    end
  end

  // --------------------------------------------------------------------------
  // Counter clear in progress
  // --------------------------------------------------------------------------
  // Sampled without reset, so that the edge on which the reset is seen still
  // holds the state from before it
  logic sweep_midway_q;

  always_ff @(posedge clk_i) begin
    sweep_midway_q <= rst_ni && sweep_active_i && sweep_row_i != '0;
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // Forwarding at C2 from each distance
  forward_one_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) c2_access_i && c2_select_i[FROM_C3]);
  forward_two_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) c2_access_i && c2_select_i[FROM_LAST]);
  forward_three_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) c2_access_i && c2_select_i[FROM_PREV]);

  // Hit, READ_COUNTERS with clear, hit, on one entry in consecutive slots
  read_clear_in_run_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  hit && read_clear_1_q && hit_2_q && entry == entry_1_q && entry_1_q == entry_2_q);

  // Bubble on the entry that the key just ahead of it hit
  replace_behind_hit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entry_write && hit_1_q && entry == entry_1_q);
  clear_behind_hit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entry_clear && hit_1_q && entry == entry_1_q);

  // Reset while the clear sweep is part way through the rows
  reset_in_clear_c :
  cover property (@(posedge clk_i) !rst_ni && sweep_midway_q);

endmodule
