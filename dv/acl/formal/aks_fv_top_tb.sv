// ============================================================================
// aks_fv_top_tb.sv
// Random-stimulus run of the ACL order and status wrappers
// ============================================================================

module aks_fv_top_tb;

  import aks_acl_pkg::*;

  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned RESET_PER_MILLION = 200;
  localparam int unsigned PHASE_CYCLES = 400;

  // --------------------------------------------------------------------------
  // Clock, reset and stimulus phase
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
  logic       key_valid;
  logic [5:0] key_bits;
  logic       key_ready;
  logic       res_ready;
  logic       res_valid;
  logic       bubble_valid;
  logic       bubble_force;
  logic [2:0] bubble_op;
  logic       bubble_clear;
  logic [5:0] bubble_index;
  logic [7:0] bubble_value;
  logic [7:0] bubble_mask;
  logic [1:0] bubble_priority;
  logic [1:0] bubble_action;
  logic [7:0] bubble_range;
  logic       bubble_ready;
  logic       counters_ready;

  aks_fv_acl_order #(
      .ENTRY_COUNT(64),
      .BANK_COUNT (2)
  ) u_order (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .key_valid_i      (key_valid),
      .key_bits_i       (key_bits),
      .key_ready_o      (key_ready),
      .res_ready_i      (res_ready),
      .res_valid_o      (res_valid),
      .bubble_valid_i   (bubble_valid),
      .bubble_force_i   (bubble_force),
      .bubble_op_i      (bubble_op),
      .bubble_clear_i   (bubble_clear),
      .bubble_index_i   (bubble_index),
      .bubble_value_i   (bubble_value),
      .bubble_mask_i    (bubble_mask),
      .bubble_priority_i(bubble_priority),
      .bubble_action_i  (bubble_action),
      .bubble_range_i   (bubble_range),
      .bubble_ready_o   (bubble_ready),
      .counters_ready_i (counters_ready)
  );

  // --------------------------------------------------------------------------
  // Status wrapper
  // --------------------------------------------------------------------------
  logic              cmd_valid;
  logic [       3:0] cmd_opcode;
  logic [       5:0] cmd_index;
  logic              cmd_clear;
  logic [WAIT_W-1:0] update_wait;
  logic              cmd_ready;
  logic              status_key_valid;
  logic              status_res_ready;
  logic              status_key_ready;
  logic              status_res_valid;
  logic              status_ready;
  logic              status_valid;
  logic [       4:0] watch;

  aks_fv_acl_status #(
      .ENTRY_COUNT(64),
      .BANK_COUNT (2)
  ) u_status (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cmd_valid_i   (cmd_valid),
      .cmd_opcode_i  (cmd_opcode),
      .cmd_index_i   (cmd_index),
      .cmd_clear_i   (cmd_clear),
      .update_wait_i (update_wait),
      .cmd_ready_o   (cmd_ready),
      .key_valid_i   (status_key_valid),
      .res_ready_i   (status_res_ready),
      .key_ready_o   (status_key_ready),
      .res_valid_o   (status_res_valid),
      .status_ready_i(status_ready),
      .status_valid_o(status_valid),
      .watch_i       (watch)
  );

  // --------------------------------------------------------------------------
  // Clock-gate model against a clock-enable flop
  // --------------------------------------------------------------------------
  logic       gate_enable;
  logic [1:0] gate_data;
  logic [1:0] gated_data;
  logic [1:0] enabled_data;

  aks_fv_acl_gate u_gate (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .en_i     (gate_enable),
      .data_i   (gate_data),
      .gated_o  (gated_data),
      .enabled_o(enabled_data)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Phases change the key, result and bubble rates, so that the result FIFO
  // both fills and drains and bubbles land between back-to-back keys.
  int unsigned key_rate;
  int unsigned ready_rate;
  int unsigned bubble_rate;
  int unsigned cmd_rate;
  int unsigned pop_rate;

  // Masks of few bits make hits common
  function automatic logic [7:0] sparse_mask();
    logic [7:0] mask;
    mask = 8'($urandom()) & 8'($urandom());
    return chance(20) ? '0 : mask;
  endfunction

  logic key_took_q;
  logic bubble_took_q;

  logic status_key_took_q;

  always @(posedge clk) begin
    key_took_q        <= key_valid && key_ready;
    bubble_took_q     <= bubble_valid && bubble_ready;
    status_key_took_q <= status_key_valid && status_key_ready;
  end

  // A key or bubble that was offered and not taken is held, as the key
  // source and the command engine do
  task automatic drive_order();
    logic key_held;
    logic bubble_held;
    key_held    = rst_n && key_valid && !key_took_q;
    bubble_held = rst_n && bubble_valid && !bubble_took_q;
    res_ready   = chance(ready_rate);
    if (!key_held) begin
      key_valid = chance(key_rate);
      key_bits  = 6'($urandom());
    end
    if (!bubble_held) begin
      bubble_valid    = counters_ready && chance(bubble_rate);
      bubble_op       = 3'($urandom_range(5));
      bubble_clear    = 1'($urandom());
      bubble_index    = chance(50) ? 6'($urandom_range(7)) : 6'($urandom());
      bubble_value    = 8'($urandom());
      bubble_mask     = sparse_mask();
      bubble_priority = 2'($urandom());
      bubble_action   = 2'($urandom());
      bubble_range    = 8'($urandom());
    end
    bubble_force = bubble_valid && (bubble_force || chance(30));
    if (!rst_n) begin
      key_valid    = 1'b0;
      bubble_valid = 1'b0;
      bubble_force = 1'b0;
    end
  endtask

  // The counter clear takes a random time after each reset
  int unsigned clear_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_left     <= $urandom_range(12);
      counters_ready <= 1'b0;
    end else if (clear_left != 0) begin
      clear_left <= clear_left - 1;
    end else begin
      counters_ready <= 1'b1;
    end
  end

  // Keys of the status wrapper come at the rate of the order stream, so
  // that many commands are forced. UPDATE_WAIT changes with each phase.
  task automatic drive_status();
    if (!rst_n || !status_key_valid || status_key_took_q) begin
      status_key_valid = rst_n && chance(key_rate);
    end
    status_res_ready = chance(ready_rate);
    status_ready     = chance(pop_rate);
    cmd_valid        = chance(cmd_rate);
    cmd_opcode       = chance(80) ? 4'($urandom_range(5, 1)) : 4'($urandom());
    cmd_index        = chance(80) ? 6'($urandom_range(15)) : 6'($urandom());
    cmd_clear        = 1'($urandom());
    gate_enable      = chance(30);
    gate_data        = 2'($urandom());
  endtask

  task automatic new_phase();
    key_rate    = $urandom_range(100, 40);
    ready_rate  = chance(30) ? $urandom_range(30, 5) : $urandom_range(100, 60);
    bubble_rate = $urandom_range(40, 2);
    cmd_rate    = $urandom_range(60, 5);
    pop_rate    = chance(30) ? $urandom_range(10, 0) : $urandom_range(100, 30);
    update_wait = WAIT_W'($urandom_range(UPDATE_WAIT_MAX, UPDATE_WAIT_MIN));
  endtask

  // Inputs change after the active edge, as a registered source would
  initial begin
    rst_n  = 1'b0;
    cycle  = 0;
    resets = 0;
    new_phase();
    key_valid        = 1'b0;
    bubble_valid     = 1'b0;
    bubble_force     = 1'b0;
    status_key_valid = 1'b0;
    watch            = 5'($urandom());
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
        watch = 5'($urandom());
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
  int unsigned new_rule_hits;
  int unsigned behind_bubble;
  int unsigned result_fifo_full;
  int unsigned status_fifo_full;
  int unsigned rejected;

  always @(posedge clk) begin
    if (rst_n) begin
      results += int'(res_valid && res_ready);
      statuses += int'(status_valid && status_ready);
      new_rule_hits += int'(res_valid && res_ready &&
                            u_order.new_rule_q[u_order.pop_serial_q[3:0]]);
      behind_bubble += int'(res_valid && res_ready &&
                            u_order.behind_bubble_q[u_order.pop_serial_q[3:0]]);
      result_fifo_full += int'(u_order.waiting == 5'(credit_count(64)));
      status_fifo_full += int'(u_status.status_level == 5'(STATUS_FIFO_DEPTH) &&
                               u_status.cmd_level == 3'(CMD_FIFO_DEPTH));
      rejected += int'(status_valid && status_ready && u_status.status_head.code != ST_OK);
    end
  end

  task automatic expect_reached(string name, int unsigned count);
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
    $display("%0d hits on a rule written just ahead, %0d results behind a bubble", new_rule_hits,
             behind_bubble);
    $display("%0d cycles with the result FIFO full, %0d with the status FIFO full",
             result_fifo_full, status_fifo_full);
    $display("%0d rejected statuses", rejected);
    expect_reached("hit on a rule written just ahead", new_rule_hits);
    expect_reached("result behind a bubble", behind_bubble);
    expect_reached("full result FIFO", result_fifo_full);
    expect_reached("full status FIFO with four commands queued", status_fifo_full);
    expect_reached("rejected status", rejected);
  endtask

endmodule
