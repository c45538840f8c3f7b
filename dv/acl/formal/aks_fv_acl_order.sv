// ============================================================================
// aks_fv_acl_order.sv
// Bubble order and result flow proof of the ACL datapath
// ============================================================================

module aks_fv_acl_order
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = 8,
    parameter int unsigned BANK_COUNT  = 2,
    localparam int unsigned ENTRY_W    = $clog2(ENTRY_COUNT)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Keys
    input  logic               key_valid_i,
    input  logic [        5:0] key_bits_i,
    output logic               key_ready_o,
    // Results
    input  logic               res_ready_i,
    output logic               res_valid_o,
    // Bubbles
    input  logic               bubble_valid_i,
    input  logic               bubble_force_i,
    input  logic [        2:0] bubble_op_i,
    input  logic               bubble_clear_i,
    input  logic [ENTRY_W-1:0] bubble_index_i,
    input  logic [        7:0] bubble_value_i,
    input  logic [        7:0] bubble_mask_i,
    input  logic [        1:0] bubble_priority_i,
    input  logic [        1:0] bubble_action_i,
    input  logic [        7:0] bubble_range_i,
    output logic               bubble_ready_o,
    // End of the counter clear
    input  logic               counters_ready_i
);

  // --------------------------------------------------------------------------
  // Sizes of the shadow state
  // --------------------------------------------------------------------------
  // Keys carry six free bits and rules compare those and the bits of range
  // checkers 0 and 1. The compare, tree and checkers treat every bit of a
  // field alike, so the other bits are held at zero to keep the proof small.
  localparam int unsigned KEY_BITS = 6;
  localparam int unsigned CHECKERS = 2;
  localparam int unsigned RULE_BITS = KEY_BITS + CHECKERS;
  localparam int unsigned CREDITS = credit_count(ENTRY_COUNT);
  localparam int unsigned LATENCY = tree_stages(ENTRY_COUNT) + 5;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned SERIAL_W = $clog2(QUEUE_DEPTH) + 1;

  localparam int unsigned KEY_PLACE[KEY_BITS] = '{64, 65, 80, 81, 96, 120};

  typedef logic [SERIAL_W-1:0] serial_t;
  typedef logic [RULE_BITS-1:0] rule_bits_t;

  typedef struct packed {
    logic               hit;
    logic [ENTRY_W-1:0] entry;
    logic [1:0]         action;
  } expect_t;

  // --------------------------------------------------------------------------
  // Bit placement
  // --------------------------------------------------------------------------
  function automatic logic [MATCH_W-1:0] place(rule_bits_t bits);
    logic [MATCH_W-1:0] word;
    word = '0;
    for (int unsigned b = 0; b < KEY_BITS; b++) begin
      word[KEY_PLACE[b]] = bits[b];
    end
    for (int unsigned r = 0; r < CHECKERS; r++) begin
      word[KEY_DATA_W+r] = bits[KEY_BITS+r];
    end
    return word;
  endfunction

  // Range checker fields: enable, field, low and high of three bits each
  function automatic range_cfg_t widen_range(logic [7:0] bits);
    range_cfg_t cfg;
    cfg.enable = bits[7];
    cfg.field  = range_field_e'(bits[6]);
    cfg.low    = PORT_W'(bits[5:3]);
    cfg.high   = PORT_W'(bits[2:0]);
    return cfg;
  endfunction

  // --------------------------------------------------------------------------
  // Bubble as the command engine issues it
  // --------------------------------------------------------------------------
  // NONE and SET_DEFAULT carry index 0, and only READ_COUNTERS a clear flag.
  // Range writes name checker 0 or 1, the only checkers that rules compare.
  bubble_op_e               bubble_op;
  logic                     index_used;
  logic       [ENTRY_W-1:0] bubble_index;
  bubble_t                  bubble;

  assign bubble_op = bubble_op_e'(bubble_op_i);
  assign index_used = bubble_op != OP_NONE && bubble_op != OP_SET_DEFAULT;
  assign bubble_index = (bubble_op == OP_WRITE_RANGE) ? ENTRY_W'(bubble_index_i[0]) :
      ENTRY_W'(bubble_index_i);

  always_comb begin
    bubble               = '0;
    bubble.op            = bubble_op;
    bubble.clear         = bubble_clear_i && bubble_op == OP_READ_COUNTERS;
    bubble.index         = index_used ? ENTRY_INDEX_W'(bubble_index) : '0;
    bubble.value         = place(bubble_value_i);
    bubble.mask          = place(bubble_mask_i);
    bubble.rule_priority = PRIORITY_W'(bubble_priority_i);
    bubble.action        = ACTION_W'(bubble_action_i);
    bubble.range         = widen_range(bubble_range_i);
  end

  // --------------------------------------------------------------------------
  // Key
  // --------------------------------------------------------------------------
  serial_t                    key_serial_q;
  logic      [KEY_DATA_W-1:0] key_data;
  key_user_t                  key_user;

  assign key_data        = KEY_DATA_W'(place(RULE_BITS'(key_bits_i)));
  assign key_user.tag    = TAG_W'(key_serial_q);
  assign key_user.length = '0;

  // --------------------------------------------------------------------------
  // Datapath units, connected as in aks_acl
  // --------------------------------------------------------------------------
  slot_t                                  k_slot;
  logic    [ BANK_COUNT-1:0][MATCH_W-1:0] k_key;
  logic    [ BANK_COUNT-1:0][MATCH_W-1:0] k_mask;
  slot_t                                  m_slot;
  logic    [ENTRY_COUNT-1:0]              m_hit;
  slot_t                                  t_slot;
  winner_t                                t_winner;
  logic    [   RESULT_W-1:0]              res_data;
  logic                                   credit_return;
  logic                                   key_taken;
  logic                                   keys_idle;
  logic                                   take_key;
  logic                                   take_bubble;
  logic                                   take_result;

  aks_acl_intake #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_key_tdata_i   (key_data),
      .s_key_tuser_i   (key_user),
      .s_key_tvalid_i  (key_valid_i),
      .s_key_tready_o  (key_ready_o),
      .enable_i        (1'b1),
      .counters_ready_i(counters_ready_i),
      .issue_valid_i   (bubble_valid_i),
      .issue_force_i   (bubble_force_i),
      .issue_bubble_i  (bubble),
      .issue_ready_o   (bubble_ready_o),
      .credit_return_i (credit_return),
      .k_slot_o        (k_slot),
      .k_key_o         (k_key),
      .k_mask_o        (k_mask),
      .key_taken_o     (key_taken),
      .keys_idle_o     (keys_idle)
  );

  aks_acl_match #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_match (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .k_slot_i(k_slot),
      .k_key_i (k_key),
      .k_mask_i(k_mask),
      .m_slot_o(m_slot),
      .m_hit_o (m_hit)
  );

  aks_acl_resolve #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_resolve (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .m_slot_i  (m_slot),
      .m_hit_i   (m_hit),
      .t_slot_o  (t_slot),
      .t_winner_o(t_winner)
  );

  aks_acl_result #(
      .ENTRY_COUNT(ENTRY_COUNT)
  ) u_result (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .t_slot_i       (t_slot),
      .t_winner_i     (t_winner),
      .m_res_tdata_o  (res_data),
      .m_res_tvalid_o (res_valid_o),
      .m_res_tready_i (res_ready_i),
      .credit_return_o(credit_return)
  );

  assign take_key    = key_valid_i && key_ready_o;
  assign take_bubble = bubble_ready_o;
  assign take_result = res_valid_o && res_ready_i;

  // --------------------------------------------------------------------------
  // Shadow rule set, in stage I order
  // --------------------------------------------------------------------------
  logic       [ENTRY_COUNT-1:0]      rule_valid_q;
  logic       [ENTRY_COUNT-1:0]      rule_written_q;
  rule_bits_t [ENTRY_COUNT-1:0]      rule_value_q;
  rule_bits_t [ENTRY_COUNT-1:0]      rule_mask_q;
  logic       [ENTRY_COUNT-1:0][1:0] rule_priority_q;
  logic       [ENTRY_COUNT-1:0][1:0] rule_action_q;
  logic       [   CHECKERS-1:0][7:0] checker_q;
  logic       [            1:0]      default_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_valid_q   <= '0;
      rule_written_q <= '0;
      checker_q      <= '0;
      default_q      <= '0;
    end else if (take_bubble) begin
      case (bubble_op)
        OP_WRITE_ENTRY: begin
          rule_valid_q[bubble_index_i]   <= 1'b1;
          rule_written_q[bubble_index_i] <= 1'b1;
        end
        OP_CLEAR_ENTRY: rule_valid_q[bubble_index_i] <= 1'b0;
        OP_WRITE_RANGE: begin
          checker_q[bubble_index[0]] <= bubble_range_i;
        end
        OP_SET_DEFAULT: default_q <= bubble_action_i;
        default: ;
      endcase
    end
  end

  // Rule data is not reset, as in the match array
  always_ff @(posedge clk_i) begin
    if (take_bubble && bubble_op == OP_WRITE_ENTRY) begin
      rule_value_q[bubble_index_i]    <= bubble_value_i;
      rule_mask_q[bubble_index_i]     <= bubble_mask_i;
      rule_priority_q[bubble_index_i] <= bubble_priority_i;
      rule_action_q[bubble_index_i]   <= bubble_action_i;
    end
  end

  // --------------------------------------------------------------------------
  // Reference classification of the key entering now
  // --------------------------------------------------------------------------
  rule_bits_t key_match;
  expect_t    expected;

  always_comb begin
    logic [PORT_W-1:0] port;
    logic [PORT_W-1:0] low;
    logic [PORT_W-1:0] high;
    logic [       1:0] best;

    key_match = RULE_BITS'(key_bits_i);
    for (int unsigned r = 0; r < CHECKERS; r++) begin
      port = checker_q[r][6] ? PORT_W'(key_bits_i[3:2]) : PORT_W'(key_bits_i[1:0]);
      low = PORT_W'(checker_q[r][5:3]);
      high = PORT_W'(checker_q[r][2:0]);
      key_match[KEY_BITS+r] = checker_q[r][7] && low <= port && port <= high;
    end

    // Linear search: lowest priority value, then lowest index
    expected = '0;
    best     = '0;
    for (int unsigned e = 0; e < ENTRY_COUNT; e++) begin
      if (rule_valid_q[e] && ((key_match ^ rule_value_q[e]) & rule_mask_q[e]) == '0 &&
          (!expected.hit || rule_priority_q[e] < best)) begin
        expected.hit   = 1'b1;
        expected.entry = ENTRY_W'(e);
        best           = rule_priority_q[e];
      end
    end
    if (expected.hit) begin
      expected.action = rule_action_q[expected.entry];
    end else begin
      expected.action = default_q;
    end
  end

  // --------------------------------------------------------------------------
  // Expected results in key order
  // --------------------------------------------------------------------------
  expect_t [QUEUE_DEPTH-1:0] queue_q;
  logic    [QUEUE_DEPTH-1:0] behind_bubble_q;
  logic    [QUEUE_DEPTH-1:0] new_rule_q;
  logic                      new_rule;
  logic                      write_last_q;
  logic    [    ENTRY_W-1:0] write_index_q;
  serial_t                   pop_serial_q;
  serial_t                   outstanding;
  expect_t                   head;
  result_t                   head_result;
  logic                      bubble_last_q;

  // The key hits the rule written by the bubble just ahead of it
  assign new_rule    = write_last_q && expected.hit && expected.entry == write_index_q;
  assign outstanding = key_serial_q - pop_serial_q;
  assign head        = queue_q[pop_serial_q[SERIAL_W-2:0]];

  always_comb begin
    head_result        = '0;
    head_result.tag    = TAG_W'(pop_serial_q);
    head_result.hit    = head.hit;
    head_result.entry  = ENTRY_INDEX_W'(head.entry);
    head_result.action = ACTION_W'(head.action);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_serial_q  <= '0;
      pop_serial_q  <= '0;
      bubble_last_q <= 1'b0;
      write_last_q  <= 1'b0;
      write_index_q <= '0;
    end else begin
      if (take_key) begin
        key_serial_q <= key_serial_q + serial_t'(1);
      end
      if (take_result) begin
        pop_serial_q <= pop_serial_q + serial_t'(1);
      end
      bubble_last_q <= take_bubble;
      write_last_q  <= take_bubble && bubble_op == OP_WRITE_ENTRY;
      write_index_q <= ENTRY_W'(bubble_index_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_key) begin
      queue_q[key_serial_q[SERIAL_W-2:0]]         <= expected;
      behind_bubble_q[key_serial_q[SERIAL_W-2:0]] <= bubble_last_q;
      new_rule_q[key_serial_q[SERIAL_W-2:0]]      <= new_rule;
    end
  end

  // --------------------------------------------------------------------------
  // Keys due at the result FIFO
  // --------------------------------------------------------------------------
  // A key taken in cycle t has its result valid from cycle t + LATENCY on
  logic    [LATENCY-1:0] taken_line_q;
  serial_t               due_serial_q;
  serial_t               due_serial;
  serial_t               waiting;
  serial_t               in_line;

  assign due_serial = due_serial_q + serial_t'(taken_line_q[LATENCY-1]);
  assign waiting    = due_serial - pop_serial_q;

  always_comb begin
    in_line = '0;
    for (int unsigned stage = 0; stage < LATENCY; stage++) begin
      in_line += serial_t'(taken_line_q[stage]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_line_q <= '0;
      due_serial_q <= '0;
    end else begin
      taken_line_q <= {taken_line_q[LATENCY-2:0], take_key};
      due_serial_q <= due_serial;
    end
  end

  // --------------------------------------------------------------------------
  // Rule set as each stage sees it
  // --------------------------------------------------------------------------
  // Delayed copies of the shadow, read by the invariants below. A bubble
  // taken in cycle t writes the range checkers at K in cycle t + 1, the
  // entries at M in t + 2, the priorities at T1 in t + 3, the actions at A
  // after the tree, and the default action at R one cycle after that.
  localparam int unsigned ENTRY_DELAY = 2;
  localparam int unsigned PRIORITY_DELAY = 3;
  localparam int unsigned ACTION_DELAY = tree_stages(ENTRY_COUNT) + 3;
  localparam int unsigned DEFAULT_DELAY = tree_stages(ENTRY_COUNT) + 4;

  logic       [      CHECKERS-1:0][            7:0]      checker_k_q;
  logic       [   ENTRY_DELAY-1:0][ENTRY_COUNT-1:0]      valid_hist_q;
  rule_bits_t [   ENTRY_DELAY-1:0][ENTRY_COUNT-1:0]      value_hist_q;
  rule_bits_t [   ENTRY_DELAY-1:0][ENTRY_COUNT-1:0]      mask_hist_q;
  logic       [  ACTION_DELAY-1:0][ENTRY_COUNT-1:0]      written_hist_q;
  logic       [PRIORITY_DELAY-1:0][ENTRY_COUNT-1:0][1:0] priority_hist_q;
  logic       [  ACTION_DELAY-1:0][ENTRY_COUNT-1:0][1:0] action_hist_q;
  logic       [ DEFAULT_DELAY-1:0][            1:0]      default_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checker_k_q    <= '0;
      valid_hist_q   <= '0;
      written_hist_q <= '0;
      default_hist_q <= '0;
    end else begin
      checker_k_q    <= checker_q;
      valid_hist_q   <= {valid_hist_q[ENTRY_DELAY-2:0], rule_valid_q};
      written_hist_q <= {written_hist_q[ACTION_DELAY-2:0], rule_written_q};
      default_hist_q <= {default_hist_q[DEFAULT_DELAY-2:0], default_q};
    end
  end

  always_ff @(posedge clk_i) begin
    value_hist_q    <= {value_hist_q[ENTRY_DELAY-2:0], rule_value_q};
    mask_hist_q     <= {mask_hist_q[ENTRY_DELAY-2:0], rule_mask_q};
    priority_hist_q <= {priority_hist_q[PRIORITY_DELAY-2:0], rule_priority_q};
    action_hist_q   <= {action_hist_q[ACTION_DELAY-2:0], rule_action_q};
  end

  // --------------------------------------------------------------------------
  // Unit state read by the invariants
  // --------------------------------------------------------------------------
  localparam int unsigned BANK_ENTRY_COUNT = ENTRY_COUNT / BANK_COUNT;
  localparam int unsigned FIFO_DEPTH = CREDITS;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);

  logic       [ENTRY_COUNT-1:0]                 unit_valid;
  logic       [ENTRY_COUNT-1:0][   MATCH_W-1:0] unit_value;
  logic       [ENTRY_COUNT-1:0][   MATCH_W-1:0] unit_mask;
  logic       [ENTRY_COUNT-1:0][PRIORITY_W-1:0] unit_priority;
  logic       [ENTRY_COUNT-1:0][  ACTION_W-1:0] unit_action;
  range_cfg_t [RANGE_COUNT-1:0]                 unit_range;
  logic       [ FIFO_DEPTH-1:0][  RESULT_W-1:0] unit_fifo;

  for (genvar b = 0; b < BANK_COUNT; b++) begin : g_unit_bank
    for (genvar e = 0; e < BANK_ENTRY_COUNT; e++) begin : g_unit_entry
      assign unit_valid[b*BANK_ENTRY_COUNT+e] = u_match.g_bank[b].u_bank.g_entry[e].valid_q;
      assign unit_value[b*BANK_ENTRY_COUNT+e] = u_match.g_bank[b].u_bank.g_entry[e].value_q;
      assign unit_mask[b*BANK_ENTRY_COUNT+e]  = u_match.g_bank[b].u_bank.g_entry[e].mask_q;
    end
  end

  for (genvar e = 0; e < ENTRY_COUNT; e++) begin : g_unit_entry
    assign unit_priority[e] = u_resolve.g_entry[e].priority_q;
    assign unit_action[e]   = u_result.u_action_ram.g_flops.mem_q[e];
  end

  for (genvar slot = 0; slot < FIFO_DEPTH; slot++) begin : g_unit_fifo
    assign unit_fifo[slot] = u_result.u_result_fifo.storage_q[slot];
  end

  assign unit_range = u_intake.range_cfg_q;

  // FIFO pointers as the FIFO should hold them. A result is pushed in the
  // cycle before it is due.
  logic [FIFO_PTR_W-1:0] fifo_rd_q;
  logic [FIFO_PTR_W-1:0] fifo_wr_q;
  logic [FIFO_PTR_W-1:0] fifo_wr;

  assign fifo_wr = !taken_line_q[LATENCY-1] ? fifo_wr_q :
      (fifo_wr_q == FIFO_PTR_W'(FIFO_DEPTH - 1)) ? '0 : fifo_wr_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_rd_q <= '0;
      fifo_wr_q <= '0;
    end else begin
      if (take_result) begin
        fifo_rd_q <= (fifo_rd_q == FIFO_PTR_W'(FIFO_DEPTH - 1)) ? '0 : fifo_rd_q + 1'b1;
      end
      fifo_wr_q <= fifo_wr;
    end
  end

  // Expected result of the key with serial number n
  function automatic result_t expected_result(serial_t serial);
    result_t result;
    expect_t entry;
    entry         = queue_q[serial[SERIAL_W-2:0]];
    result        = '0;
    result.tag    = TAG_W'(serial);
    result.hit    = entry.hit;
    result.entry  = ENTRY_INDEX_W'(entry.entry);
    result.action = ACTION_W'(entry.action);
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  logic shadow_holds;
  logic ranges_hold;
  logic entries_hold;
  logic priorities_hold;
  logic actions_hold;
  logic default_holds;
  logic credits_hold;
  logic fifo_holds;

  // Only a written entry can be valid in the shadow
  assign shadow_holds = (rule_valid_q & ~rule_written_q) == '0;

  always_comb begin
    ranges_hold = 1'b1;
    for (int unsigned r = 0; r < RANGE_COUNT; r++) begin
      if (r < CHECKERS) begin
        ranges_hold &= unit_range[r] == widen_range(checker_k_q[r]);
      end else begin
        ranges_hold &= unit_range[r] == '0;
      end
    end

    entries_hold    = 1'b1;
    priorities_hold = 1'b1;
    actions_hold    = 1'b1;
    for (int unsigned e = 0; e < ENTRY_COUNT; e++) begin
      entries_hold &= unit_valid[e] == valid_hist_q[ENTRY_DELAY-1][e];
      if (valid_hist_q[ENTRY_DELAY-1][e]) begin
        entries_hold &= unit_value[e] == place(value_hist_q[ENTRY_DELAY-1][e]) &&
            unit_mask[e] == place(mask_hist_q[ENTRY_DELAY-1][e]);
      end
      if (written_hist_q[PRIORITY_DELAY-1][e]) begin
        priorities_hold &= unit_priority[e] == PRIORITY_W'(priority_hist_q[PRIORITY_DELAY-1][e]);
      end
      if (written_hist_q[ACTION_DELAY-1][e]) begin
        actions_hold &= unit_action[e] == ACTION_W'(action_hist_q[ACTION_DELAY-1][e]);
      end
    end

    default_holds = u_result.default_action_q == ACTION_W'(default_hist_q[DEFAULT_DELAY-1]);

    credits_hold = 32'(u_intake.u_bubble_intake.credit_q) ==
        CREDITS - 32'(outstanding) - 32'(u_result.credit_return_q) &&
        u_intake.u_bubble_intake.has_credit_q == (u_intake.u_bubble_intake.credit_q != '0);

    fifo_holds = key_serial_q == due_serial_q + in_line &&
        32'(u_result.u_result_fifo.level_q) == 32'(waiting) &&
        u_result.u_result_fifo.rd_ptr_q == fifo_rd_q && u_result.u_result_fifo.wr_ptr_q == fifo_wr &&
        (32'(fifo_rd_q) + 32'(waiting)) % FIFO_DEPTH == 32'(fifo_wr);
    for (int unsigned ahead = 0; ahead < FIFO_DEPTH; ahead++) begin
      if (serial_t'(ahead) < waiting) begin
        fifo_holds &= unit_fifo[(32'(fifo_rd_q)+ahead)%FIFO_DEPTH] ==
            expected_result(pop_serial_q + serial_t'(ahead));
      end
    end
  end

  // The counter clear ends once after each reset
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= counters_ready_i;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);

  // Contract of the command engine
  bubble_op_m :
  assume property (@(posedge clk_i) bubble_op_i <= 3'(OP_SET_DEFAULT));
  bubble_ready_m :
  assume property (@(posedge clk_i) !bubble_valid_i || counters_ready_i);
  ready_stays_m :
  assume property (@(posedge clk_i) !rst_ni || !ready_q || counters_ready_i);
  bubble_force_m :
  assume property (@(posedge clk_i) !bubble_force_i || bubble_valid_i);

  // Every result is the classification under the bubbles ahead of its key
  result_f :
  assert property (@(posedge clk_i) !rst_ni || !res_valid_o ||
                   (outstanding != '0 && res_data == head_result));
  credit_f :
  assert property (@(posedge clk_i) !rst_ni || outstanding <= serial_t'(CREDITS));
  due_f :
  assert property (@(posedge clk_i) !rst_ni || waiting == '0 || res_valid_o);
  fifo_room_f :
  assert property (@(posedge clk_i) !rst_ni || waiting <= serial_t'(CREDITS));

  // Strengthening invariants of the induction
  shadow_holds_f :
  assert property (@(posedge clk_i) !rst_ni || shadow_holds);
  ranges_hold_f :
  assert property (@(posedge clk_i) !rst_ni || ranges_hold);
  entries_hold_f :
  assert property (@(posedge clk_i) !rst_ni || entries_hold);
  priorities_hold_f :
  assert property (@(posedge clk_i) !rst_ni || priorities_hold);
  actions_hold_f :
  assert property (@(posedge clk_i) !rst_ni || actions_hold);
  default_holds_f :
  assert property (@(posedge clk_i) !rst_ni || default_holds);
  credits_hold_f :
  assert property (@(posedge clk_i) !rst_ni || credits_hold);
  fifo_holds_f :
  assert property (@(posedge clk_i) !rst_ni || fifo_holds);

  // Reachability
  hit_written_c :
  cover property (@(posedge clk_i) rst_ni && res_valid_o && new_rule_q[pop_serial_q[SERIAL_W-2:0]]);
  behind_bubble_c :
  cover property (@(posedge clk_i) rst_ni && take_result && behind_bubble_q[
      pop_serial_q[SERIAL_W-2:0]]);
  fifo_full_c :
  cover property (@(posedge clk_i) rst_ni && waiting == serial_t'(CREDITS) && key_valid_i);
  miss_default_c :
  cover property (@(posedge clk_i) rst_ni && res_valid_o && !head.hit && head.action != '0);
`else
  // Contract of the command engine
  bubble_op_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) bubble_op_i <= 3'(OP_SET_DEFAULT));
  bubble_ready_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) bubble_valid_i |-> counters_ready_i);
  ready_stays_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> counters_ready_i);
  bubble_force_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) bubble_force_i |-> bubble_valid_i);

  result_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_o |-> outstanding != '0 && res_data == head_result)
  else $error("%m: result differs from the reference classification");

  credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding <= serial_t'(CREDITS))
  else $error("%m: more keys in flight than result credits");

  due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting != '0 |-> res_valid_o)
  else $error("%m: result not valid %0d cycles after its key", LATENCY);

  fifo_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting <= serial_t'(CREDITS))
  else $error("%m: results waiting exceed the result FIFO");

  shadow_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_holds)
  else $error("%m: shadow entry valid but never written");
  ranges_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ranges_hold)
  else $error("%m: range checkers differ from the rule set at stage K");
  entries_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_hold)
  else $error("%m: entries differ from the rule set at stage M");
  priorities_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) priorities_hold)
  else $error("%m: priorities differ from the rule set at stage T1");
  actions_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) actions_hold)
  else $error("%m: actions differ from the rule set at stage A");
  default_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) default_holds)
  else $error("%m: default action differs from the rule set at stage R");
  credits_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_hold)
  else $error("%m: credit count differs from the keys in flight");
  fifo_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_holds)
  else $error("%m: result FIFO differs from the expected results");

  hit_written_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_o && new_rule_q[pop_serial_q[SERIAL_W-2:0]]);
  behind_bubble_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_result && behind_bubble_q[pop_serial_q[SERIAL_W-2:0]]);
  fifo_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      waiting == serial_t'(CREDITS) && key_valid_i);
  miss_default_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_o && !head.hit && head.action != '0);
`endif

endmodule
