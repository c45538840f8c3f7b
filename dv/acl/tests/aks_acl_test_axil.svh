// ============================================================================
// aks_acl_test_axil.svh
// Control port under random timing and overlapped transfers
// ============================================================================

  // --------------------------------------------------------------------------
  // Address lists
  // --------------------------------------------------------------------------
  static function logic [REG_ADDR_W-1:0] undefined_address();
    logic [REG_ADDR_W-1:0] holes[10];
    logic [REG_ADDR_W-1:0] registers[$];
    holes = '{
        12'h00C,
        12'h01C,
        12'h034,
        12'h054,
        12'h06C,
        12'h098,
        12'h118,
        12'h12C,
        12'h200,
        12'hFFC
    };
    read_write_registers(registers);
    if ($urandom_range(1)) return holes[$urandom_range(9)];
    return registers[$urandom_range(registers.size()-1)] | 12'($urandom_range(1, 3));
  endfunction

  static function logic [REG_ADDR_W-1:0] any_register();
    logic [REG_ADDR_W-1:0] registers[$];
    logic [REG_ADDR_W-1:0] read_only[$];
    read_write_registers(registers);
    read_only_registers(read_only);
    registers = {registers, read_only, REG_UPDATE_WAIT, REG_COMMAND, REG_INT_STATUS};
    return registers[$urandom_range(registers.size()-1)];
  endfunction

  // Response that the access rules give a write
  static function logic [1:0] write_response(logic [REG_ADDR_W-1:0] address, logic [31:0] data,
                                             logic [3:0] strobe);
    if (strobe != 4'hF || !u_monitor.is_writable(address)) return AXI_SLVERR;
    if (address == REG_UPDATE_WAIT && (data < UPDATE_WAIT_MIN || data > UPDATE_WAIT_MAX)) begin
      return AXI_SLVERR;
    end
    return AXI_OKAY;
  endfunction

  // --------------------------------------------------------------------------
  // Side writer
  // --------------------------------------------------------------------------
  // Writes that touch nothing the command flow depends on, so that they can
  // overlap its accesses in any order. COMMAND is written here only with a
  // partial strobe.
  static bit          axil_side_on;
  static int unsigned axil_side_running;

  static task axil_side_write();
    logic [REG_ADDR_W-1:0] address;
    logic [          31:0] data;
    logic [           3:0] strobe;
    logic [REG_ADDR_W-1:0] read_only[$];
    data   = $urandom();
    strobe = 4'hF;
    case ($urandom_range(5))
      0: begin
        reg_write(REG_INT_ENABLE, data);
        expect_reg(REG_INT_ENABLE, data & 32'h7, "INT_ENABLE");
        return;
      end
      1: begin
        address = REG_INT_STATUS;
        data = 32'($urandom_range(7));
      end
      2: begin
        address = any_register();
        strobe  = 4'($urandom_range(14));
      end
      3: begin
        read_only_registers(read_only);
        address = read_only[$urandom_range(read_only.size()-1)];
      end
      4: address = undefined_address();
      default: begin
        address = REG_UPDATE_WAIT;
        case ($urandom_range(3))
          0: data = 32'h0;
          1: data = 32'(UPDATE_WAIT_MAX + 1 + $urandom_range(30));
          2: data = 32'h40 | 32'($urandom_range(UPDATE_WAIT_MIN, UPDATE_WAIT_MAX));
          default: data = data | 32'h8000_0000;
        endcase
      end
    endcase
    reg_write(address, data, write_response(address, data, strobe), strobe);
  endtask

  static task axil_side_writes();
    axil_side_running++;
    while (axil_side_on) begin
      axil_side_write();
      repeat ($urandom_range(0, 24)) @(posedge clk);
    end
    axil_side_running--;
  endtask

  // --------------------------------------------------------------------------
  // Side reader
  // --------------------------------------------------------------------------
  // Registers that the command flow never writes. A global counter lies
  // between its count two cycles before the call and its count at the
  // answer, because it counts up to two cycles late and is sampled after
  // the AR handshake.
  static function longint unsigned port_count(logic [REG_ADDR_W-1:0] address);
    case (address)
      REG_KEYS_IN: return scoreboard.keys_taken;
      REG_RESULTS_OUT: return scoreboard.results_seen;
      REG_HITS: return scoreboard.hit_count;
      default: return scoreboard.miss_count;
    endcase
  endfunction

  static task axil_side_read();
    logic            [REG_ADDR_W-1:0] address;
    logic            [REG_ADDR_W-1:0] counters [4];
    logic            [REG_ADDR_W-1:0] fixed    [4];
    logic            [          31:0] data;
    logic            [           1:0] resp;
    logic            [           1:0] expected;
    longint unsigned                  low;
    longint unsigned                  high;
    int unsigned                      code;
    counters = '{REG_KEYS_IN, REG_RESULTS_OUT, REG_HITS, REG_MISSES};
    fixed = '{REG_ID, REG_BUILD, REG_SIZE, REG_COMMAND};
    code = $urandom_range(STATUS_CODE_COUNT - 1);
    case ($urandom_range(5))
      0: address = fixed[$urandom_range(3)];
      1: address = undefined_address();
      2: address = REG_STATUS;
      3: address = counters[$urandom_range(3)];
      4: address = REG_STATUS_CODES + 12'(4 * code);
      default: address = REG_INT_STATUS;
    endcase
    low = 0;
    if (address >= REG_KEYS_IN && address <= REG_MISSES) begin
      low = port_count(address) > 2 ? port_count(address) - 2 : 0;
    end
    if (address == REG_STATUS_CODES + 12'(4 * code)) low = scoreboard.code_count[code];

    u_host.read(address, data, resp);
    #1;

    // Response
    expected = u_monitor.is_readable(address) ? AXI_OKAY : AXI_SLVERR;
    if (resp !== expected || (expected == AXI_SLVERR && data !== '0)) begin
      tb_error($sformatf(
               "read of 0x%03h answered %b with 0x%08h, expected %b%s",
               address,
               resp,
               data,
               expected,
               expected == AXI_SLVERR ? " with zero" : ""
               ));
      return;
    end

    // Value
    if (address == REG_STATUS && data[1] !== 1'b1) begin
      tb_error($sformatf("STATUS reads 0x%08h with READY clear after the counter clear", data));
    end
    if (address >= REG_KEYS_IN && address <= REG_MISSES) begin
      high = port_count(address);
      if (data < low || data > high) begin
        tb_error($sformatf("counter 0x%03h reads %0d, expected %0d to %0d", address, data, low, high
                 ));
      end
    end
    if (address == REG_STATUS_CODES + 12'(4 * code) && data < low) begin
      tb_error(
          $sformatf(
          "STATUS_CODE[%0d] reads %0d, but %0d statuses with that code were popped", code, data, low
          ));
    end
  endtask

  static task axil_side_reads();
    axil_side_running++;
    while (axil_side_on) begin
      axil_side_read();
      repeat ($urandom_range(0, 12)) @(posedge clk);
    end
    axil_side_running--;
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  // Random commands, pops and counter reads from one process, with the side
  // writer and reader on the same port and keys flowing
  static task axil_traffic(longint unsigned keys, int unsigned commands, int unsigned window);
    start_random_stream(keys);
    axil_side_on = 1;
    fork
      axil_side_writes();
      axil_side_reads();
    join_none
    for (int command = 0; command < commands; command++) begin
      random_command(window);
      if ($urandom_range(3) != 0) repeat ($urandom_range(0, 60)) @(posedge clk);
    end
    while (random_keys_left > 0) @(posedge clk);
    random_stream_on = 0;
    axil_side_on = 0;
    while (axil_side_running > 0) @(posedge clk);
    pop_all();
    drain_keys();
  endtask

  // --------------------------------------------------------------------------
  // Reset with a B and an R pending
  // --------------------------------------------------------------------------
  static bit         axil_write_back;
  static bit         axil_read_back;
  static logic [1:0] axil_write_resp;
  static logic [1:0] axil_read_resp;

  // Both readies are held low long enough that the reset lands while the
  // block presents B and R. The host counts the abandoned accesses, because
  // their response of 2'bxx reads as a real code in a two-state simulator.
  static task reset_with_pending(logic [REG_ADDR_W-1:0] write_address, logic [31:0] write_data,
                                 logic [REG_ADDR_W-1:0] read_address, bit probe);
    longint unsigned        start;
    int unsigned            writes_abandoned;
    int unsigned            reads_abandoned;
    bit                     pending;
    logic            [31:0] data;
    int unsigned            delay_min;
    int unsigned            delay_max;
    delay_min = u_host.ready_delay_min;
    delay_max = u_host.ready_delay_max;
    writes_abandoned = u_host.write_abandoned;
    reads_abandoned = u_host.read_abandoned;
    u_host.ready_delay_min = 400;
    u_host.ready_delay_max = 400;
    axil_write_back = 0;
    axil_read_back = 0;
    fork
      begin
        u_host.write(write_address, write_data, axil_write_resp);
        axil_write_back = 1;
      end
      begin
        u_host.read(read_address, data, axil_read_resp);
        axil_read_back = 1;
      end
    join_none

    // B and R presented and held back
    start   = cycle;
    pending = 0;
    while (!pending && cycle - start < 200) begin
      @(posedge clk);
      pending = axil_bvalid === 1'b1 && axil_bready === 1'b0 && axil_rvalid === 1'b1 &&
          axil_rready === 1'b0;
    end
    if (!pending) tb_error("B and R not both presented within 200 cycles of their requests");
    repeat ($urandom_range(0, 4)) @(posedge clk);
    tb_note($sformatf(
            "reset with B of 0x%03h and R of 0x%03h pending, %0d keys in flight",
            write_address,
            read_address,
            scoreboard.outstanding()
            ));
    random_stream_on = 0;
    #1 rst_n = 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    #1;
    u_host.ready_delay_min = delay_min;
    u_host.ready_delay_max = delay_max;

    // The abandoned accesses
    if (!axil_write_back || !axil_read_back) begin
      tb_error("the host did not abandon the pending accesses in reset");
    end
    if (u_host.write_abandoned != writes_abandoned + 1 ||
        u_host.read_abandoned != reads_abandoned + 1) begin
      tb_error($sformatf(
               "%0d writes and %0d reads abandoned in the reset, expected one each",
               u_host.write_abandoned - writes_abandoned,
               u_host.read_abandoned - reads_abandoned
               ));
    end

    // Release, with an access in the first cycle after rst_ni rises or a
    // quiet port. Presenting the probe at once needs the model's own timing.
    if (probe) begin
      u_host.random_timing = 0;
      release_with_probe(REG_CTRL, 32'h0, "CTRL");
      u_host.random_timing = 1;
    end else begin
      release_reset();
      repeat (16) begin
        @(posedge clk);
        if (axil_bvalid !== 1'b0 || axil_rvalid !== 1'b0) begin
          tb_error($sformatf(
                   "BVALID %b RVALID %b after reset with no access taken", axil_bvalid, axil_rvalid
                   ));
        end
      end
    end
    expect_reset_values("after a reset with B and R pending");
    wait_ready();
    set_enable(1);
    drain_keys();
  endtask

  // --------------------------------------------------------------------------
  // axil_protocol
  // --------------------------------------------------------------------------
  static task test_axil_protocol();
    int unsigned window;
    logic [31:0] command;
    window = ENTRY_COUNT < 96 ? ENTRY_COUNT / 2 : 48;
    u_host.random_timing = 1;
    start_block();
    set_backpressure(75, 15);
    load_random_rules(window, window);
    axil_traffic(6_000, 120, window);

    // A COMMAND write with its B held, and a read with its R held
    set_update_wait(32);
    start_random_stream(100_000);
    stage_rule(random_rule());
    command = command_word(OPC_WRITE_ENTRY, CMD_INDEX_W'(random_entry(window)));
    reset_with_pending(REG_COMMAND, command, REG_KEYS_IN, 1);
    load_random_rules(window / 2, window);
    axil_traffic(2_000, 40, window);

    // A staging write with its B held, and a CMD_LEVEL read with its R held
    start_random_stream(100_000);
    reset_with_pending(REG_CMD_ACTION, $urandom() | 32'h1, REG_CMD_LEVEL, 0);
    load_random_rules(window, window);
    axil_traffic(4_000, 80, window);

    tb_note($sformatf(
            "cycles with W ahead of AW %0d, AW ahead of W %0d, B held %0d, R held %0d, a write and a read open %0d",
            u_host.data_led_cycles,
            u_host.address_led_cycles,
            u_host.b_held_cycles,
            u_host.r_held_cycles,
            u_host.overlap_cycles
            ));
    tb_note($sformatf(
            "deepest overlap taken by the block: %0d writes, %0d reads",
            u_host.writes_open_max,
            u_host.reads_open_max
            ));
    end_of_test();
  endtask

  // --------------------------------------------------------------------------
  // Posted accesses
  // --------------------------------------------------------------------------
  // Writes are posted on the host and collected later, so that one process
  // keeps several open. The monitor checks every response. The posted copy
  // of the staging registers follows the posted writes, because the
  // monitor's copy follows only the answered ones.
  static int unsigned overlap_open_max = 4;
  static int unsigned overlap_tickets[$];
  static logic [31:0] posted_value[MATCH_WORDS];
  static logic [31:0] posted_mask[MATCH_WORDS];
  static logic [31:0] posted_priority;
  static logic [31:0] posted_action;
  static logic [31:0] posted_range;

  static task post_write(logic [REG_ADDR_W-1:0] address, logic [31:0] data);
    int unsigned ticket;
    logic [1:0] resp;
    while (overlap_tickets.size() >= overlap_open_max) begin
      u_host.write_collect(overlap_tickets.pop_front(), resp);
    end
    u_host.write_post(address, data, ticket);
    overlap_tickets.push_back(ticket);
  endtask

  static task collect_writes();
    logic [1:0] resp;
    while (overlap_tickets.size() > 0) u_host.write_collect(overlap_tickets.pop_front(), resp);
    #1;
  endtask

  static task sync_posted_staging();
    collect_writes();
    posted_value = u_monitor.staged_value;
    posted_mask = u_monitor.staged_mask;
    posted_priority = u_monitor.staged_priority;
    posted_action = u_monitor.staged_action;
    posted_range = u_monitor.staged_range;
  endtask

  static task post_stage(logic [REG_ADDR_W-1:0] address, logic [31:0] data, ref logic [31:0] copy);
    if (data === copy) return;
    post_write(address, data);
    copy = data;
  endtask

  static task post_rule(rule_t rule);
    logic [31:0] value;
    logic [31:0] mask;
    for (int word = 0; word < MATCH_WORDS; word++) begin
      value = 32'(rule.value >> (32 * word));
      mask  = 32'(rule.mask >> (32 * word));
      if (word == MATCH_WORDS - 1) begin
        value[31:16] = '0;
        mask[31:16]  = '0;
      end
      post_stage(REG_CMD_VALUE + 12'(4 * word), value, posted_value[word]);
      post_stage(REG_CMD_MASK + 12'(4 * word), mask, posted_mask[word]);
    end
    post_stage(REG_CMD_PRIORITY, 32'(rule.rule_priority), posted_priority);
    post_stage(REG_CMD_ACTION, rule.action, posted_action);
  endtask

  static task post_command(logic [OPCODE_W-1:0] opcode, int unsigned index, bit clear = 0,
                           bit range_enable = 0, bit range_field = 0);
    post_write(REG_COMMAND, command_word(
               opcode, CMD_INDEX_W'(index), clear, range_enable, range_field));
  endtask

  // A read of each kind of register beside the open writes
  static task read_beside_writes();
    logic [REG_ADDR_W-1:0] staging[$];
    logic [          31:0] data;
    for (int word = 0; word < MATCH_WORDS; word++) begin
      staging.push_back(REG_CMD_VALUE + 12'(4 * word));
      staging.push_back(REG_CMD_MASK + 12'(4 * word));
    end
    staging = {staging, REG_CMD_PRIORITY, REG_CMD_ACTION, REG_CMD_RANGE};
    case ($urandom_range(3))
      0: reg_read(staging[$urandom_range(staging.size()-1)], data);
      1: reg_read(REG_CMD_LEVEL, data);
      2: reg_read(REG_STATUS, data);
      default: reg_read(REG_COMMAND, data);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Directed overlaps
  // --------------------------------------------------------------------------
  static key_bits_t   overlap_flows  [4];
  static int unsigned overlap_entries[4];

  static function void expect_more(longint unsigned at_start, longint unsigned at_end, string what);
    if (at_end == at_start) tb_error($sformatf("no %s on the control port", what));
  endfunction

  // A WRITE_ENTRY and a READ_COUNTERS or CLEAR_ENTRY of another entry, the
  // second taken while the first waits for its B
  static task two_commands();
    longint unsigned count_at_start;
    int unsigned     flow;
    count_at_start = u_monitor.commands_behind_command;
    for (int round = 0; round < 12; round++) begin
      flow = round % 4;
      stage_rule(exact_rule(overlap_flows[flow], 4 + round % 3, 32'hC100_0000 + round));
      post_command(OPC_WRITE_ENTRY, overlap_entries[flow]);
      if (round % 3 == 2) post_command(OPC_CLEAR_ENTRY, overlap_entries[(flow+1)%4]);
      else post_command(OPC_READ_COUNTERS, overlap_entries[(flow+1)%4], round % 2);
      collect_writes();
      if (round % 4 == 3) pop_all();
    end
    pop_all();
    expect_more(count_at_start, u_monitor.commands_behind_command, "COMMAND write behind another");
  endtask

  // Every staging write of a rule posted, then its WRITE_ENTRY, so that the
  // command is taken before the last staging writes are answered. The
  // command must carry their values.
  static task staging_then_command();
    longint unsigned count_at_start;
    int unsigned     flow;
    count_at_start = u_monitor.commands_behind_staging;
    sync_posted_staging();
    for (int round = 0; round < 12; round++) begin
      flow = round % 4;
      post_rule(exact_rule(overlap_flows[flow], 1 + round % 5, 32'hC200_0000 + round));
      post_command(OPC_WRITE_ENTRY, overlap_entries[flow]);
      if (round % 2 == 1) begin
        post_stage(REG_CMD_ACTION, 32'hC2D0_0000 + round, posted_action);
        post_command(OPC_SET_DEFAULT, 0);
      end
      collect_writes();
      pop_all();
      repeat (40) @(posedge clk);
    end
    expect_more(count_at_start, u_monitor.commands_behind_staging,
                "COMMAND write behind a staging write");
  endtask

  // Staging writes taken while the WRITE_ENTRY ahead of them waits for its
  // B. The pushed command keeps its copy.
  static task command_then_staging();
    longint unsigned count_at_start;
    int unsigned     flow;
    count_at_start = u_monitor.staging_behind_command;
    for (int round = 0; round < 12; round++) begin
      flow = round % 4;
      stage_rule(exact_rule(overlap_flows[flow], 2, 32'hC300_0000 + round));
      sync_posted_staging();
      post_command(OPC_WRITE_ENTRY, overlap_entries[flow]);
      post_stage(REG_CMD_ACTION, 32'hBAD0_0000 + round, posted_action);
      post_stage(REG_CMD_PRIORITY, 32'd0, posted_priority);
      post_stage(REG_CMD_VALUE, ~posted_value[0], posted_value[0]);
      collect_writes();
      pop_all();
      repeat (40) @(posedge clk);
    end
    expect_more(count_at_start, u_monitor.staging_behind_command,
                "staging write behind a COMMAND write");
  endtask

  // Reads of the registers being written, and of the levels and the status
  // while COMMAND writes wait for their B
  static task reads_during_writes();
    longint unsigned        count_at_start;
    logic            [31:0] data;
    count_at_start = u_monitor.reads_of_open_writes;
    sync_posted_staging();
    for (int round = 0; round < 16; round++) begin
      post_stage(REG_CMD_ACTION, 32'hC400_0000 + round, posted_action);
      reg_read(REG_CMD_ACTION, data);
      post_write(REG_UPDATE_WAIT, 32'(1 + round % UPDATE_WAIT_MAX));
      reg_read(REG_UPDATE_WAIT, data);
      post_write(REG_INT_ENABLE, 32'(round % 8));
      post_stage(REG_CMD_RANGE, {16'(round * 300 + 900), 16'(round * 300)}, posted_range);
      reg_read(REG_INT_ENABLE, data);
      reg_read(REG_CMD_RANGE, data);
      post_command(OPC_READ_COUNTERS, overlap_entries[round%4]);
      post_command(OPC_WRITE_RANGE, round % RANGE_COUNT, 0, 1, round % 2);
      reg_read(REG_CMD_LEVEL, data);
      reg_read(REG_STATUS, data);
      collect_writes();
      if (round % 4 == 3) pop_all();
    end
    pop_all();
    reg_write(REG_INT_ENABLE, 32'h0);
    expect_more(count_at_start, u_monitor.reads_of_open_writes,
                "read of a register with a write open");
  endtask

  // With the status FIFO full, commands stay in the command FIFO. Three are
  // pushed, then two COMMAND writes overlap: the first fills the FIFO and the
  // second is refused. Then, with the FIFO full, the first of two is refused
  // and a status pop makes room for the second while the first's B is held.
  static task command_refused_behind_command();
    int unsigned        tickets[2];
    logic        [ 1:0] resp   [2];
    logic        [31:0] first;
    logic        [31:0] second;
    bit                 valid;
    collect_writes();
    pop_all();
    for (int command = 0; command < STATUS_FIFO_DEPTH; command++) begin
      read_counters(overlap_entries[command%4], 0, 0);
    end
    wait_status_level(STATUS_FIFO_DEPTH);
    for (int command = 0; command < CMD_FIFO_DEPTH - 1; command++) begin
      read_counters(overlap_entries[command%4], 1, 0);
    end
    repeat (40) @(posedge clk);
    expect_levels(CMD_FIFO_DEPTH - 1, STATUS_FIFO_DEPTH,
                  "three commands behind a full status FIFO");
    first = command_word(OPC_READ_COUNTERS, CMD_INDEX_W'(overlap_entries[0]));
    second = command_word(OPC_CLEAR_ENTRY, CMD_INDEX_W'(overlap_entries[1]));
    u_host.write_post(REG_COMMAND, first, tickets[0]);
    u_host.write_post(REG_COMMAND, second, tickets[1]);
    u_host.write_collect(tickets[0], resp[0]);
    u_host.write_collect(tickets[1], resp[1]);
    #1;
    if (resp[0] !== AXI_OKAY || resp[1] !== AXI_SLVERR) begin
      tb_error($sformatf(
               "two overlapped COMMAND writes with room for one answered %b and %b, expected %b and %b",
               resp[0],
               resp[1],
               AXI_OKAY,
               AXI_SLVERR
               ));
    end
    expect_levels(CMD_FIFO_DEPTH, STATUS_FIFO_DEPTH, "after the overlapped pushes");

    // Refused, then taken behind a pop
    set_update_wait(1);
    u_host.response_delay_min = 30;
    u_host.response_delay_max = 40;
    first = command_word(OPC_READ_COUNTERS, CMD_INDEX_W'(overlap_entries[2]), 1);
    second = command_word(OPC_WRITE_RANGE, 16'd3, 0, 1, 0);
    u_host.write_post(REG_COMMAND, first, tickets[0]);
    u_host.write_post(REG_COMMAND, second, tickets[1]);
    pop_status(valid);
    u_host.write_collect(tickets[0], resp[0]);
    u_host.write_collect(tickets[1], resp[1]);
    #1;
    u_host.response_delay_min = 2;
    u_host.response_delay_max = 6;
    if (resp[0] !== AXI_SLVERR || resp[1] !== AXI_OKAY) begin
      tb_error($sformatf(
               "a COMMAND write into a full FIFO and one behind a pop answered %b and %b, expected %b and %b",
               resp[0],
               resp[1],
               AXI_SLVERR,
               AXI_OKAY
               ));
    end
    pop_all();
  endtask

  // --------------------------------------------------------------------------
  // Random overlaps
  // --------------------------------------------------------------------------
  static task posted_random_command(int unsigned window);
    bit valid;
    case ($urandom_range(99)) inside
      [0 : 39]: begin
        post_rule(random_rule());
        post_command(OPC_WRITE_ENTRY, random_entry(window));
      end
      [40 : 54]:
      post_command(OPC_CLEAR_ENTRY,
                   $urandom_range(4) == 0 ? random_entry(window) : random_valid_entry());
      [55 : 74]:
      post_command(OPC_READ_COUNTERS,
                   $urandom_range(4) == 0 ? random_entry(window) : random_valid_entry(),
                   $urandom_range(1));
      [75 : 84]: begin
        range_cfg_t range;
        range = random_range();
        post_stage(REG_CMD_RANGE, {range.high, range.low}, posted_range);
        post_command(OPC_WRITE_RANGE, $urandom_range(RANGE_COUNT - 1), 0, range.enable,
                     range.field);
      end
      [85 : 89]: begin
        post_stage(REG_CMD_ACTION, $urandom(), posted_action);
        post_command(OPC_SET_DEFAULT, 0);
      end
      default: read_beside_writes();
    endcase
    if ($urandom_range(2) == 0) read_beside_writes();
    if ($urandom_range(2) == 0) pop_status(valid);
    if ($urandom_range(7) == 0) begin
      collect_writes();
      pop_all();
    end
  endtask

  static task posted_traffic(longint unsigned keys, int unsigned commands, int unsigned window);
    start_random_stream(keys);
    axil_side_on = 1;
    fork
      axil_side_writes();
      axil_side_reads();
    join_none
    sync_posted_staging();
    for (int command = 0; command < commands; command++) begin
      posted_random_command(window);
      if ($urandom_range(3) == 0) repeat ($urandom_range(0, 40)) @(posedge clk);
    end
    collect_writes();
    while (random_keys_left > 0) @(posedge clk);
    random_stream_on = 0;
    axil_side_on = 0;
    while (axil_side_running > 0) @(posedge clk);
    pop_all();
    drain_keys();
  endtask

  // --------------------------------------------------------------------------
  // axil_overlap
  // --------------------------------------------------------------------------
  static task test_axil_overlap();
    int unsigned     window;
    longint unsigned counts_at_start[5];
    window = ENTRY_COUNT < 96 ? ENTRY_COUNT / 2 : 48;
    start_block();
    set_backpressure(85, 10);
    for (int flow = 0; flow < 4; flow++) begin
      overlap_flows[flow]   = flow_key(300 + flow);
      overlap_entries[flow] = 8 + 5 * flow;
      write_entry(overlap_entries[flow], exact_rule(overlap_flows[flow], 3, 32'hC000_0000 + flow));
    end
    pop_all();
    start_background('{overlap_flows[0], overlap_flows[1], overlap_flows[2], overlap_flows[3]});

    // Fixed timing, each B and R held two to six cycles
    u_host.overlap = 1;
    u_host.writes_in_flight_max = 3;
    u_host.reads_in_flight_max = 2;
    u_host.response_delay_min = 2;
    u_host.response_delay_max = 6;
    two_commands();
    staging_then_command();
    command_then_staging();
    reads_during_writes();
    command_refused_behind_command();
    stop_background();
    u_host.overlap = 0;
    u_host.response_delay_min = 0;
    u_host.response_delay_max = 3;

    // Random timing, with the side writer and reader
    counts_at_start = '{
        u_monitor.commands_behind_command,
        u_monitor.commands_behind_staging,
        u_monitor.staging_behind_command,
        u_monitor.reads_of_open_writes,
        u_monitor.reads_beside_writes
    };
    u_host.random_timing = 1;
    set_backpressure(75, 15);
    load_random_rules(window, window);
    posted_traffic(8_000, 200, window);
    expect_more(counts_at_start[0], u_monitor.commands_behind_command,
                "COMMAND write behind another under random timing");
    expect_more(counts_at_start[1], u_monitor.commands_behind_staging,
                "COMMAND write behind a staging write under random timing");
    expect_more(counts_at_start[2], u_monitor.staging_behind_command,
                "staging write behind a COMMAND write under random timing");
    expect_more(counts_at_start[3], u_monitor.reads_of_open_writes,
                "read of a register with a write open under random timing");
    expect_more(counts_at_start[4], u_monitor.reads_beside_writes,
                "read beside a write under random timing");

    tb_note($sformatf(
            "COMMAND behind COMMAND %0d, COMMAND behind staging %0d, staging behind COMMAND %0d, reads beside writes %0d, reads of open writes %0d",
            u_monitor.commands_behind_command,
            u_monitor.commands_behind_staging,
            u_monitor.staging_behind_command,
            u_monitor.reads_beside_writes,
            u_monitor.reads_of_open_writes
            ));
    tb_note($sformatf(
            "deepest overlap taken by the block: %0d writes, %0d reads, %0d commands refused",
            u_host.writes_open_max,
            u_host.reads_open_max,
            scoreboard.refused
            ));
    end_of_test();
  endtask
