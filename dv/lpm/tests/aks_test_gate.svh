// ============================================================================
// aks_test_gate.svh
// Reset test for gate netlists started from X
// ============================================================================

  // --------------------------------------------------------------------------
  // Control outputs known after reset
  // --------------------------------------------------------------------------
  // The check of known outputs runs from the first edge after rst_n rises,
  // through configuration and a short run of lookups
  task automatic test_reset_known();
    known_check = 1;
    start_static(100, 20, 0);
    if (known_edges == 0) tb_error("no edge after reset was checked for known outputs");
    set_enable(1);
    for (int stream = 0; stream < STREAMS; stream++) queue_random_keys(stream, 500, 30, 10);
    end_checks();
    tb_note($sformatf("control outputs checked at %0d edges after reset", known_edges));
  endtask

  `AKS_TB_TEST(reset_known, test_reset_known())
