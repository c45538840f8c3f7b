// ============================================================================
// aks_test_cover.svh
// Directed tests for update-path cover points
// ============================================================================

  // ==========================================================================
  // Groups to visit
  // ==========================================================================
  // Six first-level beats in a row each hold a group pointer. The first four
  // first-level reads of a /16 add return before its first group has been
  // read, so the add holds four beats of groups to visit at once.
  localparam int unsigned VISIT_TEST_BEATS = 6;

  task automatic test_update_visit_full();
    logic            [3:0] vrf;
    int                    groups[$];
    int                    group;
    longint unsigned       beat;
    update_start();
    mem_latency_mode = LATENCY_FIXED;
    mem_latency_min  = 200;
    mem_latency_max  = 200;
    vrf              = update_vrf(6);
    update_region(vrf, ip(10, 9, 0, 0), 16);
    update_traffic_on = 1;

    // One /25 in each beat makes its group
    for (int index = 0; index < VISIT_TEST_BEATS; index++) begin
      update_add(vrf, ip(10, 9, 8 * index + 1, 128), 25);
    end
    u_host.wait_commands();
    update_check_groups("groups in six first-level beats");
    for (int index = 0; index < VISIT_TEST_BEATS; index++) begin
      group = update_group_of(vrf, ip(10, 9, 8 * index + 1, 0));
      if (group < 0) tb_error($sformatf("10.9.%0d.0/24 has no group", 8 * index + 1));
      else groups.push_back(group);
    end
    foreach (groups[index]) begin
      for (int low = 0; low < 256; low += 8) u_update_monitor.watch(update_group_beat(groups[index], 8'(low)));
    end

    // The add updates every beat of every group it finds
    update_add(vrf, ip(10, 9, 0, 0), 16);
    u_host.wait_commands();
    foreach (groups[index]) begin
      for (int low = 0; low < 256; low += 8) begin
        beat = update_group_beat(groups[index], 8'(low));
        if (u_update_monitor.reads_issued_to(beat) == 0) begin
          tb_error($sformatf("the /16 add never read beat %0d of group %0d", low / 8, groups[index]));
        end
        u_update_monitor.unwatch(beat);
      end
    end
    update_check_groups("after the /16 add");
    for (int index = 0; index < VISIT_TEST_BEATS; index++) update_sweep(vrf, ip(10, 9, 8 * index + 1, 0), 3);
    update_drain();

    // The delete takes the /16 out of the same groups
    update_delete(vrf, ip(10, 9, 0, 0), 16);
    u_host.wait_commands();
    update_check_groups("after the /16 delete");
    for (int index = 0; index < VISIT_TEST_BEATS; index++) update_sweep(vrf, ip(10, 9, 8 * index + 1, 0), 3);
    update_finish();
  endtask

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------
  `AKS_TB_TEST(update_visit_full, test_update_visit_full())
