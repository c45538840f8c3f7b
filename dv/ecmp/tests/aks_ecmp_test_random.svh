// ============================================================================
// aks_ecmp_test_random.svh
// Random groups, flows, commands and procedures under backpressure
// ============================================================================

  // --------------------------------------------------------------------------
  // Flows and next hops
  // --------------------------------------------------------------------------
  static flow_t flow_pool[$];

  // One flow in sixteen is a fragment
  static task make_flow_pool(int unsigned count);
    flow_pool.delete();
    repeat (count) begin
      flow_t flow;
      flow = random_flow();
      flow.fragment = $urandom_range(15) == 0;
      flow_pool.push_back(flow);
    end
  endtask

  // Garbage written over freed regions stays in 0xBAD000 to 0xBADFFF, which
  // no member uses
  static function logic [23:0] random_next_hop();
    logic [23:0] next_hop;
    do next_hop = 24'($urandom()); while (next_hop == 0 || next_hop[23:12] == 12'hBAD);
    return next_hop;
  endfunction

  static function void random_members(int unsigned count, ref logic [23:0] next_hops[$],
                                      ref int unsigned weights[$],
                                      input int unsigned weight_max = 10);
    next_hops.delete();
    weights.delete();
    repeat (count) begin
      next_hops.push_back(random_next_hop());
      weights.push_back($urandom_range(1, weight_max));
    end
  endfunction

  static function int unsigned random_region_size();
    int unsigned limit;
    limit = SCRATCH_BASE < REGION_MAX ? SCRATCH_BASE / 2 : REGION_MAX;
    case ($urandom_range(
        19
    ))
      0, 1: return 1;
      2, 3, 4, 5, 6, 7: return $urandom_range(2, 16);
      8, 9, 10, 11, 12, 13, 14: return $urandom_range(17, 256);
      15, 16, 17, 18: return $urandom_range(257, limit < 1024 ? limit : 1024);
      default: return limit;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Random request stream
  // --------------------------------------------------------------------------
  // Most requests go to an active group. The rest go to a group that no
  // procedure uses, to a scratch group or to an index at or above
  // GROUP_COUNT.
  static bit              stream_on           = 0;
  static longint unsigned stream_left         = 0;
  static int unsigned     stream_depth        = 12;
  static int unsigned     stream_miss_percent = 6;

  static function int unsigned random_group();
    int unsigned active [$];
    int          unused;
    layout.active_groups(active);
    if (active.size() > 0 && $urandom_range(99) >= stream_miss_percent) begin
      return active[$urandom_range(active.size()-1)];
    end
    case ($urandom_range(
        2
    ))
      0: begin
        unused = layout.unused_group();
        return unused < 0 ? GROUP_COUNT : unused;
      end
      1: return $urandom_range(GROUP_LIMIT, GROUP_COUNT - 1);
      default: return $urandom_range(GROUP_COUNT, 16'hFFFF);
    endcase
  endfunction

  static task random_stream();
    while (stream_on && stream_left > 0) begin
      while (feed.pending() < stream_depth && stream_left > 0) begin
        feed.push_request(flow_pool[$urandom_range(flow_pool.size()-1)], random_group());
        stream_left--;
      end
      @(posedge clk);
    end
    stream_on = 0;
  endtask

  static task start_stream(longint unsigned count);
    stream_left = count;
    if (stream_on) return;
    stream_on = 1;
    fork
      random_stream();
    join_none
  endtask

  static task stop_stream();
    stream_on = 0;
    @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Random commands in the scratch buckets and groups
  // --------------------------------------------------------------------------
  static function int unsigned scratch_bucket();
    return SCRATCH_BASE + $urandom_range(SCRATCH_BUCKETS - 1);
  endfunction

  static task random_scratch_group();
    int          seq;
    int unsigned group;
    int unsigned base;
    group = $urandom_range(GROUP_LIMIT, GROUP_COUNT - 1);
    case ($urandom_range(
        7
    ))
      0, 1, 2: begin
        base = scratch_bucket();
        write_group(group, 1, base, $urandom_range(1, BUCKET_COUNT - base), seq);
      end
      3: write_group(group, 0, $urandom(), $urandom(), seq);
      4: write_group(group, 1, scratch_bucket(), 0, seq);
      5: write_group(group, 1, 0, $urandom_range(REGION_MAX + 1, 16'hFFFF), seq);
      6: begin
        base = scratch_bucket();
        write_group(group, 1, base, BUCKET_COUNT - base + 1, seq);
      end
      default: write_group($urandom_range(GROUP_COUNT, 16'hFFFF), 1, scratch_bucket(), 1, seq);
    endcase
  endtask

  static task random_command();
    int          seq;
    logic [63:0] mask;
    bit          valid;
    case ($urandom_range(
        99
    )) inside
      [0 : 19]: write_bucket(scratch_bucket(), $urandom_range(3) != 0, random_next_hop(), seq);
      [20 : 29]: write_bucket(scratch_bucket(), $urandom_range(3) != 0, random_next_hop(), seq, 1);
      [30 : 44]: random_scratch_group();
      [45 : 51]: read_activity($urandom_range(ROW_COUNT - 1), '0, 0, seq);
      [52 : 59]: begin
        mask = {$urandom(), $urandom()};
        read_activity(SCRATCH_BASE / ROW_BUCKETS + $urandom_range(SCRATCH_BUCKETS / ROW_BUCKETS - 1
                      ), mask, $urandom_range(3) != 0, seq);
      end
      [60 : 62]:
      set_hash($urandom_range(3) == 0 ? 32'hFFFF_FFFF : $urandom(), $urandom_range(3
               ) == 0 ? 5'($urandom()) : FIELDS_RESET, seq);
      [63 : 66]:
      raw_command({28'($urandom()), 4'($urandom_range(1) ? 0 : $urandom_range(6, 15))}, seq);
      [67 : 69]: begin
        case ($urandom_range(
            2
        ))
          0:
          raw_command(command_word(OPC_WRITE_BUCKET, 16'($urandom_range(BUCKET_COUNT, 16'hFFFF))),
                      seq);
          1:
          raw_command(command_word(
                      OPC_WRITE_BUCKET_IF_IDLE, 16'($urandom_range(BUCKET_COUNT, 16'hFFFF))), seq);
          default:
          raw_command(command_word(OPC_READ_ACTIVITY, 16'($urandom_range(ROW_COUNT, 16'hFFFF)), 1),
                      seq);
        endcase
      end
      [70 : 76]: set_update_wait($urandom_range(UPDATE_WAIT_MIN, UPDATE_WAIT_MAX));
      [77 : 78]:
      reg_write(REG_UPDATE_WAIT, $urandom_range(1) ? 0 : $urandom_range(33, 255), AXI_SLVERR);
      [79 : 83]: begin
        set_enable(0);
        repeat ($urandom_range(5, 80)) @(posedge clk);
        set_enable(1);
      end
      [84 : 89]: begin
        u_sink.hold = 1;
        repeat ($urandom_range(20, 300)) @(posedge clk);
        u_sink.hold = 0;
      end
      default: begin
        int unsigned command_level;
        int unsigned status_level;
        read_levels(command_level, status_level);
      end
    endcase
    if ($urandom_range(2) == 0) pop_status(valid);
  endtask

  // --------------------------------------------------------------------------
  // Random host procedures on the kept groups
  // --------------------------------------------------------------------------
  static task create_random_group(int unsigned size = 0);
    logic        [23:0] next_hops[$];
    int unsigned        weights  [$];
    int                 group;
    bit                 created;
    group = layout.unused_group();
    if (group < 0 || group >= int'(GROUP_LIMIT)) return;
    if (size == 0) size = random_region_size();
    random_members($urandom_range(1, size < 8 ? size : 8), next_hops, weights);
    create_group(group, next_hops, weights, size, created);
    if (!created) tb_note($sformatf("no free region of %0d buckets for group %0d", size, group));
  endtask

  static function int unsigned active_count();
    int unsigned active[$];
    layout.active_groups(active);
    return active.size();
  endfunction

  static function int random_active_group(int unsigned members_min = 1);
    int unsigned active[$];
    int unsigned fit   [$];
    layout.active_groups(active);
    foreach (active[position]) begin
      if (layout.groups[active[position]].next_hops.size() >= members_min) begin
        fit.push_back(active[position]);
      end
    end
    if (fit.size() == 0) return -1;
    return fit[$urandom_range(fit.size()-1)];
  endfunction

  static task random_procedure();
    int          group;
    int unsigned idle_count;
    int unsigned forced_count;
    int unsigned weights      [$];
    int          old_base;
    int          old_size;
    case ($urandom_range(
        11
    ))
      0, 1: create_random_group();
      2: begin
        group = random_active_group();
        if (group >= 0) delete_group(group);
      end
      3, 4: begin
        group = random_active_group(2);
        if (group >= 0)
          remove_member(group, $urandom_range(layout.groups[group].next_hops.size() - 1));
      end
      5, 6, 7: begin
        group = random_active_group();
        if (group >= 0 && layout.groups[group].next_hops.size() < layout.groups[group].size) begin
          add_member(group, random_next_hop(), $urandom_range(1, 10), idle_count, forced_count);
        end
      end
      8, 9: begin
        group = random_active_group(2);
        if (group >= 0) begin
          weights = layout.groups[group].weights;
          weights[$urandom_range(weights.size()-1)] = $urandom_range(1, 10);
          change_weights(group, weights, idle_count, forced_count);
        end
      end
      default: begin
        group = random_active_group();
        if (group >= 0) begin
          switch_region(group, $urandom_range(1) ? layout.groups[group].size : random_region_size(),
                        old_base, old_size, $urandom_range(1));
        end
      end
    endcase
  endtask

  // --------------------------------------------------------------------------
  // smoke: one group and a short stream
  // --------------------------------------------------------------------------
  static task test_smoke();
    logic        [23:0] next_hops[$];
    int unsigned        weights  [$];
    bit                 created;
    start_block();
    set_full_rate();
    make_flow_pool(32);
    random_members(3, next_hops, weights);
    create_group(0, next_hops, weights, 40, created);
    start_stream(500);
    while (stream_on) @(posedge clk);
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // random_traffic
  // --------------------------------------------------------------------------
  static task run_random_traffic(int unsigned procedures, int unsigned commands);
    int unsigned done_procedures;
    start_stream(64'hFFFF_FFFF);
    done_procedures = 0;
    fork
      begin
        repeat (procedures) begin
          random_procedure();
          repeat ($urandom_range(0, 200)) @(posedge clk);
        end
        done_procedures = 1;
      end
      begin
        repeat (commands) begin
          random_command();
          if ($urandom_range(3) != 0) repeat ($urandom_range(0, 150)) @(posedge clk);
        end
        while (!done_procedures) begin
          random_command();
          repeat ($urandom_range(50, 300)) @(posedge clk);
        end
      end
    join
    stop_stream();
    pop_all();
    drain_requests();
  endtask

  static task test_random_traffic();
    int unsigned procedures;
    int unsigned commands;
    procedures = 40;
    commands   = 300;
    void'($value$plusargs("PROCEDURES=%d", procedures));
    void'($value$plusargs("COMMANDS=%d", commands));
    migration_attempts = $urandom_range(2, 3);
    migration_idle = $urandom_range(60, 300);

    // Half the seeds overlap control accesses with random AXI4-Lite timing
    u_host.random_timing = $urandom_range(1);
    start_block();
    set_backpressure(80, 10);
    make_flow_pool(512);

    // The largest region, and groups of one bucket, small and medium
    create_random_group(SCRATCH_BASE < REGION_MAX ? SCRATCH_BASE / 2 : REGION_MAX);
    create_random_group(1);
    create_random_group($urandom_range(2, 16));
    create_random_group($urandom_range(17, 256));
    run_random_traffic(procedures, commands);
    tb_note($sformatf(
            "%0d requests, %0d groups active, %0d idle and %0d forced moves, %0d ACTIVE outcomes, %0d refused pushes, random AXI4-Lite timing %0d",
            scoreboard.requests_taken,
            active_count(),
            idle_moves,
            forced_moves,
            active_outcomes,
            scoreboard.refused,
            u_host.random_timing
            ));
    end_of_test();
  endtask
