// ============================================================================
// tb_aks_acl_count.sv
// Unit testbench of the hit counters
// ============================================================================

`ifndef AKS_TB_ENTRY_COUNT
`define AKS_TB_ENTRY_COUNT 512
`endif

module tb_aks_acl_count
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = `AKS_TB_ENTRY_COUNT
);

  // --------------------------------------------------------------------------
  // Test sizes
  // --------------------------------------------------------------------------
  // A bubble at t_slot_i in cycle c (its C0) is at C3 in cycle c + 3 and
  // raises done_valid_o as it leaves C3, in cycle c + 4
  localparam int unsigned DONE_LATENCY = 4;
  localparam int unsigned SWEEP_SLACK = 16;
  localparam longint unsigned CYCLE_LIMIT = 3_000_000;
  localparam int unsigned DRAIN_SLACK = 64;
  localparam int unsigned MAX_REPORTED = 20;
  localparam int unsigned GAP_MAX = 5;
  localparam int unsigned SPACING_HITS = 8;
  localparam int unsigned RUN_HITS = 5;
  localparam int unsigned WIDE_HITS = 80_000;
  localparam int unsigned WIDE_READ_EVERY = 2048;
  localparam int unsigned RANDOM_SLOTS = 120_000;
  localparam int unsigned RESET_SLOTS = 3000;
  localparam int unsigned HOT_COUNT = 4;
  localparam longint unsigned WORD_CARRY = 64'h1_0000_0000;
  localparam int unsigned CARRY_RUN_HITS = 6;
  localparam int unsigned CARRY_AT_HIT = 3;
  localparam int unsigned CARRY_ENTRIES = 4;
  localparam int unsigned FORWARD_MAX = 3;
  localparam int unsigned FOLLOW_MIN = 8;

  // Filler kinds between hits of one flow
  localparam int FILL_IDLE = 0;
  localparam int FILL_FLOW = 1;
  localparam int FILL_MISS = 2;
  localparam int FILL_BUBBLE = 3;
  localparam int FILL_KINDS = 4;

  // Carries that the model sees on a hit
  localparam int CARRY_PACKET_WORD = 0;
  localparam int CARRY_PACKET_WRAP = 1;
  localparam int CARRY_BYTE_WRAP = 2;
  localparam int CARRY_KINDS = 3;

  // First access to an entry after its carry
  localparam int FOLLOW_HIT = 0;
  localparam int FOLLOW_READ = 1;
  localparam int FOLLOW_CLEAR = 2;
  localparam int FOLLOW_KINDS = 3;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  typedef struct {
    slot_t   slot;
    winner_t winner;
  } stim_t;

  // One bit per carry kind
  typedef logic [CARRY_KINDS-1:0] carry_set_t;

  typedef struct {
    longint unsigned due;
    counters_t       payload;
    bubble_op_e      op;
    int unsigned     index;
  } done_t;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic      clk;
  logic      rst_n;
  slot_t     slot;
  winner_t   winner;
  logic      ready;
  logic      done_valid;
  counters_t done_payload;

  initial clk = 1'b0;
  always #5 clk = !clk;

  aks_acl_count #(
      .ENTRY_COUNT(ENTRY_COUNT)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .t_slot_i      (slot),
      .t_winner_i    (winner),
      .ready_o       (ready),
      .done_valid_o  (done_valid),
      .done_payload_o(done_payload)
  );

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------
  longint unsigned packets          [ENTRY_COUNT];
  longint unsigned bytes            [ENTRY_COUNT];
  stim_t           stim_q           [          $];
  done_t           done_q           [          $];

  longint unsigned cycle;
  int              passed;
  int              failed;
  int unsigned     reset_cycles;
  bit              in_reset;
  longint unsigned release_cycle;
  bit              ready_seen;
  bit              ready_high;
  longint unsigned ready_delay_max;
  bit              junk_fields;

  // Exercise counts
  longint unsigned last_hit         [ENTRY_COUNT];
  bit              hit_before       [ENTRY_COUNT];
  int unsigned     gap_seen         [GAP_MAX + 1];
  int unsigned     bubble_gap_seen  [GAP_MAX + 1];
  int unsigned     op_seen          [          8];
  int unsigned     carry_reads;
  int unsigned     first_slot_count;
  int unsigned     done_count;
  int unsigned     hit_count;

  // Carry counts
  carry_set_t      carry_pending    [ENTRY_COUNT];
  longint unsigned carry_cycle      [ENTRY_COUNT];
  bit              carry_entry_seen [CARRY_KINDS] [ENTRY_COUNT];
  int unsigned     carry_count      [CARRY_KINDS];
  int unsigned     follow_seen      [CARRY_KINDS] [FORWARD_MAX] [FOLLOW_KINDS];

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
  // Slot builders
  // --------------------------------------------------------------------------
  function automatic logic [127:0] random_bits();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Fields that a slot does not use carry noise when junk_fields is set
  function automatic slot_t base_slot();
    logic [127:0] noise;
    noise = random_bits();
    return junk_fields ? slot_t'(noise[$bits(slot_t)-1:0]) : slot_t'('0);
  endfunction

  // The resolver's winner is noise for idle slots and bubbles
  function automatic winner_t noise_winner();
    return winner_t'($urandom);
  endfunction

  function automatic logic [LENGTH_W-1:0] random_length();
    case ($urandom_range(
        9, 0
    ))
      0: return '0;
      1: return '1;
      2: return LENGTH_W'($urandom_range(1500, 40));
      default: return LENGTH_W'($urandom);
    endcase
  endfunction

  function automatic stim_t idle();
    stim_t item;
    item.slot       = base_slot();
    item.slot.valid = 1'b0;
    item.winner     = noise_winner();
    return item;
  endfunction

  function automatic stim_t hit(input int unsigned entry, input logic [LENGTH_W-1:0] length);
    stim_t item;
    item.slot         = base_slot();
    item.slot.valid   = 1'b1;
    item.slot.bubble  = 1'b0;
    item.slot.length  = length;
    item.winner.hit   = 1'b1;
    item.winner.index = ENTRY_INDEX_W'(entry);
    return item;
  endfunction

  function automatic stim_t miss();
    stim_t item;
    item.slot        = base_slot();
    item.slot.valid  = 1'b1;
    item.slot.bubble = 1'b0;
    item.slot.length = random_length();
    item.winner      = noise_winner();
    item.winner.hit  = 1'b0;
    return item;
  endfunction

  function automatic stim_t bubble(input bubble_op_e op, input int unsigned index, input bit clear);
    stim_t item;
    item.slot        = base_slot();
    item.slot.valid  = 1'b1;
    item.slot.bubble = 1'b1;
    item.slot.op     = op;
    item.slot.index  = ENTRY_INDEX_W'(index);
    item.slot.clear  = clear;
    item.winner      = noise_winner();
    return item;
  endfunction

  // Counter commands carry an entry index, the others any index
  function automatic stim_t random_bubble(input int unsigned entry);
    bubble_op_e op;
    op = bubble_op_e'($urandom_range(5, 0));
    if (op inside {OP_WRITE_ENTRY, OP_CLEAR_ENTRY, OP_READ_COUNTERS}) begin
      return bubble(op, entry, 1'($urandom));
    end
    return bubble(op, ($urandom_range(1, 0) != 0) ? entry : $urandom_range(1023, 0), 1'($urandom));
  endfunction

  // --------------------------------------------------------------------------
  // Reference model, a plain counter array updated in slot order
  // --------------------------------------------------------------------------
  function automatic void model_clear();
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      packets[entry]       = 0;
      bytes[entry]         = 0;
      hit_before[entry]    = 1'b0;
      carry_pending[entry] = '0;
    end
  endfunction

  function automatic void note_distance(input int unsigned entry, input bit is_bubble);
    longint unsigned distance;
    if (!hit_before[entry]) begin
      return;
    end
    distance = cycle - last_hit[entry];
    if (distance >= 1 && distance <= GAP_MAX + 1) begin
      if (is_bubble) begin
        bubble_gap_seen[distance-1]++;
      end else begin
        gap_seen[distance-1]++;
      end
    end
  endfunction

  // Counts the first access to an entry within FORWARD_MAX slots of a carry
  function automatic void note_follow(input int unsigned entry, input int follow);
    longint unsigned distance;
    if (carry_pending[entry] == '0) begin
      return;
    end
    distance = cycle - carry_cycle[entry];
    if (distance >= 1 && distance <= FORWARD_MAX) begin
      for (int kind = 0; kind < CARRY_KINDS; kind++) begin
        if (carry_pending[entry][kind]) begin
          follow_seen[kind][distance-1][follow]++;
        end
      end
    end
    carry_pending[entry] = '0;
  endfunction

  function automatic void note_carry(input int unsigned entry, input carry_set_t carries);
    if (carries == '0) begin
      return;
    end
    for (int kind = 0; kind < CARRY_KINDS; kind++) begin
      if (carries[kind]) begin
        carry_count[kind]++;
        carry_entry_seen[kind][entry] = 1'b1;
      end
    end
    carry_pending[entry] = carries;
    carry_cycle[entry]   = cycle;
  endfunction

  function automatic void model_apply(input stim_t item);
    done_t           done;
    int unsigned     entry;
    longint unsigned old_bytes;
    carry_set_t      carries;
    if (!item.slot.valid) begin
      return;
    end
    if (!item.slot.bubble) begin
      if (item.winner.hit) begin
        entry = item.winner.index;
        note_distance(entry, 1'b0);
        note_follow(entry, FOLLOW_HIT);
        last_hit[entry]   = cycle;
        hit_before[entry] = 1'b1;
        hit_count++;

        // Modulo 2^64, as longint unsigned wraps
        old_bytes = bytes[entry];
        packets[entry]++;
        bytes[entry] += longint'(item.slot.length);

        carries = '0;
        if (packets[entry] == 0) begin
          carries[CARRY_PACKET_WRAP] = 1'b1;
        end else if (packets[entry] % WORD_CARRY == 0) begin
          carries[CARRY_PACKET_WORD] = 1'b1;
        end
        carries[CARRY_BYTE_WRAP] = bytes[entry] < old_bytes;
        note_carry(entry, carries);
      end
      return;
    end

    done.due     = cycle + DONE_LATENCY;
    done.payload = '0;
    done.op      = item.slot.op;
    done.index   = item.slot.index;
    op_seen[item.slot.op]++;
    if (item.slot.op inside {OP_WRITE_ENTRY, OP_CLEAR_ENTRY, OP_READ_COUNTERS}) begin
      entry = item.slot.index;
      note_distance(entry, 1'b1);
      if (item.slot.op == OP_READ_COUNTERS) begin
        note_follow(entry, item.slot.clear ? FOLLOW_CLEAR : FOLLOW_READ);
      end else begin
        carry_pending[entry] = '0;
      end
      done.payload.packets = packets[entry];
      done.payload.bytes   = bytes[entry];
      if (bytes[entry] >= WORD_CARRY) begin
        carry_reads++;
      end
      if (item.slot.op != OP_READ_COUNTERS || item.slot.clear) begin
        packets[entry] = 0;
        bytes[entry]   = 0;
      end
    end
    done_q.push_back(done);
  endfunction

  // --------------------------------------------------------------------------
  // Driver, on the falling edge so that ready_o of the cycle is settled
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    stim_t item;
    if (reset_cycles != 0) begin
      in_reset = 1'b1;
      rst_n    = 1'b0;
      stim_q.delete();
      done_q.delete();
      model_clear();
      ready_seen = 1'b0;
      ready_high = 1'b0;
      item       = idle();
      slot       = item.slot;
      winner     = item.winner;
      reset_cycles--;
    end else if (in_reset) begin
      rst_n         = 1'b1;
      in_reset      = 1'b0;
      release_cycle = cycle;
      item          = idle();
      slot          = item.slot;
      winner        = item.winner;
    end else begin
      if (!ready_seen && ready === 1'b1) begin
        ready_seen = 1'b1;
        check(cycle - release_cycle <= ENTRY_COUNT + SWEEP_SLACK, $sformatf(
              "ready_o rose %0d cycles after reset", cycle - release_cycle));
        if (cycle - release_cycle > ready_delay_max) begin
          ready_delay_max = cycle - release_cycle;
        end
        if (stim_q.size() != 0) begin
          first_slot_count++;
        end
      end
      if (!ready_seen && !in_reset && cycle - release_cycle == ENTRY_COUNT + SWEEP_SLACK + 1) begin
        fail($sformatf("ready_o still low %0d cycles after reset", cycle - release_cycle));
      end
      // No slot enters before the clear sweep is done
      if (ready === 1'b1 && stim_q.size() != 0) begin
        item = stim_q.pop_front();
      end else begin
        item = idle();
      end
      slot   = item.slot;
      winner = item.winner;
      model_apply(item);
    end
  end

  // --------------------------------------------------------------------------
  // Monitor, on the rising edge for the cycle that ends there
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    done_t expected;
    if (!rst_n) begin
      check(ready === 1'b0 && done_valid === 1'b0, "ready_o or done_valid_o high in reset");
    end else begin
      check(!$isunknown(ready) && !$isunknown(done_valid), "ready_o or done_valid_o unknown");
      if (ready_high) begin
        check(ready === 1'b1, "ready_o fell without a reset");
      end
      if (ready === 1'b1) begin
        ready_high = 1'b1;
      end
      if (done_q.size() != 0 && done_q[0].due == cycle) begin
        expected = done_q.pop_front();
        if (done_valid !== 1'b1) begin
          fail($sformatf(
               "no done_valid_o for the %s bubble of entry %0d", expected.op.name(), expected.index
               ));
        end else begin
          done_count++;
          check(done_payload === expected.payload, $sformatf(
                "%s of entry %0d returned packets %0d bytes %0d, expected %0d and %0d",
                expected.op.name(),
                expected.index,
                done_payload.packets,
                done_payload.bytes,
                expected.payload.packets,
                expected.payload.bytes
                ));
        end
      end else if (done_valid !== 1'b0) begin
        fail("done_valid_o with no bubble leaving C3");
      end
    end
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      fail("cycle limit reached");
      $display("%0d passed, %0d failed", passed, failed);
      $display("TEST FAILED");
      $fatal(1, "counter test hangs");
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
    while (reset_cycles != 0 || in_reset) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_ready();
    longint unsigned start;
    start = cycle;
    while (!ready_seen) begin
      @(posedge clk);
      if (cycle - start > ENTRY_COUNT + 4 * SWEEP_SLACK) begin
        fail("ready_o never rose after reset");
        return;
      end
    end
  endtask

  task automatic drain(input string phase);
    longint unsigned limit;
    limit = cycle + stim_q.size() + ENTRY_COUNT + DRAIN_SLACK;
    while (stim_q.size() != 0 || done_q.size() != 0) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf(
             "%s did not drain, %0d slots and %0d bubbles left", phase, stim_q.size(), done_q.size()
             ));
        return;
      end
    end
    wait_cycles(4);
  endtask

  // Every row returned and cleared, so the model and the RAM must agree
  task automatic read_all(input string phase);
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      stim_q.push_back(bubble(OP_READ_COUNTERS, entry, 1'b1));
      if ($urandom_range(3, 0) == 0) begin
        stim_q.push_back(idle());
      end
    end
    drain(phase);
  endtask

  // --------------------------------------------------------------------------
  // Counter backdoor
  // --------------------------------------------------------------------------
  // Reaching 2^32 packets by hits would take about four billion cycles, so a
  // row is written straight into the flop array of the counter RAM wrapper
  // and the model takes the same value in the same step. The unit's
  // assertion shadow of the RAM gets the value too, or forward_exact_a fires.
  // A write is made only on an empty pipeline after the clear sweep, because
  // the forwarding registers would otherwise hand an older copy of the row
  // to the next access.
  task automatic preset(input int unsigned entry, input longint unsigned packet_count,
                        input longint unsigned byte_count);
    counters_t value;
    wait_cycles(2);
    @(negedge clk);
    check(ready === 1'b1 && ready_seen && stim_q.size() == 0 && done_q.size() == 0, $sformatf(
          "preset of entry %0d with the pipeline busy or before ready_o", entry));
    value.packets = packet_count;
    value.bytes = byte_count;
    dut.u_counter_ram.g_flops.mem_q[entry] = value;
`ifndef AKS_ASSERT_OFF
    dut.shadow_q[entry] = value;
`endif
    packets[entry]       = packet_count;
    bytes[entry]         = byte_count;
    carry_pending[entry] = '0;
  endtask

  function automatic stim_t filler(input int kind, input int unsigned other);
    case (kind)
      FILL_FLOW: return hit(other, random_length());
      FILL_MISS: return miss();
      FILL_BUBBLE: return random_bubble(other);
      default: return idle();
    endcase
  endfunction

  function automatic int unsigned other_entry(input int unsigned entry);
    int unsigned other;
    other = $urandom_range(ENTRY_COUNT - 1, 0);
    if (other == entry) begin
      other = (entry + 1) % ENTRY_COUNT;
    end
    return other;
  endfunction

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  // Slots some cycles after ready_o on the last and first rows, then every
  // row read back
  task automatic phase_clear_sweep(input string phase);
    wait_ready();
    stim_q.push_back(hit(ENTRY_COUNT - 1, random_length()));
    stim_q.push_back(bubble(OP_READ_COUNTERS, ENTRY_COUNT - 1, 1'b0));
    stim_q.push_back(hit(0, random_length()));
    drain(phase);
    read_all(phase);
  endtask

  // Slots queued in reset wait for ready_o and must see a clear table, the
  // first one entering in the first ready cycle
  task automatic phase_first_slot(input string phase);
    stim_q.push_back(bubble(OP_READ_COUNTERS, ENTRY_COUNT - 1, 1'b0));
    stim_q.push_back(hit(ENTRY_COUNT - 1, random_length()));
    stim_q.push_back(hit(ENTRY_COUNT - 1, random_length()));
    stim_q.push_back(bubble(OP_READ_COUNTERS, 0, 1'b0));
    stim_q.push_back(bubble(OP_READ_COUNTERS, ENTRY_COUNT - 1, 1'b1));
    wait_ready();
    drain(phase);
    read_all(phase);
  endtask

  // Hits on one entry 1 to GAP_MAX + 1 slots apart, with each filler kind
  task automatic phase_spacing();
    int unsigned entry;
    int unsigned other;
    for (int gap = 0; gap <= GAP_MAX; gap++) begin
      for (int kind = 0; kind < FILL_KINDS; kind++) begin
        entry = $urandom_range(ENTRY_COUNT - 1, 0);
        other = other_entry(entry);
        for (int count = 0; count < SPACING_HITS; count++) begin
          stim_q.push_back(hit(entry, random_length()));
          for (int fill = 0; fill < gap; fill++) begin
            stim_q.push_back(filler(kind, other));
          end
        end
        stim_q.push_back(bubble(OP_READ_COUNTERS, entry, 1'b0));
        stim_q.push_back(bubble(OP_READ_COUNTERS, other, 1'b1));
        stim_q.push_back(bubble(OP_READ_COUNTERS, entry, 1'b1));
        drain("spacing");
      end
    end
  endtask

  // A run of hits with one bubble on the same entry at every place in it
  task automatic phase_offsets();
    stim_t       run     [$];
    stim_t       command;
    int unsigned entry;
    int unsigned other;
    bubble_op_e  op;
    bit          clear;
    for (int kind = 0; kind < 7; kind++) begin
      for (int spacing = 1; spacing <= 4; spacing++) begin
        for (int fill_kind = 0; fill_kind < 2; fill_kind++) begin
          entry = (kind == 0) ?
              0 : (kind == 1) ? ENTRY_COUNT - 1 : $urandom_range(ENTRY_COUNT - 1, 0);
          other = other_entry(entry);
          run.delete();
          for (int count = 0; count < RUN_HITS; count++) begin
            run.push_back(hit(entry, random_length()));
            for (int fill = 1; fill < spacing; fill++) begin
              run.push_back((fill_kind == 0) ? idle() : hit(other, random_length()));
            end
          end
          for (int place = 0; place <= run.size(); place++) begin
            case (kind)
              0: begin
                op    = OP_READ_COUNTERS;
                clear = 1'b1;
              end
              1: begin
                op    = OP_READ_COUNTERS;
                clear = 1'b0;
              end
              2: begin
                op    = OP_CLEAR_ENTRY;
                clear = 1'($urandom);
              end
              3: begin
                op    = OP_WRITE_ENTRY;
                clear = 1'($urandom);
              end
              4: begin
                op    = OP_NONE;
                clear = 1'b1;
              end
              5: begin
                op    = OP_WRITE_RANGE;
                clear = 1'b1;
              end
              default: begin
                op    = OP_SET_DEFAULT;
                clear = 1'b1;
              end
            endcase
            command = bubble(op, entry, clear);
            for (int position = 0; position < run.size(); position++) begin
              if (position == place) begin
                stim_q.push_back(command);
              end
              stim_q.push_back(run[position]);
            end
            if (place == run.size()) begin
              stim_q.push_back(command);
            end
            // Hits right behind the bubble too
            stim_q.push_back(hit(entry, random_length()));
            stim_q.push_back(hit(entry, random_length()));
            stim_q.push_back(bubble(OP_READ_COUNTERS, entry, 1'b1));
            stim_q.push_back(bubble(OP_READ_COUNTERS, other, 1'b1));
          end
          drain("offsets");
        end
      end
    end
  endtask

  // Byte counts past 2^32 and packet counts past 2^16, read on the way
  task automatic phase_wide();
    int unsigned entry;
    int unsigned other;
    entry = $urandom_range(ENTRY_COUNT - 1, 0);
    other = other_entry(entry);
    for (int count = 1; count <= WIDE_HITS; count++) begin
      stim_q.push_back(hit(entry, ($urandom_range(15, 0) == 0) ? random_length() : '1));
      case ($urandom_range(
          3, 0
      ))
        0: ;
        1: stim_q.push_back(hit(other, '1));
        2: begin
          stim_q.push_back(hit(other, '1));
          stim_q.push_back(idle());
        end
        default: stim_q.push_back(miss());
      endcase
      if (count % WIDE_READ_EVERY == 0) begin
        stim_q.push_back(bubble(OP_READ_COUNTERS, entry, 1'b0));
      end
    end
    stim_q.push_back(bubble(OP_READ_COUNTERS, entry, 1'b0));
    stim_q.push_back(hit(entry, '1));
    stim_q.push_back(bubble(OP_READ_COUNTERS, entry, 1'b1));
    stim_q.push_back(bubble(OP_READ_COUNTERS, other, 1'b1));
    drain("wide");
  endtask

  function automatic logic [LENGTH_W-1:0] carry_length();
    return ($urandom_range(3, 0) == 0) ? '1 : LENGTH_W'($urandom_range(65535, 1));
  endfunction

  function automatic longint unsigned random_count();
    return {$urandom, $urandom};
  endfunction

  // Start values that reach the aimed carries on hit number hits, the first
  // hits adding byte_sum bytes and the last of them last_length
  function automatic void carry_start(
      input carry_set_t aim, input int unsigned hits, input longint unsigned byte_sum,
      input logic [LENGTH_W-1:0] last_length, output longint unsigned packet_start,
      output longint unsigned byte_start);
    longint unsigned packet_upper;

    // Upper packet word after the carry, 1 in half the runs
    packet_upper = ($urandom_range(1, 0) == 0) ? 1 : longint'($urandom_range(32'hFFFF_FFFE, 2));

    if (aim[CARRY_PACKET_WRAP]) begin
      packet_start = 0;
      packet_start -= hits;
    end else if (aim[CARRY_PACKET_WORD]) begin
      packet_start = packet_upper * WORD_CARRY - hits;
    end else begin
      packet_start = random_count();
    end
    if (aim[CARRY_BYTE_WRAP]) begin
      byte_start = 0;
      byte_start -= byte_sum;
      byte_start += $urandom_range(int'(last_length) - 1, 0);
    end else begin
      byte_start = random_count();
    end
  endfunction

  // Runs on two entries preset a few hits short of a carry, with one read or
  // read with clear at every place in the run. The other entry fills the
  // gaps, so forwarding sees two rows near a carry at once.
  task automatic phase_carry();
    carry_set_t                     aims            [             4];
    int unsigned                    entries         [ CARRY_ENTRIES];
    logic            [LENGTH_W-1:0] lengths         [CARRY_RUN_HITS];
    stim_t                          run             [             $];
    stim_t                          command;
    int unsigned                    entry;
    int unsigned                    other;
    int unsigned                    other_hits;
    int unsigned                    other_carry_hit;
    longint unsigned                byte_sum;
    longint unsigned                packet_start;
    longint unsigned                byte_start;

    // Each carry alone, then both wraps on one hit
    aims[0] = 3'b001;
    aims[1] = 3'b010;
    aims[2] = 3'b100;
    aims[3] = 3'b110;

    // Entries 0 and ENTRY_COUNT - 1, and two others
    entries[0] = 0;
    entries[1] = ENTRY_COUNT - 1;
    entries[2] = $urandom_range(ENTRY_COUNT - 2, 1);
    do begin
      entries[3] = $urandom_range(ENTRY_COUNT - 2, 1);
    end while (entries[3] == entries[2]);

    foreach (entries[index]) begin
      entry = entries[index];
      foreach (aims[aim]) begin
        for (int spacing = 1; spacing <= FORWARD_MAX; spacing++) begin
          for (int fill_kind = 0; fill_kind < 2; fill_kind++) begin
            for (int clear = 0; clear < 2; clear++) begin
              other = other_entry(entry);
              other_hits = (fill_kind == 0) ? 0 : (CARRY_RUN_HITS - 1) * (spacing - 1);

              // Run with its gaps
              run.delete();
              byte_sum = 0;
              for (int count = 0; count < CARRY_RUN_HITS; count++) begin
                lengths[count] = carry_length();
                if (count < CARRY_AT_HIT) begin
                  byte_sum += longint'(lengths[count]);
                end
                run.push_back(hit(entry, lengths[count]));
                if (count < CARRY_RUN_HITS - 1) begin
                  for (int fill = 1; fill < spacing; fill++) begin
                    run.push_back((fill_kind == 0) ? idle() : hit(other, carry_length()));
                  end
                end
              end

              for (int place = 0; place <= run.size(); place++) begin
                carry_start(aims[aim], CARRY_AT_HIT, byte_sum, lengths[CARRY_AT_HIT-1],
                            packet_start, byte_start);
                preset(entry, packet_start, byte_start);

                // The other entry may or may not reach its carry
                other_carry_hit = $urandom_range(other_hits + 1, 1);
                carry_start(aims[aim], other_carry_hit, longint'(other_carry_hit) * 32768, 1,
                            packet_start, byte_start);
                preset(other, packet_start, byte_start);

                command = bubble(OP_READ_COUNTERS, entry, 1'(clear));
                for (int position = 0; position < run.size(); position++) begin
                  if (position == place) begin
                    stim_q.push_back(command);
                  end
                  stim_q.push_back(run[position]);
                end
                if (place == run.size()) begin
                  stim_q.push_back(command);
                end
                stim_q.push_back(bubble(OP_READ_COUNTERS, entry, 1'b0));
                stim_q.push_back(bubble(OP_READ_COUNTERS, entry, 1'b1));
                stim_q.push_back(bubble(OP_READ_COUNTERS, other, 1'b1));
                drain("carry");
              end
            end
          end
        end
      end
    end
  endtask

  // Random mix weighted to a few hot entries, so that hits and bubbles on
  // one entry often meet within the forwarding window
  function automatic void queue_random(input int unsigned slots);
    int unsigned hot  [HOT_COUNT];
    int unsigned pick;
    hot[0] = 0;
    hot[1] = ENTRY_COUNT - 1;
    for (int index = 2; index < HOT_COUNT; index++) begin
      hot[index] = $urandom_range(ENTRY_COUNT - 1, 0);
    end
    for (int count = 0; count < slots; count++) begin
      pick = $urandom_range(99, 0);
      if (pick < 55) begin
        stim_q.push_back(hit(hot[$urandom_range(HOT_COUNT-1, 0)], random_length()));
      end else if (pick < 65) begin
        stim_q.push_back(hit($urandom_range(ENTRY_COUNT - 1, 0), random_length()));
      end else if (pick < 75) begin
        stim_q.push_back(miss());
      end else if (pick < 88) begin
        stim_q.push_back(idle());
      end else if (pick < 96) begin
        stim_q.push_back(random_bubble(hot[$urandom_range(HOT_COUNT-1, 0)]));
      end else begin
        stim_q.push_back(random_bubble($urandom_range(ENTRY_COUNT - 1, 0)));
      end
    end
  endfunction

  task automatic phase_random(input int unsigned slots, input string phase);
    queue_random(slots);
    drain(phase);
    read_all(phase);
  endtask

  // Reset under traffic, at a random point, then the table must read clear
  task automatic phase_reset_traffic();
    for (int trial = 0; trial < 4; trial++) begin
      queue_random(RESET_SLOTS);
      wait_cycles($urandom_range(RESET_SLOTS / 2, 1));
      apply_reset($urandom_range(4, 1));
      phase_first_slot("reset under traffic");
    end
  endtask

  // A reset that lands inside the clear sweep restarts it
  task automatic phase_reset_sweep();
    for (int trial = 0; trial < 3; trial++) begin
      queue_random(200);
      wait_cycles(50);
      apply_reset(2);
      wait_cycles((trial == 0) ? 1 : $urandom_range(ENTRY_COUNT - 2, 2));
      apply_reset($urandom_range(3, 1));
      phase_first_slot("reset in the clear sweep");
    end
  endtask

  function automatic string carry_name(input int kind);
    case (kind)
      CARRY_PACKET_WORD: return "packets past 2^32";
      CARRY_PACKET_WRAP: return "packets past 2^64";
      default: return "bytes past 2^64";
    endcase
  endfunction

  // Carries and the accesses right behind them
  function automatic void check_carries();
    string       name;
    int unsigned entry_count;
    int unsigned count;
    for (int kind = 0; kind < CARRY_KINDS; kind++) begin
      name = carry_name(kind);
      entry_count = 0;
      foreach (carry_entry_seen[kind][entry]) begin
        entry_count += carry_entry_seen[kind][entry];
      end
      $display("%s: %0d carries on %0d entries", name, carry_count[kind], entry_count);
      check(entry_count >= CARRY_ENTRIES, $sformatf("%s on only %0d entries", name, entry_count));

      for (int distance = 0; distance < FORWARD_MAX; distance++) begin
        $display("  next access %0d slots later: hits %0d, reads %0d, reads with clear %0d",
                 distance + 1, follow_seen[kind][distance][FOLLOW_HIT],
                 follow_seen[kind][distance][FOLLOW_READ],
                 follow_seen[kind][distance][FOLLOW_CLEAR]);
        for (int follow = 0; follow < FOLLOW_KINDS; follow++) begin
          count = follow_seen[kind][distance][follow];
          check(count >= FOLLOW_MIN, $sformatf(
                "%s, access kind %0d %0d slots on, %0d times", name, follow, distance + 1, count));
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    rst_n           = 1'b1;
    in_reset        = 1'b1;
    slot            = '0;
    winner          = '0;
    cycle           = 0;
    passed          = 0;
    failed          = 0;
    reset_cycles    = 6;
    release_cycle   = 0;
    ready_seen      = 1'b0;
    ready_high      = 1'b0;
    ready_delay_max = 0;
    junk_fields     = 1'b0;
    carry_reads     = 0;
    done_count      = 0;
    hit_count       = 0;
    foreach (gap_seen[gap]) begin
      gap_seen[gap]        = 0;
      bubble_gap_seen[gap] = 0;
    end
    foreach (op_seen[op]) op_seen[op] = 0;
    foreach (carry_count[kind]) carry_count[kind] = 0;
    foreach (follow_seen[kind, distance, follow]) follow_seen[kind][distance][follow] = 0;
    foreach (carry_entry_seen[kind, entry]) carry_entry_seen[kind][entry] = 1'b0;
    first_slot_count = 0;
    model_clear();
    // Reset falls after time 0, so that every simulator sees the edge
    #1 rst_n = 1'b0;
    while (reset_cycles != 0 || in_reset) begin
      @(posedge clk);
    end

    phase_first_slot("first reset");
    phase_spacing();
    phase_offsets();
    phase_random(RANDOM_SLOTS / 2, "random");
    phase_wide();
    phase_carry();
    phase_reset_traffic();
    phase_reset_sweep();
    apply_reset(3);
    phase_clear_sweep("reset after traffic");

    // Fields that slots do not use carry noise from here on
    junk_fields = 1'b1;
    phase_spacing();
    phase_carry();
    phase_random(RANDOM_SLOTS / 2, "random with noise");
    phase_reset_traffic();

    $display("hits %0d, bubbles done %0d, reads past 2^32 bytes %0d", hit_count, done_count,
             carry_reads);
    $display("hit gaps 0..%0d: %p", GAP_MAX, gap_seen);
    $display("bubble gaps 0..%0d: %p", GAP_MAX, bubble_gap_seen);
    $display("bubble ops: %p", op_seen);
    $display("slowest clear sweep %0d cycles, first slots in the first ready cycle %0d",
             ready_delay_max, first_slot_count);
    foreach (gap_seen[gap]) begin
      check(gap_seen[gap] >= 50, $sformatf("hit gap %0d seen only %0d times", gap, gap_seen[gap]));
      check(bubble_gap_seen[gap] >= 50, $sformatf(
            "bubble gap %0d seen only %0d times", gap, bubble_gap_seen[gap]));
    end
    for (int op = 0; op <= 5; op++) begin
      check(op_seen[op] >= 100, $sformatf("bubble op %0d seen only %0d times", op, op_seen[op]));
    end
    check(carry_reads >= 2, "no counter read past 2^32 bytes");

    check_carries();
    check(first_slot_count >= 8, "too few slots met the first ready cycle");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1, "counter test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
