// ============================================================================
// aks_test_lookups.svh
// Direct lookups behind lookup beats of one bank
// ============================================================================

  // --------------------------------------------------------------------------
  // Case state
  // --------------------------------------------------------------------------
  typedef enum int {
    CONTENDERS_LATER,
    CONTENDERS_EARLIER
  } contender_age_e;

  localparam int unsigned LOOKUPS_ROUTES = 16;
  localparam int unsigned LOOKUPS_MAX_AHEAD = 3;
  localparam int unsigned LOOKUPS_BACKLOG = 200;
  localparam int unsigned LOOKUPS_INTAKE_KEYS = 6;
  localparam int unsigned LOOKUPS_LATE_ANSWER = 300;
  localparam int unsigned LOOKUPS_QUIET_CYCLES = 32;
  localparam int unsigned LOOKUPS_QUIET_LIMIT = 20_000;
  localparam int unsigned LOOKUPS_RESULT_LIMIT = 3_000;
  localparam longint unsigned LOOKUPS_NO_BEAT = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam longint unsigned LOOKUPS_NO_EDGE = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef struct {
    bit              key_seen;
    bit              ar_seen;
    bit              rvalid_seen;
    bit              taken;
    bit              result_seen;
    bit              result_ready;
    longint unsigned key_edge;
    longint unsigned last_key_edge;
    int unsigned     keys_taken;
    longint unsigned ar_edge;
    longint unsigned rvalid_edge;
    longint unsigned result_edge;
    logic [7:0]      ar_id;
    int unsigned     ar_port;
    int unsigned     stalls;
    int unsigned     beats_ahead;
    int unsigned     others_ahead;
    int unsigned     others_taken;
    int unsigned     requests_ahead;
    int unsigned     refused_results;
    int unsigned     results_between;
    int unsigned     other_keys_near;
    int unsigned     other_results;
    longint unsigned first_edge[PORT_COUNT];
    int unsigned     window_taken[PORT_COUNT];
    longint unsigned blocker_taken_edge;
    logic [63:0]     result;
  } lookups_case_t;

  bit                     lookups_watch_on;
  int unsigned            lookups_port;
  int unsigned            lookups_stream;
  int unsigned            lookups_other;
  logic            [63:0] lookups_key;
  longint unsigned        lookups_beat;
  longint unsigned        lookups_blocker_beat;
  bit                     lookups_window        [longint unsigned];
  longint unsigned        lookups_shown         [longint unsigned];
  longint unsigned        lookups_taken         [longint unsigned];
  longint unsigned        lookups_read_beat     [  PORT_COUNT]     [256];
  longint unsigned        lookups_last_activity;
  lookups_case_t          lookups_case;

  logic            [ 3:0] lookups_vrf;
  logic            [31:0] lookups_pool          [  PORT_COUNT]     [  $];
  logic            [31:0] lookups_spare         [  PORT_COUNT]     [  $];
  int unsigned            lookups_pool_next     [  PORT_COUNT];
  int unsigned            lookups_spare_next    [  PORT_COUNT];
  int unsigned            lookups_sent          [STREAM_LIMIT];
  logic            [15:0] lookups_tag = 16'h0;

  // --------------------------------------------------------------------------
  // Port watch
  // --------------------------------------------------------------------------
  // Every edge is sampled before the design's and the models' updates, so
  // the edge numbers of two events differ by the cycles between them.
  always @(posedge clk) begin
    automatic longint unsigned beat;
    for (int port = 0; port < PORT_COUNT; port++) begin
      if (arvalid[port] || awvalid[port] || wvalid[port] || rvalid[port] || bvalid[port]) begin
        lookups_last_activity = cycle;
      end
    end

    if (lookups_watch_on && rst_n) begin
      // Key handshakes of the measured lookup and the keys behind it, and of
      // the other stream
      if (key_tvalid[lookups_stream] && key_tready[lookups_stream]) begin
        if (!lookups_case.key_seen && key_tdata[lookups_stream] == lookups_key) begin
          lookups_case.key_seen = 1;
          lookups_case.key_edge = cycle;
        end
        if (lookups_case.key_seen) begin
          lookups_case.keys_taken++;
          lookups_case.last_key_edge = cycle;
        end
      end
      if (STREAMS > 1 && key_tvalid[lookups_other] && key_tready[lookups_other] && lookups_case.key_seen &&
          !lookups_case.ar_seen) begin
        lookups_case.other_keys_near++;
      end

      // First RVALID of every window beat, and of the first on each port
      for (int port = 0; port < PORT_COUNT; port++) begin
        if (!rvalid[port]) continue;
        beat = lookups_read_beat[port][rid[port]];
        if (!lookups_window.exists(beat) || lookups_shown.exists(beat)) continue;
        lookups_shown[beat] = cycle;
        if (lookups_case.first_edge[port] == LOOKUPS_NO_EDGE) lookups_case.first_edge[port] = cycle;
      end

      // R beats taken, before the ARs of the edge, which may reuse their IDs
      for (int port = 0; port < PORT_COUNT; port++) begin
        if (!(rvalid[port] && rready[port])) continue;
        beat = lookups_read_beat[port][rid[port]];
        lookups_read_beat[port][rid[port]] = LOOKUPS_NO_BEAT;
        if (lookups_window.exists(beat)) begin
          lookups_case.window_taken[port]++;
          lookups_taken[beat] = cycle;
        end else if (lookups_case.ar_seen && !lookups_case.result_seen) begin
          lookups_case.others_taken++;
        end
        if (beat == lookups_blocker_beat && lookups_case.blocker_taken_edge == LOOKUPS_NO_EDGE) begin
          lookups_case.blocker_taken_edge = cycle;
        end
        if (port != lookups_port || !lookups_case.ar_seen || lookups_case.taken) continue;
        if (rid[port] == lookups_case.ar_id) lookups_case.taken = 1;
        else if (lookups_window.exists(beat)) lookups_case.beats_ahead++;
        else lookups_case.others_ahead++;
      end

      // First RVALID of the lookup, and R stalls of its port before it
      if (lookups_case.ar_seen && !lookups_case.rvalid_seen) begin
        if (rvalid[lookups_case.ar_port] && rid[lookups_case.ar_port] == lookups_case.ar_id) begin
          lookups_case.rvalid_seen = 1;
          lookups_case.rvalid_edge = cycle;
        end else if (rvalid[lookups_case.ar_port] && !rready[lookups_case.ar_port]) begin
          lookups_case.stalls++;
        end
      end

      // ARs, with the lookup's read found by its address
      for (int port = 0; port < PORT_COUNT; port++) begin
        if (!(arvalid[port] && arready[port])) continue;
        beat = longint'(araddr[port]) >> 5;
        lookups_read_beat[port][arid[port]] = beat;
        if (!lookups_case.key_seen || lookups_case.ar_seen) continue;
        if (beat == lookups_beat) begin
          lookups_case.ar_seen = 1;
          lookups_case.ar_edge = cycle;
          lookups_case.ar_id   = arid[port];
          lookups_case.ar_port = port;
        end else if (port == lookups_port) begin
          lookups_case.requests_ahead++;
        end
      end

      // Results of both streams while the lookup is in flight
      if (lookups_case.key_seen && !lookups_case.result_seen) begin
        if (res_tvalid[lookups_stream] && !res_tready[lookups_stream]) lookups_case.refused_results++;
        if (res_tvalid[lookups_stream] && res_tdata[lookups_stream][47:32] == lookups_key[47:32]) begin
          lookups_case.result_seen  = 1;
          lookups_case.result_edge  = cycle;
          lookups_case.result_ready = res_tready[lookups_stream];
          lookups_case.result       = res_tdata[lookups_stream];
        end else if (lookups_case.rvalid_seen && cycle > lookups_case.rvalid_edge && res_tvalid[lookups_stream] &&
                     res_tready[lookups_stream]) begin
          lookups_case.results_between++;
        end
        if (STREAMS > 1 && res_tvalid[lookups_other] && res_tready[lookups_other]) lookups_case.other_results++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Addresses and keys
  // --------------------------------------------------------------------------
  // Held and delayed lookups take case beats of their port in turn, so that
  // no such beat is read twice in one case. Spare beats carry the lookups
  // that are answered at once.
  function automatic logic [31:0] lookups_take(int unsigned port, bit spare);
    logic [31:0] base;
    if (spare) begin
      base = lookups_spare[port][lookups_spare_next[port]];
      lookups_spare_next[port] = (lookups_spare_next[port] + 1) % lookups_spare[port].size();
    end else begin
      base = lookups_pool[port][lookups_pool_next[port]];
      lookups_pool_next[port] = (lookups_pool_next[port] + 1) % lookups_pool[port].size();
    end
    return base | 32'($urandom_range(2047));
  endfunction

  function automatic longint unsigned lookups_beat_of(logic [31:0] dest);
    return update_table_beat(lookups_vrf, dest);
  endfunction

  // Tags count up, so that the measured key's tag is unique among the keys
  // in flight
  function automatic logic [63:0] lookups_send(int unsigned stream, logic [31:0] dest);
    logic [63:0] key;
    key = {12'h0, VRFS == 1 ? 4'($urandom()) : lookups_vrf, lookups_tag, dest};
    lookups_tag++;
    lookups_sent[stream]++;
    send_key(stream, key);
    return key;
  endfunction

  // Three lookups, one on each port from the given one on. Delayed ones are
  // answered long after the case.
  function automatic void lookups_fill(int unsigned stream, int unsigned first_port, bit delayed);
    logic [31:0] dest;
    for (int unsigned index = 0; index < 3; index++) begin
      dest = lookups_take((first_port + index) % PORT_COUNT, delayed ? 0 : 1);
      if (delayed) mem_read_delay_once[lookups_beat_of(dest)] = LOOKUPS_LATE_ANSWER;
      void'(lookups_send(stream, dest));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  function automatic bit lookups_keys_waiting();
    bit waiting;
    waiting = 0;
    for (int stream = 0; stream < STREAMS; stream++) waiting |= key_queue[stream].size() > 0 || key_tvalid[stream];
    return waiting;
  endfunction

  // Keys just queued go on the bus before quiet is counted, so that their
  // reads are seen
  task automatic lookups_wait_quiet(string where);
    longint unsigned start;
    start = cycle;
    while (lookups_keys_waiting() && cycle - start < LOOKUPS_QUIET_LIMIT) @(posedge clk);
    repeat (4) @(posedge clk);
    do begin
      @(posedge clk);
    end while (cycle - lookups_last_activity < LOOKUPS_QUIET_CYCLES && cycle - start < LOOKUPS_QUIET_LIMIT);
    if (cycle - lookups_last_activity < LOOKUPS_QUIET_CYCLES) begin
      tb_error($sformatf("%s: the memory ports never went quiet", where));
    end
  endtask

  task automatic lookups_wait_idle(string where);
    longint unsigned start;
    start = cycle;
    while (lookups_busy() && cycle - start < LOOKUPS_QUIET_LIMIT) @(posedge clk);
    if (lookups_busy()) tb_error($sformatf("%s: %0d lookups still in flight", where, scoreboard.outstanding()));
    lookups_wait_quiet(where);
  endtask

  function automatic void lookups_watch_start(int unsigned port, int unsigned stream);
    lookups_port   = port;
    lookups_stream = stream;
    lookups_other  = STREAMS > 1 ? 1 - stream : stream;
    lookups_case   = '{default: 0};
    foreach (lookups_case.first_edge[index]) lookups_case.first_edge[index] = LOOKUPS_NO_EDGE;
    lookups_case.blocker_taken_edge = LOOKUPS_NO_EDGE;
    lookups_key = 'x;
    lookups_beat = LOOKUPS_NO_BEAT;
    lookups_blocker_beat = LOOKUPS_NO_BEAT;
    lookups_window.delete();
    lookups_shown.delete();
    lookups_taken.delete();
    foreach (lookups_read_beat[read_port, id]) lookups_read_beat[read_port][id] = LOOKUPS_NO_BEAT;
    lookups_watch_on = 1;
  endfunction

  task automatic lookups_release_all();
    mem_read_release_armed = 0;
    mem_read_hold.delete();
    for (int port = 0; port < PORT_COUNT; port++) mem_read_release[port] = 256;
  endtask

  function automatic logic [31:0] lookups_hold(int unsigned port);
    logic [31:0] dest;
    dest = lookups_take(port, 0);
    mem_read_hold[lookups_beat_of(dest)] = 1;
    lookups_window[lookups_beat_of(dest)] = 1;
    return dest;
  endfunction

  // On every port k + 1 lookup beats of one completion-buffer bank are held
  // and then returned back to back from the same cycle, the measured lookup
  // last on its port behind k of them. A lookup of the bank answered alone
  // on the measured port just before puts that lane last in the bank's
  // round robin. The slot of a stream's n-th key since reset is n, so its
  // bank is n modulo 4, and each held key is followed by three keys of the
  // other banks, answered at once. The other ports' beats belong to keys
  // sent after the measured one, or before it. In aks_lpm_vrf the other
  // stream keeps a backlog of results ready to release, and sends keys at the
  // measured key's intake whose reads are answered after the case.
  //
  // The measured read finds the queues of its port empty, because every
  // earlier read has issued and waits in the memory, and the sink is always
  // ready. The held keys ahead of it on its own port, and in the earlier
  // cases those on the other ports, precede it in key order. Their results
  // are still to come when its read is answered, so the lookup is blocked.
  // Only the later case with k = 0 is unblocked and held to L + 16, and the
  // blocked ones report their latency, for which the specification gives no
  // bound.
  task automatic lookups_run_case(input contender_age_e age, input int unsigned ahead, input int unsigned port,
                                  input int unsigned stream, output int excess, output bit blocked, output bit built);
    logic            [31:0] dest;
    logic            [31:0] measured_dest;
    logic            [31:0] trigger_dest;
    logic            [63:0] key;
    longint unsigned        blocker;
    int unsigned            bank;
    int unsigned            blocker_port;
    int unsigned            held_wanted   [PORT_COUNT];
    int unsigned            lookup_memory;
    int unsigned            latency;
    int unsigned            waited;
    bit                     aligned;
    string                  title;
    string                  counts_text;
    string                  first_text;
    title =
        $sformatf("%s k=%0d port=%0d stream=%0d", age == CONTENDERS_LATER ? "later" : "earlier", ahead, port, stream);
    excess = 0;
    blocked = 0;
    built = 0;

    lookups_watch_start(port, stream);
    bank = lookups_sent[stream] % 4;

    // Backlog of the other stream behind one held read, kept off the bank
    blocker_port = (port + 1) % PORT_COUNT;
    if (STREAMS > 1) begin
      while (lookups_sent[lookups_other] % 4 == bank) void'(lookups_send(lookups_other, lookups_take(0, 1)));
      dest = lookups_take(blocker_port, 0);
      blocker = lookups_beat_of(dest);
      mem_read_hold[blocker] = 1;
      lookups_blocker_beat = blocker;
      void'(lookups_send(lookups_other, dest));
      for (int unsigned index = 0; index < LOOKUPS_BACKLOG; index++) begin
        void'(lookups_send(lookups_other, lookups_take(index % PORT_COUNT, 1)));
      end
      lookups_wait_quiet(title);
    end

    // Round-robin prime, then the held keys ahead of the measured one
    void'(lookups_send(stream, lookups_take(port, 1)));
    lookups_fill(stream, port + 1, 0);
    foreach (held_wanted[index]) held_wanted[index] = 0;
    for (int unsigned round = 0; round <= ahead; round++) begin
      for (int unsigned step = 1; step <= PORT_COUNT; step++) begin
        int unsigned held_port;
        held_port = (port + step) % PORT_COUNT;
        if (held_port == port ? round == ahead : age == CONTENDERS_LATER) continue;
        void'(lookups_send(stream, lookups_hold(held_port)));
        held_wanted[held_port]++;
        lookups_fill(stream, held_port + 1, 0);
      end
    end
    if (STREAMS > 1) held_wanted[blocker_port]++;
    lookups_wait_quiet(title);
    foreach (held_wanted[index]) begin
      if (mem_read_held[index] != held_wanted[index]) begin
        tb_error($sformatf(
                 "%s: %0d reads held on port %0d, not %0d", title, mem_read_held[index], index, held_wanted[index]));
      end
    end

    // The other stream's backlog is released ahead of the case, and its
    // keys wait at the intake beside the measured key
    if (STREAMS > 1) begin
      mem_read_release[blocker_port] = 1;
      repeat (8) @(posedge clk);
      for (int unsigned index = 0; index < LOOKUPS_INTAKE_KEYS; index++) begin
        dest = lookups_take((port + 1 + index % (PORT_COUNT - 1)) % PORT_COUNT, 0);
        mem_read_delay_once[lookups_beat_of(dest)] = LOOKUPS_LATE_ANSWER;
        void'(lookups_send(lookups_other, dest));
      end
    end

    // The measured key, and for later contenders the keys behind it. The
    // last read to issue returns every held read.
    measured_dest = lookups_take(port, 0);
    lookups_beat = lookups_beat_of(measured_dest);
    lookups_window[lookups_beat] = 1;
    if (age == CONTENDERS_LATER) begin
      mem_read_hold[lookups_beat] = 1;
      key = lookups_send(stream, measured_dest);
      for (int unsigned round = 0; round <= ahead; round++) begin
        for (int unsigned step = 1; step < PORT_COUNT; step++) begin
          lookups_fill(stream, port + step, 1);
          trigger_dest = lookups_hold((port + step) % PORT_COUNT);
          void'(lookups_send(stream, trigger_dest));
        end
      end
      mem_read_release_beat = lookups_beat_of(trigger_dest);
    end else begin
      mem_read_release_beat = lookups_beat;
      key = lookups_send(stream, measured_dest);
    end
    lookups_key = key;
    mem_read_release_armed = 1;

    waited = 0;
    while (!(lookups_case.result_seen && lookups_case.taken) && waited < LOOKUPS_RESULT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (mem_read_release_armed) lookups_release_all();
    lookups_wait_idle(title);
    lookups_watch_on = 0;
    mem_read_hold.delete();

    // The case as built
    if (!lookups_case.key_seen || !lookups_case.ar_seen || !lookups_case.rvalid_seen || !lookups_case.taken ||
        !lookups_case.result_seen) begin
      tb_error($sformatf(
               "%s: key %0d, AR %0d, RVALID %0d, R %0d, result %0d seen",
               title,
               lookups_case.key_seen,
               lookups_case.ar_seen,
               lookups_case.rvalid_seen,
               lookups_case.taken,
               lookups_case.result_seen
               ));
      return;
    end
    aligned = 1;
    counts_text = "";
    first_text = "";
    for (int unsigned index = 0; index < PORT_COUNT; index++) begin
      aligned &= lookups_case.first_edge[index] == lookups_case.first_edge[0] &&
          lookups_case.window_taken[index] == ahead + 1;
      counts_text = {counts_text, index == 0 ? "" : "/", $sformatf("%0d", lookups_case.window_taken[index])};
      first_text = {
        first_text,
        index == 0 ? "" : "/",
        lookups_case.first_edge[index] == LOOKUPS_NO_EDGE ? "-" : $sformatf(
            "%0d", longint'(lookups_case.first_edge[index]) - longint'(lookups_case.ar_edge)
        )
      };
    end
    if (STREAMS > 1) begin
      aligned &= lookups_case.blocker_taken_edge < lookups_case.first_edge[0];
      aligned &= lookups_case.other_keys_near > 0 && lookups_case.other_results > 0;
    end
    blocked = lookups_case.results_between > 0;
    if (lookups_case.ar_port != port || lookups_case.requests_ahead != 0 || lookups_case.beats_ahead != ahead ||
        lookups_case.others_ahead != 0 || !aligned || lookups_case.refused_results != 0 ||
        !lookups_case.result_ready || lookups_case.result[47:32] != key[47:32] ||
        blocked != (age == CONTENDERS_EARLIER || ahead > 0)) begin
      tb_error($sformatf(
               "%s: case not built: AR on port %0d, %0d ARs ahead on the port, %0d bank beats and %0d other beats ahead, bank beats taken on ports 0 to 3 %s, first shown %s cycles after the AR, %0d refused results, sink ready %0d, %0d older results released after its answer, other stream %0d keys and %0d results, its held read taken at %0d",
               title,
               lookups_case.ar_port,
               lookups_case.requests_ahead,
               lookups_case.beats_ahead,
               lookups_case.others_ahead,
               counts_text,
               first_text,
               lookups_case.refused_results,
               lookups_case.result_ready,
               lookups_case.results_between,
               lookups_case.other_keys_near,
               lookups_case.other_results,
               lookups_case.blocker_taken_edge
               ));
      return;
    end
    built = 1;

    // Latency, against L + 16 when unblocked; stalls of the port's R before
    // the lookup's first RVALID are the block's, so they leave L
    lookup_memory = int'(lookups_case.rvalid_edge - lookups_case.ar_edge) - lookups_case.stalls;
    latency = int'(lookups_case.result_edge - lookups_case.key_edge);
    excess = int'(latency) - int'(lookup_memory);
    $display(
        "lookup_behind_lookups others=%s k=%0d port=%0d stream=%0d bank=%0d %s L=%0d latency=%0d %s=%0d (AR to RVALID %0d, R stalls %0d, bank beats taken on ports 0 to 3 %s, results of the stream after its RVALID and before its result %0d, other stream keys at the intake %0d)",
        age == CONTENDERS_LATER ? "later" : "earlier", ahead, port, stream, bank, blocked ? "blocked" : "unblocked",
        lookup_memory, latency, blocked ? "beyond_memory" : "margin", blocked ? excess : 16 - excess,
        lookups_case.rvalid_edge - lookups_case.ar_edge, lookups_case.stalls, counts_text,
        lookups_case.results_between, lookups_case.other_keys_near);
    if (!blocked && excess > 16) begin
      tb_error($sformatf(
               "%s: lookup of %s took %0d cycles, L + %0d, past L + 16 with L = %0d",
               title,
               address_text(
                   measured_dest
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
  task automatic test_lookup_behind_lookups();
    logic           [31:0] base;
    int unsigned           port;
    int unsigned           index;
    int unsigned           cases;
    int                    excess;
    int                    worst      [3];
    int unsigned           worst_ahead[3];
    int unsigned           worst_port [3];
    int unsigned           group_cases[3];
    int unsigned           group;
    bit                    blocked;
    bit                    built;
    contender_age_e        age;
    set_defaults();
    release_reset();
    configure();
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min = 2;
    mem_latency_max = 2;
    lookups_vrf = VRFS > 1 ? 4'd7 : 4'd0;

    // Direct /16 routes, with their first-level beats sorted by port. Beats
    // of the first half are held or answered late, the rest at once.
    routes.delete();
    route_seen.delete();
    for (int unsigned route = 0; route < LOOKUPS_ROUTES; route++) begin
      void'(add_unique(make_route(lookups_vrf, ip(61, route, 0, 0), 16)));
      for (int unsigned beat = 0; beat < 32; beat++) begin
        base = ip(61, route, 0, 0) | 32'(beat << 11);
        port = update_port(update_table_beat(lookups_vrf, base));
        if (route < LOOKUPS_ROUTES / 2) lookups_pool[port].push_back(base);
        else lookups_spare[port].push_back(base);
      end
    end
    load_table();
    foreach (lookups_pool[index]) begin
      if (lookups_pool[index].size() < 40 || lookups_spare[index].size() < 40) begin
        tb_error($sformatf(
                 "port %0d has only %0d and %0d beats", index, lookups_pool[index].size(), lookups_spare[index].size()
                 ));
      end
    end
    set_enable(1);

    // Worst of the unblocked cases, and of the blocked ones with later and
    // with earlier keys on the other ports
    index = 0;
    cases = 0;
    foreach (worst[kind]) begin
      worst[kind] = -1_000;
      group_cases[kind] = 0;
    end
    for (int variant = 0; variant < 2; variant++) begin
      age = variant == 0 ? CONTENDERS_LATER : CONTENDERS_EARLIER;
      for (int unsigned ahead = 0; ahead <= LOOKUPS_MAX_AHEAD; ahead++) begin
        for (int unsigned measured_port = 0; measured_port < PORT_COUNT; measured_port++) begin
          lookups_run_case(age, ahead, measured_port, index % STREAMS, excess, blocked, built);
          index++;
          if (!built) continue;
          cases++;
          group = !blocked ? 0 : age == CONTENDERS_LATER ? 1 : 2;
          group_cases[group]++;
          if (excess > worst[group]) begin
            worst[group] = excess;
            worst_ahead[group] = ahead;
            worst_port[group] = measured_port;
          end
        end
      end
    end
    $display(
        "FIGURE lookup_behind_lookups cases=%0d unblocked=%0d worst_beyond_memory=%0d at port=%0d limit=16 blocked_later=%0d worst_beyond_memory=%0d at k=%0d port=%0d blocked_earlier=%0d worst_beyond_memory=%0d at k=%0d port=%0d (blocked: older results of the stream released after its read is answered, no bound)",
        cases, group_cases[0], worst[0], worst_port[0], group_cases[1], worst[1], worst_ahead[1], worst_port[1],
        group_cases[2], worst[2], worst_ahead[2], worst_port[2]);
    if (cases != index) tb_error($sformatf("only %0d of %0d cases were built", cases, index));
    end_checks();
  endtask

  `AKS_TB_TEST(lookup_behind_lookups, test_lookup_behind_lookups())

  // --------------------------------------------------------------------------
  // Bank burst
  // --------------------------------------------------------------------------
  localparam int unsigned BURST_KEYS = 73;
  localparam int unsigned BURST_OWN_BEATS = 3;
  localparam int unsigned BURST_LATENCY = 97;
  localparam int unsigned BURST_OTHERS_FIRST = 93;
  localparam int unsigned BURST_LATE_ANSWER = 300;
  localparam int unsigned BURST_AR_LIMIT = 64;

  function automatic string burst_edge_text(ref longint unsigned edges[longint unsigned], input longint unsigned beat);
    if (!edges.exists(beat)) return "-";
    return $sformatf("%0d", longint'(edges[beat]) - longint'(lookups_case.ar_edge));
  endfunction

  // Key K is followed by one key per cycle, K + 1 to K + 72, each for its own
  // first-level beat. Every fourth key is in K's completion-buffer bank,
  // because the slot of a stream's n-th key since reset is n. The first k of
  // K + 4, K + 8 and K + 12 are on K's port and answered in the k cycles
  // before K. K + 16 to K + 72 are on the other three ports in turn, one on
  // each of them in each of the five cycles that end with K's answer. Every
  // other key is answered long after K's result. The answer times are set
  // once K's AR is seen, so L is 97 wherever the block issues the read.
  task automatic burst_run_case(input int unsigned ahead, input int unsigned port, output int excess, output bit built);
    logic            [31:0] dests           [BURST_KEYS];
    longint unsigned        beats           [BURST_KEYS];
    longint unsigned        shown_at        [longint unsigned];
    logic            [63:0] key;
    int unsigned            key_port;
    int unsigned            bank;
    int unsigned            lookup_memory;
    int unsigned            latency;
    int unsigned            waited;
    longint unsigned        wanted;
    int unsigned            misplaced;
    int unsigned            unused;
    bit                     taken_at_answer;
    string                  title;
    string                  misplaced_text;
    title  = $sformatf("burst k=%0d port=%0d", ahead, port);
    excess = 0;
    built  = 0;
    if (scoreboard.outstanding() != 0 || key_queue[0].size() != 0) begin
      tb_error($sformatf("%s: %0d lookups in flight before the burst", title, scoreboard.outstanding()));
      return;
    end
    lookups_watch_start(port, 0);
    bank = lookups_sent[0] % 4;

    // Beats, ports and answer times
    for (int unsigned index = 0; index < BURST_KEYS; index++) begin
      if (index % 4 != 0) key_port = index / 4 % PORT_COUNT;
      else if (index / 4 <= BURST_OWN_BEATS) key_port = port;
      else key_port = (port + 1 + (index / 4 - BURST_OWN_BEATS - 1) % (PORT_COUNT - 1)) % PORT_COUNT;
      dests[index] = lookups_take(key_port, 0);
      beats[index] = lookups_beat_of(dests[index]);
      if (index == 0) begin
        mem_read_delay_once[beats[index]] = BURST_LATENCY;
      end else if (index % 4 == 0 && index / 4 > BURST_OWN_BEATS) begin
        shown_at[beats[index]] = BURST_OTHERS_FIRST + (index / 4 - BURST_OWN_BEATS - 1) / (PORT_COUNT - 1);
      end else if (index % 4 == 0 && index / 4 <= ahead) begin
        shown_at[beats[index]] = BURST_LATENCY - ahead - 1 + index / 4;
      end else begin
        mem_read_delay_once[beats[index]] = BURST_LATE_ANSWER;
      end
    end
    lookups_beat = beats[0];
    lookups_window[beats[0]] = 1;
    foreach (shown_at[beat]) lookups_window[beat] = 1;

    // The burst, answered from K's AR on
    key = lookups_send(0, dests[0]);
    lookups_key = key;
    for (int unsigned index = 1; index < BURST_KEYS; index++) void'(lookups_send(0, dests[index]));
    waited = 0;
    while (!lookups_case.ar_seen && waited < BURST_AR_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    foreach (shown_at[beat]) mem_read_due_once[beat] = lookups_case.ar_edge + shown_at[beat] - 1;

    waited = 0;
    while (!(lookups_case.result_seen && lookups_case.taken) && waited < LOOKUPS_RESULT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    lookups_wait_idle(title);
    lookups_watch_on = 0;

    // Answer times that no read took
    unused = 0;
    foreach (beats[index]) begin
      if (mem_read_due_once.exists(beats[index]) || mem_read_delay_once.exists(beats[index])) unused++;
      mem_read_due_once.delete(beats[index]);
      mem_read_delay_once.delete(beats[index]);
    end

    // The case as built
    if (!lookups_case.key_seen || !lookups_case.ar_seen || !lookups_case.rvalid_seen || !lookups_case.taken ||
        !lookups_case.result_seen) begin
      tb_error($sformatf(
               "%s: key %0d, AR %0d, RVALID %0d, R %0d, result %0d seen",
               title,
               lookups_case.key_seen,
               lookups_case.ar_seen,
               lookups_case.rvalid_seen,
               lookups_case.taken,
               lookups_case.result_seen
               ));
      return;
    end
    misplaced = 0;
    misplaced_text = "";
    foreach (shown_at[beat]) begin
      wanted = lookups_case.ar_edge + shown_at[beat];
      if (lookups_shown.exists(beat) && lookups_taken.exists(beat)) begin
        if (lookups_shown[beat] == wanted && lookups_taken[beat] == wanted) continue;
      end
      misplaced++;
      misplaced_text = {
        misplaced_text,
        $sformatf(
            ", beat 0x%0h of port %0d shown %s and taken %s, not %0d",
            beat,
            update_port(
                beat
            ),
            burst_edge_text(
                lookups_shown, beat
            ),
            burst_edge_text(
                lookups_taken, beat
            ),
            shown_at[beat]
        )
      };
    end
    taken_at_answer = lookups_taken.exists(beats[0]) ? lookups_taken[beats[0]] == lookups_case.rvalid_edge : 0;
    if (lookups_case.ar_port != port || lookups_case.requests_ahead != 0 ||
        lookups_case.rvalid_edge - lookups_case.ar_edge != BURST_LATENCY || lookups_case.stalls != 0 ||
        !taken_at_answer || lookups_case.beats_ahead != ahead || lookups_case.others_ahead != 0 ||
        lookups_case.others_taken != 0 || misplaced != 0 || unused != 0 || lookups_case.keys_taken != BURST_KEYS ||
        lookups_case.last_key_edge - lookups_case.key_edge != BURST_KEYS - 1 || lookups_case.refused_results != 0 ||
        !lookups_case.result_ready || lookups_case.result[47:32] != key[47:32]) begin
      tb_error($sformatf(
               "%s: case not built: AR on port %0d, %0d ARs ahead on the port, RVALID %0d cycles after the AR with %0d R stalls, taken %s, %0d bank and %0d other beats ahead on the port, %0d other beats taken before the result, %0d unused answer times, %0d keys in %0d cycles, %0d refused results, sink ready %0d, %0d bank beats off their cycle after the AR%s",
               title,
               lookups_case.ar_port,
               lookups_case.requests_ahead,
               lookups_case.rvalid_edge - lookups_case.ar_edge,
               lookups_case.stalls,
               burst_edge_text(
                   lookups_taken, beats[0]
               ),
               lookups_case.beats_ahead,
               lookups_case.others_ahead,
               lookups_case.others_taken,
               unused,
               lookups_case.keys_taken,
               lookups_case.last_key_edge - lookups_case.key_edge + 1,
               lookups_case.refused_results,
               lookups_case.result_ready,
               misplaced,
               misplaced_text
               ));
      return;
    end
    built = 1;

    // Latency against L + 16
    lookup_memory = int'(lookups_case.rvalid_edge - lookups_case.ar_edge) - lookups_case.stalls;
    latency = int'(lookups_case.result_edge - lookups_case.key_edge);
    excess = int'(latency) - int'(lookup_memory);
    $display(
        "lookup_bank_burst k=%0d port=%0d stream=0 bank=%0d L=%0d latency=%0d margin=%0d (AR %0d cycles after the key, result %0d cycles after RVALID)",
        ahead, port, bank, lookup_memory, latency, 16 - excess, lookups_case.ar_edge - lookups_case.key_edge,
        lookups_case.result_edge - lookups_case.rvalid_edge);
    if (excess > 16) begin
      tb_error($sformatf(
               "%s: lookup of %s took %0d cycles, L + %0d, past L + 16 with L = %0d",
               title,
               address_text(
                   dests[0]
               ),
               latency,
               excess,
               lookup_memory
               ));
    end
  endtask

  task automatic test_lookup_bank_burst();
    logic        [31:0] base;
    int unsigned        index;
    int unsigned        cases;
    int                 excess;
    int                 worst_of    [BURST_OWN_BEATS+1];
    int                 worst;
    int unsigned        worst_ahead;
    int unsigned        worst_port;
    bit                 built;
    string              worst_text;
    update_start();
    set_full_rate();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min = 2;
    mem_latency_max = 2;
    lookups_vrf = update_vrf(0);

    // One /12, with its first-level beats sorted by port
    update_allow_next(code_bit(ST_OK));
    update_add(lookups_vrf, ip(12, 0, 0, 0), 12);
    u_host.wait_commands();
    lookups_wait_quiet("add of 12.0.0.0/12");
    for (int unsigned beat = 0; beat < 512; beat++) begin
      base = ip(12, 0, 0, 0) | 32'(beat << 11);
      lookups_pool[update_port(lookups_beat_of(base))].push_back(base);
    end
    foreach (lookups_pool[port]) begin
      if (lookups_pool[port].size() < BURST_KEYS) begin
        tb_error($sformatf("port %0d has only %0d beats of the /12", port, lookups_pool[port].size()));
      end
    end

    // Three beats ahead on port 0 first, before any other lookup
    index = 0;
    cases = 0;
    worst = -1_000;
    for (int ahead = BURST_OWN_BEATS; ahead >= 0; ahead--) begin
      worst_of[ahead] = -1_000;
      for (int unsigned port = 0; port < PORT_COUNT; port++) begin
        burst_run_case(ahead, port, excess, built);
        index++;
        if (!built) continue;
        cases++;
        if (excess > worst_of[ahead]) worst_of[ahead] = excess;
        if (excess > worst) begin
          worst = excess;
          worst_ahead = ahead;
          worst_port = port;
        end
      end
    end
    worst_text = "";
    foreach (worst_of[ahead]) worst_text = {worst_text, ahead == 0 ? "" : "/", $sformatf("%0d", worst_of[ahead])};
    $display(
        "FIGURE lookup_bank_burst cases=%0d worst_beyond_memory=%0d at k=%0d port=%0d worst_at_k_0_to_3=%s limit=16",
        cases, worst, worst_ahead, worst_port, worst_text);
    if (cases != index) tb_error($sformatf("only %0d of %0d cases were built", cases, index));
    update_finish();
  endtask

  `AKS_TB_TEST(lookup_bank_burst, test_lookup_bank_burst())
