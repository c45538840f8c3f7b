// ============================================================================
// aks_ecmp_test_directed.svh
// Directed tests of the corner cases
// ============================================================================

  // --------------------------------------------------------------------------
  // Settings of the directed tests
  // --------------------------------------------------------------------------
  // A placed command is pushed while PLACE_MARGIN items are left ahead of
  // its pattern, so that it waits at the head of the command FIFO until the
  // hole. UPDATE_WAIT is 32 while commands are placed, which leaves room for
  // a hole up to PLACE_HOLE_MAX items into the pattern.
  localparam int unsigned PLACE_LEAD = 40;
  localparam int unsigned PLACE_TRAIL = 8;
  localparam int unsigned PLACE_MARGIN = 10;
  localparam int unsigned PLACE_HOLE_MAX = 16;
  localparam int unsigned PLACE_LIMIT = 4000;
  localparam int unsigned ROW_MASK_BITS = 64;

  // Groups of the activity tests: the target row and a filler region on
  // another row, both inside the smallest build
  localparam int unsigned TARGET_GROUP = 1;
  localparam int unsigned TARGET_ROW = 2;
  localparam int unsigned FILLER_GROUP = 0;
  localparam int unsigned FILLER_BASE = 512;
  localparam int unsigned FILLER_SIZE = 64;

  // Worked example of the interface specification, section 3.2: a group
  // with base 100 and size 1,000, and the bucket under four settings. The
  // smallest build has no room for that region, so the group is moved down
  // and the expected bucket with it.
  localparam int unsigned EXAMPLE_BASE = 100;
  localparam int unsigned EXAMPLE_SIZE = 1000;
  localparam int unsigned EXAMPLE_COUNT = 4;
  localparam logic [127:0] EXAMPLE_DATA = 128'h0000_0006_0050_3039_C0A8_0102_0A00_0001;
  localparam logic [31:0] EXAMPLE_SEED[EXAMPLE_COUNT] = '{32'h0, 32'h1234_ABCD, 32'h0, 32'h0};
  localparam logic [4:0] EXAMPLE_FIELDS[EXAMPLE_COUNT] = '{5'h1F, 5'h1F, 5'h1F, 5'h03};
  localparam bit EXAMPLE_FRAGMENT[EXAMPLE_COUNT] = '{1'b0, 1'b0, 1'b1, 1'b0};
  localparam int unsigned EXAMPLE_BUCKET[EXAMPLE_COUNT] = '{248, 537, 635, 405};

  typedef aks_ecmp_tb_model::hash_setting_t setting_t;

  // One item of a placed pattern: a request, or the hole for the bubble
  typedef struct {
    bit          hole;
    flow_t flow;
    int unsigned group;
  } pattern_item_t;

  // A SET_HASH bubble and the setting it brings
  typedef struct {
    longint unsigned cycle;
    setting_t        setting;
  } setting_change_t;

  // --------------------------------------------------------------------------
  // Requests of the test, in the order of the feed
  // --------------------------------------------------------------------------
  // Request n of the reset epoch is directed_flow[n], and with keep_results
  // set its result is scoreboard.result_log[n]
  static flow_t           directed_flow            [$];
  static int unsigned     directed_group           [$];
  static setting_t        directed_setting;
  static int unsigned     probe_base[int unsigned];
  static int unsigned     probe_size[int unsigned];
  static longint unsigned stall_cycles             [$];
  static bit              stall_watch_on                = 0;

  static function void push_flow(flow_t flow, int unsigned group, int unsigned count = 1);
    repeat (count) begin
      feed.push_request(flow, group);
      directed_flow.push_back(flow);
      directed_group.push_back(group);
    end
  endfunction

  static function result_t result_of(int unsigned number);
    if (number >= scoreboard.result_log.size()) begin
      tb_error($sformatf("no result for request %0d", number));
      return '0;
    end
    return result_t'(scoreboard.result_log[number]);
  endfunction

  // One request on a quiet block, and its result
  static task resolve_one(input flow_t flow, input int unsigned group, output result_t result);
    int unsigned number;
    number = directed_flow.size();
    push_flow(flow, group);
    drain_requests();
    result = result_of(number);
  endtask

  static function void expect_true(bit condition, string message);
    if (!condition) tb_error(message);
  endfunction

  // --------------------------------------------------------------------------
  // Hash and bucket of a flow
  // --------------------------------------------------------------------------
  static function int unsigned offset_of(flow_t flow, setting_t setting, int unsigned size);
    return (32'(aks_ecmp_tb_model::flow_hash(flow, setting)) * size) >> 16;
  endfunction

  // A random flow whose bucket is at the given offset of a region
  static function flow_t flow_at(int unsigned size, int unsigned offset, bit fragment = 0);
    flow_t flow;
    do begin
      flow = random_flow();
      flow.fragment = fragment;
    end while (offset_of(
        flow, directed_setting, size
    ) != offset);
    return flow;
  endfunction

  static function flow_t example_flow(bit fragment);
    flow_t flow;
    flow = request_flow(EXAMPLE_DATA);
    flow.fragment = fragment;
    return flow;
  endfunction

  // Buckets of every request from first on against the setting, for the
  // groups registered as probes
  static function int unsigned check_buckets(int unsigned first, setting_t setting, string what);
    int unsigned checked;
    checked = 0;
    for (int unsigned number = first; number < directed_flow.size(); number++) begin
      result_t     result;
      int unsigned group;
      int unsigned expected;
      group = directed_group[number];
      if (!probe_base.exists(group)) continue;
      result   = result_of(number);
      expected = probe_base[group] + offset_of(directed_flow[number], setting, probe_size[group]);
      checked++;
      if (result.status == STATUS_NO_GROUP || result.bucket != expected) begin
        tb_error($sformatf(
                 "%s: request %0d of group %0d (flow 0x%026h, fields 0x%02h, seed 0x%08h): %s, expected bucket %0d",
                 what,
                 number,
                 group,
                 directed_flow[number],
                 setting.fields,
                 setting.seed,
                 result_text(
                     scoreboard.result_log[number]
                 ),
                 expected
                 ));
      end
    end
    return checked;
  endfunction

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  static task expect_code(input int seq, input int unsigned expected, input string what);
    int unsigned code;
    logic [63:0] payload;
    if (seq < 0) begin
      tb_error($sformatf("%s: the command was refused", what));
      return;
    end
    wait_status(seq, code, payload);
    if (code != expected) begin
      tb_error($sformatf("%s: code %s, expected %s", what, code_text(code), code_text(expected)));
    end
  endtask

  static task expect_payload(input int seq, input logic [63:0] expected, input string what);
    int unsigned code;
    logic [63:0] payload;
    if (seq < 0) begin
      tb_error($sformatf("%s: the command was refused", what));
      return;
    end
    wait_status(seq, code, payload);
    if (code != CODE_OK || payload !== expected) begin
      tb_error($sformatf(
               "%s: %s with payload 0x%016h, expected OK with 0x%016h",
               what,
               code_text(
                   code
               ),
               payload,
               expected
               ));
    end
  endtask

  static task new_group(int unsigned group, int unsigned base, int unsigned size);
    int seq;
    write_group(group, 1, base, size, seq);
    expect_code(seq, CODE_OK, $sformatf("WRITE_GROUP %0d (base %0d, size %0d)", group, base, size));
  endtask

  // A group whose results are checked bucket by bucket against the hash
  static task probe_group(int unsigned group, int unsigned base, int unsigned size);
    new_group(group, base, size);
    probe_base[group] = base;
    probe_size[group] = size;
  endtask

  // Every bucket of a region valid, with next hops counting up from first_hop
  static task fill_region(int unsigned base, int unsigned size, logic [23:0] first_hop);
    int seq;
    int seqs[$];
    for (int unsigned offset = 0; offset < size; offset++) begin
      write_bucket(base + offset, 1, first_hop + 24'(offset), seq);
      seqs.push_back(seq);
    end
    expect_codes(seqs, CODE_OK, "region fill");
  endtask

  static task clear_row(int unsigned row);
    int                 seq;
    logic        [63:0] payload;
    int unsigned        code;
    read_activity(row, '1, 1, seq);
    wait_status(seq, code, payload);
  endtask

  static task change_setting(logic [31:0] seed, logic [4:0] fields);
    int seq;
    set_hash(seed, fields, seq);
    expect_code(seq, CODE_OK, "SET_HASH");
    directed_setting = '{fields, seed};
  endtask

  // --------------------------------------------------------------------------
  // Stall watch
  // --------------------------------------------------------------------------
  // Cycles in which a request is offered and refused
  static task watch_stalls();
    stall_cycles.delete();
    if (stall_watch_on) return;
    stall_watch_on = 1;
    fork
      while (stall_watch_on) begin
        @(posedge clk);
        if (rst_n === 1'b1 && req_tvalid === 1'b1 && req_tready !== 1'b1) begin
          stall_cycles.push_back(cycle);
        end
      end
    join_none
  endtask

  static task stop_watch();
    stall_watch_on = 0;
    @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Start
  // --------------------------------------------------------------------------
  static task directed_reset_state();
    scoreboard.keep_results = 1;
    directed_flow.delete();
    directed_group.delete();
    probe_base.delete();
    probe_size.delete();
    directed_setting = '{FIELDS_RESET, 32'h0};
  endtask

  static task directed_start();
    directed_reset_state();
    start_block();
    set_full_rate();
  endtask

  // Target group over one row with every bucket valid, and a filler group on
  // a row of its own whose requests surround the pattern
  static task activity_groups(logic [23:0] first_hop);
    new_group(FILLER_GROUP, FILLER_BASE, FILLER_SIZE);
    new_group(TARGET_GROUP, TARGET_ROW * ROW_BUCKETS, ROW_BUCKETS);
    fill_region(TARGET_ROW * ROW_BUCKETS, ROW_BUCKETS, first_hop);
  endtask

  static function pattern_item_t request_item(flow_t flow, int unsigned group);
    return '{1'b0, flow, group};
  endfunction

  static function pattern_item_t target_item(int unsigned offset);
    return '{1'b0, flow_at(ROW_BUCKETS, offset), TARGET_GROUP};
  endfunction

  static function pattern_item_t filler_item();
    return '{1'b0, random_flow(), FILLER_GROUP};
  endfunction

  static function pattern_item_t hole_item();
    return '{1'b1, '0, 0};
  endfunction

  // --------------------------------------------------------------------------
  // Placed commands
  // --------------------------------------------------------------------------
  // The caller holds the command lock and has staged the command. Filler
  // requests run at full rate, then the pattern, and the COMMAND write goes
  // out so that the command waits at the head until the pattern's hole, the
  // first cycle without a request. The bubble must take exactly that cycle,
  // which the testbench sees as a command whose bounds close on the hole with
  // every request of the pattern ahead of the hole before it.
  static task place_command(input pattern_item_t pattern[$], input logic [31:0] word,
                            output int seq, output longint unsigned bubble_cycle);
    int unsigned     ahead;
    int unsigned     hole_at;
    int unsigned     tail;
    int unsigned     first_number;
    longint unsigned start;
    bit              hole_seen;

    bubble_cycle = NEVER;
    first_number = directed_flow.size();
    ahead = PLACE_LEAD;
    hole_at = pattern.size();
    hole_seen = 0;
    foreach (pattern[position]) begin
      if (pattern[position].hole && !hole_seen) begin
        hole_at   = position;
        hole_seen = 1;
      end else if (!hole_seen) begin
        ahead++;
      end
    end
    if (!hole_seen || hole_at > PLACE_HOLE_MAX) begin
      tb_error($sformatf("placed pattern has its hole at %0d of %0d items", hole_at, pattern.size()
               ));
    end

    repeat (PLACE_LEAD) push_flow(random_flow(), FILLER_GROUP);
    foreach (pattern[position]) begin
      if (pattern[position].hole) feed.push_hole(1);
      else push_flow(pattern[position].flow, pattern[position].group);
    end
    repeat (PLACE_TRAIL) push_flow(random_flow(), FILLER_GROUP);
    tail = pattern.size() + PLACE_TRAIL;

    while (feed.pending() > tail + PLACE_MARGIN) @(posedge clk);
    push_command(word, seq, 0);
    unlock_commands();
    if (seq < 0) begin
      tb_error("placed command was refused");
      return;
    end

    start = cycle;
    while (!scoreboard.commands[seq].high_final && cycle - start < PLACE_LIMIT) @(posedge clk);
    #1;
    if (!scoreboard.commands[seq].high_final) begin
      tb_error($sformatf("%s: bubble bounds still open", command_text(scoreboard.commands[seq])));
      return;
    end
    if (scoreboard.commands[seq].issue_low != scoreboard.commands[seq].issue_high) begin
      tb_error($sformatf(
               "%s: bubble between cycles %0d and %0d, not in the pattern's hole",
               command_text(
                   scoreboard.commands[seq]
               ),
               scoreboard.commands[seq].issue_low,
               scoreboard.commands[seq].issue_high
               ));
      return;
    end
    bubble_cycle = scoreboard.commands[seq].issue_low;
    if (scoreboard.first_request_at(bubble_cycle) != first_number + ahead) begin
      tb_error($sformatf(
               "%s: bubble in cycle %0d behind %0d requests of the pattern's run, expected %0d",
               command_text(
                   scoreboard.commands[seq]
               ),
               bubble_cycle,
               int'(scoreboard.first_request_at(
                   bubble_cycle
               )) - int'(first_number),
               ahead
               ));
    end
  endtask

  // ==========================================================================
  // region_sizes
  // ==========================================================================
  // Regions of 1 and of the largest size, ending at the last bucket, and
  // descriptors one bucket past it or of a size outside 1 to 4,096
  static task test_region_sizes();
    int unsigned largest;
    int unsigned first;
    int          seq;
    bit          hit       [int unsigned];
    int unsigned hit_count;
    result_t     result;
    directed_start();
    largest = BUCKET_COUNT < REGION_MAX ? BUCKET_COUNT : REGION_MAX;

    // Accepted regions
    probe_group(0, 0, 1);
    probe_group(1, BUCKET_COUNT - 1, 1);
    probe_group(2, BUCKET_COUNT - largest, largest);
    if (BUCKET_COUNT >= REGION_MAX) probe_group(3, 0, REGION_MAX);
    probe_group(4, 0, 1);

    // Refused regions leave group 4 as it was
    write_group(4, 1, BUCKET_COUNT - largest + 1, largest, seq);
    expect_code(seq, CODE_BAD_RANGE, "region one bucket past the last");
    write_group(4, 1, BUCKET_COUNT, 1, seq);
    expect_code(seq, CODE_BAD_RANGE, "region starting at BUCKET_COUNT");
    write_group(4, 1, 0, REGION_MAX + 1, seq);
    expect_code(seq, CODE_BAD_RANGE, "size 4,097");
    write_group(4, 1, 0, 0, seq);
    expect_code(seq, CODE_BAD_RANGE, "size 0");
    write_group(4, 1, 16'hFFFF, 16'hFFFF, seq);
    expect_code(seq, CODE_BAD_RANGE, "base and size 0xFFFF");
    write_group(4, 1, 1, 16'hFFFF, seq);
    expect_code(seq, CODE_BAD_RANGE, "size 0xFFFF");

    // The first and last buckets valid, so both outcomes appear
    fill_region(0, 1, 24'h00_0100);
    fill_region(BUCKET_COUNT - 1, 1, 24'h00_0200);
    if (BUCKET_COUNT > largest) fill_region(BUCKET_COUNT - largest, 1, 24'h00_0300);

    // Requests over every group, and flows aimed at the ends of the large one
    first = directed_flow.size();
    for (int count = 0; count < 200; count++) begin
      push_flow(random_flow(), 0);
      push_flow(random_flow(), 1);
      push_flow(random_flow(), 4);
    end
    for (int count = 0; count < 4 * largest; count++) push_flow(random_flow(), 2);
    push_flow(flow_at(largest, 0), 2);
    push_flow(flow_at(largest, largest - 1), 2);
    if (BUCKET_COUNT >= REGION_MAX) begin
      for (int count = 0; count < REGION_MAX; count++) push_flow(random_flow(), 3);
    end
    drain_requests();
    void'(check_buckets(first, directed_setting, "region sizes"));

    // Most buckets of the large region are reached, its last one included
    for (int unsigned number = first; number < directed_flow.size(); number++) begin
      if (directed_group[number] != 2) continue;
      result = result_of(number);
      hit[int'(result.bucket)] = 1;
    end
    hit_count = hit.num();
    expect_true(hit.exists(BUCKET_COUNT - largest) && hit.exists(BUCKET_COUNT - 1),
                "the first or last bucket of the largest region not reached");
    expect_true(hit_count * 10 >= largest * 9, $sformatf(
                "only %0d of %0d buckets of the largest region reached", hit_count, largest));

    // Group 4 still holds its one bucket
    resolve_one(random_flow(), 4, result);
    expect_true(result.status == STATUS_OK && result.bucket == 0 && result.next_hop == 24'h00_0100,
                $sformatf("group 4 after refused writes: %s", result_text(result)));
    end_of_test();
  endtask

  // ==========================================================================
  // group_bounds
  // ==========================================================================
  // Group indices at and above GROUP_COUNT give NO_GROUP and set no bit,
  // including those whose low bits name a valid group
  static task test_group_bounds();
    int unsigned        first;
    int unsigned        last_group;
    int unsigned        low_row;
    int unsigned        high_row;
    int unsigned        indices    [$];
    int                 seq;
    result_t            result;
    logic        [63:0] expected;
    directed_start();
    last_group = GROUP_COUNT - 1;
    low_row = 1;
    high_row = 3;
    new_group(0, low_row * ROW_BUCKETS, ROW_BUCKETS);
    new_group(last_group, high_row * ROW_BUCKETS, ROW_BUCKETS);
    fill_region(low_row * ROW_BUCKETS, ROW_BUCKETS, 24'h01_0000);
    fill_region(high_row * ROW_BUCKETS, ROW_BUCKETS, 24'h02_0000);
    clear_row(low_row);
    clear_row(high_row);

    // Out of range, among them aliases of groups 0 and GROUP_COUNT - 1
    indices = '{
        GROUP_COUNT,
        GROUP_COUNT + 1,
        GROUP_COUNT + last_group,
        2 * GROUP_COUNT,
        2 * GROUP_COUNT + last_group,
        16'h8000,
        16'hFFFF
    };
    first = directed_flow.size();
    foreach (indices[index]) begin
      for (int count = 0; count < 40; count++) push_flow(random_flow(), indices[index]);
    end
    drain_requests();
    for (int unsigned number = first; number < directed_flow.size(); number++) begin
      result = result_of(number);
      expect_true(
          result.status == STATUS_NO_GROUP && result.bucket == 0 &&
                  result.next_hop == 0 && result.reserved == 0,
          $sformatf("group %0d: %s, expected NO_GROUP", directed_group[number], result_text(result)
          ));
    end
    read_activity(low_row, '0, 0, seq);
    expect_payload(seq, '0, "row of group 0 after out-of-range requests");
    read_activity(high_row, '0, 0, seq);
    expect_payload(seq, '0, "row of the last group after out-of-range requests");

    // The last valid index resolves and sets its bit
    expected = '0;
    for (int count = 0; count < 8; count++) begin
      flow_t flow;
      flow = random_flow();
      resolve_one(flow, last_group, result);
      expect_true(result.status == STATUS_OK, $sformatf(
                  "group %0d: %s", last_group, result_text(result)));
      expected[offset_of(flow, directed_setting, ROW_BUCKETS)] = 1'b1;
    end
    read_activity(high_row, '0, 0, seq);
    expect_payload(seq, expected, "row of the last group after its own requests");

    // Region limits on the last group: a region ending at BUCKET_COUNT is
    // accepted, one bucket further and sizes 0 and 4,097 are refused
    write_group(last_group, 1, BUCKET_COUNT - ROW_BUCKETS + 1, ROW_BUCKETS, seq);
    expect_code(seq, CODE_BAD_RANGE, "region one bucket past BUCKET_COUNT");
    write_group(last_group, 1, high_row * ROW_BUCKETS, 0, seq);
    expect_code(seq, CODE_BAD_RANGE, "size 0");
    write_group(last_group, 1, 0, REGION_MAX + 1, seq);
    expect_code(seq, CODE_BAD_RANGE, "size 4,097");
    resolve_one(random_flow(), last_group, result);
    expect_true(result.status == STATUS_OK && result.bucket / ROW_BUCKETS == high_row, $sformatf(
                "group %0d after refused regions: %s", last_group, result_text(result)));
    write_group(last_group, 1, BUCKET_COUNT - ROW_BUCKETS, ROW_BUCKETS, seq);
    expect_code(seq, CODE_OK, "region ending at BUCKET_COUNT");
    resolve_one(random_flow(), last_group, result);
    expect_true(result.status == STATUS_NO_BUCKET && result.bucket / ROW_BUCKETS == ROW_COUNT - 1,
                $sformatf("group %0d in the last row: %s", last_group, result_text(result)));
    write_group(last_group, 1, high_row * ROW_BUCKETS, ROW_BUCKETS, seq);
    expect_code(seq, CODE_OK, "region of the last group restored");

    // WRITE_GROUP past the last group changes no group
    write_group(GROUP_COUNT, 0, 0, 0, seq);
    expect_code(seq, CODE_BAD_INDEX, "WRITE_GROUP at GROUP_COUNT");
    write_group(GROUP_COUNT + last_group, 1, 0, 1, seq);
    expect_code(seq, CODE_BAD_INDEX, "WRITE_GROUP alias of the last group");
    write_group(16'hFFFF, 0, 0, 0, seq);
    expect_code(seq, CODE_BAD_INDEX, "WRITE_GROUP at 0xFFFF");
    resolve_one(random_flow(), 0, result);
    expect_true(result.status == STATUS_OK && result.bucket / ROW_BUCKETS == low_row, $sformatf(
                "group 0 after refused writes: %s", result_text(result)));
    resolve_one(random_flow(), last_group, result);
    expect_true(result.status == STATUS_OK && result.bucket / ROW_BUCKETS == high_row, $sformatf(
                "group %0d after refused writes: %s", last_group, result_text(result)));
    end_of_test();
  endtask

  // ==========================================================================
  // invalid_entries
  // ==========================================================================
  // Groups never written or written invalid give NO_GROUP and set no bit;
  // invalid buckets give NO_BUCKET with their index and do set their bit
  static task test_invalid_entries();
    int unsigned        base;
    int unsigned        first;
    int                 seq;
    bit                 bucket_valid[ROW_BUCKETS];
    logic        [63:0] expected;
    result_t            result;
    flow_t              flow;
    directed_start();
    base = 4 * ROW_BUCKETS;

    // Group 2 over one row: even buckets valid, odd ones written invalid or
    // left as the sweep made them
    new_group(2, base, ROW_BUCKETS);
    for (int unsigned offset = 0; offset < ROW_BUCKETS; offset++) begin
      bucket_valid[offset] = offset % 2 == 0;
      if (offset % 2 == 0) write_bucket(base + offset, 1, 24'h03_0000 + 24'(offset), seq);
      else if (offset % 4 == 1) write_bucket(base + offset, 0, 24'hFF_FF00 + 24'(offset), seq);
    end
    pop_all();

    // Group 3 valid, then written invalid with a base and size out of range;
    // group 5 never written
    new_group(3, base, ROW_BUCKETS);
    flow = random_flow();
    resolve_one(flow, 3, result);
    expect_true(result.status != STATUS_NO_GROUP, $sformatf(
                "group 3 while valid: %s", result_text(result)));
    write_group(3, 0, 16'hFFFF, 16'hFFFF, seq);
    expect_code(seq, CODE_OK, "WRITE_GROUP invalid with base and size out of range");
    clear_row(4);

    first = directed_flow.size();
    for (int count = 0; count < 100; count++) begin
      push_flow(random_flow(), 3);
      push_flow(random_flow(), 5);
    end
    push_flow(flow, 3);
    drain_requests();
    for (int unsigned number = first; number < directed_flow.size(); number++) begin
      result = result_of(number);
      expect_true(result.status == STATUS_NO_GROUP && result.bucket == 0 && result.next_hop == 0,
                  $sformatf("group %0d (invalid): %s", directed_group[number], result_text(result)
                  ));
    end
    read_activity(4, '0, 0, seq);
    expect_payload(seq, '0, "row after requests to invalid groups");

    // Requests over group 2: the bits of valid and invalid buckets alike
    first = directed_flow.size();
    expected = '0;
    for (int count = 0; count < 300; count++) begin
      flow = random_flow();
      push_flow(flow, 2);
      expected[offset_of(flow, directed_setting, ROW_BUCKETS)] = 1'b1;
    end
    drain_requests();
    for (int unsigned number = first; number < directed_flow.size(); number++) begin
      int unsigned offset;
      result = result_of(number);
      offset = offset_of(directed_flow[number], directed_setting, ROW_BUCKETS);
      if (bucket_valid[offset]) begin
        expect_true(
            result.status == STATUS_OK && result.bucket == base + offset &&
                    result.next_hop == 24'h03_0000 + 24'(offset),
            $sformatf("valid bucket %0d: %s", base + offset, result_text(result)));
      end else begin
        expect_true(
            result.status == STATUS_NO_BUCKET && result.bucket == base + offset &&
                    result.next_hop == 0 && result.reserved == 0,
            $sformatf("invalid bucket %0d: %s", base + offset, result_text(result)));
      end
    end
    read_activity(4, '0, 0, seq);
    expect_payload(seq, expected, "row after requests to valid and invalid buckets");
    end_of_test();
  endtask

  // ==========================================================================
  // idle_spacing
  // ==========================================================================
  // WRITE_BUCKET_IF_IDLE on a bucket read one to four slots ahead of its
  // bubble (ACTIVE), on another bucket of the row read there (written), and
  // on a bucket read only behind the bubble (written)
  static task test_idle_spacing();
    logic            [23:0] next_hop     [ROW_BUCKETS];
    pattern_item_t          pattern      [          $];
    int                     seq;
    longint unsigned        bubble_cycle;
    int unsigned            bucket;
    int unsigned            other;
    int unsigned            expected;
    logic            [23:0] new_hop;
    result_t                result;
    string                  what;
    directed_start();
    set_update_wait(UPDATE_WAIT_MAX);
    activity_groups(24'h10_0000);
    foreach (next_hop[offset]) next_hop[offset] = 24'h10_0000 + 24'(offset);

    for (int distance = 1; distance <= 4; distance++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int fill_kind = 0; fill_kind < 2; fill_kind++) begin
          bucket = $urandom_range(ROW_BUCKETS - 1);
          do other = $urandom_range(ROW_BUCKETS - 1); while (other == bucket);
          clear_row(TARGET_ROW);

          // Fillers between the read and the bubble are on another row or
          // on a third bucket of this row
          pattern.delete();
          if (kind == 2) pattern.push_back(hole_item());
          if (kind != 2) pattern.push_back(target_item(kind == 1 ? other : bucket));
          for (int fill = 1; fill < distance; fill++) begin
            if (fill_kind == 0) begin
              pattern.push_back(filler_item());
            end else begin
              int unsigned third;
              do third = $urandom_range(ROW_BUCKETS - 1); while (third == bucket || third == other);
              pattern.push_back(target_item(third));
            end
          end
          if (kind != 2) pattern.push_back(hole_item());
          pattern.push_back(target_item(kind == 2 ? bucket : other));

          new_hop = 24'h20_0000 + 24'($urandom_range(24'hF_FFFF));
          lock_commands();
          stage(REG_CMD_BUCKET, {1'b1, 7'h0, new_hop});
          place_command(pattern, command_word(
                        OPC_WRITE_BUCKET_IF_IDLE, 16'(TARGET_ROW * ROW_BUCKETS + bucket)), seq,
                        bubble_cycle);
          case (kind)
            0: what = $sformatf("bucket read %0d slots ahead", distance);
            1: what = $sformatf("another bucket of the row read %0d slots ahead", distance);
            default: what = $sformatf("bucket read %0d slots behind", distance);
          endcase
          expected = kind == 0 ? CODE_ACTIVE : CODE_OK;
          expect_code(seq, expected, {"WRITE_BUCKET_IF_IDLE, ", what});
          drain_requests();

          // The bucket holds the new next hop only if the command wrote
          if (expected == CODE_OK) next_hop[bucket] = new_hop;
          resolve_one(flow_at(ROW_BUCKETS, bucket), TARGET_GROUP, result);
          expect_true(result.status == STATUS_OK && result.next_hop == next_hop[bucket], $sformatf(
                      "%s: bucket %0d then resolves to %s, expected next hop 0x%06h",
                      what,
                      bucket,
                      result_text(
                          result
                      ),
                      next_hop[bucket]
                      ));
        end
      end
    end
    end_of_test();
  endtask

  // ==========================================================================
  // activity_clear_offsets
  // ==========================================================================
  // A READ_ACTIVITY with a clear mask at every place in a run of requests on
  // one row, back to back and two slots apart. The first payload holds the
  // requests ahead of it; a second read shows the bits it did not clear and
  // the requests behind it.
  localparam int unsigned CLEAR_RUN = 6;

  static task test_activity_clear_offsets();
    int unsigned            offsets      [CLEAR_RUN];
    pattern_item_t          pattern      [        $];
    logic            [63:0] mask;
    logic            [63:0] ahead;
    logic            [63:0] behind;
    logic            [63:0] remaining;
    int                     seq;
    longint unsigned        bubble_cycle;
    bit                     clear;
    directed_start();
    set_update_wait(UPDATE_WAIT_MAX);
    activity_groups(24'h30_0000);

    for (int spacing = 1; spacing <= 2; spacing++) begin
      for (int mask_kind = 0; mask_kind < 4; mask_kind++) begin
        for (int place = 0; place <= CLEAR_RUN; place++) begin
          // Offsets drawn from a few, so that bits repeat within the run
          foreach (offsets[index]) offsets[index] = $urandom_range(7) * 9;
          ahead  = '0;
          behind = '0;
          foreach (offsets[index]) begin
            if (index < place) ahead[offsets[index]] = 1'b1;
            else behind[offsets[index]] = 1'b1;
          end

          // Every bit of the run, a random mask with the bits next to the
          // bubble, no clear flag, and a zero mask with the flag
          clear = 1;
          case (mask_kind)
            0: mask = ahead | behind;
            1: begin
              mask = {$urandom(), $urandom()};
              if (place > 0) mask[offsets[place-1]] = 1'b1;
              if (place < CLEAR_RUN) mask[offsets[place]] = 1'b1;
            end
            2: begin
              mask  = '1;
              clear = 0;
            end
            default: mask = '0;
          endcase

          clear_row(TARGET_ROW);
          pattern.delete();
          foreach (offsets[index]) begin
            if (index == place) pattern.push_back(hole_item());
            pattern.push_back(target_item(offsets[index]));
            if (spacing == 2 && index < CLEAR_RUN - 1) pattern.push_back(filler_item());
          end
          if (place == CLEAR_RUN) pattern.push_back(hole_item());

          lock_commands();
          if (clear) begin
            stage(REG_CMD_CLEAR_MASK0, mask[31:0]);
            stage(REG_CMD_CLEAR_MASK1, mask[63:32]);
          end
          place_command(pattern, command_word(OPC_READ_ACTIVITY, 16'(TARGET_ROW), clear), seq,
                        bubble_cycle);
          expect_payload(seq, ahead, $sformatf(
                         "READ_ACTIVITY at place %0d of a run %0d slots apart", place, spacing));
          drain_requests();
          remaining = clear ? ahead & ~mask : ahead;
          read_activity(TARGET_ROW, '0, 0, seq);
          expect_payload(seq, remaining | behind, $sformatf(
                         "row after a clear at place %0d of a run %0d slots apart (mask 0x%016h%s)",
                         place,
                         spacing,
                         mask,
                         clear ? "" : ", no clear flag"
                         ));
        end
      end
    end
    end_of_test();
  endtask

  // ==========================================================================
  // shared_row_migrations
  // ==========================================================================
  // Groups A (buckets 0 to 99) and B (100 to 199) share row 1. A clears its
  // buckets of the row, a flow reads A's bucket 70, then B clears its own
  // buckets of the row with a mask. A's conditional write of bucket 70 must
  // find it active, so the flow is not moved.
  static task test_shared_row_migrations();
    localparam int unsigned SIZE = 100;
    localparam int unsigned HOT = 70;
    localparam int unsigned COLD = 80;
    localparam int unsigned B_HOT = 120;
    localparam int unsigned B_COLD = 110;
    logic        [63:0] mask_a;
    logic        [63:0] mask_b;
    logic        [63:0] payload;
    int                 seq;
    int unsigned        code;
    flow_t              hot_flow;
    flow_t              b_flow;
    result_t            original;
    result_t            result;
    directed_start();
    new_group(0, 0, SIZE);
    new_group(1, SIZE, SIZE);
    fill_region(0, 2 * SIZE, 24'h40_0000);

    // Masks of each group's buckets in row 1
    mask_a = '0;
    mask_b = '0;
    for (int unsigned bucket = ROW_BUCKETS; bucket < 2 * ROW_BUCKETS; bucket++) begin
      if (bucket < SIZE) mask_a[bucket-ROW_BUCKETS] = 1'b1;
      else mask_b[bucket-ROW_BUCKETS] = 1'b1;
    end
    hot_flow = flow_at(SIZE, HOT);
    b_flow   = flow_at(SIZE, B_HOT - SIZE);
    resolve_one(hot_flow, 0, original);

    // A's survey clear, then traffic on bucket 70 between the two clears
    read_activity(1, mask_a, 1, seq);
    wait_status(seq, code, payload);
    push_flow(hot_flow, 0, 5);
    drain_requests();

    // B's clear meets bit 70 only as a payload bit
    read_activity(1, mask_b, 1, seq);
    wait_status(seq, code, payload);
    expect_true(payload[HOT-ROW_BUCKETS] === 1'b1, $sformatf(
                "B's READ_ACTIVITY payload 0x%016h lacks bucket %0d", payload, HOT));
    push_flow(b_flow, 1, 3);
    drain_requests();
    repeat (200) @(posedge clk);

    // A's attempts: the read bucket stays, the idle one moves
    write_bucket(HOT, 1, 24'h41_0000, seq, 1);
    expect_code(seq, CODE_ACTIVE, "A's WRITE_BUCKET_IF_IDLE of the bucket read between the clears");
    write_bucket(COLD, 1, 24'h41_0001, seq, 1);
    expect_code(seq, CODE_OK, "A's WRITE_BUCKET_IF_IDLE of an idle bucket");

    // B's attempts: read after its clear, and idle
    write_bucket(B_HOT, 1, 24'h42_0000, seq, 1);
    expect_code(seq, CODE_ACTIVE, "B's WRITE_BUCKET_IF_IDLE of a bucket read after its clear");
    write_bucket(B_COLD, 1, 24'h42_0001, seq, 1);
    expect_code(seq, CODE_OK, "B's WRITE_BUCKET_IF_IDLE of an idle bucket");

    // The active flow keeps its next hop
    resolve_one(hot_flow, 0, result);
    expect_true(result.status == STATUS_OK && result.next_hop == original.next_hop, $sformatf(
                "the flow on bucket %0d moved from %s to %s",
                HOT,
                result_text(
                    original
                ),
                result_text(
                    result
                )
                ));
    resolve_one(flow_at(SIZE, COLD), 0, result);
    expect_true(result.next_hop == 24'h41_0001, $sformatf(
                "idle bucket %0d not moved: %s", COLD, result_text(result)));
    end_of_test();
  endtask

  // ==========================================================================
  // idle_retry
  // ==========================================================================
  // A bucket that returns ACTIVE has its bit cleared by the command, so a
  // retry after an idle time writes it; a request between the attempts makes
  // the retry ACTIVE again
  static task test_idle_retry();
    int unsigned        bucket;
    flow_t              flow;
    int                 seq;
    result_t            result;
    logic        [23:0] old_hop;
    directed_start();
    activity_groups(24'h50_0000);
    bucket = $urandom_range(ROW_BUCKETS - 1);
    flow = flow_at(ROW_BUCKETS, bucket);
    old_hop = 24'h50_0000 + 24'(bucket);
    clear_row(TARGET_ROW);

    // First attempt with the flow active: nothing written
    push_flow(flow, TARGET_GROUP, 3);
    drain_requests();
    write_bucket(TARGET_ROW * ROW_BUCKETS + bucket, 1, 24'h51_0000, seq, 1);
    expect_code(seq, CODE_ACTIVE, "first attempt on an active bucket");
    resolve_one(flow, TARGET_GROUP, result);
    expect_true(result.next_hop == old_hop, $sformatf(
                "bucket moved by an ACTIVE attempt: %s", result_text(result)));

    // The request just made reads it again, so the retry is ACTIVE
    repeat (100) @(posedge clk);
    write_bucket(TARGET_ROW * ROW_BUCKETS + bucket, 1, 24'h51_0001, seq, 1);
    expect_code(seq, CODE_ACTIVE, "retry after a request between the attempts");

    // Idle from here on: the next retry writes
    repeat (200) @(posedge clk);
    write_bucket(TARGET_ROW * ROW_BUCKETS + bucket, 1, 24'h51_0002, seq, 1);
    expect_code(seq, CODE_OK, "retry after an idle time");
    resolve_one(flow, TARGET_GROUP, result);
    expect_true(result.next_hop == 24'h51_0002, $sformatf(
                "bucket not moved by the successful retry: %s", result_text(result)));

    // Written by the retry, and read again: the next attempt is ACTIVE
    write_bucket(TARGET_ROW * ROW_BUCKETS + bucket, 1, 24'h51_0003, seq, 1);
    expect_code(seq, CODE_ACTIVE, "attempt after a request to the moved bucket");
    resolve_one(flow, TARGET_GROUP, result);
    expect_true(result.next_hop == 24'h51_0002, $sformatf(
                "bucket moved by an ACTIVE attempt: %s", result_text(result)));
    end_of_test();
  endtask

  // ==========================================================================
  // Hash tests
  // ==========================================================================
  // Group 0 spans the largest region and group 1 the worked example's. No
  // bucket is written, so every result shows its bucket index.
  static task hash_groups();
    probe_group(0, 0, BUCKET_COUNT < REGION_MAX ? BUCKET_COUNT : REGION_MAX);
    probe_group(1, example_base(), EXAMPLE_SIZE);
  endtask

  static function int unsigned example_base();
    return BUCKET_COUNT - EXAMPLE_SIZE < EXAMPLE_BASE ? BUCKET_COUNT - EXAMPLE_SIZE : EXAMPLE_BASE;
  endfunction

  // The worked example's flow under the current setting, against the
  // specification's bucket where the setting is one of its four
  static task check_example();
    result_t     result;
    int unsigned expected;
    for (int index = 0; index < EXAMPLE_COUNT; index++) begin
      if (directed_setting.fields != EXAMPLE_FIELDS[index] ||
          directed_setting.seed != EXAMPLE_SEED[index]) begin
        continue;
      end
      resolve_one(example_flow(EXAMPLE_FRAGMENT[index]), 1, result);
      expected = EXAMPLE_BUCKET[index] - EXAMPLE_BASE + example_base();
      expect_true(result.bucket == expected, $sformatf(
                  "worked example %0d (fields 0x%02h, seed 0x%08h, fragment %0b): %s, expected bucket %0d",
                  index,
                  EXAMPLE_FIELDS[index],
                  EXAMPLE_SEED[index],
                  EXAMPLE_FRAGMENT[index],
                  result_text(
                      result
                  ),
                  expected
                  ));
    end
  endtask

  // ==========================================================================
  // set_hash_traffic
  // ==========================================================================
  // SET_HASH under back-to-back requests, placed in holes and forced after
  // UPDATE_WAIT. Each request is checked against the setting of the last
  // bubble ahead of it.
  static task test_set_hash_traffic();
    setting_change_t        changes      [$];
    setting_change_t        change;
    pattern_item_t          pattern      [$];
    int                     seqs         [$];
    setting_t               settings     [$];
    int                     seq;
    longint unsigned        bubble_cycle;
    int unsigned            first;
    int unsigned            waits        [$];
    int unsigned            neighbours;
    int unsigned            position;
    setting_t               setting;
    logic            [31:0] seed;
    logic            [ 4:0] fields;
    directed_start();
    hash_groups();
    first = directed_flow.size();
    changes.push_back('{0, directed_setting});

    // Placed between two requests, with the requests of the pattern on the
    // large group
    set_update_wait(UPDATE_WAIT_MAX);
    for (int trial = 0; trial < 12; trial++) begin
      pattern.delete();
      for (int count = 0; count < 8; count++) begin
        if (count == 1 + trial % 6) pattern.push_back(hole_item());
        pattern.push_back(request_item(random_flow(), count % 3 == 2 ? 1 : 0));
      end
      seed   = $urandom();
      fields = 5'($urandom_range(1, 31));
      lock_commands();
      stage(REG_CMD_HASH_SEED, seed);
      stage(REG_CMD_HASH_FIELDS, 32'(fields));
      place_command(pattern, command_word(OPC_SET_HASH, 16'($urandom())), seq, bubble_cycle);
      expect_code(seq, CODE_OK, "placed SET_HASH");
      changes.push_back('{bubble_cycle, '{fields, seed}});
      directed_setting = '{fields, seed};
    end
    drain_requests();

    // Forced under an unbroken stream, alone and in pairs
    waits = '{1, 4, 32};
    foreach (waits[index]) begin
      set_update_wait(waits[index]);
      for (int count = 0; count < 600; count++) push_flow(random_flow(), count % 5 == 4 ? 1 : 0);
      repeat (20) @(posedge clk);
      for (int burst = 0; burst < 6; burst++) begin
        seed   = burst == 0 ? 32'h0 : burst == 1 ? 32'hFFFF_FFFF : $urandom();
        fields = burst < 2 ? FIELDS_RESET : 5'($urandom_range(1, 31));
        set_hash(seed, fields, seq);
        seqs.push_back(seq);
        settings.push_back('{fields, seed});
        if (burst % 2 == 1) begin
          set_hash(~seed, fields ^ 5'h01, seq);
          seqs.push_back(seq);
          settings.push_back('{fields ^ 5'h01, ~seed});
        end
        repeat (60) @(posedge clk);
      end
      drain_requests();
    end
    pop_all();
    foreach (seqs[index]) begin
      if (seqs[index] < 0) continue;
      if (!scoreboard.commands[seqs[index]].high_final ||
          scoreboard.commands[seqs[index]].issue_low != scoreboard.commands[seqs[index]].issue_high)
          begin
        tb_error($sformatf(
                 "%s: forced bubble not placed by the ports (cycles %0d to %0d)",
                 command_text(
                     scoreboard.commands[seqs[index]]
                 ),
                 scoreboard.commands[seqs[index]].issue_low,
                 scoreboard.commands[seqs[index]].issue_high
                 ));
        continue;
      end
      changes.push_back('{scoreboard.commands[seqs[index]].issue_low, settings[index]});
    end
    directed_setting = settings[$];

    // Each request against the setting of the last bubble ahead of it
    position = 0;
    neighbours = 0;
    for (int unsigned number = first; number < directed_flow.size(); number++) begin
      longint unsigned taken;
      result_t         result;
      int unsigned     group;
      int unsigned     expected;
      taken = scoreboard.request_cycles[number];
      while (position + 1 < changes.size() && changes[position+1].cycle < taken) position++;
      setting = changes[position].setting;
      group = directed_group[number];
      expected = probe_base[group] + offset_of(directed_flow[number], setting, probe_size[group]);
      result = result_of(number);
      if (result.bucket != expected) begin
        tb_error($sformatf(
                 "request %0d taken at %0d behind the SET_HASH of cycle %0d: %s, expected bucket %0d",
                 number,
                 taken,
                 changes[position].cycle,
                 result_text(
                     result
                 ),
                 expected
                 ));
      end
      // Requests next to a bubble whose two settings give other buckets
      if (position > 0 && taken == changes[position].cycle + 1 && expected != probe_base[group] +
          offset_of(
              directed_flow[number], changes[position-1].setting, probe_size[group]
          )) begin
        neighbours++;
      end
      if (position + 1 < changes.size() && changes[position+1].cycle == taken + 1 &&
          expected != probe_base[group] +
          offset_of(
              directed_flow[number], changes[position+1].setting, probe_size[group]
          )) begin
        neighbours++;
      end
    end
    tb_note($sformatf(
            "%0d SET_HASH bubbles placed, %0d neighbouring requests whose bucket they change",
            changes.size() - 1,
            neighbours
            ));
    expect_true(changes.size() >= 30, "too few SET_HASH bubbles placed");
    expect_true(neighbours >= 40, "too few requests next to a SET_HASH would see it");
    check_example();
    end_of_test();
  endtask

  // ==========================================================================
  // fragments
  // ==========================================================================
  // Every fragment of a datagram lands on one bucket, that of the datagram
  // with both ports zero, whatever the ports and enables
  static task test_fragments();
    setting_t    settings [$];
    flow_t       datagram;
    flow_t       flow;
    int unsigned first;
    int unsigned number;
    int unsigned bucket;
    int unsigned differ;
    int unsigned compared;
    result_t     result;
    directed_start();
    hash_groups();
    check_example();
    settings = '{
        '{5'h1F, 32'h0},
        '{5'h1F, $urandom()},
        '{5'h0C, $urandom()},
        '{5'h13, 32'hFFFF_FFFF},
        '{5'h04, 32'h0}
    };
    differ = 0;
    compared = 0;
    foreach (settings[index]) begin
      if (index > 0) change_setting(settings[index].seed, settings[index].fields);
      first = directed_flow.size();
      for (int count = 0; count < 60; count++) begin
        datagram = random_flow();
        datagram.fragment = 1'b1;
        for (int piece = 0; piece < 4; piece++) begin
          flow = datagram;
          if (piece > 0) begin
            flow.src_port = 16'($urandom());
            flow.dst_port = 16'($urandom());
          end
          push_flow(flow, 0);
        end
        flow = datagram;
        flow.fragment = 1'b0;
        flow.src_port = '0;
        flow.dst_port = '0;
        push_flow(flow, 0);
        flow = datagram;
        flow.fragment = 1'b0;
        push_flow(flow, 0);
      end
      drain_requests();
      void'(check_buckets(first, directed_setting, "fragments"));

      // Six requests per datagram: four fragments, the portless flow and
      // the datagram's own flow
      for (int count = 0; count < 60; count++) begin
        number = first + 6 * count;
        bucket = result_of(number).bucket;
        for (int piece = 1; piece < 5; piece++) begin
          result = result_of(number + piece);
          expect_true(result.bucket == bucket, $sformatf(
                      "datagram %0d under fields 0x%02h: request %0d on bucket %0d, the first fragment on %0d",
                      count,
                      directed_setting.fields,
                      piece,
                      result.bucket,
                      bucket
                      ));
        end
        if (directed_setting.fields[3:2] != 2'b00) begin
          compared++;
          if (result_of(number + 5).bucket != bucket) differ++;
        end
      end
      check_example();
    end
    tb_note($sformatf("%0d of %0d datagrams hash elsewhere when not fragments", differ, compared));
    expect_true(differ * 2 >= compared, "fragments hash like the datagrams' own flows");
    end_of_test();
  endtask

  // ==========================================================================
  // seed_extremes
  // ==========================================================================
  // Seeds zero and all ones, and the worked example's seed
  static task test_seed_extremes();
    logic        [31:0] seeds  [$];
    flow_t              flows  [$];
    int unsigned        buckets[2] [$];
    int unsigned        first;
    int unsigned        differ;
    directed_start();
    hash_groups();
    repeat (800) begin
      flow_t flow;
      flow = random_flow();
      flow.fragment = $urandom_range(7) == 0;
      flows.push_back(flow);
    end
    seeds = '{32'h0, 32'hFFFF_FFFF, 32'h1234_ABCD, 32'h0};
    foreach (seeds[index]) begin
      if (index > 0) change_setting(seeds[index], FIELDS_RESET);
      first = directed_flow.size();
      foreach (flows[position]) push_flow(flows[position], position % 4 == 3 ? 1 : 0);
      drain_requests();
      void'(check_buckets(first, directed_setting, $sformatf("seed 0x%08h", seeds[index])));
      if (index < 2) begin
        for (int unsigned number = first; number < directed_flow.size(); number++) begin
          buckets[index].push_back(result_of(number).bucket);
        end
      end
      check_example();
    end
    differ = 0;
    for (int position = 0; position < buckets[0].size(); position++) begin
      if (buckets[0][position] != buckets[1][position]) differ++;
    end
    tb_note($sformatf(
            "%0d of %0d flows change bucket between seeds 0 and all ones", differ, flows.size()));
    expect_true(differ * 2 >= flows.size(), "seed all ones hashes like seed zero");
    end_of_test();
  endtask

  // ==========================================================================
  // field_enables
  // ==========================================================================
  // Every field enable alone, none, all, and the worked example's pair.
  // Flows that differ only in disabled fields share a bucket, and flows that
  // differ in the enabled field mostly do not.
  static function flow_t change_fields(flow_t flow, logic [4:0] fields);
    if (fields[0]) flow.src_addr = $urandom();
    if (fields[1]) flow.dst_addr = $urandom();
    if (fields[2]) flow.src_port = 16'($urandom());
    if (fields[3]) flow.dst_port = 16'($urandom());
    if (fields[4]) flow.protocol = 8'($urandom());
    return flow;
  endfunction

  static task test_field_enables();
    logic        [4:0] field_sets[$];
    flow_t             flow;
    int unsigned       first;
    int unsigned       number;
    int unsigned       differ;
    directed_start();
    hash_groups();
    field_sets = '{5'h01, 5'h02, 5'h04, 5'h08, 5'h10, 5'h00, 5'h1F, 5'h03};
    foreach (field_sets[index]) begin
      change_setting($urandom(), field_sets[index]);
      first = directed_flow.size();
      for (int count = 0; count < 80; count++) begin
        flow = random_flow();
        push_flow(flow, 0);
        push_flow(change_fields(flow, ~field_sets[index]), 0);
        push_flow(change_fields(flow, field_sets[index]), 0);
      end
      drain_requests();
      void'(check_buckets(first, directed_setting, $sformatf("fields 0x%02h", field_sets[index])));

      differ = 0;
      for (int count = 0; count < 80; count++) begin
        number = first + 3 * count;
        expect_true(result_of(number + 1).bucket == result_of(number).bucket, $sformatf(
                    "fields 0x%02h: a change in disabled fields moved the flow from bucket %0d to %0d",
                    field_sets[index],
                    result_of(
                        number
                    ).bucket,
                    result_of(
                        number + 1
                    ).bucket
                    ));
        if (result_of(number + 2).bucket != result_of(number).bucket) differ++;
      end
      tb_note(
          $sformatf(
          "fields 0x%02h: %0d of 80 flows move with their enabled fields", field_sets[index], differ
          ));
      if (field_sets[index] == 5'h00) begin
        expect_true(differ == 0, "flows differ with every field disabled");
      end else begin
        expect_true(differ >= 60, $sformatf(
                    "fields 0x%02h: only %0d of 80 flows move with their enabled fields",
                    field_sets[index],
                    differ
                    ));
      end
    end
    change_setting(32'h0, 5'h03);
    check_example();
    end_of_test();
  endtask

  // ==========================================================================
  // update_wait_limits
  // ==========================================================================
  // UPDATE_WAIT 1 and 32 under requests in every cycle. A lone command is
  // forced UPDATE_WAIT + 1 cycles after its push, seen at the port as the one
  // cycle with a request refused. A burst of four at 32 issues in four
  // consecutive cycles.
  static task test_update_wait_limits();
    int unsigned     waits    [$];
    int              seq;
    int              seqs     [$];
    longint unsigned expected;
    longint unsigned perform;
    directed_start();
    hash_groups();
    waits = '{UPDATE_WAIT_MIN, UPDATE_WAIT_MAX};

    // Values just outside the range are refused and change nothing
    reg_write(REG_UPDATE_WAIT, 32'(UPDATE_WAIT_MIN - 1), AXI_SLVERR);
    reg_write(REG_UPDATE_WAIT, 32'(UPDATE_WAIT_MAX + 1), AXI_SLVERR);
    expect_reg(REG_UPDATE_WAIT, 32'(UPDATE_WAIT_RESET), "UPDATE_WAIT after refused writes");
    foreach (waits[index]) begin
      set_update_wait(waits[index]);

      // Lone commands
      for (int trial = 0; trial < 4; trial++) begin
        for (int count = 0; count < 200; count++) push_flow(random_flow(), 0);
        repeat (30) @(posedge clk);
        watch_stalls();
        lock_commands();
        push_command(command_word(OPC_READ_ACTIVITY, 16'($urandom_range(ROW_COUNT - 1))), seq, 0);
        unlock_commands();
        repeat (waits[index] + 20) @(posedge clk);
        stop_watch();
        if (seq < 0) begin
          tb_error("lone command refused");
          continue;
        end
        perform  = scoreboard.commands[seq].perform_cycle;
        expected = perform + waits[index] + 1;
        expect_true(stall_cycles.size() == 1 && stall_cycles[0] == expected, $sformatf(
                    "UPDATE_WAIT %0d: command performed in cycle %0d, %0d refused cycles from %0d, expected one in cycle %0d",
                    waits[index],
                    perform,
                    stall_cycles.size(),
                    stall_cycles.size() > 0 ? stall_cycles[0] : 0,
                    expected
                    ));
        drain_requests();
      end

      // Burst of four COMMAND writes
      for (int trial = 0; trial < 3; trial++) begin
        for (int count = 0; count < 200; count++) push_flow(random_flow(), 0);
        repeat (30) @(posedge clk);
        watch_stalls();
        seqs.delete();
        lock_commands();
        for (int count = 0; count < CMD_FIFO_DEPTH; count++) begin
          push_command(command_word(OPC_READ_ACTIVITY, 16'($urandom_range(ROW_COUNT - 1))), seq, 0);
          seqs.push_back(seq);
        end
        unlock_commands();
        repeat (waits[index] + 30) @(posedge clk);
        stop_watch();
        if (seqs[0] < 0 || seqs[CMD_FIFO_DEPTH-1] < 0) begin
          tb_error("command of a burst refused");
          continue;
        end
        expect_true(stall_cycles.size() == CMD_FIFO_DEPTH, $sformatf(
                    "UPDATE_WAIT %0d: %0d refused cycles for a burst of %0d",
                    waits[index],
                    stall_cycles.size(),
                    CMD_FIFO_DEPTH
                    ));
        foreach (seqs[position]) begin
          perform  = scoreboard.commands[seqs[position]].perform_cycle;
          expected = perform + waits[index] + 1;
          if (position > 0 && waits[index] == UPDATE_WAIT_MAX) begin
            expected = scoreboard.commands[seqs[0]].perform_cycle + waits[index] + 1 + position;
          end
          if (position < stall_cycles.size()) begin
            if (waits[index] == UPDATE_WAIT_MAX || position == 0) begin
              expect_true(stall_cycles[position] == expected, $sformatf(
                          "UPDATE_WAIT %0d: command %0d of a burst issued in cycle %0d, expected %0d",
                          waits[index],
                          position,
                          stall_cycles[position],
                          expected
                          ));
            end else begin
              expect_true(stall_cycles[position] <= expected, $sformatf(
                          "UPDATE_WAIT %0d: command %0d of a burst issued in cycle %0d, after %0d",
                          waits[index],
                          position,
                          stall_cycles[position],
                          expected
                          ));
            end
          end
        end
        drain_requests();
        pop_all();
      end
    end
    end_of_test();
  endtask

  // ==========================================================================
  // cmd_fifo_full
  // ==========================================================================
  // Four commands wait in the command FIFO, during the sweep and behind a
  // full status FIFO, and a fifth COMMAND write gets SLVERR, is counted and
  // raises CMD_REFUSED
  static task expect_refused_state(input int unsigned refused, input int unsigned next_seq,
                                   input int unsigned status_level, input string when);
    logic [31:0] data;
    expect_reg(REG_CMD_LEVEL, {16'(next_seq), 8'(status_level), 8'(CMD_FIFO_DEPTH)}, {
               "CMD_LEVEL ", when});
    expect_reg(REG_CMD_REFUSED, 32'(refused), {"CMD_REFUSED ", when});
    reg_read(REG_INT_STATUS, data);
    expect_true(data[INT_PUSH_REFUSED] === 1'b1, $sformatf(
                "INT_STATUS 0x%08h %s, CMD_REFUSED clear", data, when));
  endtask

  static task test_cmd_fifo_full();
    int          seq;
    int          seqs [$];
    logic [31:0] data;
    directed_reset_state();
    set_full_rate();
    release_reset();

    // During the sweep: nothing issues, so four are held
    for (int count = 0; count < CMD_FIFO_DEPTH; count++) begin
      raw_command(command_word(OPC_READ_ACTIVITY, 16'(count)), seq, 0);
      expect_true(seq == count, $sformatf("COMMAND %0d during the sweep refused", count));
    end
    raw_command(command_word(OPC_READ_ACTIVITY, 16'(4)), seq, 0);
    expect_true(seq < 0, "fifth COMMAND during the sweep accepted");
    reg_read(REG_STATUS, data);
    expect_true(data[1] === 1'b0, "the sweep ended before the command FIFO was checked");
    expect_refused_state(1, CMD_FIFO_DEPTH, 0, "during the sweep");
    reg_read(REG_INT_STATUS, data);
    expect_true(data == 32'(1 << INT_PUSH_REFUSED), $sformatf(
                "INT_STATUS 0x%08h after a refused push during the sweep", data));
    expect_true(irq === 1'b0, "irq_o high with INT_ENABLE clear");
    reg_write(REG_INT_ENABLE, 32'(1 << INT_PUSH_REFUSED));
    repeat (3) @(posedge clk);
    expect_true(irq === 1'b1, "irq_o low with CMD_REFUSED set and enabled");
    reg_write(REG_INT_STATUS, 32'(1 << INT_PUSH_REFUSED));
    repeat (3) @(posedge clk);
    expect_true(irq === 1'b0, "irq_o high after CMD_REFUSED was cleared");
    reg_write(REG_INT_ENABLE, 32'h0);

    wait_ready();
    set_enable(1);
    for (int count = 0; count < CMD_FIFO_DEPTH; count++) begin
      expect_payload(count, '0, $sformatf("READ_ACTIVITY %0d pushed during the sweep", count));
    end

    // Behind a full status FIFO
    for (int count = 0; count < STATUS_FIFO_DEPTH; count++) begin
      raw_command(command_word(OPC_SET_HASH, 16'(count)), seq, 0);
      expect_true(seq >= 0, "COMMAND refused with room in both FIFOs");
    end
    repeat (100) @(posedge clk);
    for (int count = 0; count < CMD_FIFO_DEPTH; count++) begin
      raw_command(command_word(OPC_WRITE_BUCKET, 16'(count)), seq, 0);
      expect_true(seq >= 0, $sformatf("COMMAND %0d behind a full status FIFO refused", count));
      seqs.push_back(seq);
    end
    raw_command(command_word(OPC_WRITE_BUCKET, 16'(9)), seq, 0);
    expect_true(seq < 0, "fifth COMMAND behind a full status FIFO accepted");
    raw_command(command_word(4'd9, 16'(9)), seq, 0);
    expect_true(seq < 0, "sixth COMMAND behind a full status FIFO accepted");
    expect_refused_state(3, 2 * CMD_FIFO_DEPTH + STATUS_FIFO_DEPTH, STATUS_FIFO_DEPTH,
                         "behind a full status FIFO");

    // Popped in order; the waiting commands then complete
    pop_all();
    expect_codes(seqs, CODE_OK, "commands that waited in a full command FIFO");
    reg_write(REG_INT_STATUS, 32'h7);
    end_of_test();
  endtask

  // ==========================================================================
  // status_fifo_full
  // ==========================================================================
  // Sixteen statuses unpopped and four commands queued. Requests keep
  // flowing without a forced bubble; each pop lets one command through, and
  // all complete in push order.
  static task test_status_fifo_full();
    int              seq;
    int              queued        [$];
    int unsigned     command_level;
    int unsigned     status_level;
    longint unsigned start;
    directed_start();
    hash_groups();
    set_update_wait(UPDATE_WAIT_MIN);
    for (int count = 0; count < 3000; count++) push_flow(random_flow(), count % 4 == 0 ? 1 : 0);
    repeat (20) @(posedge clk);

    for (int count = 0; count < STATUS_FIFO_DEPTH; count++) begin
      raw_command(command_word(OPC_READ_ACTIVITY, 16'(count % ROW_COUNT)), seq, 0);
      expect_true(seq >= 0, "COMMAND refused with room in both FIFOs");
    end
    start = cycle;
    do
      read_levels(command_level, status_level);
    while (status_level < STATUS_FIFO_DEPTH && cycle - start < 500);
    expect_true(status_level == STATUS_FIFO_DEPTH && command_level == 0, $sformatf(
                "%0d statuses and %0d commands after sixteen commands", status_level, command_level
                ));

    for (int count = 0; count < CMD_FIFO_DEPTH; count++) begin
      raw_command(command_word(OPC_WRITE_BUCKET_IF_IDLE, 16'($urandom_range(BUCKET_COUNT - 1))),
                  seq, 0);
      expect_true(seq >= 0, "COMMAND refused with room in the command FIFO");
      queued.push_back(seq);
    end

    // No credit, so nothing is forced while requests flow
    watch_stalls();
    repeat (300) @(posedge clk);
    stop_watch();
    expect_true(
        stall_cycles.size() == 0, $sformatf(
        "%0d requests refused while commands waited for a status credit", stall_cycles.size()));
    read_levels(command_level, status_level);
    expect_true(command_level == CMD_FIFO_DEPTH && status_level == STATUS_FIFO_DEPTH, $sformatf(
                "CMD_LEVEL shows %0d commands and %0d statuses, expected %0d and %0d",
                command_level,
                status_level,
                CMD_FIFO_DEPTH,
                STATUS_FIFO_DEPTH
                ));

    // One pop, one command through
    for (int count = 0; count < CMD_FIFO_DEPTH; count++) begin
      bit valid;
      pop_status(valid);
      expect_true(valid, "STATUS_POP of a full FIFO returned no status");
      repeat (40) @(posedge clk);
      read_levels(command_level, status_level);
      expect_true(command_level == CMD_FIFO_DEPTH - count - 1 && status_level == STATUS_FIFO_DEPTH,
                  $sformatf(
                  "after pop %0d: %0d commands and %0d statuses, expected %0d and %0d",
                  count + 1,
                  command_level,
                  status_level,
                  CMD_FIFO_DEPTH - count - 1,
                  STATUS_FIFO_DEPTH
                  ));
    end
    pop_all();
    foreach (queued[position]) begin
      expect_true(queued[position] >= 0 && scoreboard.commands[queued[position]].status_seen,
                  "a queued command has no status");
    end
    end_of_test();
  endtask

  // ==========================================================================
  // bad_commands
  // ==========================================================================
  // Every code, each counted and raising its interrupt bits. Rejected
  // commands whose index aliases a real entry change nothing.
  static int unsigned code_tally[CODE_COUNT];

  static task tally_code(input int seq, input int unsigned expected, input string what);
    expect_code(seq, expected, what);
    code_tally[expected]++;
  endtask

  static task expect_interrupts(input logic [2:0] expected, input string when);
    logic [31:0] data;
    reg_read(REG_INT_STATUS, data);
    expect_true(data == 32'(expected), $sformatf(
                "INT_STATUS 0x%08h %s, expected 0x%08h", data, when, 32'(expected)));
    reg_write(REG_INT_STATUS, 32'h7);
  endtask

  static task test_bad_commands();
    int                 seq;
    int unsigned        group;
    int unsigned        row;
    int unsigned        bucket;
    flow_t              flow;
    result_t            result;
    logic        [63:0] payload;
    logic        [63:0] expected;
    int unsigned        code;
    logic        [ 3:0] bad_opcodes[$];
    directed_start();
    foreach (code_tally[code_index]) code_tally[code_index] = 0;
    group = 5;
    row   = 3;
    new_group(group, row * ROW_BUCKETS, ROW_BUCKETS);
    fill_region(row * ROW_BUCKETS, ROW_BUCKETS, 24'h60_0000);
    code_tally[CODE_OK] += ROW_BUCKETS + 1;
    reg_write(REG_INT_STATUS, 32'h7);
    reg_write(REG_INT_ENABLE, 32'(1 << INT_STATUS_ERROR));

    // BAD_OPCODE, also with an index and region that would be refused
    bad_opcodes = '{4'd0, 4'd6, 4'd7, 4'd8, 4'd12, 4'd15};
    foreach (bad_opcodes[position]) begin
      raw_command(command_word(bad_opcodes[position], 16'($urandom())), seq);
      tally_code(seq, CODE_BAD_OPCODE, $sformatf("opcode %0d", bad_opcodes[position]));
    end
    stage(REG_CMD_GROUP_SIZE, 32'h0);
    raw_command(command_word(4'd14, 16'hFFFF), seq);
    tally_code(seq, CODE_BAD_OPCODE, "opcode 14 with index 0xFFFF");
    repeat (4) @(posedge clk);
    expect_true(irq === 1'b1, "irq_o low with CMD_ERROR set and enabled");
    expect_interrupts(3'b011, "after BAD_OPCODE");
    repeat (4) @(posedge clk);
    expect_true(irq === 1'b0, "irq_o high after INT_STATUS was cleared");

    // BAD_INDEX at every limit, ahead of a bad region
    write_group(GROUP_COUNT, 1, 0, 0, seq);
    tally_code(seq, CODE_BAD_INDEX, "WRITE_GROUP at GROUP_COUNT with size 0");
    write_group(GROUP_COUNT + group, 0, 0, 0, seq);
    tally_code(seq, CODE_BAD_INDEX, "WRITE_GROUP alias of a valid group");
    write_bucket(BUCKET_COUNT, 1, 24'h1, seq);
    tally_code(seq, CODE_BAD_INDEX, "WRITE_BUCKET at BUCKET_COUNT");
    bucket = row * ROW_BUCKETS + 7;
    write_bucket(BUCKET_COUNT + bucket, 0, 24'h0, seq);
    tally_code(seq, CODE_BAD_INDEX, "WRITE_BUCKET alias of a valid bucket");
    write_bucket(16'hFFFF, 1, 24'h1, seq, 1);
    tally_code(seq, CODE_BAD_INDEX, "WRITE_BUCKET_IF_IDLE at 0xFFFF");
    read_activity(ROW_COUNT, '1, 1, seq);
    tally_code(seq, CODE_BAD_INDEX, "READ_ACTIVITY at ROW_COUNT");
    repeat (4) @(posedge clk);
    expect_true(irq === 1'b1, "irq_o low with CMD_ERROR set and enabled");
    expect_interrupts(3'b011, "after BAD_INDEX");

    // BAD_RANGE
    write_group(group, 1, 0, 0, seq);
    tally_code(seq, CODE_BAD_RANGE, "size 0");
    write_group(group, 1, 0, REGION_MAX + 1, seq);
    tally_code(seq, CODE_BAD_RANGE, "size 4,097");
    write_group(group, 1, BUCKET_COUNT - ROW_BUCKETS + 1, ROW_BUCKETS, seq);
    tally_code(seq, CODE_BAD_RANGE, "region one past the last bucket");
    write_group(group, 1, 16'hFFFF, 16'h0002, seq);
    tally_code(seq, CODE_BAD_RANGE, "base 0xFFFF");
    expect_interrupts(3'b011, "after BAD_RANGE");

    // Last valid indices and an unchecked SET_HASH index
    write_group(GROUP_COUNT - 1, 0, 16'hFFFF, 16'hFFFF, seq);
    tally_code(seq, CODE_OK, "WRITE_GROUP at GROUP_COUNT - 1, invalid");
    write_bucket(BUCKET_COUNT - 1, 1, 24'h61_0000, seq);
    tally_code(seq, CODE_OK, "WRITE_BUCKET at BUCKET_COUNT - 1");
    read_activity(ROW_COUNT - 1, '0, 0, seq);
    tally_code(seq, CODE_OK, "READ_ACTIVITY at ROW_COUNT - 1");
    lock_commands();
    stage(REG_CMD_HASH_SEED, 32'h0);
    stage(REG_CMD_HASH_FIELDS, 32'(FIELDS_RESET));
    push_command(command_word(OPC_SET_HASH, 16'hFFFF), seq);
    unlock_commands();
    tally_code(seq, CODE_OK, "SET_HASH with index 0xFFFF");
    repeat (4) @(posedge clk);
    expect_true(irq === 1'b0, "irq_o high with only CMD_STATUS set");
    expect_interrupts(3'b001, "after OK");

    // ACTIVE and OK of conditional writes; ACTIVE raises no error
    flow = flow_at(ROW_BUCKETS, 7);
    push_flow(flow, group, 2);
    drain_requests();
    write_bucket(BUCKET_COUNT + bucket, 1, 24'h62_0000, seq, 1);
    tally_code(seq, CODE_BAD_INDEX, "WRITE_BUCKET_IF_IDLE alias of a read bucket");
    reg_write(REG_INT_STATUS, 32'h7);
    read_activity(ROW_COUNT + row, '1, 1, seq);
    wait_status(seq, code, payload);
    code_tally[CODE_BAD_INDEX]++;
    expect_true(
        code == CODE_BAD_INDEX && payload == 0, $sformatf(
        "READ_ACTIVITY alias of a read row: %s with payload 0x%016h", code_text(code), payload));
    reg_write(REG_INT_STATUS, 32'h7);
    write_bucket(bucket, 1, 24'h62_0001, seq, 1);
    tally_code(seq, CODE_ACTIVE, "WRITE_BUCKET_IF_IDLE of a read bucket after rejected aliases");
    expect_interrupts(3'b001, "after ACTIVE");
    write_bucket(bucket, 1, 24'h62_0002, seq, 1);
    tally_code(seq, CODE_OK, "WRITE_BUCKET_IF_IDLE of an idle bucket");
    expect_interrupts(3'b001, "after a conditional write");

    // The rejected aliases left group, bucket and activity alone
    resolve_one(flow, group, result);
    expect_true(
        result.status == STATUS_OK && result.bucket == bucket && result.next_hop == 24'h62_0002,
        $sformatf("group %0d after rejected commands: %s", group, result_text(result)));
    expected = '0;
    expected[7] = 1'b1;
    read_activity(row, '0, 0, seq);
    expect_payload(seq, expected, "row after rejected commands on its alias");
    code_tally[CODE_OK]++;
    reg_write(REG_INT_STATUS, 32'h7);

    // Counters against the tally
    pop_all();
    for (int index = 0; index < CODE_COUNT; index++) begin
      expect_reg(REG_STATUS_CODES + address_t'(4 * index), 32'(code_tally[index]), $sformatf(
                 "STATUS_CODES[%s] against the test's tally", code_text(index)));
    end
    reg_write(REG_INT_ENABLE, 32'h0);
    end_of_test();
  endtask

  // ==========================================================================
  // register_access
  // ==========================================================================
  // Reset values, read-back of every writable field, SLVERR for every kind
  // of improper access, INT_STATUS write-one-to-clear and irq_o
  static task read_with_response(input address_t address, output logic [31:0] data,
                                 output logic [1:0] resp);
    u_host.read(address, data, resp);
    #1;
  endtask

  static task expect_read(input address_t address, input logic [31:0] expected, input string name);
    logic [31:0] data;
    logic [ 1:0] resp;
    read_with_response(address, data, resp);
    expect_true(resp === AXI_OKAY && data === expected, $sformatf(
                "%s (0x%03h) reads 0x%08h with %b, expected 0x%08h with OKAY",
                name,
                address,
                data,
                resp,
                expected
                ));
  endtask

  static task test_register_access();
    address_t        read_only[$];
    address_t        undefined[$];
    address_t        writable [$];
    logic     [31:0] defined  [$];
    logic     [31:0] data;
    logic     [ 1:0] resp;
    logic     [31:0] value;
    logic     [31:0] values   [$];
    logic     [ 3:0] strobes  [$];
    int              seq;
    directed_reset_state();
    release_reset();
    repeat (RESET_RELEASE_EDGES + 3) @(posedge clk);

    // Reset values, read during the sweep
    expect_read(REG_ID, SPEC_ID, "ID");
    expect_read(REG_BUILD, {SPEC_VERSION, 16'h0}, "BUILD");
    expect_read(REG_SIZE, {16'(BUCKET_COUNT), 16'(GROUP_COUNT)}, "SIZE");
    expect_read(REG_CTRL, 32'h0, "CTRL");
    expect_read(REG_STATUS, 32'h1, "STATUS during the sweep");
    expect_read(REG_UPDATE_WAIT, 32'(UPDATE_WAIT_RESET), "UPDATE_WAIT");
    expect_read(REG_CMD_GROUP_BASE, 32'h0, "CMD_GROUP_BASE");
    expect_read(REG_CMD_GROUP_SIZE, 32'h0, "CMD_GROUP_SIZE");
    expect_read(REG_CMD_BUCKET, 32'h0, "CMD_BUCKET");
    expect_read(REG_CMD_CLEAR_MASK0, 32'h0, "CMD_CLEAR_MASK0");
    expect_read(REG_CMD_CLEAR_MASK1, 32'h0, "CMD_CLEAR_MASK1");
    expect_read(REG_CMD_HASH_SEED, 32'h0, "CMD_HASH_SEED");
    expect_read(REG_CMD_HASH_FIELDS, 32'(FIELDS_RESET), "CMD_HASH_FIELDS");
    expect_read(REG_COMMAND, 32'h0, "COMMAND");
    expect_read(REG_CMD_LEVEL, 32'h0, "CMD_LEVEL");
    expect_read(REG_STATUS_POP, 32'h0, "STATUS_POP");
    expect_read(REG_STATUS_INDEX, 32'h0, "STATUS_INDEX");
    expect_read(REG_STATUS_PAYLOAD0, 32'h0, "STATUS_PAYLOAD0");
    expect_read(REG_STATUS_PAYLOAD1, 32'h0, "STATUS_PAYLOAD1");
    expect_read(REG_INT_STATUS, 32'h0, "INT_STATUS");
    expect_read(REG_INT_ENABLE, 32'h0, "INT_ENABLE");
    for (address_t address = REG_REQUESTS; address <= REG_CMD_REFUSED; address += 4) begin
      expect_read(address, 32'h0, $sformatf("counter at 0x%03h", address));
    end
    for (int code = 0; code < CODE_COUNT; code++) begin
      expect_read(REG_STATUS_CODES + address_t'(4 * code), 32'h0, $sformatf(
                  "STATUS_CODES[%s]", code_text(code)));
    end
    wait_ready();
    expect_read(REG_STATUS, 32'h3, "STATUS after the sweep");

    // Writable fields: all ones, zeros and a random pattern read back masked
    writable = '{
        REG_CTRL,
        REG_CMD_GROUP_BASE,
        REG_CMD_GROUP_SIZE,
        REG_CMD_BUCKET,
        REG_CMD_CLEAR_MASK0,
        REG_CMD_CLEAR_MASK1,
        REG_CMD_HASH_SEED,
        REG_CMD_HASH_FIELDS,
        REG_INT_ENABLE
    };
    defined = '{
        32'h0000_0001,
        32'h8000_FFFF,
        32'h0000_FFFF,
        32'h80FF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_001F,
        32'h0000_0007
    };
    foreach (writable[index]) begin
      for (int pass = 0; pass < 3; pass++) begin
        value = pass == 0 ? 32'hFFFF_FFFF : pass == 1 ? 32'h0 : $urandom();
        reg_write(writable[index], value);
        expect_read(writable[index], value & defined[index], $sformatf(
                    "register 0x%03h after writing 0x%08h", writable[index], value));
      end
    end
    reg_write(REG_CMD_HASH_FIELDS, 32'(FIELDS_RESET));
    reg_write(REG_CTRL, 32'h0);
    reg_write(REG_INT_ENABLE, 32'h0);

    // UPDATE_WAIT takes 1 to 32 only
    values = '{32'd1, 32'd32, 32'd7};
    foreach (values[index]) begin
      reg_write(REG_UPDATE_WAIT, values[index]);
      expect_read(REG_UPDATE_WAIT, values[index], "UPDATE_WAIT");
    end
    values = '{32'h0, 32'd33, 32'h0000_0101, 32'h8000_0007, 32'hFFFF_FFFF};
    foreach (values[index]) begin
      value = values[index];
      reg_write(REG_UPDATE_WAIT, value, AXI_SLVERR);
      expect_read(REG_UPDATE_WAIT, 32'd7, $sformatf("UPDATE_WAIT after a refused 0x%08h", value));
    end

    // Read-only registers refuse writes and keep their values
    read_only = '{
        REG_ID,
        REG_BUILD,
        REG_SIZE,
        REG_STATUS,
        REG_CMD_LEVEL,
        REG_STATUS_POP,
        REG_STATUS_INDEX,
        REG_STATUS_PAYLOAD0,
        REG_STATUS_PAYLOAD1,
        REG_REQUESTS,
        REG_RESULTS,
        REG_NO_GROUP,
        REG_NO_BUCKET,
        REG_BUBBLES,
        REG_CMD_REFUSED,
        REG_STATUS_CODES,
        REG_STATUS_CODES + 12'h10
    };
    foreach (read_only[index]) reg_write(read_only[index], 32'hFFFF_FFFF, AXI_SLVERR);
    expect_read(REG_ID, SPEC_ID, "ID after a write");
    expect_read(REG_SIZE, {16'(BUCKET_COUNT), 16'(GROUP_COUNT)}, "SIZE after a write");
    expect_read(REG_CMD_LEVEL, 32'h0, "CMD_LEVEL after a write");
    expect_read(REG_BUBBLES, 32'h0, "BUBBLES after a write");

    // Undefined and unaligned addresses
    undefined = '{
        12'h00C,
        12'h01C,
        12'h02C,
        12'h040,
        12'h06C,
        12'h088,
        12'h08C,
        12'h098,
        12'h0FC,
        12'h118,
        12'h11C,
        12'h134,
        12'h200,
        12'hFFC,
        12'h001,
        12'h012,
        12'h073
    };
    foreach (undefined[index]) begin
      read_with_response(undefined[index], data, resp);
      expect_true(resp === AXI_SLVERR && data === 32'h0, $sformatf(
                  "read of undefined 0x%03h answered %b with 0x%08h", undefined[index], resp, data
                  ));
      reg_write(undefined[index], 32'hFFFF_FFFF, AXI_SLVERR);
    end

    // Partial strobes change nothing, and a COMMAND with one pushes nothing
    reg_write(REG_CMD_HASH_SEED, 32'h1234_5678);
    strobes = '{4'h7, 4'h1, 4'h8, 4'hE, 4'h0};
    foreach (strobes[index])
      reg_write(REG_CMD_HASH_SEED, 32'hFFFF_FFFF, AXI_SLVERR, strobes[index]);
    expect_read(REG_CMD_HASH_SEED, 32'h1234_5678, "CMD_HASH_SEED after partial writes");
    reg_write(REG_COMMAND, command_word(OPC_READ_ACTIVITY, 16'h0), AXI_SLVERR, 4'h3);
    expect_read(REG_CMD_LEVEL, 32'h0, "CMD_LEVEL after a COMMAND with a partial strobe");
    reg_write(REG_CMD_HASH_SEED, 32'h0);

    // INT_STATUS: set by a status, zeros ignored, ones clear, irq_o follows
    raw_command(command_word(OPC_READ_ACTIVITY, 16'h0), seq);
    expect_code(seq, CODE_OK, "READ_ACTIVITY for INT_STATUS");
    expect_read(REG_COMMAND, 32'h0, "COMMAND after a write");
    expect_read(REG_INT_STATUS, 32'h1, "INT_STATUS after a status");
    reg_write(REG_INT_STATUS, 32'h0);
    expect_read(REG_INT_STATUS, 32'h1, "INT_STATUS after writing zero");
    repeat (4) @(posedge clk);
    expect_true(irq === 1'b0, "irq_o high with INT_ENABLE clear");
    reg_write(REG_INT_ENABLE, 32'h6);
    repeat (4) @(posedge clk);
    expect_true(irq === 1'b0, "irq_o high with CMD_STATUS set but not enabled");
    reg_write(REG_INT_ENABLE, 32'h1);
    repeat (4) @(posedge clk);
    expect_true(irq === 1'b1, "irq_o low with CMD_STATUS set and enabled");
    reg_write(REG_INT_STATUS, 32'hFFFF_FFFE);
    expect_read(REG_INT_STATUS, 32'h1, "INT_STATUS after clearing other bits");
    reg_write(REG_INT_STATUS, 32'h1);
    expect_read(REG_INT_STATUS, 32'h0, "INT_STATUS after writing one");
    repeat (4) @(posedge clk);
    expect_true(irq === 1'b0, "irq_o high after INT_STATUS was cleared");
    reg_write(REG_INT_ENABLE, 32'h0);
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  static task run_directed_test(input string name, output bit found);
    found = 1;
    case (name)
      "region_sizes": test_region_sizes();
      "group_bounds": test_group_bounds();
      "invalid_entries": test_invalid_entries();
      "idle_spacing": test_idle_spacing();
      "activity_clear_offsets": test_activity_clear_offsets();
      "shared_row_migrations": test_shared_row_migrations();
      "idle_retry": test_idle_retry();
      "set_hash_traffic": test_set_hash_traffic();
      "fragments": test_fragments();
      "seed_extremes": test_seed_extremes();
      "field_enables": test_field_enables();
      "update_wait_limits": test_update_wait_limits();
      "cmd_fifo_full": test_cmd_fifo_full();
      "status_fifo_full": test_status_fifo_full();
      "bad_commands": test_bad_commands();
      "register_access": test_register_access();
      default: found = 0;
    endcase
  endtask
