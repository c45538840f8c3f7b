// ============================================================================
// aks_fv_tb.sv
// Random-stimulus run of the proof wrappers' assertions
// ============================================================================

module aks_fv_tb;

  import aks_lpm_pkg::*;
  import aks_rw_pkg::*;

  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned RESET_PER_MILLION = 300;
  localparam int unsigned ID_COUNT = 8;
  localparam int unsigned ID_W = $clog2(ID_COUNT);
  localparam int unsigned EPOCH_STREAMS = 2;
  localparam int unsigned EPOCH_DEPTH = 4;
  localparam int unsigned PHASE_CYCLES = 300;
  localparam int unsigned RETIRE_EPOCH_W = 6;
  localparam int unsigned RETIRE_SLOTS = 8;
  localparam int unsigned OWN_GROUPS = 3;
  localparam int unsigned OWN_INDEX_W = 3;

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
  // Epoch tracker retirement, at a short sequence width that wraps often
  // --------------------------------------------------------------------------
  logic        [RETIRE_EPOCH_W-1:0] retire_base;
  logic                             retire_rsv_valid;
  logic                             retire_rsv_release;
  logic                             retire_push_valid;
  logic                             retire_push_marker;
  logic        [ EPOCH_STREAMS-1:0] retire_alloc_step;
  logic        [ EPOCH_STREAMS-1:0] retire_retire_step;
  logic                             retire_free_ready;
  logic                             retire_rsv_ready;
  logic                             retire_free_valid;
  int unsigned                      retire_reserved;
  bit                               retire_rsv_fire;
  int unsigned                      retire_open        [EPOCH_STREAMS];

  aks_fv_epoch_retire #(
      .STREAM_COUNT    (EPOCH_STREAMS),
      .DEPTH           (EPOCH_DEPTH),
      .EPOCH_W         (RETIRE_EPOCH_W),
      .SLOTS_PER_STREAM(RETIRE_SLOTS)
  ) u_retire (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .seq_base_i   (retire_base),
      .rsv_valid_i  (retire_rsv_valid),
      .rsv_release_i(retire_rsv_release),
      .push_valid_i (retire_push_valid),
      .push_marker_i(retire_push_marker),
      .alloc_step_i (retire_alloc_step),
      .retire_step_i(retire_retire_step),
      .free_ready_i (retire_free_ready),
      .rsv_ready_o  (retire_rsv_ready),
      .free_valid_o (retire_free_valid)
  );

  // --------------------------------------------------------------------------
  // Group allocator and quarantine
  // --------------------------------------------------------------------------
  logic                          own_take;
  logic                          own_rw_free_valid;
  logic        [OWN_INDEX_W-1:0] own_rw_free_group;
  logic                          own_rsv_valid;
  logic                          own_rsv_release;
  logic                          own_push_valid;
  logic                          own_push_marker;
  logic        [OWN_INDEX_W-1:0] own_push_group;
  logic                          own_retire_held;
  logic                          own_avail;
  logic                          own_ready;
  int unsigned                   own_reserved;
  bit                            own_rsv_fire;
  bit                            own_rw_free_fire;

  aks_fv_group_own #(
      .GROUP_COUNT(OWN_GROUPS),
      .WORD_W     (2),
      .WORD_COUNT (4),
      .DEPTH      (2)
  ) u_own (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .take_i         (own_take),
      .rw_free_valid_i(own_rw_free_valid),
      .rw_free_group_i(own_rw_free_group),
      .rsv_valid_i    (own_rsv_valid),
      .rsv_release_i  (own_rsv_release),
      .push_valid_i   (own_push_valid),
      .push_marker_i  (own_push_marker),
      .push_group_i   (own_push_group),
      .retire_held_i  (own_retire_held),
      .avail_o        (own_avail),
      .ready_o        (own_ready)
  );

  // --------------------------------------------------------------------------
  // Range-write command issue with four model contexts
  // --------------------------------------------------------------------------
  logic                            range_cmd_valid;
  cmd_t                            range_cmd;
  logic                            range_st_room;
  dflt_route_t [      VRF_MAX-1:0] range_default_route;
  logic                            range_marker_rsv_ready;
  logic                            range_marker_done;
  logic                            range_status_ready;
  logic        [CONTEXT_COUNT-1:0] range_end;
  logic                            range_cmd_ready;
  bit                              range_cmd_fire;
  logic        [CONTEXT_COUNT-1:0] range_start;
  logic        [CONTEXT_COUNT-1:0] range_busy;

  aks_fv_rw_range u_range (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cmd_valid_i       (range_cmd_valid),
      .cmd_i             (range_cmd),
      .st_room_i         (range_st_room),
      .default_route_i   (range_default_route),
      .marker_rsv_ready_i(range_marker_rsv_ready),
      .marker_done_i     (range_marker_done),
      .status_ready_i    (range_status_ready),
      .end_i             (range_end),
      .cmd_ready_o       (range_cmd_ready),
      .start_o           (range_start),
      .busy_o            (range_busy)
  );

  // --------------------------------------------------------------------------
  // One range-write context
  // --------------------------------------------------------------------------
  typedef struct {
    logic [READ_SLOT_W-1:0] slot;
    rw_read_kind_e          kind;
    int unsigned            due;
  } read_t;

  logic                      ctx_start;
  cmd_t                      ctx_cmd;
  rw_range_t                 ctx_start_range;
  logic                      ctx_op_grant;
  logic                      ctx_report_valid;
  rw_report_t                ctx_report;
  logic        [        2:0] ctx_b_count;
  logic                      ctx_grp_avail;
  logic        [GROUP_W-1:0] ctx_grp_id;
  logic                      ctx_grp_exhausted;
  logic                      ctx_take_grant;
  logic                      ctx_free_grant;
  logic                      ctx_rsv_grant;
  logic                      ctx_done_grant;
  logic                      ctx_busy;
  rw_range_t                 ctx_range;
  logic                      ctx_op_valid;
  rw_op_t                    ctx_op;
  logic                      ctx_take_req;
  logic                      ctx_free_req;
  logic                      ctx_rsv_req;
  logic                      ctx_done_req;
  read_t                     ctx_reads         [$];
  int unsigned               ctx_writes;

  aks_fv_rw_context u_context (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (ctx_start),
      .start_cmd_i    (ctx_cmd),
      .start_range_i  (ctx_start_range),
      .table_base_i   (4'h3),
      .group_base_i   (8'h5A),
      .op_grant_i     (ctx_op_grant),
      .report_valid_i (ctx_report_valid),
      .report_i       (ctx_report),
      .b_count_i      (ctx_b_count),
      .b_error_i      (1'b0),
      .grp_avail_i    (ctx_grp_avail),
      .grp_id_i       (ctx_grp_id),
      .grp_exhausted_i(ctx_grp_exhausted),
      .take_grant_i   (ctx_take_grant),
      .free_grant_i   (ctx_free_grant),
      .rsv_grant_i    (ctx_rsv_grant),
      .done_grant_i   (ctx_done_grant),
      .busy_o         (ctx_busy),
      .range_o        (ctx_range),
      .op_valid_o     (ctx_op_valid),
      .op_o           (ctx_op),
      .take_req_o     (ctx_take_req),
      .free_req_o     (ctx_free_req),
      .rsv_req_o      (ctx_rsv_req),
      .done_req_o     (ctx_done_req)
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
    epoch_reserved     = 0;
    epoch_rsv_fire     = 1'b0;

    retire_base        = RETIRE_EPOCH_W'($urandom);
    retire_rsv_valid   = 1'b0;
    retire_rsv_release = 1'b0;
    retire_push_valid  = 1'b0;
    retire_push_marker = 1'b0;
    retire_alloc_step  = '0;
    retire_retire_step = '0;
    retire_free_ready  = 1'b0;
    retire_reserved    = 0;
    retire_rsv_fire    = 1'b0;
    foreach (retire_open[s]) retire_open[s] = 0;

    own_take               = 1'b0;
    own_rw_free_valid      = 1'b0;
    own_rw_free_group      = '0;
    own_rsv_valid          = 1'b0;
    own_rsv_release        = 1'b0;
    own_push_valid         = 1'b0;
    own_push_marker        = 1'b0;
    own_push_group         = '0;
    own_retire_held        = 1'b0;
    own_reserved           = 0;
    own_rsv_fire           = 1'b0;
    own_rw_free_fire       = 1'b0;

    range_cmd_valid        = 1'b0;
    range_cmd_fire         = 1'b0;
    range_cmd              = '0;
    range_st_room          = 1'b0;
    range_default_route    = '0;
    range_marker_rsv_ready = 1'b0;
    range_marker_done      = 1'b0;
    range_status_ready     = 1'b0;
    range_end              = '0;

    ctx_start              = 1'b0;
    ctx_cmd                = '0;
    ctx_start_range        = '0;
    ctx_op_grant           = 1'b0;
    ctx_report_valid       = 1'b0;
    ctx_report             = '0;
    ctx_b_count            = '0;
    ctx_grp_avail          = 1'b0;
    ctx_grp_id             = '0;
    ctx_grp_exhausted      = 1'b0;
    ctx_take_grant         = 1'b0;
    ctx_free_grant         = 1'b0;
    ctx_rsv_grant          = 1'b0;
    ctx_done_grant         = 1'b0;
    ctx_reads.delete();
    ctx_writes = 0;
  endtask

  // Legal command with its first-level range, prefixes drawn from a few
  // values so that ranges meet often
  function automatic cmd_t random_cmd(int unsigned vrf_count);
    cmd_t cmd;
    cmd.op             = cmd_op_e'($urandom_range(1));
    cmd.vrf            = VRF_W'($urandom_range(vrf_count - 1));
    cmd.length         = DEPTH_W'($urandom_range(MAX_LENGTH));
    cmd.prefix         = {6'($urandom_range(3)), 26'($urandom)} & ~(32'hFFFF_FFFF >> cmd.length);
    cmd.next_hop       = NEXT_HOP_W'($urandom);
    cmd.cover_length   = (cmd.length == '0) ? '0 : DEPTH_W'($urandom_range(cmd.length - 1));
    cmd.cover_next_hop = NEXT_HOP_W'($urandom);
    cmd.seq            = SEQ_W'($urandom);
    return cmd;
  endfunction

  function automatic rw_range_t range_of(cmd_t cmd);
    rw_range_t range;
    logic [FL_INDEX_W-1:0] span;
    span = (cmd.length <= DEPTH_W'(SHORT_LENGTH_MAX)) ? ({FL_INDEX_W{1'b1}} >> cmd.length) : '0;
    range.vrf = cmd.vrf;
    range.first = cmd.prefix[31-:FL_INDEX_W];
    range.last = cmd.prefix[31-:FL_INDEX_W] | span;
    return range;
  endfunction

  // Allocated group of the ownership wrapper other than skip, or -1
  function automatic int pick_allocated(int skip);
    int picks[$];
    for (int g = 0; g < OWN_GROUPS; g++) begin
      if (u_own.allocated_q[g] && g != skip) picks.push_back(g);
    end
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(picks.size()-1)];
  endfunction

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

    // Retirement: each stream keeps between zero and RETIRE_SLOTS open
    if (retire_rsv_fire) retire_reserved++;
    if (retire_push_valid) retire_reserved--;
    if (retire_rsv_release) retire_reserved--;
    if (!retire_rsv_valid || retire_rsv_fire) retire_rsv_valid = chance(fill);
    retire_rsv_fire = retire_rsv_valid && retire_rsv_ready;
    retire_push_valid = (retire_reserved > 0) && chance(40);
    retire_push_marker = chance(30);
    retire_rsv_release = (retire_reserved > (retire_push_valid ? 1 : 0)) && chance(5);
    retire_free_ready = chance(drain);
    retire_base = RETIRE_EPOCH_W'($urandom);
    for (int unsigned s = 0; s < EPOCH_STREAMS; s++) begin
      retire_open[s] += int'(retire_alloc_step[s]);
      retire_open[s] -= int'(retire_retire_step[s]);
      retire_alloc_step[s] = (retire_open[s] < RETIRE_SLOTS) && chance(fill_phase ? 60 : 30);
      retire_retire_step[s] = (retire_open[s] + int'(retire_alloc_step[s]) > 0) &&
          chance(fill_phase ? 25 : 60);
    end

    // Ownership: take the offered group, free or quarantine allocated ones
    begin
      int freed;
      int pushed;
      if (own_rsv_fire) own_reserved++;
      if (own_push_valid) own_reserved--;
      if (own_rsv_release) own_reserved--;
      if (!own_rsv_valid || own_rsv_fire) own_rsv_valid = chance(fill);
      own_rsv_fire = own_rsv_valid && u_own.rsv_ready;
      own_take     = own_avail && chance(fill);
      // A free request is held until taken
      if (own_rw_free_valid && !own_rw_free_fire) begin
        freed = int'(own_rw_free_group);
      end else begin
        freed = chance(drain / 2) ? pick_allocated(-1) : -1;
      end
      own_rw_free_valid = (freed >= 0);
      own_rw_free_group = OWN_INDEX_W'((freed >= 0) ? freed : 0);
      pushed            = -1;
      own_push_valid    = 1'b0;
      own_push_marker   = 1'b0;
      if (own_reserved > 0 && chance(drain)) begin
        own_push_marker = chance(20);
        pushed          = own_push_marker ? 0 : pick_allocated(freed);
        own_push_valid  = own_push_marker || (pushed >= 0);
      end
      own_push_group  = OWN_INDEX_W'((pushed >= 0) ? pushed : 0);
      own_rsv_release = (own_reserved > (own_push_valid ? 1 : 0)) && chance(5);
      own_retire_held = chance(fill_phase ? 70 : 20);
    end

    // Command issue: a command is held until taken
    if (!range_cmd_valid || range_cmd_fire) begin
      range_cmd_valid = chance(fill);
      range_cmd       = random_cmd(2);
    end
    range_st_room          = chance(90);
    range_marker_rsv_ready = chance(50);
    range_marker_done      = chance(30);
    range_status_ready     = chance(60);
    for (int unsigned v = 0; v < VRF_MAX; v++) begin
      range_default_route[v].valid = chance(50);
    end
    for (int unsigned c = 0; c < CONTEXT_COUNT; c++) begin
      range_end[c] = range_busy[c] && chance(fill_phase ? 3 : 15);
    end

    drive_context();
  endtask

  // Context: reads return a report after a few cycles and writes a response
  task automatic drive_context();
    int unsigned now = cycle;
    int unsigned pick;

    ctx_start = 1'b0;
    if (!ctx_busy && chance(30)) begin
      ctx_start       = 1'b1;
      // Short commands span at most eight first-level beats, to keep them brief
      ctx_cmd         = random_cmd(VRF_MAX);
      ctx_cmd.length  = DEPTH_W'($urandom_range(MAX_LENGTH, 18));
      ctx_cmd.prefix  = ctx_cmd.prefix & ~(32'hFFFF_FFFF >> ctx_cmd.length);
      ctx_start_range = range_of(ctx_cmd);
    end

    ctx_report_valid = 1'b0;
    ctx_report       = '0;
    foreach (ctx_reads[i]) begin
      if (ctx_reads[i].due <= now) begin
        ctx_report_valid          = 1'b1;
        ctx_report.slot           = ctx_reads[i].slot;
        ctx_report.kind           = ctx_reads[i].kind;
        ctx_report.changed        = chance(50);
        ctx_report.entry.valid    = 1'b1;
        ctx_report.entry.extended = chance(50);
        ctx_report.entry.depth    = DEPTH_W'($urandom_range(24));
        ctx_report.entry.data     = NEXT_HOP_W'($urandom_range(OWN_GROUPS));
        ctx_reads.delete(i);
        break;
      end
    end

    pick = (ctx_writes > 7) ? 7 : ctx_writes;
    ctx_b_count = chance(40) ? 3'($urandom_range(pick)) : '0;
    ctx_writes -= int'(ctx_b_count);

    ctx_grp_avail     = chance(70);
    ctx_grp_id        = GROUP_W'($urandom_range(15));
    ctx_grp_exhausted = !ctx_grp_avail && chance(10);

    // Grants follow the requests of this cycle
    #1;
    ctx_op_grant = ctx_op_valid && chance(70);
    ctx_take_grant = ctx_take_req && ctx_grp_avail && chance(70);
    ctx_free_grant = ctx_free_req && chance(70);
    ctx_rsv_grant = ctx_rsv_req && chance(70);
    ctx_done_grant = ctx_done_req && chance(70);
    range_cmd_fire = range_cmd_valid && range_cmd_ready;
    own_rw_free_fire = own_rw_free_valid && u_own.rw_free_ready;
    if (ctx_op_grant) begin
      if (ctx_op.write) begin
        ctx_writes++;
      end else begin
        ctx_reads.push_back('{slot: ctx_op.slot, kind: ctx_op.kind,
                            due: now + $urandom_range(6, 1)});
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
  int unsigned retire_leaves;
  int unsigned retire_wrapped;
  int unsigned retire_furthest;
  int unsigned own_exhausted;
  int unsigned own_returns;
  int unsigned range_starts;
  int unsigned range_blocked;
  int unsigned range_full;
  int unsigned ctx_done;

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
      if (u_retire.entry_leaves) retire_leaves++;
      if (u_retire.u_tracker.pop &&
          u_retire.u_tracker.seq_q[u_retire.u_tracker.head_ptr_q][0] > u_retire.retire_seq_q[0])
        retire_wrapped++;
      if (retire_push_valid && u_retire.open_q[0] == RETIRE_SLOTS) retire_furthest++;
      if (own_ready && u_own.free_count == 0) own_exhausted++;
      if (u_own.ep_free_fire) own_returns++;
      if (range_start != '0) range_starts++;
      if (u_range.u_issue.state_q == ISSUE_CHECK && u_range.u_issue.conflict_valid_q
          && u_range.u_issue.conflict_q)
        range_blocked++;
      if (range_busy == '1) range_full++;
      if (u_context.busy_q && !ctx_busy) ctx_done++;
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
    expect_reached("retirement entries left", retire_leaves, 100);
    expect_reached("retirement pops past a wrapped count", retire_wrapped, 10);
    expect_reached("retirement pushes a slot ring ahead", retire_furthest, 10);
    expect_reached("ownership cycles with no free group", own_exhausted, 10);
    expect_reached("ownership groups back from quarantine", own_returns, 100);
    expect_reached("issue starts", range_starts, 100);
    expect_reached("issue checks blocked by an overlap", range_blocked, 10);
    expect_reached("issue cycles with every context busy", range_full, 10);
    expect_reached("context commands ended", ctx_done, 20);
  endtask

endmodule
