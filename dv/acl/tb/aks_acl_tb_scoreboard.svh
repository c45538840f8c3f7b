// ============================================================================
// aks_acl_tb_scoreboard.svh
// Versioned result check, statuses and counter conservation
// ============================================================================

// Version v is the rule set after the first v accepted commands of the reset
// epoch. A result is accepted if it equals the classification of its key
// under a version from the last command completed before the key's
// handshake to the last command whose COMMAND write was taken before it.
// Versions seen by successive keys never go backwards, so the lowest
// version consistent with a result bounds every later key from below.
// COMMAND writes may overlap on the port. Those not yet answered are held as
// tentative at the end of the command list, in the order they were taken,
// which is the order of their responses.
class aks_acl_tb_scoreboard;

  typedef struct {
    key_bits_t       data;
    user_bits_t      user;
    longint unsigned cycle;
    longint unsigned number;
    int unsigned     low;
    int unsigned     writes;
  } key_record_t;

  typedef struct {
    logic [RESULT_W-1:0] data;
    longint unsigned     cycle;
  } result_record_t;

  typedef struct {
    int unsigned     length;
    int unsigned     first;
    int unsigned     last;
    longint unsigned number;
  } hit_record_t;

  typedef struct {
    int unsigned     version;
    bit              reset;
    longint unsigned packets;
    longint unsigned bytes;
  } counter_op_t;

  int unsigned        entry_count;
  int unsigned        epoch;

  // --------------------------------------------------------------------------
  // Versions and commands of the epoch
  // --------------------------------------------------------------------------
  aks_acl_tb_rule_set versions[int unsigned];
  command_record_t    commands                 [                $];
  int unsigned        tentative;
  int unsigned        writes_seen;
  int unsigned        version_after_write      [                $];
  int unsigned        completed;
  int unsigned        monotone;
  int unsigned        popped;
  int                 latched;

  // --------------------------------------------------------------------------
  // Keys, results and hits of the epoch
  // --------------------------------------------------------------------------
  key_record_t        keys                     [                $];
  result_record_t     results                  [                $];
  hit_record_t        hits[int unsigned]                           [$];
  counter_op_t        counter_ops[int unsigned]                    [$];

  longint unsigned    keys_taken;
  longint unsigned    results_seen;
  longint unsigned    results_checked;
  longint unsigned    hit_count;
  longint unsigned    miss_count;
  longint unsigned    refused;
  longint unsigned    code_count               [STATUS_CODE_COUNT];
  longint unsigned    first_key_cycle;
  longint unsigned    latency_min;
  longint unsigned    latency_max;
  longint unsigned    latency_sum;
  longint unsigned    keys_lost;


  function new();
    entry_count = ENTRY_MIN;
    epoch = 0;
    reset_epoch();
  endfunction

  function void configure(int unsigned entry_count);
    this.entry_count = entry_count;
    reset_epoch();
  endfunction

  // Everything in flight is lost in a reset, and the rules with it
  function void reset_epoch();
    keys_lost += keys.size();
    epoch++;
    versions.delete();
    versions[0] = new(entry_count);
    commands.delete();
    tentative   = 0;
    writes_seen = 0;
    version_after_write.delete();
    completed = 0;
    monotone = 0;
    popped = 0;
    latched = -1;
    keys.delete();
    results.delete();
    hits.delete();
    counter_ops.delete();
    keys_taken = 0;
    results_seen = 0;
    results_checked = 0;
    hit_count = 0;
    miss_count = 0;
    refused = 0;
    foreach (code_count[code]) code_count[code] = 0;
    first_key_cycle = 0;
    clear_latency();
  endfunction

  function void clear_latency();
    latency_min = '1;
    latency_max = 0;
    latency_sum = 0;
  endfunction

  function int unsigned accepted();
    return commands.size() - tentative;
  endfunction

  // The rule set that the host has asked for so far
  function aks_acl_tb_rule_set latest();
    return versions[accepted()];
  endfunction

  function int unsigned outstanding();
    return keys.size();
  endfunction

  // --------------------------------------------------------------------------
  // Host side
  // --------------------------------------------------------------------------
  function void command_written(command_record_t command, longint unsigned now);
    command.version = commands.size() + 1;
    command.seq = SEQ_W'(command.version - 1);
    command.code = expected_code(command.opcode, command.index, entry_count);
    command.write_cycle = now;
    command.status_seen = 0;
    command.done_seen = 0;
    command.body_seen = 0;
    command.payload = '0;
    commands.push_back(command);
    tentative++;
    writes_seen++;
  endfunction

  // A refused push takes no sequence number and makes no version, so the
  // tentative commands behind it move down by one
  function void command_answered(logic [1:0] resp);
    int unsigned version;
    if (tentative == 0) begin
      tb_error("COMMAND response with no write outstanding");
      return;
    end
    version = accepted() + 1;
    tentative--;
    if (resp == AXI_OKAY) begin
      versions[version] = versions[version-1].copy();
      versions[version].apply(commands[version-1]);
    end else begin
      commands.delete(version - 1);
      for (int unsigned index = version - 1; index < commands.size(); index++) begin
        if (commands[index].status_seen) begin
          tb_error($sformatf(
                   "status of %s popped before the refusal of the COMMAND write ahead of it",
                   command_text(
                       commands[index]
                   )
                   ));
        end
        commands[index].version = index + 1;
        commands[index].seq = SEQ_W'(index);
      end
      refused++;
    end
    version_after_write.push_back(accepted());
    drain();
  endfunction

  // --------------------------------------------------------------------------
  // Completions
  // --------------------------------------------------------------------------
  // The cycle of the first observation of each completion is kept for the
  // command latency figures
  function void mark_completed(int unsigned version, longint unsigned now);
    while (completed < version && completed < commands.size()) begin
      commands[completed].done_cycle = now;
      commands[completed].done_seen  = 1;
      completed++;
    end
  endfunction

  function void status_header(logic [SEQ_W-1:0] seq, logic [OPCODE_W-1:0] opcode, logic [1:0] code,
                              longint unsigned now);
    command_record_t command;
    if (popped >= commands.size()) begin
      tb_error($sformatf(
               "status seq %0d popped, but every accepted command already has its status", seq));
      latched = -1;
      return;
    end
    command = commands[popped];
    if (seq !== command.seq || opcode !== command.opcode || code !== command.code) begin
      tb_error($sformatf(
               "status popped as seq %0d opcode %0d code %0d, expected %s: opcode %0d code %0d",
               seq,
               opcode,
               code,
               command_text(
                   command
               ),
               command.opcode,
               command.code
               ));
    end
    commands[popped].status_seen  = 1;
    commands[popped].status_cycle = now;
    code_count[command.code]++;
    latched = popped;
    popped++;
    mark_completed(popped, now);
  endfunction

  function void status_body(logic [CMD_INDEX_W-1:0] index, logic [PAYLOAD_W-1:0] payload);
    command_record_t command;
    counters_t       counters;
    if (latched < 0) return;
    command = commands[latched];
    commands[latched].body_seen = 1;
    commands[latched].payload = payload;
    counters = payload;
    if (index !== command.index) begin
      tb_error(
          $sformatf(
          "%s: STATUS_INDEX reads %0d, expected %0d", command_text(command), index, command.index));
    end
    if (command.code != ST_OK || command.opcode == OPC_WRITE_RANGE ||
        command.opcode == OPC_SET_DEFAULT) begin
      if (payload !== '0) begin
        tb_error($sformatf("%s: payload 0x%032h, expected zero", command_text(command), payload));
      end
    end else if ($isunknown(payload)) begin
      tb_error($sformatf("%s: payload 0x%032h is unknown", command_text(command), payload));
    end else begin
      counter_ops[command.index].push_back('{command.version,
                                           command.opcode != OPC_READ_COUNTERS || command.clear,
                                           counters.packets, counters.bytes});
    end
    latched = -1;
  endfunction

  function longint unsigned payload_packets(int unsigned version);
    counters_t counters;
    counters = commands[version-1].payload;
    return counters.packets;
  endfunction

  function longint unsigned payload_bytes(int unsigned version);
    counters_t counters;
    counters = commands[version-1].payload;
    return counters.bytes;
  endfunction

  // CMD_LEVEL: statuses popped plus those still in the FIFO have completed
  function void level_seen(int unsigned command_level, int unsigned status_level,
                           logic [SEQ_W-1:0] next_seq, int unsigned accepted_at_request,
                           longint unsigned now);
    int unsigned upper;
    upper = commands.size();
    if (status_level > STATUS_FIFO_DEPTH || command_level > CMD_FIFO_DEPTH) begin
      tb_error($sformatf(
               "CMD_LEVEL shows %0d commands and %0d statuses", command_level, status_level));
      return;
    end
    if (popped + status_level + command_level > upper) begin
      tb_error($sformatf(
               "CMD_LEVEL shows %0d commands and %0d statuses, but only %0d of %0d accepted commands are unpopped",
               command_level,
               status_level,
               upper - popped,
               upper
               ));
      return;
    end
    // Pushes between the AR handshake and the read's sample are seen or not
    if (SEQ_W'(next_seq - SEQ_W'(accepted_at_request)) > upper - accepted_at_request) begin
      tb_error($sformatf(
               "CMD_LEVEL next sequence number %0d, expected %0d to %0d",
               next_seq,
               SEQ_W'(accepted_at_request),
               SEQ_W'(upper)
               ));
    end
    mark_completed(popped + status_level, now);
  endfunction

  // --------------------------------------------------------------------------
  // Keys and results
  // --------------------------------------------------------------------------
  // writes_before counts the COMMAND writes taken at earlier edges
  function void key_taken(key_bits_t data, user_bits_t user, longint unsigned now,
                          int unsigned writes_before);
    if (keys_taken == 0) first_key_cycle = now;
    keys.push_back('{data, user, now, keys_taken, completed, writes_before});
    keys_taken++;
  endfunction

  function void result_seen(logic [RESULT_W-1:0] data, longint unsigned now);
    result_t result;
    result = data;
    results.push_back('{data, now});
    results_seen++;
    if (result.hit) hit_count++;
    else miss_count++;
    drain();
  endfunction

  // A result waits until every COMMAND write taken before its key is answered
  function void drain();
    while (results.size() > 0 && (keys.size() == 0 ||
                                  keys[0].writes <= version_after_write.size())) begin
      check_result(results.pop_front());
    end
    collect();
  endfunction

  function int unsigned window_high(int unsigned writes);
    return writes == 0 ? 0 : version_after_write[writes-1];
  endfunction

  function void check_result(result_record_t record);
    key_record_t     key;
    result_t         seen;
    result_t         expected;
    int unsigned     low;
    int unsigned     high;
    int unsigned     first;
    int unsigned     last;
    bit              found;
    key_user_t       user;
    longint unsigned latency;
    seen = record.data;
    if (keys.size() == 0) begin
      tb_error($sformatf("result with no key in flight: %s", result_text(seen)));
      return;
    end
    key  = keys.pop_front();
    user = key.user;
    results_checked++;
    latency = record.cycle - key.cycle;
    latency_sum += latency;
    if (latency > latency_max) latency_max = latency;
    if (latency < latency_min) latency_min = latency;

    if ($isunknown(record.data)) begin
      tb_error($sformatf("key %0d: result 0x%016h has unknown bits", key.number, record.data));
      return;
    end
    if (seen.tag !== user.tag) begin
      tb_error($sformatf(
               "key %0d (tag 0x%04h): result carries tag 0x%04h, out of order or lost",
               key.number,
               user.tag,
               seen.tag
               ));
    end

    high  = window_high(key.writes);
    low   = key.low > monotone ? key.low : monotone;
    found = 0;
    for (int unsigned version = low; version <= high; version++) begin
      if (!versions.exists(version)) continue;
      expected = versions[version].classify(key.data, key.user);
      if (expected == seen) begin
        if (!found) first = version;
        last  = version;
        found = 1;
      end
    end

    if (!found) begin
      report_mismatch(key, seen, low, high);
      first = low;
      last  = high;
    end else begin
      monotone = first;
    end
    if (seen.hit) hits[seen.entry].push_back('{user.length, first, last, key.number});
  endfunction

  function void report_mismatch(key_record_t key, result_t seen, int unsigned low,
                                int unsigned high);
    string   text;
    result_t expected;
    bit      backwards;
    backwards = 0;
    for (int unsigned version = key.low; version < low; version++) begin
      if (versions.exists(version) && versions[version].classify(key.data, key.user) == seen) begin
        backwards = 1;
      end
    end
    text = $sformatf(
        "key %0d 0x%032h taken at %0d: result %s",
        key.number,
        key.data,
        key.cycle,
        result_text(
            seen
        )
    );
    if (backwards) begin
      text = {
        text,
        $sformatf(
            " matches only a version older than %0d, which an earlier key has already passed", low
        )
      };
    end
    // The first four versions and the last are enough to see the fault
    for (int unsigned version = low; version <= high; version++) begin
      if (!versions.exists(version) || (version >= low + 4 && version != high)) continue;
      expected = versions[version].classify(key.data, key.user);
      text = {text, $sformatf("; version %0d gives %s", version, result_text(expected))};
    end
    tb_error(text);
  endfunction

  // Versions below the oldest window are never needed again
  function void collect();
    int unsigned floor;
    floor = keys.size() > 0 ? keys[0].low : completed;
    if (monotone > floor) floor = monotone;
    if (floor > accepted()) floor = accepted();
    while (versions.size() > 0) begin
      int unsigned oldest;
      void'(versions.first(oldest));
      if (oldest >= floor) break;
      versions.delete(oldest);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Counter conservation
  // --------------------------------------------------------------------------
  // Each payload of an entry cuts its hits where the command's bubble passed:
  // the hits ahead of the cut must have been seen under an older version,
  // those behind it under this one or a newer one. Packets and bytes must
  // equal the hits between the last reset and the cut, and a final read of
  // every entry must reach the last hit.
  function void check_counters(int unsigned final_version);
    foreach (counter_ops[entry]) begin
      if (entry >= entry_count) tb_error($sformatf("counter payload for entry %0d", entry));
    end
    for (int unsigned entry = 0; entry < entry_count; entry++) begin
      check_entry_counters(entry, final_version);
    end
  endfunction

  function void check_entry_counters(int unsigned entry, int unsigned final_version);
    hit_record_t     entry_hits [ $];
    counter_op_t     ops        [ $];
    longint unsigned byte_prefix[];
    int unsigned     last_suffix[];
    int unsigned     base;
    int unsigned     cut;
    int unsigned     count;
    bit              final_seen;
    if (hits.exists(entry)) entry_hits = hits[entry];
    if (counter_ops.exists(entry)) ops = counter_ops[entry];
    count = entry_hits.size();

    byte_prefix = new[count + 1];
    last_suffix = new[count + 1];
    byte_prefix[0] = 0;
    for (int unsigned index = 0; index < count; index++) begin
      byte_prefix[index+1] = byte_prefix[index] + entry_hits[index].length;
    end
    last_suffix[count] = '1;
    for (int index = int'(count) - 1; index >= 0; index--) begin
      last_suffix[index] = entry_hits[index].last < last_suffix[index+1] ?
          entry_hits[index].last : last_suffix[index+1];
    end

    base = 0;
    final_seen = 0;
    foreach (ops[position]) begin
      counter_op_t op;
      op = ops[position];
      if (op.version >= final_version) final_seen = 1;
      if (longint'(base) + op.packets > count) begin
        tb_error($sformatf(
                 "entry %0d: payload of %s counts %0d packets, but only %0d hits were released since the last reset",
                 entry,
                 command_text(
                     commands[op.version-1]
                 ),
                 op.packets,
                 count - base
                 ));
        return;
      end
      cut = base + int'(op.packets);
      if (op.bytes != byte_prefix[cut] - byte_prefix[base]) begin
        tb_error($sformatf(
                 "entry %0d: payload of %s has %0d packets and %0d bytes, those hits carry %0d bytes",
                 entry,
                 command_text(
                     commands[op.version-1]
                 ),
                 op.packets,
                 op.bytes,
                 byte_prefix[cut] - byte_prefix[base]
                 ));
      end
      if (cut > 0 && entry_hits[cut-1].first >= op.version) begin
        tb_error($sformatf(
                 "entry %0d: %s counts the hit of key %0d, which no version older than the command explains",
                 entry,
                 command_text(
                     commands[op.version-1]
                 ),
                 entry_hits[cut-1].number
                 ));
      end
      if (last_suffix[cut] < op.version) begin
        tb_error($sformatf(
                 "entry %0d: %s counts %0d packets and misses a hit seen before the command took effect",
                 entry,
                 command_text(
                     commands[op.version-1]
                 ),
                 op.packets
                 ));
      end
      if (op.reset) base = cut;
    end
    if (!final_seen) begin
      tb_error($sformatf("entry %0d has no counter read at the end of the test", entry));
    end
  endfunction

endclass
