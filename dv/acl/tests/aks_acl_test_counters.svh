// ============================================================================
// aks_acl_test_counters.svh
// Counter reads placed at known points among hits
// ============================================================================

  // --------------------------------------------------------------------------
  // Key and result log
  // --------------------------------------------------------------------------
  static bit              port_log_on;
  static int unsigned     tag_taken_at[longint unsigned];
  static longint unsigned cycle_of_tag[int unsigned];
  static result_t         result_of_tag[int unsigned];

  static task port_log();
    key_user_t user;
    result_t   result;
    while (port_log_on) begin
      @(posedge clk);
      if (key_tvalid === 1'b1 && key_tready === 1'b1) begin
        user = key_tuser;
        tag_taken_at[cycle] = user.tag;
        cycle_of_tag[user.tag] = cycle;
      end
      if (res_tvalid === 1'b1 && res_tready === 1'b1) begin
        result = res_tdata;
        result_of_tag[result.tag] = result;
      end
    end
  endtask

  static function void clear_port_log();
    tag_taken_at.delete();
    cycle_of_tag.delete();
    result_of_tag.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Filler flow
  // --------------------------------------------------------------------------
  static bit        filler_on;
  static key_bits_t filler_key;

  // Refill one key at a time, at the falling edge and only into an empty
  // feed. The source never runs dry, and a pattern queued after a COMMAND
  // write waits behind at most the key already on the bus.
  static task filler_stream();
    while (filler_on) begin
      @(negedge clk);
      if (filler_on && feed.pending() == 0) feed.push_key(filler_key, random_length());
    end
  endtask

  static task start_filler(key_bits_t key);
    filler_key  = key;
    filler_on   = 1;
    port_log_on = 1;
    fork
      filler_stream();
      port_log();
    join_none
  endtask

  static task stop_filler();
    filler_on = 0;
    @(posedge clk);
    drain_keys();
    port_log_on = 0;
  endtask

  // --------------------------------------------------------------------------
  // Scripted patterns
  // --------------------------------------------------------------------------
  // A pattern is a string of E (the counted flow), F (the other flow) and
  // '.' (a hole). The tag of each key is kept for the placement check.
  static int unsigned pattern_tags[$];
  static int unsigned placements_checked;

  static task push_pattern(string pattern, key_bits_t counted, key_bits_t other);
    for (int position = 0; position < pattern.len(); position++) begin
      case (pattern[position])
        "E": begin
          pattern_tags.push_back(feed.next_tag);
          feed.push_key(counted, random_length());
        end
        "F": begin
          pattern_tags.push_back(feed.next_tag);
          feed.push_key(other, random_length());
        end
        default: feed.push_hole();
      endcase
    end
  endtask

  static function int find_hole(string pattern);
    for (int position = 0; position < pattern.len(); position++) begin
      if (pattern[position] == ".") return position;
    end
    return -1;
  endfunction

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

  // --------------------------------------------------------------------------
  // Placement check
  // --------------------------------------------------------------------------
  static function string slot_text(int position, int hole);
    int distance;
    distance = position < hole ? hole - position : position - hole;
    return $sformatf(
        "%0d slot%s %s the gap",
        distance,
        distance == 1 ? "" : "s",
        position < hole ? "before" : "after"
    );
  endfunction

  // A command issues in the first cycle without a key handshake. The check
  // passes only if a key was taken in every cycle from the COMMAND write up
  // to the hole, the pattern's keys sit in consecutive cycles around that
  // one free cycle, and each of them hit the entry of its own flow.
  static function void check_placement(string pattern, int unsigned entry, int unsigned other_entry,
                                       longint unsigned write_cycle);
    string           name;
    int              hole;
    int unsigned     key;
    int unsigned     tag;
    int unsigned     wanted_entry;
    longint unsigned first;
    longint unsigned gap;
    longint unsigned taken;
    string           where;
    string           seen;
    result_t         result;

    name = $sformatf("READ_COUNTERS in the hole of \"%s\"", pattern);
    hole = find_hole(pattern);
    if (hole < 0 || pattern_tags.size() != pattern.len() - 1) begin
      tb_error($sformatf(
               "%s: %0d keys queued for a pattern with one hole", name, pattern_tags.size()));
      return;
    end

    // Slot of the first key fixes the slots of the rest
    if (!cycle_of_tag.exists(pattern_tags[0])) begin
      tb_error($sformatf("%s: its first key was never taken", name));
      return;
    end
    first = cycle_of_tag[pattern_tags[0]] - (hole == 0 ? 1 : 0);
    gap   = first + hole;

    // Keys in consecutive slots, each on its flow's entry
    key   = 0;
    for (int position = 0; position < pattern.len(); position++) begin
      if (position == hole) continue;
      tag = pattern_tags[key];
      key++;
      where = slot_text(position, hole);
      taken = cycle_of_tag.exists(tag) ? cycle_of_tag[tag] : 0;
      if (taken != first + position) begin
        tb_error($sformatf(
                 "%s: the key %s (tag 0x%04h) was taken at cycle %0d, expected %0d",
                 name,
                 where,
                 tag,
                 taken,
                 first + position
                 ));
        return;
      end
      if (!result_of_tag.exists(tag)) begin
        tb_error($sformatf("%s: no result for the key of tag 0x%04h", name, tag));
        return;
      end
      result = result_of_tag[tag];
      seen = result_text(result);
      wanted_entry = pattern[position] == "E" ? entry : other_entry;
      if (!result.hit || result.entry != wanted_entry) begin
        tb_error(
            $sformatf(
            "%s: the key %s gave %s, expected a hit on entry %0d", name, where, seen, wanted_entry
            ));
        return;
      end
    end

    // No earlier free cycle for the command
    if (gap < write_cycle + 2) begin
      tb_error($sformatf(
               "%s: the gap at cycle %0d came before the COMMAND write at %0d took effect",
               name,
               gap,
               write_cycle
               ));
      return;
    end
    for (longint unsigned slot = write_cycle + 1; slot < gap; slot++) begin
      if (!tag_taken_at.exists(slot)) begin
        tb_error($sformatf(
                 "%s: no key was taken at cycle %0d, between the COMMAND write at %0d and the gap at %0d",
                 name,
                 slot,
                 write_cycle,
                 gap
                 ));
        return;
      end
    end
    if (tag_taken_at.exists(gap)) begin
      tb_error($sformatf("%s: a key was taken at cycle %0d, in the gap", name, gap));
      return;
    end
    placements_checked++;
  endfunction

  // --------------------------------------------------------------------------
  // Counter read in a hole
  // --------------------------------------------------------------------------
  // Pushes READ_COUNTERS, then queues the whole pattern at once so that no
  // filler key gets between its keys and the hole. With UPDATE_WAIT at 32 the
  // command is still waiting when the hole comes and takes it as its bubble.
  // The payload must count exactly the hits ahead of the hole.
  // counted_since_reset holds the hits of the entry since its last reset.
  static task read_in_hole(int unsigned entry, int unsigned other_entry, bit clear, string pattern,
                           key_bits_t counted, key_bits_t other,
                           ref longint unsigned counted_since_reset);
    int unsigned     version;
    int unsigned     last_tag;
    longint unsigned expected;
    longint unsigned holes;
    longint unsigned write_cycle;
    longint unsigned start;
    longint unsigned packets;
    expected = counted_since_reset + count_before_hole(pattern);
    if (clear) counted_since_reset = count_all(pattern) - count_before_hole(pattern);
    else counted_since_reset += count_all(pattern);

    clear_port_log();
    pattern_tags.delete();
    holes = feed.holes_taken;
    read_counters(entry, clear, 0);
    version = last_version;
    write_cycle = scoreboard.commands[version-1].write_cycle;
    push_pattern(pattern, counted, other);
    pop_all();

    // Results of the keys behind the hole
    last_tag = pattern_tags[pattern_tags.size()-1];
    start = cycle;
    while (!result_of_tag.exists(last_tag) && cycle - start < 200) @(posedge clk);

    if (feed.holes_taken == holes || feed.last_hole_cycle + 2 > write_cycle + UPDATE_WAIT_MAX) begin
      tb_error($sformatf(
               "the hole of \"%s\" was not taken within the wait of its command, so the test is void",
               pattern
               ));
      return;
    end
    check_placement(pattern, entry, other_entry, write_cycle);
    if (!scoreboard.commands[version-1].body_seen) return;
    packets = scoreboard.payload_packets(version);
    if (packets != expected) begin
      tb_error($sformatf(
               "READ_COUNTERS%s of entry %0d in the hole of \"%s\" returned %0d packets, expected %0d",
               clear ? " with CLEAR" : "",
               entry,
               pattern,
               packets,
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
    int unsigned     other_entry;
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
    other_entry = 1;
    write_entry(entry, exact_rule(counted, 20, 32'h6100_0000));
    write_entry(other_entry, exact_rule(other, 20, 32'h6200_0000));
    pop_all();
    since_reset = 0;
    placements_checked = 0;
    start_filler(other);

    for (int pass = 0; pass < 2; pass++) begin
      for (int offset = 0; offset <= RUN; offset++) begin
        pattern = "";
        for (int position = 0; position < RUN; position++) begin
          if (position == offset) pattern = {pattern, "."};
          pattern = {pattern, "E"};
        end
        if (offset == RUN) pattern = {pattern, "."};
        read_in_hole(entry, other_entry, pass == 0, pattern, counted, other, since_reset);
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
    tb_note($sformatf("%0d counter reads placed in their holes", placements_checked));
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // counter_spacing: hits one to four slots apart among another flow
  // --------------------------------------------------------------------------
  static task test_counter_spacing();
    key_bits_t       counted;
    key_bits_t       other;
    int unsigned     entry;
    int unsigned     other_entry;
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
    other_entry = ENTRY_COUNT / 2 + 4;
    write_entry(entry, exact_rule(counted, 30, 32'h7100_0000));
    write_entry(other_entry, exact_rule(other, 30, 32'h7200_0000));
    pop_all();
    since_reset = 0;
    placements_checked = 0;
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
        read_in_hole(entry, other_entry, (hole + spacing) % 3 != 0, with_hole, counted, other,
                     since_reset);
      end
    end
    stop_filler();
    tb_note($sformatf("%0d counter reads placed in their holes", placements_checked));
    end_of_test();
  endtask
