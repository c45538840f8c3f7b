// ============================================================================
// aks_acl_test_cover.svh
// Resets that cut the counter clear short
// ============================================================================

  // --------------------------------------------------------------------------
  // reset_in_clear: resets inside the counter clear, with keys and a command
  // waiting
  // --------------------------------------------------------------------------
  static task test_reset_in_clear();
    key_bits_t              keys    [$];
    int unsigned            entries [2];
    int unsigned            cuts    [3];
    int unsigned            version;
    longint unsigned        packets;
    longint unsigned        bytes;
    logic            [31:0] data;
    set_full_rate();
    u_host.response_delay_max = 0;
    keys = '{flow_key(141), flow_key(142)};
    entries = '{BANK_SIZE + 3, ENTRY_COUNT - 2};

    // The row of the second entry lies past every cut, so only a sweep that
    // runs to the end can clear it
    cuts = '{6, ENTRY_COUNT / 2, ENTRY_COUNT - 8};
    start_block();

    foreach (cuts[round]) begin
      foreach (entries[index]) begin
        write_entry(entries[index], exact_rule(keys[index], 7, 32'hE100_0000 + 16 * round + index));
      end
      settle_and_send(keys, 12 + round);

      // Keys offered through the next reset and the clear behind it
      repeat (24) begin
        feed.push_key(keys[0], random_length());
        feed.push_key(keys[1], random_length());
      end
      apply_reset(2);
      @(posedge clk);
      #1;

      // A command waits in the clear, and STATUS shows the block not ready
      if (cuts[round] > 24) begin
        read_counters(entries[1], 1, 0);
        reg_read(REG_STATUS, data);
        if (data[1] !== 1'b0) begin
          tb_error($sformatf("STATUS reads 0x%08h inside the counter clear", data));
        end
      end
      while (cycle < release_cycle + RESET_RELEASE_EDGES + cuts[round]) @(posedge clk);
      if (cycle + 1 >= release_cycle + RESET_RELEASE_EDGES + ENTRY_COUNT) begin
        tb_error("the reset came after the counter clear, so the test is void");
      end
      tb_note($sformatf("reset %0d cycles after the release of rst_ni", cycle - release_cycle));
      reset_with_probe(1);
      expect_reset_values("after a reset in the counter clear");
      wait_ready();
      set_enable(1);
      drain_keys();

      // Counts from before the reset must be gone from both rows
      foreach (entries[index]) begin
        read_counters(entries[index], index == 0);
        version = last_version;
        pop_all();
        packets = scoreboard.payload_packets(version);
        bytes   = scoreboard.payload_bytes(version);
        if (packets != 0 || bytes != 0) begin
          tb_error($sformatf(
                   "entry %0d counts %0d packets and %0d bytes after a reset in the counter clear",
                   entries[index],
                   packets,
                   bytes
                   ));
        end
      end
    end

    settle_and_send(keys, 10);
    end_of_test();
  endtask
