// ============================================================================
// aks_acl_tb_host.svh
// Host tasks, rule helpers and test bookkeeping
// ============================================================================

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  static task finish_test();
    forward_model_errors();
    tb_note($sformatf(
            "%0d keys, %0d results, %0d commands accepted, %0d statuses popped",
            scoreboard.keys_taken,
            scoreboard.results_seen,
            scoreboard.accepted(),
            scoreboard.popped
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
  endtask

  // Applied between edges; everything in flight is lost
  static task apply_reset(int unsigned cycles = 3);
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  // Each access returns one time unit after the edge that ended it, so that
  // the monitor has seen that edge when the caller looks at the scoreboard.
  static int unsigned last_version;

  static task reg_write(input logic [REG_ADDR_W-1:0] address, input logic [31:0] data,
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

  static task reg_read(input logic [REG_ADDR_W-1:0] address, output logic [31:0] data);
    logic [1:0] resp;
    u_host.read(address, data, resp);
    #1;
  endtask

  static task expect_reg(input logic [REG_ADDR_W-1:0] address, input logic [31:0] expected,
                            input string name, input logic [31:0] compare = '1);
    logic [31:0] data;
    reg_read(address, data);
    if ((data & compare) !== (expected & compare)) begin
      tb_error($sformatf("%s reads 0x%08h, expected 0x%08h", name, data & compare, expected & compare));
    end
  endtask

  static task wait_ready(int unsigned limit = 4 * ENTRY_MAX + 100);
    logic [31:0] data;
    longint unsigned start;
    start = cycle;
    do begin
      reg_read(REG_STATUS, data);
    end while (data[1] !== 1'b1 && cycle - start < limit);
    if (data[1] !== 1'b1) tb_error($sformatf("STATUS.READY still low %0d cycles after reset", limit));
  endtask

  static task set_enable(bit enable);
    reg_write(REG_CTRL, 32'(enable));
  endtask

  static task set_update_wait(int unsigned cycles);
    reg_write(REG_UPDATE_WAIT, 32'(cycles));
  endtask

  // Reset released, counter clear done, key stream enabled
  static task start_block();
    release_reset();
    wait_ready();
    set_enable(1);
  endtask

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  // Staging words are written only where they differ from what the block holds
  static task stage_rule(rule_t rule);
    for (int word = 0; word < MATCH_WORDS; word++) begin
      logic [31:0] value;
      logic [31:0] mask;
      value = 32'(rule.value >> (32 * word));
      mask  = 32'(rule.mask >> (32 * word));
      if (word == MATCH_WORDS - 1) begin
        value[31:16] = '0;
        mask[31:16]  = '0;
      end
      if (value !== u_monitor.staged_value[word]) reg_write(REG_CMD_VALUE + 12'(4 * word), value);
      if (mask !== u_monitor.staged_mask[word]) reg_write(REG_CMD_MASK + 12'(4 * word), mask);
    end
    if (32'(rule.rule_priority) !== u_monitor.staged_priority) begin
      reg_write(REG_CMD_PRIORITY, 32'(rule.rule_priority));
    end
    if (rule.action !== u_monitor.staged_action) reg_write(REG_CMD_ACTION, rule.action);
  endtask

  static function logic [31:0] command_word(logic [OPCODE_W-1:0] opcode,
                                               logic [CMD_INDEX_W-1:0] index, bit clear = 0,
                                               bit range_enable = 0, bit range_field = 0);
    logic [31:0] word;
    word = '0;
    word[OPCODE_W-1:0] = opcode;
    word[COMMAND_CLEAR_BIT] = clear;
    word[COMMAND_RANGE_ENABLE_BIT] = range_enable;
    word[COMMAND_RANGE_FIELD_BIT] = range_field;
    word[COMMAND_INDEX_LSB+:CMD_INDEX_W] = index;
    return word;
  endfunction

  // A push into a full command FIFO is refused; the caller says whether that
  // may happen, and a push that may be refused is retried
  static task push_command(logic [31:0] word, bit retry = 1);
    logic [1:0] resp;
    int unsigned tries;
    tries = 0;
    forever begin
      u_host.write(REG_COMMAND, word, resp);
      #1;
      if (resp === AXI_OKAY) begin
        last_version = scoreboard.accepted();
        return;
      end
      if (resp !== AXI_SLVERR || !retry) begin
        tb_error($sformatf("COMMAND write 0x%08h answered %b", word, resp));
        return;
      end
      tries++;
      if (tries > 1000) begin
        tb_error($sformatf("COMMAND write 0x%08h refused %0d times", word, tries));
        return;
      end
      pop_status_if_full();
      repeat (8) @(posedge clk);
    end
  endtask

  static task write_entry(int unsigned index, rule_t rule, bit retry = 1);
    stage_rule(rule);
    push_command(command_word(OPC_WRITE_ENTRY, CMD_INDEX_W'(index)), retry);
  endtask

  static task clear_entry(int unsigned index, bit retry = 1);
    push_command(command_word(OPC_CLEAR_ENTRY, CMD_INDEX_W'(index)), retry);
  endtask

  static task read_counters(int unsigned index, bit clear, bit retry = 1);
    push_command(command_word(OPC_READ_COUNTERS, CMD_INDEX_W'(index), clear), retry);
  endtask

  static task write_range(int unsigned index, range_cfg_t range, bit retry = 1);
    logic [31:0] bounds;
    bounds = {range.high, range.low};
    if (bounds !== u_monitor.staged_range) reg_write(REG_CMD_RANGE, bounds);
    push_command(command_word(OPC_WRITE_RANGE, CMD_INDEX_W'(index), 0, range.enable, range.field),
                 retry);
  endtask

  static task set_default(logic [ACTION_W-1:0] action, bit retry = 1);
    if (action !== u_monitor.staged_action) reg_write(REG_CMD_ACTION, action);
    push_command(command_word(OPC_SET_DEFAULT, '0), retry);
  endtask

  // --------------------------------------------------------------------------
  // Statuses
  // --------------------------------------------------------------------------
  // The monitor checks every popped status against the command it belongs to
  static task pop_status(output bit valid);
    logic [31:0] data;
    reg_read(REG_STATUS_POP, data);
    valid = data[31];
    if (!valid) return;
    reg_read(REG_STATUS_INDEX, data);
    for (int word = 0; word < PAYLOAD_WORDS; word++) begin
      reg_read(REG_STATUS_PAYLOAD + 12'(4 * word), data);
    end
  endtask

  static task read_levels(output int unsigned command_level, output int unsigned status_level);
    logic [31:0] data;
    reg_read(REG_CMD_LEVEL, data);
    command_level = data[2:0];
    status_level  = data[12:8];
  endtask

  static task pop_status_if_full();
    int unsigned command_level;
    int unsigned status_level;
    bit          valid;
    read_levels(command_level, status_level);
    if (status_level >= STATUS_FIFO_DEPTH) pop_status(valid);
  endtask

  // Pops until every accepted command has its status
  static task pop_all(int unsigned limit = 20_000);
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

  static task wait_status_level(int unsigned level, int unsigned limit = 5_000);
    int unsigned     command_level;
    int unsigned     status_level;
    longint unsigned start;
    start = cycle;
    do read_levels(command_level, status_level);
    while (status_level < level && cycle - start < limit);
    if (status_level < level) begin
      tb_error($sformatf("status level %0d, %0d expected within %0d cycles", status_level, level,
                         limit));
    end
  endtask

  // --------------------------------------------------------------------------
  // Keys and rules
  // --------------------------------------------------------------------------
  static function key_bits_t make_key(logic [31:0] src_addr, logic [31:0] dst_addr,
                                         logic [15:0] src_port, logic [15:0] dst_port,
                                         logic [7:0] protocol, logic [7:0] list = 8'd1);
    key_data_t key;
    key = '0;
    key.src_addr = src_addr;
    key.dst_addr = dst_addr;
    key.src_port = src_port;
    key.dst_port = dst_port;
    key.protocol = protocol;
    key.list = list;
    return key;
  endfunction

  static function key_bits_t random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Lengths at both ends of the field now and then, for the byte counters
  static function int unsigned random_length();
    case ($urandom_range(39))
      0: return 0;
      1: return 65_535;
      default: return $urandom_range(40, 9_000);
    endcase
  endfunction

  // Every key bit compared, range bits ignored; bits outside the mask are
  // filled at random so that the block must ignore them
  static function rule_t exact_rule(key_bits_t key, int unsigned rule_priority,
                                       logic [ACTION_W-1:0] action);
    rule_t rule;
    rule.valid = 1'b1;
    rule.rule_priority = PRIORITY_W'(rule_priority);
    rule.mask = {{RANGE_COUNT{1'b0}}, {KEY_DATA_W{1'b1}}};
    rule.value = {16'($urandom()), key};
    rule.action = action;
    return rule;
  endfunction

  static function rule_t masked_rule(match_bits_t value, match_bits_t mask,
                                        int unsigned rule_priority, logic [ACTION_W-1:0] action);
    rule_t rule;
    rule.valid = 1'b1;
    rule.rule_priority = PRIORITY_W'(rule_priority);
    rule.mask = mask;
    rule.value = (value & mask) | ({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()} & ~mask);
    rule.action = action;
    return rule;
  endfunction

  static function rule_t match_all_rule(int unsigned rule_priority, logic [ACTION_W-1:0] action);
    return masked_rule('0, '0, rule_priority, action);
  endfunction

  static task send_keys(key_bits_t key, int unsigned count);
    repeat (count) feed.push_key(key, random_length());
  endtask

  // --------------------------------------------------------------------------
  // Stream settings
  // --------------------------------------------------------------------------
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

  // Waits until every queued key has its result
  static task drain_keys(int unsigned limit = 50_000);
    longint unsigned start;
    start = cycle;
    while ((feed.pending() > 0 || key_tvalid === 1'b1 || scoreboard.outstanding() > 0 ||
            scoreboard.results.size() > 0) && cycle - start < limit) begin
      @(posedge clk);
    end
    if (scoreboard.outstanding() > 0 || feed.pending() > 0) begin
      tb_error($sformatf(
               "%0d keys in flight and %0d waiting after %0d cycles",
               scoreboard.outstanding(),
               feed.pending(),
               limit
               ));
    end
  endtask

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  // Counters of the block must equal what the port saw
  static task check_global_counters();
    logic [31:0] data;
    expect_reg(REG_KEYS_IN, 32'(scoreboard.keys_taken), "KEYS_IN");
    expect_reg(REG_RESULTS_OUT, 32'(scoreboard.results_seen), "RESULTS_OUT");
    expect_reg(REG_HITS, 32'(scoreboard.hit_count), "HITS");
    expect_reg(REG_MISSES, 32'(scoreboard.miss_count), "MISSES");
    expect_reg(REG_BUBBLES, 32'(scoreboard.accepted()), "BUBBLES");
    expect_reg(REG_CMD_REFUSED, 32'(scoreboard.refused), "CMD_REFUSED");
    for (int code = 0; code < STATUS_CODE_COUNT; code++) begin
      expect_reg(REG_STATUS_CODES + 12'(4 * code), 32'(scoreboard.code_count[code]),
                 $sformatf("STATUS_CODE[%0d]", code));
    end
    reg_read(REG_STATUS, data);
    if (data[1:0] !== 2'b11) tb_error($sformatf("STATUS reads 0x%08h in a quiet block", data));
    expect_reg(REG_CMD_LEVEL, {16'(scoreboard.accepted()), 16'h0}, "CMD_LEVEL");
  endtask

  // Reads every entry's counters, then checks conservation over the epoch
  static task final_counter_read();
    int unsigned first_version;
    first_version = scoreboard.accepted() + 1;
    for (int unsigned entry = 0; entry < ENTRY_COUNT; entry++) begin
      read_counters(entry, $urandom_range(1));
      if (entry % 8 == 7) pop_all();
    end
    pop_all();
    scoreboard.check_counters(first_version);
  endtask

  static task end_of_test(bit counters = 1);
    drain_keys();
    pop_all();
    if (counters) final_counter_read();
    repeat (20) @(posedge clk);
    check_global_counters();
  endtask
