// ============================================================================
// aks_acl_test_directed.svh
// Directed tests of rules, priorities, ranges and defaults
// ============================================================================

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Pops every status, then sends keys that must all see the new rule set
  static task settle_and_send(key_bits_t keys[$], int unsigned repeats = 4);
    pop_all();
    foreach (keys[index]) send_keys(keys[index], repeats);
    drain_keys();
  endtask

  static function key_bits_t flow_key(int unsigned flow);
    return make_key(32'h0A00_0000 + flow, 32'hC0A8_0000 + 7 * flow, 16'(1000 + flow), 16'(80 + flow),
                    8'd6, 8'd1);
  endfunction

  // A key stream of the given flows in turn, refilled while the test runs
  static bit          background_on;
  static key_bits_t   background_keys [$];
  static int unsigned background_depth = 16;

  static task background_stream();
    int unsigned position;
    position = 0;
    while (background_on) begin
      while (feed.pending() < background_depth && background_keys.size() > 0) begin
        feed.push_key(background_keys[position%background_keys.size()], random_length());
        position++;
      end
      @(posedge clk);
    end
  endtask

  static task start_background(key_bits_t keys[$]);
    background_keys = keys;
    background_on = 1;
    fork
      background_stream();
    join_none
  endtask

  static task stop_background();
    background_on = 0;
    @(posedge clk);
    drain_keys();
  endtask

  // --------------------------------------------------------------------------
  // empty_table: misses, default action changes, commands on empty entries
  // --------------------------------------------------------------------------
  static task test_empty_table();
    key_bits_t keys[$];
    start_block();
    set_backpressure(85, 10);
    repeat (300) feed.push_key(random_key(), random_length());
    drain_keys();

    for (int flow = 0; flow < 8; flow++) keys.push_back(flow_key(flow));
    start_background(keys);
    set_default(32'hDEAD_0001);
    repeat (40) @(posedge clk);
    set_default(32'h0000_0002);
    pop_all();
    repeat (40) @(posedge clk);
    clear_entry(0);
    clear_entry(ENTRY_COUNT - 1);
    read_counters(5, 1);
    read_counters(7, 0);
    write_range(3, '{1'b1, RANGE_DST_PORT, 16'd0, 16'hFFFF});
    set_default(32'hFFFF_FFFF);
    stop_background();
    settle_and_send(keys);
    if (scoreboard.hit_count != 0) tb_error($sformatf("%0d hits in an empty table", scoreboard.hit_count));
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // all_match: every entry matches one key
  // --------------------------------------------------------------------------
  static task test_all_match();
    key_bits_t   key;
    key_bits_t   keys[$];
    rule_t       rule;
    int unsigned best;
    start_block();
    key = flow_key(3);
    keys.push_back(key);
    keys.push_back(flow_key(4));

    // Half match everything, half compare every key bit
    for (int unsigned entry = 0; entry < ENTRY_COUNT; entry++) begin
      if (entry % 2 == 0) rule = match_all_rule($urandom_range(100, 140), 32'h1000_0000 + entry);
      else rule = exact_rule(key, $urandom_range(100, 140), 32'h2000_0000 + entry);
      write_entry(entry, rule);
      if (entry % 8 == 7) pop_all();
    end
    settle_and_send(keys, 8);

    // Remove the winner again and again under traffic
    set_full_rate();
    start_background(keys);
    for (int round = 0; round < 24; round++) begin
      best = scoreboard.latest().classify(key, '0).entry;
      if ($urandom_range(3) == 0) begin
        write_entry(best, exact_rule(key, $urandom_range(120, 160), 32'h3000_0000 + best));
      end else begin
        clear_entry(best);
      end
      pop_all();
      repeat ($urandom_range(5, 30)) @(posedge clk);
    end
    stop_background();
    settle_and_send(keys);
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // equal_priority: ties inside a bank and across banks
  // --------------------------------------------------------------------------
  static task test_equal_priority();
    key_bits_t   key;
    key_bits_t   other;
    key_bits_t   keys[$];
    int unsigned tied[$];
    int unsigned late[$];
    start_block();
    set_backpressure(90, 5);
    key   = flow_key(11);
    other = flow_key(12);
    keys.push_back(key);
    keys.push_back(other);

    // Ties in bank 0, at the first bank boundary and in the last bank
    tied = '{9, 3, BANK_SIZE, BANK_SIZE - 1, 2 * BANK_SIZE + 5, ENTRY_COUNT - 1};
    foreach (tied[index]) write_entry(tied[index], exact_rule(key, 500, 32'hA000_0000 + tied[index]));
    settle_and_send(keys);

    // Banks 2 and 3 only, for the second key
    late = '{ENTRY_COUNT - 2, 2 * BANK_SIZE + 1, ENTRY_COUNT - 1 - BANK_SIZE};
    foreach (late[index]) write_entry(late[index], exact_rule(other, 77, 32'hB000_0000 + late[index]));
    settle_and_send(keys);

    // A better priority in the last bank beats every tie
    write_entry(ENTRY_COUNT - 3, exact_rule(key, 499, 32'hC000_0000));
    settle_and_send(keys);
    clear_entry(ENTRY_COUNT - 3);
    settle_and_send(keys);

    // Remove the tied winners one by one
    tied.sort();
    foreach (tied[index]) begin
      clear_entry(tied[index]);
      settle_and_send(keys);
    end
    late.sort();
    foreach (late[index]) begin
      clear_entry(late[index]);
      settle_and_send(keys);
    end
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // priority_extremes: priorities 0 and 65,535
  // --------------------------------------------------------------------------
  static task test_priority_extremes();
    key_bits_t key;
    key_bits_t lone;
    key_bits_t keys[$];
    start_block();
    set_backpressure(90, 5);
    key  = flow_key(21);
    lone = flow_key(22);
    keys = '{key, lone};

    write_entry(0, exact_rule(key, 65_535, 32'h0000_FFFF));
    write_entry(ENTRY_COUNT - 1, exact_rule(key, 0, 32'h0000_0000));
    write_entry(BANK_SIZE + 1, exact_rule(lone, 65_535, 32'h1111_FFFF));
    settle_and_send(keys);

    clear_entry(ENTRY_COUNT - 1);
    settle_and_send(keys);
    write_entry(5, exact_rule(key, 65_535, 32'h0005_FFFF));
    write_entry(6, exact_rule(key, 65_534, 32'h0006_FFFE));
    settle_and_send(keys);
    write_entry(ENTRY_COUNT - 2, exact_rule(key, 0, 32'h00FF_0000));
    write_entry(ENTRY_COUNT - 3, match_all_rule(0, 32'h00FF_0001));
    settle_and_send(keys);
    write_entry(1, match_all_rule(65_535, 32'h0001_0001));
    clear_entry(ENTRY_COUNT - 3);
    clear_entry(ENTRY_COUNT - 2);
    clear_entry(6);
    settle_and_send(keys);
    repeat (200) feed.push_key(random_key(), random_length());
    drain_keys();
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // entry_bounds: entries 0 and ENTRY_COUNT - 1, indexes just past the end
  // --------------------------------------------------------------------------
  static task test_entry_bounds();
    key_bits_t first;
    key_bits_t last;
    key_bits_t keys[$];
    start_block();
    set_backpressure(90, 5);
    first = flow_key(31);
    last  = flow_key(32);
    keys  = '{first, last};

    write_entry(0, exact_rule(first, 40, 32'h0000_0A00));
    write_entry(ENTRY_COUNT - 1, exact_rule(last, 40, 32'h0000_0A01));
    settle_and_send(keys, 10);
    read_counters(0, 0);
    read_counters(ENTRY_COUNT - 1, 1);
    settle_and_send(keys, 3);

    // Indexes past the end must not land on entry 0 or the last entry
    write_entry(ENTRY_COUNT, exact_rule(first, 0, 32'hBAD0_0000));
    write_entry(ENTRY_COUNT + 1, exact_rule(last, 0, 32'hBAD0_0001));
    write_entry(2 * ENTRY_COUNT - 1, exact_rule(last, 0, 32'hBAD0_0002));
    write_entry(16'hFFFF, exact_rule(first, 0, 32'hBAD0_0003));
    clear_entry(ENTRY_COUNT);
    clear_entry(2 * ENTRY_COUNT - 1);
    read_counters(ENTRY_COUNT, 1);
    settle_and_send(keys, 6);

    write_entry(0, exact_rule(first, 41, 32'h0000_0B00));
    write_entry(ENTRY_COUNT - 1, exact_rule(first, 39, 32'h0000_0B01));
    settle_and_send(keys, 6);
    clear_entry(ENTRY_COUNT - 1);
    settle_and_send(keys, 6);
    clear_entry(0);
    settle_and_send(keys, 6);
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // range_change: range checkers rewritten under traffic
  // --------------------------------------------------------------------------
  static function match_bits_t range_bit(int unsigned range_index);
    return match_bits_t'(1) << (KEY_DATA_W + range_index);
  endfunction

  // Ports near the bounds of the checkers in use, so that every edge is hit
  static function key_bits_t range_key(range_cfg_t ranges[RANGE_COUNT], logic [7:0] list);
    key_data_t   key;
    range_cfg_t  range;
    logic [15:0] port;
    key = random_key();
    key.list = list;
    key.protocol = 8'd17;
    range = ranges[$urandom_range(RANGE_COUNT - 1)];
    case ($urandom_range(5))
      0: port = range.low - 1;
      1: port = range.low;
      2: port = range.high;
      3: port = range.high + 1;
      4: port = range.low + 16'($urandom_range(32));
      default: port = 16'($urandom());
    endcase
    if ($urandom_range(1)) key.dst_port = port;
    else key.src_port = port;
    return key;
  endfunction

  static range_cfg_t ranges[RANGE_COUNT];
  static bit         range_stream_on;

  static task range_stream();
    while (range_stream_on) begin
      if (feed.pending() < 16) feed.push_key(range_key(ranges, 8'd9), random_length());
      @(posedge clk);
    end
  endtask

  static task test_range_change();
    match_bits_t value;
    match_bits_t mask;
    start_block();
    set_backpressure(90, 10);

    foreach (ranges[range_index]) begin
      ranges[range_index].enable = range_index % 4 != 3;
      ranges[range_index].field = range_field_e'(range_index % 2);
      ranges[range_index].low = 16'(1000 * range_index + 10);
      ranges[range_index].high = 16'(1000 * range_index + 200);
      write_range(range_index, ranges[range_index]);
    end
    ranges[7].low  = 16'd0;
    ranges[7].high = 16'd0;
    write_range(7, ranges[7]);
    ranges[15].low  = 16'hFF00;
    ranges[15].high = 16'hFFFF;
    write_range(15, ranges[15]);
    pop_all();

    // Rules on one range_index each, inside and outside, and on two at once
    mask = '0;
    mask[127:120] = '1;
    value = '0;
    value[127:120] = 8'd9;
    for (int range_index = 0; range_index < RANGE_COUNT; range_index++) begin
      write_entry(2 * range_index, masked_rule(value | range_bit(range_index), mask | range_bit(range_index),
                                           10 + range_index, 32'h5200_0000 + range_index));
      write_entry(2 * range_index + 1, masked_rule(value, mask | range_bit(range_index), 40 + range_index,
                                               32'h5300_0000 + range_index));
      if (range_index % 4 == 3) pop_all();
    end
    write_entry(ENTRY_COUNT - 1, masked_rule(value | range_bit(2) | range_bit(3),
                                             mask | range_bit(2) | range_bit(3), 1, 32'h5400_0000));
    pop_all();

    // Keys near every bound while the checkers change
    range_stream_on = 1;
    fork
      range_stream();
    join_none
    for (int change = 0; change < 60; change++) begin
      int unsigned range_index;
      range_index = $urandom_range(RANGE_COUNT - 1);
      case ($urandom_range(5))
        0: ranges[range_index].enable = !ranges[range_index].enable;
        1: ranges[range_index].field = range_field_e'(!ranges[range_index].field);
        2: ranges[range_index].low = ranges[range_index].low + 16'($urandom_range(1, 5));
        3: ranges[range_index].high = ranges[range_index].high - 16'($urandom_range(1, 5));
        4: begin
          ranges[range_index].low  = 16'($urandom());
          ranges[range_index].high = ranges[range_index].low - 1;
        end
        default: begin
          ranges[range_index].low  = 16'($urandom_range(0, 30_000));
          ranges[range_index].high = ranges[range_index].low + 16'($urandom_range(0, 3_000));
        end
      endcase
      write_range(range_index, ranges[range_index]);
      if (change % 4 == 3) pop_all();
      repeat ($urandom_range(0, 40)) @(posedge clk);
    end
    range_stream_on = 0;
    pop_all();
    drain_keys();
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // replace_hot_entry: replace and clear the entry a full-rate flow is hitting
  // --------------------------------------------------------------------------
  static task test_replace_hot_entry();
    key_bits_t   hot;
    key_bits_t   cool;
    key_bits_t   keys[$];
    int unsigned waits[4] = '{1, 2, 16, 32};
    int unsigned entry;
    int unsigned neighbour;
    start_block();
    set_full_rate();
    hot  = flow_key(41);
    cool = flow_key(42);
    entry = BANK_SIZE + 7;
    neighbour = ENTRY_COUNT - 5;
    write_entry(entry, exact_rule(hot, 10, 32'h4100_0000));
    write_entry(neighbour, exact_rule(cool, 10, 32'h4200_0000));
    write_entry(3, match_all_rule(200, 32'h4300_0000));
    pop_all();

    keys = '{hot, hot, hot, cool, hot, hot};
    start_background(keys);
    for (int round = 0; round < 32; round++) begin
      set_update_wait(waits[round%4]);
      case (round % 4)
        0: write_entry(entry, exact_rule(hot, 10, 32'h4100_0000 + round));
        1: begin
          write_entry(entry, exact_rule(cool, 5, 32'h4400_0000 + round));
          write_entry(entry, exact_rule(hot, 11, 32'h4500_0000 + round));
        end
        2: begin
          clear_entry(entry);
          write_entry(entry, exact_rule(hot, 9, 32'h4600_0000 + round));
        end
        default: begin
          clear_entry(entry);
          read_counters(entry, 1);
          write_entry(entry, exact_rule(hot, 12, 32'h4700_0000 + round));
          read_counters(neighbour, round % 8 == 3);
        end
      endcase
      pop_all();
      repeat ($urandom_range(10, 60)) @(posedge clk);
    end
    stop_background();
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // default_behind_write: SET_DEFAULT queued behind a WRITE_ENTRY
  // --------------------------------------------------------------------------
  static task test_default_behind_write();
    key_bits_t   flow;
    key_bits_t   stray;
    key_bits_t   keys[$];
    int unsigned entry;
    start_block();
    set_full_rate();
    flow  = flow_key(51);
    stray = flow_key(52);
    entry = 2 * BANK_SIZE + 3;
    set_default(32'h0000_0D00);
    pop_all();

    keys = '{flow, flow, flow, stray};
    start_background(keys);
    for (int round = 0; round < 24; round++) begin
      set_update_wait(1 + 31 * (round % 2));
      // Rule first, then the default, pushed back to back
      write_entry(entry, exact_rule(flow, 10, 32'h0000_0A00 + round));
      set_default(32'h0000_0D01 + round);
      pop_all();
      repeat ($urandom_range(5, 40)) @(posedge clk);
      // Default first, then the rule removed
      set_default(32'h0000_0E00 + round);
      clear_entry(entry);
      pop_all();
      repeat ($urandom_range(5, 40)) @(posedge clk);
    end
    stop_background();
    end_of_test();
  endtask
