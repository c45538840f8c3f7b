// ============================================================================
// aks_test_behind.svh
// Direct lookups behind update beats on their port
// ============================================================================

  // --------------------------------------------------------------------------
  // Case state
  // --------------------------------------------------------------------------
  localparam int unsigned BEHIND_RANGES = 4;
  localparam int unsigned BEHIND_ROUTES_PER_PORT = 4;
  localparam int unsigned BEHIND_QUIET_CYCLES = 32;
  localparam int unsigned BEHIND_QUIET_LIMIT = 20_000;
  localparam int unsigned BEHIND_RELEASE_LIMIT = 64;
  localparam int unsigned BEHIND_RESULT_LIMIT = 2_000;
  localparam int unsigned BEHIND_ISSUE_LIMIT = 500;
  localparam int unsigned BEHIND_COUNTS[8] = '{1, 2, 3, 4, 5, 6, 7, 8};

  typedef struct {
    bit              key_seen;
    bit              ar_seen;
    bit              rvalid_seen;
    bit              taken;
    bit              result_seen;
    longint unsigned key_edge;
    longint unsigned ar_edge;
    longint unsigned rvalid_edge;
    longint unsigned result_edge;
    logic [7:0]      ar_id;
    int unsigned     ar_port;
    int unsigned     stalls;
    int unsigned     updates_ahead;
    int unsigned     others_ahead;
    int unsigned     requests_ahead;
    bit              older_result;
    bit              result_ready;
    logic [63:0]     result;
  } behind_case_t;

  localparam longint unsigned BEHIND_NO_BEAT = 64'hFFFF_FFFF_FFFF_FFFF;

  bit                     behind_watch_on;
  int unsigned            behind_port;
  int unsigned            behind_stream;
  logic            [63:0] behind_key;
  longint unsigned        behind_beat;
  int unsigned            behind_range_of      [longint unsigned];
  longint unsigned        behind_read_beat     [   PORT_COUNT]    [256];
  int                     behind_outstanding   [BEHIND_RANGES];
  longint unsigned        behind_last_activity;
  behind_case_t           behind_case;

  // --------------------------------------------------------------------------
  // Port watch
  // --------------------------------------------------------------------------
  // Every edge is sampled before the design's and the models' updates, so
  // the edge numbers of two events differ by the cycles between them.
  always @(posedge clk) begin
    automatic longint unsigned beat;
    for (int port = 0; port < PORT_COUNT; port++) begin
      if (arvalid[port] || awvalid[port] || wvalid[port] || rvalid[port] || bvalid[port]) begin
        behind_last_activity = cycle;
      end
    end

    if (behind_watch_on && rst_n) begin
      // Key handshake
      if (!behind_case.key_seen && key_tvalid[behind_stream] && key_tready[behind_stream] &&
          key_tdata[behind_stream] == behind_key) begin
        behind_case.key_seen = 1;
        behind_case.key_edge = cycle;
        behind_case.older_result = res_tvalid[behind_stream];
      end

      // R beats taken, before the ARs of the edge, which may reuse their IDs
      for (int port = 0; port < PORT_COUNT; port++) begin
        if (!(rvalid[port] && rready[port])) continue;
        beat = behind_read_beat[port][rid[port]];
        behind_read_beat[port][rid[port]] = BEHIND_NO_BEAT;
        if (behind_range_of.exists(beat)) behind_outstanding[behind_range_of[beat]]--;
        if (port != behind_port || !behind_case.ar_seen || behind_case.taken) continue;
        if (rid[port] == behind_case.ar_id) behind_case.taken = 1;
        else if (behind_range_of.exists(beat)) behind_case.updates_ahead++;
        else behind_case.others_ahead++;
      end

      // First RVALID of the lookup, and R stalls of its port before it
      if (behind_case.ar_seen && !behind_case.rvalid_seen) begin
        if (rvalid[behind_case.ar_port] && rid[behind_case.ar_port] == behind_case.ar_id) begin
          behind_case.rvalid_seen = 1;
          behind_case.rvalid_edge = cycle;
        end else if (rvalid[behind_case.ar_port] && !rready[behind_case.ar_port]) begin
          behind_case.stalls++;
        end
      end

      // ARs, with the lookup's read found by its address
      for (int port = 0; port < PORT_COUNT; port++) begin
        if (!(arvalid[port] && arready[port])) continue;
        beat = longint'(araddr[port]) >> 5;
        behind_read_beat[port][arid[port]] = beat;
        if (behind_range_of.exists(beat)) behind_outstanding[behind_range_of[beat]]++;
        if (!behind_case.key_seen || behind_case.ar_seen) continue;
        if (beat == behind_beat) begin
          behind_case.ar_seen = 1;
          behind_case.ar_edge = cycle;
          behind_case.ar_id   = arid[port];
          behind_case.ar_port = port;
        end else if (port == behind_port) begin
          behind_case.requests_ahead++;
        end
      end

      // First valid result of the stream after the key
      if (behind_case.key_seen && !behind_case.result_seen && cycle > behind_case.key_edge &&
          res_tvalid[behind_stream]) begin
        behind_case.result_seen  = 1;
        behind_case.result_edge  = cycle;
        behind_case.result_ready = res_tready[behind_stream];
        behind_case.result       = res_tdata[behind_stream];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  // No transfer on any memory channel for a while, so every request queue of
  // the read ports is empty
  task automatic behind_wait_quiet(string where);
    longint unsigned start;
    start = cycle;
    do begin
      @(posedge clk);
    end while (cycle - behind_last_activity < BEHIND_QUIET_CYCLES && cycle - start < BEHIND_QUIET_LIMIT);
    if (cycle - behind_last_activity < BEHIND_QUIET_CYCLES) begin
      tb_error($sformatf("%s: the memory ports never went quiet", where));
    end
  endtask

  task automatic behind_wait_idle();
    logic [31:0] status;
    int unsigned reads;
    reads = 0;
    do begin
      update_read(REG_STATUS, status);
      reads++;
    end while (!status[0] && reads < 200);
    if (!status[0]) tb_error("STATUS.IDLE stayed low");
    behind_wait_quiet("idle");
  endtask

  task automatic behind_release_all();
    mem_read_release_armed = 0;
    mem_read_hold.delete();
    for (int port = 0; port < PORT_COUNT; port++) mem_read_release[port] = 256;
  endtask

  // Four /16 adds run in the four contexts while the memory holds their
  // first-level reads. Held reads are released one at a time, on the
  // lookup's port while it holds more than wanted and on another port while
  // it holds fewer, until exactly the wanted number wait there. The lookup's
  // AR then releases every held read, so its port returns them back to back
  // ahead of the lookup's beat, and the other ports return theirs at once.
  task automatic behind_run_case(input logic [3:0] vrf, input int unsigned wanted, input int unsigned port,
                                 input logic [31:0] slash24, input int unsigned index, output int excess,
                                 output bit built);
    logic            [31:0] ranges        [BEHIND_RANGES];
    logic            [31:0] dest;
    logic            [63:0] key;
    longint unsigned        table_beat;
    int unsigned            first_add;
    int unsigned            releases;
    int unsigned            other;
    int unsigned            candidate;
    string                  held_text;
    int unsigned            ports_held;
    int unsigned            lookup_memory;
    int unsigned            latency;
    int unsigned            waited;
    cmd_status_e            code;
    string                  title;
    title = $sformatf("n=%0d port=%0d", wanted, port);
    excess = 0;
    built = 0;

    // Watch and hold
    behind_port = port;
    behind_stream = STREAMS > 1 ? index % STREAMS : 0;
    behind_case = '{default: 0};
    behind_key = 'x;
    behind_beat = BEHIND_NO_BEAT;
    behind_range_of.delete();
    foreach (behind_read_beat[read_port, id]) behind_read_beat[read_port][id] = BEHIND_NO_BEAT;
    foreach (behind_outstanding[range]) behind_outstanding[range] = 0;
    for (int unsigned range = 0; range < BEHIND_RANGES; range++) begin
      ranges[range] = ip(90, BEHIND_RANGES * index + range, 0, 0);
      for (int unsigned beat = 0; beat < 32; beat++) begin
        table_beat = update_table_beat(vrf, ranges[range] | 32'(beat << 11));
        mem_read_hold[table_beat] = 1;
        behind_range_of[table_beat] = range;
      end
    end
    behind_watch_on = 1;

    // Four /16 adds, each seen issuing before the next is pushed. A push can
    // outlast the quiet window, so the last add would otherwise start reading
    // only after the ports were taken as quiet.
    first_add = model.version_count;
    for (int unsigned range = 0; range < BEHIND_RANGES; range++) begin
      update_allow_next(code_bit(ST_OK));
      update_add(vrf, ranges[range], 16);
      waited = 0;
      while (behind_outstanding[range] <= 0 && waited < BEHIND_ISSUE_LIMIT) begin
        @(posedge clk);
        waited++;
      end
    end
    behind_wait_quiet(title);
    for (int unsigned range = 0; range < BEHIND_RANGES; range++) begin
      if (behind_outstanding[range] <= 0)
        tb_error($sformatf("%s: the add of %s/16 has no read outstanding", title, address_text(ranges[range])));
    end

    // Exactly the wanted number of reads held on the lookup's port
    releases = 0;
    while (mem_read_held[port] != wanted && releases < BEHIND_RELEASE_LIMIT) begin
      if (mem_read_held[port] > wanted) begin
        mem_read_release[port] = 1;
      end else begin
        // The other ports in turn
        other = port;
        for (int unsigned step = 0; step < PORT_COUNT - 1 && other == port; step++) begin
          candidate = (port + 1 + (releases + step) % (PORT_COUNT - 1)) % PORT_COUNT;
          if (mem_read_held[candidate] > 0) other = candidate;
        end
        if (other == port) break;
        mem_read_release[other] = 1;
      end
      releases++;
      behind_wait_quiet(title);
    end
    held_text  = "";
    ports_held = 0;
    for (int unsigned held_port = 0; held_port < PORT_COUNT; held_port++) begin
      held_text = {held_text, held_port == 0 ? "" : "/", $sformatf("%0d", mem_read_held[held_port])};
      if (mem_read_held[held_port] > 0) ports_held++;
    end
    if (mem_read_held[port] != wanted) begin
      tb_error($sformatf(
               "%s: %0d update reads held on the port after %0d releases, not %0d",
               title,
               mem_read_held[port],
               releases,
               wanted
               ));
      behind_release_all();
      u_host.wait_commands();
      behind_watch_on = 0;
      return;
    end

    // The lookup, alone on its stream
    dest = slash24 | 32'($urandom_range(255));
    behind_beat = update_table_beat(vrf, dest);
    if (update_port(behind_beat) != port) tb_error($sformatf("%s: %s is not on the port", title, address_text(dest)));
    if (scoreboard.outstanding() != 0 || key_queue[behind_stream].size() != 0) begin
      tb_error($sformatf("%s: the stream is not empty", title));
    end
    mem_read_release_beat = behind_beat;
    mem_read_release_armed = 1;
    key = update_key(vrf, dest);
    behind_key = key;
    send_key(behind_stream, key);
    waited = 0;
    while (!(behind_case.result_seen && behind_case.taken) && waited < BEHIND_RESULT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (mem_read_release_armed) behind_release_all();
    u_host.wait_commands();
    behind_watch_on = 0;
    for (int unsigned range = 0; range < BEHIND_RANGES; range++) begin
      code = update_code_of(first_add + range);
      if (code != ST_OK) begin
        tb_error($sformatf("%s: the add of %s/16 ended with %s", title, address_text(ranges[range]), code.name()));
      end
    end

    // The case as built
    if (!behind_case.key_seen || !behind_case.ar_seen || !behind_case.rvalid_seen || !behind_case.taken ||
        !behind_case.result_seen) begin
      tb_error($sformatf(
               "%s: key %0d, AR %0d, RVALID %0d, R %0d, result %0d seen",
               title,
               behind_case.key_seen,
               behind_case.ar_seen,
               behind_case.rvalid_seen,
               behind_case.taken,
               behind_case.result_seen
               ));
      return;
    end
    if (behind_case.ar_port != port || behind_case.requests_ahead != 0 || behind_case.updates_ahead != wanted ||
        behind_case.others_ahead != 0 || ports_held != PORT_COUNT || behind_case.older_result ||
        !behind_case.result_ready || behind_case.result[47:32] != key[47:32]) begin
      tb_error($sformatf(
               "%s: case not built: AR on port %0d, %0d ARs ahead on the port, %0d update and %0d other beats ahead, update reads released on ports 0 to 3 %s, older result %0d, sink ready %0d, result tag 0x%04h for 0x%04h",
               title,
               behind_case.ar_port,
               behind_case.requests_ahead,
               behind_case.updates_ahead,
               behind_case.others_ahead,
               held_text,
               behind_case.older_result,
               behind_case.result_ready,
               behind_case.result[47:32],
               key[47:32]
               ));
      return;
    end
    built = 1;

    // Latency against L + 16; stalls of the port's R before the lookup's
    // first RVALID are the block's, so they leave L
    lookup_memory = int'(behind_case.rvalid_edge - behind_case.ar_edge) - behind_case.stalls;
    latency = int'(behind_case.result_edge - behind_case.key_edge);
    excess = int'(latency) - int'(lookup_memory);
    $display(
        "lookup_behind_updates n=%0d port=%0d L=%0d latency=%0d margin=%0d (AR to RVALID %0d, R stalls %0d, update reads released on ports 0 to 3 %s, AR %0d cycles after the key)",
        wanted, port, lookup_memory, latency, 16 - excess, behind_case.rvalid_edge - behind_case.ar_edge,
        behind_case.stalls, held_text, behind_case.ar_edge - behind_case.key_edge);
    if (excess > 16) begin
      tb_error($sformatf(
               "%s: lookup of %s took %0d cycles, L + %0d, past L + 16 with L = %0d",
               title,
               address_text(
                   dest
               ),
               latency,
               excess,
               lookup_memory
               ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  task automatic test_lookup_behind_updates();
    logic        [ 3:0] vrf;
    logic        [31:0] slash24s    [PORT_COUNT][BEHIND_ROUTES_PER_PORT];
    int unsigned        next;
    int unsigned        index;
    int unsigned        cases;
    int                 excess;
    int                 worst;
    int unsigned        worst_count;
    int unsigned        worst_port;
    bit                 built;
    update_start();
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min = 2;
    mem_latency_max = 2;
    vrf = update_vrf(6);

    // Sixteen direct /24 routes, four with their beat on each port
    next = 0;
    for (int unsigned port = 0; port < PORT_COUNT; port++) begin
      for (int unsigned route = 0; route < BEHIND_ROUTES_PER_PORT; route++) begin
        slash24s[port][route] = bound_dest(vrf, 70, port, next) | 32'($urandom_range(7) << 8);
        update_allow_next(code_bit(ST_OK));
        update_add(vrf, slash24s[port][route], 24);
      end
    end
    u_host.wait_commands();
    behind_wait_idle();

    index = 0;
    cases = 0;
    worst = -1_000;
    worst_count = 0;
    worst_port = 0;
    foreach (BEHIND_COUNTS[count]) begin
      for (int unsigned port = 0; port < PORT_COUNT; port++) begin
        behind_run_case(vrf, BEHIND_COUNTS[count], port, slash24s[port][index%BEHIND_ROUTES_PER_PORT], index, excess,
                        built);
        index++;
        if (built) cases++;
        if (built && excess > worst) begin
          worst = excess;
          worst_count = BEHIND_COUNTS[count];
          worst_port = port;
        end
        behind_wait_idle();
      end
    end
    $display("FIGURE lookup_behind_updates cases=%0d worst_beyond_memory=%0d at n=%0d port=%0d limit=16", cases, worst,
             worst_count, worst_port);
    update_finish();
  endtask

  `AKS_TB_TEST(lookup_behind_updates, test_lookup_behind_updates())
