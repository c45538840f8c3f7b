// ============================================================================
// aks_acl_test_random.svh
// Random rules, keys and commands under backpressure
// ============================================================================

  // --------------------------------------------------------------------------
  // Rule and key generation
  // --------------------------------------------------------------------------
  static function logic [31:0] prefix_mask(int unsigned length);
    return length == 0 ? 32'h0 : ~((33'h1_0000_0000 >> length) - 1);
  endfunction

  static function int unsigned random_prefix_length();
    case ($urandom_range(5))
      0: return 0;
      1: return 8;
      2: return 16;
      3: return 24;
      4: return 32;
      default: return $urandom_range(1, 31);
    endcase
  endfunction

  static function int unsigned random_priority();
    case ($urandom_range(9))
      0: return 0;
      1: return 65_535;
      2: return $urandom_range(65_535);
      default: return $urandom_range(20);
    endcase
  endfunction

  // Overlapping prefixes, ports exact or through range checkers, and fields
  // left open, so that many rules match one key
  static function rule_t random_rule();
    key_data_t   value;
    key_data_t   mask;
    match_bits_t full_value;
    match_bits_t full_mask;
    int unsigned length;
    int unsigned range_index;
    value = random_key();
    mask  = '0;
    if ($urandom_range(4) != 0) begin
      length = random_prefix_length();
      value.src_addr = ADDRESS_POOL[$urandom_range(3)] | 32'($urandom_range(255));
      mask.src_addr = prefix_mask(length);
    end
    if ($urandom_range(4) != 0) begin
      length = random_prefix_length();
      value.dst_addr = ADDRESS_POOL[$urandom_range(3)] ^ 32'h0101_0000;
      mask.dst_addr = prefix_mask(length);
    end
    if ($urandom_range(3) == 0) begin
      value.src_port = PORT_POOL[$urandom_range(3)];
      mask.src_port  = '1;
    end
    if ($urandom_range(3) == 0) begin
      value.dst_port = PORT_POOL[$urandom_range(3)];
      mask.dst_port  = '1;
    end
    if ($urandom_range(1)) begin
      value.protocol = $urandom_range(1) ? 8'd6 : 8'd17;
      mask.protocol  = '1;
    end
    if ($urandom_range(4) != 0) begin
      value.list = 8'($urandom_range(1, 2));
      mask.list  = '1;
    end
    if ($urandom_range(9) == 0) mask.dscp = '1;
    if ($urandom_range(9) == 0) mask.tcp_flags = 8'($urandom());
    if ($urandom_range(9) == 0) mask.fragment = 2'($urandom());
    full_value = {16'h0, value};
    full_mask  = {16'h0, mask};
    if ($urandom_range(2) == 0) begin
      range_index = $urandom_range(RANGE_COUNT - 1);
      full_mask[KEY_DATA_W+range_index] = 1'b1;
      full_value[KEY_DATA_W+range_index] = $urandom_range(4) != 0;
    end
    return masked_rule(full_value, full_mask, random_priority(), $urandom());
  endfunction

  // A key that the rule matches under the given rule set, where its range
  // checkers allow it
  static function key_bits_t key_for_rule(aks_acl_tb_rule_set rule_set, int unsigned entry);
    rule_t       rule;
    key_data_t   key;
    range_cfg_t  range;
    logic [15:0] port;
    rule = rule_set.rules[entry];
    key  = (random_key() & ~rule.mask[KEY_DATA_W-1:0]) | (rule.value[KEY_DATA_W-1:0] & rule.mask[KEY_DATA_W-1:0]);
    for (int range_index = 0; range_index < RANGE_COUNT; range_index++) begin
      if (!rule.mask[KEY_DATA_W+range_index]) continue;
      range = rule_set.ranges[range_index];
      if (rule.value[KEY_DATA_W+range_index]) begin
        if (!range.enable || range.low > range.high) continue;
        port = range.low + 16'($urandom_range(int'(range.high - range.low)));
      end else begin
        if (!range.enable || range.low == 0) continue;
        port = 16'($urandom_range(int'(range.low) - 1));
      end
      if (range.field == RANGE_DST_PORT) key.dst_port = port;
      else key.src_port = port;
    end
    return key;
  endfunction

  static function range_cfg_t random_range();
    range_cfg_t range;
    range.enable = $urandom_range(4) != 0;
    range.field = range_field_e'($urandom_range(1));
    range.low = 16'($urandom_range(0, 60_000));
    case ($urandom_range(4))
      0: range.high = range.low;
      1: range.high = range.low - 16'($urandom_range(1, 100));
      default: range.high = range.low + 16'($urandom_range(0, 5_000));
    endcase
    return range;
  endfunction

  // --------------------------------------------------------------------------
  // Random key stream
  // --------------------------------------------------------------------------
  static bit              random_stream_on;
  static longint unsigned random_keys_left;

  // Most keys come from a valid rule of the newest rule set, the rest are
  // near misses or random
  static task random_stream();
    aks_acl_tb_rule_set rule_set;
    key_bits_t          key;
    while (random_stream_on && random_keys_left > 0) begin
      while (feed.pending() < 12 && random_keys_left > 0) begin
        rule_set = scoreboard.latest();
        if (rule_set.valid_entries.size() > 0 && $urandom_range(9) < 8) begin
          key = key_for_rule(rule_set,
                             rule_set.valid_entries[$urandom_range(rule_set.valid_entries.size() - 1)]);
          if ($urandom_range(9) == 0) key[$urandom_range(KEY_DATA_W-1)] ^= 1'b1;
        end else begin
          key = random_key();
        end
        feed.push_key(key, random_length());
        random_keys_left--;
      end
      @(posedge clk);
    end
  endtask

  static task start_random_stream(longint unsigned keys);
    random_keys_left = keys;
    random_stream_on = 1;
    fork
      random_stream();
    join_none
  endtask

  // --------------------------------------------------------------------------
  // Random commands
  // --------------------------------------------------------------------------
  static function int unsigned random_valid_entry();
    aks_acl_tb_rule_set rule_set;
    rule_set = scoreboard.latest();
    if (rule_set.valid_entries.size() == 0) return $urandom_range(ENTRY_COUNT - 1);
    return rule_set.valid_entries[$urandom_range(rule_set.valid_entries.size() - 1)];
  endfunction

  // Entries are drawn from a window so that replaces and new entries mix
  static function int unsigned random_entry(int unsigned window);
    int unsigned entry;
    entry = $urandom_range(window - 1);
    if ($urandom_range(3) == 0) entry = ENTRY_COUNT - 1 - entry;
    return entry;
  endfunction

  static task random_command(int unsigned window);
    bit valid;
    case ($urandom_range(99)) inside
      [0 : 34]:  write_entry(random_entry(window), random_rule());
      [35 : 49]: clear_entry($urandom_range(4) == 0 ? random_entry(window) : random_valid_entry());
      [50 : 69]: read_counters($urandom_range(4) == 0 ? random_entry(window) : random_valid_entry(),
                               $urandom_range(1));
      [70 : 79]: write_range($urandom_range(RANGE_COUNT - 1), random_range());
      [80 : 84]: set_default($urandom());
      [85 : 89]: begin
        case ($urandom_range(2))
          0: push_command(command_word(4'($urandom_range(6, 15)), 16'($urandom())));
          1: push_command(command_word(OPC_WRITE_ENTRY, 16'($urandom_range(ENTRY_COUNT, 65_535))));
          default: push_command(command_word(OPC_WRITE_RANGE, 16'($urandom_range(16, 65_535))));
        endcase
      end
      [90 : 93]: set_update_wait($urandom_range(UPDATE_WAIT_MIN, UPDATE_WAIT_MAX));
      [94 : 96]: begin
        set_enable(0);
        repeat ($urandom_range(5, 80)) @(posedge clk);
        set_enable(1);
      end
      default: begin
        u_sink.hold = 1;
        repeat ($urandom_range(20, 300)) @(posedge clk);
        u_sink.hold = 0;
      end
    endcase
    if ($urandom_range(2) == 0) pop_status(valid);
    if ($urandom_range(9) == 0) pop_all();
  endtask

  // --------------------------------------------------------------------------
  // random_rules
  // --------------------------------------------------------------------------
  static task run_random_traffic(longint unsigned keys, int unsigned commands,
                                    int unsigned window);
    start_random_stream(keys);
    for (int command = 0; command < commands; command++) begin
      random_command(window);
      if ($urandom_range(3) != 0) repeat ($urandom_range(0, 120)) @(posedge clk);
    end
    while (random_keys_left > 0) @(posedge clk);
    random_stream_on = 0;
    pop_all();
    drain_keys();
  endtask

  static task load_random_rules(int unsigned count, int unsigned window);
    for (int range_index = 0; range_index < RANGE_COUNT; range_index++) write_range(range_index, random_range());
    pop_all();
    for (int rule = 0; rule < count; rule++) begin
      write_entry(random_entry(window), random_rule());
      if (rule % 8 == 7) pop_all();
    end
    pop_all();
  endtask

  static task test_random_rules();
    longint unsigned keys;
    int unsigned     commands;
    int unsigned     window;
    keys = 12_000;
    commands = 250;
    void'($value$plusargs("KEYS=%d", keys));
    void'($value$plusargs("COMMANDS=%d", commands));
    window = ENTRY_COUNT < 96 ? ENTRY_COUNT / 2 : 48;
    start_block();
    set_backpressure(75, 15);
    load_random_rules(window, window);
    run_random_traffic(keys, commands, window);
    tb_note($sformatf(
            "%0d keys, %0d hits, %0d commands accepted, %0d refused",
            scoreboard.keys_taken,
            scoreboard.hit_count,
            scoreboard.accepted(),
            scoreboard.refused
            ));
    end_of_test();
  endtask
