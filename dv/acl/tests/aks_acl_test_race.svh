// ============================================================================
// aks_acl_test_race.svh
// Races of UPDATE_WAIT, INT_STATUS and the control port
// ============================================================================

  // --------------------------------------------------------------------------
  // Edge log of writes, key stalls and irq_o
  // --------------------------------------------------------------------------
  typedef struct {
    logic [REG_ADDR_W-1:0] address;
    logic [31:0]           data;
    logic [1:0]            resp;
    longint unsigned       taken;
    longint unsigned       answered;
  } race_write_t;

  static bit              race_watch_on;
  static race_write_t     race_writes    [$];
  static int unsigned     race_answers;
  static longint unsigned race_stalls    [$];
  static longint unsigned race_idles     [$];
  static longint unsigned race_irq_edges [$];
  static logic            race_irq_levels[$];

  // Sampled at each rising edge before that edge's updates, as the monitor
  // does, so the edge numbers match the scoreboard's write_cycle
  static task race_watch();
    race_write_t open;
    bit          address_taken;
    bit          data_taken;
    logic        irq_last;
    address_taken = 0;
    data_taken = 0;
    irq_last = irq;
    while (race_watch_on) begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        address_taken = 0;
        data_taken = 0;
        continue;
      end

      if (axil_bvalid === 1'b1 && axil_bready === 1'b1 && race_answers < race_writes.size()) begin
        race_writes[race_answers].answered = cycle;
        race_writes[race_answers].resp = axil_bresp;
        race_answers++;
      end
      if (axil_awvalid === 1'b1 && axil_awready === 1'b1) begin
        open.address  = axil_awaddr;
        address_taken = 1;
      end
      if (axil_wvalid === 1'b1 && axil_wready === 1'b1) begin
        open.data  = axil_wdata;
        data_taken = 1;
      end
      if (address_taken && data_taken) begin
        open.taken = cycle;
        open.answered = 0;
        open.resp = 2'bxx;
        race_writes.push_back(open);
        address_taken = 0;
        data_taken = 0;
      end

      if (key_tvalid === 1'b1 && key_tready !== 1'b1) race_stalls.push_back(cycle);
      if (key_tvalid !== 1'b1) race_idles.push_back(cycle);
      if (irq !== irq_last) begin
        race_irq_edges.push_back(cycle);
        race_irq_levels.push_back(irq);
        irq_last = irq;
      end
    end
  endtask

  static task start_race_watch();
    race_writes.delete();
    race_answers = 0;
    race_stalls.delete();
    race_idles.delete();
    race_irq_edges.delete();
    race_irq_levels.delete();
    race_watch_on = 1;
    fork
      race_watch();
    join_none
    @(posedge clk);
    #1;
  endtask

  // Waits until the next rising edge is the given one, then writes; a
  // caller already past that edge writes at once
  static task race_write_at(longint unsigned edge_number, logic [REG_ADDR_W-1:0] address,
                            logic [31:0] data, logic [1:0] expected, output race_write_t record,
                            input bit any_answer = 0);
    logic [1:0] resp;
    while (cycle < edge_number) begin
      @(posedge clk);
      #1;
    end
    if (any_answer) begin
      u_host.write(address, data, resp);
      #1;
    end else begin
      reg_write(address, data, expected);
    end
    record = race_writes[race_writes.size()-1];
  endtask

  static function int unsigned race_flow_entry(int unsigned flow);
    return (flow * ENTRY_COUNT / FLOW_COUNT + flow) % ENTRY_COUNT;
  endfunction

  // Flows 7, 15, 23 and 31 have no rule of their own
  static function int unsigned race_flow(int unsigned round);
    int unsigned flow;
    flow = round % FLOW_COUNT;
    return flow % 8 == 7 ? (flow + 1) % FLOW_COUNT : flow;
  endfunction

  // --------------------------------------------------------------------------
  // Bursts under a full-rate key stream
  // --------------------------------------------------------------------------
  static task stage_race_burst(int unsigned round);
    int unsigned flow;
    flow = race_flow(round);
    stage_rule(exact_rule(perf_flows[flow], flow % 5, 32'hE300_0000 + round));
  endtask

  // A rule of a live flow replaced, a counter read with clear, a live flow
  // removed and a new default, so that every bubble changes some result
  static task push_race_burst(int unsigned burst, int unsigned round);
    int unsigned flow;
    flow = race_flow(round);
    push_command(command_word(OPC_WRITE_ENTRY, CMD_INDEX_W'(race_flow_entry(flow))), 0);
    if (burst > 1) begin
      push_command(command_word(
                   OPC_READ_COUNTERS, CMD_INDEX_W'(race_flow_entry(race_flow(round + 3))), 1), 0);
    end
    if (burst > 2) begin
      push_command(command_word(OPC_CLEAR_ENTRY, CMD_INDEX_W'(race_flow_entry(race_flow(round + 9)))
                   ), 0);
    end
    if (burst > 3) push_command(command_word(OPC_SET_DEFAULT, '0), 0);
  endtask

  // Waits for the statuses of commands first to last, then checks their
  // latency from the COMMAND write
  static task finish_race_burst(int unsigned first, int unsigned last, string when);
    longint unsigned latency;
    for (int limit = 0; limit < 300 && scoreboard.completed < last; limit++) @(posedge clk);
    poll_on = 0;
    repeat (8) @(posedge clk);
    #1;
    for (int unsigned version = first; version <= last; version++) begin
      if (!scoreboard.commands[version-1].done_seen) begin
        tb_error($sformatf(
                 "%s, %s: no status 300 cycles after the write",
                 when,
                 command_text(
                     scoreboard.commands[version-1]
                 )
                 ));
        continue;
      end
      latency = scoreboard.commands[version-1].done_cycle - scoreboard.commands[version-1].write_cycle;
      if (latency > COMMAND_LATENCY_TARGET) begin
        tb_error($sformatf(
                 "%s, %s: status seen %0d cycles after the COMMAND write, limit %0d",
                 when,
                 command_text(
                     scoreboard.commands[version-1]
                 ),
                 latency,
                 COMMAND_LATENCY_TARGET
                 ));
      end
    end
  endtask

  // Stall edges logged from mark on must be one run of the given length
  static function longint unsigned race_run_start(int unsigned mark, int unsigned length,
                                                  string when);
    int unsigned count;
    count = race_stalls.size() - mark;
    if (count != length) begin
      tb_error($sformatf(
               "%s: %0d cycles taken from the key stream, expected %0d", when, count, length));
      return count > 0 ? race_stalls[mark] : 0;
    end
    for (int unsigned index = mark + 1; index < race_stalls.size(); index++) begin
      if (race_stalls[index] != race_stalls[index-1] + 1) begin
        tb_error($sformatf(
                 "%s: bubbles at edges %0d and %0d are not back to back",
                 when,
                 race_stalls[index-1],
                 race_stalls[index]
                 ));
      end
    end
    return race_stalls[mark];
  endfunction

  // --------------------------------------------------------------------------
  // update_wait_race: UPDATE_WAIT written while commands wait
  // --------------------------------------------------------------------------
  static int unsigned race_outcomes[string];
  static int unsigned race_round;
  static int unsigned race_credit_waits[4] = '{UPDATE_WAIT_MAX, 3, UPDATE_WAIT_RESET, 9};

  // A negative offset writes UPDATE_WAIT before the burst is pushed
  static task update_wait_trial(int unsigned old_wait, logic [31:0] new_value, int offset,
                                int unsigned burst);
    race_write_t     update;
    int unsigned     first;
    int unsigned     mark;
    longint unsigned first_write;
    longint unsigned forced;
    longint unsigned old_edge;
    longint unsigned new_edge;
    bit              legal;
    string           when;

    legal = new_value >= UPDATE_WAIT_MIN && new_value <= UPDATE_WAIT_MAX;
    when = $sformatf("UPDATE_WAIT %0d to 0x%0h at offset %0d, burst of %0d", old_wait, new_value,
                     offset, burst);
    if (u_monitor.update_wait != old_wait) set_update_wait(old_wait);
    stage_race_burst(race_round);
    first = scoreboard.accepted() + 1;
    mark = race_stalls.size();
    poll_on = 1;
    fork
      poll_levels();
    join_none

    if (offset < 0) begin
      reg_write(REG_UPDATE_WAIT, new_value, legal ? AXI_OKAY : AXI_SLVERR);
      push_race_burst(burst, race_round);
    end else begin
      push_race_burst(burst, race_round);
      race_write_at(scoreboard.commands[first-1].write_cycle + longint'(offset), REG_UPDATE_WAIT,
                    new_value, legal ? AXI_OKAY : AXI_SLVERR, update);
    end
    race_round++;
    finish_race_burst(first, first + burst - 1, when);

    // First forced edge against the old and the new wait
    first_write = scoreboard.commands[first-1].write_cycle;
    forced = race_run_start(mark, burst, when);
    old_edge = first_write + old_wait + 2;
    new_edge = first_write + new_value + 2;
    if (offset < 0) begin
      if (forced != (legal ? new_edge : old_edge)) begin
        tb_error($sformatf(
                 "%s: burst pushed after the write forced at edge %0d after its write, expected %0d",
                 when,
                 forced - first_write,
                 (legal ? new_value : old_wait) + 2
                 ));
      end
    end else if (!legal || new_value == old_wait) begin
      if (forced != old_edge) begin
        tb_error($sformatf(
                 "%s: forced at edge %0d after the first COMMAND write, expected %0d",
                 when,
                 forced - first_write,
                 old_wait + 2
                 ));
      end
    end else begin
      if (update.taken + 1 == old_edge || update.taken + 1 == new_edge)
        race_outcomes["same cycle"]++;
      if (forced == old_edge && old_edge > update.answered + 2) begin
        race_outcomes["old wait, new value already written"]++;
      end else if (forced == old_edge) begin
        race_outcomes["old wait"]++;
      end else if (forced == new_edge && new_edge > update.taken) begin
        race_outcomes["new wait"]++;
      end else if (forced >= new_edge && forced > update.taken && forced <= update.answered + 2) begin
        race_outcomes["new wait, already passed"]++;
      end else begin
        tb_error($sformatf(
                 "%s: forced at edge %0d after the first COMMAND write, UPDATE_WAIT written at %0d and answered at %0d; the old wait gives %0d and the new %0d",
                 when,
                 forced - first_write,
                 update.taken - first_write,
                 update.answered - first_write,
                 old_wait + 2,
                 new_value + 2
                 ));
      end
    end
    pop_all();
  endtask

  static task update_wait_sweep(int unsigned old_wait, logic [31:0] new_value);
    int          offsets[$];
    int          wanted [$];
    int unsigned burst;
    bit          legal;
    legal  = new_value >= UPDATE_WAIT_MIN && new_value <= UPDATE_WAIT_MAX;

    // Writes landing around the edge of each wait, one before the push
    wanted = '{-1, 2};
    for (int delta = -2; delta <= 1; delta++) begin
      wanted.push_back(int'(old_wait) + delta);
      if (legal) wanted.push_back(int'(new_value) + delta);
    end
    foreach (wanted[index]) begin
      bit known;
      known = wanted[index] == 0 || wanted[index] == 1 || wanted[index] < -1;
      foreach (offsets[place]) if (offsets[place] == wanted[index]) known = 1;
      if (!known) offsets.push_back(wanted[index]);
    end

    // Four commands only where all are pushed before either wait ends
    foreach (offsets[index]) begin
      burst = 1;
      if (index % 2 == 1 && old_wait >= 12 && (!legal || new_value >= 12 || offsets[index] >= 0)) begin
        burst = 4;
      end
      update_wait_trial(old_wait, new_value, offsets[index], burst);
    end
  endtask

  // Commands held by a full status FIFO while UPDATE_WAIT is rewritten. Keys
  // must flow while no credit is free, and each pop must release exactly one
  // forced bubble, because every waiting command is past either wait.
  static task update_wait_without_credit();
    int unsigned mark;
    bit          valid;
    set_update_wait(UPDATE_WAIT_MIN);
    for (int command = 0; command < STATUS_FIFO_DEPTH; command++) begin
      read_counters(race_flow_entry(race_flow(command)), 0, 0);
    end
    wait_status_level(STATUS_FIFO_DEPTH);
    for (int command = 0; command < CMD_FIFO_DEPTH; command++) begin
      read_counters(race_flow_entry(race_flow(command)), 1, 0);
    end

    mark = race_stalls.size();
    foreach (race_credit_waits[index]) begin
      set_update_wait(race_credit_waits[index]);
      repeat (20) @(posedge clk);
    end
    #1;
    if (race_stalls.size() != mark) begin
      tb_error($sformatf(
               "%0d key cycles lost while no status credit was free", race_stalls.size() - mark));
    end

    for (int pop = 0; pop < CMD_FIFO_DEPTH; pop++) begin
      mark = race_stalls.size();
      pop_status(valid);
      repeat (10) @(posedge clk);
      #1;
      if (!valid || race_stalls.size() != mark + 1) begin
        tb_error($sformatf(
                 "pop %0d with commands waiting for credit released %0d bubbles",
                 pop,
                 race_stalls.size() - mark
                 ));
      end
    end
    pop_all();
  endtask

  static task test_update_wait_race();
    logic        [31:0] illegal         [$];
    int unsigned        accepted_before;
    start_block();
    load_perf_rules();
    set_full_rate();
    u_host.response_delay_max = 0;
    start_race_watch();
    start_perf_stream(64'hFFFF_FFFF);
    repeat (20) @(posedge clk);
    #1;
    accepted_before = scoreboard.accepted();
    race_outcomes.delete();
    race_round = 0;

    // Every legal value from both ends of the range, and a few from the middle
    for (int new_wait = UPDATE_WAIT_MIN; new_wait <= UPDATE_WAIT_MAX; new_wait++) begin
      update_wait_sweep(UPDATE_WAIT_MIN, new_wait);
      update_wait_sweep(UPDATE_WAIT_MAX, new_wait);
      if (new_wait % 5 == 0) update_wait_sweep(UPDATE_WAIT_RESET, new_wait);
    end

    // Values outside 1 to 32, some with a legal value in bits 5:0
    illegal = '{
        32'd0,
        32'd33,
        32'd63,
        32'd64,
        32'h41,
        32'h60,
        32'h8000_0010,
        32'h0001_0001,
        32'hFFFF_FFFF
    };
    foreach (illegal[index]) begin
      update_wait_sweep(UPDATE_WAIT_MAX, illegal[index]);
      update_wait_sweep(UPDATE_WAIT_RESET, illegal[index]);
    end

    update_wait_without_credit();

    // Every command took one cycle from the key stream, and no other cycle
    // was lost
    if (race_stalls.size() != scoreboard.accepted() - accepted_before) begin
      tb_error($sformatf(
               "%0d cycles taken from a full-rate key stream for %0d commands",
               race_stalls.size(),
               scoreboard.accepted() - accepted_before
               ));
    end
    if (!race_outcomes.exists("same cycle")) begin
      tb_error("no UPDATE_WAIT write was performed in the cycle of a forced bubble");
    end
    foreach (race_outcomes[outcome]) begin
      tb_note($sformatf("UPDATE_WAIT races: %0d %s", race_outcomes[outcome], outcome));
    end
    perf_stream_on = 0;
    race_watch_on  = 0;
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // int_status_race: W1C clears against the status push that sets the bit
  // --------------------------------------------------------------------------
  // The clear is written a swept number of cycles after the COMMAND write
  // whose status sets the same bit. irq_o follows INT_STATUS with one fixed
  // delay, so a clear ahead of the set shows as a dip of irq_o exactly as
  // long as the gap, and the dips fix the set cycle. The clear in that cycle
  // must leave irq_o high, and a later one must leave it low.
  typedef struct {
    int offset;
    int dip;
  } clear_trial_t;

  localparam int DIP_NONE = -1;
  localparam int DIP_NO_RISE = 0;
  localparam int DIP_BROKEN = -2;

  static task int_clear_trial(logic [31:0] command, logic [2:0] bits, int offset,
                              output clear_trial_t trial);
    race_write_t        clear;
    int unsigned        first;
    int unsigned        mark;
    int unsigned        changes;
    logic        [31:0] data;
    logic        [31:0] enable;
    logic        [ 2:0] others;

    // Prime the bits, then settle
    push_command(command, 0);
    wait_status_level(1);
    pop_all();
    repeat (4) @(posedge clk);
    reg_read(REG_INT_STATUS, data);
    others = data[2:0] & ~bits;
    if ((data[2:0] & bits) != bits) begin
      tb_error($sformatf(
               "INT_STATUS reads 0x%0h after a status, bits 0x%0h expected set", data, bits));
    end
    if (irq !== 1'b1) tb_error($sformatf("irq_o is %b with INT_STATUS 0x%0h enabled", irq, data));

    // Command, then the clear at the offset
    mark  = race_irq_edges.size();
    first = scoreboard.accepted() + 1;
    push_command(command, 0);
    race_write_at(scoreboard.commands[first-1].write_cycle + longint'(offset), REG_INT_STATUS,
                  32'(bits), AXI_OKAY, clear);
    repeat (COMMAND_LATENCY_TARGET + 10) @(posedge clk);
    #1;

    // irq_o pattern
    trial.offset = int'(clear.taken - scoreboard.commands[first-1].write_cycle);
    changes = race_irq_edges.size() - mark;
    if (changes == 0) trial.dip = DIP_NONE;
    else if (changes == 1 && race_irq_levels[mark] === 1'b0) trial.dip = DIP_NO_RISE;
    else if (changes == 2 && race_irq_levels[mark] === 1'b0 && race_irq_levels[mark+1] === 1'b1) begin
      trial.dip = int'(race_irq_edges[mark+1] - race_irq_edges[mark]);
    end else begin
      trial.dip = DIP_BROKEN;
      tb_error($sformatf(
               "clear of 0x%0h at offset %0d: irq_o changed %0d times after the command",
               bits,
               trial.offset,
               changes
               ));
    end

    // INT_STATUS and irq_o agree with the pattern
    reg_read(REG_INT_STATUS, data);
    if (trial.dip != DIP_BROKEN && (data[2:0] & bits) != (trial.dip == DIP_NO_RISE ? 3'b000 : bits)) begin
      tb_error($sformatf(
               "clear of 0x%0h at offset %0d: INT_STATUS reads 0x%0h, but irq_o %s",
               bits,
               trial.offset,
               data,
               trial.dip == DIP_NO_RISE ? "stayed low" : "ended high"
               ));
    end
    if ((data[2:0] & ~bits) != others) begin
      tb_error($sformatf(
               "clear of 0x%0h changed other INT_STATUS bits: 0x%0h before, 0x%0h after",
               bits,
               others,
               data[2:0] & ~bits
               ));
    end
    reg_read(REG_INT_ENABLE, enable);
    if (irq !== |(data[2:0] & enable[2:0])) begin
      tb_error($sformatf("irq_o is %b with INT_STATUS 0x%0h and INT_ENABLE 0x%0h", irq, data, enable
               ));
    end
    pop_all();
  endtask

  static task int_status_sweep(string name, logic [31:0] command, logic [2:0] bits,
                               int last_offset);
    clear_trial_t trials        [$];
    clear_trial_t trial;
    int           set_offset;
    int           expected;
    bit           steady;
    int unsigned  clears_ahead;
    int unsigned  clears_level;
    int unsigned  clears_behind;

    reg_write(REG_INT_ENABLE, 32'(bits));
    for (int offset = 2; offset <= last_offset; offset++) begin
      int_clear_trial(command, bits, offset, trial);
      trials.push_back(trial);
    end

    // The set cycle, as an offset, from every dip
    set_offset = -1;
    steady = 1;
    foreach (trials[index]) begin
      if (trials[index].dip > 0) begin
        if (set_offset < 0) set_offset = trials[index].offset + trials[index].dip;
        else if (trials[index].offset + trials[index].dip != set_offset) steady = 0;
      end
    end
    if (set_offset < 0) begin
      tb_error($sformatf("%s: no clear fell ahead of the set, so the sweep cannot place it", name));
      return;
    end
    if (!steady) begin
      tb_error($sformatf("%s: the dips of irq_o place the set at different cycles", name));
      return;
    end

    // Ahead: a dip as long as the gap. Same cycle: the bit stays set.
    // Behind: the bit is cleared.
    clears_ahead  = 0;
    clears_level  = 0;
    clears_behind = 0;
    foreach (trials[index]) begin
      if (trials[index].offset < set_offset) begin
        expected = set_offset - trials[index].offset;
        clears_ahead++;
      end else if (trials[index].offset == set_offset) begin
        expected = DIP_NONE;
        clears_level++;
      end else begin
        expected = DIP_NO_RISE;
        clears_behind++;
      end
      if (trials[index].dip != expected && trials[index].dip != DIP_BROKEN) begin
        tb_error($sformatf(
                 "%s: clear %0d cycles after the COMMAND write, set at %0d: %s, expected %s",
                 name,
                 trials[index].offset,
                 set_offset,
                 dip_text(
                     trials[index].dip
                 ),
                 dip_text(
                     expected
                 )
                 ));
      end
    end
    if (clears_level == 0 || clears_ahead == 0 || clears_behind == 0) begin
      tb_error($sformatf(
               "%s: sweep reached %0d clears before the set, %0d in its cycle and %0d after",
               name,
               clears_ahead,
               clears_level,
               clears_behind
               ));
    end
    tb_note($sformatf(
            "%s: set %0d cycles after the COMMAND write; %0d clears before, %0d in the cycle, %0d after",
            name,
            set_offset,
            clears_ahead,
            clears_level,
            clears_behind
            ));
    expect_reg(REG_STATUS_CODES + 12'(4 * ST_OK), 32'(scoreboard.code_count[ST_OK]),
               "STATUS_CODE[0]");
    expect_reg(REG_STATUS_CODES + 12'(4 * ST_BAD_INDEX), 32'(scoreboard.code_count[ST_BAD_INDEX]),
               "STATUS_CODE[1]");
    expect_reg(REG_STATUS_CODES + 12'(4 * ST_BAD_OPCODE), 32'(scoreboard.code_count[ST_BAD_OPCODE]),
               "STATUS_CODE[2]");
  endtask

  static function string dip_text(int dip);
    if (dip == DIP_NONE) return "irq_o stayed high";
    if (dip == DIP_NO_RISE) return "irq_o fell and stayed low";
    return $sformatf("irq_o low for %0d cycles", dip);
  endfunction

  // Refusals and clears meet only in write order, one write at a time
  static task refused_clear_order();
    logic [31:0] full_word;
    full_word = command_word(OPC_READ_COUNTERS, 16'd0);
    reg_write(REG_INT_STATUS, 32'h7);
    reg_write(REG_INT_ENABLE, 32'h4);
    for (int command = 0; command < STATUS_FIFO_DEPTH; command++) read_counters(0, 0, 0);
    wait_status_level(STATUS_FIFO_DEPTH);
    for (int command = 0; command < CMD_FIFO_DEPTH; command++) read_counters(0, 0, 0);
    repeat (10) @(posedge clk);

    for (int gap = 0; gap < 4; gap++) begin
      reg_write(REG_COMMAND, full_word, AXI_SLVERR);
      repeat (gap) @(posedge clk);
      reg_write(REG_INT_STATUS, 32'h4);
      expect_irq(1'b0, $sformatf("CMD_REFUSED cleared %0d cycles after a refusal", gap));
      expect_reg(REG_INT_STATUS, 32'h1, "INT_STATUS after a refusal and a clear");

      reg_write(REG_INT_STATUS, 32'h4);
      repeat (gap) @(posedge clk);
      reg_write(REG_COMMAND, full_word, AXI_SLVERR);
      expect_irq(1'b1, $sformatf("refusal %0d cycles after a clear of CMD_REFUSED", gap));
      expect_reg(REG_INT_STATUS, 32'h5, "INT_STATUS after a clear and a refusal");
      expect_reg(REG_CMD_REFUSED, 32'(scoreboard.refused), "CMD_REFUSED");
    end
    pop_all();
    reg_write(REG_INT_STATUS, 32'h7);
  endtask

  static task test_int_status_race();
    start_block();
    load_perf_rules();
    set_full_rate();
    u_host.response_delay_max = 0;
    start_race_watch();

    // Idle key stream, so that each command issues at once
    int_status_sweep("CMD_STATUS, no keys", command_word(OPC_READ_COUNTERS, 16'd1), 3'b001, 36);
    int_status_sweep("CMD_STATUS and CMD_ERROR, no keys", command_word(4'd9, 16'd2), 3'b011, 36);

    // Full-rate key stream, so that each command is forced
    start_perf_stream(64'hFFFF_FFFF);
    set_update_wait(3);
    int_status_sweep("CMD_ERROR, forced", command_word(OPC_WRITE_RANGE, 16'd16), 3'b010, 40);
    set_update_wait(19);
    int_status_sweep("CMD_STATUS, forced", command_word(OPC_READ_COUNTERS, 16'd3, 1), 3'b001, 56);
    perf_stream_on = 0;
    drain_keys();

    refused_clear_order();
    reg_write(REG_INT_ENABLE, 32'h0);
    race_watch_on = 0;
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // refused_push_race: a push into a full FIFO as the head issues
  // --------------------------------------------------------------------------
  // The fifth push is performed in the cycle after its handshake. Before the
  // forced bubble it must be refused, after it taken; in the bubble cycle
  // either is allowed. A taken push that arrives before the run empties the
  // FIFO joins the run.
  static task refused_push_trial(int unsigned wait_cycles, int shift);
    race_write_t            fifth;
    int unsigned            first;
    int unsigned            mark;
    int unsigned            refused_before;
    longint unsigned        forced;
    longint unsigned        performed;
    logic            [31:0] data;
    string                  outcome;
    string                  when;

    when = $sformatf("UPDATE_WAIT %0d, fifth push %0d cycles from the forced bubble", wait_cycles,
                     shift);
    stage_race_burst(race_round);
    first = scoreboard.accepted() + 1;
    mark = race_stalls.size();
    refused_before = scoreboard.refused;
    poll_on = 1;
    fork
      poll_levels();
    join_none
    push_race_burst(CMD_FIFO_DEPTH, race_round);
    race_round++;

    // Handshake so that the push is performed shift cycles after the bubble
    race_write_at(scoreboard.commands[first-1].write_cycle + wait_cycles + 2 + longint'(shift) - 1,
                  REG_COMMAND, command_word(OPC_READ_COUNTERS, CMD_INDEX_W'(race_flow_entry(0))),
                  AXI_OKAY, fifth, 1);
    finish_race_burst(first, scoreboard.accepted(), when);
    forced = race_stalls.size() > mark ? race_stalls[mark] : 0;
    performed = fifth.taken + 1;
    if (forced != scoreboard.commands[first-1].write_cycle + wait_cycles + 2) begin
      tb_error($sformatf(
               "%s: head forced at edge %0d after its write, expected %0d",
               when,
               forced - scoreboard.commands[first-1].write_cycle,
               wait_cycles + 2
               ));
    end

    // Answer against the cycle of the bubble
    if (performed < forced && fifth.resp !== AXI_SLVERR) begin
      tb_error($sformatf(
               "%s: push performed %0d cycles before the head issued answered %b",
               when,
               forced - performed,
               fifth.resp
               ));
    end
    if (performed > forced && fifth.resp !== AXI_OKAY) begin
      tb_error($sformatf(
               "%s: push performed %0d cycles after the head issued answered %b",
               when,
               performed - forced,
               fifth.resp
               ));
    end
    if (fifth.resp === AXI_OKAY) outcome = "taken";
    else outcome = "refused";
    race_outcomes[$sformatf("%0d:%s", int'(performed)-int'(forced), outcome)]++;

    // Run length
    if (fifth.resp !== AXI_OKAY) begin
      void'(race_run_start(mark, CMD_FIFO_DEPTH, when));
      if (scoreboard.refused != refused_before + 1)
        tb_error($sformatf("%s: refusal not counted", when));
      reg_read(REG_INT_STATUS, data);
      if (data[INT_CMD_REFUSED] !== 1'b1) tb_error($sformatf("%s: CMD_REFUSED not set", when));
    end else if (performed + 1 < forced + CMD_FIFO_DEPTH) begin
      void'(race_run_start(mark, CMD_FIFO_DEPTH + 1, when));
    end else if (performed + 1 == forced + CMD_FIFO_DEPTH) begin
      if (race_stalls.size() != mark + CMD_FIFO_DEPTH + 1 ||
          (race_stalls[mark+CMD_FIFO_DEPTH] != forced + CMD_FIFO_DEPTH &&
           race_stalls[mark+CMD_FIFO_DEPTH] != fifth.taken + wait_cycles + 2)) begin
        tb_error($sformatf(
                 "%s: push in the last cycle of the run neither joined it nor waited", when));
      end
    end else if (performed >= forced + CMD_FIFO_DEPTH) begin
      if (race_stalls.size() != mark + CMD_FIFO_DEPTH + 1) begin
        tb_error($sformatf(
                 "%s: %0d cycles taken from the key stream, expected %0d",
                 when,
                 race_stalls.size() - mark,
                 CMD_FIFO_DEPTH + 1
                 ));
      end else if (race_stalls[mark+CMD_FIFO_DEPTH-1] != forced + CMD_FIFO_DEPTH - 1) begin
        tb_error($sformatf("%s: the run of four is not back to back", when));
      end else if (race_stalls[mark+CMD_FIFO_DEPTH] != fifth.taken + wait_cycles + 2) begin
        tb_error($sformatf(
                 "%s: push behind the run forced at edge %0d after its write, expected %0d",
                 when,
                 race_stalls[mark+CMD_FIFO_DEPTH] - fifth.taken,
                 wait_cycles + 2
                 ));
      end
    end
    expect_reg(REG_CMD_REFUSED, 32'(scoreboard.refused), "CMD_REFUSED");
    reg_write(REG_INT_STATUS, 32'h4);
    pop_all();
  endtask

  static task test_refused_push_race();
    int unsigned waits[2] = '{UPDATE_WAIT_RESET, UPDATE_WAIT_MAX};
    start_block();
    load_perf_rules();
    set_full_rate();
    u_host.response_delay_max = 0;
    start_race_watch();
    start_perf_stream(64'hFFFF_FFFF);
    race_outcomes.delete();
    race_round = 0;
    foreach (waits[index]) begin
      set_update_wait(waits[index]);
      for (int shift = -3; shift <= 6; shift++) refused_push_trial(waits[index], shift);
    end
    foreach (race_outcomes[outcome]) begin
      tb_note($sformatf("fifth push performed at bubble %s: %0d", outcome, race_outcomes[outcome]));
    end
    if (!race_outcomes.exists("0:taken") && !race_outcomes.exists("0:refused")) begin
      tb_error("no fifth push was performed in the cycle of the forced bubble");
    end
    perf_stream_on = 0;
    race_watch_on  = 0;
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // push_issue_race: a push performed as another command issues
  // --------------------------------------------------------------------------
  // One item is kept in the feed, so an item queued after edge e is on the
  // bus for edge e + 2, and a hole can be placed at a chosen edge
  static bit              race_stream_on;
  static longint unsigned race_hole_edge;

  static task race_stream();
    while (race_stream_on) begin
      if (feed.pending() == 0) begin
        if (race_hole_edge != 0 && cycle + 1 >= race_hole_edge) begin
          feed.push_hole();
          race_hole_edge = 0;
        end else begin
          feed.push_key(perf_flows[$urandom_range(perf_flows.size()-1)], random_length());
        end
      end
      @(posedge clk);
      #1;
    end
  endtask

  // Command A waits under a full-rate stream and issues in a hole or in its
  // forced bubble. Command B is performed a swept number of cycles from that
  // issue and must keep its own age, so it is forced UPDATE_WAIT + 2 edges
  // after its handshake unless it joins a forced run.
  static task push_issue_trial(int unsigned wait_cycles, bit use_hole, int shift);
    race_write_t     second;
    int unsigned     first;
    int unsigned     stall_mark;
    int unsigned     idle_mark;
    longint unsigned issue;
    longint unsigned performed;
    longint unsigned expected;
    string           kind;
    string           when;

    if (use_hole) kind = "hole";
    else kind = "forced";
    when =
        $sformatf("UPDATE_WAIT %0d, %s, push %0d cycles from the issue", wait_cycles, kind, shift);
    stage_race_burst(race_round);
    first = scoreboard.accepted() + 1;
    stall_mark = race_stalls.size();
    idle_mark = race_idles.size();
    poll_on = 1;
    fork
      poll_levels();
    join_none
    push_race_burst(1, race_round);
    race_round++;

    // A's issue edge, then B performed shift cycles from it
    issue = use_hole ? scoreboard.commands[first-1].write_cycle + 12 :
        scoreboard.commands[first-1].write_cycle + wait_cycles + 2;
    if (use_hole) race_hole_edge = issue;
    race_write_at(issue + longint'(shift) - 1, REG_COMMAND, command_word(
                  OPC_READ_COUNTERS, CMD_INDEX_W'(race_flow_entry(1))), AXI_OKAY, second);
    finish_race_burst(first, first + 1, when);
    performed = second.taken + 1;

    // Where A issued
    if (use_hole) begin
      if (race_idles.size() != idle_mark + 1 || race_idles[idle_mark] != issue) begin
        tb_error($sformatf("%s: hole not placed at edge %0d", when, issue));
        pop_all();
        return;
      end
    end else if (race_stalls.size() <= stall_mark || race_stalls[stall_mark] != issue) begin
      tb_error($sformatf(
               "%s: first command not forced at edge %0d after its write", when, wait_cycles + 2));
      pop_all();
      return;
    end

    // Where B issued
    if (!use_hole && performed < issue) expected = issue + 1;
    else expected = second.taken + wait_cycles + 2;
    if (!use_hole && performed == issue) begin
      if (race_stalls.size() != stall_mark + 2 ||
          (race_stalls[stall_mark+1] != issue + 1 && race_stalls[stall_mark+1] != expected)) begin
        tb_error($sformatf(
                 "%s: second command not forced next to the first or at its own wait", when));
      end
    end else begin
      if (race_stalls.size() != stall_mark + (use_hole ? 1 : 2)) begin
        tb_error($sformatf(
                 "%s: %0d cycles taken from the key stream, expected %0d",
                 when,
                 race_stalls.size() - stall_mark,
                 use_hole ? 1 : 2
                 ));
      end else if (race_stalls[race_stalls.size()-1] != expected) begin
        tb_error($sformatf(
                 "%s: second command forced at edge %0d after its write, expected %0d",
                 when,
                 race_stalls[race_stalls.size()-1] - second.taken,
                 expected - second.taken
                 ));
      end
    end
    race_outcomes[$sformatf("%s %0d", kind, int'(performed)-int'(issue))]++;
    pop_all();
  endtask

  static task test_push_issue_race();
    int unsigned waits[3] = '{UPDATE_WAIT_RESET, 24, UPDATE_WAIT_MAX};
    start_block();
    load_perf_rules();
    set_full_rate();
    u_host.response_delay_max = 0;
    start_race_watch();
    race_outcomes.delete();
    race_round = 0;
    race_hole_edge = 0;
    race_stream_on = 1;
    fork
      race_stream();
    join_none
    foreach (waits[index]) begin
      set_update_wait(waits[index]);
      for (int shift = -3; shift <= 4; shift++) begin
        push_issue_trial(waits[index], 1, shift);
        push_issue_trial(waits[index], 0, shift);
      end
    end
    foreach (race_outcomes[outcome]) begin
      tb_note($sformatf("push performed at %s: %0d", outcome, race_outcomes[outcome]));
    end
    if (!race_outcomes.exists("hole 0") || !race_outcomes.exists("forced 0")) begin
      tb_error("no push was performed in the cycle of an issue");
    end
    race_stream_on = 0;
    @(posedge clk);
    race_watch_on = 0;
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // control_race: staging behind COMMAND, pops against pushes, ENABLE
  // --------------------------------------------------------------------------
  // Staging writes right behind a WRITE_ENTRY. The scoreboard holds the
  // copy taken at the COMMAND write, and a key that sees the later staging
  // fails its check.
  static task staging_behind_command();
    int unsigned flow;
    start_background('{perf_flows[0], perf_flows[1], perf_flows[0], perf_flows[2]});
    for (int round = 0; round < 24; round++) begin
      flow = round % 3;
      set_update_wait(1 + (round % 4) * 10);
      stage_rule(exact_rule(perf_flows[flow], 2, 32'hE400_0000 + round));
      push_command(command_word(OPC_WRITE_ENTRY, CMD_INDEX_W'(race_flow_entry(flow))), 0);
      repeat (round % 3) @(posedge clk);
      reg_write(REG_CMD_ACTION, 32'hBAD0_0000 + round);
      reg_write(REG_CMD_PRIORITY, 32'd0);
      reg_write(REG_CMD_VALUE, ~u_monitor.staged_value[0]);
      reg_write(REG_CMD_MASK + 12'(4 * (MATCH_WORDS - 1)), 32'h0000_FFFF);
      repeat (50) @(posedge clk);
      pop_all();
    end
    stop_background();
  endtask

  // Statuses of a forced run are pushed in consecutive cycles while
  // STATUS_POP is read back to back from a swept start
  static task pops_against_pushes();
    bit          valid;
    int unsigned first;
    int unsigned valid_pops;
    for (int wait_cycles = 1; wait_cycles <= 8; wait_cycles++) begin
      set_update_wait(wait_cycles);
      for (int start = 0; start < 4; start++) begin
        stage_race_burst(race_round);
        first = scoreboard.accepted() + 1;
        push_race_burst(CMD_FIFO_DEPTH, race_round);
        race_round++;
        repeat (start) @(posedge clk);
        valid_pops = 0;
        for (int limit = 0; limit < 200 && valid_pops < CMD_FIFO_DEPTH; limit++) begin
          pop_status(valid);
          if (valid) valid_pops++;
        end
        if (valid_pops != CMD_FIFO_DEPTH || scoreboard.popped != first + CMD_FIFO_DEPTH - 1) begin
          tb_error($sformatf(
                   "UPDATE_WAIT %0d, start %0d: %0d statuses popped of %0d commands",
                   wait_cycles,
                   start,
                   valid_pops,
                   CMD_FIFO_DEPTH
                   ));
        end
        pop_status(valid);
        if (valid) tb_error("STATUS_POP returned a status after every command had its own");
        expect_reg(REG_CMD_LEVEL, {16'(scoreboard.accepted()), 16'h0}, "CMD_LEVEL after the pops");
      end
    end
  endtask

  // ENABLE cleared while a command waits for its forced bubble. With no key
  // taken the command must issue at once, well before its wait ends.
  static task enable_while_waiting();
    race_write_t     disable_write;
    race_write_t     enable_write;
    int unsigned     first;
    int unsigned     mark;
    longint unsigned forced;
    longint unsigned pipeline;
    longint unsigned limit;
    int unsigned     checked;
    set_update_wait(UPDATE_WAIT_MAX);

    // Bubble to status, with the poll's own delay, from one forced command
    stage_race_burst(race_round);
    first = scoreboard.accepted() + 1;
    mark = race_stalls.size();
    poll_on = 1;
    fork
      poll_levels();
    join_none
    push_race_burst(1, race_round);
    race_round++;
    finish_race_burst(first, first, "forced command");
    forced   = race_run_start(mark, 1, "forced command");
    pipeline = scoreboard.commands[first-1].done_cycle - forced;
    pop_all();

    checked = 0;
    for (int offset = 2; offset <= UPDATE_WAIT_MAX + 4; offset += 3) begin
      stage_race_burst(race_round);
      first   = scoreboard.accepted() + 1;
      poll_on = 1;
      fork
        poll_levels();
      join_none
      push_race_burst(1, race_round);
      race_round++;
      race_write_at(scoreboard.commands[first-1].write_cycle + longint'(offset), REG_CTRL, 32'h0,
                    AXI_OKAY, disable_write);
      repeat (offset % 4) @(posedge clk);
      reg_write(REG_CTRL, 32'h1);
      enable_write = race_writes[race_writes.size()-1];
      finish_race_burst(first, first, $sformatf("ENABLE cleared at offset %0d", offset));

      // Issue by the first cycle without a key, status one pipeline later.
      // The poll may add a read to each figure.
      limit = disable_write.answered + 1 + pipeline + 3;
      if (scoreboard.commands[first-1].write_cycle + UPDATE_WAIT_MAX + 2 > limit) checked++;
      if (scoreboard.commands[first-1].write_cycle + UPDATE_WAIT_MAX + 2 > limit &&
          scoreboard.commands[first-1].done_seen && scoreboard.commands[first-1].done_cycle > limit) begin
        tb_error($sformatf(
                 "ENABLE cleared %0d cycles after a COMMAND write: status at %0d, expected by %0d (%0d cycles bubble to status)",
                 offset,
                 scoreboard.commands[first-1].done_cycle - scoreboard.commands[first-1].write_cycle,
                 limit - scoreboard.commands[first-1].write_cycle,
                 pipeline
                 ));
      end
      pop_all();
      repeat (10) @(posedge clk);
    end
    if (checked == 0)
      tb_error("no ENABLE clear fell early enough to check the issue of a waiting command");
    tb_note(
        $sformatf(
        "ENABLE cleared under %0d waiting commands, %0d cycles bubble to status", checked, pipeline
        ));
  endtask

  static task test_control_race();
    start_block();
    load_perf_rules();
    set_full_rate();
    u_host.response_delay_max = 0;
    start_race_watch();
    race_round = 0;
    staging_behind_command();
    start_perf_stream(64'hFFFF_FFFF);
    pops_against_pushes();
    enable_while_waiting();
    perf_stream_on = 0;
    race_watch_on  = 0;
    end_of_test();
  endtask
