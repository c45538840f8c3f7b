// ============================================================================
// aks_fv_tb.sv
// Random-stimulus run of the ECMP unit proof wrappers
// ============================================================================

module aks_fv_tb;

  import aks_ecmp_pkg::*;

  localparam int unsigned BUCKET_COUNT = 1024;
  localparam int unsigned ROW_COUNT = BUCKET_COUNT / ROW_W;
  localparam int unsigned GROUP_COUNT = 64;
  localparam int unsigned REGION_BUCKETS = 16384;
  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned RESET_PER_MILLION = 300;
  localparam int unsigned PHASE_CYCLES = 300;
  localparam int unsigned HOT_ROWS = 2;
  localparam int unsigned HOT_BITS = 4;

  // --------------------------------------------------------------------------
  // Clock, reset and stimulus phase
  // --------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned resets;
  bit          dense_phase;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // --------------------------------------------------------------------------
  // Activity unit
  // --------------------------------------------------------------------------
  logic                      act_valid;
  logic                      act_bubble;
  logic [               2:0] act_op;
  logic                      act_group_ok;
  logic [BUCKET_INDEX_W-1:0] act_bucket;
  logic [    CMD_DATA_W-1:0] act_data;
  logic                      act_idle;
  logic [         ROW_W-1:0] act_row;

  aks_fv_ecmp_activity #(
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_activity (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .slot_valid_i(act_valid),
      .bubble_i    (act_bubble),
      .op_i        (act_op),
      .group_ok_i  (act_group_ok),
      .bucket_i    (act_bucket),
      .data_i      (act_data),
      .idle_o      (act_idle),
      .row_o       (act_row)
  );

  // --------------------------------------------------------------------------
  // Group stage offset
  // --------------------------------------------------------------------------
  logic                             off_valid;
  logic                             off_bubble;
  logic        [               2:0] off_op;
  logic        [   REQ_GROUP_W-1:0] off_group;
  logic        [BUCKET_INDEX_W-1:0] off_index;
  group_desc_t                      off_desc;
  logic        [        HASH_W-1:0] off_hash;
  logic        [        HASH_W-1:0] any_hash;
  logic        [        SIZE_W-1:0] any_size;
  logic        [BUCKET_INDEX_W-1:0] any_base;
  logic                             off_group_ok;
  logic        [BUCKET_INDEX_W-1:0] off_bucket;

  aks_fv_ecmp_offset #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(REGION_BUCKETS)
  ) u_offset (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .slot_valid_i(off_valid),
      .bubble_i    (off_bubble),
      .op_i        (off_op),
      .group_i     (off_group),
      .index_i     (off_index),
      .desc_i      (off_desc),
      .hash_i      (off_hash),
      .any_hash_i  (any_hash),
      .any_size_i  (any_size),
      .any_base_i  (any_base),
      .group_ok_o  (off_group_ok),
      .bucket_o    (off_bucket)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // After each reset every activity row and every descriptor is swept once,
  // as the intake does. Most slots then go to a few bits of a few rows, so
  // that requests and bubbles meet on one row at every spacing.
  int unsigned sweep_step;

  function automatic logic [BUCKET_INDEX_W-1:0] hot_bucket();
    int unsigned row;
    row = chance(85) ? $urandom_range(HOT_ROWS - 1) : $urandom_range(ROW_COUNT - 1);
    return BUCKET_INDEX_W'(row * ROW_W + (chance(
        80
    ) ? $urandom_range(
        HOT_BITS - 1
    ) : $urandom_range(
        ROW_W - 1
    )));
  endfunction

  function automatic logic [ROW_W-1:0] pick_mask();
    case ($urandom_range(
        3
    ))
      0:       return '0;
      1:       return '1;
      2:       return ROW_W'(1) << $urandom_range(HOT_BITS - 1);
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  // Sizes cluster at both ends of the legal range
  function automatic logic [SIZE_W-1:0] pick_size();
    case ($urandom_range(
        3
    ))
      0:       return SIZE_W'(1);
      1:       return SIZE_W'(REGION_MAX);
      2:       return SIZE_W'(REGION_MAX - $urandom_range(7));
      default: return SIZE_W'($urandom_range(REGION_MAX, 1));
    endcase
  endfunction

  function automatic group_desc_t pick_desc();
    group_desc_t desc;
    desc = '0;
    if (chance(90)) begin
      desc.valid = 1'b1;
      desc.size = pick_size();
      desc.base = chance(30) ? BUCKET_INDEX_W'(REGION_BUCKETS - 32'(desc.size)) :
          BUCKET_INDEX_W'($urandom_range(REGION_BUCKETS - 32'(desc.size)));
    end
    return desc;
  endfunction

  task automatic clear_inputs();
    act_valid    = 1'b0;
    act_bubble   = 1'b0;
    act_op       = '0;
    act_group_ok = 1'b0;
    act_bucket   = '0;
    act_data     = '0;
    off_valid    = 1'b0;
    off_bubble   = 1'b0;
    off_op       = '0;
    off_group    = '0;
    off_index    = '0;
    off_desc     = '0;
    sweep_step   = 0;
  endtask

  task automatic drive_activity();
    int unsigned load = dense_phase ? 95 : 40;
    act_data     = '0;
    act_group_ok = 1'b0;
    act_bucket   = hot_bucket();
    if (sweep_step < ROW_COUNT) begin
      act_valid  = 1'b1;
      act_bubble = 1'b1;
      act_op     = OP_SWEEP;
      act_bucket = BUCKET_INDEX_W'(sweep_step * ROW_W + $urandom_range(ROW_W - 1));
      return;
    end
    act_valid  = chance(load);
    act_bubble = chance(25);
    case ($urandom_range(
        9
    ))
      0, 1, 2: act_op = OP_READ_ACTIVITY;
      3, 4, 5: act_op = OP_WRITE_IF_IDLE;
      6:       act_op = OP_SWEEP;
      default: act_op = 3'($urandom_range(7));
    endcase
    if (!act_bubble) begin
      act_op       = OP_NONE;
      act_group_ok = chance(85);
      if (!act_group_ok && chance(50)) begin
        act_bucket = BUCKET_INDEX_W'($urandom());
      end
    end else if (act_op == OP_READ_ACTIVITY) begin
      act_bucket = act_bucket & ~BUCKET_INDEX_W'(ROW_W - 1);
      act_data   = CMD_DATA_W'(pick_mask());
    end else if (act_op == OP_SWEEP && chance(20)) begin
      act_bucket = BUCKET_INDEX_W'($urandom());
    end
  endtask

  task automatic drive_offset();
    off_hash = chance(20) ? '1 : HASH_W'($urandom());
    any_hash = chance(20) ? '1 : HASH_W'($urandom());
    any_size = chance(50) ? pick_size() : SIZE_W'($urandom());
    any_base = BUCKET_INDEX_W'($urandom());
    off_desc = pick_desc();
    if (sweep_step < GROUP_COUNT) begin
      off_valid  = 1'b1;
      off_bubble = 1'b1;
      off_op     = OP_SWEEP;
      off_index  = BUCKET_INDEX_W'(sweep_step);
      off_group  = '0;
      return;
    end
    off_valid = chance(dense_phase ? 95 : 50);
    off_bubble = chance(20);
    off_op = chance(70) ? OP_WRITE_GROUP : 3'($urandom_range(6));
    off_index = BUCKET_INDEX_W'($urandom_range(GROUP_COUNT - 1));
    off_group = chance(90) ? REQ_GROUP_W'($urandom_range(GROUP_COUNT - 1)) :
        REQ_GROUP_W'($urandom());
    if (!off_bubble) begin
      off_op = OP_NONE;
    end else if (off_op == OP_SWEEP && chance(50)) begin
      off_index = BUCKET_INDEX_W'($urandom());
    end
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  // Inputs change after each rising edge
  initial begin
    clear_inputs();
    any_hash    = '0;
    any_size    = SIZE_W'(1);
    any_base    = '0;
    off_hash    = '0;
    rst_n       = 1'b0;
    dense_phase = 1'b1;
    resets      = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    drive_activity();
    drive_offset();

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      sweep_step++;
      if ((cycle % PHASE_CYCLES) == 0) dense_phase = !dense_phase;
      if ($urandom_range(999_999) < RESET_PER_MILLION) begin
        rst_n = 1'b0;
        resets++;
        clear_inputs();
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #1 rst_n = 1'b1;
      end
      drive_activity();
      drive_offset();
    end

    $display("%0d cycles, %0d resets", CYCLES, resets);
    check_reached();
    $finish;
  end

  // --------------------------------------------------------------------------
  // Reached states
  // --------------------------------------------------------------------------
  int unsigned sets_one_apart;
  int unsigned sets_two_apart;
  int unsigned sets_three_apart;
  int unsigned tests_active;
  int unsigned tests_idle;
  int unsigned reads_clearing;
  int unsigned largest_offsets;
  int unsigned last_buckets;

  always @(posedge clk) begin
    if (rst_n) begin
      sets_one_apart += int'(u_activity.set_after_one);
      sets_two_apart += int'(u_activity.set_after_two);
      sets_three_apart += int'(u_activity.set_after_three);
      tests_active += int'(u_activity.test_active);
      tests_idle += int'(u_activity.test_idle_after_set);
      reads_clearing += int'(u_activity.read_clears_set);
      largest_offsets += int'(u_offset.largest_offset);
      last_buckets += int'(u_offset.last_bucket);
    end
  end

  task automatic expect_reached(string what, int unsigned count, int unsigned least);
    $display("%s: %0d", what, count);
    if (count < least) begin
      $error("%s reached %0d times, fewer than %0d", what, count, least);
    end
  endtask

  task automatic check_reached();
    expect_reached("requests on one row one slot apart", sets_one_apart, 1000);
    expect_reached("requests on one row two slots apart", sets_two_apart, 500);
    expect_reached("requests on one row three slots apart", sets_three_apart, 500);
    expect_reached("conditional writes active behind a request", tests_active, 30);
    expect_reached("conditional writes idle behind a request on the row", tests_idle, 100);
    expect_reached("activity reads that clear a bit set two slots ahead", reads_clearing, 50);
    expect_reached("largest offsets of the largest region", largest_offsets, 5);
    expect_reached("last buckets of a region at the table end", last_buckets, 20);
  endtask

endmodule
