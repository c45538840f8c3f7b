// ============================================================================
// aks_ecmp_tb_host.svh
// Host tasks, commands, statuses and test bookkeeping
// ============================================================================

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  static task finish_test();
    forward_model_errors();
    tb_note($sformatf(
            "%0d requests, %0d results checked, latency %0d to %0d, %0d commands accepted, %0d statuses popped, activity %0d exact and %0d free, result windows %0.2f versions wide",
            scoreboard.requests_taken,
            scoreboard.results_checked,
            scoreboard.latency_min == NEVER ? 0 : scoreboard.latency_min,
            scoreboard.latency_max,
            scoreboard.accepted(),
            scoreboard.popped,
            scoreboard.activity_exact,
            scoreboard.activity_free,
            scoreboard.results_checked == 0 ? 0.0 :
                real'(scoreboard.window_sum) / real'(scoreboard.results_checked)
            ));
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", error_count);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  static task release_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    layout.clear();
  endtask

  // Applied between edges, so everything in flight is lost
  static task apply_reset(int unsigned cycles = 3);
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    layout.clear();
  endtask

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  // Each access returns one time unit after the edge that ended it, so that
  // the monitor has seen that edge when the caller looks at the scoreboard.
  static task reg_write(input address_t address, input logic [31:0] data,
                        input logic [1:0] expected = AXI_OKAY, input logic [3:0] strobe = 4'hF);
    logic [1:0] resp;
    u_host.write(address, data, resp, strobe);
    #1;
    if (resp !== expected) begin
      tb_error($sformatf(
               "write of 0x%08h to 0x%03h (strobe %b) answered %b, expected %b",
               data,
               address,
               strobe,
               resp,
               expected
               ));
    end
  endtask

  static task reg_read(input address_t address, output logic [31:0] data);
    logic [1:0] resp;
    u_host.read(address, data, resp);
    #1;
  endtask

  static task expect_reg(input address_t address, input logic [31:0] expected, input string name,
                         input logic [31:0] compare = '1);
    logic [31:0] data;
    reg_read(address, data);
    if ((data & compare) !== (expected & compare)) begin
      tb_error($sformatf(
               "%s reads 0x%08h, expected 0x%08h", name, data & compare, expected & compare));
    end
  endtask

  static task wait_ready(int unsigned limit = SWEEP_LENGTH + 400);
    logic [31:0] data;
    longint unsigned start;
    start = cycle;
    do begin
      reg_read(REG_STATUS, data);
    end while (data[1] !== 1'b1 && cycle - start < limit);
    if (data[1] !== 1'b1)
      tb_error($sformatf("STATUS.READY still low %0d cycles after reset", limit));
  endtask

  static task set_enable(bit enable);
    reg_write(REG_CTRL, 32'(enable));
  endtask

  static task set_update_wait(int unsigned cycles);
    reg_write(REG_UPDATE_WAIT, 32'(cycles));
  endtask

  // Reset released, sweep done, request stream enabled
  static task start_block();
    release_reset();
    wait_ready();
    set_enable(1);
  endtask

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  static task lock_commands();
    while (command_lock) @(posedge clk);
    command_lock = 1;
  endtask

  static task unlock_commands();
    command_lock = 0;
  endtask

  // A staging register is written only where it differs from what it holds
  static task stage(address_t address, logic [31:0] value);
    logic [31:0] held;
    case (address)
      REG_CMD_GROUP_BASE: held = u_monitor.staged.group_base;
      REG_CMD_GROUP_SIZE: held = u_monitor.staged.group_size;
      REG_CMD_BUCKET: held = u_monitor.staged.bucket;
      REG_CMD_CLEAR_MASK0: held = u_monitor.staged.clear_mask[31:0];
      REG_CMD_CLEAR_MASK1: held = u_monitor.staged.clear_mask[63:32];
      REG_CMD_HASH_SEED: held = u_monitor.staged.seed;
      REG_CMD_HASH_FIELDS: held = u_monitor.staged.fields;
      default: held = ~value;
    endcase
    if (held !== value) reg_write(address, value);
  endtask

  // Keeps the status FIFO from filling, so that pushes are rarely refused
  static task make_room(int unsigned limit = STATUS_FIFO_DEPTH - 2);
    bit valid;
    while (scoreboard.unpopped() >= limit) begin
      pop_status(valid);
      if (!valid) repeat (4) @(posedge clk);
    end
  endtask

  // Returns the command's index in the epoch, or -1 if it was refused and
  // retry is clear. A refused push is retried after a pause.
  static task push_command(input logic [31:0] word, output int seq, input bit retry = 1);
    logic [1:0] resp;
    int unsigned tries;
    tries = 0;
    seq   = -1;
    forever begin
      u_host.write(REG_COMMAND, word, resp);
      #1;
      if (resp === AXI_OKAY) begin
        seq = int'(scoreboard.accepted()) - 1;
        return;
      end
      if (resp !== AXI_SLVERR || !retry) begin
        if (resp !== AXI_SLVERR)
          tb_error($sformatf("COMMAND write 0x%08h answered %b", word, resp));
        return;
      end
      tries++;
      if (scoreboard.unpopped() >= STATUS_FIFO_DEPTH) begin
        bit valid;
        pop_status(valid);
      end
      if (tries > 1000) begin
        tb_error($sformatf("COMMAND write 0x%08h refused %0d times", word, tries));
        return;
      end
      repeat (8) @(posedge clk);
    end
  endtask

  static task write_group(input int unsigned group, input bit valid, input int unsigned base,
                          input int unsigned size, output int seq, input bit retry = 1);
    if (retry) make_room();
    lock_commands();
    stage(REG_CMD_GROUP_BASE, {valid, 15'h0, 16'(base)});
    stage(REG_CMD_GROUP_SIZE, 32'(size[15:0]));
    push_command(command_word(OPC_WRITE_GROUP, 16'(group)), seq, retry);
    unlock_commands();
  endtask

  static task write_bucket(input int unsigned bucket, input bit valid, input logic [23:0] next_hop,
                           output int seq, input bit if_idle = 0, input bit retry = 1);
    if (retry) make_room();
    lock_commands();
    stage(REG_CMD_BUCKET, {valid, 7'h0, next_hop});
    push_command(command_word(if_idle ? OPC_WRITE_BUCKET_IF_IDLE : OPC_WRITE_BUCKET, 16'(bucket)),
                 seq, retry);
    unlock_commands();
  endtask

  static task read_activity(input int unsigned row, input logic [63:0] clear_mask, input bit clear,
                            output int seq, input bit retry = 1);
    if (retry) make_room();
    lock_commands();
    if (clear) begin
      stage(REG_CMD_CLEAR_MASK0, clear_mask[31:0]);
      stage(REG_CMD_CLEAR_MASK1, clear_mask[63:32]);
    end
    push_command(command_word(OPC_READ_ACTIVITY, 16'(row), clear), seq, retry);
    unlock_commands();
  endtask

  static task set_hash(input logic [31:0] seed, input logic [4:0] fields, output int seq,
                       input bit retry = 1);
    if (retry) make_room();
    lock_commands();
    stage(REG_CMD_HASH_SEED, seed);
    stage(REG_CMD_HASH_FIELDS, 32'(fields));
    push_command(command_word(OPC_SET_HASH, 16'($urandom())), seq, retry);
    unlock_commands();
  endtask

  static task raw_command(input logic [31:0] word, output int seq, input bit retry = 1);
    if (retry) make_room();
    lock_commands();
    push_command(word, seq, retry);
    unlock_commands();
  endtask

  // --------------------------------------------------------------------------
  // Statuses
  // --------------------------------------------------------------------------
  // The monitor checks every popped status against its command. The index
  // and payload are read for every READ_ACTIVITY and for a quarter of the
  // other commands, or for all with read_every_body set.
  static bit read_every_body = 0;

  static task pop_status(output bit valid);
    logic [31:0] data;
    while (pop_lock) @(posedge clk);
    pop_lock = 1;
    reg_read(REG_STATUS_POP, data);
    valid = data[31];
    if (valid && (data[19:16] == OPC_READ_ACTIVITY || read_every_body || $urandom_range(
            3
        ) == 0)) begin
      reg_read(REG_STATUS_INDEX, data);
      reg_read(REG_STATUS_PAYLOAD0, data);
      reg_read(REG_STATUS_PAYLOAD1, data);
    end
    pop_lock = 0;
  endtask

  // A READ_ACTIVITY is complete once its payload is read as well
  static function bit status_complete(int seq);
    return scoreboard.commands[seq].status_seen &&
        (scoreboard.commands[seq].opcode != OPC_READ_ACTIVITY || scoreboard.commands[seq].body_seen);
  endfunction

  // Pops until the command has its status, and returns its code and payload
  static task wait_status(input int seq, output int unsigned code, output logic [63:0] payload,
                          input int unsigned limit = 50_000);
    longint unsigned start;
    int unsigned     epoch;
    bit              valid;
    code = CODE_COUNT;
    payload = '0;
    if (seq < 0) return;
    start = cycle;
    epoch = scoreboard.epoch;
    while (scoreboard.epoch == epoch && seq < scoreboard.commands.size() && !status_complete(
        seq
    ) && cycle - start < limit) begin
      pop_status(valid);
      if (!valid) repeat (4) @(posedge clk);
    end
    if (scoreboard.epoch != epoch || seq >= scoreboard.commands.size()) return;
    if (!status_complete(seq)) begin
      tb_error($sformatf(
               "%s has no status after %0d cycles", command_text(scoreboard.commands[seq]), limit));
      return;
    end
    code = scoreboard.commands[seq].code_seen;
    payload = scoreboard.commands[seq].payload;
  endtask

  // Pops until every accepted command has its status
  static task pop_all(int unsigned limit = 50_000);
    longint unsigned start;
    bit              valid;
    start = cycle;
    while (scoreboard.popped < scoreboard.accepted() && cycle - start < limit) begin
      pop_status(valid);
      if (!valid) repeat (4) @(posedge clk);
    end
    if (scoreboard.popped < scoreboard.accepted()) begin
      tb_error($sformatf(
               "%0d of %0d commands have no status after %0d cycles",
               scoreboard.accepted() - scoreboard.popped,
               scoreboard.accepted(),
               limit
               ));
    end
  endtask

  static task read_levels(output int unsigned command_level, output int unsigned status_level);
    logic [31:0] data;
    reg_read(REG_CMD_LEVEL, data);
    command_level = data[7:0];
    status_level  = data[15:8];
  endtask

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  static task send(flow_t flow, int unsigned group, int unsigned count = 1);
    repeat (count) feed.push_request(flow, group);
  endtask

  static task set_full_rate();
    u_source.gap_percent = 0;
    u_sink.ready_percent = 100;
    u_sink.stall_per_million = 0;
    u_sink.hold = 0;
  endtask

  static task set_backpressure(int unsigned ready_percent, int unsigned gap_percent);
    u_source.gap_percent = gap_percent;
    u_source.gap_max = 4;
    u_sink.ready_percent = ready_percent;
    u_sink.stall_per_million = 2_000;
    u_sink.stall_min = 5;
    u_sink.stall_max = 60;
  endtask

  // Waits until every queued request has its result and it is checked
  static task drain_requests(int unsigned limit = 100_000);
    longint unsigned start;
    start = cycle;
    while ((feed.pending() > 0 || req_tvalid === 1'b1 || scoreboard.outstanding() > 0) &&
           cycle - start < limit) begin
      @(posedge clk);
    end
    #1;
    if (scoreboard.outstanding() > 0 || feed.pending() > 0) begin
      tb_error($sformatf(
               "%0d requests in flight and %0d waiting after %0d cycles",
               scoreboard.outstanding(),
               feed.pending(),
               limit
               ));
    end
  endtask

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  // Counters of the block must equal what the ports saw since reset
  static task check_counters();
    logic [31:0] data;
    expect_reg(REG_REQUESTS, 32'(scoreboard.requests_taken), "REQUESTS");
    expect_reg(REG_RESULTS, 32'(scoreboard.results_seen), "RESULTS");
    expect_reg(REG_NO_GROUP, 32'(scoreboard.no_group_count), "NO_GROUP");
    expect_reg(REG_NO_BUCKET, 32'(scoreboard.no_bucket_count), "NO_BUCKET");
    expect_reg(REG_BUBBLES, 32'(scoreboard.accepted()), "BUBBLES");
    expect_reg(REG_CMD_REFUSED, 32'(scoreboard.refused), "CMD_REFUSED");
    for (int code = 0; code < CODE_COUNT; code++) begin
      expect_reg(REG_STATUS_CODES + address_t'(4 * code), 32'(scoreboard.code_count[code]),
                 $sformatf("STATUS_CODES[%s]", code_text(code)));
    end
    reg_read(REG_STATUS, data);
    if (data[1:0] !== 2'b11) tb_error($sformatf("STATUS reads 0x%08h in a quiet block", data));
    expect_reg(REG_CMD_LEVEL, {16'(scoreboard.accepted()), 16'h0}, "CMD_LEVEL");
    reg_read(REG_STATUS_POP, data);
    if (data !== 32'h0)
      tb_error($sformatf("STATUS_POP reads 0x%08h with every status popped", data));
  endtask

  static task end_of_test();
    drain_requests();
    pop_all();
    repeat (20) @(posedge clk);
    #1;
    scoreboard.check_done();
    check_counters();
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  static task run_test(string name);
    bit found;
    case (name)
      "smoke": test_smoke();
      "random_traffic": test_random_traffic();
      "random_init": test_random_init();
      "reset_traffic": test_reset_traffic();
      "reset_commands": test_reset_commands();
      "reset_first_cycle": test_reset_first_cycle();
      "region_switch": test_region_switch();
      "migration_forced": test_migration_forced();
      "migration_light": test_migration_light();
      "throughput": test_throughput();
      "throughput_commands": test_throughput_commands();
      "latency": test_latency();
      "command_latency": test_command_latency();
      "weight_accuracy": test_weight_accuracy();
      "seed_independence": test_seed_independence();
      "axil_reset_split": test_axil_reset_split();
      default: begin
        run_directed_test(name, found);
        if (!found) tb_error($sformatf("unknown test %s", name));
      end
    endcase
  endtask
