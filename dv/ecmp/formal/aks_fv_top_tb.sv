// ============================================================================
// aks_fv_top_tb.sv
// Random-stimulus run of the ECMP order and status wrappers
// ============================================================================

module aks_fv_top_tb;

  import aks_ecmp_pkg::*;

`ifdef AKS_FV_SMALL
  localparam int unsigned GROUP_COUNT = 4;
  localparam int unsigned BUCKET_COUNT = 128;
`else
  localparam int unsigned GROUP_COUNT = 64;
  localparam int unsigned BUCKET_COUNT = 1024;
`endif

  localparam int unsigned GROUP_W = $clog2(GROUP_COUNT);
  localparam int unsigned BUCKET_W_IN = $clog2(BUCKET_COUNT);
  localparam int unsigned HOT_GROUPS = 4;
  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned RESET_PER_MILLION = 150;
  localparam int unsigned PHASE_CYCLES = 400;

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned resets;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // --------------------------------------------------------------------------
  // Order wrapper
  // --------------------------------------------------------------------------
  logic                      req_valid;
  logic [               5:0] req_flow;
  logic                      req_fragment;
  logic [         GROUP_W:0] req_group;
  logic                      req_group_high;
  logic                      req_ready;
  logic                      enable;
  logic                      res_ready;
  logic                      res_valid;
  logic                      bubble_valid;
  logic                      bubble_force;
  logic [               2:0] bubble_op;
  logic [BUCKET_INDEX_W-1:0] bubble_index;
  logic                      bubble_desc_valid;
  logic [   BUCKET_W_IN-1:0] bubble_base;
  logic [     BUCKET_W_IN:0] bubble_size;
  logic                      bubble_bucket_valid;
  logic [               1:0] bubble_next_hop;
  logic [         ROW_W-1:0] bubble_mask;
  logic [   FIELD_COUNT-1:0] bubble_fields;
  logic [               2:0] bubble_seed;
  logic                      bubble_ready;
  logic [BUCKET_INDEX_W-1:0] watch_bucket;

  aks_fv_ecmp_order #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_order (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .req_valid_i          (req_valid),
      .req_flow_i           (req_flow),
      .req_fragment_i       (req_fragment),
      .req_group_i          (req_group),
      .req_group_high_i     (req_group_high),
      .req_ready_o          (req_ready),
      .enable_i             (enable),
      .res_ready_i          (res_ready),
      .res_valid_o          (res_valid),
      .bubble_valid_i       (bubble_valid),
      .bubble_force_i       (bubble_force),
      .bubble_op_i          (bubble_op),
      .bubble_index_i       (bubble_index),
      .bubble_desc_valid_i  (bubble_desc_valid),
      .bubble_base_i        (bubble_base),
      .bubble_size_i        (bubble_size),
      .bubble_bucket_valid_i(bubble_bucket_valid),
      .bubble_next_hop_i    (bubble_next_hop),
      .bubble_mask_i        (bubble_mask),
      .bubble_fields_i      (bubble_fields),
      .bubble_seed_i        (bubble_seed),
      .bubble_ready_o       (bubble_ready),
      .watch_i              (watch_bucket)
  );

  // --------------------------------------------------------------------------
  // Status wrapper
  // --------------------------------------------------------------------------
  logic              cmd_valid;
  logic [       3:0] cmd_opcode;
  logic [       5:0] cmd_index;
  logic              cmd_clear;
  logic              cmd_group_valid;
  logic [       8:0] cmd_base;
  logic [       9:0] cmd_size;
  logic [WAIT_W-1:0] update_wait;
  logic              cmd_ready;
  logic              status_req_valid;
  logic              status_res_ready;
  logic              status_req_ready;
  logic              status_res_valid;
  logic              status_ready;
  logic              status_valid;
  logic [       4:0] watch_command;

  aks_fv_ecmp_status #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_status (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cmd_valid_i      (cmd_valid),
      .cmd_opcode_i     (cmd_opcode),
      .cmd_index_i      (cmd_index),
      .cmd_clear_i      (cmd_clear),
      .cmd_group_valid_i(cmd_group_valid),
      .cmd_base_i       (cmd_base),
      .cmd_size_i       (cmd_size),
      .update_wait_i    (update_wait),
      .cmd_ready_o      (cmd_ready),
      .req_valid_i      (status_req_valid),
      .res_ready_i      (status_res_ready),
      .req_ready_o      (status_req_ready),
      .res_valid_o      (status_res_valid),
      .status_ready_i   (status_ready),
      .status_valid_o   (status_valid),
      .watch_i          (watch_command)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Phases change the request, result and bubble rates, so that the result
  // FIFO both fills and drains and bubbles land between back-to-back
  // requests. Most requests go to a few groups, and most bubbles write
  // those groups with small regions around the watched bucket, or write the
  // watched bucket and test its activity.
  int unsigned req_rate;
  int unsigned ready_rate;
  int unsigned bubble_rate;
  int unsigned cmd_rate;
  int unsigned pop_rate;

  logic req_took_q;
  logic status_req_took_q;

  always @(posedge clk) begin
    req_took_q        <= req_valid && req_ready;
    status_req_took_q <= status_req_valid && status_req_ready;
  end

  // A legal region that holds the watched bucket when it can
  task automatic pick_region();
    int unsigned size;
    int unsigned base;
    size = chance(70) ? $urandom_range(8, 1) : $urandom_range(BUCKET_COUNT, 1);
    if (chance(70) && 32'(watch_bucket) + 1 >= size) begin
      base = 32'(watch_bucket) + 1 - size + $urandom_range(size - 1);
      if (base + size > BUCKET_COUNT) base = BUCKET_COUNT - size;
    end else begin
      base = $urandom_range(BUCKET_COUNT - size);
    end
    bubble_desc_valid = chance(90);
    bubble_base       = bubble_desc_valid ? BUCKET_W_IN'(base) : '0;
    bubble_size       = bubble_desc_valid ? (BUCKET_W_IN + 1)'(size) : '0;
  endtask

  task automatic pick_bubble();
    case ($urandom_range(
        3
    ))
      0:       bubble_op = OP_WRITE_BUCKET;
      1:       bubble_op = OP_WRITE_IF_IDLE;
      default: bubble_op = 3'($urandom_range(5));
    endcase
    case (bubble_op)
      OP_WRITE_GROUP: begin
        bubble_index = BUCKET_INDEX_W'($urandom_range(HOT_GROUPS - 1));
        pick_region();
      end
      OP_WRITE_BUCKET, OP_WRITE_IF_IDLE: begin
        bubble_index = chance(70) ? watch_bucket :
            BUCKET_INDEX_W'($urandom_range(BUCKET_COUNT - 1));
      end
      OP_READ_ACTIVITY: begin
        bubble_index = chance(70) ? watch_bucket :
            BUCKET_INDEX_W'($urandom_range(BUCKET_COUNT - 1));
        bubble_index[ROW_BIT_W-1:0] = '0;
      end
      default: bubble_index = '0;
    endcase
    bubble_bucket_valid = chance(80);
    bubble_next_hop = 2'($urandom());
    bubble_mask = chance(50) ? ROW_W'(1) << watch_bucket[ROW_BIT_W-1:0] : {$urandom(), $urandom()};
    bubble_fields = chance(50) ? FIELD_ENABLE_RESET : FIELD_COUNT'($urandom());
    bubble_seed = 3'($urandom());
  endtask

  // A request that was offered and not taken is held, as the request source
  // must; bubbles may change, as the command engine's contract allows
  task automatic drive_order();
    logic req_held;
    req_held  = rst_n && req_valid && !req_took_q;
    res_ready = chance(ready_rate);
    if (!req_held) begin
      req_valid = chance(req_rate);
      req_flow = 6'($urandom());
      req_fragment = chance(10);
      req_group = chance(90) ?
          (GROUP_W + 1)'($urandom_range(HOT_GROUPS - 1)) : (GROUP_W + 1)'($urandom());
      req_group_high = chance(2);
    end
    enable       = chance(98);
    bubble_valid = u_order.ready && chance(bubble_rate);
    pick_bubble();
    bubble_force = bubble_valid && chance(30);
    if (!rst_n) begin
      req_valid    = 1'b0;
      bubble_valid = 1'b0;
      bubble_force = 1'b0;
    end
  endtask

  // Requests of the status wrapper come at the rate of the order stream, so
  // that many commands are forced. UPDATE_WAIT changes with each phase.
  task automatic drive_status();
    if (!rst_n || !status_req_valid || status_req_took_q) begin
      status_req_valid = rst_n && chance(req_rate);
    end
    status_res_ready = chance(ready_rate);
    status_ready     = chance(pop_rate);
    cmd_valid        = chance(cmd_rate);
    cmd_opcode       = chance(80) ? 4'($urandom_range(5, 1)) : 4'($urandom());
    cmd_index        = chance(80) ? 6'($urandom_range(7)) : 6'($urandom());
    cmd_clear        = 1'($urandom());
    cmd_group_valid  = chance(80);
    cmd_base         = chance(80) ? 9'($urandom_range(BUCKET_COUNT / 2)) : 9'($urandom());
    cmd_size         = chance(80) ? 10'($urandom_range(BUCKET_COUNT / 2, 1)) : 10'($urandom());
  endtask

  task automatic new_phase();
    req_rate    = $urandom_range(100, 40);
    ready_rate  = chance(30) ? $urandom_range(30, 5) : $urandom_range(100, 60);
    bubble_rate = $urandom_range(40, 2);
    cmd_rate    = $urandom_range(60, 5);
    pop_rate    = chance(30) ? $urandom_range(10, 0) : $urandom_range(100, 30);
    update_wait = WAIT_W'($urandom_range(UPDATE_WAIT_MAX, UPDATE_WAIT_MIN));
  endtask

  task automatic new_watch();
    watch_bucket  = BUCKET_INDEX_W'($urandom_range(BUCKET_COUNT - 1));
    watch_command = 5'($urandom());
  endtask

  // Inputs change after the active edge, as a registered source would
  initial begin
    rst_n  = 1'b0;
    cycle  = 0;
    resets = 0;
    new_phase();
    new_watch();
    req_valid        = 1'b0;
    status_req_valid = 1'b0;
    drive_order();
    drive_status();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    while (cycle < CYCLES) begin
      @(posedge clk);
      #1;
      cycle++;
      if (cycle % PHASE_CYCLES == 0) begin
        new_phase();
      end
      if ($urandom_range(999_999) < RESET_PER_MILLION) begin
        rst_n = 1'b0;
        new_watch();
        resets++;
      end else begin
        rst_n = 1'b1;
      end
      drive_order();
      drive_status();
    end
    report();
    $finish;
  end

  // --------------------------------------------------------------------------
  // Reachable states
  // --------------------------------------------------------------------------
  localparam int unsigned REACH_MIN = 10;

  int unsigned results;
  int unsigned statuses;
  int unsigned watched_results;
  int unsigned behind_bucket_write;
  int unsigned ahead_of_bucket_write;
  int unsigned behind_group_write;
  int unsigned behind_set_hash;
  int unsigned tests_active;
  int unsigned tests_idle;
  int unsigned activity_reads;
  int unsigned result_fifo_full;
  int unsigned status_fifo_full;
  int unsigned rejected;
  int unsigned forced;

  always @(posedge clk) begin
    if (rst_n) begin
      results += int'(res_valid && res_ready);
      statuses += int'(status_valid && status_ready);
      watched_results += int'(u_order.leaving_y.request && u_order.leaving_y.desc.valid &&
                             u_order.leaving_y.index == u_order.watch);
      behind_bucket_write += int'(u_order.behind_bucket_write);
      ahead_of_bucket_write += int'(u_order.ahead_of_bucket_write);
      behind_group_write += int'(u_order.behind_group_write);
      behind_set_hash += int'(u_order.behind_set_hash);
      tests_active += int'(u_order.test_active);
      tests_idle += int'(u_order.test_idle);
      activity_reads += int'(u_order.activity_read);
      result_fifo_full += int'(u_order.fifo_full);
      status_fifo_full += int'(u_status.status_full);
      rejected += int'(u_status.rejected && status_ready);
      forced += int'(u_status.forced);
    end
  end

  task automatic expect_reached(string name, int unsigned count);
    $display("%s: %0d", name, count);
    if (count < REACH_MIN) begin
      $error("%s seen %0d times, fewer than %0d", name, count, REACH_MIN);
    end
  endtask

  task automatic report();
    $display("%0d cycles, %0d resets, %0d results, %0d statuses", cycle, resets, results, statuses);
    if (results < 5_000) begin
      $error("too few results: %0d", results);
    end
    if (statuses < 2_000) begin
      $error("too few statuses: %0d", statuses);
    end
    expect_reached("requests on the watched bucket", watched_results);
    expect_reached("requests right behind a write of their bucket", behind_bucket_write);
    expect_reached("requests right ahead of a write of their bucket", ahead_of_bucket_write);
    expect_reached("requests right behind a write of their descriptor", behind_group_write);
    expect_reached("requests right behind a SET_HASH", behind_set_hash);
    expect_reached("conditional writes active behind a request", tests_active);
    expect_reached("conditional writes that write behind a request", tests_idle);
    expect_reached("activity reads that find the bit set", activity_reads);
    expect_reached("full result FIFO", result_fifo_full);
    expect_reached("full status FIFO with four commands queued", status_fifo_full);
    expect_reached("rejected statuses", rejected);
    expect_reached("forced bubbles", forced);
  endtask

endmodule
