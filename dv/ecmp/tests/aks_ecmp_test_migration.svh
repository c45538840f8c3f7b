// ============================================================================
// aks_ecmp_test_migration.svh
// Idle migration at full and light load, and region switches
// ============================================================================

  // --------------------------------------------------------------------------
  // Flows of one group, with the next hop each request got
  // --------------------------------------------------------------------------
  static int unsigned migration_group      = 0;
  static int unsigned sent_flows      [$];
  static bit          group_stream_on      = 0;
  static int unsigned group_stream_gap     = 0;

  // Requests of the group's flows, each recorded in order for the flow check
  static task group_stream();
    while (group_stream_on) begin
      while (feed.pending() < 16) begin
        int unsigned flow;
        flow = $urandom_range(flow_pool.size() - 1);
        feed.push_request(flow_pool[flow], migration_group);
        sent_flows.push_back(flow);
        if (group_stream_gap > 0)
          feed.push_hole($urandom_range(group_stream_gap / 2, group_stream_gap));
      end
      @(posedge clk);
    end
  endtask

  static task start_group_stream(int unsigned gap);
    group_stream_gap = gap;
    group_stream_on  = 1;
    fork
      group_stream();
    join_none
  endtask

  static function bit listed(logic [23:0] next_hop, logic [23:0] list[$]);
    foreach (list[position]) if (list[position] == next_hop) return 1;
    return 0;
  endfunction

  // A flow's next hop may change only to the added member's, and only from a
  // member that gave up buckets
  static task check_flow_moves(logic [23:0] added, logic [23:0] donors[$]);
    logic        [23:0] last   [int unsigned];
    int unsigned        moved;
    int unsigned        kept;
    result_t            result;
    moved = 0;
    kept  = 0;
    if (scoreboard.result_log.size() != sent_flows.size()) begin
      tb_error($sformatf(
               "%0d results logged for %0d requests sent",
               scoreboard.result_log.size(),
               sent_flows.size()
               ));
      return;
    end
    foreach (sent_flows[position]) begin
      int unsigned flow;
      flow   = sent_flows[position];
      result = scoreboard.result_log[position];
      if (result.status != STATUS_OK) begin
        tb_error($sformatf("flow %0d: %s", flow, result_text(scoreboard.result_log[position])));
        continue;
      end
      if (last.exists(flow) && last[flow] != result.next_hop) begin
        if (result.next_hop != added || !listed(last[flow], donors)) begin
          tb_error(
              $sformatf(
              "flow %0d moved from next hop 0x%06h to 0x%06h", flow, last[flow], result.next_hop));
        end
        moved++;
      end else begin
        kept++;
      end
      last[flow] = result.next_hop;
    end
    tb_note($sformatf(
            "%0d flows, %0d requests kept their next hop and %0d moved to the new member",
            last.size(),
            kept,
            moved
            ));
  endtask

  static task run_migration(int unsigned flows, int unsigned gap, int unsigned idle,
                            int unsigned attempts, output int unsigned idle_count,
                            output int unsigned forced_count);
    logic        [23:0] next_hops[$];
    int unsigned        weights  [$];
    int unsigned        targets  [$];
    int unsigned        counts   [$];
    logic        [23:0] added;
    bit                 created;
    start_block();
    set_full_rate();
    scoreboard.keep_results = 1;
    make_flow_pool(flows);
    for (int member = 0; member < 4; member++) begin
      next_hops.push_back(24'h100000 + 24'(member));
      weights.push_back(1);
    end
    create_group(migration_group, next_hops, weights, 64, created);
    migration_idle = idle;
    migration_attempts = attempts;
    start_group_stream(gap);
    repeat (2_000) @(posedge clk);

    // A fifth member of equal weight takes about a fifth of the buckets
    added = 24'h100004;
    add_member(migration_group, added, 1, idle_count, forced_count);
    repeat (2_000) @(posedge clk);
    group_stream_on = 0;
    drain_requests();

    aks_ecmp_tb_layout::shares(layout.groups[migration_group].weights, 64, targets);
    layout.count_owned(migration_group, counts);
    if (counts != targets) begin
      tb_error($sformatf(
               "members own %p buckets after the migration, their shares are %p", counts, targets));
    end
    check_flow_moves(added, next_hops);
    tb_note($sformatf(
            "migration at idle time %0d: %0d idle moves, %0d forced, %0d ACTIVE outcomes",
            idle,
            idle_count,
            forced_count,
            active_outcomes
            ));
  endtask

  // --------------------------------------------------------------------------
  // migration_forced: every bucket busy, so the bound is reached
  // --------------------------------------------------------------------------
  static task test_migration_forced();
    int unsigned idle_count;
    int unsigned forced_count;
    run_migration(4_000, 0, 300, 3, idle_count, forced_count);
    $display("FIGURE migration_forced=%0d/%0d", forced_count, idle_count + forced_count);
    if (forced_count == 0 || idle_count != 0) begin
      tb_error($sformatf(
               "a migration at full load made %0d idle and %0d forced moves, expected forced moves only",
               idle_count,
               forced_count
               ));
    end
    if (active_outcomes < 3 * forced_count) begin
      tb_error($sformatf(
               "%0d forced moves after only %0d ACTIVE outcomes", forced_count, active_outcomes));
    end
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // migration_light: few flows with gaps, so idle buckets are found
  // --------------------------------------------------------------------------
  static task test_migration_light();
    int unsigned idle_count;
    int unsigned forced_count;
    run_migration(8, 20, 300, 3, idle_count, forced_count);
    $display("FIGURE migration_light=%0d/%0d", idle_count, idle_count + forced_count);
    if (forced_count != 0 || idle_count == 0) begin
      tb_error($sformatf(
               "a migration at light load made %0d idle and %0d forced moves, expected idle moves only",
               idle_count,
               forced_count
               ));
    end
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // region_switch: switches, each followed at once by rewrites of the old
  // region, under a back-to-back stream on the group
  // --------------------------------------------------------------------------
  static task test_region_switch();
    logic        [23:0] next_hops[$];
    int unsigned        weights  [$];
    bit                 created;
    int                 old_base;
    int                 old_size;
    int unsigned        sizes    [$];
    start_block();
    set_full_rate();
    make_flow_pool(600);
    random_members(5, next_hops, weights);
    create_group(migration_group, next_hops, weights, 256, created);
    sizes = '{256, 256, 100, 1, 700, 256};
    start_group_stream(0);
    foreach (sizes[round]) begin
      set_update_wait(round % 2 == 0 ? 1 : UPDATE_WAIT_MAX);
      repeat (300) @(posedge clk);
      switch_region(migration_group, sizes[round], old_base, old_size, 1,
                    24'hBAD000 ^ 24'(round << 8));
      if (old_base < 0) tb_error($sformatf("no free region of %0d buckets", sizes[round]));
    end
    repeat (500) @(posedge clk);
    group_stream_on = 0;
    drain_requests();
    foreach (scoreboard.next_hop_count[next_hop]) begin
      if (next_hop[23:12] == 12'hBAD) begin
        tb_error($sformatf(
                 "%0d results carry next hop 0x%06h, written to a region after the switch away from it",
                 scoreboard.next_hop_count[next_hop],
                 next_hop
                 ));
      end
    end
    end_of_test();
  endtask
