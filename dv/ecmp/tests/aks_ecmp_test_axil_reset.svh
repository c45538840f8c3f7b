// ============================================================================
// aks_ecmp_test_axil_reset.svh
// Control writes split by a reset of the block
// ============================================================================

  // --------------------------------------------------------------------------
  // axil_reset_split: a reset between the AW and W handshakes of a write
  // --------------------------------------------------------------------------
  // The host is not reset with the block. It offers one half of a write, the
  // reset comes, and it holds the other half until its handshake. A write
  // with one half taken before the reset is abandoned: it is performed whole
  // or not at all, and gets no B. Every write after it must be performed
  // with its own address and data, which the readbacks, a hash setting and a
  // group written through the staging registers check.
  static int unsigned split_cases;
  static int unsigned split_abandoned;
  static int unsigned split_whole;

  static task split_case(bit data_first, int unsigned length, int unsigned gap, int unsigned delay);
    address_t           held_address;
    logic        [31:0] held_value;
    logic        [31:0] held_defined;
    address_t           addresses    [$];
    logic        [31:0] values       [$];
    logic        [31:0] previous;
    logic        [31:0] value;
    logic        [31:0] defined;
    logic        [31:0] data;
    logic        [ 1:0] resp;
    bit                 abandoned;
    logic        [23:0] next_hops    [$];
    int unsigned        weights      [$];
    int unsigned        group;
    bit                 created;
    int                 seq;

    held_address = data_first ? REG_CMD_BUCKET : REG_CMD_HASH_SEED;
    held_value = 32'hAAAA_0000 | 32'(split_cases);
    held_defined = u_monitor.defined_bits(held_address);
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
        layout.clear();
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
      if (data === (held_value & held_defined)) begin
        split_whole++;
      end else if (data !== 32'h0) begin
        tb_error($sformatf(
                 "%s first, reset of %0d cycles %0d edges after it: abandoned write of 0x%08h to 0x%03h left 0x%08h, expected 0x%08h or the reset value 0x0",
                 data_first ? "W" : "AW",
                 length,
                 gap,
                 held_value,
                 held_address,
                 data,
                 held_value & held_defined
                 ));
      end
    end else begin
      if (resp !== AXI_OKAY) begin
        tb_error($sformatf("write of 0x%08h to 0x%03h held across the reset answered %b", held_value,
                           held_address, resp));
      end
      if (data !== (held_value & held_defined)) begin
        tb_error($sformatf(
                 "write of 0x%08h to 0x%03h held across the reset left 0x%08h", held_value,
                 held_address, data));
      end
    end

    // Ordinary writes, each value unlike the data written before it
    addresses = '{
        REG_CMD_HASH_SEED,
        REG_CMD_BUCKET,
        REG_CMD_GROUP_BASE,
        REG_CMD_GROUP_SIZE,
        REG_CMD_CLEAR_MASK0,
        REG_CMD_CLEAR_MASK1,
        REG_CMD_HASH_FIELDS,
        REG_INT_ENABLE,
        REG_UPDATE_WAIT
    };
    previous = held_value;
    foreach (addresses[index]) begin
      if (addresses[index] == REG_UPDATE_WAIT) begin
        do value = 32'($urandom_range(UPDATE_WAIT_MIN, UPDATE_WAIT_MAX));
        while (value == previous || value == UPDATE_WAIT_RESET);
      end else begin
        defined = u_monitor.defined_bits(addresses[index]);
        do value = $urandom(); while (((value ^ previous) & defined) == 0 || (value & defined) == 0);
      end
      reg_write(addresses[index], value);
      values.push_back(value);
      previous = value;
    end
    foreach (addresses[index]) begin
      expect_reg(addresses[index], values[index] & u_monitor.defined_bits(addresses[index]),
                 $sformatf("register 0x%03h after a %s-first split write and %0d ordinary writes",
                           addresses[index], data_first ? "W" : "AW", addresses.size()));
    end

    // A hash setting and a group through the staging registers, then requests
    set_enable(1);
    set_hash($urandom(), 5'($urandom_range(1, 31)), seq);
    random_members(3, next_hops, weights);
    group = $urandom_range(GROUP_LIMIT - 1);
    create_group(group, next_hops, weights, $urandom_range(8, 40), created);
    if (!created) tb_error($sformatf("no region for group %0d after the reset", group));
    repeat (12) send(random_flow(), group);
    drain_requests();
    pop_all();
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
        foreach (gaps[index]) split_case(order == 1, length, gaps[index], index == 0 ? 0 : length + 1);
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
    end_of_test();
  endtask
