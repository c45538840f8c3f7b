// ============================================================================
// aks_fv_resolve.sv
// Priority resolver proof against a linear search
// ============================================================================

module aks_fv_resolve
  import aks_acl_pkg::*;
#(
    parameter  int unsigned ENTRY_COUNT = 8,
    parameter  int unsigned BANK_COUNT  = 2,
    localparam int unsigned ROW_W       = $clog2(ENTRY_COUNT)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Slot and hit vector for stage M
    input  logic                   slot_valid_i,
    input  logic                   bubble_i,
    input  logic [            2:0] op_i,
    input  logic [      ROW_W-1:0] index_i,
    input  logic [ PRIORITY_W-1:0] priority_i,
    input  logic [      TAG_W-1:0] tag_i,
    input  logic [ENTRY_COUNT-1:0] hit_i,
    // Entries written since reset
    output logic [ENTRY_COUNT-1:0] written_o
);

  localparam int unsigned STAGE_COUNT = tree_stages(ENTRY_COUNT);

  // --------------------------------------------------------------------------
  // Stage M registers
  // --------------------------------------------------------------------------
  // The free inputs are registered on clk_i, so that the unit sees them
  // change only after a rising edge, as it does behind the match array. The
  // gated priority flops would otherwise see inputs that no flop can launch.
  slot_t                   slot_in;
  slot_t                   m_slot_q;
  logic  [ENTRY_COUNT-1:0] m_hit_q;

  always_comb begin
    slot_in               = '0;
    slot_in.valid         = slot_valid_i;
    slot_in.bubble        = bubble_i;
    slot_in.op            = bubble_op_e'(op_i);
    slot_in.index         = ENTRY_INDEX_W'(index_i);
    slot_in.rule_priority = priority_i;
    slot_in.tag           = tag_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_slot_q <= '0;
      m_hit_q  <= '0;
    end else begin
      m_slot_q <= slot_in;
      m_hit_q  <= hit_i;
    end
  end

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  slot_t   t_slot;
  winner_t t_winner;

  aks_acl_resolve #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_resolve (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .m_slot_i  (m_slot_q),
      .m_hit_i   (m_hit_q),
      .t_slot_o  (t_slot),
      .t_winner_o(t_winner)
  );

  // --------------------------------------------------------------------------
  // Reference priorities and linear search
  // --------------------------------------------------------------------------
  typedef struct packed {
    slot_t   slot;
    winner_t winner;
    logic    tie;
    logic    overtake;
    logic    fresh;
  } expect_t;

  logic    [ENTRY_COUNT-1:0][PRIORITY_W-1:0] shadow_q;
  logic    [ENTRY_COUNT-1:0]                 written_q;
  logic                                      write;
  logic                                      key;
  expect_t                                   search;
  expect_t [STAGE_COUNT-1:0]                 expect_q;
  logic                                      last_write_q;
  logic    [      ROW_W-1:0]                 last_index_q;

  assign write = m_slot_q.valid && m_slot_q.bubble && m_slot_q.op == OP_WRITE_ENTRY;
  assign key = m_slot_q.valid && !m_slot_q.bubble;
  assign written_o = written_q;

  // Lowest priority value wins, then the lowest index. The flags note an
  // equal priority above the winner, and a winner above the first hit.
  always_comb begin
    logic [PRIORITY_W-1:0] best;
    search      = '0;
    search.slot = m_slot_q;
    best        = '0;
    if (key) begin
      for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
        if (m_hit_q[entry]) begin
          if (!search.winner.hit || shadow_q[entry] < best) begin
            search.overtake     = search.winner.hit;
            search.tie          = 1'b0;
            search.winner.hit   = 1'b1;
            search.winner.index = ENTRY_INDEX_W'(entry);
            best                = shadow_q[entry];
          end else if (shadow_q[entry] == best) begin
            search.tie = 1'b1;
          end
        end
      end
      search.fresh = search.winner.hit && last_write_q &&
          (search.winner.index == ENTRY_INDEX_W'(last_index_q));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      if (write && m_slot_q.index == ENTRY_INDEX_W'(entry)) begin
        shadow_q[entry] <= m_slot_q.rule_priority;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q    <= '0;
      expect_q     <= '0;
      last_write_q <= 1'b0;
      last_index_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
        if (write && m_slot_q.index == ENTRY_INDEX_W'(entry)) begin
          written_q[entry] <= 1'b1;
        end
      end
      expect_q[0] <= search;
      for (int stage = 1; stage < STAGE_COUNT; stage++) begin
        expect_q[stage] <= expect_q[stage-1];
      end
      last_write_q <= write;
      last_index_q <= m_slot_q.index[ROW_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  expect_t result;
  logic    hits_written;
  logic    op_legal;
  logic    winner_correct;

  assign result = expect_q[STAGE_COUNT-1];

  // Keys hit only entries written since reset
  assign hits_written = !key || ((m_hit_q & ~written_q) == '0);
  assign op_legal = !m_slot_q.valid || !m_slot_q.bubble || m_slot_q.op <= OP_SET_DEFAULT;

  assign winner_correct = (t_slot.valid == result.slot.valid) &&
      (!t_slot.valid || ((t_slot == result.slot) && (t_winner.hit == result.winner.hit) &&
                         (!t_winner.hit || t_winner.index == result.winner.index)));

  // --------------------------------------------------------------------------
  // Strengthening invariant
  // --------------------------------------------------------------------------
  // The priority of every written entry equals the reference
  logic [ENTRY_COUNT-1:0] priority_held;

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_priority_tap
    assign priority_held[entry] = !written_q[entry] ||
        (u_resolve.g_entry[entry].priority_q == shadow_q[entry]);
  end

  // --------------------------------------------------------------------------
  // Reachable states
  // --------------------------------------------------------------------------
  logic tie_out;
  logic overtake_out;
  logic fresh_out;
  logic every_hit_out;
  logic miss_out;
  logic every_hit_q;
  logic [STAGE_COUNT-1:0] every_hit_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      every_hit_pipe_q <= '0;
    end else begin
      every_hit_pipe_q <= STAGE_COUNT'({every_hit_pipe_q, key && (m_hit_q == '1)});
    end
  end

  assign every_hit_q = every_hit_pipe_q[STAGE_COUNT-1];
  assign tie_out = t_slot.valid && !t_slot.bubble && result.tie;
  assign overtake_out = t_slot.valid && !t_slot.bubble && result.overtake;
  assign fresh_out = t_slot.valid && !t_slot.bubble && result.fresh;
  assign every_hit_out = t_slot.valid && every_hit_q &&
      t_winner.index == ENTRY_INDEX_W'(ENTRY_COUNT - 1);
  assign miss_out = t_slot.valid && !t_slot.bubble && !t_winner.hit;

