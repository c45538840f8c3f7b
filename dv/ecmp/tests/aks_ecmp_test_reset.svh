// ============================================================================
// aks_ecmp_test_reset.svh
// Resets under traffic, with commands queued, and the first cycles after
// ============================================================================

  // Registers that a reset must have returned to their reset values
  static task expect_reset_values(string when);
    logic [31:0] data;
    expect_reg(REG_CTRL, 32'h0, {"CTRL ", when});
    expect_reg(REG_UPDATE_WAIT, 32'(UPDATE_WAIT_RESET), {"UPDATE_WAIT ", when});
    expect_reg(REG_CMD_GROUP_BASE, 32'h0, {"CMD_GROUP_BASE ", when});
    expect_reg(REG_CMD_GROUP_SIZE, 32'h0, {"CMD_GROUP_SIZE ", when});
    expect_reg(REG_CMD_BUCKET, 32'h0, {"CMD_BUCKET ", when});
    expect_reg(REG_CMD_CLEAR_MASK0, 32'h0, {"CMD_CLEAR_MASK0 ", when});
    expect_reg(REG_CMD_CLEAR_MASK1, 32'h0, {"CMD_CLEAR_MASK1 ", when});
    expect_reg(REG_CMD_HASH_SEED, 32'h0, {"CMD_HASH_SEED ", when});
    expect_reg(REG_CMD_HASH_FIELDS, 32'(FIELDS_RESET), {"CMD_HASH_FIELDS ", when});
    expect_reg(REG_CMD_LEVEL, 32'h0, {"CMD_LEVEL ", when});
    expect_reg(REG_STATUS_INDEX, 32'h0, {"STATUS_INDEX ", when});
    expect_reg(REG_STATUS_PAYLOAD0, 32'h0, {"STATUS_PAYLOAD0 ", when});
    expect_reg(REG_STATUS_PAYLOAD1, 32'h0, {"STATUS_PAYLOAD1 ", when});
    expect_reg(REG_INT_STATUS, 32'h0, {"INT_STATUS ", when});
    expect_reg(REG_INT_ENABLE, 32'h0, {"INT_ENABLE ", when});
    expect_reg(REG_REQUESTS, 32'h0, {"REQUESTS ", when});
    expect_reg(REG_RESULTS, 32'h0, {"RESULTS ", when});
    expect_reg(REG_NO_GROUP, 32'h0, {"NO_GROUP ", when});
    expect_reg(REG_NO_BUCKET, 32'h0, {"NO_BUCKET ", when});
    expect_reg(REG_BUBBLES, 32'h0, {"BUBBLES ", when});
    expect_reg(REG_CMD_REFUSED, 32'h0, {"CMD_REFUSED ", when});
    for (int code = 0; code < CODE_COUNT; code++) begin
      expect_reg(REG_STATUS_CODES + address_t'(4 * code), 32'h0, $sformatf(
                 "STATUS_CODES[%s] %s", code_text(code), when));
    end
    reg_read(REG_STATUS_POP, data);
    if (data !== 32'h0) tb_error($sformatf("STATUS_POP %s reads 0x%08h", when, data));
  endtask

  // A reset applied between edges, and a STATUS read presented in the first
  // cycle after the internal reset ends, which falls inside the sweep
  static task reset_with_probe(int unsigned cycles);
    logic [31:0] data;
    logic [ 1:0] resp;
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    layout.clear();
    repeat (RESET_RELEASE_EDGES) @(posedge clk);
    #1;
    u_host.read(REG_STATUS, data, resp);
    #1;
    if (resp !== AXI_OKAY || data[1] !== 1'b0) begin
      tb_error($sformatf(
               "STATUS read in the first cycle after reset answered %b with 0x%08h, expected OKAY with READY clear",
               resp,
               data
               ));
    end
  endtask

  static task create_reset_groups(int unsigned count);
    repeat (count) create_random_group($urandom_range(1, 200));
  endtask

  // --------------------------------------------------------------------------
  // reset_traffic: resets in mid-traffic
  // --------------------------------------------------------------------------
  static task test_reset_traffic();
    int seq;
    start_block();
    make_flow_pool(256);
    for (int round = 0; round < 3; round++) begin
      set_backpressure(70, 10);
      create_reset_groups(3);
      start_stream(64'hFFFF_FFFF);
      for (int command = 0; command < 10; command++) begin
        random_command();
        repeat ($urandom_range(0, 60)) @(posedge clk);
      end

      // Commands queued and requests in flight as the reset comes
      set_update_wait(32);
      write_bucket(scratch_bucket(), 1, random_next_hop(), seq);
      read_activity($urandom_range(ROW_COUNT - 1), '0, 0, seq);
      repeat ($urandom_range(0, 6)) @(posedge clk);
      tb_note($sformatf(
              "reset with %0d requests in flight and %0d commands unpopped",
              scoreboard.outstanding(),
              scoreboard.unpopped()
              ));
      stream_on = 0;
      reset_with_probe($urandom_range(1, 5));
      expect_reset_values("after a reset in traffic");
      wait_ready();
      set_enable(1);
      drain_requests();
    end

    // Normal work after the last reset
    set_backpressure(80, 10);
    create_reset_groups(3);
    run_random_traffic(4, 30);
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // reset_commands: reset with both FIFOs holding commands and statuses
  // --------------------------------------------------------------------------
  static task test_reset_commands();
    int              seq;
    int unsigned     command_level;
    int unsigned     status_level;
    longint unsigned start;
    start_block();
    set_full_rate();
    make_flow_pool(64);
    create_reset_groups(2);

    // Status FIFO full with the stream idle, so that each command issues at
    // once, then the command FIFO full, then a refused push
    for (int command = 0; command < STATUS_FIFO_DEPTH; command++) begin
      write_bucket(scratch_bucket(), 1, random_next_hop(), seq, command % 2, 0);
      if (seq < 0) tb_error("a push was refused with room in the command FIFO");
    end
    start = cycle;
    do
      read_levels(command_level, status_level);
    while (status_level < STATUS_FIFO_DEPTH && cycle - start < 5_000);
    if (status_level != STATUS_FIFO_DEPTH) begin
      tb_error($sformatf(
               "status level %0d with %0d statuses unpopped", status_level, STATUS_FIFO_DEPTH));
    end
    for (int command = 0; command < CMD_FIFO_DEPTH; command++) begin
      read_activity(SCRATCH_BASE / ROW_BUCKETS, '1, 1, seq, 0);
      if (seq < 0) tb_error("a push was refused with room in the command FIFO");
    end
    repeat (40) @(posedge clk);
    read_levels(command_level, status_level);
    if (command_level != CMD_FIFO_DEPTH || status_level != STATUS_FIFO_DEPTH) begin
      tb_error($sformatf(
               "CMD_LEVEL shows %0d commands and %0d statuses, expected both FIFOs full",
               command_level,
               status_level
               ));
    end
    write_bucket(scratch_bucket(), 1, random_next_hop(), seq, 0, 0);
    if (seq >= 0) tb_error("a push into a full command FIFO was accepted");
    start_stream(64'hFFFF_FFFF);
    repeat ($urandom_range(10, 40)) @(posedge clk);
    stream_on = 0;
    reset_with_probe(2);
    expect_reset_values("after a reset with both FIFOs full");
    wait_ready();
    repeat (100) @(posedge clk);
    expect_reg(REG_CMD_LEVEL, 32'h0, "CMD_LEVEL well after the reset");

    // Commands in the pipeline as the reset comes
    set_enable(1);
    set_update_wait(1);
    create_reset_groups(2);
    start_stream(64'hFFFF_FFFF);
    repeat (50) @(posedge clk);
    write_bucket(scratch_bucket(), 1, random_next_hop(), seq, 1);
    read_activity(SCRATCH_BASE / ROW_BUCKETS, '1, 1, seq);
    set_hash($urandom(), FIELDS_RESET, seq);
    repeat ($urandom_range(0, 4)) @(posedge clk);
    stream_on = 0;
    reset_with_probe(1);
    expect_reset_values("after a reset with commands in the pipeline");
    wait_ready();
    set_enable(1);

    // The tables are gone, and sequence numbers start again at 0
    drain_requests();
    create_reset_groups(2);
    start_stream(3_000);
    while (stream_on) @(posedge clk);
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // reset_first_cycle: accesses in the first cycle after reset and after the
  // sweep
  // --------------------------------------------------------------------------
  // A request waits on the bus through a reset. In the first cycle after
  // the internal reset ends a STATUS read and, with command set, a COMMAND
  // write are presented. The command waits through the sweep and is forced
  // in cycle sweep_length, so the request is taken one cycle later. With no
  // command the request is taken in cycle sweep_length itself.
  static task reset_first_cycles(bit command);
    logic            [31:0] data;
    logic            [ 1:0] read_resp;
    logic            [ 1:0] write_resp;
    longint unsigned        sweep_end;
    longint unsigned        expected_first;
    int unsigned            command_level;
    int unsigned            status_level;
    set_enable(0);
    send(random_flow(), 0, 40);
    repeat (10) @(posedge clk);
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    layout.clear();
    repeat (RESET_RELEASE_EDGES) @(posedge clk);
    #1;

    // Each access is taken no later than the fourth edge after rst_ni rises
    write_resp = AXI_OKAY;
    fork
      u_host.read(REG_STATUS, data, read_resp);
      if (command) u_host.write(REG_COMMAND, command_word(OPC_WRITE_BUCKET, 16'd5), write_resp);
      begin
        longint unsigned read_taken;
        longint unsigned write_taken;
        read_taken  = 0;
        write_taken = command ? 0 : release_cycle;
        while (read_taken == 0 || write_taken == 0) begin
          @(posedge clk);
          if (read_taken == 0 && axil_arvalid && axil_arready) read_taken = cycle;
          if (write_taken == 0 && axil_awvalid && axil_awready) write_taken = cycle;
        end
        if (read_taken > release_cycle + 3 || write_taken > release_cycle + 3) begin
          tb_error($sformatf(
                   "accesses presented in the first cycle after reset taken at edges %0d (read) and %0d (write) after rst_ni rose, expected by the fourth",
                   read_taken - release_cycle + 1,
                   write_taken - release_cycle + 1
                   ));
        end
      end
    join
    #1;
    sweep_end = reset_end_cycle + SWEEP_LENGTH;
    if (read_resp !== AXI_OKAY || data[1] !== 1'b0) begin
      tb_error($sformatf(
               "STATUS read from the first cycle after reset answered %b with 0x%08h, expected OKAY with READY clear",
               read_resp,
               data
               ));
    end
    if (write_resp !== AXI_OKAY) begin
      tb_error($sformatf("COMMAND write from the first cycle after reset answered %b", write_resp));
    end
    if (req_tvalid !== 1'b1) tb_error("no request was offered through the reset");
    set_enable(1);

    // The command waits in its FIFO until the sweep ends
    read_levels(command_level, status_level);
    if (cycle >= sweep_end) tb_error("the sweep ended before CMD_LEVEL could be read inside it");
    if (command_level != 32'(command) || status_level != 0) begin
      tb_error($sformatf(
               "CMD_LEVEL shows %0d commands and %0d statuses inside the sweep",
               command_level,
               status_level
               ));
    end

    // Cycle k after the internal reset ends at edge reset_end_cycle + 1 + k
    expected_first = sweep_end + 1 + 32'(command);
    while (scoreboard.requests_taken == 0 && cycle < expected_first + 100) @(posedge clk);
    #1;
    if (scoreboard.requests_taken == 0 || scoreboard.first_request_cycle != expected_first) begin
      tb_error($sformatf(
               "first request after reset taken in cycle %0d after the internal reset ended, expected %0d",
               (scoreboard.requests_taken == 0 ? cycle : scoreboard.first_request_cycle) -
                   reset_end_cycle - 1,
               expected_first - reset_end_cycle - 1
               ));
    end
    drain_requests();
    pop_all();
    if (command && scoreboard.accepted() > 0) begin
      if (scoreboard.commands[0].issue_high != sweep_end + 1) begin
        tb_error($sformatf(
                 "the COMMAND written in cycle 0 was not forced in cycle %0d", SWEEP_LENGTH));
      end
      if (scoreboard.commands[0].done_cycle <= sweep_end) begin
        tb_error($sformatf(
                 "the COMMAND written in cycle 0 had its status at cycle %0d, before the sweep ended at %0d",
                 scoreboard.commands[0].done_cycle,
                 sweep_end
                 ));
      end
    end
  endtask

  static task test_reset_first_cycle();
    start_block();
    set_full_rate();
    make_flow_pool(32);
    create_reset_groups(1);
    start_stream(2_000);
    while (stream_on) @(posedge clk);
    drain_requests();
    pop_all();
    reset_first_cycles(1);
    reset_first_cycles(0);
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // random_init: random start state, real reset edge, then traffic
  // --------------------------------------------------------------------------
  static task test_random_init();
    start_block();
    set_backpressure(80, 10);
    make_flow_pool(256);
    create_reset_groups(3);
    run_random_traffic(3, 30);
    stream_on = 0;
    reset_with_probe(2);
    wait_ready();
    set_enable(1);
    drain_requests();
    create_reset_groups(3);
    run_random_traffic(3, 30);
    end_of_test();
  endtask
