// ============================================================================
// aks_acl_tb_rule_set.svh
// Reference model: one version of the rule set
// ============================================================================

class aks_acl_tb_rule_set;

  int unsigned                entry_count;
  rule_t                      rules          [];
  range_cfg_t                 ranges         [RANGE_COUNT];
  logic        [ACTION_W-1:0] default_action;

  // Valid entries in ascending index order, so that a tie keeps the first
  int unsigned                valid_entries  [$          ];

  function new(int unsigned entry_count);
    this.entry_count = entry_count;
    rules = new[entry_count];
    foreach (rules[entry]) rules[entry] = '0;
    foreach (ranges[range_index]) ranges[range_index] = '0;
    default_action = '0;
  endfunction

  function aks_acl_tb_rule_set copy();
    aks_acl_tb_rule_set other;
    other = new(entry_count);
    other.rules = rules;
    other.ranges = ranges;
    other.default_action = default_action;
    other.valid_entries = valid_entries;
    return other;
  endfunction

  function void rebuild_valid();
    valid_entries.delete();
    foreach (rules[entry]) if (rules[entry].valid) valid_entries.push_back(entry);
  endfunction

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  // Rejected commands and counter reads change nothing
  function void apply(command_record_t command);
    if (command.code != ST_OK) return;
    case (command.opcode)
      OPC_WRITE_ENTRY: begin
        rules[command.index].valid = 1'b1;
        rules[command.index].rule_priority = command.rule_priority;
        rules[command.index].value = command.value;
        rules[command.index].mask = command.mask;
        rules[command.index].action = command.action;
        rebuild_valid();
      end
      OPC_CLEAR_ENTRY: begin
        rules[command.index].valid = 1'b0;
        rebuild_valid();
      end
      OPC_WRITE_RANGE: ranges[command.index] = command.range;
      OPC_SET_DEFAULT: default_action = command.action;
      default: ;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Classification
  // --------------------------------------------------------------------------
  function logic [RANGE_COUNT-1:0] range_bits(key_bits_t data);
    key_data_t                   key;
    logic      [     PORT_W-1:0] port;
    logic      [RANGE_COUNT-1:0] bits;
    key  = data;
    bits = '0;
    foreach (ranges[range_index]) begin
      port = ranges[range_index].field == RANGE_DST_PORT ? key.dst_port : key.src_port;
      bits[range_index] = ranges[range_index].enable && ranges[range_index].low <= port &&
          port <= ranges[range_index].high;
    end
    return bits;
  endfunction

  function match_bits_t match_key(key_bits_t data);
    return {range_bits(data), data};
  endfunction

  function bit entry_matches(int unsigned entry, match_bits_t key);
    return rules[entry].valid && ((key ^ rules[entry].value) & rules[entry].mask) == '0;
  endfunction

  function result_t classify(key_bits_t data, user_bits_t user);
    match_bits_t key;
    result_t     result;
    bit          found;
    int unsigned best;
    key_user_t   fields;
    key    = match_key(data);
    fields = user;
    found  = 0;
    best   = 0;
    foreach (valid_entries[position]) begin
      automatic int unsigned entry = valid_entries[position];
      if (((key ^ rules[entry].value) & rules[entry].mask) == '0) begin
        if (!found || rules[entry].rule_priority < rules[best].rule_priority) begin
          found = 1;
          best  = entry;
        end
      end
    end
    result        = '0;
    result.tag    = fields.tag;
    result.hit    = found;
    result.entry  = found ? ENTRY_INDEX_W'(best) : '0;
    result.action = found ? rules[best].action : default_action;
    return result;
  endfunction

endclass
