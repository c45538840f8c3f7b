// ============================================================================
// aks_acl_test_counters.svh
// Counter reads placed at known points among hits
// ============================================================================

  // --------------------------------------------------------------------------
  // Filler flow and scripted patterns
  // --------------------------------------------------------------------------
  static bit        filler_on;
  static key_bits_t filler_key;

  static task filler_stream();
    while (filler_on) begin
      while (feed.pending() < 8) feed.push_key(filler_key, random_length());
      @(posedge clk);
    end
  endtask

  static task start_filler(key_bits_t key);
    filler_key = key;
    filler_on  = 1;
    fork
      filler_stream();
    join_none
  endtask

  static task stop_filler();
    filler_on = 0;
    @(posedge clk);
    drain_keys();
  endtask

  // A pattern is a string of E (the counted flow), F (the filler flow) and
  // '.' (a hole). With UPDATE_WAIT at 32, a command pushed just before the
  // pattern is pending when the hole comes, and takes the hole as its bubble.
  static task push_pattern(string pattern, key_bits_t counted, key_bits_t other);
    for (int position = 0; position < pattern.len(); position++) begin
      case (pattern[position])
        "E": feed.push_key(counted, random_length());
        "F": feed.push_key(other, random_length());
        default: feed.push_hole();
      endcase
    end
  endtask

  static function int unsigned count_before_hole(string pattern);
    int unsigned count;
    count = 0;
    for (int position = 0; position < pattern.len(); position++) begin
      if (pattern[position] == ".") return count;
      if (pattern[position] == "E") count++;
    end
    return count;
  endfunction

  static function int unsigned count_all(string pattern);
    int unsigned count;
    count = 0;
    for (int position = 0; position < pattern.len(); position++) begin
      if (pattern[position] == "E") count++;
    end
    return count;
  endfunction

  // Queues the pattern up to its hole, pushes READ_COUNTERS, then queues
  // the hole and the rest, and checks that the payload counts exactly the
  // hits ahead of the hole. counted_since_reset holds the hits of the entry
  // since its last reset, as queued. The hole must come while the command
  // waits, or the command may be forced into another slot.
  static task read_in_hole(int unsigned entry, bit clear, string pattern, key_bits_t counted,
                              key_bits_t other, ref longint unsigned counted_since_reset);
    int unsigned     version;
    int              hole;
    longint unsigned expected;
    longint unsigned holes;
    hole = pattern.len();
    for (int position = 0; position < pattern.len(); position++) begin
      if (pattern[position] == "." && hole == pattern.len()) hole = position;
    end
    expected = counted_since_reset + count_before_hole(pattern);
    if (clear) counted_since_reset = count_all(pattern) - count_before_hole(pattern);
    else counted_since_reset += count_all(pattern);

    while (feed.pending() > 8) @(posedge clk);
    push_pattern(pattern.substr(0, hole - 1), counted, other);
    while (feed.pending() > 8) @(posedge clk);
    holes = feed.holes_taken;
    read_counters(entry, clear, 0);
    version = last_version;
    repeat (4) @(posedge clk);
    push_pattern(pattern.substr(hole, pattern.len() - 1), counted, other);
    pop_all();
    if (feed.holes_taken == holes ||
        feed.last_hole_cycle + 2 > scoreboard.commands[version-1].write_cycle + UPDATE_WAIT_MAX) begin
      tb_error($sformatf(
               "the hole of \"%s\" was not taken within the wait of its command, so the test is void",
               pattern
               ));
      return;
    end
    if (!scoreboard.commands[version-1].body_seen) return;
    if (scoreboard.payload_packets(version) != expected) begin
      tb_error($sformatf(
               "READ_COUNTERS%s of entry %0d in the hole of \"%s\" returned %0d packets, expected %0d",
               clear ? " with CLEAR" : "",
               entry,
               pattern,
               scoreboard.payload_packets(version),
               expected
               ));
    end
  endtask

  // --------------------------------------------------------------------------
  // read_clear_offsets: a counter read at every offset of a run of hits
  // --------------------------------------------------------------------------
  static task test_read_clear_offsets();
    key_bits_t       counted;
    key_bits_t       other;
    int unsigned     entry;
    longint unsigned since_reset;
    string           pattern;
    localparam int unsigned RUN = 6;
    start_block();
    set_full_rate();
    u_host.response_delay_max = 0;
    set_update_wait(32);
    counted = flow_key(61);
    other = flow_key(62);
    entry = 2 * BANK_SIZE - 1;
    write_entry(entry, exact_rule(counted, 20, 32'h6100_0000));
    write_entry(1, exact_rule(other, 20, 32'h6200_0000));
    pop_all();
    since_reset = 0;
    start_filler(other);

    for (int pass = 0; pass < 2; pass++) begin
      for (int offset = 0; offset <= RUN; offset++) begin
        pattern = "";
        for (int position = 0; position < RUN; position++) begin
          if (position == offset) pattern = {pattern, "."};
          pattern = {pattern, "E"};
        end
        if (offset == RUN) pattern = {pattern, "."};
        read_in_hole(entry, pass == 0, pattern, counted, other, since_reset);
        repeat (8) @(posedge clk);
      end
    end

    // Forced issue inside a run, counted by conservation alone
    set_update_wait(1);
    for (int round = 0; round < 8; round++) begin
      read_counters(entry, 1);
      push_pattern("EEEEEEEE", counted, other);
      pop_all();
    end
    stop_filler();
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // counter_spacing: hits one to four slots apart among another flow
  // --------------------------------------------------------------------------
  static task test_counter_spacing();
    key_bits_t       counted;
    key_bits_t       other;
    int unsigned     entry;
    longint unsigned since_reset;
    string           pattern;
    string           with_hole;
    int unsigned     hole;
    start_block();
    set_full_rate();
    u_host.response_delay_max = 0;
    set_update_wait(32);
    counted = flow_key(71);
    other = flow_key(72);
    entry = ENTRY_COUNT / 2 + 3;
    write_entry(entry, exact_rule(counted, 30, 32'h7100_0000));
    write_entry(ENTRY_COUNT / 2 + 4, exact_rule(other, 30, 32'h7200_0000));
    pop_all();
    since_reset = 0;
    start_filler(other);

    for (int spacing = 1; spacing <= 4; spacing++) begin
      pattern = "";
      repeat (6) begin
        pattern = {pattern, "E"};
        repeat (spacing - 1) pattern = {pattern, "F"};
      end

      // Hits alone, then a read at every slot of the pattern
      push_pattern(pattern, counted, other);
      since_reset += count_all(pattern);
      for (hole = 0; hole <= pattern.len(); hole++) begin
        with_hole = {pattern.substr(0, hole - 1), ".", pattern.substr(hole, pattern.len() - 1)};
        if (hole == 0) with_hole = {".", pattern};
        read_in_hole(entry, (hole + spacing) % 3 != 0, with_hole, counted, other, since_reset);
      end
    end
    stop_filler();
    end_of_test();
  endtask
