// ============================================================================
// aks_ecmp_tb_scoreboard.svh
// Versioned result check, activity, statuses and counts
// ============================================================================

// Every command's bubble takes one cycle without a request handshake, in
// push order. Its cycle is not seen at the ports, so each command gets
// bounds: the lowest cycle it can have issued in, from its COMMAND write, and
// the highest, from the first read that showed its status or from the rule
// that a ready command takes the first free cycle. A request ahead of every
// possible bubble cycle of a command saw the state before it, one behind
// every possible cycle the state after it, and one in between either.
class aks_ecmp_tb_scoreboard;

  typedef struct {
    req_bits_t       data;
    user_bits_t      user;
    longint unsigned cycle;
    longint unsigned number;
    result_bits_t    result;
    longint unsigned result_cycle;
  } request_record_t;

  typedef struct {
    result_bits_t result;
    int unsigned  first;
    int unsigned  last;
    int unsigned  bucket;
  } flow_seen_t;

  int unsigned            group_count;
  int unsigned            bucket_count;
  int unsigned            sweep_length;
  aks_ecmp_tb_model       model;
  int unsigned            epoch;

  // Checks that a test may turn off for speed, and the bubble placement rule
  bit                     flow_check;
  bit                     issue_rule;

  // --------------------------------------------------------------------------
  // Commands of the epoch
  // --------------------------------------------------------------------------
  command_record_t        commands                     [         $];
  bit                     tentative;
  int unsigned            built;
  int unsigned            low_done;
  int unsigned            high_done;
  int unsigned            activity_next;
  int unsigned            popped;
  int                     latched;
  bit                     index_read;
  bit               [1:0] payload_read;
  longint unsigned        pop_cycles                   [         $];

  // --------------------------------------------------------------------------
  // Requests, results and activity of the epoch
  // --------------------------------------------------------------------------
  request_record_t        in_flight                    [         $];
  request_record_t        unchecked                    [         $];
  longint unsigned        request_cycles               [         $];
  longint unsigned        bucket_hits[int unsigned]                 [$];
  int unsigned            last_clear[int unsigned];
  int unsigned            high_pointer;
  int unsigned            low_pointer;
  int unsigned            monotone;
  flow_seen_t             flows[string];

  longint unsigned        release_cycle;
  longint unsigned        ready_low;
  longint unsigned        ready_high;
  longint unsigned        now;

  // --------------------------------------------------------------------------
  // Counts of the epoch
  // --------------------------------------------------------------------------
  longint unsigned        requests_taken;
  longint unsigned        results_seen;
  longint unsigned        results_checked;
  longint unsigned        no_group_count;
  longint unsigned        no_bucket_count;
  longint unsigned        refused;
  longint unsigned        code_count                   [CODE_COUNT];
  longint unsigned        first_request_cycle;
  longint unsigned        latency_min;
  longint unsigned        latency_max;
  longint unsigned        latency_sum;
  longint unsigned        window_sum;
  longint unsigned        activity_exact;
  longint unsigned        activity_free;
  longint unsigned        next_hop_count[int unsigned];

  // Results in order, kept for tests that count them per flow
  bit                     keep_results;
  result_bits_t           result_log                   [         $];

  function new();
    group_count = 64;
    bucket_count = 1024;
    flow_check = 1;
    issue_rule = 1;
    keep_results = 0;
    epoch = 0;
    reset_epoch();
  endfunction

  function void configure(int unsigned group_count, int unsigned bucket_count);
    this.group_count = group_count;
    this.bucket_count = bucket_count;
    sweep_length = group_count > bucket_count ? group_count : bucket_count;
    reset_epoch();
  endfunction

  // Everything in flight is lost in a reset, and the tables with it
  function void reset_epoch();
    epoch++;
    model = new(group_count, bucket_count);
    commands.delete();
    tentative = 0;
    built = 0;
    low_done = 0;
    high_done = 0;
    activity_next = 0;
    popped = 0;
    latched = -1;
    pop_cycles.delete();
    in_flight.delete();
    unchecked.delete();
    request_cycles.delete();
    bucket_hits.delete();
    last_clear.delete();
    high_pointer = 0;
    low_pointer = 0;
    monotone = 0;
    flows.delete();
    release_cycle = 0;
    ready_low = NEVER;
    ready_high = NEVER;
    requests_taken = 0;
    results_seen = 0;
    results_checked = 0;
    no_group_count = 0;
    no_bucket_count = 0;
    refused = 0;
    foreach (code_count[code]) code_count[code] = 0;
    first_request_cycle = 0;
    activity_exact = 0;
    activity_free = 0;
    next_hop_count.delete();
    clear_latency();
  endfunction

  // The internal reset ends at the second edge that sees rst_ni high, and
  // the sweep takes one cycle per step after it
  function void reset_released(longint unsigned edge_cycle);
    release_cycle = edge_cycle;
    ready_low = edge_cycle + RESET_RELEASE_EDGES + sweep_length;
    ready_high = ready_low;
  endfunction

  function void clear_latency();
    latency_min = NEVER;
    latency_max = 0;
    latency_sum = 0;
    window_sum  = 0;
  endfunction

  function int unsigned accepted();
    return commands.size() - (tentative ? 1 : 0);
  endfunction

  function int unsigned outstanding();
    return in_flight.size();
  endfunction

  // Commands whose status has not been popped
  function int unsigned unpopped();
    return accepted() - popped;
  endfunction

  // --------------------------------------------------------------------------
  // Host side
  // --------------------------------------------------------------------------
  function void command_written(logic [3:0] opcode, bit clear, logic [15:0] index,
                                staging_t staging, longint unsigned handshake_cycle);
    command_record_t command;
    if (tentative) begin
      tb_error("a COMMAND write was taken before the previous one was answered");
      void'(commands.pop_back());
      tentative = 0;
    end
    command = '{default: 0};
    command.seq = commands.size();
    command.opcode = opcode;
    command.clear = clear;
    command.index = index;
    command.staging = staging;
    command.code = model.expected_code(opcode, index, staging);
    command.handshake_cycle = handshake_cycle;
    command.perform_cycle = NEVER;
    command.issue_low = NEVER;
    command.issue_high = NEVER;
    command.status_bound = NEVER;
    command.done_cycle = NEVER;
    commands.push_back(command);
    tentative = 1;
  endfunction

  // A refused push takes no sequence number and makes no version. The write
  // is performed after its own handshakes and the previous write's B.
  function void command_answered(logic [1:0] resp, longint unsigned previous_b_cycle,
                                 staging_t staging);
    if (!tentative) begin
      tb_error("COMMAND response with no COMMAND write outstanding");
      return;
    end
    tentative = 0;
    if (resp == AXI_OKAY) begin
      commands[$].staging = staging;
      commands[$].code = model.expected_code(commands[$].opcode, commands[$].index, staging);
      commands[$].perform_cycle = max2(commands[$].handshake_cycle, previous_b_cycle) + 1;
    end else begin
      void'(commands.pop_back());
      refused++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Statuses
  // --------------------------------------------------------------------------
  function void mark_done(int unsigned count, longint unsigned read_cycle);
    for (int unsigned position = 0; position < count && position < accepted(); position++) begin
      if (commands[position].done_cycle == NEVER) begin
        commands[position].done_cycle   = read_cycle;
        commands[position].status_bound = read_cycle - STATUS_DELAY_MIN;
      end
    end
  endfunction

  function void status_popped(logic [15:0] seq, logic [3:0] opcode, int unsigned code,
                              longint unsigned read_cycle);
    command_record_t command;
    bit              code_ok;
    latched = -1;
    if (popped >= accepted()) begin
      tb_error($sformatf(
               "status seq %0d popped, but every accepted command already has its status", seq));
      return;
    end
    command = commands[popped];
    code_ok = code == command.code;
    if (command.opcode == OPC_WRITE_BUCKET_IF_IDLE && command.code == CODE_OK) begin
      code_ok = code == CODE_OK || code == CODE_ACTIVE;
    end
    if (seq !== 16'(command.seq) || opcode !== command.opcode || !code_ok) begin
      tb_error($sformatf(
               "status popped as seq %0d %s %s, expected %s with %s",
               seq,
               opcode_text(
                   opcode
               ),
               code_text(
                   code
               ),
               command_text(
                   command
               ),
               code_text(
                   command.code
               )
               ));
    end
    commands[popped].status_seen = 1;
    commands[popped].code_seen   = code;
    if (code < CODE_COUNT) code_count[code]++;
    pop_cycles.push_back(read_cycle);
    latched = popped;
    index_read = 0;
    payload_read = '0;
    popped++;
    mark_done(popped, read_cycle);
  endfunction

  function void status_index_seen(logic [15:0] index);
    if (latched < 0) return;
    index_read = 1;
    if (index !== commands[latched].index) begin
      tb_error($sformatf("%s: STATUS_INDEX reads %0d", command_text(commands[latched]), index));
    end
  endfunction

  function void status_payload_seen(int unsigned word, logic [31:0] data);
    command_record_t command;
    if (latched < 0) return;
    commands[latched].payload[32*word+:32] = data;
    payload_read[word] = 1'b1;
    if (payload_read != 2'b11) return;
    commands[latched].body_seen = 1;
    command = commands[latched];
    if (command.opcode != OPC_READ_ACTIVITY || command.code != CODE_OK) begin
      if (command.payload !== '0) begin
        tb_error($sformatf(
                 "%s: payload 0x%016h, expected zero", command_text(command), command.payload));
      end
    end else if ($isunknown(command.payload)) begin
      tb_error($sformatf("%s: payload 0x%016h is unknown", command_text(command), command.payload));
    end
  endfunction

  // CMD_LEVEL: statuses popped plus those still in the FIFO have completed
  function void level_seen(int unsigned command_level, int unsigned status_level,
                           logic [15:0] next_seq, int unsigned accepted_at_request,
                           longint unsigned read_cycle);
    if (status_level > STATUS_FIFO_DEPTH || command_level > CMD_FIFO_DEPTH) begin
      tb_error($sformatf(
               "CMD_LEVEL shows %0d commands and %0d statuses", command_level, status_level));
      return;
    end
    if (popped + status_level + command_level > commands.size()) begin
      tb_error($sformatf(
               "CMD_LEVEL shows %0d commands and %0d statuses, but only %0d accepted commands are unpopped",
               command_level,
               status_level,
               commands.size() - popped
               ));
      return;
    end
    if (!(next_seq == 16'(accepted_at_request) || next_seq == 16'(commands.size()) ||
          next_seq == 16'(accepted()))) begin
      tb_error($sformatf(
               "CMD_LEVEL gives next sequence number %0d, expected %0d", next_seq, accepted()));
    end
    mark_done(popped + status_level, read_cycle);
  endfunction

  // --------------------------------------------------------------------------
  // Requests and results
  // --------------------------------------------------------------------------
  function void request_taken(req_bits_t data, user_bits_t user, longint unsigned taken_cycle);
    request_record_t request;
    request = '{default: 0};
    request.data = data;
    request.user = user;
    request.cycle = taken_cycle;
    request.number = requests_taken;
    if (requests_taken == 0) first_request_cycle = taken_cycle;
    in_flight.push_back(request);
    request_cycles.push_back(taken_cycle);
    requests_taken++;
  endfunction

  // presented_cycle is the first cycle in which the result was valid
  function void result_seen(result_bits_t data, longint unsigned seen_cycle,
                            longint unsigned presented_cycle);
    request_record_t request;
    result_t         result;
    longint unsigned latency;
    result = data;
    results_seen++;
    if (keep_results) result_log.push_back(data);
    if (result.status == STATUS_NO_GROUP) no_group_count++;
    if (result.status == STATUS_NO_BUCKET) no_bucket_count++;
    if (result.status == STATUS_OK) begin
      if (next_hop_count.exists(result.next_hop)) next_hop_count[result.next_hop]++;
      else next_hop_count[result.next_hop] = 1;
    end
    if (in_flight.size() == 0) begin
      tb_error($sformatf("result with no request in flight: %s", result_text(data)));
      return;
    end
    request = in_flight.pop_front();
    request.result = data;
    request.result_cycle = seen_cycle;
    latency = presented_cycle - request.cycle;
    latency_sum += latency;
    if (latency > latency_max) latency_max = latency;
    if (latency < latency_min) latency_min = latency;

    // A request with a valid group sets the activity bit of its bucket
    if (!$isunknown(data) && result.status != STATUS_NO_GROUP) begin
      bucket_hits[int'(result.bucket)].push_back(request.cycle);
    end
    unchecked.push_back(request);
  endfunction

  // --------------------------------------------------------------------------
  // Bubble bounds
  // --------------------------------------------------------------------------
  // Index of the first request taken at or after the cycle
  function int unsigned first_request_at(longint unsigned from);
    int unsigned low;
    int unsigned high;
    low  = 0;
    high = request_cycles.size();
    while (low < high) begin
      int unsigned middle;
      middle = (low + high) / 2;
      if (request_cycles[middle] < from) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // First cycle at or after from without a request handshake
  function longint unsigned first_gap(longint unsigned from);
    int unsigned     index;
    longint unsigned gap;
    index = first_request_at(from);
    gap   = from;
    while (index < request_cycles.size() && request_cycles[index] == gap) begin
      gap++;
      index++;
    end
    return gap;
  endfunction

  // Last cycle at or before upto without a request handshake
  function longint unsigned last_gap(longint unsigned upto);
    int              index;
    longint unsigned gap;
    index = int'(first_request_at(upto + 1)) - 1;
    gap   = upto;
    while (index >= 0 && request_cycles[index] == gap) begin
      gap--;
      index--;
    end
    return gap;
  endfunction

  function void update_bounds();
    longint unsigned base;
    longint unsigned high;
    longint unsigned rule_start;

    // Lowest cycles, final once a free cycle is found in the past
    while (low_done < accepted()) begin
      command_record_t command;
      command = commands[low_done];
      base = command.perform_cycle + ISSUE_READY_MIN;
      if (low_done > 0) base = max2(base, commands[low_done-1].issue_low + 1);
      base = max2(base, ready_low);
      commands[low_done].issue_low = first_gap(base);
      if (commands[low_done].issue_low > now) break;
      commands[low_done].low_final = 1;
      low_done++;
    end

    // Highest cycles, in order
    while (high_done < low_done) begin
      command_record_t command;
      command = commands[high_done];
      high = NEVER;
      if (command.status_bound != NEVER) high = last_gap(command.status_bound);
      if (issue_rule) begin
        rule_start = command.perform_cycle + ISSUE_READY_MAX;
        if (high_done > 0) rule_start = max2(rule_start, commands[high_done-1].issue_high + 1);
        if (command.seq >= STATUS_FIFO_DEPTH) begin
          if (pop_cycles.size() > command.seq - STATUS_FIFO_DEPTH) begin
            rule_start =
                max2(rule_start, pop_cycles[command.seq-STATUS_FIFO_DEPTH] + CREDIT_RETURN_MAX);
          end else begin
            rule_start = NEVER;
          end
        end
        rule_start = max2(rule_start, ready_high);
        if (rule_start != NEVER && first_gap(rule_start) <= now) begin
          high = min2(high, first_gap(rule_start));
        end
      end
      if (high == NEVER) break;
      if (high < command.issue_low) begin
        tb_error($sformatf(
                 "%s: its status or the issue rule places its bubble by cycle %0d, but it cannot issue before cycle %0d",
                 command_text(
                     command
                 ),
                 high,
                 command.issue_low
                 ));
        high = command.issue_low;
      end
      commands[high_done].issue_high = high;
      commands[high_done].high_final = 1;
      high_done++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Versions
  // --------------------------------------------------------------------------
  // A conditional write makes its version only once its outcome is popped
  function void build_versions();
    while (built < accepted()) begin
      command_record_t command;
      command = commands[built];
      if (command.opcode == OPC_WRITE_BUCKET_IF_IDLE && command.code == CODE_OK &&
          !command.status_seen) begin
        break;
      end
      model.apply(command, built + 1, command.code_seen == CODE_OK);
      built++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  // Returns 0 while the result's window is not yet known
  function bit check_result(request_record_t request);
    longint unsigned                         taken;
    int unsigned                             low;
    int unsigned                             high;
    int unsigned                             first;
    int unsigned                             last;
    bit                                      found;
    logic                             [15:0] hash;
    flow_t                                   flow;
    aks_ecmp_tb_model::hash_setting_t        setting;
    aks_ecmp_tb_model::hash_setting_t        hashed_setting;
    bit                                      hashed;
    result_bits_t                            expected;

    taken = request.cycle;
    if (tentative && commands[$].handshake_cycle < taken) return 0;
    while (high_pointer < accepted() && commands[high_pointer].issue_low < taken) begin
      high_pointer++;
    end
    while (low_pointer < high_pointer && commands[low_pointer].high_final &&
           commands[low_pointer].issue_high < taken) begin
      low_pointer++;
    end
    high = high_pointer;
    if (high > built) return 0;
    low = low_pointer > monotone ? low_pointer : monotone;

    results_checked++;
    window_sum += high - low;
    if ($isunknown(request.result)) begin
      tb_error($sformatf(
               "request %0d: result 0x%016h has unknown bits", request.number, request.result));
      return 1;
    end

    flow   = request_flow(request.data);
    found  = 0;
    hashed = 0;
    first  = low;
    last   = high;
    for (int unsigned version = low; version <= high; version++) begin
      setting = model.hash_at(version);
      if (!hashed || setting != hashed_setting) begin
        hash = aks_ecmp_tb_model::flow_hash(flow, setting);
        hashed_setting = setting;
        hashed = 1;
      end
      expected = model.resolve_hashed(hash, request.user, version);
      if (expected === request.result) begin
        if (!found) first = version;
        last  = version;
        found = 1;
      end
    end

    if (!found) begin
      report_mismatch(request, low, high);
      first = low;
      last  = high;
    end else begin
      monotone = first;
    end
    if (flow_check) check_flow(request, first, last);
    return 1;
  endfunction

  function void report_mismatch(request_record_t request, int unsigned low, int unsigned high);
    string        text;
    bit           backwards;
    result_bits_t expected;
    backwards = 0;
    for (int unsigned version = low_pointer; version < low; version++) begin
      if (model.resolve(request.data, request.user, version) === request.result) backwards = 1;
    end
    text = $sformatf(
        "request %0d (group %0d, flow 0x%026h) taken at %0d: result %s",
        request.number,
        request.user[31:16],
        request_flow(
            request.data
        ),
        request.cycle,
        result_text(
            request.result
        )
    );
    if (backwards) begin
      text = {
        text,
        $sformatf(
            " matches only a version older than %0d, which an earlier request has passed", low
        )
      };
    end
    for (int unsigned version = low; version <= high; version++) begin
      if (version >= low + 3 && version != high) continue;
      expected = model.resolve(request.data, request.user, version);
      text = {text, $sformatf("; version %0d gives %s", version, result_text(expected))};
    end
    tb_error(text);
  endfunction

  // A flow's next hop changes only if its bucket was written, its group's
  // descriptor was written or the hash settings changed in between
  function void check_flow(request_record_t request, int unsigned first, int unsigned last);
    string      key;
    flow_seen_t seen;
    result_t    result;
    result_t    previous;
    result = request.result;
    key = $sformatf("%0h:%0h", request.user[31:16], request_flow(request.data));
    if (flows.exists(key)) begin
      seen = flows[key];
      previous = seen.result;
      if ((previous.status != result.status || previous.next_hop != result.next_hop) &&
          !model.group_changed(
              request.user[31:16], seen.first, last
          ) && !model.hash_changed(
              seen.first, last
          ) && !model.bucket_changed(
              seen.bucket, seen.first, last
          )) begin
        tb_error($sformatf(
                 "request %0d: flow of group %0d moved from %s to %s with no write of its bucket or group",
                 request.number,
                 request.user[31:16],
                 result_text(
                     seen.result
                 ),
                 result_text(
                     request.result
                 )
                 ));
      end
    end
    flows[key] = '{request.result, first, last, int'(result.bucket)};
  endfunction

  // --------------------------------------------------------------------------
  // Activity
  // --------------------------------------------------------------------------
  // State of a bucket's bit as a bubble in [low, high] reads it: 0 clear,
  // 1 set, 2 either, where the order of a request and a bubble is free
  function int unsigned bit_state(int unsigned bucket, longint unsigned low, longint unsigned high);
    bit              cleared;
    longint unsigned clear_low;
    longint unsigned clear_high;
    bit              definite;
    bit              possible;
    cleared = last_clear.exists(bucket);
    clear_low = cleared ? commands[last_clear[bucket]].issue_low : 0;
    clear_high = cleared ? commands[last_clear[bucket]].issue_high : 0;
    definite = 0;
    possible = 0;
    if (bucket_hits.exists(bucket)) begin
      for (int position = 0; position < bucket_hits[bucket].size(); position++) begin
        longint unsigned hit;
        hit = bucket_hits[bucket][position];
        if (hit < high && (!cleared || hit > clear_low)) possible = 1;
        if (hit < low && (!cleared || hit > clear_high)) definite = 1;
      end
    end
    if (definite) begin
      activity_exact++;
      return 1;
    end
    if (possible) begin
      activity_free++;
      return 2;
    end
    activity_exact++;
    return 0;
  endfunction

  // Requests at or before the lowest cycle of a clear can never count again
  function void clear_bit(int unsigned bucket, int unsigned command_index);
    last_clear[bucket] = command_index;
    if (!bucket_hits.exists(bucket)) return;
    while (bucket_hits[bucket].size() > 0 &&
           bucket_hits[bucket][0] <= commands[command_index].issue_low) begin
      void'(bucket_hits[bucket].pop_front());
    end
  endfunction

  function void check_activity();
    while (activity_next < accepted()) begin
      command_record_t command;
      command = commands[activity_next];
      if (!(command.opcode inside {OPC_WRITE_BUCKET_IF_IDLE, OPC_READ_ACTIVITY}) ||
          command.code != CODE_OK) begin
        activity_next++;
        continue;
      end
      if (!command.status_seen || activity_next >= high_done) break;
      if (command.opcode == OPC_READ_ACTIVITY && !command.body_seen) break;
      if (in_flight.size() > 0 && in_flight[0].cycle < command.issue_high) break;

      if (command.opcode == OPC_WRITE_BUCKET_IF_IDLE) begin
        int unsigned state;
        state = bit_state(command.index, command.issue_low, command.issue_high);
        if (command.code_seen inside {CODE_OK, CODE_ACTIVE} &&
            !(state == 2 || (state == 1) == (command.code_seen == CODE_ACTIVE))) begin
          tb_error($sformatf(
                   "%s returned %s, but the bucket was %s since its bit was last cleared (bubble in cycles %0d to %0d)",
                   command_text(
                       command
                   ),
                   code_text(
                       command.code_seen
                   ),
                   state == 1 ? "read" : "not read",
                   command.issue_low,
                   command.issue_high
                   ));
        end
        clear_bit(command.index, activity_next);
      end else begin
        for (int unsigned offset = 0; offset < ROW_BUCKETS; offset++) begin
          int unsigned bucket;
          int unsigned state;
          bucket = ROW_BUCKETS * command.index + offset;
          state  = bit_state(bucket, command.issue_low, command.issue_high);
          if (state != 2 && command.payload[offset] !== state[0]) begin
            tb_error($sformatf(
                     "%s: bit %0d (bucket %0d) reads %b, but the bucket was %s since its bit was last cleared (bubble in cycles %0d to %0d)",
                     command_text(
                         command
                     ),
                     offset,
                     bucket,
                     command.payload[offset],
                     state == 1 ? "read" : "not read",
                     command.issue_low,
                     command.issue_high
                     ));
          end
        end
        if (command.clear) begin
          for (int unsigned offset = 0; offset < ROW_BUCKETS; offset++) begin
            if (command.staging.clear_mask[offset]) begin
              clear_bit(ROW_BUCKETS * command.index + offset, activity_next);
            end
          end
        end
      end
      activity_next++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Progress, once per edge
  // --------------------------------------------------------------------------
  function void pump(longint unsigned edge_cycle);
    now = edge_cycle;
    update_bounds();
    build_versions();
    while (unchecked.size() > 0) begin
      if (!check_result(unchecked[0])) break;
      void'(unchecked.pop_front());
    end
    check_activity();
  endfunction

  // Everything that waits at the end of a test is reported
  function void check_done();
    if (in_flight.size() > 0) begin
      tb_error($sformatf("%0d requests have no result", in_flight.size()));
    end
    if (unchecked.size() > 0) begin
      tb_error($sformatf(
               "%0d results could not be checked, the first taken at %0d (versions built %0d of %0d)",
               unchecked.size(),
               unchecked[0].cycle,
               built,
               accepted()
               ));
    end
    if (popped != accepted()) begin
      tb_error($sformatf(
               "%0d of %0d accepted commands have no status popped", accepted() - popped, accepted()
               ));
    end
    if (activity_next < accepted()) begin
      tb_error($sformatf(
               "%s and later could not be checked for activity (payload read %b, bounds final %b)",
               command_text(
                   commands[activity_next]
               ),
               commands[activity_next].body_seen,
               activity_next < high_done
               ));
    end
    if (results_seen != requests_taken) begin
      tb_error($sformatf("%0d requests taken and %0d results seen", requests_taken, results_seen));
    end
  endfunction

endclass
