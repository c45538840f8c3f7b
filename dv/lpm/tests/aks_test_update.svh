// ============================================================================
// aks_test_update.svh
// Update-path tests of the top-level testbench
// ============================================================================

  // --------------------------------------------------------------------------
  // Update test state
  // --------------------------------------------------------------------------
  typedef struct {
    logic [3:0]  vrf;
    logic [31:0] prefix;
    int unsigned length;
  } key_region_t;

  typedef enum int {
    REQUEST_ADD,
    REQUEST_DELETE,
    REQUEST_READ,
    REQUEST_EXPECT_REGISTER,
    REQUEST_CHECK_GROUPS,
    REQUEST_EXPECT_GROUPS,
    REQUEST_READ_GROUPS
  } request_kind_e;

  typedef struct {
    request_kind_e kind;
    route_t        route;
    logic [11:0]   address;
    logic [31:0]   value;
    string         where;
    int unsigned   counts[3];
  } request_t;

  request_t    update_requests[$];
  int unsigned update_tickets;
  int unsigned update_served;
  logic [95:0] update_answers [int unsigned];

  localparam int unsigned COUNT_WATCH_GAP = 600;
  localparam int unsigned RESULT_GAP_LIMIT = 5_000;
  localparam int unsigned QUARANTINE_DRAIN_LIMIT = 60_000;

  bit                    update_trace;
  bit                    update_poll_on;
  bit                    update_traffic_on;
  bit                    update_count_watch_on;
  bit                    update_result_watch_on;
  bit              [1:0] update_traffic_streams = 2'b11;
  bit                    update_threads_started;
  int unsigned           update_allowed                 [int unsigned];
  int unsigned           update_pop_order               [$];
  int unsigned           update_pop_position            [int unsigned];
  cmd_status_e           update_code                    [int unsigned];
  key_region_t           update_regions                 [$];
  bit                    update_avoid                   [longint unsigned];
  int unsigned           update_lost_expected;
  int unsigned           update_extra_allocated;
  longint unsigned       update_last_result_cycle;
  longint unsigned       update_result_gap_max;

  // --------------------------------------------------------------------------
  // Addresses and entries
  // --------------------------------------------------------------------------
  function automatic logic [31:0] ip(int unsigned a, int unsigned b, int unsigned c, int unsigned d);
    return {8'(a), 8'(b), 8'(c), 8'(d)};
  endfunction

  function automatic logic [3:0] update_vrf(int unsigned wanted);
    return VRFS > 1 ? 4'(wanted % VRFS) : 4'd0;
  endfunction

  function automatic longint unsigned update_table_beat(logic [3:0] vrf, logic [31:0] dest);
    return {35'h0, table_base, VRFS > 1 ? vrf : 4'd0, dest[31:11]};
  endfunction

  function automatic longint unsigned update_entry_address(logic [3:0] vrf, logic [31:0] dest);
    return {30'h0, table_base, VRFS > 1 ? vrf : 4'd0, dest[31:8], 2'b00};
  endfunction

  function automatic entry_word_t update_entry(logic [3:0] vrf, logic [31:0] dest);
    return mem_store.read_entry(update_entry_address(vrf, dest));
  endfunction

  // Group behind a first-level entry, or -1 when the entry is not a pointer
  function automatic int update_group_of(logic [3:0] vrf, logic [31:0] dest);
    entry_word_t entry;
    entry = update_entry(vrf, dest);
    return entry[31:30] == 2'b11 ? int'(entry[15:0]) : -1;
  endfunction

  function automatic longint unsigned update_group_beat(int unsigned group, logic [7:0] low);
    return {35'h0, group_base, 16'(group), low[7:3]};
  endfunction

  function automatic int unsigned update_port(longint unsigned beat);
    return port_of_address(34'(beat << 5));
  endfunction

  function automatic entry_word_t update_direct(int unsigned depth, logic [23:0] next_hop);
    return {1'b1, 1'b0, 6'(depth), next_hop};
  endfunction

  function automatic route_t update_route(logic [3:0] vrf, logic [31:0] prefix, int unsigned length,
                                          logic [23:0] next_hop);
    route_t route;
    route.vrf = vrf;
    route.prefix = prefix & prefix_mask(length);
    route.length = 6'(length);
    route.next_hop = next_hop;
    return route;
  endfunction

  function automatic logic [23:0] update_next_hop();
    return 24'($urandom_range(1, 24'hFF_FFFF));
  endfunction

  // Routes of one VRF's current set, of the given length or longer
  function automatic void update_collect(logic [3:0] vrf, int unsigned min_length, ref route_t found[$]);
    logic [41:0] key;
    found.delete();
    foreach (model.current[route]) begin
      key = route[41:0];
      if (key[41:38] == vrf && key[37:32] >= min_length) begin
        found.push_back(update_route(vrf, key[31:0], key[37:32], model.current[route]));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Commands and statuses
  // --------------------------------------------------------------------------
  task automatic update_add(logic [3:0] vrf, logic [31:0] prefix, int unsigned length, logic [23:0] next_hop = 0);
    request_t    request;
    logic [95:0] answer;
    request.kind  = REQUEST_ADD;
    request.route = update_route(vrf, prefix, length, next_hop == 0 ? update_next_hop() : next_hop);
    update_request(request, answer);
  endtask

  task automatic update_delete(logic [3:0] vrf, logic [31:0] prefix, int unsigned length);
    request_t    request;
    logic [95:0] answer;
    request.kind  = REQUEST_DELETE;
    request.route = update_route(vrf, prefix, length, 0);
    update_request(request, answer);
  endtask

  // The next command pushed must end with one of the given codes
  function automatic void update_allow_next(int unsigned codes);
    update_allowed[model.version_count] = codes;
  endfunction

  function automatic int unsigned code_bit(cmd_status_e code);
    return 1 << int'(code);
  endfunction

  function automatic int unsigned update_last_index();
    return model.version_count - 1;
  endfunction

  // The last command changed nothing, so its change leaves the route sets.
  // The old state is recorded at the command's own version, so every
  // version shows the route as it was.
  function automatic void update_forget_last(bit had_route, logic [23:0] old_next_hop);
    command_t command;
    command = model.commands[update_last_index()];
    model.record(command.vrf, command.prefix, command.length, had_route, old_next_hop);
  endfunction

  // An add that the test makes fail without any change
  task automatic update_add_refused(logic [3:0] vrf, logic [31:0] prefix, int unsigned length, cmd_status_e code,
                                    logic [23:0] next_hop = 0);
    bit                     had_route;
    logic            [23:0] old_next_hop;
    longint unsigned        key;
    key = aks_tb_ref_model::route_key(vrf, prefix & prefix_mask(length), length);
    had_route = model.current.exists(key);
    old_next_hop = had_route ? model.current[key] : 24'h0;
    update_allow_next(code_bit(code));
    update_add(vrf, prefix, length, next_hop);
    update_forget_last(had_route, old_next_hop);
  endtask

  function automatic void update_status_seen(logic [15:0] sequence_number, cmd_status_e code);
    int unsigned index;
    index = model.completed_prefix + int'(16'(sequence_number - model.completed_prefix[15:0]));
    if (index < model.version_count && !model.completed[index]) begin
      if (update_allowed.exists(index)) begin
        if (!update_allowed[index][int'(code)]) begin
          tb_error($sformatf(
                   "command %0d (%s %s/%0d) ended with %s, allowed mask 0x%0h",
                   sequence_number,
                   model.commands[index].op.name(),
                   address_text(
                       model.commands[index].prefix
                   ),
                   model.commands[index].length,
                   code.name(),
                   update_allowed[index]
                   ));
        end
        model.predicted[index] = code;
      end
      if (update_trace) begin
        tb_note($sformatf("status of command %0d: %s", sequence_number, code.name()));
      end
      update_pop_position[index] = update_pop_order.size();
      update_pop_order.push_back(index);
      update_code[index] = code;
    end
    model.complete(sequence_number, code);
  endfunction

  task automatic update_poll_statuses();
    logic [31:0] data;
    forever begin
      if (update_poll_on && rst_n && model.outstanding() > 0) begin
        u_host.read_ok(REG_STATUS_POP, data);
        if (data[31]) update_status_seen(data[15:0], cmd_status_e'(data[26:24]));
        else repeat (4) @(posedge clk);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  function automatic cmd_status_e update_code_of(int unsigned index);
    return update_code.exists(index) ? update_code[index] : cmd_status_e'(3'd7);
  endfunction

  // --------------------------------------------------------------------------
  // Lookup traffic
  // --------------------------------------------------------------------------
  function automatic void update_region(logic [3:0] vrf, logic [31:0] prefix, int unsigned length,
                                        int unsigned weight = 1);
    key_region_t region;
    region.vrf = vrf;
    region.prefix = prefix & prefix_mask(length);
    region.length = length;
    repeat (weight) update_regions.push_back(region);
  endfunction

  // Keys stay off a first-level beat, and so off the groups of its entries
  function automatic void update_avoid_beat(logic [3:0] vrf, logic [31:0] dest);
    update_avoid[update_table_beat(vrf, dest)] = 1;
  endfunction

  function automatic void update_avoid_range(logic [3:0] vrf, logic [31:0] prefix, int unsigned length);
    longint unsigned count;
    count = length >= 21 ? 1 : 64'h1 << (21 - length);
    for (longint unsigned beat = 0; beat < count; beat++) begin
      update_avoid_beat(vrf, (prefix & prefix_mask(length)) + 32'(beat << 11));
    end
  endfunction

  function automatic logic [63:0] update_key(logic [3:0] vrf, logic [31:0] dest);
    logic [3:0] field;
    field = VRFS == 1 ? 4'($urandom()) : vrf;
    return {12'h0, field, 16'($urandom()), dest};
  endfunction

  function automatic void update_send(int unsigned stream, logic [3:0] vrf, logic [31:0] dest, bit expect_error = 0);
    send_key(stream, update_key(vrf, dest), expect_error);
  endfunction

  function automatic bit update_pick(output logic [3:0] vrf, output logic [31:0] dest);
    key_region_t region;
    if (update_regions.size() == 0) return 0;
    repeat (16) begin
      region = update_regions[$urandom_range(update_regions.size()-1)];
      vrf = region.vrf;
      dest = region.prefix | ($urandom() & ~prefix_mask(region.length));
      if (!update_avoid.exists(update_table_beat(vrf, dest))) return 1;
    end
    return 0;
  endfunction

  task automatic update_feed_keys();
    logic [ 3:0] vrf;
    logic [31:0] dest;
    forever begin
      @(posedge clk);
      if (!update_traffic_on || !rst_n) continue;
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (!update_traffic_streams[stream]) continue;
        while (key_queue[stream].size() < 48) begin
          if (!update_pick(vrf, dest)) break;
          update_send(stream, vrf, dest);
        end
      end
    end
  endtask

  // Every address of a /24, or every step-th one, spread over the streams
  function automatic void update_sweep(logic [3:0] vrf, logic [31:0] slash24, int unsigned step = 1);
    for (int unsigned low = 0; low < 256; low += step) begin
      update_send(low % STREAMS, vrf, {slash24[31:8], 8'(low)});
    end
  endfunction

  // Results must keep flowing while lookups wait and no sink is held
  task automatic update_watch_results();
    longint unsigned seen;
    longint unsigned last;
    bit              held;
    last = 0;
    forever begin
      @(posedge clk);
      seen = 0;
      held = 0;
      for (int stream = 0; stream < STREAMS; stream++) begin
        seen += results_received[stream];
        held |= sink_hold[stream];
      end
      if (seen != last || scoreboard.outstanding() == 0 || held || !rst_n || !update_result_watch_on) begin
        last = seen;
        update_last_result_cycle = cycle;
      end else if (cycle - update_last_result_cycle > update_result_gap_max) begin
        update_result_gap_max = cycle - update_last_result_cycle;
        if (update_result_gap_max == RESULT_GAP_LIMIT + 1) begin
          tb_error($sformatf(
                   "no result for %0d cycles with %0d lookups in flight", RESULT_GAP_LIMIT, scoreboard.outstanding()));
        end
      end
    end
  endtask

  task automatic update_run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic update_drain();
    bit was_on;
    was_on = update_traffic_on;
    update_traffic_on = 0;
    drain();
    update_traffic_on = was_on;
  endtask

  // --------------------------------------------------------------------------
  // Group counts
  // --------------------------------------------------------------------------
  // One snapshot: GROUPS_FREE first, then the two counts it captured
  task automatic update_read_groups_now(output int unsigned free, output int unsigned allocated,
                                        output int unsigned quarantined);
    logic [31:0] value[3];
    u_host.read_group_snapshot(value[0], value[1], value[2]);
    free = value[0];
    allocated = value[1];
    quarantined = value[2];
  endtask

  task automatic update_check_sum(string where);
    int unsigned free;
    int unsigned allocated;
    int unsigned quarantined;
    update_read_groups_now(free, allocated, quarantined);
    if (free + allocated + quarantined != GROUPS) begin
      tb_error($sformatf(
               "%s: groups free %0d + allocated %0d + quarantined %0d != GROUP_COUNT %0d",
               where,
               free,
               allocated,
               quarantined,
               GROUPS
               ));
    end
  endtask

  bit update_count_busy;

  task automatic update_watch_counts();
    forever begin
      update_run(COUNT_WATCH_GAP);
      if (update_count_watch_on && rst_n) begin
        update_count_busy = 1;
        update_check_sum("periodic check");
        update_count_busy = 0;
      end
    end
  endtask

  // /24s of the route sets that hold a route longer than /24
  function automatic int unsigned update_groups_needed();
    bit          slots[longint unsigned];
    logic [41:0] key;
    foreach (model.current[route]) begin
      key = route[41:0];
      if (key[37:32] > 24) slots[{key[41:38], key[31:8]}] = 1;
    end
    return slots.num();
  endfunction

  task automatic update_wait_quarantine(output int unsigned free, output int unsigned allocated,
                                        output int unsigned quarantined, input longint unsigned limit);
    longint unsigned start;
    start = cycle;
    do begin
      update_read_groups_now(free, allocated, quarantined);
      if (quarantined == 0) return;
      update_run(100);
    end while (cycle - start < limit);
    tb_error($sformatf("%0d groups still quarantined %0d cycles after the last collapse", quarantined, limit));
  endtask

  // With no command outstanding, quarantine empties once lookups retire and
  // the allocated count follows from the route sets
  task automatic update_check_groups_now(string where);
    int unsigned free;
    int unsigned allocated;
    int unsigned quarantined;
    int unsigned expected;
    logic [31:0] lost;
    u_host.wait_commands();
    update_wait_quarantine(free, allocated, quarantined, QUARANTINE_DRAIN_LIMIT);
    expected = update_groups_needed() + update_extra_allocated;
    if (allocated != expected || free != GROUPS - expected || quarantined != 0) begin
      tb_error($sformatf(
               "%s: groups free %0d, allocated %0d, quarantined %0d; expected %0d allocated of %0d",
               where,
               free,
               allocated,
               quarantined,
               expected,
               GROUPS
               ));
    end
    u_host.read_ok(REG_GROUPS_LOST, lost);
    if (lost != update_lost_expected) begin
      tb_error($sformatf("%s: GROUPS_LOST reads %0d, expected %0d", where, lost, update_lost_expected));
    end
  endtask

  task automatic update_expect_groups_now(string where, int unsigned free, int unsigned allocated,
                                          int unsigned quarantined);
    int unsigned seen_free;
    int unsigned seen_allocated;
    int unsigned seen_quarantined;
    update_read_groups_now(seen_free, seen_allocated, seen_quarantined);
    if (seen_free != free || seen_allocated != allocated || seen_quarantined != quarantined) begin
      tb_error($sformatf(
               "%s: groups free %0d, allocated %0d, quarantined %0d; expected %0d, %0d, %0d",
               where,
               seen_free,
               seen_allocated,
               seen_quarantined,
               free,
               allocated,
               quarantined
               ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Host request server
  // --------------------------------------------------------------------------
  // Tests queue their host operations here and one thread performs them, so
  // every host task is expanded once in the compiled model, not at each call.
  task automatic update_request(input request_t request, output logic [95:0] answer);
    int unsigned ticket;
    ticket = update_tickets++;
    update_requests.push_back(request);
    while (update_served <= ticket) @(posedge clk);
    answer = update_answers[ticket];
    update_answers.delete(ticket);
  endtask

  task automatic update_serve();
    request_t    request;
    logic [95:0] answer;
    int unsigned free;
    int unsigned allocated;
    int unsigned quarantined;
    forever begin
      while (update_requests.size() == 0) @(posedge clk);
      request = update_requests[0];
      answer  = '0;
      case (request.kind)
        REQUEST_ADD: begin
          if (update_trace) tb_note($sformatf("push %0d: add %s", model.version_count, route_text(request.route)));
          u_host.add_route(request.route);
        end
        REQUEST_DELETE: begin
          if (update_trace) tb_note($sformatf("push %0d: delete %s", model.version_count, route_text(request.route)));
          u_host.delete_route(request.route.vrf, request.route.prefix, request.route.length);
        end
        REQUEST_READ: u_host.read_ok(request.address, answer[31:0]);
        REQUEST_EXPECT_REGISTER: u_host.expect_register(request.address, request.value, request.where);
        REQUEST_CHECK_GROUPS: update_check_groups_now(request.where);
        REQUEST_EXPECT_GROUPS: begin
          update_expect_groups_now(request.where, request.counts[0], request.counts[1], request.counts[2]);
        end
        default: begin
          update_read_groups_now(free, allocated, quarantined);
          answer = {quarantined, allocated, free};
        end
      endcase
      update_answers[update_served] = answer;
      void'(update_requests.pop_front());
      update_served++;
    end
  endtask

  task automatic update_read(input logic [11:0] address, output logic [31:0] data);
    request_t    request;
    logic [95:0] answer;
    request.kind = REQUEST_READ;
    request.address = address;
    update_request(request, answer);
    data = answer[31:0];
  endtask

  task automatic update_expect_register(input logic [11:0] address, input logic [31:0] value, input string name);
    request_t    request;
    logic [95:0] answer;
    request.kind = REQUEST_EXPECT_REGISTER;
    request.address = address;
    request.value = value;
    request.where = name;
    update_request(request, answer);
  endtask

  task automatic update_check_groups(string where);
    request_t    request;
    logic [95:0] answer;
    request.kind  = REQUEST_CHECK_GROUPS;
    request.where = where;
    update_request(request, answer);
  endtask

  task automatic update_expect_groups(string where, int unsigned free, int unsigned allocated,
                                      int unsigned quarantined);
    request_t    request;
    logic [95:0] answer;
    request.kind   = REQUEST_EXPECT_GROUPS;
    request.where  = where;
    request.counts = '{free, allocated, quarantined};
    update_request(request, answer);
  endtask

  task automatic update_read_groups(output int unsigned free, output int unsigned allocated,
                                    output int unsigned quarantined);
    request_t    request;
    logic [95:0] answer;
    request.kind = REQUEST_READ_GROUPS;
    update_request(request, answer);
    {quarantined, allocated, free} = answer;
  endtask

  // Direct routes written by the memory initialization, as a table that was
  // built before the test; routes longer than /24 are never preloaded, because
  // the allocator does not know their groups
  task automatic update_preload(route_t preload[$]);
    routes.delete();
    route_seen.delete();
    foreach (preload[index]) begin
      if (preload[index].length > 24) tb_error("a preloaded route is longer than /24");
      else void'(add_unique(preload[index]));
    end
    load_table();
  endtask

  // --------------------------------------------------------------------------
  // Start and end of every update test
  // --------------------------------------------------------------------------
  task automatic update_start();
    set_defaults();
    table_is_static = 0;
    update_regions.delete();
    update_avoid.delete();
    update_allowed.delete();
    update_pop_order.delete();
    update_pop_position.delete();
    update_code.delete();
    update_lost_expected   = 0;
    update_extra_allocated = 0;
    update_result_gap_max  = 0;
    release_reset();
    configure();
    mem_store.clear();
    model.clear();
    u_update_monitor.clear_statistics();
    u_host.poll_enable = 0;
    update_poll_on = 1;
    update_count_watch_on = 1;
    update_result_watch_on = 1;
    update_trace = $test$plusargs("UPDATE_TRACE");
    if (!update_threads_started) begin
      update_threads_started = 1;
      fork
        update_serve();
        update_poll_statuses();
        update_feed_keys();
        update_watch_counts();
        update_watch_results();
      join_none
    end
    set_enable(1);
  endtask

  task automatic update_finish();
    update_traffic_on = 0;
    u_host.wait_commands();
    drain();
    update_check_groups("end of test");
    check_counters();
    for (int code = 0; code < 5; code++) begin
      update_expect_register(REG_CMD_DONE + 12'(4 * code), model.status_count[code], $sformatf("CMD_DONE[%0d]", code));
    end
    if (scoreboard.checked[0] == 0) tb_error("no result was checked");
    if (u_update_monitor.strict_checked == 0) tb_error("the strict result window checked nothing");
    tb_note($sformatf(
            "%0d commands, %0d results checked (%0d in the strict window), longest result gap %0d",
            model.version_count,
            scoreboard.checked[0] + (STREAMS > 1 ? scoreboard.checked[1] : 0),
            u_update_monitor.strict_checked,
            update_result_gap_max
            ));
  endtask

  // ==========================================================================
  // Corner cases of the requirements
  // ==========================================================================
  // Default route added, changed and deleted under traffic, and deleted when absent
  task automatic test_update_default_route();
    logic [ 3:0] vrf;
    logic [ 3:0] other;
    logic [23:0] next_hop;
    update_start();
    vrf   = update_vrf(5);
    other = update_vrf(12);
    update_add(vrf, ip(10, 0, 0, 0), 12);
    update_add(vrf, ip(10, 1, 2, 128), 25);
    update_add(vrf, ip(11, 3, 4, 0), 26);
    if (VRFS > 1) update_add(other, ip(11, 0, 0, 0), 12);
    u_host.wait_commands();
    update_region(vrf, ip(10, 0, 0, 0), 7, 2);
    update_region(vrf, ip(10, 1, 2, 0), 24);
    update_region(vrf, ip(11, 3, 4, 0), 24);
    update_region(vrf, ip(12, 0, 0, 0), 8);
    update_region(other, ip(11, 0, 0, 0), 7);
    update_traffic_on = 1;
    update_run(1_000);
    update_expect_register(REG_DEFAULT_ROUTE + 12'(4 * vrf), 32'h0, "DEFAULT_ROUTE before any add");

    // Add, change, delete, and delete again
    next_hop = update_next_hop();
    update_add(vrf, 0, 0, next_hop);
    u_host.wait_commands();
    update_expect_register(REG_DEFAULT_ROUTE + 12'(4 * vrf), {1'b1, 7'h0, next_hop}, "DEFAULT_ROUTE after add");
    if (VRFS > 1) update_expect_register(REG_DEFAULT_ROUTE + 12'(4 * other), 32'h0, "DEFAULT_ROUTE of another VRF");
    update_run(1_000);
    next_hop = update_next_hop();
    update_add(vrf, 0, 0, next_hop);
    u_host.wait_commands();
    update_expect_register(REG_DEFAULT_ROUTE + 12'(4 * vrf), {1'b1, 7'h0, next_hop}, "DEFAULT_ROUTE after change");
    update_run(1_000);
    update_delete(vrf, 0, 0);
    u_host.wait_commands();
    update_expect_register(REG_DEFAULT_ROUTE + 12'(4 * vrf), 32'h0, "DEFAULT_ROUTE after delete");
    update_run(1_000);
    update_delete(vrf, 0, 0);
    u_host.wait_commands();
    if (update_code_of(update_last_index()) != ST_NOT_FOUND) tb_error("delete of an absent default not NOT_FOUND");

    // Back to back, between route commands, and in the other VRF
    for (int round = 0; round < 3; round++) begin
      update_add(vrf, 0, 0);
      update_add(vrf, ip(10, 1, 2, 64), 26);
      update_delete(vrf, 0, 0);
      update_delete(vrf, ip(10, 1, 2, 64), 26);
      update_add(vrf, 0, 0);
      if (VRFS > 1) update_add(other, 0, 0);
      update_run($urandom_range(0, 600));
    end
    u_host.wait_commands();
    update_run(1_000);
    update_finish();
  endtask

  // A /16 add over groups and deeper direct entries changes only shallower entries
  task automatic test_update_short_over_groups();
    logic [ 3:0] vrf;
    logic [31:0] group_slots[$];
    update_start();
    vrf = update_vrf(3);
    update_region(vrf, ip(10, 0, 0, 0), 14);
    update_region(vrf, ip(10, 1, 0, 0), 16, 3);
    update_traffic_on = 1;

    // A short add must not replace a group pointer
    update_add(vrf, ip(10, 1, 2, 128), 25);
    u_host.wait_commands();
    update_add(vrf, ip(10, 0, 0, 0), 12);
    u_host.wait_commands();
    if (update_group_of(vrf, ip(10, 1, 2, 0)) < 0) tb_error("a /12 add replaced the group pointer of 10.1.2.0/24");

    // Entries of depth 12, 14, 20, 22, 24 and groups below 10.1.0.0/16
    update_add(vrf, ip(10, 0, 0, 0), 14);
    update_add(vrf, ip(10, 1, 3, 0), 24);
    update_add(vrf, ip(10, 1, 3, 64), 26);
    update_add(vrf, ip(10, 1, 16, 0), 20);
    update_add(vrf, ip(10, 1, 16, 77), 32);
    update_add(vrf, ip(10, 1, 200, 0), 22);
    update_add(vrf, ip(10, 1, 5, 0), 24);
    update_add(vrf, ip(10, 1, 9, 0), 28);
    update_add(vrf, ip(10, 1, 255, 255), 32);
    u_host.wait_commands();
    group_slots = '{ip(10, 1, 2, 0), ip(10, 1, 3, 0), ip(10, 1, 16, 0), ip(10, 1, 9, 0), ip(10, 1, 255, 0)};
    foreach (group_slots[index]) update_region(vrf, group_slots[index], 24, 2);
    update_check_groups("before the /16 add");

    update_add(vrf, ip(10, 1, 0, 0), 16);
    u_host.wait_commands();
    update_check_groups("after the /16 add");
    foreach (group_slots[index]) update_sweep(vrf, group_slots[index]);
    for (int third = 0; third < 256; third++) update_sweep(vrf, ip(10, 1, third, 0), 64);
    update_drain();

    // Delete it again, with the /14 as cover, then move the cover
    update_delete(vrf, ip(10, 1, 0, 0), 16);
    u_host.wait_commands();
    foreach (group_slots[index]) update_sweep(vrf, group_slots[index], 3);
    update_add(vrf, ip(10, 1, 0, 0), 16);
    update_delete(vrf, ip(10, 0, 0, 0), 14);
    update_delete(vrf, ip(10, 1, 0, 0), 16);
    u_host.wait_commands();
    foreach (group_slots[index]) update_sweep(vrf, group_slots[index], 3);
    update_run(1_000);
    update_finish();
  endtask

  // The last route longer than /24 goes, the group collapses into quarantine,
  // stays there while held lookups may still use it, and is then freed
  task automatic test_update_collapse_quarantine();
    logic [ 3:0] vrf;
    logic [23:0] slash24_hop;
    update_start();
    vrf = update_vrf(9);
    slash24_hop = update_next_hop();
    update_add(vrf, ip(10, 2, 3, 0), 24, slash24_hop);
    update_add(vrf, ip(10, 2, 3, 64), 26);
    update_add(vrf, ip(10, 2, 3, 200), 30);
    u_host.wait_commands();
    update_expect_groups("one group", GROUPS - 1, 1, 0);
    update_region(vrf, ip(10, 2, 3, 0), 24, 4);
    update_region(vrf, ip(10, 2, 0, 0), 16);
    update_traffic_on = 1;
    update_run(1_000);

    // A delete that leaves a longer route does not collapse
    update_delete(vrf, ip(10, 2, 3, 200), 30);
    u_host.wait_commands();
    update_expect_groups("after a delete that leaves a /26", GROUPS - 1, 1, 0);

    // Hold every sink so lookups that read the pointer stay in flight
    for (int stream = 0; stream < STREAMS; stream++) sink_hold[stream] = 1;
    update_run(600);
    update_delete(vrf, ip(10, 2, 3, 64), 26);
    u_host.wait_commands();
    if (update_code_of(update_last_index()) != ST_OK) tb_error("collapsing delete did not end with OK");
    if (update_entry(vrf, ip(10, 2, 3, 0)) != update_direct(24, slash24_hop)) begin
      tb_error(
          $sformatf(
          "entry of 10.2.3.0/24 holds 0x%08h after the collapse, expected the /24", update_entry(vrf, ip(10, 2, 3, 0))
          ));
    end
    update_expect_groups("collapsed with lookups held", GROUPS - 1, 0, 1);
    update_run(2_000);
    update_expect_groups("still held", GROUPS - 1, 0, 1);
    for (int stream = 0; stream < STREAMS; stream++) sink_hold[stream] = 0;
    update_check_groups("after release");
    update_run(1_000);
    update_finish();
  endtask

  // At GROUP_COUNT 16 the 17th group-creating add ends with NO_GROUP and writes nothing
  task automatic test_update_group_exhaustion();
    logic            [3:0] vrf;
    longint unsigned       writes_before;
    beat_data_t            beat_before;
    longint unsigned       beat;
    if (GROUPS != 16) begin
      tb_error($sformatf("group exhaustion runs with GROUP_COUNT 16, not %0d", GROUPS));
      return;
    end
    update_start();
    vrf = update_vrf(2);
    update_expect_register(REG_GROUP_COUNT, 32'd16, "GROUP_COUNT");
    update_expect_groups("after reset", 16, 0, 0);
    update_add(vrf, ip(10, 3, 0, 0), 16);
    for (int index = 0; index < 16; index++) update_add(vrf, ip(10, 3, index, 16), 28);
    u_host.wait_commands();
    update_expect_groups("all groups taken", 0, 16, 0);
    update_add(vrf, ip(10, 3, 5, 32), 28);
    u_host.wait_commands();
    update_region(vrf, ip(10, 3, 0, 0), 19, 3);
    update_region(vrf, ip(10, 3, 16, 0), 24);
    update_traffic_on = 1;
    update_run(500);

    beat = update_table_beat(vrf, ip(10, 3, 16, 0));
    beat_before = mem_store.read_beat(beat);
    writes_before = u_update_monitor.writes_issued;
    update_add_refused(vrf, ip(10, 3, 16, 64), 26, ST_NO_GROUP);
    u_host.wait_commands();
    if (u_update_monitor.writes_issued != writes_before) begin
      tb_error($sformatf("an add refused with NO_GROUP made %0d writes", u_update_monitor.writes_issued - writes_before
               ));
    end
    if (mem_store.read_beat(beat) != beat_before) tb_error("an add refused with NO_GROUP changed its beat");
    update_expect_groups("after NO_GROUP", 0, 16, 0);

    // Refused even while a quarantined group waits for held lookups
    for (int stream = 0; stream < STREAMS; stream++) sink_hold[stream] = 1;
    update_run(600);
    update_delete(vrf, ip(10, 3, 0, 16), 28);
    u_host.wait_commands();
    update_expect_groups("one group quarantined", 0, 15, 1);
    update_add_refused(vrf, ip(10, 3, 16, 64), 26, ST_NO_GROUP);
    u_host.wait_commands();
    update_expect_groups("NO_GROUP with a group in quarantine", 0, 15, 1);
    for (int stream = 0; stream < STREAMS; stream++) sink_hold[stream] = 0;
    update_check_groups("quarantine drained");

    // The freed group serves the retry
    update_add(vrf, ip(10, 3, 16, 64), 26);
    u_host.wait_commands();
    update_expect_groups("retry took the freed group", 0, 16, 0);
    for (int index = 0; index <= 16; index++) update_sweep(vrf, ip(10, 3, index, 0), 5);
    update_run(1_000);
    update_finish();
  endtask

  // Exhaustion at the full group count, run outside CI for its length
  task automatic test_update_exhaustion_full();
    logic [3:0] vrf;
    watchdog_cycles = 60_000_000;
    update_start();
    vrf = update_vrf(2);
    update_expect_groups("after reset", GROUPS, 0, 0);
    for (int index = 0; index < GROUPS; index++) begin
      while (model.outstanding() >= 12) @(posedge clk);
      update_add(vrf, {8'd10, 16'(index), 8'd16}, 28);
      if (index % 8192 == 8191) tb_note($sformatf("%0d groups taken", index + 1));
    end
    u_host.wait_commands();
    update_expect_groups("all groups taken", 0, GROUPS, 0);
    update_add_refused(vrf, ip(11, 0, 0, 64), 26, ST_NO_GROUP);
    u_host.wait_commands();
    update_expect_groups("after NO_GROUP", 0, GROUPS, 0);
    update_region(vrf, ip(10, 0, 0, 0), 8);
    update_region(vrf, ip(11, 0, 0, 0), 24);
    update_traffic_on = 1;
    update_run(2_000);
    update_finish();
  endtask

  // SLVERR on the group read of a lookup and on a group read of an update
  task automatic test_update_group_read_error();
    logic            [ 3:0] vrf;
    int                     group;
    longint unsigned        bad_beat;
    logic            [31:0] counter;
    longint unsigned        errors_before;
    update_start();
    vrf = update_vrf(4);
    update_add(vrf, ip(10, 4, 1, 0), 24);
    update_add(vrf, ip(10, 4, 1, 64), 26);
    update_add(vrf, ip(10, 4, 1, 192), 27);
    update_add(vrf, ip(10, 4, 0, 0), 20);
    u_host.wait_commands();
    update_region(vrf, ip(10, 4, 0, 0), 16);
    update_region(vrf, ip(10, 7, 0, 0), 16);
    update_traffic_on = 1;
    group = update_group_of(vrf, ip(10, 4, 1, 0));
    if (group < 0) begin
      tb_error("10.4.1.0/24 has no group after adds of a /26 and a /27");
      return;
    end

    // Lookups of the failing beat return a memory error, the rest of the group is fine
    update_avoid_beat(vrf, ip(10, 4, 1, 0));
    update_drain();
    bad_beat = update_group_beat(group, 8'd64);
    mem_read_error_beat[bad_beat] = AXI_RESP_SLVERR;
    errors_before = scoreboard.lookup_errors;
    for (int round = 0; round < 3; round++) begin
      for (int low = 0; low < 256; low++) update_send(low % STREAMS, vrf, ip(10, 4, 1, low), low / 8 == 8);
    end
    update_drain();
    if (scoreboard.lookup_errors - errors_before != 24) begin
      tb_error($sformatf("%0d lookups returned a memory error, expected 24", scoreboard.lookup_errors - errors_before));
    end
    update_read(REG_LOOKUP_ERRORS, counter);
    if (counter != 32'(scoreboard.lookup_errors)) tb_error($sformatf("LOOKUP_ERRORS reads %0d", counter));

    // An add into the group meets the error on its only beat
    update_avoid_range(vrf, ip(10, 4, 0, 0), 16);
    update_drain();
    update_allow_next(code_bit(ST_MEMORY_ERROR));
    update_add(vrf, ip(10, 4, 1, 64), 29);
    u_host.wait_commands();
    update_expect_groups("group read error of an add", GROUPS - 1, 1, 0);

    // A short add visiting the group meets it too
    update_allow_next(code_bit(ST_MEMORY_ERROR));
    update_add(vrf, ip(10, 4, 0, 0), 18);
    u_host.wait_commands();
    update_expect_groups("group read error of a short add", GROUPS - 1, 1, 0);

    // Recovery: both routes stand, so both adds are sent again
    mem_read_error_beat.delete(bad_beat);
    update_add(vrf, ip(10, 4, 1, 64), 29, model.current[aks_tb_ref_model::route_key(vrf, ip(10, 4, 1, 64), 29)]);
    update_add(vrf, ip(10, 4, 0, 0), 18, model.current[aks_tb_ref_model::route_key(vrf, ip(10, 4, 0, 0), 18)]);
    u_host.wait_commands();
    update_avoid.delete();
    update_sweep(vrf, ip(10, 4, 1, 0));
    update_sweep(vrf, ip(10, 4, 2, 0), 7);
    update_run(1_000);
    update_finish();
  endtask

  // ==========================================================================
  // Cases of the design review
  // ==========================================================================
  // A lookup that read an invalid entry waits behind a slow key while
  // a /24 add completes and the default route changes. It returns the old
  // default or the /24, never a miss or the new default.
  task automatic test_update_default_third_value();
    logic            [ 3:0] vrf;
    logic            [31:0] slow;
    logic            [31:0] fast;
    longint unsigned        fast_beat;
    int unsigned            slow_port;
    logic            [23:0] old_default;
    update_start();
    set_full_rate();
    vrf = update_vrf(6);
    update_add(vrf, ip(10, 20, 0, 0), 16);
    u_host.wait_commands();

    for (int round = 0; round < 4; round++) begin
      int unsigned stream;
      stream = round % STREAMS;
      old_default = update_next_hop();
      update_add(vrf, 0, 0, old_default);
      u_host.wait_commands();

      // The slow key reads a beat whose port holds its read data; the fast
      // key's beat, and so the /24 add, use another port
      slow = ip(10, 20, $urandom_range(255), $urandom_range(255));
      slow_port = update_port(update_table_beat(vrf, slow));
      do begin
        fast = ip(10, 5 + round, $urandom_range(255), $urandom_range(255));
        fast_beat = update_table_beat(vrf, fast);
      end while (update_port(
          fast_beat
      ) == slow_port);
      u_update_monitor.watch(fast_beat);
      update_result_watch_on = 0;
      mem_r_hold[slow_port]  = 1;
      update_send(stream, vrf, slow);
      update_send(stream, vrf, fast);
      update_run(600);
      if (u_update_monitor.reads_of(fast_beat) == 0) begin
        tb_error("the fast key's first-level read had not returned before the /24 add");
      end

      update_add(vrf, {fast[31:8], 8'h0}, 24);
      u_host.wait_commands();
      if (round % 2 == 0) update_delete(vrf, 0, 0);
      else update_add(vrf, 0, 0);
      update_run(2_000);
      if (model.outstanding() != 1) tb_error("the default-route command ended while an older lookup was held");
      update_expect_register(REG_DEFAULT_ROUTE + 12'(4 * vrf), {1'b1, 7'h0, old_default},
                             "DEFAULT_ROUTE while an older lookup is held");
      mem_r_hold[slow_port]  = 0;
      update_result_watch_on = 1;
      u_host.wait_commands();
      update_drain();
      u_update_monitor.unwatch(fast_beat);
    end

    // The same commands under full traffic
    update_region(vrf, ip(10, 20, 0, 0), 15);
    update_region(vrf, ip(10, 5, 0, 0), 14);
    update_traffic_on = 1;
    for (int round = 0; round < 6; round++) begin
      update_add(vrf, ip(10, 6, $urandom_range(255), 0), 24);
      if (round % 2 == 0) update_add(vrf, 0, 0);
      else update_delete(vrf, 0, 0);
      update_run($urandom_range(100, 800));
    end
    update_finish();
  endtask

  // A /8 add over a /16 in which every /24 has a group, under full traffic
  task automatic test_update_wide_add_over_groups();
    logic            [3:0] vrf;
    longint unsigned       start;
    update_start();
    watchdog_cycles = 4_000_000;
    vrf = update_vrf(7);
    for (int third = 0; third < 256; third++) begin
      update_add(vrf, ip(10, 1, third, $urandom_range(255)), $urandom_range(25, 32));
    end
    u_host.wait_commands();
    update_check_groups("256 groups built");

    set_full_rate();
    update_region(vrf, ip(10, 1, 0, 0), 16, 3);
    update_region(vrf, ip(10, 0, 0, 0), 8);
    update_traffic_on = 1;
    update_run(2_000);
    start = cycle;
    // No target bounds the time of a /8 command, so the limit only catches a hang
    update_add(vrf, ip(10, 0, 0, 0), 8);
    u_host.wait_commands(2_000_000);
    $display("FIGURE wide_add cycles=%0d longest_result_gap=%0d", cycle - start, update_result_gap_max);
    update_check_groups("after the /8 add");
    for (int third = 0; third < 256; third++) update_sweep(vrf, ip(10, 1, third, 0), 128);

    // Every group collapses back into the /8
    begin
      route_t long_routes[$];
      update_collect(vrf, 25, long_routes);
      foreach (long_routes[index]) update_delete(vrf, long_routes[index].prefix, long_routes[index].length);
    end
    u_host.wait_commands(400_000);
    update_check_groups("after every group collapsed");
    for (int third = 0; third < 256; third++) update_sweep(vrf, ip(10, 1, third, 0), 128);
    update_finish();
  endtask

  // One result stream held for 10,000 cycles while the other
  // stream runs and groups collapse; the quarantine drains after release
  task automatic test_update_held_stream();
    logic            [3:0] vrf;
    longint unsigned       start;
    longint unsigned       retired_before;
    int unsigned           collapses;
    int unsigned           free;
    int unsigned           allocated;
    int unsigned           quarantined;
    int unsigned           third;
    if (STREAMS < 2) begin
      tb_error("the held-stream test needs two streams");
      return;
    end
    update_start();
    set_full_rate();
    vrf = update_vrf(8);
    update_add(vrf, ip(10, 6, 0, 0), 16);
    u_host.wait_commands();
    update_region(vrf, ip(10, 6, 0, 0), 16);
    update_region(vrf, ip(10, 6, 0, 0), 19, 3);

    // Stream 1 fills its slots and is then held
    sink_hold[1] = 1;
    for (int index = 0; index < 700; index++) begin
      update_send(1, vrf, ip(10, 6, $urandom_range(31), $urandom_range(255)));
    end
    update_traffic_streams = 2'b01;
    update_traffic_on = 1;
    update_run(1_000);

    start = cycle;
    retired_before = results_received[0];
    collapses = 0;
    third = 0;
    while (cycle - start < 10_000) begin
      if (model.outstanding() < 8 && collapses < 60) begin
        update_add(vrf, ip(10, 6, third, 64), 26);
        update_delete(vrf, ip(10, 6, third, 64), 26);
        collapses++;
        third = (third + 1) % 32;
      end else begin
        @(posedge clk);
      end
    end
    u_host.wait_commands();
    update_read_groups(free, allocated, quarantined);
    $display("FIGURE held_stream collapses=%0d quarantined=%0d stream0_retired=%0d", collapses, quarantined,
             results_received[0] - retired_before);
    if (quarantined != collapses) begin
      tb_error($sformatf("%0d groups quarantined after %0d collapses with stream 1 held", quarantined, collapses));
    end
    if (results_received[0] - retired_before < 4_096) begin
      tb_error($sformatf("stream 0 retired only %0d keys while stream 1 was held", results_received[0] - retired_before
               ));
    end
    if (results_received[1] != 0) tb_error("stream 1 delivered a result while held");

    sink_hold[1] = 0;
    update_traffic_streams = 2'b11;
    update_check_groups("after stream 1 was released");
    for (int index = 0; index < 8; index++) begin
      update_add(vrf, ip(10, 6, index, 64), 26);
      update_delete(vrf, ip(10, 6, index, 64), 26);
    end
    update_finish();
  endtask

  // With one stream held the quarantine fills at 64 groups, and a further
  // collapse waits for room instead of overwriting an entry
  task automatic test_update_quarantine_full();
    logic            [3:0] vrf;
    longint unsigned       start;
    int unsigned           collapses;
    int unsigned           free;
    int unsigned           allocated;
    int unsigned           quarantined;
    int unsigned           third;
    if (STREAMS < 2) begin
      tb_error("the quarantine-full test needs two streams");
      return;
    end
    update_start();
    set_full_rate();
    vrf = update_vrf(9);
    update_add(vrf, ip(10, 7, 0, 0), 16);
    u_host.wait_commands();
    update_region(vrf, ip(10, 7, 0, 0), 16);

    // Stream 1 fills its slots and is then held
    sink_hold[1] = 1;
    for (int index = 0; index < 700; index++) begin
      update_send(1, vrf, ip(10, 7, $urandom_range(127), $urandom_range(255)));
    end
    update_traffic_streams = 2'b01;
    update_traffic_on = 1;
    update_run(1_000);

    // 64 collapses fill the quarantine
    collapses = 0;
    third = 0;
    while (collapses < 64) begin
      if (model.outstanding() < 8) begin
        update_add(vrf, ip(10, 7, third, 64), 26);
        update_delete(vrf, ip(10, 7, third, 64), 26);
        collapses++;
        third++;
      end else begin
        @(posedge clk);
      end
    end
    u_host.wait_commands();
    update_read_groups(free, allocated, quarantined);
    $display("FIGURE quarantine_full collapses=%0d quarantined=%0d", collapses, quarantined);
    if (quarantined != 64) begin
      tb_error($sformatf("%0d groups quarantined after 64 collapses with stream 1 held", quarantined));
    end

    // The next collapse must wait while the quarantine is full
    update_add(vrf, ip(10, 7, third, 64), 26);
    update_delete(vrf, ip(10, 7, third, 64), 26);
    start = cycle;
    update_run(5_000);
    if (model.outstanding() == 0) begin
      tb_error("a collapse ended while the quarantine was full and stream 1 held");
    end
    update_read_groups(free, allocated, quarantined);
    if (quarantined != 64) begin
      tb_error($sformatf("%0d groups quarantined while the quarantine was full", quarantined));
    end
    if (results_received[1] != 0) tb_error("stream 1 delivered a result while held");

    // Releasing stream 1 lets the waiting collapse finish and empties quarantine
    sink_hold[1] = 0;
    update_traffic_streams = 2'b11;
    u_host.wait_commands();
    update_check_groups("after stream 1 was released");
    update_finish();
  endtask

  // Accesses that the register map refuses get SLVERR and change nothing
  task automatic test_register_errors();
    logic [ 1:0] resp;
    logic [31:0] data;
    logic [31:0] base;
    update_start();

    // Undefined address
    u_host.write(12'h3F0, 32'h1, resp);
    if (resp != AXI_RESP_SLVERR) tb_error($sformatf("write to an undefined address answered %0d", resp));
    u_host.read(12'h3F0, data, resp);
    if (resp != AXI_RESP_SLVERR) tb_error($sformatf("read of an undefined address answered %0d", resp));

    // Read-only register
    u_host.write(REG_ID, 32'h0, resp);
    if (resp != AXI_RESP_SLVERR) tb_error($sformatf("write to ID answered %0d", resp));
    u_host.read(REG_ID, data, resp);
    if (resp != AXI_RESP_OKAY || data != ID_VALUE) tb_error($sformatf("ID reads 0x%08h after a write", data));

    // Partial write strobe
    u_host.write(REG_INT_ENABLE, 32'h7, resp, 4'h1);
    if (resp != AXI_RESP_SLVERR) tb_error($sformatf("write with a partial strobe answered %0d", resp));

    // Base register while enabled
    u_host.read(REG_TABLE_BASE, base, resp);
    u_host.write(REG_TABLE_BASE, base ^ 32'h1, resp);
    if (resp != AXI_RESP_SLVERR) tb_error($sformatf("TABLE_BASE write while enabled answered %0d", resp));
    u_host.read(REG_TABLE_BASE, data, resp);
    if (data != base) tb_error("a refused TABLE_BASE write changed the register");
    tb_note("register errors checked");
  endtask

  // A collapse with cover length 0 writes all zeros, so deleting
  // the default afterwards leaves misses
  task automatic test_update_collapse_cover_zero();
    logic [3:0] vrf;
    logic [3:0] other;
    update_start();
    vrf   = update_vrf(10);
    other = update_vrf(11);
    update_add(vrf, 0, 0);
    if (VRFS > 1) update_add(other, 0, 0);
    update_add(vrf, ip(10, 9, 8, 128), 25);
    if (VRFS > 1) update_add(other, ip(10, 9, 8, 128), 25);
    u_host.wait_commands();
    update_region(vrf, ip(10, 9, 8, 0), 24, 3);
    update_region(vrf, ip(10, 9, 0, 0), 16);
    update_region(other, ip(10, 9, 8, 0), 24);
    update_traffic_on = 1;
    update_run(800);

    update_delete(vrf, ip(10, 9, 8, 128), 25);
    u_host.wait_commands();
    if (update_code_of(update_last_index()) != ST_OK) tb_error("delete with cover length 0 did not end with OK");
    if (update_entry(vrf, ip(10, 9, 8, 0)) != 32'h0) begin
      tb_error($sformatf("collapse with cover length 0 wrote 0x%08h", update_entry(vrf, ip(10, 9, 8, 0))));
    end
    update_check_groups("after the collapse");
    update_run(1_000);
    update_delete(vrf, 0, 0);
    u_host.wait_commands();
    update_run(1_000);
    update_sweep(vrf, ip(10, 9, 8, 0));
    update_finish();
  endtask

  // SLVERR on the pointer write and on the collapse write. Case 0
  // and 1 leave the write undone, 2 and 3 apply it, 4 and 5 fail the re-read
  // of e as well; even cases publish, odd cases collapse.
  bit update_arm_active;

  task automatic update_arm_reread_error(longint unsigned beat);
    longint unsigned writes;
    writes = u_update_monitor.writes_to(beat);
    while (update_arm_active && u_update_monitor.writes_to(beat) == writes) @(posedge clk);
    if (update_arm_active) mem_read_error_beat[beat] = AXI_RESP_SLVERR;
  endtask

  task automatic test_update_publish_error();
    logic            [ 3:0] vrf;
    logic            [31:0] prefix;
    logic            [23:0] next_hop;
    longint unsigned        beat;
    logic            [31:0] lost;
    update_start();
    vrf = update_vrf(13);
    update_add(vrf, ip(10, 30, 0, 0), 16);
    u_host.wait_commands();
    update_region(vrf, ip(10, 30, 0, 0), 21, 3);
    update_region(vrf, ip(10, 30, 0, 0), 16);
    update_traffic_on = 1;

    for (int subcase = 0; subcase < 6; subcase++) begin
      bit collapse;
      bit applied;
      bit reread_fails;
      collapse = subcase % 2 == 1;
      applied = subcase / 2 == 1;
      reread_fails = subcase / 2 == 2;
      prefix = ip(10, 30, 1 + subcase, 64);
      next_hop = update_next_hop();
      beat = update_table_beat(vrf, prefix);
      u_update_monitor.watch(beat);
      if (collapse) begin
        update_add(vrf, prefix, 26, next_hop);
        u_host.wait_commands();
      end
      update_check_groups($sformatf("before publish error case %0d", subcase));

      // Inject
      mem_write_error_beat[beat] = AXI_RESP_SLVERR;
      mem_write_error_applies = applied;
      update_arm_active = reread_fails;
      if (reread_fails) begin
        update_avoid_beat(vrf, prefix);
        update_drain();
        fork
          update_arm_reread_error(beat);
        join_none
      end
      if (collapse) begin
        update_allow_next(code_bit(ST_MEMORY_ERROR));
        update_delete(vrf, prefix, 26);
      end else if (applied) begin
        update_allow_next(code_bit(ST_MEMORY_ERROR));
        update_add(vrf, prefix, 26, next_hop);
      end else begin
        update_add_refused(vrf, prefix, 26, ST_MEMORY_ERROR, next_hop);
      end
      u_host.wait_commands();
      update_arm_active = 0;
      mem_write_error_beat.delete(beat);
      mem_read_error_beat.delete(beat);
      mem_write_error_applies = 0;
      if (u_update_monitor.writes_to(beat) == 0) tb_error($sformatf("case %0d: no write reached e", subcase));
      if (reread_fails && u_update_monitor.reads_of(beat) < 2) begin
        tb_error($sformatf("case %0d: e was not read again after the failed write", subcase));
      end

      // A group left allocated beyond the route sets: a collapse that did not
      // happen, or a lost group that no entry reaches
      if (reread_fails) update_lost_expected++;
      if (collapse && !applied) update_extra_allocated++;
      if (!collapse && reread_fails) update_extra_allocated++;
      update_check_groups($sformatf("after publish error case %0d", subcase));

      // Recovery by the rule of the specification
      if (collapse) begin
        update_allow_next(applied ? code_bit(ST_NOT_FOUND) : code_bit(ST_OK));
        update_delete(vrf, prefix, 26);
        u_host.wait_commands();
        if (!applied) update_extra_allocated--;
      end else begin
        update_add(vrf, prefix, 26, next_hop);
        u_host.wait_commands();
      end
      update_check_groups($sformatf("after recovery of publish error case %0d", subcase));
      u_update_monitor.unwatch(beat);
      update_avoid.delete();
      update_sweep(vrf, {prefix[31:8], 8'h0}, 3);
    end
    update_read(REG_GROUPS_LOST, lost);
    $display("FIGURE publish_error groups_lost=%0d", lost);
    update_finish();
  endtask

  // 70 collapsing deletes each meet a write error, then clean
  // collapses must all complete
  task automatic test_update_error_collapses();
    logic            [3:0] vrf;
    int                    group;
    longint unsigned       beats [$];
    int unsigned           count;
    update_start();
    vrf   = update_vrf(14);
    count = 70;
    update_add(vrf, ip(10, 40, 0, 0), 16);
    for (int index = 0; index < count; index++) update_add(vrf, ip(10, 40, index, 64), 26);
    u_host.wait_commands();
    update_check_groups("70 groups built");
    update_avoid_range(vrf, ip(10, 40, 0, 0), 17);
    update_region(vrf, ip(10, 40, 128, 0), 17, 2);
    update_region(vrf, ip(10, 40, 0, 0), 16);
    update_traffic_on = 1;

    // Even /24s fail a group write, odd ones the collapse write
    for (int index = 0; index < count; index++) begin
      group = update_group_of(vrf, ip(10, 40, index, 0));
      if (group < 0) begin
        tb_error($sformatf("10.40.%0d.0/24 has no group", index));
        continue;
      end
      if (index % 2 == 0) beats.push_back(update_group_beat(group, 8'd64));
      else beats.push_back(update_table_beat(vrf, ip(10, 40, index, 0)));
    end
    foreach (beats[index]) mem_write_error_beat[beats[index]] = AXI_RESP_SLVERR;
    for (int index = 0; index < count; index++) begin
      update_allow_next(code_bit(ST_MEMORY_ERROR));
      update_delete(vrf, ip(10, 40, index, 64), 26);
    end
    u_host.wait_commands();
    update_expect_groups("after 70 failed collapses", GROUPS - count, count, 0);
    foreach (beats[index]) mem_write_error_beat.delete(beats[index]);

    // Recovery: each delete again with its cover; each collapses
    for (int index = 0; index < count; index++) begin
      update_allow_next(code_bit(ST_OK));
      update_delete(vrf, ip(10, 40, index, 64), 26);
    end
    u_host.wait_commands();
    update_check_groups("after recovery");
    update_avoid.delete();
    update_region(vrf, ip(10, 40, 0, 0), 17, 2);

    // Clean collapses, more than the quarantine holds
    for (int index = 0; index < count; index++) update_add(vrf, ip(10, 40, index, 128), 25);
    for (int index = 0; index < count; index++) update_delete(vrf, ip(10, 40, index, 128), 25);
    u_host.wait_commands();
    update_check_groups("after clean collapses");
    for (int index = 0; index < count; index += 7) update_sweep(vrf, ip(10, 40, index, 0), 9);
    update_finish();
  endtask

  // ==========================================================================
  // Stalled read data and a failed delete
  // ==========================================================================
  // Every pool ID of one port outstanding with its R channel stalled, then a
  // read of e on that port, which has an ID of its own
  localparam int unsigned POOL_IDS = 256 - CONTEXT_COUNT;

  task automatic test_update_id_exhaustion();
    logic            [ 3:0] vrf;
    logic            [31:0] dest;
    int unsigned            port;
    int unsigned            on_port;
    longint unsigned        start;
    update_start();
    set_full_rate();
    vrf = update_vrf(1);
    update_add(vrf, ip(10, 90, 0, 0), 16);
    for (int index = 0; index < 32; index++) update_add(vrf, ip(10, 90, index * 8, 128), 25);
    u_host.wait_commands();
    port = $urandom_range(PORT_COUNT - 1);
    update_result_watch_on = 0;
    mem_r_hold[port] = 1;

    on_port = 0;
    for (int index = 0; index < 1_600; index++) begin
      dest = ip(10, 90, $urandom_range(255), $urandom_range(255));
      if (update_port(update_table_beat(vrf, dest)) == port) on_port++;
      else if ($urandom_range(3) != 0) continue;
      update_send(index % STREAMS, vrf, dest);
    end
    start = cycle;
    while (u_update_monitor.reads_outstanding[port] < POOL_IDS && cycle - start < 20_000) @(posedge clk);
    if (u_update_monitor.reads_outstanding[port] < POOL_IDS) begin
      tb_error($sformatf(
               "only %0d reads outstanding on port %0d with its R channel held (%0d keys for it)",
               u_update_monitor.reads_outstanding[port],
               port,
               on_port
               ));
    end

    // A range update that needs the held port waits as well, and the read of e
    // of a group-creating add on that port is issued
    for (int index = 0; index < 32; index++) begin
      dest = ip(10, 91, index, 0);
      if (update_port(update_table_beat(vrf, dest)) == port) begin
        update_add(vrf, dest, 24);
        break;
      end
    end
    for (int index = 0; index < 32; index++) begin
      dest = ip(10, 92, index, 0);
      if (update_port(update_table_beat(vrf, dest)) == port) begin
        update_add(vrf, dest | 32'd64, 26);
        break;
      end
    end
    update_run(3_000);
    if (u_update_monitor.reads_outstanding[port] != POOL_IDS + 1) begin
      tb_error($sformatf("%0d reads outstanding on port %0d while held", u_update_monitor.reads_outstanding[port], port
               ));
    end
    mem_r_hold[port] = 0;
    update_result_watch_on = 1;
    drain(100_000);
    $display("FIGURE id_exhaustion port=%0d outstanding_max=%0d keys_on_port=%0d", port,
             u_update_monitor.reads_outstanding_max[port], on_port);
    update_finish();
  endtask

  // Every read ID of one port is taken by first-level reads, then keys whose
  // first-level beat is on another port send their group reads to it, so the
  // port's group queue fills and a re-issued request must wait for it
  task automatic test_update_group_queue_full();
    logic            [ 3:0] vrf;
    logic            [31:0] dest;
    int                     group;
    int unsigned            port;
    int unsigned            sent;
    longint unsigned        start;
    update_start();
    set_full_rate();
    vrf = update_vrf(2);
    update_add(vrf, ip(10, 90, 0, 0), 16);
    for (int index = 0; index < 32; index++) update_add(vrf, ip(10, 90, index * 8, 128), 25);
    u_host.wait_commands();
    port = $urandom_range(PORT_COUNT - 1);
    update_result_watch_on = 0;
    mem_r_hold[port] = 1;

    // First-level reads alone until the port has no free ID
    start = cycle;
    while (u_update_monitor.reads_outstanding[port] < POOL_IDS && cycle - start < 20_000) begin
      dest = ip(10, 90, $urandom_range(255), $urandom_range(255));
      if (update_port(update_table_beat(vrf, dest)) != port) continue;
      update_send(0, vrf, dest);
      update_run(4);
    end
    update_run(200);
    if (u_update_monitor.reads_outstanding[port] != POOL_IDS) begin
      tb_error($sformatf("%0d reads outstanding on port %0d", u_update_monitor.reads_outstanding[port], port));
    end

    // Group reads for the held port
    sent = 0;
    for (int index = 0; index < 4_096 && sent < 8; index++) begin
      dest  = ip(10, 90, $urandom_range(31) * 8, $urandom_range(255));
      group = update_group_of(vrf, dest);
      if (group < 0 || update_port(update_table_beat(vrf, dest)) == port) continue;
      if (update_port(update_group_beat(group, dest[7:0])) != port) continue;
      update_send(0, vrf, dest);
      sent++;
    end
    if (sent < 8) tb_error($sformatf("only %0d keys found with a group read on port %0d", sent, port));
    update_run(2_000);
    mem_r_hold[port] = 0;
    update_result_watch_on = 1;
    drain(100_000);
    $display("FIGURE group_queue_full port=%0d group_keys=%0d", port, sent);
    update_finish();
  endtask

  // A delete of 10.1.0.0/16 with cover /8 fails halfway; an add of 10.0.0.0/12
  // behind it takes effect; the delete is sent again with the recomputed cover
  task automatic test_update_failed_delete();
    logic            [ 3:0] vrf;
    logic            [23:0] slash16_hop;
    logic            [23:0] slash12_hop;
    longint unsigned        bad_beat;
    update_start();
    vrf = update_vrf(15);
    slash16_hop = update_next_hop();
    slash12_hop = update_next_hop();
    update_preload('{update_route(vrf, ip(10, 0, 0, 0), 8, update_next_hop()),
                   update_route(vrf, ip(10, 1, 0, 0), 16, slash16_hop)});
    update_region(vrf, ip(10, 0, 0, 0), 8);
    update_region(vrf, ip(10, 1, 0, 0), 16, 2);
    update_avoid_range(vrf, ip(10, 1, 0, 0), 16);
    update_traffic_on = 1;
    update_run(500);

    // The error is taken away once the delete has met it, so the add behind
    // it reads the beat cleanly
    bad_beat = update_table_beat(vrf, ip(10, 1, 128, 0));
    u_update_monitor.watch(bad_beat);
    mem_read_error_beat[bad_beat] = AXI_RESP_SLVERR;
    fork
      begin
        while (u_update_monitor.reads_of(bad_beat) == 0) @(posedge clk);
        mem_read_error_beat.delete(bad_beat);
      end
    join_none
    update_allow_next(code_bit(ST_MEMORY_ERROR));
    update_delete(vrf, ip(10, 1, 0, 0), 16);
    update_add(vrf, ip(10, 0, 0, 0), 12, slash12_hop);
    u_host.wait_commands();
    u_update_monitor.unwatch(bad_beat);
    if (update_entry(vrf, ip(10, 1, 128, 0)) != update_direct(16, slash16_hop)) begin
      tb_error("the failed delete changed the beat whose read failed");
    end

    // Recovery: the cover now comes from the /12
    update_allow_next(code_bit(ST_OK));
    update_delete(vrf, ip(10, 1, 0, 0), 16);
    u_host.wait_commands();
    for (int third = 0; third < 256; third++) begin
      if (update_entry(vrf, ip(10, 1, third, 0)) != update_direct(12, slash12_hop)) begin
        tb_error($sformatf(
                 "entry of 10.1.%0d.0 holds 0x%08h after recovery, expected the /12",
                 third,
                 update_entry(
                     vrf, ip(10, 1, third, 0)
                 )
                 ));
        break;
      end
    end
    update_avoid.delete();
    for (int third = 0; third < 256; third++) update_sweep(vrf, ip(10, 1, third, 0), 128);
    update_run(1_000);
    update_finish();
  endtask

  // ==========================================================================
  // Errors on every kind of update access
  // ==========================================================================
  // Each case injects one error, checks the status and the groups, recovers by
  // the rule of the specification and puts the starting routes back. Keys stay
  // off the ranges until then, because a failed range is mixed.
  task automatic test_update_access_errors();
    logic            [ 3:0] vrf;
    int                     group;
    longint unsigned        beat;
    logic            [31:0] prefix;
    int unsigned            length;
    logic            [23:0] next_hop;
    bit                     is_delete;
    bit                     is_read;
    bit                     unchanged;
    bit                     base_route;
    bit                     keeps_group;
    update_start();
    vrf = update_vrf(3);
    update_add(vrf, ip(10, 50, 0, 0), 16);
    update_add(vrf, ip(10, 50, 7, 64), 26);
    update_add(vrf, ip(10, 50, 9, 0), 28);
    u_host.wait_commands();
    update_region(vrf, ip(10, 52, 0, 0), 16, 2);
    update_region(vrf, ip(10, 50, 0, 0), 16);
    update_traffic_on = 1;

    for (int subcase = 0; subcase < 10; subcase++) begin
      update_avoid_range(vrf, ip(10, 50, 0, 0), 16);
      update_drain();
      group = update_group_of(vrf, ip(10, 50, 7, 0));
      unchanged = 0;
      base_route = 0;
      keeps_group = 0;
      is_delete = 0;
      is_read = 0;
      case (subcase)
        // Short add: first-level read, then first-level write
        0, 1: begin
          prefix = ip(10, 50, 0, 0);
          length = 17;
          is_read = subcase == 0;
          beat = update_table_beat(vrf, ip(10, 50, 64, 0));
        end
        // Short add and delete visiting a group: group read, then group write
        2, 3: begin
          prefix = ip(10, 50, 0, 0);
          length = 20;
          is_delete = subcase == 3;
          is_read = subcase == 2;
          beat = update_group_beat(group, 8'd200);
        end
        // Long add and long delete: read of e
        4: begin
          prefix = ip(10, 50, 20, 32);
          length = 27;
          is_read = 1;
          unchanged = 1;
          beat = update_table_beat(vrf, prefix);
        end
        5: begin
          prefix = ip(10, 50, 7, 64);
          length = 26;
          is_delete = 1;
          is_read = 1;
          unchanged = 1;
          base_route = 1;
          beat = update_table_beat(vrf, prefix);
        end
        // Long add into a group: group read, then group write
        6, 7: begin
          prefix = ip(10, 50, 7, 8);
          length = 29;
          is_read = subcase == 6;
          beat = update_group_beat(group, 8'd8);
        end
        // Long delete: group read; the group stays allocated
        8: begin
          prefix = ip(10, 50, 9, 0);
          length = 28;
          is_delete = 1;
          is_read = 1;
          base_route = 1;
          keeps_group = 1;
          beat = update_group_beat(update_group_of(vrf, prefix), 8'd0);
        end
        // Group fill of a new group
        default: begin
          prefix = ip(10, 50, 30, 128);
          length = 25;
          unchanged = 1;
          beat = 0;
        end
      endcase
      next_hop = update_next_hop();
      if (is_delete && !base_route) begin
        update_add(vrf, prefix, length, next_hop);
        u_host.wait_commands();
      end
      if (is_delete) next_hop = model.current[aks_tb_ref_model::route_key(vrf, prefix, length)];

      // Inject. A fill goes to a group the test cannot know in advance, so
      // every write fails while the add runs alone.
      if (subcase == 9) mem_write_error_ppm = 1_000_000;
      else if (is_read) mem_read_error_beat[beat] = AXI_RESP_SLVERR;
      else mem_write_error_beat[beat] = AXI_RESP_SLVERR;
      if (subcase != 9) u_update_monitor.watch(beat);
      if (!is_delete && unchanged) begin
        update_add_refused(vrf, prefix, length, ST_MEMORY_ERROR, next_hop);
      end else begin
        update_allow_next(code_bit(ST_MEMORY_ERROR));
        if (is_delete) update_delete(vrf, prefix, length);
        else update_add(vrf, prefix, length, next_hop);
        if (unchanged) update_forget_last(1, next_hop);
      end
      u_host.wait_commands();
      mem_write_error_ppm = 0;
      mem_read_error_beat.delete(beat);
      mem_write_error_beat.delete(beat);
      if (subcase != 9) begin
        if (is_read ? u_update_monitor.reads_of(beat) == 0 : u_update_monitor.writes_to(beat) == 0) begin
          tb_error(
              $sformatf(
              "access error case %0d: the command never %s the beat with the error", subcase, is_read ? "read" : "wrote"
              ));
        end
        u_update_monitor.unwatch(beat);
      end
      if (keeps_group) update_extra_allocated++;
      update_check_groups($sformatf("after access error case %0d", subcase));

      // Recovery
      if (is_delete) begin
        // The beat whose access failed was not written, so the resent delete changes it
        update_allow_next(code_bit(ST_OK));
        update_delete(vrf, prefix, length);
      end else begin
        update_add(vrf, prefix, length, next_hop);
      end
      u_host.wait_commands();
      if (keeps_group) update_extra_allocated--;
      update_check_groups($sformatf("after recovery of access error case %0d", subcase));

      // Starting routes back
      if (base_route) update_add(vrf, prefix, length);
      else if (!is_delete) update_delete(vrf, prefix, length);
      u_host.wait_commands();
      update_avoid.delete();
      update_sweep(vrf, {prefix[31:8], 8'h0}, 5);
      update_sweep(vrf, ip(10, 50, 7, 0), 3);
      update_run(300);
    end
    update_finish();
  endtask

  // ==========================================================================
  // Short commands after a short command that failed on a group read
  // ==========================================================================
  // Each group here is made by a /30 at .252 of its /24, so beats 0 to 30
  // hold base entries alone and beat 31 holds four. A short command over the
  // /24 changes entries in all 32 beats, and a beat that it skips keeps its
  // old result.
  int unsigned update_visit_pairs;
  int unsigned update_visit_failed[CONTEXT_COUNT];

  // Two such groups in a /23, under a /16 route for an even index and under none for an odd one
  function automatic logic [31:0] update_visit_pair(int unsigned index);
    return ip(10, index % 2 == 0 ? 80 : 90, 2 * (index / 2), 0);
  endfunction

  task automatic update_visit_make_group(logic [3:0] vrf, logic [31:0] slash24);
    update_add(vrf, {slash24[31:8], 8'd252}, 30);
  endtask

  // Context that ran a command, from the AWID of its first write to a watched beat
  function automatic int update_visit_context(longint unsigned beat);
    if (!u_update_monitor.watched_writes.exists(beat)) return -1;
    return int'(u_update_monitor.watched_writes[beat][0].id);
  endfunction

  // A short command over the /22 of round `round` fails on the read of beat
  // `error_beat` of its group. It is pushed back to back with `ahead` short
  // commands before it and `behind` after it. Then `follow_count` short
  // commands go back to back, and the failed command is sent again. Every
  // other command covers a pair of groups of its own, and both are swept.
  task automatic update_visit_round(logic [3:0] vrf, int unsigned round, int unsigned error_beat, int unsigned ahead,
                                    int unsigned behind, int unsigned follow_count, bit fail_delete, bit follow_delete);
    logic            [31:0] prefix;
    logic            [23:0] next_hop;
    logic            [31:0] pairs      [$];
    longint unsigned        watched    [$];
    int                     group;
    longint unsigned        error_read;
    longint unsigned        entry_beat;
    int                     failed_on;
    int                     ran_on;
    bit                     followed;
    string                  contexts;

    // Groups of the round
    prefix = ip(10, 70, 4 * round, 0);
    if (fail_delete) update_add(vrf, prefix, 22);
    update_visit_make_group(vrf, prefix);
    for (int index = 0; index < ahead + behind + follow_count; index++) begin
      pairs.push_back(update_visit_pair(update_visit_pairs++));
      if (follow_delete && index >= ahead + behind) update_add(vrf, pairs[index], 23);
      update_visit_make_group(vrf, pairs[index]);
      update_visit_make_group(vrf, pairs[index] + 32'h100);
    end
    u_host.wait_commands();
    group = update_group_of(vrf, prefix);
    foreach (pairs[index]) begin
      if (update_group_of(vrf, pairs[index]) < 0 || update_group_of(vrf, pairs[index] + 32'h100) < 0) group = -1;
    end
    if (group < 0) begin
      tb_error($sformatf("round %0d: a /30 add left its /24 without a group", round));
      return;
    end

    // Error armed; lookups keep off the /22 until it is recovered
    update_avoid_range(vrf, prefix, 22);
    update_drain();
    error_read = update_group_beat(group, 8'(8 * error_beat));
    entry_beat = update_table_beat(vrf, prefix);
    mem_read_error_beat[error_read] = AXI_RESP_SLVERR;
    u_update_monitor.watch(error_read);
    u_update_monitor.watch(entry_beat);
    foreach (pairs[index]) begin
      watched.push_back(update_group_beat(update_group_of(vrf, pairs[index]), 8'd255));
      u_update_monitor.watch(watched[index]);
    end

    // Failing command among its neighbours
    for (int index = 0; index < ahead; index++) update_add(vrf, pairs[index], 23);
    next_hop = update_next_hop();
    update_allow_next(code_bit(ST_MEMORY_ERROR));
    if (fail_delete) update_delete(vrf, prefix, 22);
    else update_add(vrf, prefix, 22, next_hop);
    for (int index = ahead; index < ahead + behind; index++) update_add(vrf, pairs[index], 23);
    u_host.wait_commands();
    if (u_update_monitor.reads_of(error_read) == 0) begin
      tb_error($sformatf("round %0d: the failing command never read group beat %0d", round, error_beat));
    end
    failed_on = update_visit_context(entry_beat);
    mem_read_error_beat.delete(error_read);
    u_update_monitor.unwatch(error_read);
    u_update_monitor.unwatch(entry_beat);
    update_check_groups($sformatf("round %0d, after the failed command", round));

    // Later commands
    for (int index = ahead + behind; index < pairs.size(); index++) begin
      if (follow_delete) update_delete(vrf, pairs[index], 23);
      else update_add(vrf, pairs[index], 23);
    end
    u_host.wait_commands();

    // A later command must have run in the failed command's context
    followed = 0;
    contexts = "";
    foreach (pairs[index]) begin
      ran_on = update_visit_context(watched[index]);
      u_update_monitor.unwatch(watched[index]);
      if (ran_on < 0) tb_error($sformatf("round %0d: command %0d of the pairs never wrote its beat 31", round, index));
      if (index >= ahead && ran_on == failed_on) followed = 1;
      contexts = {contexts, $sformatf(" %0d", ran_on)};
    end
    if (failed_on < 0) begin
      tb_error($sformatf("round %0d: the failed command never wrote its first-level beat", round));
    end else begin
      update_visit_failed[failed_on]++;
      if (!followed) begin
        tb_error($sformatf("round %0d: no later command ran in context %0d, where the command failed", round, failed_on
                 ));
      end
    end
    tb_note($sformatf(
            "round %0d: group beat %0d failed in context %0d, other commands ran in contexts%s",
            round,
            error_beat,
            failed_on,
            contexts
            ));

    // Every address of both groups of each pair
    foreach (pairs[index]) begin
      update_sweep(vrf, pairs[index]);
      update_sweep(vrf, pairs[index] + 32'h100);
    end
    update_drain();

    // Recovery
    if (fail_delete) begin
      // Beat error_beat was never written, so the delete sent again still changes entries
      update_allow_next(code_bit(ST_OK));
      update_delete(vrf, prefix, 22);
    end else begin
      update_add(vrf, prefix, 22, next_hop);
    end
    u_host.wait_commands();
    update_avoid.delete();
    update_sweep(vrf, prefix);
    for (int quarter = 1; quarter < 4; quarter++) update_sweep(vrf, prefix + 32'(quarter << 8), 3);
    update_drain();
  endtask

  task automatic test_update_visit_error();
    logic [3:0] vrf;
    update_start();
    vrf = update_vrf(7);
    update_visit_pairs = 0;
    foreach (update_visit_failed[context_index]) update_visit_failed[context_index] = 0;
    update_add(vrf, ip(10, 70, 0, 0), 16);
    update_add(vrf, ip(10, 80, 0, 0), 16);
    u_host.wait_commands();
    update_region(vrf, ip(10, 70, 0, 0), 18);
    update_region(vrf, ip(10, 80, 0, 0), 18);
    update_region(vrf, ip(10, 90, 0, 0), 18);
    update_traffic_on = 1;

    // One command at a time, so every command runs in context 0
    update_visit_round(vrf, 0, 0, 0, 0, 1, 0, 0);
    update_visit_round(vrf, 1, 9, 0, 0, 1, 0, 0);
    update_visit_round(vrf, 2, 13, 0, 0, 1, 0, 1);
    update_visit_round(vrf, 3, 20, 0, 0, 1, 1, 0);
    update_visit_round(vrf, 4, 31, 0, 0, 1, 0, 0);

    // Four commands back to back, the failing one in each place
    update_visit_round(vrf, 5, 20, 0, 3, 4, 0, 0);
    update_visit_round(vrf, 6, 0, 1, 2, 4, 0, 0);
    update_visit_round(vrf, 7, 13, 2, 1, 4, 1, 0);
    update_visit_round(vrf, 8, 31, 3, 0, 4, 0, 1);
    foreach (update_visit_failed[context_index]) begin
      if (update_visit_failed[context_index] == 0) begin
        tb_error($sformatf("no command failed in context %0d", context_index));
      end
    end
    update_finish();
  endtask

  // ==========================================================================
  // Reset with commands in flight
  // ==========================================================================
  bit update_command_stream_on;
  bit update_command_stream_idle = 1;

  task automatic update_random_command(logic [3:0] vrf, logic [31:0] base, int unsigned base_length);
    logic        [31:0] prefix;
    int unsigned        length;
    int unsigned        draw;
    route_t             present[$];
    logic        [41:0] key;
    draw = $urandom_range(99);
    if (draw < 2 && model.has_route(vrf, 0, 0)) begin
      update_delete(vrf, 0, 0);
      return;
    end
    if (draw < 42) begin
      foreach (model.current[route]) begin
        key = route[41:0];
        if (key[41:38] == vrf && key[37:32] >= base_length && (key[31:0] & prefix_mask(base_length)) == base) begin
          present.push_back(update_route(vrf, key[31:0], key[37:32], model.current[route]));
        end
      end
    end
    if (present.size() > 0) begin
      draw = $urandom_range(present.size() - 1);
      update_delete(vrf, present[draw].prefix, present[draw].length);
    end else begin
      draw = $urandom_range(99);
      length = draw < 2 ? 0 :
          draw < 12 ? $urandom_range(base_length, 16) : draw < 42 ? $urandom_range(17, 24) : $urandom_range(25, 32);
      prefix = base | ($urandom() & ~prefix_mask(base_length));
      // Long routes share few /24s, so groups fill, empty and collapse
      if (length > 24) prefix[17:13] = 5'd0;
      update_add(vrf, prefix, length);
    end
  endtask

  task automatic update_command_stream(logic [3:0] vrf, logic [31:0] base, int unsigned base_length,
                                       int unsigned gap_max);
    while (update_command_stream_on) begin
      update_command_stream_idle = 0;
      if (model.outstanding() < 12) update_random_command(vrf, base, base_length);
      update_command_stream_idle = 1;
      update_run($urandom_range(1, gap_max));
    end
  endtask

  task automatic test_update_reset();
    logic [3:0] vrf;
    logic [31:0] data;
    logic [31:0] level;
    logic [1:0] read_resp;
    logic [1:0] write_resp;
    int unsigned free;
    int unsigned allocated;
    int unsigned quarantined;
    update_start();
    vrf = update_vrf(5);
    mem_reset_inject = 1;
    update_region(vrf, ip(10, 60, 0, 0), 14, 3);
    update_region(vrf, ip(10, 0, 0, 0), 8);

    for (int round = 0; round < 3; round++) begin
      update_traffic_on = 1;
      update_command_stream_on = 1;
      fork
        update_command_stream(vrf, ip(10, 60, 0, 0), 14, 150);
      join_none
      update_run($urandom_range(1_500, 4_000));

      // A long add keeps a command in flight at the reset
      update_command_stream_on = 0;
      while (!update_command_stream_idle) @(posedge clk);
      update_add(vrf, ip(10, 60, 0, 0), 14);
      update_run($urandom_range(50, 400));
      update_poll_on = 0;
      update_count_watch_on = 0;
      while (update_count_busy || u_host.read_busy || u_host.write_busy) @(posedge clk);
      if (model.outstanding() == 0) tb_error("no command was in flight at the reset");
      if (scoreboard.outstanding() == 0) tb_error("no lookup was in flight at the reset");
      tb_note($sformatf(
              "reset with %0d commands and %0d lookups in flight", model.outstanding(), scoreboard.outstanding()));
      update_traffic_on = 0;
      assert_reset();
      update_run($urandom_range(1, 20));
      mem_store.clear();
      model.clear();
      update_allowed.delete();
      update_pop_order.delete();
      update_pop_position.delete();
      update_code.delete();

      // An access on every port in the first cycle after release: the key
      // source keeps its key on the bus, sinks and memory are ready, and the
      // control port gets a read and a write
      #1 rst_n = 1'b1;
      fork
        u_host.read(REG_ID, data, read_resp);
        if (round == 1) begin
          void'(model.apply(command_t'('0)));
          u_host.write(REG_CMD_PUSH, 32'h0, write_resp);
        end else begin
          u_host.write(REG_CMD_CTRL, 32'h0005_0001 | 32'(round << 24), write_resp);
        end
      join
      if (read_resp !== AXI_RESP_OKAY || data !== ID_VALUE) begin
        tb_error($sformatf("ID read in the first cycle after reset gave 0x%08h, response %b", data, read_resp));
      end
      if (write_resp !== AXI_RESP_OKAY) tb_error($sformatf("write in the first cycle after reset got %b", write_resp));
      if (round != 1) begin
        update_expect_register(REG_CMD_CTRL, 32'h0005_0001 | 32'(round << 24), "CMD_CTRL written after reset");
      end
      update_read(REG_CMD_LEVEL, level);
      if (level[31:16] != 16'(round == 1)) tb_error($sformatf("CMD_LEVEL 0x%08h after reset", level));
      if (round != 1) begin
        update_read(REG_STATUS_POP, data);
        if (data[31]) tb_error("a status survived the reset");
      end
      for (int code = 0; code < 5; code++) begin
        update_read(REG_CMD_DONE + 12'(4 * code), data);
        if (data > 32'(round == 1)) tb_error($sformatf("CMD_DONE[%0d] reads %0d after reset", code, data));
      end
      u_host.wait_alloc_ready();
      update_poll_on = 1;
      u_host.wait_commands();
      update_read_groups(free, allocated, quarantined);
      if (free != GROUPS || allocated != 0 || quarantined != 0) begin
        tb_error($sformatf("groups free %0d, allocated %0d, quarantined %0d after reset", free, allocated, quarantined
                 ));
      end
      update_expect_register(REG_DEFAULT_ROUTE, round == 1 ? 32'h8000_0000 : 32'h0, "DEFAULT_ROUTE[0] after reset");
      update_expect_register(REG_KEYS_IN, 32'h0, "KEYS_IN[0] after reset");
      configure();
      update_count_watch_on = 1;
      set_enable(1);
    end
    update_traffic_on = 1;
    update_command_stream_on = 1;
    fork
      update_command_stream(vrf, ip(10, 60, 0, 0), 14, 150);
    join_none
    update_run(4_000);
    update_command_stream_on = 0;
    while (!update_command_stream_idle) @(posedge clk);
    update_finish();
  endtask

  // ==========================================================================
  // Random updates under full traffic
  // ==========================================================================
  task automatic test_update_random(int unsigned command_count);
    logic [3:0] vrfs[$];
    logic [31:0] slash24s[$];
    // The run's length follows its random draw of wide commands, seen from
    // 1.3 to 2.1 million cycles, so the cycle watchdog is set above that.
    // The watchdog on lookup progress still stops a hang.
    if (watchdog_cycles < 3_000_000) watchdog_cycles = 3_000_000;
    update_start();
    vrfs.push_back(update_vrf(0));
    if (VRFS > 1) vrfs.push_back(update_vrf(9));
    foreach (vrfs[index]) begin
      update_region(vrfs[index], ip(10, 0, 0, 0), 14, 4);
      update_region(vrfs[index], ip(10, 0, 0, 0), 8);
      update_region(vrfs[index], ip(0, 0, 0, 0), 0);
    end
    update_traffic_on = 1;
    for (int index = 0; index < command_count; index++) begin
      if (model.outstanding() >= 12) begin
        while (model.outstanding() >= 6) @(posedge clk);
      end
      update_random_command(vrfs[$urandom_range(vrfs.size()-1)], ip(10, 0, 0, 0), 14);
      if ($urandom_range(3) == 0) update_run($urandom_range(0, 300));
      if (index % 500 == 499) begin
        u_host.wait_commands();
        update_check_groups($sformatf("after %0d random commands", index + 1));
      end
    end
    u_host.wait_commands();
    update_traffic_on = 0;
    drain();
    update_check_groups("after the random commands");
    foreach (model.current[route]) begin
      logic [41:0] key;
      key = route[41:0];
      if (key[37:32] > 24) update_sweep(key[41:38], key[31:0], 3);
    end
    update_finish();
  endtask

  // ==========================================================================
  // Command FIFO, validation and status order
  // ==========================================================================
  task automatic test_update_fifo_full();
    logic [3:0] vrf;
    logic [31:0] level;
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned start;
    update_start();
    vrf = update_vrf(2);
    update_region(vrf, ip(10, 100, 0, 0), 16);
    update_traffic_on = 1;
    update_poll_on = 0;
    for (int index = 0; index < 16; index++) update_add(vrf, ip(10, 100, index, 0), 24);
    start = cycle;
    do update_read(REG_CMD_LEVEL, level); while (level[12:8] != 16 && cycle - start < 50_000);
    for (int index = 16; index < 32; index++) update_add(vrf, ip(10, 100, index, 0), 24);
    update_run(800);
    update_expect_register(REG_CMD_LEVEL, {16'd32, 3'b0, 5'd16, 3'b0, 5'd16}, "CMD_LEVEL with both FIFOs full");
    update_read(REG_INT_STATUS, data);
    if (!data[0]) tb_error("INT_STATUS.CMD_STATUS clear with statuses queued");

    // The 33rd push is refused and uses no sequence number
    u_host.write_ok(REG_CMD_PREFIX, ip(10, 100, 99, 0));
    u_host.write(REG_CMD_PUSH, 32'h1, resp);
    if (resp !== AXI_RESP_SLVERR) tb_error($sformatf("push into a full command FIFO got %b", resp));
    update_expect_register(REG_CMD_LEVEL, {16'd32, 3'b0, 5'd16, 3'b0, 5'd16}, "CMD_LEVEL after a refused push");

    update_poll_on = 1;
    u_host.wait_commands();
    update_read(REG_STATUS_POP, data);
    if (data[31]) tb_error("STATUS_POP gave a status after every command had one");
    update_expect_register(REG_CMD_LEVEL, {16'd32, 16'd0}, "CMD_LEVEL after draining");
    update_sweep(vrf, ip(10, 100, 99, 0), 9);
    update_sweep(vrf, ip(10, 100, 31, 0), 9);
    update_finish();
  endtask

  task automatic test_update_bad_commands();
    logic [3:0] vrf;
    command_t commands[$];
    command_t command;
    logic [31:0] data;
    int unsigned bad;
    update_start();
    vrf = update_vrf(6);
    update_add(vrf, ip(10, 110, 0, 0), 16);
    update_add(vrf, ip(10, 110, 1, 0), 28);
    u_host.wait_commands();
    update_region(vrf, ip(10, 110, 0, 0), 16);
    update_region(vrf, ip(10, 110, 1, 0), 24);
    update_traffic_on = 1;

    command = '0;
    command.vrf = vrf;
    command.next_hop = 24'hBAD;
    // Length over 32
    command.op = CMD_ADD;
    command.prefix = ip(10, 110, 0, 0);
    command.length = 33;
    commands.push_back(command);
    command.length = 63;
    commands.push_back(command);
    command.op = CMD_DELETE;
    command.length = 40;
    commands.push_back(command);
    // Prefix bits beyond the length
    command.op = CMD_ADD;
    command.prefix = ip(10, 110, 0, 0);
    command.length = 8;
    commands.push_back(command);
    command.prefix = ip(10, 110, 1, 1);
    command.length = 24;
    commands.push_back(command);
    command.prefix = ip(0, 0, 0, 1);
    command.length = 0;
    commands.push_back(command);
    command.op = CMD_DELETE;
    command.prefix = ip(10, 110, 1, 8);
    command.length = 28;
    command.cover_length = 16;
    commands.push_back(command);
    // Cover not shorter than the route
    command.prefix = ip(10, 110, 0, 0);
    command.length = 16;
    command.cover_length = 16;
    commands.push_back(command);
    command.cover_length = 20;
    commands.push_back(command);
    command.prefix = ip(10, 110, 1, 0);
    command.length = 28;
    command.cover_length = 30;
    commands.push_back(command);
    // VRF beyond the build
    if (VRFS < VRF_LIMIT) begin
      command.op = CMD_ADD;
      command.vrf = 4'(VRFS);
      command.prefix = ip(10, 110, 0, 0);
      command.length = 16;
      commands.push_back(command);
      command.op = CMD_DELETE;
      command.vrf = 4'hF;
      command.cover_length = 8;
      commands.push_back(command);
    end
    bad = commands.size();
    // Valid forms beside them: a length-0 delete ignores its cover
    command.op = CMD_DELETE;
    command.vrf = vrf;
    command.prefix = 0;
    command.length = 0;
    command.cover_length = 40;
    commands.push_back(command);
    command.op = CMD_ADD;
    command.vrf = VRFS > 1 ? 4'hF : vrf;
    command.prefix = ip(10, 110, 2, 0);
    command.length = 24;
    command.cover_length = 63;
    commands.push_back(command);

    foreach (commands[index]) begin
      u_host.push_command(commands[index]);
      if (index < bad && model.predicted[update_last_index()] != ST_BAD_COMMAND) begin
        tb_error($sformatf("the reference model does not reject bad command %0d", index));
      end
      update_run($urandom_range(0, 40));
    end
    u_host.wait_commands();
    update_read(REG_INT_STATUS, data);
    if (!data[1]) tb_error("INT_STATUS.CMD_FAILED clear after BAD_COMMAND statuses");
    u_host.write_ok(REG_INT_STATUS, 32'h2);
    update_read(REG_INT_STATUS, data);
    if (data[1]) tb_error("INT_STATUS.CMD_FAILED not cleared by writing 1");
    if (model.status_count[ST_BAD_COMMAND] != bad) begin
      tb_error($sformatf("%0d BAD_COMMAND statuses, expected %0d", model.status_count[ST_BAD_COMMAND], bad));
    end
    update_sweep(vrf, ip(10, 110, 0, 0), 5);
    update_sweep(vrf, ip(10, 110, 1, 0), 1);
    update_finish();
  endtask

  task automatic test_update_status_order();
    logic [3:0]  vrf;
    logic [31:0] data;
    int unsigned first;
    int unsigned position[6];
    command_t    bad;
    update_start();
    vrf = update_vrf(7);
    update_region(vrf, ip(10, 120, 0, 0), 13);
    update_region(vrf, ip(10, 200, 0, 0), 22);
    update_traffic_on = 1;

    first = model.version_count;
    update_add(vrf, ip(10, 120, 0, 0), 11);
    update_add(vrf, ip(10, 200, 1, 0), 24);
    update_add(vrf, ip(10, 121, 0, 0), 16);
    update_add(vrf, 0, 0);
    update_add(vrf, ip(10, 200, 2, 0), 24);
    bad = '0;
    bad.vrf = vrf;
    bad.length = 33;
    u_host.push_command(bad);
    u_host.wait_commands();
    // The disjoint /24 runs beside the /11, and the /16 inside it waits
    foreach (position[index]) position[index] = update_pop_position[first+index];
    if (position[2] < position[0]) tb_error("an overlapping add ended before the earlier add it waits for");
    if (position[1] > position[0]) tb_error("a disjoint /24 add did not finish before a long /11 add");
    if (position[3] < position[0] || position[3] < position[1] || position[3] < position[2]) begin
      tb_error("a default-route add ended before an earlier command");
    end
    if (position[4] < position[3] || position[5] < position[3]) begin
      tb_error("a command behind a default-route add ended before it");
    end

    // Overlapping commands on one /24 end in sequence order
    first = model.version_count;
    for (int index = 0; index < 12; index++) begin
      if (index % 3 == 2) update_delete(vrf, ip(10, 200, 3, 0), 24);
      else update_add(vrf, ip(10, 200, 3, 0), 24);
      if (index % 3 == 0) update_add(vrf, ip(10, 200, 3, 16 * index), 28);
      if (index % 3 == 1) update_add(vrf, ip(10, 200, 100 + index, 128), 25);
    end
    u_host.wait_commands();
    begin
      int unsigned previous;
      previous = 0;
      for (int index = first; index < model.version_count; index++) begin
        if (model.commands[index].prefix[31:8] != 24'h0AC803) continue;
        if (previous != 0 && update_pop_position[index] < update_pop_position[previous]) begin
          tb_error($sformatf("command %0d on 10.200.3.0/24 ended before command %0d", index, previous));
        end
        previous = index;
      end
    end
    update_read(REG_STATUS_POP, data);
    if (data[31]) tb_error("STATUS_POP of an empty FIFO gave VALID");
    update_expect_register(REG_CMD_LEVEL, {16'(model.version_count), 16'h0}, "CMD_LEVEL at the end");
    update_finish();
  endtask

  // ==========================================================================
  // Counterexamples of the protocol models
  // ==========================================================================
  task automatic update_wait_status(int unsigned index, longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (!update_code.exists(index) && cycle - start < limit) @(posedge clk);
    if (!update_code.exists(index)) tb_error($sformatf("command %0d has no status after %0d cycles", index, limit));
  endtask

  // A key reads e as invalid while a group-creating add runs, and retires
  // late; a default-route add pushed behind the add must not reach it
  task automatic test_update_model_u1();
    logic            [ 3:0] vrf;
    logic            [31:0] slow;
    logic            [31:0] key;
    longint unsigned        key_beat;
    int unsigned            slow_port;
    int unsigned            add_index;
    int unsigned            default_index;
    update_start();
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min  = 100;
    mem_latency_max  = 100;
    vrf              = update_vrf(2);
    update_preload('{update_route(vrf, ip(10, 20, 0, 0), 16, update_next_hop())});
    key      = ip(10, 1, 2, 5);
    key_beat = update_table_beat(vrf, key);
    do
      slow = ip(10, 20, $urandom_range(255), $urandom_range(255));
    while (update_port(
        update_table_beat(vrf, slow)
    ) == update_port(
        key_beat
    ));
    slow_port = update_port(update_table_beat(vrf, slow));
    u_update_monitor.watch(key_beat);
    update_result_watch_on = 0;
    mem_r_hold[slow_port] = 1;

    add_index = model.version_count;
    update_add(vrf, ip(10, 1, 2, 0), 28);
    update_send(0, vrf, slow);
    update_send(0, vrf, key);
    default_index = model.version_count;
    update_add(vrf, 0, 0);
    while (u_update_monitor.writes_to(key_beat) == 0 && !update_code.exists(add_index)) @(posedge clk);
    if (u_update_monitor.reads_of(key_beat) < 2) tb_error("the key had not read e before the pointer write");
    update_wait_status(add_index, 20_000);
    update_run(2_000);
    if (update_code.exists(default_index)) tb_error("the default-route add ended while an older key was held");
    update_expect_register(REG_DEFAULT_ROUTE + 12'(4 * vrf), 32'h0, "DEFAULT_ROUTE while an older key is held");
    mem_r_hold[slow_port]  = 0;
    update_result_watch_on = 1;
    u_host.wait_commands();
    u_update_monitor.unwatch(key_beat);
    update_finish();
  endtask

  // A default-route add pushed behind a long add changes the register only
  // after that add has ended, while keys read its range
  task automatic test_update_model_u3();
    logic            [ 3:0] vrf;
    logic            [23:0] next_hop;
    logic            [31:0] data;
    int unsigned            add_index;
    longint unsigned        start;
    update_start();
    set_full_rate();
    vrf = update_vrf(3);
    update_region(vrf, ip(10, 0, 0, 0), 12, 4);
    update_region(vrf, ip(10, 0, 0, 0), 8);
    update_traffic_on = 1;
    update_run(1_000);

    // Statuses stay in the FIFO, so the one of the long add must already be
    // there when the new default is first seen
    update_poll_on = 0;
    while (u_host.read_busy) @(posedge clk);
    add_index = model.version_count;
    next_hop  = update_next_hop();
    update_add(vrf, ip(10, 0, 0, 0), 12);
    update_add(vrf, 0, 0, next_hop);
    start = cycle;
    do begin
      update_run(100);
      update_read(REG_DEFAULT_ROUTE + 12'(4 * vrf), data);
    end while (data != {1'b1, 7'h0, next_hop} && cycle - start < 400_000);
    do begin
      update_read(REG_STATUS_POP, data);
      if (data[31]) update_status_seen(data[15:0], cmd_status_e'(data[26:24]));
    end while (data[31]);
    if (!update_code.exists(add_index)) tb_error("the default route changed before the long add ended");
    update_poll_on = 1;
    u_host.wait_commands();
    update_run(1_000);
    update_finish();
  endtask

  // With two groups, a key holding the old pointer of a collapsed group
  // keeps it in quarantine; the other group goes the same way, and a further
  // group-creating add ends with NO_GROUP
  task automatic test_update_model_u2();
    logic            [3:0] vrf;
    int                    group;
    longint unsigned       group_beat;
    longint unsigned       start;
    if (GROUPS != 2) begin
      tb_error($sformatf("this test runs with GROUP_COUNT 2, not %0d", GROUPS));
      return;
    end
    update_start();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min  = 60;
    mem_latency_max  = 60;
    vrf              = update_vrf(4);
    update_add(vrf, ip(10, 1, 2, 0), 24);
    update_add(vrf, ip(10, 1, 2, 128), 25);
    u_host.wait_commands();
    group = update_group_of(vrf, ip(10, 1, 2, 0));
    if (group < 0) begin
      tb_error("10.1.2.0/24 has no group");
      return;
    end

    // The key's group read is answered 20,000 cycles late
    group_beat = update_group_beat(group, 8'd200);
    mem_read_delay_once[group_beat] = 20_000;
    u_update_monitor.watch(group_beat);
    update_result_watch_on = 0;
    update_send(0, vrf, ip(10, 1, 2, 200));
    start = cycle;
    while (u_update_monitor.reads_issued_to(group_beat) == 0 && cycle - start < 2_000) @(posedge clk);
    if (u_update_monitor.reads_issued_to(group_beat) == 0) tb_error("the key never read its group");

    update_delete(vrf, ip(10, 1, 2, 128), 25);
    u_host.wait_commands();
    update_expect_groups("first group quarantined behind the held key", 1, 0, 1);
    update_add(vrf, ip(10, 5, 5, 128), 25);
    update_delete(vrf, ip(10, 5, 5, 128), 25);
    u_host.wait_commands();
    update_expect_groups("both groups quarantined behind the held key", 0, 0, 2);
    update_add_refused(vrf, ip(10, 6, 6, 128), 25, ST_NO_GROUP);
    u_host.wait_commands();
    update_expect_groups("after NO_GROUP", 0, 0, 2);
    if (results_received[0] != 0) tb_error("the held key returned before its group read was answered");

    drain(40_000);
    update_result_watch_on = 1;
    u_update_monitor.unwatch(group_beat);
    update_check_groups("after the held key retired");
    update_add(vrf, ip(10, 6, 6, 128), 25);
    u_host.wait_commands();
    update_sweep(vrf, ip(10, 1, 2, 0), 3);
    update_sweep(vrf, ip(10, 6, 6, 0), 3);
    update_finish();
  endtask

  // While the collapse write's B is held, the group stays allocated; it
  // enters quarantine only after that B
  task automatic test_update_model_u6();
    logic            [3:0] vrf;
    longint unsigned       entry_beat;
    int unsigned           delete_index;
    update_start();
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min  = 80;
    mem_latency_max  = 80;
    vrf              = update_vrf(5);
    update_add(vrf, ip(10, 3, 3, 0), 24);
    update_add(vrf, ip(10, 3, 3, 64), 26);
    u_host.wait_commands();
    update_region(vrf, ip(10, 3, 3, 0), 24, 3);
    update_region(vrf, ip(10, 3, 0, 0), 16);
    update_traffic_on = 1;
    update_run(500);

    entry_beat = update_table_beat(vrf, ip(10, 3, 3, 0));
    u_update_monitor.watch(entry_beat);
    mem_write_delay_once[entry_beat] = 3_000;
    delete_index = model.version_count;
    update_delete(vrf, ip(10, 3, 3, 64), 26);
    while (u_update_monitor.writes_to(entry_beat) == 0 && !update_code.exists(delete_index)) @(posedge clk);
    repeat (4) begin
      update_run(400);
      if (u_update_monitor.watched_writes.exists(entry_beat)) break;
      update_expect_groups("collapse write without its B", GROUPS - 1, 1, 0);
    end
    u_host.wait_commands();
    if (u_update_monitor.watched_writes.exists(
            entry_beat
        ) && u_update_monitor.watched_writes[entry_beat][0].b_cycle -
            u_update_monitor.watched_writes[entry_beat][0].aw_cycle < 2_000) begin
      tb_error("the collapse write's B was not held");
    end
    u_update_monitor.unwatch(entry_beat);
    update_check_groups("after the collapse");
    update_finish();
  endtask

  // Two /24 adds in one first-level beat, both read before either writes
  task automatic test_update_model_m1();
    logic            [ 3:0] vrf;
    longint unsigned        beat;
    int unsigned            port;
    longint unsigned        start;
    logic            [23:0] hops  [2];
    int unsigned            count;
    update_start();
    vrf  = update_vrf(6);
    beat = update_table_beat(vrf, ip(10, 1, 2, 0));
    port = update_port(beat);
    u_update_monitor.watch(beat);
    update_result_watch_on = 0;
    mem_r_hold[port] = 1;
    foreach (hops[index]) begin
      hops[index] = update_next_hop();
      update_add(vrf, ip(10, 1, 2 + index, 0), 24, hops[index]);
    end
    start = cycle;
    while (u_update_monitor.reads_issued_to(beat) < 2 && cycle - start < 5_000) @(posedge clk);
    if (u_update_monitor.reads_issued_to(beat) < 2) tb_error("the two adds did not both read their beat");
    update_run(200);
    mem_r_hold[port] = 0;
    update_result_watch_on = 1;
    u_host.wait_commands();
    count = u_update_monitor.watched_writes.exists(beat) ? u_update_monitor.watched_writes[beat].size() : 0;
    if (count != 2) tb_error($sformatf("%0d writes of the shared beat, expected 2", count));
    for (int index = 0; index < count; index++) begin
      if (!(u_update_monitor.watched_writes[beat][index].strobe inside {32'hF << 8, 32'hF << 12})) begin
        tb_error(
            $sformatf(
            "write %0d of the shared beat has WSTRB 0x%08h", index, u_update_monitor.watched_writes[beat][index].strobe
            ));
      end
    end
    if (count == 2 && u_update_monitor.watched_writes[beat][0].strobe == u_update_monitor.watched_writes[beat][1].strobe)
    begin
      tb_error("both writes of the shared beat strobe the same entry");
    end
    foreach (hops[index]) begin
      if (update_entry(vrf, ip(10, 1, 2 + index, 0)) != update_direct(24, hops[index])) begin
        tb_error($sformatf("entry of 10.1.%0d.0 holds 0x%08h", 2 + index, update_entry(vrf, ip(10, 1, 2 + index, 0))));
      end
    end
    u_update_monitor.unwatch(beat);
    update_sweep(vrf, ip(10, 1, 2, 0), 7);
    update_sweep(vrf, ip(10, 1, 3, 0), 7);
    update_finish();
  endtask

  // Group-creating adds with write responses far out of order; the
  // monitor checks every fill B against the pointer write
  task automatic test_update_model_m3();
    logic [3:0] vrf;
    update_start();
    vrf = update_vrf(7);
    mem_latency_mode = LATENCY_DESCENDING;
    mem_latency_min = 1;
    mem_latency_max = 400;
    update_add(vrf, ip(10, 7, 0, 0), 16);
    u_host.wait_commands();
    update_region(vrf, ip(10, 7, 0, 0), 20, 3);
    update_traffic_on = 1;
    u_update_monitor.clear_statistics();
    for (int index = 0; index < 16; index++) begin
      while (model.outstanding() > 1) @(posedge clk);
      update_add(vrf, ip(10, 7, index, $urandom_range(255)), $urandom_range(25, 32));
    end
    u_host.wait_commands();
    if (u_update_monitor.publish_log.size() != 16) begin
      tb_error($sformatf("%0d pointer writes seen for 16 group-creating adds", u_update_monitor.publish_log.size()));
    end
    for (int index = 0; index < 16; index++) update_sweep(vrf, ip(10, 7, index, 0), 5);
    update_finish();
  endtask

  // A collapsing delete whose group write answers late issues its
  // collapse write only after that B
  task automatic test_update_model_m5();
    logic            [3:0] vrf;
    int                    group;
    longint unsigned       group_beat;
    longint unsigned       entry_beat;
    update_start();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min  = 80;
    mem_latency_max  = 80;
    vrf              = update_vrf(8);
    update_add(vrf, ip(10, 4, 4, 0), 24);
    update_add(vrf, ip(10, 4, 4, 64), 26);
    u_host.wait_commands();
    update_region(vrf, ip(10, 4, 4, 0), 24, 3);
    update_traffic_on = 1;
    group = update_group_of(vrf, ip(10, 4, 4, 0));
    if (group < 0) begin
      tb_error("10.4.4.0/24 has no group");
      return;
    end
    group_beat = update_group_beat(group, 8'd64);
    entry_beat = update_table_beat(vrf, ip(10, 4, 4, 0));
    u_update_monitor.watch(group_beat);
    u_update_monitor.watch(entry_beat);
    mem_write_delay_once[group_beat] = 2_000;
    update_delete(vrf, ip(10, 4, 4, 64), 26);
    u_host.wait_commands();
    if (!u_update_monitor.watched_writes.exists(
            group_beat
        ) || !u_update_monitor.watched_writes.exists(
            entry_beat
        )) begin
      tb_error("the delete did not write both the group beat and e");
    end else if (u_update_monitor.watched_writes[entry_beat][0].issue_cycle <=
                 u_update_monitor.watched_writes[group_beat][0].b_cycle) begin
      tb_error($sformatf(
               "collapse write issued in cycle %0d, before the B of a group write in cycle %0d",
               u_update_monitor.watched_writes[entry_beat][0].issue_cycle,
               u_update_monitor.watched_writes[group_beat][0].b_cycle
               ));
    end
    u_update_monitor.unwatch(group_beat);
    u_update_monitor.unwatch(entry_beat);
    update_check_groups("after the collapse");
    update_finish();
  endtask

  // A /25 behind a /24 that holds it starts only after the /24 has
  // ended; the /24 beside it in the same beat waits behind the /25
  task automatic test_update_model_m4();
    logic            [3:0] vrf;
    longint unsigned       beat;
    longint unsigned       first_b;
    update_start();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min  = 250;
    mem_latency_max  = 250;
    vrf              = update_vrf(9);
    beat             = update_table_beat(vrf, ip(10, 1, 2, 0));
    u_update_monitor.watch(beat);
    update_add(vrf, ip(10, 1, 2, 0), 24);
    update_add(vrf, ip(10, 1, 2, 128), 25);
    update_add(vrf, ip(10, 1, 3, 0), 24);
    u_host.wait_commands();
    if (!u_update_monitor.watched_writes.exists(beat) || u_update_monitor.watched_reads[beat].size() < 3) begin
      tb_error("the three commands did not read and write their shared beat");
    end else begin
      first_b = u_update_monitor.watched_writes[beat][0].b_cycle;
      for (int index = 1; index < u_update_monitor.watched_reads[beat].size(); index++) begin
        if (u_update_monitor.watched_reads[beat][index].ar_cycle <= first_b) begin
          tb_error($sformatf(
                   "a read of the shared beat issued in cycle %0d, before the /24 ended in cycle %0d",
                   u_update_monitor.watched_reads[beat][index].ar_cycle,
                   first_b
                   ));
        end
      end
    end
    u_update_monitor.unwatch(beat);
    update_sweep(vrf, ip(10, 1, 2, 0), 3);
    update_sweep(vrf, ip(10, 1, 3, 0), 7);
    update_finish();
  endtask

  // A delete whose only write gets SLVERR although the memory applied it
  // ends with MEMORY_ERROR, and the resent delete with NOT_FOUND
  task automatic test_update_model_ce1();
    logic            [3:0] vrf;
    longint unsigned       beat;
    update_start();
    vrf = update_vrf(10);
    update_add(vrf, 0, 0);
    update_add(vrf, ip(10, 8, 0, 0), 21);
    u_host.wait_commands();
    update_region(vrf, ip(10, 8, 0, 0), 16);
    update_region(vrf, ip(10, 8, 0, 0), 21, 3);
    update_traffic_on = 1;
    update_run(500);

    beat = update_table_beat(vrf, ip(10, 8, 0, 0));
    mem_write_error_beat[beat] = AXI_RESP_SLVERR;
    mem_write_error_applies = 1;
    update_allow_next(code_bit(ST_MEMORY_ERROR));
    update_delete(vrf, ip(10, 8, 0, 0), 21);
    u_host.wait_commands();
    mem_write_error_beat.delete(beat);
    mem_write_error_applies = 0;
    for (int third = 0; third < 8; third++) begin
      if (update_entry(vrf, ip(10, 8, third, 0)) != 32'h0) tb_error("the applied delete left an entry");
    end
    update_check_groups("after the failed delete");
    update_delete(vrf, ip(10, 8, 0, 0), 21);
    u_host.wait_commands();
    if (update_code_of(update_last_index()) != ST_NOT_FOUND) tb_error("the resent delete did not end with NOT_FOUND");
    update_check_groups("after the resent delete");
    for (int third = 0; third < 8; third++) update_sweep(vrf, ip(10, 8, third, 0), 17);
    update_finish();
  endtask

  // ==========================================================================
  // Targets
  // ==========================================================================
  // Group-creating adds one or two at a time under lookup traffic, at a fixed
  // memory latency; keys never read the first-level beats of the adds
  task automatic test_update_latency(int unsigned latency);
    logic [3:0] vrf;
    update_start();
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min = latency;
    mem_latency_max = latency;
    vrf = update_vrf(4);
    update_add(vrf, ip(10, 70, 0, 0), 16);
    for (int index = 0; index < 16; index++) update_add(vrf, ip(10, 71, index, 128), 25);
    u_host.wait_commands();
    update_region(vrf, ip(10, 70, 0, 0), 16, 7);
    for (int index = 0; index < 16; index++) update_region(vrf, ip(10, 71, index, 0), 24);
    update_traffic_on = 1;
    update_run(1_000);
    u_update_monitor.clear_statistics();
    u_update_monitor.latency_check = 1;

    for (int index = 0; index < 48; index++) begin
      while (model.outstanding() > 1) @(posedge clk);
      update_add(vrf, ip(10, 80, index, $urandom_range(255)), $urandom_range(25, 32));
      if (index % 4 == 3) update_add(vrf, ip(10, 80, index, 0), 30);
      if (index % 8 == 7) update_delete(vrf, ip(10, 80, index - 4, 0), 30);
      update_run($urandom_range(0, 200));
    end
    u_host.wait_commands();
    u_update_monitor.report($sformatf("latency %0d", latency));
    print_publish_figure($sformatf("update_latency_%0d", latency));
    u_update_monitor.latency_check = 0;
    update_finish();
  endtask

  // Group-creating adds two and four at a time, each in its own first-level
  // beat, so their fills run in the same cycles, at a fixed memory latency
  // under lookup traffic; every add is held to the update latency target
  task automatic test_update_fill_overlap();
    logic        [3:0] vrf;
    int unsigned       width;
    update_start();
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min = 100;
    mem_latency_max = 100;
    vrf = update_vrf(5);
    update_add(vrf, ip(10, 70, 0, 0), 16);
    for (int index = 0; index < 16; index++) update_add(vrf, ip(10, 71, index, 128), 25);
    u_host.wait_commands();
    update_region(vrf, ip(10, 70, 0, 0), 16, 7);
    for (int index = 0; index < 16; index++) update_region(vrf, ip(10, 71, index, 0), 24);
    update_traffic_on = 1;
    update_run(1_000);
    u_update_monitor.clear_statistics();
    u_update_monitor.latency_check = 1;

    for (int round = 0; round < 12; round++) begin
      width = round % 2 == 0 ? 2 : 4;
      for (int add = 0; add < width; add++) begin
        update_add(vrf, ip(10, 90 + round, add * 8, $urandom_range(255)), $urandom_range(25, 32));
      end
      u_host.wait_commands();
      update_run($urandom_range(50, 150));
    end
    u_update_monitor.report("fill overlap");
    print_publish_figure("update_fill_overlap");
    u_update_monitor.latency_check = 0;
    update_finish();
  endtask

  // Four group-creating adds whose reads of e are all answered in one cycle,
  // so their fills start together whatever the spacing of their pushes
  task automatic test_update_fill_aligned();
    logic [3:0] vrf;
    logic [31:0] prefix;
    longint unsigned answer;
    update_start();
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min = 100;
    mem_latency_max = 100;
    vrf = update_vrf(6);
    update_add(vrf, ip(10, 70, 0, 0), 16);
    for (int index = 0; index < 16; index++) update_add(vrf, ip(10, 71, index, 128), 25);
    u_host.wait_commands();
    update_region(vrf, ip(10, 70, 0, 0), 16, 7);
    for (int index = 0; index < 16; index++) update_region(vrf, ip(10, 71, index, 0), 24);
    update_traffic_on = 1;
    update_run(1_000);
    u_update_monitor.clear_statistics();
    u_update_monitor.latency_check = 1;

    for (int round = 0; round < 12; round++) begin
      answer = cycle + 400;
      for (int add = 0; add < 4; add++) begin
        prefix = ip(10, 110 + round, add * 8, $urandom_range(255));
        mem_read_due_once[update_table_beat(vrf, prefix)] = answer;
        update_add(vrf, prefix, $urandom_range(25, 32));
      end
      u_host.wait_commands();
      update_run($urandom_range(50, 150));
    end
    u_update_monitor.report("fill aligned");
    print_publish_figure("update_fill_aligned");
    u_update_monitor.latency_check = 0;
    update_finish();
  endtask

  // Three adds of /25 to /28 inside existing groups, whose every group read
  // changes its beat, run beside one group-creating add. In even rounds the
  // read of e is answered one cycle ahead of the first eight group reads of
  // each range add, so their modify-stage writes meet the fill and the rest
  // of a /25's reads compete with it. In odd rounds it is answered one cycle
  // after them, so its response waits behind theirs.
  task automatic test_update_fill_contention();
    localparam int unsigned RANGE_GROUPS = 24;
    logic            [ 3:0] vrf;
    logic            [31:0] prefix;
    logic            [31:0] range_prefix;
    int unsigned            range_length;
    int unsigned            first_beat;
    int unsigned            last_beat;
    int                     group;
    int unsigned            next_group;
    longint unsigned        answer;
    update_start();
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min = 40;
    mem_latency_max = 40;
    vrf = update_vrf(7);
    update_add(vrf, ip(10, 70, 0, 0), 16);
    for (int index = 0; index < 16; index++) update_add(vrf, ip(10, 71, index, 128), 25);
    for (int index = 0; index < RANGE_GROUPS; index++) update_add(vrf, ip(10, 72, index, 128), 25);
    u_host.wait_commands();
    update_region(vrf, ip(10, 70, 0, 0), 16, 7);
    for (int index = 0; index < 16; index++) update_region(vrf, ip(10, 71, index, 0), 24);
    update_traffic_on = 1;
    update_run(1_000);
    u_update_monitor.clear_statistics();
    u_update_monitor.latency_check = 1;

    next_group = 0;
    for (int round = 0; round < 24; round++) begin
      answer = cycle + 400;
      for (int range = 0; range < 3; range++) begin
        range_length = round % 3 == 2 ? $urandom_range(26, 28) : 25;
        range_prefix = ip(10, 72, next_group % RANGE_GROUPS, $urandom_range(255)) & prefix_mask(range_length);
        next_group++;
        group = update_group_of(vrf, range_prefix);
        if (group < 0) tb_error($sformatf("no group behind %s", address_text(range_prefix)));
        first_beat = range_prefix[7:3];
        last_beat = first_beat + (32'h1 << (32 - range_length)) / 8 - 1;
        for (int unsigned beat = first_beat; beat <= last_beat && beat < first_beat + 8; beat++) begin
          mem_read_due_once[update_group_beat(group, 8'(beat << 3))] = answer + 1;
        end
        update_add(vrf, range_prefix, range_length);
      end
      prefix = ip(10, 130 + round, 0, $urandom_range(255));
      mem_read_due_once[update_table_beat(vrf, prefix)] = round % 2 == 0 ? answer : answer + 2;
      update_add(vrf, prefix, $urandom_range(25, 32));
      u_host.wait_commands();
      update_run($urandom_range(50, 150));
    end
    u_update_monitor.report("fill contention");
    print_publish_figure("update_fill_contention");
    print_contention_rounds();
    u_update_monitor.latency_check = 0;
    update_finish();
  endtask

  // A first-level beat on the given port under the given first octet, one
  // that no earlier call with the same counter returned
  function automatic logic [31:0] bound_dest(logic [3:0] vrf, int unsigned octet, int unsigned port,
                                             ref int unsigned next);
    logic [31:0] dest;
    do begin
      dest = {8'(octet), 13'(next), 11'h0};
      next++;
    end while (update_port(update_table_beat(vrf, dest)) != port);
    return dest;
  endfunction

  // Four group-creating adds, each in its own first-level beat. A burst of
  // lookups is sent in which every fourth key, and so every fourth slot, falls
  // in one completion-buffer bank. Those keys read first-level beats that all
  // four ports answer in the same eight cycles, so each of their beats waits
  // for the bank. In the first 24 rounds the read of e of one add is answered
  // on its port right behind them, and the reads of e of the other three one
  // to 24 cycles later, swept over the rounds, so that their fills start
  // just ahead of the held add's fill. In the last eight rounds the reads of
  // e of all four adds are held in this way, one on each port.
  task automatic test_update_bound_fill();
    localparam int unsigned HELD_BEATS = 8;
    logic            [ 3:0] vrf;
    logic            [31:0] dest;
    logic            [31:0] prefix;
    int unsigned            next_key;
    int unsigned            next_add;
    int unsigned            held_port;
    int unsigned            held_position;
    int unsigned            other;
    longint unsigned        answer;
    update_start();
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min = 100;
    mem_latency_max = 100;
    vrf = update_vrf(8);
    u_update_monitor.clear_statistics();
    u_update_monitor.latency_check = 1;

    next_key = 0;
    next_add = 0;
    for (int round = 0; round < 32; round++) begin
      held_port = round % PORT_COUNT;
      held_position = (round / PORT_COUNT) % 4;
      answer = cycle + 300;

      // Lookup burst on one stream, so that slots follow the key order
      for (int index = 0; index < 4 * HELD_BEATS * PORT_COUNT; index++) begin
        if (index % 4 == 0) begin
          dest = bound_dest(vrf, 40, (index / 4) % PORT_COUNT, next_key);
          mem_read_due_once[update_table_beat(vrf, dest)] = answer + (index / 4) / PORT_COUNT;
        end else begin
          dest = bound_dest(vrf, 40, index % PORT_COUNT, next_key);
        end
        update_send(0, vrf, dest | 32'($urandom_range(2047)));
      end
      update_run(150);

      // Held add and three others
      other = 0;
      for (int add = 0; add < 4; add++) begin
        if (add == held_position) begin
          prefix = bound_dest(vrf, 11, held_port, next_add) | 32'($urandom_range(2047));
          mem_read_due_once[update_table_beat(vrf, prefix)] = answer + HELD_BEATS - 1;
        end else if (round >= 24) begin
          other++;
          prefix = bound_dest(vrf, 11, (held_port + other) % PORT_COUNT, next_add) | 32'($urandom_range(2047));
          mem_read_due_once[update_table_beat(vrf, prefix)] = answer + HELD_BEATS - 1 + (round % 2) * other;
        end else begin
          other++;
          prefix = bound_dest(vrf, 11, (held_port + other) % PORT_COUNT, next_add) | 32'($urandom_range(2047));
          mem_read_due_once[update_table_beat(vrf, prefix)] = answer + HELD_BEATS + round;
        end
        update_add(vrf, prefix, $urandom_range(25, 32));
      end
      u_host.wait_commands();
      update_run(100);
    end
    u_update_monitor.report("bound fill");
    print_publish_figure("update_bound_fill");
    u_update_monitor.latency_check = 0;
    update_finish();
  endtask

  // Lookups on one port keep its first-level and group queues busy, and the
  // other three contexts run /24 adds and deletes over existing groups, whose
  // group reads wait in that port's update queue and hold the shared read
  // stage and update read slice behind them. A group-creating add whose read
  // of e is on that port then finds the other contexts' reads ahead of it in
  // the read arbiter, the read stage, the update read slice and the queue.
  bit                bound_feed_on;
  logic       [ 3:0] bound_vrf;
  logic       [31:0] bound_group_keys [$];
  logic       [31:0] bound_direct_keys[$];

  task automatic bound_feed();
    forever begin
      @(posedge clk);
      if (!bound_feed_on) continue;
      while (key_queue[0].size() < 48) begin
        if ($urandom_range(3) != 0) begin
          update_send(0, bound_vrf, bound_group_keys[$urandom_range(bound_group_keys.size()-1)]);
        end else begin
          update_send(0, bound_vrf, bound_direct_keys[$urandom_range(bound_direct_keys.size()-1)] |
                      32'($urandom_range(2047)));
        end
      end
    end
  endtask

  task automatic test_update_bound_reads();
    localparam int unsigned BUSY_PORT = 2;
    logic            [ 3:0] vrf;
    logic            [31:0] dest;
    logic            [31:0] slash24;
    logic            [31:0] prefix;
    logic            [31:0] ranges     [3];
    int                     group;
    int unsigned            next_beat;
    int unsigned            next_add;
    int unsigned            chosen;
    update_start();
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min = 40;
    mem_latency_max = 40;
    vrf = update_vrf(9);

    // Sixteen groups under two first-level beats of the busy port
    next_beat = 0;
    for (int beat = 0; beat < 2; beat++) begin
      dest = bound_dest(vrf, 12, BUSY_PORT, next_beat);
      for (int index = 0; index < 8; index++) update_add(vrf, dest | 32'(index << 8) | 32'd128, 25);
    end
    for (int index = 0; index < 32; index++) update_add(vrf, ip(15, index, 0, 128), 25);
    u_host.wait_commands();

    // Range groups whose beat 0 is on the busy port, so that the three
    // contexts' group reads reach that port in the same cycles
    chosen = 0;
    for (int index = 0; index < 32 && chosen < 3; index++) begin
      group = update_group_of(vrf, ip(15, index, 0, 0));
      if (group >= 0 && update_port(update_group_beat(group, 8'd0)) == BUSY_PORT) begin
        ranges[chosen] = ip(15, index, 0, 0);
        chosen++;
      end
    end
    if (chosen < 3) tb_error($sformatf("only %0d range groups start on port %0d", chosen, BUSY_PORT));

    // Lookup keys whose first-level and group beats are all on the busy port
    bound_group_keys.delete();
    bound_direct_keys.delete();
    next_beat = 0;
    for (int beat = 0; beat < 2; beat++) begin
      dest = bound_dest(vrf, 12, BUSY_PORT, next_beat);
      for (int index = 0; index < 8; index++) begin
        slash24 = dest | 32'(index << 8);
        group = update_group_of(vrf, slash24);
        if (group < 0) tb_error($sformatf("no group behind %s", address_text(slash24)));
        for (int unsigned low = 0; low < 256; low++) begin
          if (update_port(update_group_beat(group, 8'(low))) == BUSY_PORT) bound_group_keys.push_back(slash24 | low);
        end
      end
    end
    next_beat = 0;
    for (int index = 0; index < 16; index++) bound_direct_keys.push_back(bound_dest(vrf, 13, BUSY_PORT, next_beat));
    bound_vrf = vrf;
    fork
      bound_feed();
    join_none
    bound_feed_on = 1;
    update_run(1_000);
    u_update_monitor.clear_statistics();
    u_update_monitor.latency_check = 1;

    next_add = 0;
    for (int round = 0; round < 24; round++) begin
      for (int range = 0; range < 3; range++) begin
        if (round % 2 == 0) update_add(vrf, ranges[range], 24);
        else update_delete(vrf, ranges[range], 24);
      end
      update_run(20 + 2 * round);
      prefix = bound_dest(vrf, 14, BUSY_PORT, next_add) | 32'($urandom_range(2047));
      update_add(vrf, prefix, $urandom_range(25, 32));
      u_host.wait_commands();
      update_run(50);
    end
    u_update_monitor.report("bound reads");
    print_publish_figure("update_bound_reads");
    u_update_monitor.latency_check = 0;
    bound_feed_on = 0;
    update_finish();
  endtask

  // A short add shows update beats on ports 1 to 3 in the same cycle, and one
  // on port 0 a cycle later. Three group-creating adds have their reads of e
  // answered on ports 1 to 3 at about the same time, so those lanes turn
  // urgent while a direct-entry lookup on port 0 waits behind the update
  // beat of port 0. The answers of the reads of e and of the lookup are
  // swept over the rounds. Every read is checked to have issued before its
  // answer cycle, so that each round runs the case.
  task automatic test_lookup_latency_urgent();
    localparam int unsigned ROUNDS = 32;
    logic            [ 3:0] vrf;
    logic            [31:0] range;
    logic            [31:0] prefix;
    logic            [31:0] dest;
    logic            [31:0] lookups    [$];
    longint unsigned        beat;
    longint unsigned        answer;
    longint unsigned        sent;
    longint unsigned        planned    [$];
    longint                 excess;
    longint                 worst;
    int unsigned            next_range;
    int unsigned            next_add;
    int unsigned            entry_delay;
    int unsigned            lookup_delay;
    int unsigned            measured;
    bit                     found;
    update_start();
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min = 60;
    mem_latency_max = 60;
    vrf = update_vrf(10);

    // Direct entries for the lookups, whose beats are on port 0
    update_add(vrf, ip(50, 0, 0, 0), 16);
    u_host.wait_commands();
    for (int unsigned index = 0; index < 32; index++) begin
      dest = ip(50, 0, 0, 0) | 32'(index << 11);
      if (update_port(update_table_beat(vrf, dest)) == 0) lookups.push_back(dest);
    end
    update_run(200);

    scoreboard.log_latency = 1;
    mem_log_reads = 1;
    worst = 0;
    measured = 0;
    next_add = 0;
    next_range = 0;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      entry_delay = round % 4;
      lookup_delay = 1 + (round / 4) % 4;
      answer = cycle + 300;
      planned.delete();
      mem_read_log.delete();

      // Short add over eight beats. A context keeps four first-level reads
      // outstanding, so its fifth beat is read once one of the first four is
      // answered. The range is picked with its fifth beat on port 0, and the
      // beat of the first four on port 0 is answered early.
      do begin
        range = ip(20, next_range, 0, 0);
        next_range++;
      end while (update_port(update_table_beat(vrf, range | 32'(4 << 11))) != 0);
      for (int unsigned index = 0; index < 5; index++) begin
        beat = update_table_beat(vrf, range | 32'(index << 11));
        if (index == 4) mem_read_due_once[beat] = answer + 1;
        else if (update_port(beat) == 0) mem_read_due_once[beat] = answer - 30;
        else mem_read_due_once[beat] = answer;
        planned.push_back(beat);
      end
      update_add(vrf, range, 18);

      // Group-creating adds with their reads of e on ports 1 to 3
      for (int unsigned port = 1; port < PORT_COUNT; port++) begin
        prefix = bound_dest(vrf, 30, port, next_add) | 32'($urandom_range(2047));
        beat = update_table_beat(vrf, prefix);
        mem_read_due_once[beat] = answer + entry_delay;
        planned.push_back(beat);
        update_add(vrf, prefix, $urandom_range(25, 32));
      end

      // The lookup, sent once every read above has issued
      while (cycle < answer - 40) @(posedge clk);
      dest = lookups[round % lookups.size()] | 32'($urandom_range(2047));
      beat = update_table_beat(vrf, dest);
      mem_read_due_once[beat] = answer + lookup_delay;
      sent = cycle;
      update_send(0, vrf, dest);
      while (cycle < answer) @(posedge clk);
      foreach (planned[index]) begin
        if (mem_read_due_once.exists(planned[index])) begin
          tb_error($sformatf("round %0d: beat 0x%0h was not read before its answer cycle", round, planned[index]));
        end
      end
      u_host.wait_commands();
      update_run(100);

      // Latency beyond the lookup's own first-level read
      found = 0;
      foreach (scoreboard.latency_log[index]) begin
        if (scoreboard.latency_log[index].key[31:0] != dest || scoreboard.latency_log[index].accept_cycle < sent) continue;
        foreach (mem_read_log[read]) begin
          if (mem_read_log[read].beat != beat || mem_read_log[read].start_cycle < sent) continue;
          excess = scoreboard.latency_log[index].result_cycle - scoreboard.latency_log[index].accept_cycle -
              mem_read_log[read].latency;
          found = 1;
          measured++;
          if (excess > worst) worst = excess;
          if (excess > 16) begin
            tb_error($sformatf("round %0d: lookup of %s took %0d cycles beyond its memory latency of %0d", round,
                               address_text(dest), excess, mem_read_log[read].latency));
          end
          break;
        end
        break;
      end
      if (!found) tb_error($sformatf("round %0d: the lookup of %s was not timed", round, address_text(dest)));
      scoreboard.latency_log.delete();
    end
    $display("FIGURE lookup_latency_urgent lookups=%0d worst_beyond_memory=%0d limit=16", measured, worst);
    scoreboard.log_latency = 0;
    mem_log_reads = 0;
    update_finish();
  endtask

  // Worst add of the rounds whose read of e is answered before the range
  // adds' group reads, and of those where it is answered after them
  function automatic void print_contention_rounds();
    longint worst[2];
    longint over;
    worst = '{0, 0};
    foreach (u_update_monitor.publish_log[index]) begin
      if (u_update_monitor.publish_log[index].failed || !u_update_monitor.publish_log[index].exact) continue;
      over = longint'(u_update_monitor.publish_log[index].elapsed) -
          longint'(u_update_monitor.publish_log[index].read_latency + u_update_monitor.publish_log[index].fill_latency +
                   u_update_monitor.publish_log[index].pointer_latency);
      if (over > worst[index % 2]) worst[index % 2] = over;
    end
    $display("FIGURE update_fill_contention_rounds e_first=%0d e_after=%0d", worst[0], worst[1]);
  endfunction

  function automatic void print_publish_figure(string title);
    int unsigned timed;
    longint      worst;
    longint      over;
    timed = 0;
    worst = 0;
    foreach (u_update_monitor.publish_log[index]) begin
      if (u_update_monitor.publish_log[index].failed || !u_update_monitor.publish_log[index].exact) continue;
      timed++;
      over = longint'(u_update_monitor.publish_log[index].elapsed) -
          longint'(u_update_monitor.publish_log[index].read_latency + u_update_monitor.publish_log[index].fill_latency +
                   u_update_monitor.publish_log[index].pointer_latency);
      if (over > worst) worst = over;
    end
    $display("FIGURE %s timed_adds=%0d worst_beyond_memory=%0d target=64", title, timed, worst);
    if (timed < 20) tb_error($sformatf("only %0d group-creating adds were timed", timed));
  endfunction

  // 100,000 keys, 30% in groups, latency 40 to 250, a /25 to /32 add or delete
  // every 400 cycles, sinks always ready
  task automatic test_update_throughput(int unsigned stream_count);
    logic            [ 3:0] vrf;
    logic            [31:0] group_slash24s[$];
    logic            [31:0] recent        [$];
    logic            [31:0] dest;
    int unsigned            group_keys;
    int unsigned            next_create;
    int unsigned            created       [$];
    int unsigned            commands;
    real                    rate;
    longint unsigned        next_command;
    route_t                 preload       [$];
    update_start();
    vrf = update_vrf(1);
    preload.push_back(update_route(vrf, ip(20, 0, 0, 0), 8, update_next_hop()));
    for (int index = 0; index < 24; index++) begin
      preload.push_back(update_route(vrf, ip(20, $urandom_range(255), 0, 0), 16, update_next_hop()));
    end
    update_preload(preload);
    for (int index = 0; index < 96; index++) begin
      dest = ip(20, $urandom_range(255), $urandom_range(255), 0);
      group_slash24s.push_back(dest);
      update_add(vrf, dest | 32'($urandom_range(255)), $urandom_range(25, 32));
      update_add(vrf, dest | 32'($urandom_range(255)), $urandom_range(25, 32));
    end
    u_host.wait_commands();
    update_check_groups("throughput table built");
    update_drain();

    set_full_rate();
    group_keys = 0;
    for (int index = 0; index < 100_000; index++) begin
      if ($urandom_range(999) < 300) begin
        dest = group_slash24s[$urandom_range(group_slash24s.size()-1)] | 32'($urandom_range(255));
        group_keys++;
      end else begin
        do dest = ip(20, $urandom_range(255), $urandom_range(255), $urandom_range(255));
            while (update_group_of(vrf, dest) >= 0);
      end
      update_send(index % stream_count, vrf, dest);
    end

    // Updates: group-creating adds and collapses in 30.0.0.0/16, which keys
    // never read, alternate with changes inside the groups that keys read
    u_update_monitor.clear_statistics();
    u_update_monitor.latency_check = 1;
    next_create = 0;
    commands = 0;
    next_command = cycle + 400;
    while (key_queue[0].size() > 0 || (stream_count > 1 && key_queue[1].size() > 0)) begin
      while (cycle < next_command) @(posedge clk);
      next_command += 400;
      commands++;
      case (commands % 4)
        0: begin
          update_add(vrf, ip(30, 0, next_create % 256, 0) | 32'($urandom_range(255)), $urandom_range(25, 32));
          created.push_back(next_create % 256);
          next_create++;
        end
        2: begin
          if (created.size() > 6) begin
            route_t long_routes[$];
            int unsigned third;
            third = created.pop_front();
            update_collect(vrf, 25, long_routes);
            foreach (long_routes[index]) begin
              if (long_routes[index].prefix[31:8] == {8'd30, 8'd0, 8'(third)}) begin
                update_delete(vrf, long_routes[index].prefix, long_routes[index].length);
                break;
              end
            end
          end
        end
        // A /24 that no recent command used, so no command waits at the head
        // of the FIFO for a range hazard and every add is pushed to an idle head
        default: begin
          do dest = group_slash24s[$urandom_range(group_slash24s.size()-1)]; while (dest inside {recent});
          recent.push_back(dest);
          if (recent.size() > 8) void'(recent.pop_front());
          dest |= 32'($urandom_range(255));
          if ($urandom_range(1) == 0) update_add(vrf, dest, $urandom_range(26, 32));
          else update_delete(vrf, dest, $urandom_range(26, 32));
        end
      endcase
    end
    drain();
    u_host.wait_commands();
    rate = keys_per_cycle(0, STREAM_LIMIT - 1);
    $display(
        "FIGURE update_throughput streams=%0d keys=100000 group_fraction=%0.3f commands=%0d keys_per_cycle=%0.4f target=0.98",
        stream_count, real'(group_keys) / 100_000.0, commands, rate);
    u_update_monitor.report("throughput");
    print_publish_figure("update_throughput_publish");
    u_update_monitor.latency_check = 0;
    if (rate < 0.98) tb_error($sformatf("throughput %0.4f keys per cycle with updates is below 0.98", rate));
    update_finish();
  endtask

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------
  task automatic run_update_test(string name);
    case (name)
      "update_default_route": test_update_default_route();
      "update_short_over_groups": test_update_short_over_groups();
      "update_collapse": test_update_collapse_quarantine();
      "update_exhaustion": test_update_group_exhaustion();
      "update_exhaustion_full": test_update_exhaustion_full();
      "update_group_read_error": test_update_group_read_error();
      "update_default_third_value": test_update_default_third_value();
      "update_wide_add": test_update_wide_add_over_groups();
      "update_held_stream": test_update_held_stream();
      "register_errors": test_register_errors();
      "update_quarantine_full": test_update_quarantine_full();
      "update_cover_zero": test_update_collapse_cover_zero();
      "update_publish_error": test_update_publish_error();
      "update_error_collapses": test_update_error_collapses();
      "update_id_exhaustion": test_update_id_exhaustion();
      "update_failed_delete": test_update_failed_delete();
      "update_access_errors": test_update_access_errors();
      "update_visit_error": test_update_visit_error();
      "update_reset": test_update_reset();
      "update_random": test_update_random(1_500);
      "update_fifo_full": test_update_fifo_full();
      "update_bad_commands": test_update_bad_commands();
      "update_status_order": test_update_status_order();
      "update_latency_40": test_update_latency(40);
      "update_latency_250": test_update_latency(250);
      "update_fill_overlap": test_update_fill_overlap();
      "update_fill_aligned": test_update_fill_aligned();
      "update_fill_contention": test_update_fill_contention();
      "update_bound_fill": test_update_bound_fill();
      "update_bound_reads": test_update_bound_reads();
      "lookup_latency_urgent": test_lookup_latency_urgent();
      "update_group_queue_full": test_update_group_queue_full();
      "update_throughput": test_update_throughput(STREAMS);
      "update_throughput_one": test_update_throughput(1);
      "update_model_u1": test_update_model_u1();
      "update_model_u2": test_update_model_u2();
      "update_model_u3": test_update_model_u3();
      "update_model_u6": test_update_model_u6();
      "update_model_m1": test_update_model_m1();
      "update_model_m3": test_update_model_m3();
      "update_model_m4": test_update_model_m4();
      "update_model_m5": test_update_model_m5();
      "update_model_ce1": test_update_model_ce1();
      "axil_reset_split": test_axil_reset_split();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