`ifdef FORMAL
  // Each formal step is one clock phase, so the latch of every entry gate is
  // open exactly while clk_i is low
  aks_fv_clock u_clock (.clk_i(clk_i));

  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);
  hits_written_m :
  assume property (@(posedge clk_i) !rst_ni || hits_written);
  op_legal_m :
  assume property (@(posedge clk_i) !rst_ni || op_legal);

  winner_f :
  assert property (@(posedge clk_i) !rst_ni || winner_correct);
  priority_f :
  assert property (@(posedge clk_i) !rst_ni || (priority_held == '1));

  tie_c :
  cover property (@(posedge clk_i) rst_ni && tie_out);
  overtake_c :
  cover property (@(posedge clk_i) rst_ni && overtake_out);
  fresh_c :
  cover property (@(posedge clk_i) rst_ni && fresh_out);
  every_hit_c :
  cover property (@(posedge clk_i) rst_ni && every_hit_out);
  miss_c :
  cover property (@(posedge clk_i) rst_ni && miss_out);
`else
  // Environment: keys hit written entries only, bubbles carry a known op
  hits_written_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) hits_written)
  else $error("%m: key hit an entry never written (%b)", $sampled(m_hit_q & ~written_q));
  op_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) op_legal)
  else $error("%m: bubble with unknown op %0d", $sampled(m_slot_q.op));

  // The winner is the linear search's, and the slot passes unchanged
  winner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) winner_correct)
  else
    $error(
        "%m: winner %0b/%0d, expected %0b/%0d",
        $sampled(
            t_winner.hit
        ),
        $sampled(
            t_winner.index
        ),
        $sampled(
            result.winner.hit
        ),
        $sampled(
            result.winner.index
        )
    );

  // A written priority is held until the next write of its entry
  priority_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) priority_held == '1)
  else $error("%m: stored priority differs from the reference (%b)", $sampled(priority_held));

  tie_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tie_out);
  overtake_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) overtake_out);
  fresh_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fresh_out);
  every_hit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) every_hit_out);
  miss_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) miss_out);
`endif

endmodule
