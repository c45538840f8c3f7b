// ============================================================================
// aks_test_snapshot.svh
// Group-count snapshot tests of the top-level testbench
// ============================================================================

  // --------------------------------------------------------------------------
  // Snapshot state
  // --------------------------------------------------------------------------
  localparam int unsigned QUARANTINE_ENTRIES = 64;
  localparam int unsigned SNAPSHOT_GAP_MAX = 24;
  localparam int unsigned SNAPSHOT_READ_DELAY_MAX = 150;

  bit              snapshot_watch_on;
  bit              snapshot_watch_done;
  longint unsigned snapshot_count;
  longint unsigned snapshot_changes;
  longint unsigned snapshot_quarantine_seen;
  longint unsigned snapshot_rereads;
  int unsigned     snapshot_allocated_max;

  // GROUPS_FREE reads accepted since the last reset
  int unsigned     free_reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reads <= 0;
    end else if (axil_arvalid && axil_arready && axil_araddr == REG_GROUPS_FREE) begin
      free_reads <= free_reads + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Snapshot reads
  // --------------------------------------------------------------------------
  // The captured counts are read after random delays and read twice, so live
  // counts have time to move between the capture and each read
  task automatic snapshot_watch();
    logic [31:0] free;
    logic [31:0] allocated;
    logic [31:0] quarantined;
    logic [31:0] again;
    logic [31:0] last[3];
    last = '{32'h0, 32'h0, 32'h0};
    while (snapshot_watch_on) begin
      while (aks_tb_host_api::snapshot_busy) @(posedge clk);
      aks_tb_host_api::snapshot_busy = 1;
      u_host.read_ok(REG_GROUPS_FREE, free);
      update_run($urandom_range(0, SNAPSHOT_READ_DELAY_MAX));
      u_host.read_ok(REG_GROUPS_ALLOCATED, allocated);
      update_run($urandom_range(0, SNAPSHOT_READ_DELAY_MAX));
      u_host.read_ok(REG_GROUPS_QUARANTINED, quarantined);
      if ($urandom_range(3) == 0) begin
        update_run($urandom_range(0, SNAPSHOT_READ_DELAY_MAX));
        u_host.read_ok(REG_GROUPS_ALLOCATED, again);
        if (again != allocated) begin
          tb_error($sformatf("GROUPS_ALLOCATED read %0d, then %0d with no GROUPS_FREE read between", allocated,
                             again));
        end
        u_host.read_ok(REG_GROUPS_QUARANTINED, again);
        if (again != quarantined) begin
          tb_error($sformatf("GROUPS_QUARANTINED read %0d, then %0d with no GROUPS_FREE read between",
                             quarantined, again));
        end
        snapshot_rereads++;
      end
      aks_tb_host_api::snapshot_busy = 0;

      snapshot_count++;
      if (free + allocated + quarantined != GROUPS) begin
        tb_error($sformatf("snapshot %0d: free %0d + allocated %0d + quarantined %0d != GROUP_COUNT %0d",
                           snapshot_count, free, allocated, quarantined, GROUPS));
      end
      if (quarantined > QUARANTINE_ENTRIES) begin
        tb_error($sformatf("snapshot %0d: %0d groups quarantined, more than the %0d quarantine entries",
                           snapshot_count, quarantined, QUARANTINE_ENTRIES));
      end
      if ({free, allocated, quarantined} != {last[0], last[1], last[2]}) snapshot_changes++;
      if (quarantined != 0) snapshot_quarantine_seen++;
      if (allocated > snapshot_allocated_max) snapshot_allocated_max = allocated;
      last = '{free, allocated, quarantined};
      update_run($urandom_range(2, SNAPSHOT_GAP_MAX));
    end
    snapshot_watch_done = 1;
  endtask

  // Reads of the two captured counts alone, with no GROUPS_FREE read
  task automatic snapshot_expect_held(string where, int unsigned allocated, int unsigned quarantined);
    logic [31:0] data;
    update_read(REG_GROUPS_ALLOCATED, data);
    if (data != allocated) tb_error($sformatf("%s: GROUPS_ALLOCATED reads %0d, captured %0d", where, data, allocated));
    update_read(REG_GROUPS_QUARANTINED, data);
    if (data != quarantined) begin
      tb_error($sformatf("%s: GROUPS_QUARANTINED reads %0d, captured %0d", where, data, quarantined));
    end
  endtask

  // ==========================================================================
  // Snapshots under a random update load
  // ==========================================================================
  // Long adds make groups and deletes collapse them while lookups run, and
  // every snapshot must sum to GROUP_COUNT. At each idle point the allocated
  // count must match the route sets.
  task automatic test_update_group_snapshot(int unsigned command_count);
    logic [3:0] vrfs[$];
    update_start();
    vrfs.push_back(update_vrf(0));
    if (VRFS > 1) vrfs.push_back(update_vrf(9));
    foreach (vrfs[index]) begin
      update_region(vrfs[index], ip(10, 0, 0, 0), 14, 4);
      update_region(vrfs[index], ip(10, 0, 0, 0), 8);
    end
    update_traffic_on = 1;
    snapshot_count = 0;
    snapshot_changes = 0;
    snapshot_quarantine_seen = 0;
    snapshot_rereads = 0;
    snapshot_allocated_max = 0;
    snapshot_watch_done = 0;
    snapshot_watch_on = 1;
    fork
      snapshot_watch();
    join_none

    for (int index = 0; index < command_count; index++) begin
      if (model.outstanding() >= 12) begin
        while (model.outstanding() >= 6) @(posedge clk);
      end
      update_random_command(vrfs[$urandom_range(vrfs.size()-1)], ip(10, 0, 0, 0), 14);
      if ($urandom_range(3) == 0) update_run($urandom_range(0, 200));
      if (index % 250 == 249) begin
        u_host.wait_commands();
        update_check_groups($sformatf("idle after %0d commands", index + 1));
      end
    end
    u_host.wait_commands();
    update_run(2_000);
    snapshot_watch_on = 0;
    while (!snapshot_watch_done) @(posedge clk);
    update_traffic_on = 0;
    drain();
    update_check_groups("after the commands");

    $display("FIGURE group_snapshot snapshots=%0d changed=%0d with_quarantine=%0d reread=%0d allocated_max=%0d",
             snapshot_count, snapshot_changes, snapshot_quarantine_seen, snapshot_rereads, snapshot_allocated_max);
    if (snapshot_count < 500) tb_error($sformatf("only %0d snapshots were taken", snapshot_count));
    if (snapshot_changes < 100) tb_error($sformatf("only %0d snapshots differed from the one before", snapshot_changes));
    if (snapshot_quarantine_seen == 0) tb_error("no snapshot caught a group in quarantine");
    update_finish();
  endtask

  // ==========================================================================
  // Captured counts held between snapshots
  // ==========================================================================
  // GROUPS_ALLOCATED and GROUPS_QUARANTINED read 0 after reset until the
  // first GROUPS_FREE read, and later keep the values of the latest one while
  // groups are created, collapsed and freed
  task automatic test_group_snapshot_hold();
    logic        [ 3:0] vrf;
    logic        [ 1:0] resp;
    logic        [31:0] data;
    int unsigned        reads_before;
    update_start();
    update_count_watch_on = 0;
    while (update_count_busy) @(posedge clk);
    if (free_reads != 0) tb_error($sformatf("%0d GROUPS_FREE reads before the first check", free_reads));
    snapshot_expect_held("after reset", 0, 0);

    // Six groups under a /16, then one collapsed while every sink is held
    vrf = update_vrf(6);
    update_add(vrf, ip(10, 4, 0, 0), 16);
    for (int index = 0; index < 6; index++) update_add(vrf, ip(10, 4, index, 128), 25 + index);
    u_host.wait_commands();
    snapshot_expect_held("six groups made, no GROUPS_FREE read yet", 0, 0);
    update_region(vrf, ip(10, 4, 0, 0), 21, 4);
    update_region(vrf, ip(10, 0, 0, 0), 12);
    update_traffic_on = 1;
    update_run(1_000);
    for (int stream = 0; stream < STREAMS; stream++) sink_hold[stream] = 1;
    update_run(600);
    update_delete(vrf, ip(10, 4, 0, 128), 25);
    u_host.wait_commands();
    update_expect_groups("one group collapsed with lookups held", GROUPS - 6, 5, 1);

    // Live counts move while the captured ones stay
    reads_before = free_reads;
    update_add(vrf, ip(10, 4, 8, 64), 26);
    update_add(vrf, ip(10, 4, 9, 64), 27);
    u_host.wait_commands();
    snapshot_expect_held("after two groups were made", 5, 1);
    update_delete(vrf, ip(10, 4, 1, 128), 26);
    u_host.wait_commands();
    if (update_code_of(update_last_index()) != ST_OK) tb_error("collapsing delete did not end with OK");
    snapshot_expect_held("after a second collapse", 5, 1);

    // Neither a refused write of GROUPS_FREE nor a read of GROUPS_LOST captures
    u_host.write(REG_GROUPS_FREE, 32'h0, resp);
    if (resp !== AXI_RESP_SLVERR) tb_error($sformatf("write to GROUPS_FREE answered %b", resp));
    update_read(REG_GROUPS_LOST, data);
    if (data != 0) tb_error($sformatf("GROUPS_LOST reads %0d", data));
    snapshot_expect_held("after a GROUPS_FREE write and a GROUPS_LOST read", 5, 1);

    for (int stream = 0; stream < STREAMS; stream++) sink_hold[stream] = 0;
    update_drain();
    update_run(2_000);
    snapshot_expect_held("after the held lookups retired", 5, 1);
    if (free_reads != reads_before) tb_error("GROUPS_FREE was read while the captured counts were checked");
    update_check_groups("first snapshot after the hold");
    snapshot_expect_held("after the new snapshot", 6, 0);

    // A reset clears the captured counts
    update_traffic_on = 0;
    update_poll_on = 0;
    while (update_count_busy || u_host.read_busy || u_host.write_busy) @(posedge clk);
    assert_reset();
    update_run($urandom_range(1, 20));
    mem_store.clear();
    model.clear();
    update_allowed.delete();
    update_pop_order.delete();
    update_pop_position.delete();
    update_code.delete();
    #1 rst_n = 1'b1;
    snapshot_expect_held("during the sweep after reset", 0, 0);
    u_host.wait_alloc_ready();
    snapshot_expect_held("after the sweep, before any GROUPS_FREE read", 0, 0);
    if (free_reads != 0) tb_error($sformatf("%0d GROUPS_FREE reads counted after the reset", free_reads));
    update_expect_groups("first snapshot after reset", GROUPS, 0, 0);

    // Groups again, so the end checks see a live table
    configure();
    update_poll_on = 1;
    set_enable(1);
    update_add(vrf, ip(10, 4, 3, 0), 28);
    u_host.wait_commands();
    update_expect_groups("one group after reset", GROUPS - 1, 1, 0);
    update_count_watch_on = 1;
    update_traffic_on = 1;
    update_run(2_000);
    update_finish();
  endtask

  `AKS_TB_TEST(update_group_snapshot, test_update_group_snapshot(1_000))
  `AKS_TB_TEST(group_snapshot_hold, test_group_snapshot_hold())
