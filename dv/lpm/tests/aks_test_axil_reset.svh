// ============================================================================
// aks_test_axil_reset.svh
// Control writes split by a reset of the block
// ============================================================================

  // ==========================================================================
  // A reset between the AW and W handshakes of a write
  // ==========================================================================
  // The host is not reset with the block. It offers one half of a write, the
  // reset comes, and it holds the other half until its handshake. A write
  // with one half taken before the reset is abandoned: it is performed whole
  // or not at all, and gets no B. Every write after it must be performed
  // with its own address and data, which the readbacks and a route pushed
  // through the staging registers check.
  int unsigned split_cases;
  int unsigned split_abandoned;
  int unsigned split_whole;

  // Bits that a read of the register returns
  function automatic logic [31:0] split_defined(logic [11:0] address);
    case (address)
      REG_CMD_CTRL: return 32'h3F3F_0F01;
      REG_CMD_NEXT_HOP, REG_CMD_COVER_NEXT_HOP: return 32'h00FF_FFFF;
      REG_INT_ENABLE: return 32'h0000_0007;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  task automatic split_case(bit data_first, int unsigned length, int unsigned gap, int unsigned delay);
    logic   [11:0] held_address;
    logic   [31:0] held_value;
    logic   [11:0] addresses    [$];
    logic   [31:0] values       [$];
    logic   [31:0] previous;
    logic   [31:0] value;
    logic   [31:0] data;
    logic   [ 1:0] resp;
    bit            abandoned;
    logic   [ 3:0] vrf;
    route_t        route;
    logic   [31:0] dest;

    held_address = data_first ? REG_CMD_NEXT_HOP : REG_CMD_PREFIX;
    held_value = 32'hAAAA_0000 | 32'(split_cases);
    split_cases++;

    // Nothing else on the control port
    update_poll_on = 0;
    update_count_watch_on = 0;
    while (update_count_busy || update_requests.size() > 0 || u_host.read_busy || u_host.write_busy) begin
      @(posedge clk);
    end

    // Split write, reset between its handshakes
    @(posedge clk);
    #1;
    fork
      u_host.u_bfm.write_apart(held_address, held_value, data_first, gap + delay, resp, abandoned);
      begin
        repeat (gap) @(posedge clk);
        #1 rst_n = 1'b0;
        scoreboard.flush();
        scoreboard.clear_counts();
        reset_measurements();
        repeat (length) @(posedge clk);
        mem_store.clear();
        model.clear();
        update_allowed.delete();
        update_pop_order.delete();
        update_pop_position.delete();
        update_code.delete();
        #1 rst_n = 1'b1;
      end
    join
    u_host.wait_alloc_ready();

    // The abandoned register holds its reset value or the whole write
    u_host.read_ok(held_address, data);
    if (abandoned) begin
      split_abandoned++;
      if (data === (held_value & split_defined(held_address))) begin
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
                 held_value & split_defined(held_address)
                 ));
      end
    end else begin
      if (resp !== AXI_RESP_OKAY) begin
        tb_error($sformatf("write of 0x%08h to 0x%03h held across the reset got %b", held_value, held_address, resp));
      end
      if (data !== (held_value & split_defined(held_address))) begin
        tb_error($sformatf("write of 0x%08h to 0x%03h held across the reset left 0x%08h", held_value, held_address,
                           data));
      end
    end

    // Ordinary writes, each value unlike the data written before it
    addresses = '{REG_CMD_PREFIX, REG_CMD_NEXT_HOP, REG_CMD_CTRL, REG_CMD_COVER_NEXT_HOP, REG_INT_ENABLE};
    previous  = held_value;
    foreach (addresses[index]) begin
      do value = $urandom();
      while (((value ^ previous) & split_defined(addresses[index])) == 0 ||
             (value & split_defined(addresses[index])) == 0);
      u_host.write_ok(addresses[index], value);
      values.push_back(value);
      previous = value;
    end
    foreach (addresses[index]) begin
      u_host.expect_register(addresses[index], values[index] & split_defined(addresses[index]),
                             $sformatf("register 0x%03h after a %s-first split write and %0d ordinary writes",
                                       addresses[index], data_first ? "W" : "AW", addresses.size()));
    end

    // A route pushed through the staging registers, then looked up
    configure();
    set_enable(1);
    update_poll_on = 1;
    update_count_watch_on = 1;
    vrf = update_vrf(3 + split_cases);
    route = make_route(vrf, random_address(), split_cases % 2 == 1 ? 28 : 18);
    update_add(route.vrf, route.prefix, route.length, route.next_hop);
    u_host.wait_commands();
    for (int key = 0; key < 6; key++) begin
      dest = key < 4 ? route.prefix | ($urandom() & ~prefix_mask(route.length)) : random_address();
      update_send(key % STREAMS, vrf, dest);
    end
    drain();
  endtask

  task automatic test_axil_reset_split();
    int unsigned gaps[2];
    update_start();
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
            u_host.u_bfm.responses_checked
            ));
    if (u_host.u_bfm.responses_checked == 0) tb_error("the response check saw no B");

    // End checks since the last reset
    u_host.wait_commands();
    drain();
    update_check_groups("end of test");
    check_counters();
    for (int code = 0; code < 5; code++) begin
      update_expect_register(REG_CMD_DONE + 12'(4 * code), model.status_count[code], $sformatf("CMD_DONE[%0d]", code));
    end
    if (scoreboard.checked[0] == 0) tb_error("no result was checked");
  endtask
