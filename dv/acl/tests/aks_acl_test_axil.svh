// ============================================================================
// aks_acl_test_axil.svh
// Control port under random channel timing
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
