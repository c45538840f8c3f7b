// ============================================================================
// aks_acl_test_reset.svh
// Resets under traffic and with commands queued, random start state
// ============================================================================

  // Registers that a reset must have returned to their reset values
  static task expect_reset_values(string when);
    logic [31:0] data;
    expect_reg(REG_CTRL, 32'h0, {"CTRL ", when});
    expect_reg(REG_UPDATE_WAIT, 32'(UPDATE_WAIT_RESET), {"UPDATE_WAIT ", when});
    expect_reg(REG_CMD_ACTION, 32'h0, {"CMD_ACTION ", when});
    expect_reg(REG_CMD_MASK, 32'h0, {"CMD_MASK0 ", when});
    expect_reg(REG_CMD_LEVEL, 32'h0, {"CMD_LEVEL ", when});
    expect_reg(REG_STATUS_INDEX, 32'h0, {"STATUS_INDEX ", when});
    expect_reg(REG_STATUS_PAYLOAD, 32'h0, {"STATUS_PAYLOAD0 ", when});
    expect_reg(REG_INT_STATUS, 32'h0, {"INT_STATUS ", when});
    expect_reg(REG_INT_ENABLE, 32'h0, {"INT_ENABLE ", when});
    expect_reg(REG_KEYS_IN, 32'h0, {"KEYS_IN ", when});
    expect_reg(REG_RESULTS_OUT, 32'h0, {"RESULTS_OUT ", when});
    expect_reg(REG_BUBBLES, 32'h0, {"BUBBLES ", when});
    expect_reg(REG_CMD_REFUSED, 32'h0, {"CMD_REFUSED ", when});
    expect_reg(REG_STATUS_CODES, 32'h0, {"STATUS_CODE[0] ", when});
    reg_read(REG_STATUS_POP, data);
    if (data !== 32'h0) tb_error($sformatf("STATUS_POP %s reads 0x%08h", when, data));
  endtask

  // Applies a reset between edges and presents a control read in the first
  // cycle after rst_ni rises
  static task reset_with_probe(int unsigned cycles);
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    release_with_probe(REG_CTRL, 32'h0, "CTRL");
  endtask

  // --------------------------------------------------------------------------
  // reset_traffic: resets in mid-traffic
  // --------------------------------------------------------------------------
  static task test_reset_traffic();
    int unsigned window;
    window = ENTRY_COUNT < 96 ? ENTRY_COUNT / 2 : 48;
    start_block();
    for (int round = 0; round < 3; round++) begin
      set_backpressure(70, 10);
      load_random_rules(window / 2, window);
      start_random_stream(100_000);
      for (int command = 0; command < 12; command++) begin
        random_command(window);
        repeat ($urandom_range(0, 60)) @(posedge clk);
      end

      // Commands queued and keys in flight as the reset comes
      set_update_wait(32);
      write_entry(random_entry(window), random_rule());
      read_counters(random_valid_entry(), 1);
      repeat ($urandom_range(0, 6)) @(posedge clk);
      tb_note($sformatf(
              "reset with %0d keys in flight and %0d commands unpopped",
              scoreboard.outstanding(),
              scoreboard.accepted() - scoreboard.popped
              ));
      random_stream_on = 0;
      reset_with_probe($urandom_range(1, 5));
      expect_reset_values("after a reset in traffic");
      wait_ready();
      set_enable(1);
      drain_keys();
    end

    // Normal work after the last reset
    set_backpressure(80, 10);
    load_random_rules(window, window);
    run_random_traffic(2_000, 30, window);
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // reset_commands: reset with both FIFOs holding commands and statuses
  // --------------------------------------------------------------------------
  static task test_reset_commands();
    key_bits_t flow;
    key_bits_t keys[$];
    start_block();
    set_full_rate();
    flow = flow_key(121);
    keys = '{flow, flow_key(122)};
    write_entry(7, exact_rule(flow, 2, 32'hC100_0000));
    write_entry(8, exact_rule(flow_key(122), 2, 32'hC200_0000));
    settle_and_send(keys, 20);

    // Status FIFO full, command FIFO full, then reset
    for (int command = 0; command < STATUS_FIFO_DEPTH + CMD_FIFO_DEPTH; command++) begin
      if (command % 3 == 0) write_entry(7, exact_rule(flow, 1, 32'hC300_0000 + command), 0);
      else read_counters(8, command % 2, 0);
      if (command == STATUS_FIFO_DEPTH - 1) wait_status_level(STATUS_FIFO_DEPTH);
    end
    start_background(keys);
    repeat (30) @(posedge clk);
    background_on = 0;
    reset_with_probe(2);
    expect_reset_values("after a reset with both FIFOs full");
    wait_ready();
    repeat (100) @(posedge clk);
    expect_reg(REG_CMD_LEVEL, 32'h0, "CMD_LEVEL well after the reset");

    // Commands in the pipeline as the reset comes
    set_enable(1);
    set_update_wait(1);
    write_entry(7, exact_rule(flow, 2, 32'hC400_0000));
    pop_all();
    start_background(keys);
    repeat (20) @(posedge clk);
    write_entry(7, exact_rule(flow, 2, 32'hC500_0000));
    read_counters(7, 1);
    background_on = 0;
    reset_with_probe(1);
    expect_reset_values("after a reset with commands in the pipeline");
    wait_ready();
    set_enable(1);

    // The rules are gone, and sequence numbers start again at 0
    settle_and_send(keys, 10);
    write_entry(7, exact_rule(flow, 2, 32'hC600_0000));
    settle_and_send(keys, 10);
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // random_init: random start state, real reset edge, then traffic
  // --------------------------------------------------------------------------
  static task test_random_init();
    int unsigned window;
    window = ENTRY_COUNT < 96 ? ENTRY_COUNT / 2 : 48;
    start_block();
    set_backpressure(80, 10);
    load_random_rules(window, window);
    run_random_traffic(1_500, 20, window);
    reset_with_probe(2);
    wait_ready();
    set_enable(1);
    load_random_rules(window / 2, window);
    run_random_traffic(1_000, 10, window);
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // first_key_after_clear: keys waiting as the counter clear ends
  // --------------------------------------------------------------------------
  // The clear ends no later than ENTRY_COUNT + 8 cycles after the internal
  // reset; a forced bubble for each waiting command may come first.
  static task expect_first_key(int unsigned commands_waiting, string when);
    longint unsigned limit;
    limit = release_cycle + RESET_RELEASE_EDGES + ENTRY_COUNT + 8 + commands_waiting + 1;
    while (scoreboard.keys_taken == 0 && cycle <= limit + 1) @(posedge clk);
    #1;
    if (scoreboard.keys_taken == 0 || scoreboard.first_key_cycle > limit) begin
      tb_error($sformatf(
               "%s: first key taken %0d cycles after the release of rst_ni, later than the end of the clear allows",
               when,
               scoreboard.keys_taken == 0 ? cycle - release_cycle : scoreboard.first_key_cycle - release_cycle
               ));
    end
  endtask

  static task test_first_key_after_clear();
    key_bits_t first;
    key_bits_t last;
    set_full_rate();
    first = flow_key(131);
    last = flow_key(132);

    // Keys offered from before the release, enable and two rules written in
    // the clear; the rules wait in the command FIFO
    repeat (ENTRY_COUNT + 40) begin
      feed.push_key(last, random_length());
      feed.push_key(first, random_length());
    end
    release_with_probe(REG_STATUS, 32'h1, "STATUS");
    set_enable(1);
    write_entry(ENTRY_COUNT - 1, exact_rule(last, 5, 32'hD100_0000), 0);
    write_entry(0, exact_rule(first, 5, 32'hD200_0000), 0);
    expect_first_key(2, "with commands waiting");
    drain_keys();
    pop_all();
    read_counters(0, 1);
    read_counters(ENTRY_COUNT - 1, 0);
    pop_all();

    // Again with no command waiting; the rules are lost, so every key misses
    repeat (64) feed.push_key(last, random_length());
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    release_with_probe(REG_CTRL, 32'h0, "CTRL");
    set_enable(1);
    expect_first_key(0, "with no command waiting");
    drain_keys();
    if (scoreboard.hit_count != 0) tb_error("a key hit a rule written before the reset");
    end_of_test();
  endtask
