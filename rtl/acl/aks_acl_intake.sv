// ============================================================================
// aks_acl_intake.sv
// Key intake, bubble insertion and range checkers
// ============================================================================

`include "aks_assert.svh"

module aks_acl_intake
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = 512,
    parameter int unsigned BANK_COUNT  = 4
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Key stream
    input  logic    [KEY_DATA_W-1:0]              s_key_tdata_i,
    input  logic    [KEY_USER_W-1:0]              s_key_tuser_i,
    input  logic                                  s_key_tvalid_i,
    output logic                                  s_key_tready_o,
    // Flow control
    input  logic                                  enable_i,
    input  logic                                  counters_ready_i,
    // Bubbles from the command engine
    input  logic                                  issue_valid_i,
    input  logic                                  issue_force_i,
    input  bubble_t                               issue_bubble_i,
    output logic                                  issue_ready_o,
    // Result credit
    input  logic                                  credit_return_i,
    // Stage K to M
    output slot_t                                 k_slot_o,
    output logic    [BANK_COUNT-1:0][MATCH_W-1:0] k_key_o,
    output logic    [BANK_COUNT-1:0][MATCH_W-1:0] k_mask_o,
    // Events and idle
    output logic                                  key_taken_o,
    output logic                                  keys_idle_o
);

  // ==========================================================================
  // Stage I: key handshake or bubble
  // ==========================================================================
  logic      keys_open;
  logic      take_key;
  logic      take_bubble;
  logic      credits_full;
  key_user_t key_user;

  assign keys_open = enable_i && counters_ready_i;

  aks_bubble_intake #(
      .CREDITS(credit_count(ENTRY_COUNT))
  ) u_bubble_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_valid_i      (s_key_tvalid_i),
      .s_ready_o      (s_key_tready_o),
      .open_i         (keys_open),
      .issue_valid_i  (issue_valid_i),
      .issue_force_i  (issue_force_i),
      .issue_ready_o  (issue_ready_o),
      .credit_return_i(credit_return_i),
      .take_request_o (take_key),
      .take_bubble_o  (take_bubble),
      .credits_full_o (credits_full)
  );

  assign key_user = key_user_t'(s_key_tuser_i);

  // Slot, data and command registers of stage I
  slot_t                    i_slot_q;
  slot_t                    i_slot_d;
  logic       [MATCH_W-1:0] i_data_q;
  logic       [MATCH_W-1:0] i_data_d;
  logic       [MATCH_W-1:0] i_mask_q;
  range_cfg_t               i_range_q;

  always_comb begin
    i_slot_d        = '0;
    i_slot_d.valid  = take_key || take_bubble;
    i_slot_d.bubble = take_bubble;
    i_data_d        = issue_bubble_i.value;
    if (take_key) begin
      i_slot_d.tag    = key_user.tag;
      i_slot_d.length = key_user.length;
      i_data_d        = MATCH_W'(s_key_tdata_i);
    end else if (take_bubble) begin
      i_slot_d.op            = issue_bubble_i.op;
      i_slot_d.clear         = issue_bubble_i.clear;
      i_slot_d.index         = issue_bubble_i.index;
      i_slot_d.rule_priority = issue_bubble_i.rule_priority;
      i_slot_d.action        = issue_bubble_i.action;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i_slot_q <= '0;
    end else begin
      i_slot_q <= i_slot_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (i_slot_d.valid) begin
      i_data_q <= i_data_d;
    end
    if (take_bubble) begin
      i_mask_q  <= issue_bubble_i.mask;
      i_range_q <= issue_bubble_i.range;
    end
  end

  // ==========================================================================
  // Stage K: range checkers
  // ==========================================================================
  key_data_t                    i_key;
  range_cfg_t [RANGE_COUNT-1:0] range_cfg_q;
  logic       [RANGE_COUNT-1:0] range_hit;
  logic       [RANGE_COUNT-1:0] range_write;
  logic                         range_bubble;

  assign i_key        = key_data_t'(i_data_q[KEY_DATA_W-1:0]);
  assign range_bubble = i_slot_q.valid && i_slot_q.bubble && (i_slot_q.op == OP_WRITE_RANGE);

  for (genvar r = 0; r < RANGE_COUNT; r++) begin : g_range
    logic [PORT_W-1:0] port;

    assign port = (range_cfg_q[r].field == RANGE_DST_PORT) ? i_key.dst_port : i_key.src_port;
    assign range_hit[r] = range_cfg_q[r].enable && (port >= range_cfg_q[r].low) &&
        (port <= range_cfg_q[r].high);

    // A WRITE_RANGE bubble writes its checker at K, where keys read it
    assign range_write[r] = range_bubble && (i_slot_q.index == ENTRY_INDEX_W'(r));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        range_cfg_q[r] <= '0;
      end else if (range_write[r]) begin
        range_cfg_q[r] <= i_range_q;
      end
    end
  end

  // ==========================================================================
  // Stage K: match key and bank copies
  // ==========================================================================
  slot_t                    k_slot_q;
  match_key_t               match_key;
  logic       [MATCH_W-1:0] k_key_d;

  assign match_key.range_hit = range_hit;
  assign match_key.data      = i_key;

  // A bubble carries its rule value in the key copies
  assign k_key_d             = i_slot_q.bubble ? i_data_q : match_key;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_slot_q <= '0;
    end else begin
      k_slot_q <= i_slot_q;
    end
  end

  // One copy of key and mask per bank. The copies are equal by design and
  // are kept apart so that synthesis does not join them, because each one
  // limits the key's fan-out to the entries of its own bank.
  for (genvar b = 0; b < BANK_COUNT; b++) begin : g_bank_copy
    (* keep *)logic [MATCH_W-1:0] key_q;
    (* keep *)logic [MATCH_W-1:0] mask_q;

    always_ff @(posedge clk_i) begin
      if (i_slot_q.valid) begin
        key_q <= k_key_d;
      end
      if (i_slot_q.valid && i_slot_q.bubble) begin
        mask_q <= i_mask_q;
      end
    end

    assign k_key_o[b]  = key_q;
    assign k_mask_o[b] = mask_q;
  end

  assign k_slot_o    = k_slot_q;

  // ==========================================================================
  // Events and idle
  // ==========================================================================
  assign key_taken_o = i_slot_q.valid && !i_slot_q.bubble;
  assign keys_idle_o = credits_full && !i_slot_q.valid && !k_slot_q.valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(bank_split_a, BANK_COUNT >= 1 && ENTRY_COUNT % BANK_COUNT == 0)

  // Key stream
  `AKS_ASSERT_HANDSHAKE(key_hold_a, s_key_tvalid_i, s_key_tready_o, {s_key_tdata_i, s_key_tuser_i})
  `AKS_ASSERT(key_known_a, take_key |-> !$isunknown({s_key_tdata_i, s_key_tuser_i}))
  `AKS_ASSERT(ready_closed_a, !keys_open |-> !s_key_tready_o)

  // Bubbles
  `AKS_ASSERT(bubble_known_a, issue_ready_o |-> !$isunknown(issue_bubble_i))
  `AKS_ASSERT(range_index_a, range_bubble |-> int'(i_slot_q.index) < RANGE_COUNT)

  // Range checkers change only under a WRITE_RANGE bubble at K
  `AKS_ASSERT(range_stable_a, range_write == '0 |=> $stable(range_cfg_q))
  `AKS_ASSERT(range_write_onehot_a, $onehot0(range_write))

  // Stage K outputs
  `AKS_ASSERT_KNOWN(slot_valid_known_a, k_slot_o.valid)
  `AKS_ASSERT_KNOWN(key_taken_known_a, key_taken_o)
  `AKS_ASSERT_KNOWN(keys_idle_known_a, keys_idle_o)
  `AKS_ASSERT(slot_known_a, k_slot_o.valid |-> !$isunknown(k_slot_o))
  `AKS_ASSERT(key_copy_known_a, k_slot_o.valid |-> !$isunknown(k_key_o))
  `AKS_ASSERT(mask_copy_known_a, k_slot_o.valid && k_slot_o.bubble |-> !$isunknown(k_mask_o))

  for (genvar b = 1; b < BANK_COUNT; b++) begin : g_copy_assert
    `AKS_ASSERT(key_copy_equal_a, k_slot_o.valid |-> k_key_o[b] == k_key_o[0])
    `AKS_ASSERT(mask_copy_equal_a, k_slot_o.valid && k_slot_o.bubble |-> k_mask_o[b] == k_mask_o[0])
  end

endmodule
