// ============================================================================
// aks_fv_tb.sv
// Random-stimulus run of the proof wrappers' assertions
// ============================================================================

module aks_fv_tb;

  import aks_lpm_pkg::*;

  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned RESET_PER_MILLION = 300;
  localparam int unsigned ID_COUNT = 8;
  localparam int unsigned ID_W = $clog2(ID_COUNT);
  localparam int unsigned EPOCH_STREAMS = 2;
  localparam int unsigned EPOCH_DEPTH = 4;
  localparam int unsigned PHASE_CYCLES = 300;

  // --------------------------------------------------------------------------
  // Clock, reset and stimulus phase
  // --------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  bit          fill_phase;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // --------------------------------------------------------------------------
  // FIFO at DEPTH 4 and 3
  // --------------------------------------------------------------------------
  logic [1:0] fifo_push_valid;
  logic [1:0] fifo_pop_ready;
  logic [1:0] fifo_push_ready;
  logic [1:0] fifo_pop_valid;

  aks_fv_fifo #(
      .DEPTH(4)
  ) u_fifo_d4 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_valid_i(fifo_push_valid[0]),
      .pop_ready_i (fifo_pop_ready[0]),
      .push_ready_o(fifo_push_ready[0]),
      .pop_valid_o (fifo_pop_valid[0])
  );

  aks_fv_fifo #(
      .DEPTH(3)
  ) u_fifo_d3 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_valid_i(fifo_push_valid[1]),
      .pop_ready_i (fifo_pop_ready[1]),
      .push_ready_o(fifo_push_ready[1]),
      .pop_valid_o (fifo_pop_valid[1])
  );

  // --------------------------------------------------------------------------
  // Register slice
  // --------------------------------------------------------------------------
  logic slice_accept;
  logic slice_in_valid;
  logic slice_out_ready;
  logic slice_in_ready;
  logic slice_out_valid;

  aks_fv_reg_slice u_slice (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .accept_i   (slice_accept),
      .in_valid_i (slice_in_valid),
      .out_ready_i(slice_out_ready),
      .in_ready_o (slice_in_ready),
      .out_valid_o(slice_out_valid)
  );

  // --------------------------------------------------------------------------
  // ID pool
  // --------------------------------------------------------------------------
  logic            pool_take;
  logic            pool_free;
  logic [ID_W-1:0] pool_free_id;
  logic            pool_avail;
  logic [ID_W-1:0] pool_id;
  logic [ID_W-1:0] pool_out     [$];

  aks_fv_id_pool #(
      .ID_COUNT(ID_COUNT)
  ) u_pool (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .take_i   (pool_take),
      .free_i   (pool_free),
      .free_id_i(pool_free_id),
      .avail_o  (pool_avail),
      .id_o     (pool_id)
  );

  // --------------------------------------------------------------------------
  // Arbiters: four and three requesters, and four with every grant taken
  // --------------------------------------------------------------------------
  logic [3:0] arb4_req;
  logic       arb4_advance;
  logic       arb4_valid;
  logic [3:0] arb4_gnt;
  logic [1:0] arb4_idx;
  logic [2:0] arb3_req;
  logic       arb3_advance;
  logic       arb3_valid;
  logic [2:0] arb3_gnt;
  logic [1:0] arb3_idx;
  logic [3:0] take_req;
  logic       take_valid;
  logic [3:0] take_gnt;
  logic [1:0] take_idx;

  aks_fv_rr_arb #(
      .N(4)
  ) u_arb_n4 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (arb4_req),
      .advance_i(arb4_advance),
      .valid_o  (arb4_valid),
      .gnt_o    (arb4_gnt),
      .gnt_idx_o(arb4_idx)
  );

  aks_fv_rr_arb #(
      .N(3)
  ) u_arb_n3 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (arb3_req),
      .advance_i(arb3_advance),
      .valid_o  (arb3_valid),
      .gnt_o    (arb3_gnt),
      .gnt_idx_o(arb3_idx)
  );

  aks_fv_rr_arb #(
      .N          (4),
      .TAKE_ALWAYS(1'b1)
  ) u_arb_take (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (take_req),
      .advance_i(1'b0),
      .valid_o  (take_valid),
      .gnt_o    (take_gnt),
      .gnt_idx_o(take_idx)
  );

  // --------------------------------------------------------------------------
  // Epoch tracker
  // --------------------------------------------------------------------------
  logic                                             epoch_rsv_valid;
  logic                                             epoch_rsv_release;
  logic                                             epoch_push_valid;
  logic                                             epoch_push_marker;
  logic        [EPOCH_STREAMS-1:0][EPOCH_SEQ_W-1:0] epoch_alloc_seq;
  logic        [EPOCH_STREAMS-1:0][EPOCH_SEQ_W-1:0] epoch_retire_seq;
  logic                                             epoch_free_ready;
  logic                                             epoch_rsv_ready;
  logic                                             epoch_free_valid;
  int unsigned                                      epoch_reserved;
  bit                                               epoch_rsv_fire;

  aks_fv_epoch_order #(
      .STREAM_COUNT(EPOCH_STREAMS),
      .DEPTH       (EPOCH_DEPTH)
  ) u_epoch (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rsv_valid_i  (epoch_rsv_valid),
      .rsv_release_i(epoch_rsv_release),
      .push_valid_i (epoch_push_valid),
      .push_marker_i(epoch_push_marker),
      .alloc_seq_i  (epoch_alloc_seq),
      .retire_seq_i (epoch_retire_seq),
      .free_ready_i (epoch_free_ready),
      .rsv_ready_o  (epoch_rsv_ready),
      .free_valid_o (epoch_free_valid)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Inputs change after each rising edge. Phases alternate between filling
  // and draining so that every unit reaches full and empty.
  task automatic clear_inputs();
    fifo_push_valid   = '0;
    fifo_pop_ready    = '0;
    slice_accept      = 1'b0;
    slice_in_valid    = 1'b0;
    slice_out_ready   = 1'b0;
    pool_take         = 1'b0;
    pool_free         = 1'b0;
    pool_free_id      = '0;
    arb4_req          = '0;
    arb4_advance      = 1'b0;
    arb3_req          = '0;
    arb3_advance      = 1'b0;
    take_req          = '0;
    epoch_rsv_valid   = 1'b0;
    epoch_rsv_release = 1'b0;
    epoch_push_valid  = 1'b0;
    epoch_push_marker = 1'b0;
    epoch_alloc_seq   = '0;
    epoch_retire_seq  = '0;
    epoch_free_ready  = 1'b0;
    pool_out.delete();
    epoch_reserved = 0;
    epoch_rsv_fire = 1'b0;
  endtask

  // Requests stay up until granted, as the block's requesters do
  function automatic logic [3:0] next_requests(logic [3:0] req, logic [3:0] gnt, bit taken,
                                               int unsigned n);
    logic [3:0] next = req;
    for (int unsigned i = 0; i < n; i++) begin
      if (req[i] && gnt[i] && taken) next[i] = chance(50);
      else if (!req[i]) next[i] = chance(30);
    end
    return next;
  endfunction

  task automatic drive();
    int unsigned fill = fill_phase ? 80 : 30;
    int unsigned drain = fill_phase ? 30 : 80;

    // FIFOs and slice
    for (int unsigned i = 0; i < 2; i++) begin
      fifo_push_valid[i] = chance(fill);
      fifo_pop_ready[i]  = chance(drain);
    end
    slice_accept    = chance(90);
    slice_in_valid  = chance(fill);
    slice_out_ready = chance(drain);

    // ID pool: free an outstanding ID, take the offered one
    pool_take = 1'b0;
    pool_free = 1'b0;
    if (pool_out.size() > 0 && chance(drain)) begin
      int unsigned pick = $urandom_range(pool_out.size() - 1);
      pool_free    = 1'b1;
      pool_free_id = pool_out[pick];
      pool_out.delete(pick);
    end
    if (pool_avail && chance(fill)) begin
      pool_take = 1'b1;
      pool_out.push_back(pool_id);
    end

    // Arbiters
    arb4_req     = next_requests(arb4_req, arb4_gnt, arb4_advance, 4);
    arb4_advance = chance(60);
    arb3_req     = 3'(next_requests(4'(arb3_req), 4'(arb3_gnt), arb3_advance, 3));
    arb3_advance = chance(60);
    take_req     = next_requests(take_req, take_gnt, 1'b1, 4);

    // Epoch tracker: a request for a reservation is held until taken
    if (epoch_rsv_fire) epoch_reserved++;
    if (epoch_push_valid) epoch_reserved--;
    if (epoch_rsv_release) epoch_reserved--;
    if (!epoch_rsv_valid || epoch_rsv_fire) epoch_rsv_valid = chance(fill);
    epoch_rsv_fire = epoch_rsv_valid && epoch_rsv_ready;
    epoch_push_valid = (epoch_reserved > 0) && chance(40);
    epoch_push_marker = chance(30);
    epoch_rsv_release = (epoch_reserved > (epoch_push_valid ? 1 : 0)) && chance(5);
    epoch_free_ready = chance(drain);
    for (int unsigned s = 0; s < EPOCH_STREAMS; s++) begin
      if (chance(50)) epoch_alloc_seq[s] = epoch_alloc_seq[s] + EPOCH_SEQ_W'(1);
      if (epoch_retire_seq[s] != epoch_alloc_seq[s] && chance(fill_phase ? 20 : 70)) begin
        epoch_retire_seq[s] = epoch_retire_seq[s] + EPOCH_SEQ_W'(1);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  int unsigned resets;

  initial begin
    clear_inputs();
    rst_n      = 1'b0;
    fill_phase = 1'b1;
    resets     = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if ((cycle % PHASE_CYCLES) == 0) fill_phase = !fill_phase;
      if ($urandom_range(999_999) < RESET_PER_MILLION) begin
        rst_n = 1'b0;
        resets++;
        clear_inputs();
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #1 rst_n = 1'b1;
      end else begin
        drive();
      end
    end

    $display("%0d cycles, %0d resets", CYCLES, resets);
    check_reached();
    $finish;
  end

  // --------------------------------------------------------------------------
  // Reached states
  // --------------------------------------------------------------------------
  // A run that never fills a unit or never waits the longest checks little,
  // so each such state must have been seen.
  int unsigned fifo_full_pops[2];
  int unsigned slice_skid_outs;
  int unsigned pool_exhausted;
  int unsigned arb_longest[3];
  int unsigned epoch_groups;
  int unsigned epoch_markers;
  int unsigned epoch_marker_past_group;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned i = 0; i < 2; i++) begin
        if (!fifo_push_ready[i] && fifo_pop_valid[i] && fifo_pop_ready[i]) fifo_full_pops[i]++;
      end
      if (u_slice.held == 2 && slice_out_valid && slice_out_ready) slice_skid_outs++;
      if (u_pool.owned_count == ID_COUNT) pool_exhausted++;
      if (u_arb_n4.passed_q[0] == 3 && arb4_gnt[0]) arb_longest[0]++;
      if (u_arb_n3.passed_q[0] == 2 && arb3_gnt[0]) arb_longest[1]++;
      if (u_arb_take.waited_q[0] == 3 && take_gnt[0]) arb_longest[2]++;
      if (u_epoch.group_leaves) epoch_groups++;
      if (u_epoch.marker_done) epoch_markers++;
      if (u_epoch.marker_done && epoch_free_valid && !epoch_free_ready) epoch_marker_past_group++;
    end
  end

  task automatic expect_reached(string what, int unsigned count, int unsigned least);
    $display("%s: %0d", what, count);
    if (count < least) begin
      $error("%s reached %0d times, fewer than %0d", what, count, least);
    end
  endtask

  task automatic check_reached();
    expect_reached("FIFO depth 4 pops while full", fifo_full_pops[0], 10);
    expect_reached("FIFO depth 3 pops while full", fifo_full_pops[1], 10);
    expect_reached("slice outputs with both registers held", slice_skid_outs, 10);
    expect_reached("ID pool cycles with every ID out", pool_exhausted, 10);
    expect_reached("4-way grants after 3 passes", arb_longest[0], 10);
    expect_reached("3-way grants after 2 passes", arb_longest[1], 10);
    expect_reached("4-way grants after 3 waiting cycles", arb_longest[2], 10);
    expect_reached("quarantine groups returned", epoch_groups, 100);
    expect_reached("quarantine markers done", epoch_markers, 100);
    expect_reached("markers done past a held group", epoch_marker_past_group, 2);
  endtask

endmodule
