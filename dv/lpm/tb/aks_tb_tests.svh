// ============================================================================
// aks_tb_tests.svh
// Test sequences of the top-level testbench
// ============================================================================

  // --------------------------------------------------------------------------
  // Test state
  // --------------------------------------------------------------------------
  typedef enum int {
    KEY_GROUP,
    KEY_DIRECT,
    KEY_ANY
  } key_kind_e;

  localparam logic [7:0] FIRST_OCTETS[8] = '{8'd10, 8'd11, 8'd20, 8'd100, 8'd172, 8'd192, 8'd203, 8'd255};

  string             cases_dir;
  string             test_name;
  bit                test_ready;
  bit                test_claimed;
  aks_tb_table_image image = new();
  route_t            routes[$];
  route_t            direct_routes[VRF_LIMIT][$];
  longint unsigned   group_slots_of[VRF_LIMIT][$];
  bit                route_seen[longint unsigned];
  int unsigned       table_vrfs[$];
  logic [3:0]        table_base;
  logic [7:0]        group_base;
  bit                table_is_static;
  bit                reserved_bits_random;
  longint unsigned   group_keys_queued;
  longint unsigned   keys_queued;

  task automatic finish_test();
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", error_count);
    $finish;
  endtask

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  task automatic set_defaults();
    for (int stream = 0; stream < STREAM_LIMIT; stream++) begin
      source_gap_percent[stream] = 20;
      source_gap_max[stream] = 6;
      sink_ready_percent[stream] = 85;
      sink_stall_per_million[stream] = 300;
      sink_stall_min[stream] = 20;
      sink_stall_max[stream] = 1_500;
      sink_hold[stream] = 0;
    end
    mem_latency_mode = LATENCY_UNIFORM;
    mem_latency_min = 40;
    mem_latency_max = 250;
    mem_ar_ready_percent = 90;
    mem_aw_ready_percent = 90;
    mem_w_ready_percent = 90;
    mem_vrf_count = VRFS;
    mem_group_count = GROUPS;
    model.vrf_count = VRFS;
    scoreboard.vrf_ignored = (VRFS == 1);
    image.group_count = GROUPS;
    table_is_static = 1;
  endtask

  // Full rate, no backpressure, as the performance targets are stated
  task automatic set_full_rate();
    for (int stream = 0; stream < STREAM_LIMIT; stream++) begin
      source_gap_percent[stream] = 0;
      sink_ready_percent[stream] = 100;
      sink_stall_per_million[stream] = 0;
    end
    mem_ar_ready_percent = 100;
    mem_aw_ready_percent = 100;
    mem_w_ready_percent = 100;
  endtask

  // --------------------------------------------------------------------------
  // Reset and configuration
  // --------------------------------------------------------------------------
  task automatic release_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Asserted between edges; keys and results in flight are lost
  task automatic assert_reset();
    @(posedge clk);
    #1 rst_n = 1'b0;
    scoreboard.flush();
    scoreboard.clear_counts();
    reset_measurements();
  endtask

  task automatic configure();
    u_host.expect_register(REG_ID, ID_VALUE, "ID");
    u_host.expect_register(REG_BUILD, {SPEC_VERSION, 8'(VRFS), 8'(STREAMS)}, "BUILD");
    u_host.expect_register(REG_GROUP_COUNT, 32'(GROUPS), "GROUP_COUNT");
    u_host.expect_register(REG_CTRL, 32'h0, "CTRL");
    u_host.wait_alloc_ready();

    // Regions placed at random, never overlapping
    table_base = 4'($urandom());
    do group_base = 8'($urandom()); while (group_base[7:4] == table_base && group_base[3:0] < VRFS);
    u_host.write_ok(REG_TABLE_BASE, 32'(table_base));
    u_host.write_ok(REG_GROUP_BASE, 32'(group_base));
    u_host.expect_register(REG_TABLE_BASE, 32'(table_base), "TABLE_BASE");
    u_host.expect_register(REG_GROUP_BASE, 32'(group_base), "GROUP_BASE");
    image.table_base = table_base;
    image.group_base = group_base;
    mem_table_base = table_base;
    mem_group_base = group_base;
    mem_region_check = 1;
  endtask

  task automatic set_enable(bit enable);
    u_host.write_ok(REG_CTRL, 32'(enable));
  endtask

  // --------------------------------------------------------------------------
  // Route sets and the table
  // --------------------------------------------------------------------------
  function automatic bit add_unique(route_t route);
    longint unsigned key;
    key = aks_tb_ref_model::route_key(route.vrf, route.prefix, route.length);
    if (route.vrf >= VRFS || route_seen.exists(key)) return 0;
    route_seen[key] = 1;
    routes.push_back(route);
    if (route.length <= 24) direct_routes[route.vrf].push_back(route);
    return 1;
  endfunction

  function automatic logic [31:0] random_address();
    logic [31:0] address;
    address = $urandom();
    address[31:24] = FIRST_OCTETS[$urandom_range(7)];
    return address;
  endfunction

  function automatic route_t make_route(logic [3:0] vrf, logic [31:0] address, int unsigned length);
    route_t route;
    route.vrf = vrf;
    route.length = 6'(length);
    route.prefix = address & prefix_mask(length);
    route.next_hop = 24'($urandom_range(1, 24'hFF_FFFF));
    return route;
  endfunction

  // A few wide routes, many /15 to /24, and /24s holding /25 to /32 routes,
  // half of them under a shorter route so their groups carry its expansion
  function automatic void generate_routes(logic [3:0] vrf, int unsigned medium_count, int unsigned group_count);
    logic [31:0] base;
    route_t      parent;
    int unsigned added;
    repeat (3) void'(add_unique(make_route(vrf, random_address(), $urandom_range(9, 14))));
    added = 0;
    while (added < medium_count) begin
      if (add_unique(make_route(vrf, random_address(), $urandom_range(15, 24)))) added++;
    end
    for (int group = 0; group < group_count; group++) begin
      if ($urandom_range(1) && direct_routes[vrf].size() > 0) begin
        parent = direct_routes[vrf][$urandom_range(direct_routes[vrf].size() - 1)];
        base = parent.prefix | ($urandom() & ~prefix_mask(parent.length));
      end else begin
        base = random_address();
      end
      repeat ($urandom_range(1, 5)) begin
        void'(add_unique(make_route(vrf, {base[31:8], 8'($urandom())}, $urandom_range(25, 32))));
      end
    end
  endfunction

  // Lines of "vrf a.b.c.d/length next_hop"; routes of absent VRFs are skipped
  task automatic read_route_file(string name);
    int          file;
    int          fields;
    string       line;
    int unsigned vrf;
    int unsigned octet[4];
    int unsigned length;
    int unsigned next_hop;
    route_t      route;
    file = $fopen({cases_dir, "/", name}, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open route file %s/%s", cases_dir, name));
      return;
    end
    while (!$feof(file)) begin
      line = "";
      void'($fgets(line, file));
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(line, "%d %d.%d.%d.%d/%d %h", vrf, octet[0], octet[1], octet[2], octet[3], length, next_hop);
      if (fields != 7) continue;
      route.vrf = 4'(vrf);
      route.prefix = {8'(octet[0]), 8'(octet[1]), 8'(octet[2]), 8'(octet[3])};
      route.length = 6'(length);
      route.next_hop = 24'(next_hop);
      if (route.length == 0 || route.length > 32 || (route.prefix & ~prefix_mask(length)) != 0) begin
        tb_error($sformatf("bad route in %s: %s", name, line));
        continue;
      end
      void'(add_unique(route));
    end
    $fclose(file);
  endtask

  function automatic void choose_vrfs();
    table_vrfs.delete();
    table_vrfs.push_back(0);
    if (VRFS > 1) begin
      table_vrfs.push_back(VRFS - 1);
      repeat (3) table_vrfs.push_back($urandom_range(1, VRFS - 2));
    end
  endfunction

  // Memory initialization writes the image; the model holds the same routes
  task automatic write_table();
    mem_store.clear();
    image.clear();
    image.build(routes, mem_store);
    foreach (group_slots_of[vrf]) group_slots_of[vrf].delete();
    foreach (image.group_slots[index]) begin
      group_slots_of[image.group_slots[index][27:24]].push_back(image.group_slots[index]);
    end
  endtask

  task automatic load_table();
    write_table();
    model.clear();
    foreach (routes[index]) model.add_static(routes[index]);
    tb_note($sformatf("table: %0d routes, %0d first-level entries, %0d groups", routes.size(),
                      image.first_level.num(), image.group_slots.size()));
  endtask

  // --------------------------------------------------------------------------
  // Keys
  // --------------------------------------------------------------------------
  function automatic logic [31:0] pick_dest(logic [3:0] vrf, key_kind_e kind);
    logic [31:0]     dest;
    route_t          route;
    longint unsigned slot;
    if (kind == KEY_GROUP && group_slots_of[vrf].size() > 0) begin
      slot = group_slots_of[vrf][$urandom_range(group_slots_of[vrf].size() - 1)];
      return {slot[23:0], 8'($urandom())};
    end
    if (kind != KEY_ANY && direct_routes[vrf].size() > 0) begin
      repeat (16) begin
        route = direct_routes[vrf][$urandom_range(direct_routes[vrf].size() - 1)];
        dest = route.prefix | ($urandom() & ~prefix_mask(route.length));
        if (!image.is_extended(vrf, dest)) return dest;
      end
    end
    return $urandom_range(1) ? $urandom() : random_address();
  endfunction

  // aks_lpm_single ignores the VRF field, so it is filled at random there.
  // Reserved bits are ignored too, and some tests set them.
  function automatic void queue_key(int unsigned stream, logic [3:0] vrf, logic [31:0] dest);
    logic [ 3:0] field;
    logic [11:0] reserved;
    field = VRFS == 1 ? 4'($urandom()) : vrf;
    reserved = reserved_bits_random && $urandom_range(3) == 0 ? 12'($urandom()) : 12'h0;
    if (image.is_extended(vrf, dest)) group_keys_queued++;
    keys_queued++;
    send_key(stream, {reserved, field, 16'($urandom()), dest}, image.lookup_fails(vrf, dest));
  endfunction

  function automatic logic [3:0] pick_vrf();
    if (VRFS > 1 && $urandom_range(19) == 0) return 4'($urandom_range(VRFS - 1));
    return 4'(table_vrfs[$urandom_range(table_vrfs.size() - 1)]);
  endfunction

  function automatic void queue_random_keys(int unsigned stream, int unsigned count, int unsigned group_percent,
                                            int unsigned any_percent);
    logic [3:0]  vrf;
    int unsigned draw;
    key_kind_e   kind;
    repeat (count) begin
      vrf = pick_vrf();
      draw = $urandom_range(99);
      kind = draw < group_percent ? KEY_GROUP : draw < group_percent + any_percent ? KEY_ANY : KEY_DIRECT;
      queue_key(stream, vrf, pick_dest(vrf, kind));
    end
  endfunction

  // First and last address of every route, and the addresses just outside
  function automatic void queue_boundary_keys(int unsigned stream);
    logic [31:0] first;
    logic [31:0] last;
    foreach (routes[index]) begin
      first = routes[index].prefix;
      last = first | ~prefix_mask(routes[index].length);
      queue_key(stream, routes[index].vrf, first);
      queue_key(stream, routes[index].vrf, last);
      if (first != 0) queue_key(stream, routes[index].vrf, first - 1);
      if (last != 32'hFFFF_FFFF) queue_key(stream, routes[index].vrf, last + 1);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Completion and end checks
  // --------------------------------------------------------------------------
  function automatic bit lookups_busy();
    bit busy;
    busy = scoreboard.outstanding() > 0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      busy |= key_queue[stream].size() > 0 || key_tvalid[stream];
    end
    return busy;
  endfunction

  task automatic drain(longint unsigned limit = 500_000);
    longint unsigned start;
    start = cycle;
    while (lookups_busy() && cycle - start < limit) @(posedge clk);
    if (lookups_busy()) begin
      tb_error($sformatf("lookups not drained after %0d cycles: %0d in flight", limit, scoreboard.outstanding()));
    end
    repeat (32) @(posedge clk);
  endtask

  task automatic check_counters();
    for (int stream = 0; stream < STREAM_LIMIT; stream++) begin
      u_host.expect_register(REG_KEYS_IN + 12'(4 * stream), stream < STREAMS ? 32'(keys_accepted[stream]) : 0,
                             $sformatf("KEYS_IN[%0d]", stream));
      u_host.expect_register(REG_RESULTS_OUT + 12'(4 * stream),
                             stream < STREAMS ? 32'(results_received[stream]) : 0,
                             $sformatf("RESULTS_OUT[%0d]", stream));
    end
    u_host.expect_register(REG_HITS, 32'(scoreboard.hits), "HITS");
    u_host.expect_register(REG_MISSES, 32'(scoreboard.misses), "MISSES");
    u_host.expect_register(REG_LOOKUP_ERRORS, 32'(scoreboard.lookup_errors), "LOOKUP_ERRORS");
  endtask

  task automatic check_groups();
    logic [31:0] free;
    logic [31:0] allocated;
    logic [31:0] quarantined;
    u_host.read_group_snapshot(free, allocated, quarantined);
    if (free + allocated + quarantined != GROUPS) begin
      tb_error($sformatf("groups free %0d + allocated %0d + quarantined %0d != %0d", free, allocated, quarantined,
                         GROUPS));
    end
    if (table_is_static && allocated != 0) tb_error($sformatf("%0d groups allocated with a static table", allocated));
  endtask

  task automatic end_checks();
    drain();
    check_counters();
    check_groups();
    if (table_is_static && mem_writes != 0) tb_error($sformatf("%0d memory writes with a static table", mem_writes));
    if (scoreboard.checked[0] == 0) tb_error("no result was checked");
    tb_note($sformatf("results %0d (hit %0d, miss %0d, error %0d), memory reads %0d, read latency mean %0d max %0d",
                      scoreboard.hits + scoreboard.misses + scoreboard.lookup_errors, scoreboard.hits,
                      scoreboard.misses, scoreboard.lookup_errors, mem_reads,
                      mem_reads > 0 ? mem_read_latency_sum / mem_reads : 0, mem_read_latency_max));
  endtask

  // Common start: reset, registers, and a table with the given routes per VRF
  task automatic start_static(int unsigned medium_count, int unsigned group_count, bit with_file);
    set_defaults();
    release_reset();
    configure();
    choose_vrfs();
    if (with_file) read_route_file("routes_directed.txt");
    foreach (table_vrfs[index]) generate_routes(4'(table_vrfs[index]), medium_count, group_count);
    load_table();
  endtask

  function automatic real keys_per_cycle(int unsigned first_stream, int unsigned last_stream);
    longint unsigned total;
    longint unsigned first;
    longint unsigned last;
    total = 0;
    first = '1;
    last = 0;
    for (int stream = first_stream; stream <= last_stream; stream++) begin
      if (keys_accepted[stream] == 0) continue;
      total += keys_accepted[stream];
      if (first_accept_cycle[stream] < first) first = first_accept_cycle[stream];
      if (last_accept_cycle[stream] > last) last = last_accept_cycle[stream];
    end
    if (total == 0) return 0.0;
    return real'(total) / real'(last - first + 1);
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // Direct entries only
  task automatic test_static_direct();
    logic [1:0] resp;
    start_static(300, 0, 0);
    set_enable(1);

    // Base registers are locked while enabled
    u_host.write(REG_TABLE_BASE, 32'(table_base + 1), resp);
    if (resp !== AXI_RESP_SLVERR) tb_error($sformatf("TABLE_BASE write while enabled got %b", resp));
    u_host.expect_register(REG_TABLE_BASE, 32'(table_base), "TABLE_BASE after a refused write");

    for (int stream = 0; stream < STREAMS; stream++) queue_random_keys(stream, 6_000, 0, 15);
    repeat ($urandom_range(1_000, 3_000)) @(posedge clk);

    // No key is taken after the B response that clears ENABLE; keys in flight finish
    set_enable(0);
    for (int waited = 0; waited < 400 || (scoreboard.outstanding() != 0 && waited < 20_000); waited++) begin
      @(posedge clk);
      if (|(key_tvalid & key_tready)) tb_error("a key was taken after ENABLE was cleared");
    end
    if (scoreboard.outstanding() != 0) tb_error("lookups in flight did not finish after ENABLE was cleared");
    set_enable(1);
    end_checks();
  endtask

  // Direct and group entries, junk in invalid entries and pointers inside groups
  task automatic test_static_group(int unsigned key_count);
    longint unsigned slot;
    logic [31:0]     planted[4];
    logic [3:0]      planted_vrf[4];
    image.junk_invalid = 1;
    reserved_bits_random = 1;
    start_static(200, 60, 1);
    foreach (planted[index]) begin
      slot = image.group_slots[$urandom_range(image.group_slots.size() - 1)];
      planted[index] = {slot[23:0], 8'($urandom())};
      planted_vrf[index] = slot[27:24];
      image.plant_nested_pointer(slot[27:24], planted[index], mem_store);
    end
    set_enable(1);
    queue_boundary_keys(0);
    foreach (planted[index]) queue_key(STREAMS - 1, planted_vrf[index], planted[index]);
    for (int stream = 0; stream < STREAMS; stream++) queue_random_keys(stream, key_count, 35, 10);
    end_checks();
  endtask

  // Register values that a reset sets, read before the table is configured
  task automatic check_reset_values();
    u_host.expect_register(REG_ID, ID_VALUE, "ID after reset");
    u_host.expect_register(REG_BUILD, {SPEC_VERSION, 8'(VRFS), 8'(STREAMS)}, "BUILD after reset");
    u_host.expect_register(REG_GROUP_COUNT, 32'(GROUPS), "GROUP_COUNT after reset");
    u_host.expect_register(REG_CTRL, 32'h0, "CTRL after reset");
    u_host.expect_register(REG_TABLE_BASE, 32'h0, "TABLE_BASE after reset");
    u_host.expect_register(REG_GROUP_BASE, 32'h0, "GROUP_BASE after reset");
    u_host.expect_register(REG_CMD_CTRL, 32'h0, "CMD_CTRL after reset");
    u_host.expect_register(REG_CMD_PREFIX, 32'h0, "CMD_PREFIX after reset");
    u_host.expect_register(REG_CMD_NEXT_HOP, 32'h0, "CMD_NEXT_HOP after reset");
    u_host.expect_register(REG_CMD_COVER_NEXT_HOP, 32'h0, "CMD_COVER_NEXT_HOP after reset");
    u_host.expect_register(REG_CMD_PUSH, 32'h0, "CMD_PUSH after reset");
    u_host.expect_register(REG_CMD_LEVEL, 32'h0, "CMD_LEVEL after reset");
    u_host.expect_register(REG_STATUS_POP, 32'h0, "STATUS_POP after reset");
    u_host.expect_register(REG_INT_STATUS, 32'h0, "INT_STATUS after reset");
    for (int vrf = 0; vrf < VRF_LIMIT; vrf++) begin
      u_host.expect_register(REG_DEFAULT_ROUTE + 12'(4 * vrf), 32'h0, $sformatf("DEFAULT_ROUTE[%0d] after reset", vrf));
    end
    for (int stream = 0; stream < STREAM_LIMIT; stream++) begin
      u_host.expect_register(REG_KEYS_IN + 12'(4 * stream), 32'h0, $sformatf("KEYS_IN[%0d] after reset", stream));
      u_host.expect_register(REG_RESULTS_OUT + 12'(4 * stream), 32'h0,
                             $sformatf("RESULTS_OUT[%0d] after reset", stream));
    end
    u_host.expect_register(REG_HITS, 32'h0, "HITS after reset");
    u_host.expect_register(REG_MISSES, 32'h0, "MISSES after reset");
    u_host.expect_register(REG_LOOKUP_ERRORS, 32'h0, "LOOKUP_ERRORS after reset");
    for (int code = 0; code < 5; code++) begin
      u_host.expect_register(REG_CMD_DONE + 12'(4 * code), 32'h0, $sformatf("CMD_DONE[%0d] after reset", code));
    end
    u_host.expect_register(REG_GROUPS_ALLOCATED, 32'h0, "GROUPS_ALLOCATED before the first GROUPS_FREE read");
    u_host.expect_register(REG_GROUPS_QUARANTINED, 32'h0, "GROUPS_QUARANTINED before the first GROUPS_FREE read");
    u_host.expect_register(REG_GROUPS_LOST, 32'h0, "GROUPS_LOST after reset");
  endtask

  // From random register state. rst_n falls before the first rising edge,
  // and a key, a read and a write wait on their ports when it rises.
  task automatic test_random_init(int unsigned key_count);
    localparam logic [31:0] FIRST_DEST[STREAM_LIMIT] = '{32'h0A01_02C8, 32'h0A01_0282};
    logic            [31:0] status;
    logic            [ 1:0] read_resp;
    logic            [ 1:0] write_resp;
    longint unsigned        slot;
    logic            [31:0] planted[4];
    logic            [ 3:0] planted_vrf[4];
    bit                     clash;
    image.junk_invalid = 1;
    reserved_bits_random = 1;
    set_defaults();
    wait (rising_edge_seen || reset_window_open);
    if (!reset_before_first_edge || rst_n !== 1'b0) tb_error("rst_n did not fall before the first rising edge");

    // On the bus from the first edge, through the reset
    for (int stream = 0; stream < STREAMS; stream++) begin
      source_gap_percent[stream] = 0;
      queue_key(stream, 4'd0, FIRST_DEST[stream]);
    end
    repeat (3) @(posedge clk);
    if (!(&key_tvalid)) tb_error($sformatf("key valid %b before release", key_tvalid));

    // Release between edges; the accesses start in the first cycle after it
    #1 rst_n = 1'b1;
    fork
      u_host.read(REG_STATUS, status, read_resp);
      u_host.write(REG_INT_ENABLE, 32'h7, write_resp);
    join
    if (read_resp !== AXI_RESP_OKAY || status !== 32'h1) begin
      tb_error($sformatf("STATUS read in the first cycle after reset gave 0x%08h, response %b", status, read_resp));
    end
    if (write_resp !== AXI_RESP_OKAY) begin
      tb_error($sformatf("INT_ENABLE write in the first cycle after reset got %b", write_resp));
    end
    u_host.expect_register(REG_INT_ENABLE, 32'h7, "INT_ENABLE written in the first cycle after reset");
    if (irq !== 1'b0) tb_error("irq_o high after reset with every interrupt enabled");
    check_reset_values();
    if (reset_samples == 0) tb_error("no clock edge fell inside the reset");

    // Sweep, then one snapshot of the empty allocator
    u_host.wait_alloc_ready();
    u_host.expect_register(REG_STATUS, 32'h3, "STATUS after the sweep");
    check_groups();

    configure();
    choose_vrfs();
    read_route_file("routes_directed.txt");
    foreach (table_vrfs[index]) generate_routes(4'(table_vrfs[index]), 200, 60);
    load_table();
    foreach (planted[index]) begin
      do begin
        slot = image.group_slots[$urandom_range(image.group_slots.size() - 1)];
        planted[index] = {slot[23:0], 8'($urandom())};
        planted_vrf[index] = slot[27:24];
        clash = 0;
        foreach (FIRST_DEST[stream]) clash |= planted_vrf[index] == 0 && planted[index] == FIRST_DEST[stream];
      end while (clash);
      image.plant_nested_pointer(slot[27:24], planted[index], mem_store);
    end

    // The waiting keys are taken only once ENABLE is set
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (keys_accepted[stream] != 0) tb_error($sformatf("stream %0d took a key before ENABLE was set", stream));
      if (!key_tvalid[stream]) tb_error($sformatf("stream %0d key left the bus before ENABLE was set", stream));
      source_gap_percent[stream] = 20;
    end
    set_enable(1);
    queue_boundary_keys(0);
    foreach (planted[index]) queue_key(STREAMS - 1, planted_vrf[index], planted[index]);
    for (int stream = 0; stream < STREAMS; stream++) queue_random_keys(stream, key_count, 35, 10);
    end_checks();
    u_host.expect_register(REG_STATUS, 32'h3, "STATUS once drained");
  endtask

  // Responses far out of order
  task automatic test_reorder();
    start_static(200, 60, 0);
    set_enable(1);

    tb_note("responses in reverse order of their reads");
    mem_latency_mode = LATENCY_DESCENDING;
    mem_latency_min = 1;
    mem_latency_max = 300;
    for (int stream = 0; stream < STREAMS; stream++) queue_random_keys(stream, 3_000, 30, 10);
    drain();

    tb_note("latency uniform from 1 to 600 cycles, address channels throttled");
    mem_latency_mode = LATENCY_UNIFORM;
    mem_latency_max = 600;
    mem_ar_ready_percent = 50;
    for (int stream = 0; stream < STREAMS; stream++) queue_random_keys(stream, 4_000, 30, 10);
    drain();

    // Enough reads in flight to use up the slots and press on the read IDs
    tb_note("latency uniform from 800 to 1,600 cycles at full rate");
    set_full_rate();
    mem_latency_min = 800;
    mem_latency_max = 1_600;
    for (int stream = 0; stream < STREAMS; stream++) queue_random_keys(stream, 6_000, 30, 10);
    end_checks();
  endtask

  // One result stream held while the other runs at full rate
  task automatic test_backpressure();
    longint unsigned start_keys;
    longint unsigned start_cycle;
    longint unsigned held_keys;
    real             rate;
    if (STREAMS < 2) begin
      tb_error("backpressure needs two streams");
      return;
    end
    start_static(200, 60, 0);
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min = 100;
    sink_hold[1] = 1;
    queue_random_keys(0, 30_000, 30, 10);
    queue_random_keys(1, 3_000, 30, 10);
    set_enable(1);

    // Stream 1 fills its slots first; then stream 0 is measured
    while (keys_accepted[0] < 2_000) @(posedge clk);
    start_keys = keys_accepted[0];
    start_cycle = cycle;
    held_keys = keys_accepted[1];
    repeat (20_000) @(posedge clk);
    rate = real'(keys_accepted[0] - start_keys) / real'(cycle - start_cycle);
    $display("FIGURE backpressure stream0_keys_per_cycle=%0.4f window=%0d stream1_taken_while_held=%0d", rate,
             cycle - start_cycle, keys_accepted[1] - held_keys);
    if (rate < 0.98) tb_error($sformatf("stream 0 took %0.4f keys per cycle while stream 1 was held", rate));
    if (results_received[1] != 0) tb_error("stream 1 delivered a result while its sink was held");

    sink_hold[1] = 0;
    end_checks();
  endtask

  // Errors on the first-level reads of some beats
  task automatic test_slverr_first();
    start_static(200, 60, 0);
    foreach (image.first_level[slot]) begin
      if ($urandom_range(99) < 4) begin
        mem_read_error_beat[image.first_level_address(slot) >> 5] = $urandom_range(3) == 0 ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      end
    end
    check_lookup_errors();
  endtask

  // Errors on group reads of some beats
  task automatic test_slverr_group();
    start_static(200, 60, 0);
    foreach (image.group_slots[index]) begin
      if ($urandom_range(99) < 40) begin
        mem_read_error_beat[image.group_address(image.group_of[image.group_slots[index]], 8'($urandom())) >> 5] =
            $urandom_range(3) == 0 ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      end
    end
    check_lookup_errors();
  endtask

  task automatic check_lookup_errors();
    logic [31:0] status;
    u_host.write_ok(REG_INT_ENABLE, 32'h4);
    set_enable(1);
    for (int stream = 0; stream < STREAMS; stream++) queue_random_keys(stream, 6_000, 40, 5);
    end_checks();
    if (scoreboard.lookup_errors == 0) tb_error("no lookup met an injected error");
    u_host.read_ok(REG_INT_STATUS, status);
    if (!status[2]) tb_error("INT_STATUS.LOOKUP_ERROR not set after error results");
    if (!irq) tb_error("irq_o low with LOOKUP_ERROR set and enabled");
    u_host.write_ok(REG_INT_STATUS, 32'h4);
    repeat (4) @(posedge clk);
    u_host.read_ok(REG_INT_STATUS, status);
    if (status[2]) tb_error("INT_STATUS.LOOKUP_ERROR not cleared by writing 1");
    if (irq) tb_error("irq_o still high after LOOKUP_ERROR was cleared");
  endtask

  // Reset in mid-traffic, then an access on every port in the first cycle after it
  task automatic test_reset_traffic();
    int unsigned hold;
    logic [31:0] data;
    logic [1:0]  write_resp;
    logic [1:0]  read_resp;
    start_static(200, 60, 0);
    mem_reset_inject = 1;
    set_enable(1);
    for (int stream = 0; stream < STREAMS; stream++) queue_random_keys(stream, 20_000, 30, 10);

    for (int round = 0; round < 3; round++) begin
      repeat ($urandom_range(1_500, 4_000)) @(posedge clk);
      if (scoreboard.outstanding() == 0) tb_error("reset was not applied in mid-traffic");
      hold = round == 1 ? 1 : $urandom_range(2, 20);
      tb_note($sformatf("reset for %0d cycles with %0d lookups in flight", hold, scoreboard.outstanding()));
      // Gaps are stopped and allowed to run out, so a key is on the bus at release
      for (int stream = 0; stream < STREAM_LIMIT; stream++) source_gap_percent[stream] = 0;
      repeat (source_gap_max[0] + 2) @(posedge clk);
      assert_reset();
      repeat (hold) @(posedge clk);
      mem_store.clear();

      // Keys, R and B are on the bus at release, and control accesses start
      // in the first cycle after it
      #1;
      if (!(&key_tvalid && &rvalid && &bvalid)) begin
        tb_error($sformatf("at release key valid %b, R valid %b, B valid %b are not all high", key_tvalid, rvalid,
                           bvalid));
      end
      rst_n = 1'b1;
      fork
        u_host.read(REG_ID, data, read_resp);
        u_host.write(REG_INT_ENABLE, 32'h5, write_resp);
      join
      if (read_resp !== AXI_RESP_OKAY || data !== ID_VALUE) begin
        tb_error($sformatf("ID read in the first cycle after reset gave 0x%08h, response %b", data, read_resp));
      end
      if (write_resp !== AXI_RESP_OKAY) tb_error($sformatf("write in the first cycle after reset got %b", write_resp));
      u_host.expect_register(REG_INT_ENABLE, 32'h5, "INT_ENABLE written in the first cycle after reset");
      u_host.expect_register(REG_CTRL, 32'h0, "CTRL after reset");
      u_host.expect_register(REG_TABLE_BASE, 32'h0, "TABLE_BASE after reset");
      if (keys_accepted[0] != 0) tb_error("a key was taken after reset before ENABLE was set");
      configure();
      write_table();
      for (int stream = 0; stream < STREAM_LIMIT; stream++) source_gap_percent[stream] = 20;
      set_enable(1);
    end
    end_checks();
  endtask

  // Unblocked lookups one at a time, timed against their own memory latency
  task automatic test_latency();
    logic [3:0]      vrf;
    logic [31:0]     dest;
    longint unsigned expected_beat;
    longint          worst;
    longint          excess;
    longint          group_worst;
    longint unsigned results_before;
    int unsigned     measured;
    start_static(200, 60, 0);
    set_full_rate();
    scoreboard.log_latency = 1;
    mem_log_reads = 1;
    set_enable(1);
    worst = 0;
    group_worst = 0;
    measured = 0;

    for (int phase = 0; phase < 3; phase++) begin
      mem_latency_mode = phase == 1 ? LATENCY_FIXED : LATENCY_UNIFORM;
      mem_latency_min = phase == 2 ? 1 : 40;
      mem_latency_max = 250;
      for (int index = 0; index < 120; index++) begin
        bit group_key;
        group_key = index % 6 == 5;
        vrf = pick_vrf();
        dest = pick_dest(vrf, group_key ? KEY_GROUP : KEY_DIRECT);
        if (image.is_extended(vrf, dest) != group_key) continue;
        expected_beat = image.first_level_beat(vrf, dest);
        mem_read_log.delete();
        results_before = results_received[0];
        queue_key(0, vrf, dest);
        while (results_received[0] == results_before) @(posedge clk);
        if (mem_read_log.size() != (group_key ? 2 : 1) || mem_read_log[0].beat != expected_beat) begin
          tb_error($sformatf("lookup of %s made %0d reads, first of beat 0x%0h, expected beat 0x%0h",
                             address_text(dest), mem_read_log.size(),
                             mem_read_log.size() > 0 ? mem_read_log[0].beat : 0, expected_beat));
          continue;
        end
        excess = scoreboard.latency_log[$].result_cycle - scoreboard.latency_log[$].accept_cycle -
            mem_read_log[0].latency;
        if (group_key) begin
          excess -= mem_read_log[1].latency;
          if (excess > group_worst) group_worst = excess;
        end else begin
          measured++;
          if (excess > worst) worst = excess;
          if (excess > 16) begin
            tb_error($sformatf("lookup of %s took %0d cycles beyond its memory latency of %0d", address_text(dest),
                               excess, mem_read_log[0].latency));
          end
        end
        repeat ($urandom_range(0, 4)) @(posedge clk);
      end
    end
    $display("FIGURE lookup_latency direct_lookups=%0d worst_beyond_memory=%0d limit=16 group_worst_beyond_both_reads=%0d",
             measured, worst, group_worst);
    if (measured < 200) tb_error($sformatf("only %0d direct lookups were timed", measured));
    end_checks();
  endtask

  // 100,000 keys, 30% in groups, latency uniform 40 to 250, sinks always ready
  task automatic test_throughput(int unsigned stream_count);
    real         rate;
    logic [3:0]  vrf;
    logic [31:0] dest;
    bit          group_key;
    start_static(400, 200, 0);
    set_full_rate();
    group_keys_queued = 0;
    keys_queued = 0;
    for (int index = 0; index < 100_000; index++) begin
      group_key = $urandom_range(999) < 300;
      do begin
        vrf = pick_vrf();
        dest = pick_dest(vrf, group_key ? KEY_GROUP : KEY_DIRECT);
      end while (image.is_extended(vrf, dest) != group_key);
      queue_key(index % stream_count, vrf, dest);
    end
    set_enable(1);
    drain();
    rate = keys_per_cycle(0, STREAM_LIMIT - 1);
    $display("FIGURE throughput streams=%0d keys=%0d group_fraction=%0.3f keys_per_cycle=%0.4f target=0.98",
             stream_count, keys_queued, real'(group_keys_queued) / real'(keys_queued), rate);
    $display("FIGURE throughput lookup_latency_mean=%0d max=%0d read_latency_mean=%0d max=%0d",
             scoreboard.latency_sum / (scoreboard.hits + scoreboard.misses + scoreboard.lookup_errors),
             scoreboard.latency_max, mem_read_latency_sum / mem_reads, mem_read_latency_max);
    if (rate < 0.98) tb_error($sformatf("throughput %0.4f keys per cycle is below 0.98", rate));
    end_checks();
  endtask

  // Default route added, changed and deleted under traffic
  task automatic test_default_route();
    logic [3:0]  vrf;
    logic [23:0] next_hop;
    start_static(150, 40, 0);
    table_is_static = 0;
    set_enable(1);
    u_host.poll_enable = 1;
    fork
      u_host.poll_statuses();
    join_none
    for (int stream = 0; stream < STREAMS; stream++) queue_random_keys(stream, 12_000, 20, 50);

    for (int round = 0; round < 2 * VRFS && round < 6; round++) begin
      vrf = round % 2 == 0 ? 4'd0 : 4'(VRFS - 1);
      next_hop = 24'($urandom_range(1, 24'hFF_FFFF));
      repeat ($urandom_range(200, 800)) @(posedge clk);
      u_host.add_route('{vrf: vrf, prefix: 0, length: 0, next_hop: next_hop});
      u_host.wait_commands();
      u_host.expect_register(REG_DEFAULT_ROUTE + 12'(4 * vrf), {1'b1, 7'h0, next_hop}, "DEFAULT_ROUTE after add");
      repeat ($urandom_range(200, 800)) @(posedge clk);
      next_hop = 24'($urandom_range(1, 24'hFF_FFFF));
      u_host.add_route('{vrf: vrf, prefix: 0, length: 0, next_hop: next_hop});
      repeat ($urandom_range(100, 400)) @(posedge clk);
      u_host.delete_route(vrf, 0, 0);
      u_host.delete_route(vrf, 0, 0);
      u_host.wait_commands();
      u_host.expect_register(REG_DEFAULT_ROUTE + 12'(4 * vrf), 32'h0, "DEFAULT_ROUTE after delete");
    end

    // Rejected forms: a prefix with a length of 0, and a VRF beyond the build
    u_host.add_route('{vrf: 0, prefix: 32'h0A00_0000, length: 0, next_hop: 24'h1});
    if (VRFS < VRF_LIMIT) u_host.add_route('{vrf: 4'(VRFS), prefix: 0, length: 0, next_hop: 24'h2});
    u_host.add_route('{vrf: 0, prefix: 0, length: 0, next_hop: 24'h3});
    u_host.wait_commands();
    u_host.expect_register(REG_DEFAULT_ROUTE, {1'b1, 7'h0, 24'h3}, "DEFAULT_ROUTE[0] at the end");
    end_checks();
    if (scoreboard.default_hits == 0) tb_error("no lookup returned a default route");
    tb_note($sformatf("%0d results from a default route", scoreboard.default_hits));
    for (int code = 0; code < 5; code++) begin
      u_host.expect_register(REG_CMD_DONE + 12'(4 * code), model.status_count[code], $sformatf("CMD_DONE[%0d]", code));
    end
  endtask

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------
  // Every test runs in a process of its own, so that no simulator has to
  // build one routine that holds all of them
`define AKS_TB_TEST(label, call) \
  initial begin : run_``label \
    wait (test_ready); \
    if (test_name == `"label`") begin \
      test_claimed = 1; \
      call; \
      finish_test(); \
    end \
  end

  `AKS_TB_TEST(static_direct, test_static_direct())
  `AKS_TB_TEST(static_group, test_static_group(8_000))
  `AKS_TB_TEST(random_init, test_random_init(3_000))
  `AKS_TB_TEST(reorder, test_reorder())
  `AKS_TB_TEST(backpressure, test_backpressure())
  `AKS_TB_TEST(slverr_first, test_slverr_first())
  `AKS_TB_TEST(slverr_group, test_slverr_group())
  `AKS_TB_TEST(reset_traffic, test_reset_traffic())
  `AKS_TB_TEST(latency, test_latency())
  `AKS_TB_TEST(throughput, test_throughput(STREAMS))
  `AKS_TB_TEST(throughput_one, test_throughput(1))
  `AKS_TB_TEST(default_route, test_default_route())
