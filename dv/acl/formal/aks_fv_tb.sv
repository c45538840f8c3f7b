// ============================================================================
// aks_fv_tb.sv
// Random-stimulus run of the ACL proof wrappers
// ============================================================================

module aks_fv_tb;

  import aks_acl_pkg::*;

`ifdef AKS_FV_ENTRY_COUNT
  localparam int unsigned ENTRY_COUNT = `AKS_FV_ENTRY_COUNT;
`else
  localparam int unsigned ENTRY_COUNT = 64;
`endif

  localparam int unsigned ROW_W = $clog2(ENTRY_COUNT);
  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned RESET_PER_MILLION = 500;
  localparam int unsigned PHASE_CYCLES = 300;
  localparam int unsigned HOT_ROWS = 4;

  // --------------------------------------------------------------------------
  // Clock, reset and stimulus phase
  // --------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  bit          dense_phase;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Most slots go to a few rows, so that hits meet on one row at every spacing
  function automatic logic [ROW_W-1:0] pick_row();
    if (chance(80)) begin
      return ROW_W'($urandom_range(HOT_ROWS - 1));
    end
    return ROW_W'($urandom_range(ENTRY_COUNT - 1));
  endfunction

  // --------------------------------------------------------------------------
  // Hit counters
  // --------------------------------------------------------------------------
  logic                count_valid;
  logic                count_bubble;
  logic [         2:0] count_op;
  logic                count_clear;
  logic [   ROW_W-1:0] count_index;
  logic                count_hit;
  logic [   ROW_W-1:0] count_winner;
  logic [LENGTH_W-1:0] count_length;
  logic                count_ready;

  aks_fv_count #(
      .ENTRY_COUNT(ENTRY_COUNT)
  ) u_count (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .slot_valid_i(count_valid),
      .bubble_i    (count_bubble),
      .op_i        (count_op),
      .clear_i     (count_clear),
      .index_i     (count_index),
      .hit_i       (count_hit),
      .winner_i    (count_winner),
      .length_i    (count_length),
      .ready_o     (count_ready)
  );

  // --------------------------------------------------------------------------
  // Priority resolver
  // --------------------------------------------------------------------------
  logic                   resolve_valid;
  logic                   resolve_bubble;
  logic [            2:0] resolve_op;
  logic [      ROW_W-1:0] resolve_index;
  logic [ PRIORITY_W-1:0] resolve_priority;
  logic [      TAG_W-1:0] resolve_tag;
  logic [ENTRY_COUNT-1:0] resolve_hit;
  logic [ENTRY_COUNT-1:0] resolve_written;

  aks_fv_resolve #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (4)
  ) u_resolve (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .slot_valid_i(resolve_valid),
      .bubble_i    (resolve_bubble),
      .op_i        (resolve_op),
      .index_i     (resolve_index),
      .priority_i  (resolve_priority),
      .tag_i       (resolve_tag),
      .hit_i       (resolve_hit),
      .written_o   (resolve_written)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Inputs change after each rising edge
  task automatic clear_inputs();
    count_valid    = 1'b0;
    count_bubble   = 1'b0;
    count_op       = '0;
    count_clear    = 1'b0;
    count_index    = '0;
    count_hit      = 1'b0;
    count_winner   = '0;
    count_length   = '0;
    resolve_valid  = 1'b0;
    resolve_bubble = 1'b0;
    resolve_op     = '0;
    resolve_index  = '0;
    resolve_tag    = '0;
    resolve_hit    = '0;
  endtask

  // A few priority values, so that ties are common
  function automatic logic [PRIORITY_W-1:0] pick_priority();
    case ($urandom_range(
        5
    ))
      0:       return '0;
      1:       return PRIORITY_W'(1);
      2:       return PRIORITY_W'(2);
      3:       return '1;
      default: return PRIORITY_W'($urandom);
    endcase
  endfunction

  task automatic drive();
    int unsigned load = dense_phase ? 95 : 40;

    // Counters: keys that hit the hot rows, bubbles of every op
    count_valid  = count_ready && chance(load);
    count_bubble = chance(15);
    count_op     = 3'($urandom_range(5));
    if (chance(50)) count_op = OP_READ_COUNTERS;
    count_clear      = chance(50);
    count_index      = pick_row();
    count_hit        = chance(85);
    count_winner     = pick_row();
    count_length     = LENGTH_W'($urandom);

    // Resolver: priority writes, keys that hit written entries only
    resolve_valid    = chance(load);
    resolve_bubble   = chance(20);
    resolve_op       = chance(70) ? OP_WRITE_ENTRY : 3'($urandom_range(5));
    resolve_index    = ROW_W'($urandom_range(ENTRY_COUNT - 1));
    resolve_priority = pick_priority();
    resolve_tag      = TAG_W'($urandom);
    if (chance(5)) begin
      resolve_hit = resolve_written;
    end else if (chance(5)) begin
      resolve_hit = '0;
    end else begin
      for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
        resolve_hit[entry] = resolve_written[entry] && chance(10);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  int unsigned resets;

  initial begin
    clear_inputs();
    resolve_priority = '0;
    rst_n            = 1'b0;
    dense_phase      = 1'b1;
    resets           = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if ((cycle % PHASE_CYCLES) == 0) dense_phase = !dense_phase;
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
  int unsigned completions;
  int unsigned hits_one_apart;
  int unsigned hits_two_apart;
  int unsigned hits_three_apart;
  int unsigned hits_after_reset;
  int unsigned first_keys;
  int unsigned winners;
  int unsigned ties;
  int unsigned overtakes;
  int unsigned fresh_winners;
  int unsigned every_hit;
  int unsigned misses;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_count.done_valid && u_count.done_payload.packets != '0) completions++;
      if (u_count.hit_after_one) hits_one_apart++;
      if (u_count.hit_after_two) hits_two_apart++;
      if (u_count.hit_after_three) hits_three_apart++;
      if (u_count.hit_after_reset) hits_after_reset++;
      if (u_count.first_after_clear) first_keys++;
      if (u_resolve.t_slot.valid && u_resolve.t_winner.hit) winners++;
      if (u_resolve.tie_out) ties++;
      if (u_resolve.overtake_out) overtakes++;
      if (u_resolve.fresh_out) fresh_winners++;
      if (u_resolve.t_slot.valid && u_resolve.every_hit_q && u_resolve.t_winner.hit) every_hit++;
      if (u_resolve.miss_out) misses++;
    end
  end

  task automatic expect_reached(string what, int unsigned count, int unsigned least);
    $display("%s: %0d", what, count);
    if (count < least) begin
      $error("%s reached %0d times, fewer than %0d", what, count, least);
    end
  endtask

  task automatic check_reached();
    expect_reached("counter completions with hits", completions, 500);
    expect_reached("hits one slot apart", hits_one_apart, 1000);
    expect_reached("hits two slots apart", hits_two_apart, 500);
    expect_reached("hits three slots apart", hits_three_apart, 500);
    expect_reached("hits right behind a counter reset", hits_after_reset, 100);
    expect_reached("keys in the first cycle after the clear", first_keys, 2);
    expect_reached("resolver winners", winners, 5000);
    expect_reached("winners decided on a tie", ties, 500);
    expect_reached("winners at a higher index by priority", overtakes, 1000);
    expect_reached("winners written by the slot ahead", fresh_winners, 20);
    expect_reached("keys that hit every entry", every_hit, 20);
    expect_reached("resolver misses", misses, 1000);
  endtask

endmodule
