// ============================================================================
// aks_acl_test_gate.svh
// Reset test for gate netlists started from X
// ============================================================================

  // --------------------------------------------------------------------------
  // reset_known: reset from X, then a few keys against the model
  // --------------------------------------------------------------------------
  // The testbench checks every valid, ready and irq_o output at each edge
  // after the internal reset ends. The test fails if no edge was checked, and
  // then expects the block to classify and count as the model does.
  static task test_reset_known();
    key_bits_t   keys          [$];
    int unsigned entries       [$];
    key_bits_t   udp_value;
    key_bits_t   udp_mask;
    int unsigned first_version;

    start_block();
    if (known_edges == 0) tb_error("no edge after reset was checked for known outputs");

    // Two exact rules, a UDP rule at low priority and a new default
    for (int flow = 0; flow < 4; flow++) keys.push_back(flow_key(150 + flow));
    keys.push_back(make_key(32'h0A02_0001, 32'hC0A8_2001, 16'd5000, 16'd53, 8'd17));
    keys.push_back(make_key(32'h0A02_0002, 32'hC0A8_2002, 16'd5001, 16'd123, 8'd17));
    udp_value = make_key('0, '0, '0, '0, 8'd17, 8'd0);
    udp_mask  = make_key('0, '0, '0, '0, 8'hFF, 8'd0);
    entries   = '{3, ENTRY_COUNT / 2 + 1, ENTRY_COUNT - 1};

    set_backpressure(80, 10);
    write_entry(entries[0], exact_rule(keys[0], 4, 32'hA100_0003));
    write_entry(entries[1], exact_rule(keys[1], 2, 32'hA200_0000 + entries[1]));
    write_entry(entries[2], masked_rule(
                match_bits_t'(udp_value), match_bits_t'(udp_mask), 900, 32'hA3FF_0000));
    set_default(32'hA0DE_FA17);
    settle_and_send(keys, 4);

    // Random keys miss, or hit the UDP rule
    repeat (20) feed.push_key(random_key(), random_length());
    drain_keys();

    // Counters of the written entries
    first_version = scoreboard.accepted() + 1;
    foreach (entries[index]) read_counters(entries[index], 1);
    pop_all();
    foreach (entries[index]) scoreboard.check_entry_counters(entries[index], first_version);
    if (scoreboard.hit_count == 0) tb_error("no key hit a rule after the reset from X");

    end_of_test(0);
    tb_note($sformatf("control outputs known at %0d edges after reset", known_edges));
  endtask
