// ============================================================================
// tb_aks_acl_resolve.sv
// Unit testbench of the priority resolver
// ============================================================================

`ifndef AKS_TB_ENTRY_COUNT
`define AKS_TB_ENTRY_COUNT 512
`endif

`ifndef AKS_TB_BANK_COUNT
`define AKS_TB_BANK_COUNT 4
`endif

module tb_aks_acl_resolve
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = `AKS_TB_ENTRY_COUNT,
    parameter int unsigned BANK_COUNT  = `AKS_TB_BANK_COUNT
);

  // --------------------------------------------------------------------------
  // Test sizes
  // --------------------------------------------------------------------------
  // A slot at m_slot_i in cycle c leaves at t_slot_o in cycle c + STAGES
  localparam int unsigned STAGES = tree_stages(ENTRY_COUNT);
  localparam int unsigned BANK_SIZE = ENTRY_COUNT / BANK_COUNT;
  localparam int unsigned PRIORITY_MAX = (1 << PRIORITY_W) - 1;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned DRAIN_SLACK = 64;
  localparam int unsigned MAX_REPORTED = 20;
  localparam int unsigned RANDOM_SLOTS = 30_000;
  localparam int unsigned HAZARD_TRIALS = 400;
  localparam int unsigned TIE_KEYS = 400;
  localparam int unsigned RESET_SLOTS = 2000;
  localparam int unsigned HIT_CHUNKS = (ENTRY_COUNT + 31) / 32;

  // Hit vector shapes of a key
  localparam int HITS_NONE = 0;
  localparam int HITS_ONE = 1;
  localparam int HITS_FEW = 2;
  localparam int HITS_BANK = 3;
  localparam int HITS_SPARSE = 4;
  localparam int HITS_DENSE = 5;
  localparam int HITS_ALL = 6;
  localparam int HITS_SHAPES = 7;

  // Priority ranges of rule writes
  localparam int RANGE_FULL = 0;
  localparam int RANGE_NARROW = 1;
  localparam int RANGE_EXTREME = 2;

  typedef logic [ENTRY_COUNT-1:0] hits_t;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  typedef struct {
    slot_t slot;
    hits_t hits;
  } stim_t;

  typedef struct {
    longint unsigned due;
    slot_t           slot;
    bit              is_key;
    winner_t         winner;
    int unsigned     hit_count;
  } expect_t;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic    clk;
  logic    rst_n;
  slot_t   m_slot;
  hits_t   m_hit;
  slot_t   t_slot;
  winner_t t_winner;

  initial clk = 1'b0;
  always #5 clk = !clk;

  aks_acl_resolve #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .m_slot_i  (m_slot),
      .m_hit_i   (m_hit),
      .t_slot_o  (t_slot),
      .t_winner_o(t_winner)
  );

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------
  int unsigned     rule_priority    [ENTRY_COUNT];
  hits_t           written;
  stim_t           stim_q           [          $];
  expect_t         expect_q         [          $];

  longint unsigned cycle;
  int              passed;
  int              failed;
  int unsigned     reset_cycles;
  bit              junk_fields;
  int              priority_range;

  // Exercise counts
  int unsigned     key_count;
  int unsigned     miss_count;
  int unsigned     tie_in_bank;
  int unsigned     tie_across_banks;
  int unsigned     winner_zero;
  int unsigned     winner_max;
  int unsigned     winner_first;
  int unsigned     winner_last;
  int unsigned     bank_wins        [ BANK_COUNT];
  int unsigned     shape_seen       [HITS_SHAPES];
  int unsigned     flips;
  hits_t           last_hits;
  winner_t         last_winner;
  bit              rewrite_since;
  int unsigned     write_count;

  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------
  function automatic void fail(input string message);
    failed++;
    if (failed <= MAX_REPORTED) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      fail(message);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Slot and hit vector builders
  // --------------------------------------------------------------------------
  function automatic logic [127:0] random_bits();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic hits_t random_vector();
    hits_t vector;
    for (int chunk = 0; chunk < HIT_CHUNKS; chunk++) begin
      vector = (vector << 32) | hits_t'($urandom);
    end
    return vector;
  endfunction

  // Fields that a slot does not use carry noise when junk_fields is set
  function automatic slot_t base_slot();
    logic [127:0] noise;
    noise = random_bits();
    return junk_fields ? slot_t'(noise[$bits(slot_t)-1:0]) : slot_t'('0);
  endfunction

  function automatic int unsigned random_priority();
    case (priority_range)
      RANGE_NARROW: return $urandom_range(3, 0);
      RANGE_EXTREME: begin
        case ($urandom_range(
            3, 0
        ))
          0: return 0;
          1: return 1;
          2: return PRIORITY_MAX - 1;
          default: return PRIORITY_MAX;
        endcase
      end
      default: return $urandom_range(PRIORITY_MAX, 0);
    endcase
  endfunction

  function automatic int unsigned random_entry();
    return $urandom_range(ENTRY_COUNT - 1, 0);
  endfunction

  function automatic int written_entry();
    int unsigned entry;
    if (written == '0) begin
      return -1;
    end
    repeat (32) begin
      entry = random_entry();
      if (written[entry]) begin
        return entry;
      end
    end
    entry = random_entry();
    for (int step = 0; step < ENTRY_COUNT; step++) begin
      if (written[(entry+step)%ENTRY_COUNT]) begin
        return (entry + step) % ENTRY_COUNT;
      end
    end
    return -1;
  endfunction

  // A key only hits written entries, as the match array sets no hit on an
  // entry before its WRITE_ENTRY, whose priority write lands a cycle later
  function automatic hits_t key_hits(input int shape);
    hits_t       vector;
    int          entry;
    int unsigned bank;
    vector = '0;
    case (shape)
      HITS_ONE: begin
        entry = written_entry();
        if (entry >= 0) vector[entry] = 1'b1;
      end
      HITS_FEW: begin
        repeat ($urandom_range(
            4, 2
        )) begin
          entry = written_entry();
          if (entry >= 0) vector[entry] = 1'b1;
        end
      end
      HITS_BANK: begin
        bank = $urandom_range(BANK_COUNT - 1, 0);
        for (int index = 0; index < BANK_SIZE; index++) begin
          vector[bank*BANK_SIZE+index] = ($urandom_range(3, 0) == 0);
        end
      end
      HITS_SPARSE: begin
        for (int index = 0; index < ENTRY_COUNT; index++) begin
          vector[index] = ($urandom_range(15, 0) == 0);
        end
      end
      HITS_DENSE: vector = random_vector();
      HITS_ALL: vector = '1;
      default: vector = '0;
    endcase
    return vector & written;
  endfunction

  function automatic stim_t idle();
    stim_t item;
    item.slot       = base_slot();
    item.slot.valid = 1'b0;
    item.hits       = random_vector();
    return item;
  endfunction

  function automatic stim_t key(input hits_t hits);
    stim_t item;
    item.slot        = base_slot();
    item.slot.valid  = 1'b1;
    item.slot.bubble = 1'b0;
    item.slot.tag    = TAG_W'($urandom);
    item.slot.length = LENGTH_W'($urandom);
    item.hits        = hits;
    return item;
  endfunction

  function automatic stim_t key_shape(input int shape);
    shape_seen[shape]++;
    return key(key_hits(shape));
  endfunction

  function automatic stim_t random_key();
    return key_shape($urandom_range(HITS_SHAPES - 1, 0));
  endfunction

  function automatic hits_t pair(input int unsigned first, input int unsigned second);
    hits_t vector;
    vector         = '0;
    vector[first]  = 1'b1;
    vector[second] = 1'b1;
    return vector;
  endfunction

  // A bubble's hit vector is noise, because the match array compares its
  // rule value, and its winner is not used
  function automatic stim_t bubble(input bubble_op_e op, input int unsigned index,
                                   input int unsigned new_priority);
    stim_t item;
    item.slot               = base_slot();
    item.slot.valid         = 1'b1;
    item.slot.bubble        = 1'b1;
    item.slot.op            = op;
    item.slot.index         = ENTRY_INDEX_W'(index);
    item.slot.rule_priority = PRIORITY_W'(new_priority);
    item.slot.clear         = 1'($urandom);
    item.slot.action        = ACTION_W'($urandom);
    item.hits               = random_vector();
    return item;
  endfunction

  function automatic stim_t write(input int unsigned entry, input int unsigned new_priority);
    return bubble(OP_WRITE_ENTRY, entry, new_priority);
  endfunction

  // Any command but WRITE_ENTRY leaves the priorities alone
  function automatic stim_t other_bubble(input int unsigned entry, input int unsigned new_priority);
    bubble_op_e op;
    case ($urandom_range(
        4, 0
    ))
      0: op = OP_CLEAR_ENTRY;
      1: op = OP_READ_COUNTERS;
      2: op = OP_WRITE_RANGE;
      3: op = OP_SET_DEFAULT;
      default: op = OP_NONE;
    endcase
    return bubble(op, entry, new_priority);
  endfunction

  // --------------------------------------------------------------------------
  // Reference model, a linear search in index order
  // --------------------------------------------------------------------------
  function automatic winner_t best(input hits_t hits);
    winner_t     winner;
    int unsigned lowest;
    winner = '0;
    lowest = 0;
    for (int index = 0; index < ENTRY_COUNT; index++) begin
      if (hits[index] && (!winner.hit || rule_priority[index] < lowest)) begin
        winner.hit   = 1'b1;
        winner.index = ENTRY_INDEX_W'(index);
        lowest       = rule_priority[index];
      end
    end
    return winner;
  endfunction

  function automatic void note_winner(input hits_t hits, input winner_t winner);
    int unsigned entry;
    int unsigned bank;
    key_count++;
    if (!winner.hit) begin
      miss_count++;
      return;
    end
    entry = winner.index;
    bank  = entry / BANK_SIZE;
    bank_wins[bank]++;
    if (rule_priority[entry] == 0) winner_zero++;
    if (rule_priority[entry] == PRIORITY_MAX) winner_max++;
    if (entry == 0) winner_first++;
    if (entry == ENTRY_COUNT - 1) winner_last++;
    for (int index = entry + 1; index < ENTRY_COUNT; index++) begin
      if (hits[index] && rule_priority[index] == rule_priority[entry]) begin
        if (index / BANK_SIZE == bank) begin
          tie_in_bank++;
        end else begin
          tie_across_banks++;
        end
        break;
      end
    end
  endfunction

  function automatic void model_apply(input stim_t item);
    expect_t expected;
    if (!item.slot.valid) begin
      return;
    end
    expected.due       = cycle + STAGES;
    expected.slot      = item.slot;
    expected.is_key    = !item.slot.bubble;
    expected.winner    = '0;
    expected.hit_count = $countones(item.hits);
    if (!item.slot.bubble) begin
      expected.winner = best(item.hits);
      note_winner(item.hits, expected.winner);
      // The same hits on both sides of a rewrite with a new winner
      if (rewrite_since && item.hits == last_hits && expected.winner != last_winner) begin
        flips++;
      end
      last_hits     = item.hits;
      last_winner   = expected.winner;
      rewrite_since = 1'b0;
    end else if (item.slot.op == OP_WRITE_ENTRY) begin
      rule_priority[item.slot.index] = item.slot.rule_priority;
      written[item.slot.index]       = 1'b1;
      rewrite_since                  = 1'b1;
      write_count++;
    end
    expect_q.push_back(expected);
  endfunction

  // --------------------------------------------------------------------------
  // Driver, on the falling edge
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    stim_t item;
    if (reset_cycles != 0) begin
      rst_n = 1'b0;
      stim_q.delete();
      expect_q.delete();
      // Rules are lost on reset, so priorities count as unwritten
      written = '0;
      item    = idle();
      reset_cycles--;
    end else if (!rst_n) begin
      rst_n = 1'b1;
      item  = idle();
    end else if (stim_q.size() != 0) begin
      item = stim_q.pop_front();
    end else begin
      item = idle();
    end
    m_slot = item.slot;
    m_hit  = item.hits;
    if (rst_n) begin
      model_apply(item);
    end
  end

  // --------------------------------------------------------------------------
  // Monitor, on the rising edge for the cycle that ends there
  // --------------------------------------------------------------------------
  // The priority is left out, because no stage past T1 reads it
  function automatic slot_t carried(input slot_t value);
    slot_t result;
    result               = value;
    result.rule_priority = '0;
    return result;
  endfunction

  always @(posedge clk) begin
    expect_t expected;
    if (!rst_n) begin
      check(t_slot.valid === 1'b0, "t_slot_o valid in reset");
    end else if (expect_q.size() != 0 && expect_q[0].due == cycle) begin
      expected = expect_q.pop_front();
      if (t_slot.valid !== 1'b1) begin
        fail($sformatf("no slot at t_slot_o %0d cycles after it entered", STAGES));
      end else begin
        check(carried(t_slot) === carried(expected.slot), $sformatf(
              "slot changed on its way: %h, expected %h", t_slot, expected.slot));
        if (expected.is_key) begin
          check(
              t_winner.hit === expected.winner.hit && (!expected.winner.hit ||
                t_winner.index === expected.winner.index),
              $sformatf(
              "key with %0d hits got hit %b index %0d, expected hit %b index %0d (priority %0d)",
              expected.hit_count,
              t_winner.hit,
              t_winner.index,
              expected.winner.hit,
              expected.winner.index,
              rule_priority[expected.winner.index]
              ));
        end
      end
    end else begin
      check(t_slot.valid === 1'b0, "t_slot_o valid with no slot due");
    end
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      fail("cycle limit reached");
      $display("%0d passed, %0d failed", passed, failed);
      $display("TEST FAILED");
      $fatal(1, "resolver test hangs");
    end
  end

  // --------------------------------------------------------------------------
  // Sequence helpers, on the rising edge
  // --------------------------------------------------------------------------
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(input int unsigned length);
    @(posedge clk);
    reset_cycles = length;
    while (reset_cycles != 0 || !rst_n) begin
      @(posedge clk);
    end
  endtask

  task automatic drain(input string phase);
    longint unsigned limit;
    limit = cycle + stim_q.size() + STAGES + DRAIN_SLACK;
    while (stim_q.size() != 0 || expect_q.size() != 0) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf("%s did not drain, %0d slots left", phase, stim_q.size() + expect_q.size()));
        return;
      end
    end
    wait_cycles(2);
  endtask

  function automatic void write_all(input int unsigned new_priority, input bit random);
    int unsigned start;
    start = random_entry();
    for (int step = 0; step < ENTRY_COUNT; step++) begin
      stim_q.push_back(write((start + step) % ENTRY_COUNT, random ? random_priority() : new_priority
                       ));
      if ($urandom_range(7, 0) == 0) begin
        stim_q.push_back(random_key());
      end
    end
  endfunction

  // Two entries, in one bank or in two
  function automatic void pick_pair(input bit same_bank, output int unsigned first,
                                    output int unsigned second);
    int unsigned bank;
    int unsigned other;
    if (same_bank || BANK_COUNT == 1) begin
      bank   = $urandom_range(BANK_COUNT - 1, 0);
      first  = bank * BANK_SIZE + $urandom_range(BANK_SIZE - 1, 0);
      second = bank * BANK_SIZE + $urandom_range(BANK_SIZE - 1, 0);
      if (second == first) begin
        second = bank * BANK_SIZE + (first - bank * BANK_SIZE + 1) % BANK_SIZE;
      end
    end else begin
      bank   = $urandom_range(BANK_COUNT - 1, 0);
      other  = (bank + $urandom_range(BANK_COUNT - 1, 1)) % BANK_COUNT;
      first  = bank * BANK_SIZE + $urandom_range(BANK_SIZE - 1, 0);
      second = other * BANK_SIZE + $urandom_range(BANK_SIZE - 1, 0);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  // Nothing is written after reset, so every priority is still unknown
  task automatic phase_empty();
    for (int count = 0; count < 20; count++) begin
      stim_q.push_back(key_shape(HITS_ALL));
      stim_q.push_back(idle());
    end
    stim_q.push_back(write(0, random_priority()));
    stim_q.push_back(key_shape(HITS_ALL));
    stim_q.push_back(write(ENTRY_COUNT - 1, random_priority()));
    stim_q.push_back(key_shape(HITS_ALL));
    stim_q.push_back(key(pair(0, ENTRY_COUNT - 1)));
    stim_q.push_back(write(random_entry(), random_priority()));
    stim_q.push_back(key_shape(HITS_ALL));
    drain("empty table");
  endtask

  task automatic phase_fill(input int range);
    priority_range = range;
    write_all(0, 1'b1);
    drain("fill");
  endtask

  task automatic phase_random(input int range, input int unsigned slots, input string phase);
    int unsigned pick;
    int          entry;
    priority_range = range;
    for (int count = 0; count < slots; count++) begin
      pick = $urandom_range(99, 0);
      if (pick < 70) begin
        stim_q.push_back(random_key());
      end else if (pick < 80) begin
        stim_q.push_back(idle());
      end else if (pick < 92) begin
        stim_q.push_back(write(random_entry(), random_priority()));
      end else begin
        entry = written_entry();
        stim_q.push_back(other_bubble((entry >= 0) ? entry : 0, random_priority()));
      end
    end
    drain(phase);
  endtask

  // Equal priorities go to the lower index, in a bank and across banks
  task automatic phase_ties();
    int unsigned first;
    int unsigned second;
    int unsigned level;
    level = $urandom_range(PRIORITY_MAX, 0);
    write_all(level, 1'b0);
    stim_q.push_back(key_shape(HITS_ALL));
    for (int count = 0; count < TIE_KEYS; count++) begin
      pick_pair(count % 2 == 0, first, second);
      stim_q.push_back(key(pair(first, second)));
      if (count % 8 == 0) begin
        stim_q.push_back(key_shape($urandom_range(HITS_SHAPES - 1, 0)));
      end
    end
    // Bank edges: the last entry of one bank against the first of the next
    for (int bank = 0; bank + 1 < BANK_COUNT; bank++) begin
      stim_q.push_back(key(pair((bank + 1) * BANK_SIZE - 1, (bank + 1) * BANK_SIZE)));
    end
    // One lower level behind each tie, then the tie again
    for (int count = 0; count < TIE_KEYS / 4; count++) begin
      pick_pair(count % 2 == 0, first, second);
      stim_q.push_back(key(pair(first, second)));
      stim_q.push_back(write((first > second) ? first : second, (level == 0) ? 1 : level - 1));
      stim_q.push_back(key(pair(first, second)));
      stim_q.push_back(write((first > second) ? first : second, level));
      stim_q.push_back(key(pair(first, second)));
    end
    drain("ties");
  endtask

  // Priorities 0 and 65,535, on entries 0 and ENTRY_COUNT - 1 and the edges
  // of every bank
  task automatic phase_extremes();
    int unsigned edge_entry;
    write_all(PRIORITY_MAX, 1'b0);
    stim_q.push_back(key_shape(HITS_ALL));
    stim_q.push_back(key(pair(ENTRY_COUNT - 1, ENTRY_COUNT - 1)));
    stim_q.push_back(key(pair(0, 0)));
    stim_q.push_back(write(ENTRY_COUNT - 1, 0));
    stim_q.push_back(key_shape(HITS_ALL));
    stim_q.push_back(key(pair(0, ENTRY_COUNT - 1)));
    stim_q.push_back(write(0, 0));
    stim_q.push_back(key_shape(HITS_ALL));
    stim_q.push_back(write(0, PRIORITY_MAX));
    stim_q.push_back(write(ENTRY_COUNT - 1, PRIORITY_MAX));
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      for (int side = 0; side < 2; side++) begin
        edge_entry = bank * BANK_SIZE + ((side == 0) ? 0 : BANK_SIZE - 1);
        stim_q.push_back(write(edge_entry, 0));
        stim_q.push_back(key_shape(HITS_ALL));
        stim_q.push_back(key_shape(HITS_DENSE));
        stim_q.push_back(write(edge_entry, PRIORITY_MAX));
        stim_q.push_back(key_shape(HITS_ALL));
      end
    end
    priority_range = RANGE_EXTREME;
    write_all(0, 1'b1);
    for (int count = 0; count < TIE_KEYS; count++) begin
      stim_q.push_back(random_key());
    end
    drain("extremes");
  endtask

  // A priority rewritten between two keys: the key ahead sees the old value,
  // the key behind the new one
  task automatic phase_hazard();
    int unsigned first;
    int unsigned second;
    int unsigned low;
    int unsigned high;
    int unsigned old_value;
    int unsigned new_value;
    hits_t       hits;
    for (int trial = 0; trial < HAZARD_TRIALS; trial++) begin
      pick_pair(trial % 2 == 0, first, second);
      low  = $urandom_range(PRIORITY_MAX - 1, 0);
      high = $urandom_range(PRIORITY_MAX, low + 1);
      if (trial % 2 == 0) begin
        old_value = low;
        new_value = high;
      end else begin
        old_value = high;
        new_value = low;
      end
      hits = pair(first, second);
      stim_q.push_back(write(first, old_value));
      stim_q.push_back(write(second, $urandom_range(high, low)));
      for (int gap = 0; gap < 4; gap++) begin
        stim_q.push_back(idle());
      end
      case (trial % 6)
        0: begin
          stim_q.push_back(key(hits));
          stim_q.push_back(write(first, new_value));
          stim_q.push_back(key(hits));
        end
        1: begin
          stim_q.push_back(key(hits));
          stim_q.push_back(write(first, new_value));
          stim_q.push_back(idle());
          stim_q.push_back(key(hits));
        end
        2: begin
          stim_q.push_back(key(hits));
          stim_q.push_back(idle());
          stim_q.push_back(write(first, new_value));
          stim_q.push_back(key(hits));
        end
        3: begin
          stim_q.push_back(key(hits));
          stim_q.push_back(write(first, new_value));
          stim_q.push_back(write(first, old_value));
          stim_q.push_back(key(hits));
          stim_q.push_back(write(first, new_value));
          stim_q.push_back(key(hits));
        end
        4: begin
          stim_q.push_back(key(hits));
          stim_q.push_back(write(first, new_value));
          stim_q.push_back(key(hits));
          stim_q.push_back(write(first, old_value));
          stim_q.push_back(key(hits));
        end
        default: begin
          stim_q.push_back(key(hits));
          stim_q.push_back(write(second, $urandom_range(high, low)));
          stim_q.push_back(write(first, new_value));
          stim_q.push_back(key(hits | key_hits(HITS_FEW)));
          stim_q.push_back(key(hits));
        end
      endcase
    end
    drain("hazard");
  endtask

  // Bubbles of every other command carry a priority that must not land
  task automatic phase_other_bubbles();
    int unsigned first;
    int unsigned second;
    int unsigned value;
    for (int trial = 0; trial < HAZARD_TRIALS; trial++) begin
      pick_pair(trial % 2 == 0, first, second);
      value = $urandom_range(PRIORITY_MAX - 1, 1);
      stim_q.push_back(write(first, value));
      stim_q.push_back(write(second, value));
      stim_q.push_back(key(pair(first, second)));
      stim_q.push_back(other_bubble((first > second) ? first : second, 0));
      stim_q.push_back(key(pair(first, second)));
      stim_q.push_back(other_bubble((first < second) ? first : second, PRIORITY_MAX));
      stim_q.push_back(key(pair(first, second)));
    end
    drain("other bubbles");
  endtask

  // Reset under traffic, after which no slot in flight may come out
  task automatic phase_reset(input int unsigned slots);
    priority_range = RANGE_FULL;
    for (int count = 0; count < slots; count++) begin
      case ($urandom_range(
          3, 0
      ))
        0: stim_q.push_back(write(random_entry(), random_priority()));
        1: stim_q.push_back(idle());
        default: stim_q.push_back(random_key());
      endcase
    end
    wait_cycles($urandom_range(slots / 2, 1));
    apply_reset($urandom_range(4, 1));
    wait_cycles(STAGES + 4);
    phase_empty();
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    rst_n            = 1'b1;
    m_slot           = '0;
    m_hit            = '0;
    cycle            = 0;
    passed           = 0;
    failed           = 0;
    written          = '0;
    junk_fields      = 1'b0;
    priority_range   = RANGE_FULL;
    key_count        = 0;
    miss_count       = 0;
    tie_in_bank      = 0;
    tie_across_banks = 0;
    winner_zero      = 0;
    winner_max       = 0;
    winner_first     = 0;
    winner_last      = 0;
    flips            = 0;
    last_hits        = '0;
    last_winner      = '0;
    rewrite_since    = 1'b0;
    write_count      = 0;
    foreach (bank_wins[bank]) bank_wins[bank] = 0;
    foreach (shape_seen[shape]) shape_seen[shape] = 0;
    reset_cycles = 6;
    // Reset falls after time 0, so that every simulator sees the edge
    #1 rst_n = 1'b0;
    while (reset_cycles != 0 || !rst_n) begin
      @(posedge clk);
    end

    phase_empty();
    phase_fill(RANGE_FULL);
    phase_random(RANGE_FULL, RANDOM_SLOTS, "random");
    phase_random(RANGE_NARROW, RANDOM_SLOTS, "random with narrow priorities");
    phase_ties();
    phase_extremes();
    phase_fill(RANGE_FULL);
    phase_hazard();
    phase_other_bubbles();
    for (int trial = 0; trial < 3; trial++) begin
      phase_reset(RESET_SLOTS);
      phase_fill(RANGE_NARROW);
      phase_random(RANGE_NARROW, RESET_SLOTS, "random after reset");
    end

    // Fields that slots do not use carry noise from here on
    junk_fields = 1'b1;
    phase_random(RANGE_FULL, RANDOM_SLOTS / 2, "random with noise");
    phase_other_bubbles();
    phase_reset(RESET_SLOTS);
    phase_fill(RANGE_NARROW);
    phase_random(RANGE_NARROW, RANDOM_SLOTS / 2, "random with noise and narrow priorities");

    $display("entries %0d, banks %0d, tree stages %0d", ENTRY_COUNT, BANK_COUNT, STAGES);
    $display("keys %0d, misses %0d, priority writes %0d", key_count, miss_count, write_count);
    $display("ties in a bank %0d, across banks %0d", tie_in_bank, tie_across_banks);
    $display("winners at priority 0 %0d, at %0d %0d, entry 0 %0d, entry %0d %0d", winner_zero,
             PRIORITY_MAX, winner_max, winner_first, ENTRY_COUNT - 1, winner_last);
    $display("wins per bank %p, hit shapes %p", bank_wins, shape_seen);
    $display("winners changed by a rewrite between two keys %0d", flips);
    check(flips >= HAZARD_TRIALS / 2, "too few winners changed by a rewrite between two keys");
    check(tie_in_bank >= 100, "too few ties in a bank");
    check(BANK_COUNT == 1 || tie_across_banks >= 100, "too few ties across banks");
    check(winner_zero >= 20 && winner_max >= 20, "too few winners at the extreme priorities");
    check(winner_first >= 5 && winner_last >= 5, "too few winners at the first and last entry");
    check(miss_count >= 50, "too few keys without a hit");
    foreach (bank_wins[bank]) begin
      check(bank_wins[bank] >= 50, $sformatf("bank %0d won only %0d keys", bank, bank_wins[bank]));
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1, "resolver test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
