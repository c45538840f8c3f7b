// ============================================================================
// aks_acl_test_registers.svh
// Register map, access types, interrupts and enable
// ============================================================================

  // --------------------------------------------------------------------------
  // Access in the first cycle after reset
  // --------------------------------------------------------------------------
  // Releases reset and presents a read of the given register at once
  static task release_with_probe(logic [REG_ADDR_W-1:0] address, logic [31:0] expected,
                                    string name);
    logic [31:0] data;
    logic [ 1:0] resp;
    release_reset();
    probe_armed = 1;
    u_host.read(address, data, resp);
    #1;
    if (resp !== AXI_OKAY || data !== expected) begin
      tb_error($sformatf(
               "%s read in the first cycle after reset answered %b with 0x%08h, expected OKAY with 0x%08h",
               name,
               resp,
               data,
               expected
               ));
    end
    if (probe_armed || probe_cycle > release_cycle + RESET_RELEASE_EDGES + 1) begin
      tb_error($sformatf(
               "access held from the release of rst_ni taken at edge %0d after release, later than two cycles after the internal reset",
               probe_cycle - release_cycle + 1
               ));
    end
    probe_armed = 0;
  endtask

  // --------------------------------------------------------------------------
  // Register lists
  // --------------------------------------------------------------------------
  static function void read_write_registers(ref logic [REG_ADDR_W-1:0] addresses[$]);
    addresses = '{REG_CTRL, REG_CMD_PRIORITY, REG_CMD_ACTION, REG_CMD_RANGE, REG_INT_ENABLE};
    for (int word = 0; word < MATCH_WORDS; word++) begin
      addresses.push_back(REG_CMD_VALUE + 12'(4 * word));
      addresses.push_back(REG_CMD_MASK + 12'(4 * word));
    end
  endfunction

  static function void read_only_registers(ref logic [REG_ADDR_W-1:0] addresses[$]);
    addresses = '{
        REG_ID,
        REG_BUILD,
        REG_SIZE,
        REG_STATUS,
        REG_CMD_LEVEL,
        REG_STATUS_POP,
        REG_STATUS_INDEX,
        REG_KEYS_IN,
        REG_RESULTS_OUT,
        REG_HITS,
        REG_MISSES,
        REG_BUBBLES,
        REG_CMD_REFUSED
    };
    for (int word = 0; word < PAYLOAD_WORDS; word++) begin
      addresses.push_back(REG_STATUS_PAYLOAD + 12'(4 * word));
    end
    for (int code = 0; code < STATUS_CODE_COUNT; code++) begin
      addresses.push_back(REG_STATUS_CODES + 12'(4 * code));
    end
  endfunction

  // Expects irq_o to reach the given level within three cycles and to hold it
  static task expect_irq(logic level, string when);
    repeat (3) @(posedge clk);
    repeat (8) begin
      @(negedge clk);
      if (irq !== level) begin
        tb_error($sformatf("%s: irq_o is %b, expected %b", when, irq, level));
        return;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // register_access
  // --------------------------------------------------------------------------
  static task test_register_access();
    logic [REG_ADDR_W-1:0] addresses     [$];
    logic [REG_ADDR_W-1:0] undefined     [$];
    logic [          31:0] data;
    logic [          31:0] bad_waits     [$];
    logic [           1:0] resp;
    key_bits_t             flow;
    bit                    valid;
    int unsigned           pop_version;
    longint unsigned       keys_before_hold;

    // Reset values, read during the counter clear
    release_with_probe(REG_STATUS, 32'h1, "STATUS");
    expect_reg(REG_ID, SPEC_ID, "ID");
    expect_reg(REG_BUILD, {VERSION, 16'h0}, "BUILD");
    expect_reg(REG_SIZE, u_monitor.size_value(), "SIZE");
    expect_reg(REG_CTRL, 32'h0, "CTRL");
    expect_reg(REG_UPDATE_WAIT, 32'(UPDATE_WAIT_RESET), "UPDATE_WAIT");
    read_write_registers(addresses);
    foreach (addresses[index]) expect_reg(addresses[index], 32'h0, $sformatf("0x%03h", addresses[index]));
    read_only_registers(addresses);
    foreach (addresses[index]) begin
      if (addresses[index] == REG_ID || addresses[index] == REG_BUILD ||
          addresses[index] == REG_SIZE || addresses[index] == REG_STATUS) continue;
      expect_reg(addresses[index], 32'h0, $sformatf("0x%03h after reset", addresses[index]));
    end
    expect_reg(REG_COMMAND, 32'h0, "COMMAND");
    expect_reg(REG_INT_STATUS, 32'h0, "INT_STATUS");
    wait_ready();
    expect_reg(REG_STATUS, 32'h3, "STATUS after the counter clear");

    // Read-write registers hold their defined bits; the monitor checks reads
    read_write_registers(addresses);
    foreach (addresses[index]) begin
      if (addresses[index] == REG_CTRL) continue;
      reg_write(addresses[index], 32'hFFFF_FFFF);
      reg_read(addresses[index], data);
      reg_write(addresses[index], $urandom());
      reg_read(addresses[index], data);
      reg_write(addresses[index], 32'h0);
      reg_read(addresses[index], data);
    end
    reg_write(REG_CTRL, 32'hFFFF_FFFE);
    reg_read(REG_CTRL, data);
    reg_write(REG_CTRL, 32'h0);

    // Read-only and read-pop registers refuse writes and keep their values
    read_only_registers(addresses);
    foreach (addresses[index]) begin
      reg_write(addresses[index], 32'hFFFF_FFFF, AXI_SLVERR);
      reg_read(addresses[index], data);
    end
    expect_reg(REG_CMD_LEVEL, 32'h0, "CMD_LEVEL after writes to read-only registers");
    expect_reg(REG_KEYS_IN, 32'h0, "KEYS_IN after writes to read-only registers");

    // Undefined and unaligned addresses
    undefined = '{
        12'h00C,
        12'h01C,
        12'h034,
        12'h03C,
        12'h054,
        12'h05C,
        12'h06C,
        12'h098,
        12'h0FC,
        12'h118,
        12'h11C,
        12'h12C,
        12'h200,
        12'hFFC,
        12'h001,
        12'h012,
        12'h071,
        12'h07A
    };
    foreach (undefined[index]) begin
      reg_read(undefined[index], data);
      reg_write(undefined[index], 32'h0000_1001, AXI_SLVERR);
    end
    expect_reg(REG_CMD_LEVEL, 32'h0, "CMD_LEVEL after writes to undefined addresses");

    // Partial strobes change nothing, a COMMAND write included
    reg_write(REG_CMD_ACTION, 32'h1234_5678);
    reg_write(REG_CMD_ACTION, 32'hFFFF_FFFF, AXI_SLVERR, 4'b0001);
    reg_write(REG_CMD_ACTION, 32'hFFFF_FFFF, AXI_SLVERR, 4'b1110);
    reg_write(REG_CMD_ACTION, 32'hFFFF_FFFF, AXI_SLVERR, 4'b0000);
    expect_reg(REG_CMD_ACTION, 32'h1234_5678, "CMD_ACTION after partial writes");
    reg_write(REG_COMMAND, command_word(OPC_READ_COUNTERS, 16'd0), AXI_SLVERR, 4'b0111);
    reg_write(REG_CTRL, 32'h1, AXI_SLVERR, 4'b1000);
    expect_reg(REG_CMD_LEVEL, 32'h0, "CMD_LEVEL after a COMMAND write with a partial strobe");
    expect_reg(REG_CTRL, 32'h0, "CTRL after a partial write");

    // UPDATE_WAIT takes 1 to 32 only, judged on the whole word
    bad_waits = '{32'd0, 32'd33, 32'd63, 32'd64, 32'h41, 32'h8000_0010, 32'hFFFF_FFFF};
    foreach (bad_waits[index]) begin
      reg_write(REG_UPDATE_WAIT, bad_waits[index], AXI_SLVERR);
      expect_reg(REG_UPDATE_WAIT, 32'(UPDATE_WAIT_RESET), "UPDATE_WAIT after a refused write");
    end
    reg_write(REG_UPDATE_WAIT, 32'd1);
    expect_reg(REG_UPDATE_WAIT, 32'd1, "UPDATE_WAIT");
    reg_write(REG_UPDATE_WAIT, 32'd32);
    expect_reg(REG_UPDATE_WAIT, 32'd32, "UPDATE_WAIT");
    reg_write(REG_UPDATE_WAIT, 32'd0, AXI_SLVERR);
    expect_reg(REG_UPDATE_WAIT, 32'd32, "UPDATE_WAIT after a refused write");
    reg_write(REG_UPDATE_WAIT, 32'd17);

    // Enable gates the key stream; the monitor checks every handshake
    flow = flow_key(111);
    write_entry(9, exact_rule(flow, 7, 32'hB100_0000));
    pop_all();
    set_full_rate();
    send_keys(flow, 40);
    repeat (100) @(posedge clk);
    if (scoreboard.keys_taken != 0) tb_error("keys taken with CTRL.ENABLE clear");
    set_enable(1);
    repeat (20) @(posedge clk);
    set_enable(0);
    repeat (50) @(posedge clk);
    set_enable(1);
    drain_keys();

    // IDLE falls while results wait, and commands still run with the
    // credits spent
    keys_before_hold = scoreboard.keys_taken;
    u_sink.hold = 1;
    send_keys(flow, 5 + credit_count(ENTRY_COUNT));
    repeat (30) @(posedge clk);
    expect_reg(REG_STATUS, 32'h2, "STATUS with results waiting");
    read_counters(9, 0);
    write_entry(10, exact_rule(flow_key(112), 7, 32'hB200_0000));
    pop_all(2_000);
    if (scoreboard.keys_taken - keys_before_hold != credit_count(ENTRY_COUNT)) begin
      tb_error($sformatf(
               "%0d keys taken with the result stream held, expected the %0d credits",
               scoreboard.keys_taken - keys_before_hold,
               credit_count(ENTRY_COUNT)
               ));
    end
    u_sink.hold = 0;
    drain_keys();
    repeat (4) @(posedge clk);
    expect_reg(REG_STATUS, 32'h3, "STATUS after the results left");

    // Status registers keep the last popped status over an empty pop
    read_counters(9, 0);
    pop_version = last_version;
    pop_all();
    reg_read(REG_STATUS_POP, data);
    if (data !== 32'h0) tb_error($sformatf("STATUS_POP of an empty FIFO reads 0x%08h", data));
    expect_reg(REG_STATUS_INDEX, 32'd9, "STATUS_INDEX after an empty pop");
    for (int word = 0; word < PAYLOAD_WORDS; word++) begin
      expect_reg(REG_STATUS_PAYLOAD + 12'(4 * word),
                 32'(scoreboard.commands[pop_version-1].payload >> (32 * word)),
                 $sformatf("STATUS_PAYLOAD%0d after an empty pop", word));
    end

    // Interrupt bits, their enables and irq_o
    reg_write(REG_INT_STATUS, 32'h7);
    expect_reg(REG_INT_STATUS, 32'h0, "INT_STATUS after clearing");
    read_counters(9, 0);
    wait_status_level(1);
    expect_reg(REG_INT_STATUS, 32'h1, "INT_STATUS after a status");
    expect_irq(1'b0, "CMD_STATUS set, no enable");
    reg_write(REG_INT_ENABLE, 32'h6);
    expect_irq(1'b0, "CMD_STATUS set, other enables");
    reg_write(REG_INT_ENABLE, 32'h1);
    expect_irq(1'b1, "CMD_STATUS set and enabled");
    reg_write(REG_INT_STATUS, 32'h6);
    expect_irq(1'b1, "writing 1 to clear bits that are not set");
    reg_write(REG_INT_STATUS, 32'h0);
    expect_reg(REG_INT_STATUS, 32'h1, "INT_STATUS after writing 0");
    reg_write(REG_INT_STATUS, 32'h1);
    expect_irq(1'b0, "CMD_STATUS cleared");
    pop_all();

    push_command(command_word(4'd14, 16'd3));
    wait_status_level(1);
    expect_reg(REG_INT_STATUS, 32'h3, "INT_STATUS after a rejected command");
    reg_write(REG_INT_ENABLE, 32'h2);
    expect_irq(1'b1, "CMD_ERROR enabled");
    reg_write(REG_INT_STATUS, 32'h2);
    expect_irq(1'b0, "CMD_ERROR cleared, CMD_STATUS not enabled");
    reg_write(REG_INT_STATUS, 32'h1);
    pop_all();

    // A refused push sets CMD_REFUSED
    for (int command = 0; command < STATUS_FIFO_DEPTH + CMD_FIFO_DEPTH; command++) begin
      read_counters(command % ENTRY_COUNT, 0, 0);
      if (command == STATUS_FIFO_DEPTH - 1) wait_status_level(STATUS_FIFO_DEPTH);
    end
    repeat (20) @(posedge clk);
    u_host.write(REG_COMMAND, command_word(OPC_READ_COUNTERS, 16'd0), resp);
    #1;
    if (resp !== AXI_SLVERR) tb_error($sformatf("push into a full command FIFO answered %b", resp));
    expect_reg(REG_INT_STATUS, 32'h5, "INT_STATUS after a refused push");
    reg_write(REG_INT_ENABLE, 32'h4);
    expect_irq(1'b1, "CMD_REFUSED enabled");
    reg_write(REG_INT_STATUS, 32'h4);
    expect_irq(1'b0, "CMD_REFUSED cleared");
    reg_write(REG_INT_ENABLE, 32'h0);
    reg_write(REG_INT_STATUS, 32'h7);
    pop_all();
    end_of_test();
  endtask
