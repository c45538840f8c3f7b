// ============================================================================
// aks_acl_test_commands.svh
// Rejected commands and full command and status FIFOs
// ============================================================================

  static task expect_levels(int unsigned command_level, int unsigned status_level, string when);
    int unsigned seen_command;
    int unsigned seen_status;
    read_levels(seen_command, seen_status);
    if (seen_command != command_level || seen_status != status_level) begin
      tb_error($sformatf(
               "%s: CMD_LEVEL shows %0d commands and %0d statuses, expected %0d and %0d",
               when,
               seen_command,
               seen_status,
               command_level,
               status_level
               ));
    end
  endtask

  // Counts key handshakes over a window in which the key stream is offered
  // a key in every cycle
  static task expect_full_rate(int unsigned cycles, string when);
    longint unsigned start_count;
    start_count = scoreboard.keys_taken;
    repeat (cycles) @(posedge clk);
    #1;
    if (scoreboard.keys_taken - start_count != cycles) begin
      tb_error($sformatf(
               "%s: %0d keys taken in %0d cycles with a key offered in each",
               when,
               scoreboard.keys_taken - start_count,
               cycles
               ));
    end
  endtask

  // --------------------------------------------------------------------------
  // bad_commands: bad indexes and opcodes between good commands
  // --------------------------------------------------------------------------
  static task test_bad_commands();
    key_bits_t   flow;
    key_bits_t   keys[$];
    int unsigned entry;
    logic [3:0]  bad_opcodes[$];
    start_block();
    set_backpressure(90, 5);
    flow = flow_key(81);
    entry = 3;
    keys = '{flow, flow_key(82)};
    write_entry(entry, exact_rule(flow, 50, 32'h8100_0000));
    settle_and_send(keys, 6);
    start_background(keys);

    // Good, then every kind of rejection, then good
    write_entry(entry, exact_rule(flow, 50, 32'h8100_0001));
    stage_rule(exact_rule(flow, 0, 32'hBAD0_0000));
    push_command(command_word(OPC_WRITE_ENTRY, CMD_INDEX_W'(ENTRY_COUNT)));
    push_command(command_word(OPC_WRITE_ENTRY, 16'hFFFF));
    push_command(command_word(OPC_CLEAR_ENTRY, CMD_INDEX_W'(ENTRY_COUNT + entry)));
    push_command(command_word(OPC_READ_COUNTERS, CMD_INDEX_W'(ENTRY_COUNT + entry), 1));
    push_command(command_word(OPC_WRITE_RANGE, 16'd16, 0, 1, 1));
    push_command(command_word(OPC_WRITE_RANGE, 16'hFFFF, 0, 1, 0));
    bad_opcodes = '{4'd0, 4'd6, 4'd7, 4'd8, 4'd15};
    foreach (bad_opcodes[index]) begin
      push_command(command_word(bad_opcodes[index], CMD_INDEX_W'(entry), 1, 1, 1));
      if (index % 2 == 1) pop_all();
    end
    // An unknown opcode with an index out of range reports the opcode
    push_command(command_word(4'd9, 16'hFFFF));
    // SET_DEFAULT ignores its index
    set_default(32'h8100_00DF);
    push_command(command_word(OPC_SET_DEFAULT, 16'hFFFF));
    read_counters(entry, 1);
    pop_all();
    stop_background();
    settle_and_send(keys, 6);

    // CMD_REFUSED may be set by pushes that were retried
    expect_reg(REG_INT_STATUS, 32'h3, "INT_STATUS after rejected commands", 32'h3);
    reg_write(REG_INT_STATUS, 32'h1);
    expect_reg(REG_INT_STATUS, 32'h2, "INT_STATUS after clearing CMD_STATUS", 32'h3);
    reg_write(REG_INT_STATUS, 32'h2);
    expect_reg(REG_INT_STATUS, 32'h0, "INT_STATUS after clearing CMD_ERROR", 32'h3);
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // cmd_fifo_full: refused pushes with the status FIFO full, and in the clear
  // --------------------------------------------------------------------------
  static task test_cmd_fifo_full();
    key_bits_t  flow;
    logic [1:0] resp;
    logic [31:0] data;

    // Pushes in the counter clear wait; the fifth is refused while it lasts
    u_host.response_delay_max = 0;
    release_reset();
    for (int command = 0; command < CMD_FIFO_DEPTH; command++) begin
      push_command(command_word(OPC_READ_COUNTERS, CMD_INDEX_W'(command)), 0);
    end
    u_host.write(REG_COMMAND, command_word(OPC_CLEAR_ENTRY, 16'd9), resp);
    #1;
    reg_read(REG_STATUS, data);
    if (data[1] !== 1'b0) begin
      tb_error("the counter clear ended before the command FIFO was full, so the refusal was not tested");
    end else if (resp !== AXI_SLVERR) begin
      tb_error($sformatf("fifth COMMAND write in the counter clear answered %b, expected SLVERR", resp));
    end
    expect_reg(REG_CMD_LEVEL, {16'd4, 16'h0004}, "CMD_LEVEL in the counter clear");
    expect_reg(REG_CMD_REFUSED, 32'd1, "CMD_REFUSED");
    expect_reg(REG_INT_STATUS, 32'h4, "INT_STATUS after a refused push");
    wait_ready();
    set_enable(1);
    pop_all();
    reg_write(REG_INT_STATUS, 32'h7);
    expect_reg(REG_INT_STATUS, 32'h0, "INT_STATUS after clearing");

    // Status FIFO filled with no key waiting, so that each command issues
    // at once; then keys at full rate and the command FIFO filled
    set_full_rate();
    flow = flow_key(91);
    write_entry(2, exact_rule(flow, 1, 32'h9100_0000));
    pop_all();
    for (int command = 0; command < STATUS_FIFO_DEPTH; command++) begin
      read_counters(2, command % 2, 0);
    end
    wait_status_level(STATUS_FIFO_DEPTH);
    start_background('{flow});
    for (int command = 0; command < CMD_FIFO_DEPTH; command++) begin
      read_counters(2, 1, 0);
    end
    repeat (40) @(posedge clk);
    expect_levels(CMD_FIFO_DEPTH, STATUS_FIFO_DEPTH, "both FIFOs full");
    u_host.write(REG_COMMAND, command_word(OPC_READ_COUNTERS, 16'd2, 1), resp);
    #1;
    if (resp !== AXI_SLVERR) tb_error($sformatf("push into a full command FIFO answered %b", resp));
    u_host.write(REG_COMMAND, command_word(4'd12, 16'd2), resp);
    #1;
    if (resp !== AXI_SLVERR) tb_error($sformatf("second push into a full command FIFO answered %b", resp));
    expect_reg(REG_CMD_LEVEL, {16'(scoreboard.accepted()), 16'h1004}, "CMD_LEVEL after refused pushes");
    expect_reg(REG_CMD_REFUSED, 32'd3, "CMD_REFUSED");
    expect_reg(REG_INT_STATUS, 32'h5, "INT_STATUS with both FIFOs full");
    expect_reg(REG_STATUS, 32'h2, "STATUS with commands waiting");

    // Keys are not held back while no status credit is free
    expect_full_rate(200, "status FIFO full");

    // One pop makes room for one command
    begin
      bit valid;
      pop_status(valid);
      repeat (40) @(posedge clk);
      expect_levels(CMD_FIFO_DEPTH - 1, STATUS_FIFO_DEPTH, "after one pop");
    end
    read_counters(2, 0, 0);
    pop_all();
    stop_background();
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // status_fifo_full: 15 statuses waiting, then a burst of four commands
  // --------------------------------------------------------------------------
  static task test_status_fifo_full();
    key_bits_t       first;
    key_bits_t       second;
    int unsigned     first_entry;
    int unsigned     second_entry;
    int unsigned     first_hits;
    int unsigned     second_hits;
    int unsigned     base;
    longint unsigned expected[$];
    start_block();
    set_full_rate();
    u_host.response_delay_max = 0;
    first = flow_key(101);
    second = flow_key(102);
    first_entry = 4;
    second_entry = ENTRY_COUNT - 4;
    write_entry(first_entry, exact_rule(first, 3, 32'hA100_0000));
    write_entry(second_entry, exact_rule(second, 3, 32'hA200_0000));
    pop_all();

    // Round 0 has a mixed burst, round 1 four READ_COUNTERS with CLEAR
    for (int round = 0; round < 2; round++) begin
      first_hits = 37 - 20 * round;
      second_hits = 23 - 12 * round;
      send_keys(first, first_hits);
      send_keys(second, second_hits);
      drain_keys();
      base = scoreboard.accepted() + 1;
      expected.delete();

      // Fifteen reads without clear, each returning the whole count
      for (int command = 0; command < STATUS_FIFO_DEPTH - 1; command++) begin
        read_counters(command % 2 ? second_entry : first_entry, 0, 0);
        expected.push_back(command % 2 ? second_hits : first_hits);
      end
      wait_status_level(STATUS_FIFO_DEPTH - 1);

      // Only one status credit is free for the burst
      read_counters(first_entry, 1, 0);
      expected.push_back(first_hits);
      if (round == 0) begin
        write_range(2, '{1'b1, RANGE_SRC_PORT, 16'd100, 16'd200}, 0);
        expected.push_back(0);
      end else begin
        read_counters(second_entry, 1, 0);
        expected.push_back(second_hits);
      end
      read_counters(round == 0 ? second_entry : first_entry, 1, 0);
      expected.push_back(round == 0 ? second_hits : 0);
      read_counters(round == 0 ? first_entry : second_entry, 1, 0);
      expected.push_back(0);
      repeat (60) @(posedge clk);
      expect_levels(3, STATUS_FIFO_DEPTH, "burst of four behind 15 statuses");

      // Every status comes out in order with its payload
      pop_all();
      foreach (expected[index]) begin
        if (scoreboard.payload_packets(base + index) != expected[index]) begin
          tb_error($sformatf(
                   "%s returned %0d packets, expected %0d",
                   command_text(
                       scoreboard.commands[base+index-1]
                   ),
                   scoreboard.payload_packets(base + index),
                   expected[index]
                   ));
        end
      end
    end
    end_of_test();
  endtask
