// ============================================================================
// aks_acl_test_axil_reset.svh
// Control writes split by a reset of the block
// ============================================================================

  // --------------------------------------------------------------------------
  // axil_reset_split: a reset between the AW and W handshakes of a write
  // --------------------------------------------------------------------------
  // The host is not reset with the block. It offers one half of a write, the
  // reset comes, and it holds the other half until its handshake. A write
  // with one half taken before the reset is abandoned: it is performed whole
  // or not at all, and gets no B. Every write after it must be performed
  // with its own address and data, which the readbacks and a rule written
  // through the staging registers check.
  static int unsigned split_cases;
  static int unsigned split_abandoned;
  static int unsigned split_whole;

  // Bits that a read of the register returns
  static function logic [31:0] split_defined(logic [REG_ADDR_W-1:0] address);
    case (address)
      REG_CTRL: return 32'h0000_0001;
      REG_CMD_PRIORITY: return 32'h0000_FFFF;
      REG_INT_ENABLE: return 32'h0000_0007;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  static task split_case(bit data_first, int unsigned length, int unsigned gap, int unsigned delay);
    logic [REG_ADDR_W-1:0] held_address;
    logic [          31:0] held_value;
    logic [REG_ADDR_W-1:0] addresses      [$];
    logic [          31:0] values         [$];
    logic [          31:0] previous;
    logic [          31:0] value;
    logic [          31:0] data;
    logic [           1:0] resp;
    bit                    abandoned;
    key_bits_t             flow;
    key_bits_t             other;
    logic [  ACTION_W-1:0] action;
    int unsigned           entry;

    held_address = data_first ? REG_CMD_RANGE : REG_CMD_ACTION;
    held_value = 32'hAAAA_0000 | 32'(split_cases);
    split_cases++;

    // Split write, reset between its handshakes
    @(posedge clk);
    #1;
    fork
      u_host.write_apart(held_address, held_value, data_first, gap + delay, resp, abandoned);
      begin
        repeat (gap) @(posedge clk);
        #1 rst_n = 1'b0;
        repeat (length) @(posedge clk);
        #1 rst_n = 1'b1;
        if (u_host.apart_address_taken != u_host.apart_data_taken) begin
          u_monitor.abandon_write(u_host.apart_data_taken, held_address, held_value);
        end
      end
    join
    #1;
    wait_ready();

    // The abandoned register holds its reset value or the whole write
    reg_read(held_address, data);
    if (abandoned) begin
      split_abandoned++;
      if (data === held_value) split_whole++;
      else if (data !== 32'h0) begin
        tb_error($sformatf(
                 "%s first, reset of %0d cycles %0d edges after it: abandoned write of 0x%08h to 0x%03h left 0x%08h, expected 0x%08h or the reset value 0x0",
                 data_first ? "W" : "AW",
                 length,
                 gap,
                 held_value,
                 held_address,
                 data,
                 held_value
                 ));
      end
    end else begin
      if (resp !== AXI_OKAY) begin
        tb_error($sformatf("write of 0x%08h to 0x%03h held across the reset answered %b", held_value,
                           held_address, resp));
      end
      if (data !== held_value) begin
        tb_error($sformatf(
                 "write of 0x%08h to 0x%03h held across the reset left 0x%08h", held_value,
                 held_address, data));
      end
    end

    // Ordinary writes, each value unlike the data written before it
    addresses = '{
        REG_CMD_ACTION,
        REG_CMD_RANGE,
        REG_CMD_VALUE,
        REG_CMD_MASK + 12'h8,
        REG_CMD_PRIORITY,
        REG_INT_ENABLE,
        REG_UPDATE_WAIT
    };
    previous = held_value;
    foreach (addresses[index]) begin
      if (addresses[index] == REG_UPDATE_WAIT) begin
        do value = 32'($urandom_range(UPDATE_WAIT_MIN, UPDATE_WAIT_MAX));
        while (value == previous || value == UPDATE_WAIT_RESET);
      end else begin
        do value = $urandom();
        while (((value ^ previous) & split_defined(addresses[index])) == 0 ||
               (value & split_defined(addresses[index])) == 0);
      end
      reg_write(addresses[index], value);
      values.push_back(value);
      previous = value;
    end
    foreach (addresses[index]) begin
      expect_reg(addresses[index], values[index] & split_defined(addresses[index]), $sformatf(
                 "register 0x%03h after a %s-first split write and %0d ordinary writes",
                 addresses[index], data_first ? "W" : "AW", addresses.size()));
    end

    // A rule and the default action through the staging registers
    set_enable(1);
    flow = flow_key(300 + split_cases);
    other = flow_key(600 + split_cases);
    entry = (7 * split_cases) % ENTRY_COUNT;
    action = ACTION_W'($urandom());
    write_entry(entry, exact_rule(flow, $urandom_range(1, 100), action));
    set_default(~action);
    pop_all();
    send_keys(flow, 3);
    send_keys(other, 2);
    drain_keys();
  endtask

  static task test_axil_reset_split();
    int unsigned gaps[2];
    start_block();
    set_full_rate();
    split_cases = 0;
    split_abandoned = 0;
    split_whole = 0;
    for (int order = 0; order < 2; order++) begin
      for (int unsigned length = 2; length <= 6; length++) begin
        gaps = '{2, 3 + length % 3};
        foreach (gaps[index]) begin
          split_case(order == 1, length, gaps[index], index == 0 ? 0 : length + 1);
        end
      end
    end
    tb_note($sformatf(
            "%0d split writes, %0d with one half taken before the reset (%0d of them performed whole), %0d B responses checked",
            split_cases,
            split_abandoned,
            split_whole,
            u_host.responses_checked
            ));
    if (u_host.responses_checked == 0) tb_error("the response check saw no B");
    if (scoreboard.hit_count == 0 || scoreboard.miss_count == 0) begin
      tb_error("no key hit a rule, or none missed");
    end
    end_of_test(0);
  endtask
