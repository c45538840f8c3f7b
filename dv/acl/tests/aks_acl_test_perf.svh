// ============================================================================
// aks_acl_test_perf.svh
// Throughput, latency and command latency against their targets
// ============================================================================

  // --------------------------------------------------------------------------
  // Flows and the measured stream
  // --------------------------------------------------------------------------
  static key_bits_t       perf_flows      [$];
  static longint unsigned perf_keys_left;

  // Flows spread over the table, a few missing, a catch-all at low priority
  static task load_perf_rules();
    for (int flow = 0; flow < FLOW_COUNT; flow++) begin
      perf_flows.push_back(flow_key(200 + flow));
      if (flow % 8 != 7) begin
        write_entry((flow * ENTRY_COUNT / FLOW_COUNT + flow) % ENTRY_COUNT,
                    exact_rule(perf_flows[flow], flow % 5, 32'hE000_0000 + flow));
      end
      if (flow % 8 == 3) pop_all();
    end
    write_entry(ENTRY_COUNT - 1, masked_rule({16'h0, 8'd1, 120'h0}, {16'h0, 8'hFF, 120'h0}, 900,
                                             32'hE0FF_0000));
    pop_all();
  endtask

  static task perf_stream();
    while (perf_stream_on && perf_keys_left > 0) begin
      while (feed.pending() < 32 && perf_keys_left > 0) begin
        feed.push_key(perf_flows[$urandom_range(perf_flows.size() - 1)], random_length());
        perf_keys_left--;
      end
      @(posedge clk);
    end
  endtask

  static task start_perf_stream(longint unsigned keys);
    perf_keys_left = keys;
    perf_keys_seen = 0;
    perf_stream_on = 1;
    fork
      perf_stream();
    join_none
  endtask

  static task wait_perf_stream(longint unsigned keys);
    while (perf_keys_seen < keys) @(posedge clk);
    #1;
    perf_stream_on = 0;
  endtask

  static function real perf_rate();
    return real'(perf_keys_seen) / real'(perf_last_cycle - perf_first_cycle + 1);
  endfunction

  static function longint unsigned perf_key_count();
    longint unsigned keys;
    keys = 100_000;
    void'($value$plusargs("KEYS=%d", keys));
    return keys;
  endfunction

  // --------------------------------------------------------------------------
  // throughput: no commands, result stream always ready
  // --------------------------------------------------------------------------
  static task test_throughput();
    longint unsigned keys;
    real             rate;
    keys = perf_key_count();
    start_block();
    load_perf_rules();
    set_full_rate();
    u_source.record_accepted = 0;
    u_sink.record_received = 0;
    start_perf_stream(keys);
    wait_perf_stream(keys);
    rate = perf_rate();
    $display("FIGURE throughput_%0d=%0.4f", ENTRY_COUNT, rate);
    tb_note($sformatf(
            "%0d keys in %0d cycles, ENTRY_COUNT %0d",
            perf_keys_seen,
            perf_last_cycle - perf_first_cycle + 1,
            ENTRY_COUNT
            ));
    if (rate < THROUGHPUT_TARGET) begin
      tb_error($sformatf(
               "throughput %0.4f keys per cycle, target %0.2f", rate, THROUGHPUT_TARGET));
    end
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // throughput_commands: a WRITE_ENTRY every 400 cycles, a READ_COUNTERS
  // every 1,000
  // --------------------------------------------------------------------------
  static task test_throughput_commands();
    longint unsigned keys;
    longint unsigned start;
    longint unsigned next_write;
    longint unsigned next_read;
    int unsigned     writes;
    int unsigned     reads;
    int unsigned     flow;
    longint unsigned lost;
    real             rate;
    keys = perf_key_count();
    start_block();
    load_perf_rules();
    set_full_rate();
    u_source.record_accepted = 0;
    u_sink.record_received = 0;
    start_perf_stream(keys);
    while (perf_keys_seen == 0) @(posedge clk);
    start = cycle;
    next_write = start + 400;
    next_read = start + 1_000;
    writes = 0;
    reads = 0;

    // Each WRITE_ENTRY replaces a flow's rule; its staging is written ahead
    flow = 0;
    stage_rule(exact_rule(perf_flows[flow], flow % 5, 32'hE100_0000));
    while (perf_keys_seen < keys) begin
      if (cycle >= next_write) begin
        push_command(command_word(OPC_WRITE_ENTRY,
                                  CMD_INDEX_W'((flow * ENTRY_COUNT / FLOW_COUNT + flow) % ENTRY_COUNT)));
        writes++;
        next_write += 400;
        flow = (flow + 1) % FLOW_COUNT;
        if (flow % 8 == 7) flow = (flow + 1) % FLOW_COUNT;
        pop_all();
        stage_rule(exact_rule(perf_flows[flow], flow % 5, 32'hE100_0000 + writes));
      end else if (cycle >= next_read) begin
        read_counters($urandom_range(ENTRY_COUNT - 1), $urandom_range(1));
        reads++;
        next_read += 1_000;
        pop_all();
      end else begin
        @(posedge clk);
      end
    end
    wait_perf_stream(keys);
    rate = perf_rate();
    $display("FIGURE throughput_commands=%0.4f", rate);
    tb_note($sformatf(
            "%0d keys in %0d cycles with %0d WRITE_ENTRY and %0d READ_COUNTERS",
            perf_keys_seen,
            perf_last_cycle - perf_first_cycle + 1,
            writes,
            reads
            ));
    if (rate < THROUGHPUT_COMMANDS_TARGET) begin
      tb_error($sformatf(
               "throughput with commands %0.4f keys per cycle, target %0.2f",
               rate,
               THROUGHPUT_COMMANDS_TARGET
               ));
    end

    // Each command takes exactly one cycle from the key stream; the last may
    // issue after the last measured key
    lost = perf_last_cycle - perf_first_cycle + 1 - perf_keys_seen;
    if (lost > writes + reads || lost + 1 < writes + reads) begin
      tb_error($sformatf(
               "%0d cycles without a key for %0d commands", lost, writes + reads));
    end
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // latency: key handshake to result valid, result stream ready, no bubble
  // --------------------------------------------------------------------------
  static task test_latency();
    int unsigned expected;
    expected = tree_stages(ENTRY_COUNT) + 5;
    start_block();
    load_perf_rules();
    set_full_rate();
    repeat (20) @(posedge clk);
    scoreboard.clear_latency();

    // Lone keys, then a full-rate stream
    for (int key = 0; key < 40; key++) begin
      feed.push_key(perf_flows[key%FLOW_COUNT], random_length());
      drain_keys();
      repeat ($urandom_range(0, 5)) @(posedge clk);
    end
    start_perf_stream(2_000);
    wait_perf_stream(2_000);
    drain_keys();
    $display("FIGURE latency_%0d=%0d", ENTRY_COUNT, scoreboard.latency_max);
    tb_note($sformatf(
            "latency from %0d to %0d cycles over %0d keys",
            scoreboard.latency_min,
            scoreboard.latency_max,
            scoreboard.results_checked
            ));
    if (scoreboard.latency_max > LATENCY_TARGET) begin
      tb_error($sformatf(
               "latency %0d cycles, target %0d", scoreboard.latency_max, LATENCY_TARGET));
    end
    if (scoreboard.latency_max != expected || scoreboard.latency_min != expected) begin
      tb_error($sformatf(
               "latency from %0d to %0d cycles, the specification gives %0d at ENTRY_COUNT %0d",
               scoreboard.latency_min,
               scoreboard.latency_max,
               expected,
               ENTRY_COUNT
               ));
    end
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // command_latency: bursts of four under a full-rate key stream
  // --------------------------------------------------------------------------
  // The status push is seen through CMD_LEVEL, read back to back; each
  // figure runs to the R handshake of the first read that shows the status,
  // so it is at most one read longer than the true latency.
  static bit poll_on;

  static task poll_levels();
    logic [31:0] data;
    while (poll_on) reg_read(REG_CMD_LEVEL, data);
  endtask

  static task test_command_latency();
    int unsigned     first;
    longint unsigned latency;
    longint unsigned worst;
    int unsigned     worst_wait;
    int unsigned     entries[4];
    start_block();
    load_perf_rules();
    set_full_rate();
    u_host.response_delay_max = 0;
    start_perf_stream(64'hFFFF_FFFF);
    worst = 0;
    worst_wait = 0;
    for (int wait_cycles = UPDATE_WAIT_MIN; wait_cycles <= UPDATE_WAIT_MAX; wait_cycles++) begin
      set_update_wait(wait_cycles);
      for (int burst = 0; burst < 2; burst++) begin
        foreach (entries[index]) entries[index] = (index * ENTRY_COUNT / 4 + burst + 1) % ENTRY_COUNT;
        stage_rule(exact_rule(perf_flows[burst], 3, 32'hE200_0000 + wait_cycles));
        repeat ($urandom_range(0, 20)) @(posedge clk);
        poll_on = 1;
        fork
          poll_levels();
        join_none
        first = scoreboard.accepted() + 1;
        stall_cycles_seen = 0;
        stall_count_on = 1;
        push_command(command_word(OPC_WRITE_ENTRY, CMD_INDEX_W'(entries[0])), 0);
        push_command(command_word(OPC_READ_COUNTERS, CMD_INDEX_W'(entries[1]), 1), 0);
        push_command(command_word(OPC_CLEAR_ENTRY, CMD_INDEX_W'(entries[2])), 0);
        push_command(command_word(OPC_WRITE_ENTRY, CMD_INDEX_W'(entries[3])), 0);
        for (int limit = 0; limit < 400 && scoreboard.completed < first + 3; limit++) begin
          @(posedge clk);
        end
        poll_on = 0;
        repeat (8) @(posedge clk);
        stall_count_on = 0;

        // The first forced edge is the (UPDATE_WAIT + 2)th after the first
        // COMMAND write's handshake, and each command takes one key cycle
        if (stall_cycles_seen != 4) begin
          tb_error($sformatf(
                   "burst of four at UPDATE_WAIT %0d took %0d cycles from a full-rate key stream",
                   wait_cycles,
                   stall_cycles_seen
                   ));
        end else if (first_stall_cycle != scoreboard.commands[first-1].write_cycle + wait_cycles + 2) begin
          tb_error($sformatf(
                   "burst at UPDATE_WAIT %0d forced at edge %0d after its first COMMAND write, expected %0d",
                   wait_cycles,
                   first_stall_cycle - scoreboard.commands[first-1].write_cycle,
                   wait_cycles + 2
                   ));
        end
        for (int version = first; version < first + 4; version++) begin
          if (!scoreboard.commands[version-1].done_seen) begin
            tb_error($sformatf(
                     "%s: no status seen 400 cycles after the burst",
                     command_text(
                         scoreboard.commands[version-1]
                     )
                     ));
            continue;
          end
          latency = scoreboard.commands[version-1].done_cycle -
              scoreboard.commands[version-1].write_cycle;
          if (latency > worst) begin
            worst = latency;
            worst_wait = wait_cycles;
          end
          if (latency > COMMAND_LATENCY_TARGET) begin
            tb_error($sformatf(
                     "%s at UPDATE_WAIT %0d: status seen %0d cycles after its COMMAND write, target %0d",
                     command_text(
                         scoreboard.commands[version-1]
                     ),
                     wait_cycles,
                     latency,
                     COMMAND_LATENCY_TARGET
                     ));
          end
        end
        pop_all();
      end
    end
    perf_stream_on = 0;
    $display("FIGURE command_latency=%0d", worst);
    tb_note($sformatf(
            "worst command latency %0d cycles at UPDATE_WAIT %0d, over %0d CMD_LEVEL reads",
            worst,
            worst_wait,
            u_monitor.level_reads
            ));
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  static task run_test(string name);
    case (name)
      "empty_table": test_empty_table();
      "all_match": test_all_match();
      "equal_priority": test_equal_priority();
      "priority_extremes": test_priority_extremes();
      "entry_bounds": test_entry_bounds();
      "range_change": test_range_change();
      "replace_hot_entry": test_replace_hot_entry();
      "default_behind_write": test_default_behind_write();
      "read_clear_offsets": test_read_clear_offsets();
      "counter_spacing": test_counter_spacing();
      "bad_commands": test_bad_commands();
      "cmd_fifo_full": test_cmd_fifo_full();
      "status_fifo_full": test_status_fifo_full();
      "register_access": test_register_access();
      "random_rules": test_random_rules();
      "reset_traffic": test_reset_traffic();
      "reset_commands": test_reset_commands();
      "random_init": test_random_init();
      "first_key_after_clear": test_first_key_after_clear();
      "throughput": test_throughput();
      "throughput_commands": test_throughput_commands();
      "latency": test_latency();
      "command_latency": test_command_latency();
      "update_wait_race": test_update_wait_race();
      "int_status_race": test_int_status_race();
      "refused_push_race": test_refused_push_race();
      "push_issue_race": test_push_issue_race();
      "control_race": test_control_race();
      "reset_known": test_reset_known();
      "reset_in_clear": test_reset_in_clear();
      "axil_protocol": test_axil_protocol();
      "axil_overlap": test_axil_overlap();
      "axil_reset_split": test_axil_reset_split();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
