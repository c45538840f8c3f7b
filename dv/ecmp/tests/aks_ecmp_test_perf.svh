// ============================================================================
// aks_ecmp_test_perf.svh
// Throughput, latencies, weight accuracy and seed independence
// ============================================================================

  // --------------------------------------------------------------------------
  // Groups and the measured stream
  // --------------------------------------------------------------------------
  static int unsigned     perf_groups     [$];
  static bit              perf_on              = 0;
  static longint unsigned perf_left            = 0;
  static bit              perf_fresh_flows     = 0;

  // Three groups of different sizes, the second of which commands rewrite
  static task create_perf_groups();
    logic        [23:0] next_hops[$];
    int unsigned        weights  [$];
    int unsigned        sizes    [$];
    bit                 created;
    sizes = '{7, 64, SCRATCH_BASE / 2 < 1000 ? SCRATCH_BASE / 2 : 1000};
    perf_groups.delete();
    foreach (sizes[position]) begin
      random_members(position + 2, next_hops, weights);
      create_group(10 + position, next_hops, weights, sizes[position], created);
      perf_groups.push_back(10 + position);
    end
  endtask

  static task perf_stream();
    while (perf_on && perf_left > 0) begin
      while (feed.pending() < 32 && perf_left > 0) begin
        if (perf_fresh_flows) begin
          feed.push_request(random_flow(), perf_groups[$urandom_range(perf_groups.size()-1)]);
        end else begin
          feed.push_request(flow_pool[$urandom_range(flow_pool.size()-1)],
                            perf_groups[$urandom_range(perf_groups.size()-1)]);
        end
        perf_left--;
      end
      @(posedge clk);
    end
  endtask

  static task start_perf_stream(longint unsigned count);
    perf_left = count;
    perf_requests_seen = 0;
    perf_count_on = 1;
    perf_on = 1;
    fork
      perf_stream();
    join_none
  endtask

  static task wait_perf_stream(longint unsigned count);
    while (perf_requests_seen < count) @(posedge clk);
    #1;
    perf_count_on = 0;
    perf_on = 0;
  endtask

  static function real perf_rate();
    return real'(perf_requests_seen) / real'(perf_last_cycle - perf_first_cycle + 1);
  endfunction

  static function longint unsigned perf_request_count();
    longint unsigned count;
    count = 100_000;
    void'($value$plusargs("REQUESTS=%d", count));
    return count;
  endfunction

  static task start_perf_block();
    start_block();
    set_full_rate();
    make_flow_pool(1_000);
    create_perf_groups();
    scoreboard.flow_check = 0;
  endtask

  // --------------------------------------------------------------------------
  // throughput: no commands, result stream always ready
  // --------------------------------------------------------------------------
  static task test_throughput();
    longint unsigned count;
    real             rate;
    count = perf_request_count();
    start_perf_block();
    start_perf_stream(count);
    wait_perf_stream(count);
    rate = perf_rate();
    $display("FIGURE throughput=%0.4f", rate);
    tb_note($sformatf(
            "%0d requests in %0d cycles", perf_requests_seen, perf_last_cycle - perf_first_cycle + 1
            ));
    if (rate < THROUGHPUT_TARGET) begin
      tb_error($sformatf(
               "throughput %0.4f requests per cycle, target %0.2f", rate, THROUGHPUT_TARGET));
    end
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // throughput_commands: a WRITE_BUCKET and a WRITE_BUCKET_IF_IDLE every 400
  // cycles each, a READ_ACTIVITY every 1,000, a WRITE_GROUP every 2,000
  // --------------------------------------------------------------------------
  // The WRITE_GROUP moves the second group between two regions of the same
  // contents, and the bucket writes give a bucket of the region in use to a
  // random member.
  static task test_throughput_commands();
    longint unsigned            count;
    longint unsigned            next_write;
    longint unsigned            next_conditional;
    longint unsigned            next_read;
    longint unsigned            next_group;
    int unsigned                commands;
    int unsigned                group;
    int                         regions          [2];
    int                         seq;
    int                         seqs             [$];
    int unsigned                region;
    longint unsigned            lost;
    real                        rate;
    aks_ecmp_tb_layout::group_t entry;
    count = perf_request_count();
    start_perf_block();
    group = perf_groups[1];
    entry = layout.groups[group];
    regions[0] = entry.base;
    regions[1] = layout.find_region(entry.size, 0, SCRATCH_BASE);
    layout.take_region(regions[1], entry.size);
    foreach (entry.owner[offset]) begin
      write_bucket(regions[1] + offset, 1, layout.next_hop_of(group, offset), seq);
      seqs.push_back(seq);
    end
    expect_codes(seqs, CODE_OK, "copy of the second group's region");
    region = 0;

    start_perf_stream(count);
    while (perf_requests_seen == 0) @(posedge clk);
    next_write = cycle + 400;
    next_conditional = cycle + 200;
    next_read = cycle + 1_000;
    next_group = cycle + 2_000;
    commands = 0;
    while (perf_requests_seen < count) begin
      if (cycle >= next_write) begin
        int unsigned offset;
        offset = $urandom_range(entry.size - 1);
        write_bucket(regions[region] + offset, 1, entry.next_hops[$urandom_range(
                     entry.next_hops.size()-1)], seq);
        next_write += 400;
        commands++;
      end else if (cycle >= next_conditional) begin
        int unsigned offset;
        offset = $urandom_range(entry.size - 1);
        write_bucket(regions[region] + offset, 1, entry.next_hops[$urandom_range(
                     entry.next_hops.size()-1)], seq, 1);
        next_conditional += 400;
        commands++;
      end else if (cycle >= next_read) begin
        int unsigned bucket;
        logic [63:0] mask;
        bucket = regions[region] + $urandom_range(entry.size - 1);
        mask = '0;
        mask[bucket%ROW_BUCKETS] = 1'b1;
        read_activity(bucket / ROW_BUCKETS, mask, 1, seq);
        next_read += 1_000;
        commands++;
      end else if (cycle >= next_group) begin
        region = 1 - region;
        write_group(group, 1, regions[region], entry.size, seq);
        next_group += 2_000;
        commands++;
      end else if (scoreboard.unpopped() > 0) begin
        bit valid;
        pop_status(valid);
      end else begin
        @(posedge clk);
      end
    end
    wait_perf_stream(count);
    rate = perf_rate();
    lost = perf_last_cycle - perf_first_cycle + 1 - perf_requests_seen;
    $display("FIGURE throughput_commands=%0.4f", rate);
    tb_note($sformatf(
            "%0d requests in %0d cycles with %0d commands",
            perf_requests_seen,
            perf_last_cycle - perf_first_cycle + 1,
            commands
            ));
    if (rate < THROUGHPUT_COMMANDS_TARGET) begin
      tb_error($sformatf(
               "throughput with commands %0.4f requests per cycle, target %0.2f",
               rate,
               THROUGHPUT_COMMANDS_TARGET
               ));
    end

    // Each command takes exactly one cycle from the request stream, and the
    // last may issue after the last measured request
    if (lost > commands || lost + 1 < commands) begin
      tb_error($sformatf("%0d cycles without a request for %0d commands", lost, commands));
    end
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // latency: request handshake to result valid, result stream ready
  // --------------------------------------------------------------------------
  static task test_latency();
    start_perf_block();
    repeat (20) @(posedge clk);
    scoreboard.clear_latency();

    // Lone requests, then a full-rate stream
    for (int request = 0; request < 40; request++) begin
      feed.push_request(flow_pool[request], perf_groups[request%perf_groups.size()]);
      drain_requests();
      repeat ($urandom_range(0, 5)) @(posedge clk);
    end
    start_perf_stream(2_000);
    wait_perf_stream(2_000);
    drain_requests();
    $display("FIGURE latency=%0d", scoreboard.latency_max);
    tb_note($sformatf(
            "latency from %0d to %0d cycles over %0d requests",
            scoreboard.latency_min,
            scoreboard.latency_max,
            scoreboard.results_checked
            ));
    if (scoreboard.latency_max > LATENCY_TARGET) begin
      tb_error($sformatf("latency %0d cycles, target %0d", scoreboard.latency_max, LATENCY_TARGET));
    end
    if (scoreboard.latency_min != LATENCY_SPECIFIED || scoreboard.latency_max != LATENCY_SPECIFIED) begin
      tb_error($sformatf(
               "latency from %0d to %0d cycles, the specification gives %0d",
               scoreboard.latency_min,
               scoreboard.latency_max,
               LATENCY_SPECIFIED
               ));
    end
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // command_latency: bursts of four under a full-rate request stream
  // --------------------------------------------------------------------------
  // The status push is seen through CMD_LEVEL, read back to back, and each
  // figure runs to the R handshake of the first read that shows the status,
  // so it is at most one read longer than the true latency.
  static bit poll_on = 0;

  static task poll_levels();
    logic [31:0] data;
    while (poll_on) reg_read(REG_CMD_LEVEL, data);
  endtask

  static task test_command_latency();
    int unsigned                group;
    int unsigned                first;
    int                         seq;
    longint unsigned            latency;
    longint unsigned            worst;
    int unsigned                worst_wait;
    aks_ecmp_tb_layout::group_t entry;
    start_perf_block();
    u_host.response_delay_max = 0;
    group = perf_groups[1];
    entry = layout.groups[group];
    start_perf_stream(64'hFFFF_FFFF);
    worst = 0;
    worst_wait = 0;
    for (
        int unsigned wait_cycles = UPDATE_WAIT_MIN; wait_cycles <= UPDATE_WAIT_MAX; wait_cycles++
    ) begin
      set_update_wait(wait_cycles);
      for (int burst = 0; burst < 2; burst++) begin
        int unsigned bucket;
        bucket = entry.base + $urandom_range(entry.size - 1);
        lock_commands();
        stage(REG_CMD_BUCKET, {1'b1, 7'h0, layout.next_hop_of(group, bucket - entry.base)});
        stage(REG_CMD_GROUP_BASE, {1'b1, 15'h0, 16'(entry.base)});
        stage(REG_CMD_GROUP_SIZE, 32'(entry.size));
        unlock_commands();
        repeat ($urandom_range(0, 20)) @(posedge clk);
        poll_on = 1;
        fork
          poll_levels();
        join_none
        first = scoreboard.accepted();
        stall_cycles_seen = 0;
        stall_count_on = 1;
        raw_command(command_word(OPC_WRITE_BUCKET, 16'(bucket)), seq, 0);
        raw_command(command_word(OPC_WRITE_BUCKET_IF_IDLE, 16'(bucket)), seq, 0);
        raw_command(command_word(OPC_READ_ACTIVITY, 16'(bucket / ROW_BUCKETS)), seq, 0);
        raw_command(command_word(OPC_WRITE_GROUP, 16'(group)), seq, 0);
        for (
            int limit = 0;
            limit < 400 && scoreboard.accepted() >= first + 4 &&
             scoreboard.commands[first+3].done_cycle == NEVER;
            limit++
        ) begin
          @(posedge clk);
        end
        poll_on = 0;
        repeat (8) @(posedge clk);
        stall_count_on = 0;
        if (scoreboard.accepted() != first + 4) begin
          tb_error($sformatf(
                   "%0d of a burst of four commands accepted", scoreboard.accepted() - first));
          continue;
        end
        // The first forced edge is the (UPDATE_WAIT + 2)th after the first
        // COMMAND write's handshake, and each command takes one request cycle
        if (stall_cycles_seen != 4) begin
          tb_error($sformatf(
                   "burst of four at UPDATE_WAIT %0d took %0d cycles from a full-rate request stream",
                   wait_cycles,
                   stall_cycles_seen
                   ));
        end else if (first_stall_cycle != scoreboard.commands[first].handshake_cycle + wait_cycles + 2) begin
          tb_error($sformatf(
                   "burst at UPDATE_WAIT %0d forced at edge %0d after its first COMMAND write, expected %0d",
                   wait_cycles,
                   first_stall_cycle - scoreboard.commands[first].handshake_cycle,
                   wait_cycles + 2
                   ));
        end
        for (int unsigned position = first; position < first + 4; position++) begin
          if (scoreboard.commands[position].done_cycle == NEVER) begin
            tb_error($sformatf(
                     "%s: no status seen 400 cycles after the burst",
                     command_text(
                         scoreboard.commands[position]
                     )
                     ));
            continue;
          end
          latency = scoreboard.commands[position].done_cycle -
              scoreboard.commands[position].handshake_cycle;
          if (latency > worst) begin
            worst = latency;
            worst_wait = wait_cycles;
          end
          if (latency > COMMAND_LATENCY_TARGET) begin
            tb_error($sformatf(
                     "%s at UPDATE_WAIT %0d: status seen %0d cycles after its COMMAND write, target %0d",
                     command_text(
                         scoreboard.commands[position]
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
    perf_on = 0;
    perf_count_on = 0;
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
  // weight_accuracy: weights 1, 2, 3 and 4 over 1,000 buckets
  // --------------------------------------------------------------------------
  static task test_weight_accuracy();
    logic            [23:0] next_hops[$];
    int unsigned            weights  [$];
    int unsigned            counts   [$];
    bit                     created;
    longint unsigned        count;
    longint unsigned        total;
    real                    share;
    real                    expected;
    real                    worst;
    count = perf_request_count();
    start_block();
    set_full_rate();
    scoreboard.flow_check = 0;
    next_hops = '{24'h200001, 24'h200002, 24'h200003, 24'h200004};
    weights = '{1, 2, 3, 4};
    create_group(0, next_hops, weights, 1_000, created);
    layout.count_owned(0, counts);
    foreach (counts[member]) begin
      if (counts[member] != 100 * weights[member])
        tb_error($sformatf("members own %p buckets", counts));
    end
    perf_groups = '{0};
    perf_fresh_flows = 1;
    start_perf_stream(count);
    wait_perf_stream(count);
    drain_requests();
    total = 0;
    foreach (next_hops[member]) begin
      if (scoreboard.next_hop_count.exists(next_hops[member])) begin
        total += scoreboard.next_hop_count[next_hops[member]];
      end
    end
    if (total != count) tb_error($sformatf("%0d of %0d results went to a member", total, count));
    worst = 0.0;
    foreach (next_hops[member]) begin
      longint unsigned member_count;
      member_count = scoreboard.next_hop_count.exists(next_hops[member]) ?
          scoreboard.next_hop_count[next_hops[member]] : 0;
      share = 100.0 * real'(member_count) / real'(total > 0 ? total : 1);
      expected = 100.0 * real'(weights[member]) / 10.0;
      tb_note($sformatf(
              "member %0d of weight %0d: %0.3f%% of results, weight share %0.1f%%",
              member,
              weights[member],
              share,
              expected
              ));
      if (share - expected > worst) worst = share - expected;
      if (expected - share > worst) worst = expected - share;
    end
    $display("FIGURE weight_accuracy=%0.3f", worst);
    if (worst > WEIGHT_ERROR_TARGET) begin
      tb_error($sformatf(
               "a member's share is %0.3f points from its weight share, target %0.1f",
               worst,
               WEIGHT_ERROR_TARGET
               ));
    end
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // seed_independence: two seeds over groups of 2 and 4 equal members, in
  // regions of 1,000 and of 1,024 buckets
  // --------------------------------------------------------------------------
  // Of the flows that the first seed sends to a member, the share that the
  // second seed sends to each member must be near an even split.
  static function int member_of(logic [23:0] next_hop, logic [23:0] next_hops[$]);
    foreach (next_hops[member]) if (next_hops[member] == next_hop) return member;
    return -1;
  endfunction

  static task test_seed_independence();
    logic        [23:0] members    [4] [$];
    int unsigned        weights    [4] [$];
    int unsigned        sizes      [4];
    int unsigned        counts     [4];
    logic        [31:0] seeds      [2];
    int unsigned        flow_count;
    bit                 created;
    int                 seq;
    int unsigned        code;
    logic        [63:0] payload;
    real                worst;
    flow_count = 20_000;
    void'($value$plusargs("FLOWS=%d", flow_count));
    sizes  = '{1_000, 1_000, 1_024, 1_024};
    counts = '{2, 4, 2, 4};
    seeds  = '{32'h1234_ABCD, 32'h9E37_79B9};
    start_block();
    set_full_rate();
    scoreboard.flow_check = 0;
    for (int group = 0; group < 4; group++) begin
      for (int member = 0; member < counts[group]; member++) begin
        members[group].push_back(24'h300000 + 24'(16 * group + member));
        weights[group].push_back(1);
      end
      create_group(group, members[group], weights[group], sizes[group], created);
    end
    make_flow_pool(flow_count);
    foreach (flow_pool[flow]) flow_pool[flow].fragment = 1'b0;
    scoreboard.keep_results = 1;
    foreach (seeds[round]) begin
      set_hash(seeds[round], FIELDS_RESET, seq);
      wait_status(seq, code, payload);
      foreach (flow_pool[flow]) begin
        for (int group = 0; group < 4; group++) feed.push_request(flow_pool[flow], group);
        if (flow % 64 == 63) while (feed.pending() > 64) @(posedge clk);
      end
      drain_requests();
    end

    // Per group, the members under the first seed against the second
    worst = 0.0;
    for (int group = 0; group < 4; group++) begin
      int unsigned split  [4] [4];
      int unsigned totals [4];
      int          first;
      int          second;
      foreach (split[row, column]) split[row][column] = 0;
      foreach (totals[row]) totals[row] = 0;
      for (int unsigned flow = 0; flow < flow_count; flow ++) begin
        first  = member_of(scoreboard.result_log[4*flow+group][23:0], members[group]);
        second = member_of(scoreboard.result_log[4*flow_count+4*flow+group][23:0], members[group]);
        if (first < 0 || second < 0) begin
          tb_error($sformatf("flow %0d of group %0d went to no member", flow, group));
          continue;
        end
        split[first][second]++;
        totals[first]++;
      end
      for (int first_member = 0; first_member < counts[group]; first_member++) begin
        for (int second_member = 0; second_member < counts[group]; second_member++) begin
          real share;
          real even;
          share = 100.0 * real'(split[first_member][second_member]) /
              real'(totals[first_member] > 0 ? totals[first_member] : 1);
          even = 100.0 / real'(counts[group]);
          if (share - even > worst) worst = share - even;
          if (even - share > worst) worst = even - share;
        end
        tb_note($sformatf(
                "%0d members in %0d buckets, %0d flows on member %0d under the first seed: %p",
                counts[group],
                sizes[group],
                totals[first_member],
                first_member,
                split[first_member]
                ));
      end
    end
    $display("FIGURE seed_independence=%0.3f", worst);
    if (worst > SEED_SPLIT_TARGET) begin
      tb_error($sformatf(
               "a member's split under the second seed is %0.3f points from even, target %0.1f",
               worst,
               SEED_SPLIT_TARGET
               ));
    end
    end_of_test();
  endtask
