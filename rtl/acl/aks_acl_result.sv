// ============================================================================
// aks_acl_result.sv
// Action RAM, default action and result FIFO
// ============================================================================

`include "aks_assert.svh"

module aks_acl_result
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = 512
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Last tree stage
    input  slot_t                  t_slot_i,
    input  winner_t                t_winner_i,
    // Result stream
    output logic    [RESULT_W-1:0] m_res_tdata_o,
    output logic                   m_res_tvalid_o,
    input  logic                   m_res_tready_i,
    // Result credit to the intake
    output logic                   credit_return_o
);

  localparam int unsigned ROW_W = $clog2(ENTRY_COUNT);
  localparam int unsigned FIFO_DEPTH = credit_count(ENTRY_COUNT);
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Stage A: action RAM
  // --------------------------------------------------------------------------
  logic                key_a;
  logic                hit_a;
  logic                action_write_a;
  logic                default_write_a;
  logic                ram_req;
  logic [   ROW_W-1:0] ram_row;
  logic [ACTION_W-1:0] ram_rdata;

  assign key_a           = t_slot_i.valid && !t_slot_i.bubble;
  assign hit_a           = key_a && t_winner_i.hit;
  assign action_write_a  = t_slot_i.valid && t_slot_i.bubble && t_slot_i.op == OP_WRITE_ENTRY;
  assign default_write_a = t_slot_i.valid && t_slot_i.bubble && t_slot_i.op == OP_SET_DEFAULT;

  // A WRITE_ENTRY bubble carries no key, so the port is free for its write
  assign ram_req         = hit_a || action_write_a;
  assign ram_row         = action_write_a ? t_slot_i.index[ROW_W-1:0] : t_winner_i.index[ROW_W-1:0];

  aks_ram_1rw #(
      .WIDTH(ACTION_W),
      .DEPTH(ENTRY_COUNT)
  ) u_action_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (action_write_a),
      .addr_i (ram_row),
      .wdata_i(t_slot_i.action),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Stage R register
  // --------------------------------------------------------------------------
  logic                     key_r_q;
  logic                     default_write_r_q;
  logic                     hit_r_q;
  logic [ENTRY_INDEX_W-1:0] entry_r_q;
  logic [        TAG_W-1:0] tag_r_q;
  logic [     ACTION_W-1:0] default_r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_r_q           <= 1'b0;
      default_write_r_q <= 1'b0;
    end else begin
      key_r_q           <= key_a;
      default_write_r_q <= default_write_a;
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_a) begin
      hit_r_q   <= t_winner_i.hit;
      entry_r_q <= t_winner_i.index;
      tag_r_q   <= t_slot_i.tag;
    end
    if (default_write_a) begin
      default_r_q <= t_slot_i.action;
    end
  end

  // --------------------------------------------------------------------------
  // Stage R: default action and result
  // --------------------------------------------------------------------------
  logic    [ACTION_W-1:0] default_action_q;
  result_t                result_r;

  // Written by a SET_DEFAULT bubble here, the only stage that reads it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      default_action_q <= '0;
    end else if (default_write_r_q) begin
      default_action_q <= default_r_q;
    end
  end

  always_comb begin
    result_r        = '0;
    result_r.tag    = tag_r_q;
    result_r.hit    = hit_r_q;
    result_r.entry  = hit_r_q ? entry_r_q : '0;
    result_r.action = hit_r_q ? ram_rdata : default_action_q;
  end

  // --------------------------------------------------------------------------
  // Result FIFO
  // --------------------------------------------------------------------------
  logic               push_ready;
  logic               pop;
  logic [LEVEL_W-1:0] level;
  logic               credit_return_q;

  aks_fifo #(
      .WIDTH(RESULT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_result_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(key_r_q),
      .push_ready_o(push_ready),
      .push_data_i (result_r),
      .pop_valid_o (m_res_tvalid_o),
      .pop_ready_i (m_res_tready_i),
      .pop_data_o  (m_res_tdata_o),
      .level_o     (level)
  );

  assign pop = m_res_tvalid_o && m_res_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_return_q <= 1'b0;
    end else begin
      credit_return_q <= pop;
    end
  end

  assign credit_return_o = credit_return_q;

  // Slot fields that belong to other stages
  logic slot_unused;
  assign slot_unused = ^{t_slot_i.clear, t_slot_i.rule_priority, t_slot_i.length, t_slot_i.index};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(
      entry_count_a,
      ENTRY_COUNT >= ENTRY_MIN && ENTRY_COUNT <= ENTRY_MAX && ENTRY_COUNT == (1 << ROW_W))

  `AKS_ASSERT_KNOWN(slot_valid_known_a, t_slot_i.valid)
  `AKS_ASSERT(slot_known_a, t_slot_i.valid |-> !$isunknown({t_slot_i.bubble, t_slot_i.op}))
  `AKS_ASSERT(winner_known_a, key_a |-> !$isunknown(t_winner_i))
  `AKS_ASSERT(winner_in_range_a, hit_a |-> 32'(t_winner_i.index) < ENTRY_COUNT)
  `AKS_ASSERT(write_in_range_a, action_write_a |-> 32'(t_slot_i.index) < ENTRY_COUNT)

  // Every result has a place, given the credits of the intake
  `AKS_ASSERT_NEVER(fifo_overflow_a, key_r_q && !push_ready)
  `AKS_ASSERT(level_within_credits_a, 32'(level) <= FIFO_DEPTH)

  // An entry that wins has had its action written
  `AKS_ASSERT(action_known_a, key_r_q && hit_r_q |-> !$isunknown(ram_rdata))
  `AKS_ASSERT(result_known_a, key_r_q |-> !$isunknown(result_r))

  // One credit per result taken, one cycle later
  `AKS_ASSERT(credit_per_pop_a, credit_return_o == $past(pop))
  `AKS_ASSERT_KNOWN(result_valid_known_a, m_res_tvalid_o)
  `AKS_ASSERT_HANDSHAKE(result_hold_a, m_res_tvalid_o, m_res_tready_i, m_res_tdata_o)

endmodule
