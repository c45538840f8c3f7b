// ============================================================================
// tb_aks_ecmp_activity.sv
// Unit testbench of the activity bits
// ============================================================================

`ifndef AKS_TB_GROUP_COUNT
`define AKS_TB_GROUP_COUNT 1024
`endif

`ifndef AKS_TB_BUCKET_COUNT
`define AKS_TB_BUCKET_COUNT 8192
`endif

module tb_aks_ecmp_activity #(
    parameter int unsigned GROUP_COUNT  = `AKS_TB_GROUP_COUNT,
    parameter int unsigned BUCKET_COUNT = `AKS_TB_BUCKET_COUNT
);

  import aks_ecmp_pkg::*;

  // --------------------------------------------------------------------------
  // Test sizes
  // --------------------------------------------------------------------------
  // A slot on the y_ inputs in cycle c is at B in cycle c + 2, where b_idle_o
  // holds its idle bit, and at R in cycle c + 3, where r_row_o holds its row
  localparam int unsigned IDLE_LATENCY = 2;
  localparam int unsigned ROW_LATENCY = 3;
  localparam int unsigned ROW_COUNT = BUCKET_COUNT / ROW_W;
  localparam int unsigned SWEEP_LENGTH = sweep_length(GROUP_COUNT, BUCKET_COUNT);
  localparam int unsigned INDEX_LIMIT = (GROUP_COUNT > BUCKET_COUNT) ? GROUP_COUNT : BUCKET_COUNT;
  localparam longint unsigned CYCLE_LIMIT = 4_000_000;
  localparam int unsigned DRAIN_SLACK = 16;
  localparam int unsigned MAX_REPORTED = 20;
  localparam int unsigned DISTANCE_MAX = 5;
  localparam int unsigned RUN_REQUESTS = 6;
  localparam int unsigned RANDOM_SLOTS = 150_000;
  localparam int unsigned RESET_SLOTS = 3000;
  localparam int unsigned HOT_ROWS = 3;

  // Slot kinds of the pair sequences
  localparam int PAIR_REQUEST_A = 0;
  localparam int PAIR_REQUEST_B = 1;
  localparam int PAIR_CLEAR_A = 2;
  localparam int PAIR_CLEAR_B = 3;
  localparam int PAIR_READ = 4;
  localparam int PAIR_IF_IDLE_A = 5;
  localparam int PAIR_IF_IDLE_B = 6;
  localparam int PAIR_SWEEP = 7;
  localparam int PAIR_KINDS = 8;

  // Fillers between the slots of a sequence
  localparam int FILL_IDLE = 0;
  localparam int FILL_OTHER_ROW = 1;
  localparam int FILL_NO_GROUP = 2;
  localparam int FILL_BUBBLE = 3;
  localparam int FILL_KINDS = 4;

  typedef logic [ROW_W-1:0] row_t;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  typedef struct {
    slot_t                     slot;
    logic                      group_ok;
    logic [BUCKET_INDEX_W-1:0] bucket;
    logic [CMD_DATA_W-1:0]     data;
  } stim_t;

  // The model's value and which of its bits are known
  typedef struct {
    longint unsigned due;
    row_t            value;
    row_t            known;
    int unsigned     index;
  } expect_t;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic                       clk;
  logic                       rst_n;
  slot_t                      y_slot;
  logic                       y_group_ok;
  logic  [BUCKET_INDEX_W-1:0] y_bucket;
  logic  [    CMD_DATA_W-1:0] y_data;
  logic                       b_idle;
  row_t                       r_row;

  initial clk = 1'b0;
  always #5 clk = !clk;

  aks_ecmp_activity #(
      .BUCKET_COUNT(BUCKET_COUNT)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .y_slot_i    (y_slot),
      .y_group_ok_i(y_group_ok),
      .y_bucket_i  (y_bucket),
      .y_data_i    (y_data),
      .b_idle_o    (b_idle),
      .r_row_o     (r_row)
  );

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------
  // A bit is unknown from reset until a sweep, a clear or a request makes it
  // known, because nothing relies on the RAM's contents after reset
  row_t            model_row         [   ROW_COUNT];
  row_t            model_known       [   ROW_COUNT];
  stim_t           stim_q            [           $];
  expect_t         idle_q            [           $];
  expect_t         row_q             [           $];

  longint unsigned cycle;
  int              passed;
  int              failed;
  int unsigned     reset_cycles;
  bit              in_reset;
  bit              junk_fields;

  // Exercise counts
  longint unsigned last_request      [BUCKET_COUNT];
  bit              requested         [BUCKET_COUNT];
  longint unsigned last_row_request  [   ROW_COUNT];
  bit              row_requested     [   ROW_COUNT];
  longint unsigned last_clear        [   ROW_COUNT];
  row_t            last_clear_mask   [   ROW_COUNT];
  bit              row_cleared       [   ROW_COUNT];
  int unsigned     bit_gap_seen      [DISTANCE_MAX];
  int unsigned     row_gap_seen      [DISTANCE_MAX];
  int unsigned     clear_ahead_seen  [DISTANCE_MAX];
  int unsigned     clear_behind_seen [DISTANCE_MAX];
  int unsigned     active_seen       [DISTANCE_MAX];
  int unsigned     other_bit_seen    [DISTANCE_MAX];
  int unsigned     request_count;
  int unsigned     no_group_count;
  int unsigned     read_count;
  int unsigned     if_idle_count;
  int unsigned     idle_outcomes;
  int unsigned     active_outcomes;
  int unsigned     sweep_count;
  int unsigned     high_sweep_count;
  int unsigned     first_sweep_count;

  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------
  function automatic void fail(input string message);
    failed++;
    if (failed <= MAX_REPORTED) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      fail(message);
    end
  endfunction

  function automatic string counts(input int unsigned values[DISTANCE_MAX]);
    string text;
    text = "";
    foreach (values[index]) begin
      text = {text, (index == 0) ? "" : " ", $sformatf("%0d", values[index])};
    end
    return text;
  endfunction

  // --------------------------------------------------------------------------
  // Slot builders
  // --------------------------------------------------------------------------
  function automatic logic [127:0] random_bits();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic row_t random_row();
    return {$urandom, $urandom};
  endfunction

  function automatic int unsigned random_bucket();
    return $urandom_range(BUCKET_COUNT - 1, 0);
  endfunction

  function automatic int unsigned bucket_of(input int unsigned row, input int unsigned bit_index);
    return row * ROW_W + bit_index;
  endfunction

  // Fields that a slot does not use carry noise when junk_fields is set
  function automatic stim_t base_stim();
    stim_t         item;
    logic  [127:0] noise;
    noise = random_bits();
    if (junk_fields) begin
      item.slot   = slot_t'(noise[$bits(slot_t)-1:0]);
      item.bucket = BUCKET_INDEX_W'($urandom_range(INDEX_LIMIT - 1, 0));
      item.data   = noise[127:64];
    end else begin
      item.slot   = '0;
      item.bucket = '0;
      item.data   = '0;
    end
    item.slot.tag = TAG_W'($urandom);
    item.group_ok = 1'b0;
    return item;
  endfunction

  function automatic stim_t idle();
    stim_t item;
    item            = base_stim();
    item.slot.valid = 1'b0;
    return item;
  endfunction

  function automatic stim_t request(input int unsigned bucket, input bit group_ok);
    stim_t item;
    item             = base_stim();
    item.slot.valid  = 1'b1;
    item.slot.bubble = 1'b0;
    item.group_ok    = group_ok;
    item.bucket      = BUCKET_INDEX_W'(bucket);
    return item;
  endfunction

  function automatic stim_t bubble(input bubble_op_e op, input int unsigned index,
                                   input logic [CMD_DATA_W-1:0] data);
    stim_t item;
    item             = base_stim();
    item.slot.valid  = 1'b1;
    item.slot.bubble = 1'b1;
    item.slot.op     = op;
    item.bucket      = BUCKET_INDEX_W'(index);
    item.data        = data;
    return item;
  endfunction

  function automatic stim_t read_row(input int unsigned row, input row_t mask);
    return bubble(OP_READ_ACTIVITY, row * ROW_W, mask);
  endfunction

  function automatic stim_t if_idle(input int unsigned bucket);
    return bubble(OP_WRITE_IF_IDLE, bucket, {$urandom, $urandom});
  endfunction

  function automatic stim_t sweep(input int unsigned index);
    return bubble(OP_SWEEP, index, junk_fields ? {$urandom, $urandom} : '0);
  endfunction

  // Bubbles that leave the activity bits alone, with an index on the given
  // row and data that would clear it if taken as a mask
  function automatic stim_t other_bubble(input int unsigned row);
    bubble_op_e  op;
    int unsigned index;
    case ($urandom_range(
        4, 0
    ))
      0: op = OP_NONE;
      1: op = OP_WRITE_GROUP;
      2: op = OP_WRITE_BUCKET;
      3: op = OP_SET_HASH;
      default: op = OP_WRITE_BUCKET;
    endcase
    index = ($urandom_range(1, 0) == 0) ? bucket_of(row, $urandom_range(ROW_W - 1, 0)) :
        $urandom_range(INDEX_LIMIT - 1, 0);
    return bubble(op, index, ($urandom_range(1, 0) == 0) ? '1 : {$urandom, $urandom});
  endfunction

  function automatic int unsigned other_row(input int unsigned row);
    int unsigned other;
    other = $urandom_range(ROW_COUNT - 1, 0);
    if (other == row) begin
      other = (row + 1) % ROW_COUNT;
    end
    return other;
  endfunction

  function automatic stim_t filler(input int kind, input int unsigned row);
    int unsigned other;
    other = other_row(row);
    case (kind)
      FILL_OTHER_ROW: begin
        case ($urandom_range(
            2, 0
        ))
          0: return request(bucket_of(other, $urandom_range(ROW_W - 1, 0)), 1'b1);
          1: return read_row(other, random_row());
          default: return if_idle(bucket_of(other, $urandom_range(ROW_W - 1, 0)));
        endcase
      end
      FILL_NO_GROUP: return request(bucket_of(row, $urandom_range(ROW_W - 1, 0)), 1'b0);
      FILL_BUBBLE: return other_bubble(row);
      default: return idle();
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Reference model, a bit array updated in slot order
  // --------------------------------------------------------------------------
  function automatic void model_forget();
    for (int row = 0; row < ROW_COUNT; row++) begin
      model_row[row]     = '0;
      model_known[row]   = '0;
      row_requested[row] = 1'b0;
      row_cleared[row]   = 1'b0;
    end
    for (int bucket = 0; bucket < BUCKET_COUNT; bucket++) begin
      requested[bucket] = 1'b0;
    end
  endfunction

  function automatic void note_request(input int unsigned bucket);
    int unsigned     row;
    longint unsigned distance;
    row = bucket / ROW_W;
    if (requested[bucket]) begin
      distance = cycle - last_request[bucket];
      if (distance >= 1 && distance <= DISTANCE_MAX) begin
        bit_gap_seen[distance-1]++;
      end
    end
    if (row_requested[row] && !(requested[bucket] && last_request[bucket] == last_row_request[row])) begin
      distance = cycle - last_row_request[row];
      if (distance >= 1 && distance <= DISTANCE_MAX) begin
        row_gap_seen[distance-1]++;
      end
    end
    if (row_cleared[row] && last_clear_mask[row][bucket%ROW_W]) begin
      distance = cycle - last_clear[row];
      if (distance >= 1 && distance <= DISTANCE_MAX) begin
        clear_behind_seen[distance-1]++;
      end
    end
    last_request[bucket]  = cycle;
    requested[bucket]     = 1'b1;
    last_row_request[row] = cycle;
    row_requested[row]    = 1'b1;
  endfunction

  function automatic void model_apply(input stim_t item);
    expect_t         expected;
    int unsigned     row;
    int unsigned     bit_index;
    int unsigned     bucket;
    longint unsigned distance;
    row_t            mask;
    if (!item.slot.valid) begin
      return;
    end
    bucket    = item.bucket;
    row       = bucket / ROW_W;
    bit_index = bucket % ROW_W;

    if (!item.slot.bubble) begin
      if (item.group_ok) begin
        request_count++;
        note_request(bucket);
        model_row[row][bit_index]   = 1'b1;
        model_known[row][bit_index] = 1'b1;
      end else begin
        no_group_count++;
      end
      return;
    end

    case (item.slot.op)
      OP_READ_ACTIVITY: begin
        read_count++;
        mask           = item.data;
        expected.due   = cycle + ROW_LATENCY;
        expected.value = model_row[row];
        expected.known = model_known[row];
        expected.index = row;
        row_q.push_back(expected);
        for (int offset = 0; offset < ROW_W; offset++) begin
          if (mask[offset] && requested[bucket_of(row, offset)]) begin
            distance = cycle - last_request[bucket_of(row, offset)];
            if (distance >= 1 && distance <= DISTANCE_MAX) begin
              clear_ahead_seen[distance-1]++;
            end
          end
        end
        model_row[row]       = model_row[row] & ~mask;
        model_known[row]     = model_known[row] | mask;
        last_clear[row]      = cycle;
        last_clear_mask[row] = mask;
        row_cleared[row]     = 1'b1;
      end

      OP_WRITE_IF_IDLE: begin
        if_idle_count++;
        expected.due   = cycle + IDLE_LATENCY;
        expected.value = row_t'(!model_row[row][bit_index]);
        expected.known = row_t'(model_known[row][bit_index]);
        expected.index = bucket;
        idle_q.push_back(expected);
        if (model_known[row][bit_index]) begin
          if (model_row[row][bit_index]) begin
            active_outcomes++;
            distance = cycle - last_request[bucket];
            if (requested[bucket] && distance >= 1 && distance <= DISTANCE_MAX) begin
              active_seen[distance-1]++;
            end
          end else begin
            idle_outcomes++;
            distance = cycle - last_row_request[row];
            if (row_requested[row] && distance >= 1 && distance <= DISTANCE_MAX) begin
              other_bit_seen[distance-1]++;
            end
          end
        end
        model_row[row][bit_index]   = 1'b0;
        model_known[row][bit_index] = 1'b1;
        last_clear[row]             = cycle;
        last_clear_mask[row]        = row_t'(1) << bit_index;
        row_cleared[row]            = 1'b1;
      end

      OP_SWEEP: begin
        sweep_count++;
        if (bucket < BUCKET_COUNT) begin
          model_row[row]   = '0;
          model_known[row] = '1;
        end else begin
          high_sweep_count++;
        end
      end

      default: ;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Driver, on the rising edge as the registers of stage Y
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    stim_t item;
    cycle++;
    if (reset_cycles != 0) begin
      rst_n <= 1'b0;
      in_reset = 1'b1;
      idle_q.delete();
      row_q.delete();
      item = idle();
      reset_cycles--;
    end else begin
      if (in_reset) begin
        rst_n <= 1'b1;
        in_reset = 1'b0;
        model_forget();
        if (stim_q.size() != 0 && stim_q[0].slot.valid && stim_q[0].slot.op == OP_SWEEP) begin
          first_sweep_count++;
        end
      end
      if (stim_q.size() != 0) begin
        item = stim_q.pop_front();
      end else begin
        item = idle();
      end
      model_apply(item);
    end
    y_slot     <= item.slot;
    y_group_ok <= item.group_ok;
    y_bucket   <= item.bucket;
    y_data     <= item.data;
  end

  // --------------------------------------------------------------------------
  // Monitor, on the falling edge
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    expect_t expected;
    if (rst_n === 1'b1) begin
      if (idle_q.size() != 0 && idle_q[0].due == cycle) begin
        expected = idle_q.pop_front();
        if (expected.known[0]) begin
          check(b_idle === expected.value[0], $sformatf(
                "WRITE_BUCKET_IF_IDLE of bucket %0d: b_idle_o %b, expected %b",
                expected.index,
                b_idle,
                expected.value[0]
                ));
        end else begin
          check(!$isunknown(b_idle), $sformatf(
                "WRITE_BUCKET_IF_IDLE of bucket %0d: b_idle_o unknown", expected.index));
        end
      end
      if (row_q.size() != 0 && row_q[0].due == cycle) begin
        expected = row_q.pop_front();
        check(!$isunknown(r_row & expected.known
              ) && (r_row & expected.known) == (expected.value & expected.known), $sformatf(
              "READ_ACTIVITY of row %0d: r_row_o %016h, expected %016h (known bits %016h)",
              expected.index,
              r_row,
              expected.value,
              expected.known
              ));
      end
      if ((idle_q.size() != 0 && idle_q[0].due < cycle) ||
          (row_q.size() != 0 && row_q[0].due < cycle)) begin
        fail("expected output skipped");
        idle_q.delete();
        row_q.delete();
      end
    end
    if (cycle > CYCLE_LIMIT) begin
      fail("cycle limit reached");
      $display("%0d passed, %0d failed", passed, failed);
      $display("TEST FAILED");
      $fatal(1, "activity test hangs");
    end
  end

  // --------------------------------------------------------------------------
  // Sequence helpers
  // --------------------------------------------------------------------------
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // The reset starts at the next rising edge. Slots queued before the call
  // wait and enter from the first cycle out of reset. A reset lasts at least
  // two edges, as the block's reset synchronizer delivers it.
  task automatic apply_reset(input int unsigned length);
    reset_cycles = length;
    while (reset_cycles != 0 || in_reset) begin
      @(posedge clk);
    end
  endtask

  task automatic drain(input string phase);
    longint unsigned limit;
    limit = cycle + stim_q.size() + ROW_LATENCY + DRAIN_SLACK;
    while (stim_q.size() != 0 || idle_q.size() != 0 || row_q.size() != 0) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf("%s did not drain", phase));
        return;
      end
    end
    wait_cycles(2);
  endtask

  // The block's sweep: one slot per cycle with index 0, 1, 2, ...
  function automatic void queue_sweep();
    for (int index = 0; index < SWEEP_LENGTH; index++) begin
      stim_q.push_back(sweep(index));
    end
  endfunction

  // Every row read, and cleared where asked, so that the model and the RAM
  // must agree on every bit
  task automatic read_all(input bit clear, input string phase);
    for (int row = 0; row < ROW_COUNT; row++) begin
      stim_q.push_back(read_row(row, clear ? '1 : '0));
      if ($urandom_range(3, 0) == 0) begin
        stim_q.push_back(idle());
      end
    end
    drain(phase);
  endtask

  // Every known bit set, so that a lost clear shows
  function automatic void check_known(input string phase);
    for (int row = 0; row < ROW_COUNT; row++) begin
      check(model_known[row] == '1, $sformatf(
            "%s: row %0d has unknown bits after the sweep", phase, row));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  // Rows written through requests, then the sweep: every row must read zero
  task automatic phase_sweep_clears(input string phase);
    for (int row = 0; row < ROW_COUNT; row++) begin
      for (int count = 0; count < 4; count++) begin
        stim_q.push_back(request(bucket_of(row, $urandom_range(ROW_W - 1, 0)), 1'b1));
      end
    end
    queue_sweep();
    read_all(1'b0, phase);
    check_known(phase);
  endtask

  // Sweep slots with indices at and above BUCKET_COUNT, which builds with
  // more groups than buckets issue, leave every row alone
  task automatic phase_high_sweep();
    if (SWEEP_LENGTH <= BUCKET_COUNT) begin
      return;
    end
    for (int row = 0; row < ROW_COUNT; row++) begin
      stim_q.push_back(request(bucket_of(row, $urandom_range(ROW_W - 1, 0)), 1'b1));
      stim_q.push_back(request(bucket_of(row, $urandom_range(ROW_W - 1, 0)), 1'b1));
    end
    for (int index = BUCKET_COUNT; index < SWEEP_LENGTH; index++) begin
      stim_q.push_back(sweep(index));
    end
    read_all(1'b1, "sweep above the buckets");
  endtask

  function automatic stim_t pair_slot(input int kind, input int unsigned row,
                                      input int unsigned bit_a, input int unsigned bit_b);
    case (kind)
      PAIR_REQUEST_A: return request(bucket_of(row, bit_a), 1'b1);
      PAIR_REQUEST_B: return request(bucket_of(row, bit_b), 1'b1);
      PAIR_CLEAR_A: return read_row(row, row_t'(1) << bit_a);
      PAIR_CLEAR_B: return read_row(row, row_t'(1) << bit_b);
      PAIR_READ: return read_row(row, '0);
      PAIR_IF_IDLE_A: return if_idle(bucket_of(row, bit_a));
      PAIR_IF_IDLE_B: return if_idle(bucket_of(row, bit_b));
      default: return sweep(bucket_of(row, $urandom_range(ROW_W - 1, 0)));
    endcase
  endfunction

  // Every ordered pair of slot kinds on one row, one to DISTANCE_MAX slots
  // apart, behind a random state of the row and followed by a third slot
  // at the same distance, then the row read twice
  task automatic phase_pairs();
    int unsigned row;
    int unsigned bit_a;
    int unsigned bit_b;
    int unsigned lead;
    for (int distance = 1; distance <= DISTANCE_MAX; distance++) begin
      for (int first = 0; first < PAIR_KINDS; first++) begin
        for (int second = 0; second < PAIR_KINDS; second++) begin
          for (int fill_kind = 0; fill_kind < FILL_KINDS; fill_kind++) begin
            row   = ($urandom_range(3, 0) == 0) ? ROW_COUNT - 1 : $urandom_range(ROW_COUNT - 1, 0);
            bit_a = $urandom_range(ROW_W - 1, 0);
            bit_b = ($urandom_range(1, 0) == 0) ? bit_a : $urandom_range(ROW_W - 1, 0);

            // Start state: bits a and b each set or clear
            stim_q.push_back(read_row(row, ($urandom_range(1, 0) == 0) ? '1 : random_row()));
            if ($urandom_range(1, 0) == 0) begin
              stim_q.push_back(request(bucket_of(row, bit_a), 1'b1));
            end
            if ($urandom_range(1, 0) == 0) begin
              stim_q.push_back(request(bucket_of(row, bit_b), 1'b1));
            end
            lead = $urandom_range(DISTANCE_MAX, 0);
            for (int fill = 0; fill < lead; fill++) begin
              stim_q.push_back(filler(fill_kind, row));
            end

            stim_q.push_back(pair_slot(first, row, bit_a, bit_b));
            for (int fill = 1; fill < distance; fill++) begin
              stim_q.push_back(filler(fill_kind, row));
            end
            stim_q.push_back(pair_slot(second, row, bit_a, bit_b));
            for (int fill = 1; fill < distance; fill++) begin
              stim_q.push_back(filler(fill_kind, row));
            end
            stim_q.push_back(pair_slot($urandom_range(PAIR_SWEEP - 1, 0), row, bit_a, bit_b));
            stim_q.push_back(read_row(row, '0));
            stim_q.push_back(if_idle(bucket_of(row, bit_a)));
            stim_q.push_back(if_idle(bucket_of(row, bit_b)));
            stim_q.push_back(read_row(row, '1));
          end
        end
        drain("pairs");
      end
    end
  endtask

  // Requests on one bucket at every spacing, each spacing filled with each
  // filler kind, with the bit cleared and read between runs
  task automatic phase_spacing();
    int unsigned row;
    int unsigned bucket;
    for (int distance = 1; distance <= DISTANCE_MAX; distance++) begin
      for (int fill_kind = 0; fill_kind < FILL_KINDS; fill_kind++) begin
        for (int trial = 0; trial < 6; trial++) begin
          row    = $urandom_range(ROW_COUNT - 1, 0);
          bucket = bucket_of(row, $urandom_range(ROW_W - 1, 0));
          stim_q.push_back(read_row(row, '1));
          for (int count = 0; count < 6; count++) begin
            stim_q.push_back(request(bucket, 1'b1));
            for (int fill = 1; fill < distance; fill++) begin
              stim_q.push_back(filler(fill_kind, row));
            end
            // A clear of the bit or of the others now and then
            case ($urandom_range(
                5, 0
            ))
              0: stim_q.push_back(read_row(row, row_t'(1) << (bucket % ROW_W)));
              1: stim_q.push_back(read_row(row, ~(row_t'(1) << (bucket % ROW_W))));
              2: stim_q.push_back(if_idle(bucket));
              default: ;
            endcase
          end
          stim_q.push_back(read_row(row, '0));
          stim_q.push_back(read_row(row, '1));
          stim_q.push_back(read_row(row, '0));
        end
      end
    end
    drain("spacing");
  endtask

  // A run of requests on one row with one READ_ACTIVITY at every place in
  // it, its mask meeting bits of the run
  task automatic phase_clear_offsets();
    stim_t       run  [           $];
    int unsigned row;
    int unsigned bits [RUN_REQUESTS];
    row_t        mask;
    for (int spacing = 1; spacing <= 4; spacing++) begin
      for (int mask_kind = 0; mask_kind < 5; mask_kind++) begin
        for (int trial = 0; trial < 3; trial++) begin
          row = (trial == 0) ? 0 : $urandom_range(ROW_COUNT - 1, 0);
          foreach (bits[index]) begin
            bits[index] = (index % 2 == 1) ? bits[index-1] : $urandom_range(ROW_W - 1, 0);
          end
          run.delete();
          foreach (bits[index]) begin
            run.push_back(request(bucket_of(row, bits[index]), 1'b1));
            for (int fill = 1; fill < spacing; fill++) begin
              run.push_back(($urandom_range(1, 0) == 0) ? idle() : request(
                            bucket_of(row, $urandom_range(ROW_W - 1, 0)), 1'b1));
            end
          end
          for (int place = 0; place <= run.size(); place++) begin
            case (mask_kind)
              0: mask = '1;
              1: mask = '0;
              2: mask = row_t'(1) << bits[0];
              3: begin
                mask = '0;
                foreach (bits[index]) mask[bits[index]] = 1'b1;
              end
              default: mask = random_row() | (row_t'(1) << bits[2]);
            endcase
            stim_q.push_back(read_row(row, '1));
            for (int position = 0; position < run.size(); position++) begin
              if (position == place) begin
                stim_q.push_back(read_row(row, mask));
              end
              stim_q.push_back(run[position]);
            end
            if (place == run.size()) begin
              stim_q.push_back(read_row(row, mask));
            end
            stim_q.push_back(request(bucket_of(row, bits[0]), 1'b1));
            stim_q.push_back(read_row(row, '0));
            stim_q.push_back(read_row(row, '1));
          end
          drain("clear offsets");
        end
      end
    end
  endtask

  // WRITE_BUCKET_IF_IDLE on a bucket read one to four slots ahead of it, on
  // another bucket of the row, and with requests only behind it
  task automatic phase_if_idle();
    int unsigned row;
    int unsigned bucket;
    int unsigned other;
    for (int distance = 1; distance <= 4; distance++) begin
      for (int fill_kind = 0; fill_kind < FILL_KINDS; fill_kind++) begin
        for (int trial = 0; trial < 8; trial++) begin
          row    = $urandom_range(ROW_COUNT - 1, 0);
          bucket = bucket_of(row, $urandom_range(ROW_W - 1, 0));
          do begin
            other = bucket_of(row, $urandom_range(ROW_W - 1, 0));
          end while (other == bucket);
          stim_q.push_back(read_row(row, '1));
          for (int fill = 0; fill < 4; fill++) stim_q.push_back(filler(fill_kind, row));

          // Read ahead: ACTIVE, then idle on the retry and on the other bucket
          stim_q.push_back(request(bucket, 1'b1));
          for (int fill = 1; fill < distance; fill++) begin
            stim_q.push_back(filler(fill_kind, row));
          end
          stim_q.push_back(if_idle(bucket));
          stim_q.push_back(if_idle(other));
          stim_q.push_back(if_idle(bucket));

          // Read only behind: idle
          for (int fill = 0; fill < 4; fill++) stim_q.push_back(filler(fill_kind, row));
          stim_q.push_back(if_idle(bucket));
          for (int fill = 1; fill < distance; fill++) begin
            stim_q.push_back(filler(fill_kind, row));
          end
          stim_q.push_back(request(bucket, 1'b1));
          stim_q.push_back(if_idle(other));

          // The other bucket read ahead: the bucket stays idle
          stim_q.push_back(request(other, 1'b1));
          for (int fill = 1; fill < distance; fill++) begin
            stim_q.push_back(filler(fill_kind, row));
          end
          stim_q.push_back(if_idle(bucket));
          stim_q.push_back(if_idle(other));
          stim_q.push_back(read_row(row, '0));
        end
        drain("conditional writes");
      end
    end
  endtask

  // Requests whose group is not valid set nothing, even on a bit in flight
  task automatic phase_no_group();
    int unsigned row;
    int unsigned bucket;
    for (int trial = 0; trial < 200; trial++) begin
      row    = $urandom_range(ROW_COUNT - 1, 0);
      bucket = bucket_of(row, $urandom_range(ROW_W - 1, 0));
      stim_q.push_back(read_row(row, '1));
      for (int count = 0; count < 8; count++) begin
        stim_q.push_back(request(
                         ($urandom_range(
                             1, 0
                         ) == 0) ? bucket : bucket_of(
                             row, $urandom_range(ROW_W - 1, 0)
                         ),
                         1'b0
                         ));
      end
      stim_q.push_back(if_idle(bucket));
      stim_q.push_back(request(bucket, 1'b0));
      stim_q.push_back(read_row(row, '0));
      stim_q.push_back(request(bucket, 1'b1));
      stim_q.push_back(request(bucket, 1'b0));
      stim_q.push_back(read_row(row, row_t'(1) << (bucket % ROW_W)));
      stim_q.push_back(request(bucket, 1'b0));
      stim_q.push_back(if_idle(bucket));
    end
    drain("requests without a group");
  endtask

  // Random slots, most of them on a few hot rows so that slots on one row
  // often meet within the forwarding window
  function automatic void queue_random(input int unsigned slots);
    int unsigned hot  [HOT_ROWS];
    int unsigned pick;
    int unsigned row;
    hot[0] = 0;
    hot[1] = ROW_COUNT - 1;
    for (int index = 2; index < HOT_ROWS; index++) begin
      hot[index] = $urandom_range(ROW_COUNT - 1, 0);
    end
    for (int count = 0; count < slots; count++) begin
      row = ($urandom_range(9, 0) == 0) ? $urandom_range(ROW_COUNT - 1, 0) :
          hot[$urandom_range(HOT_ROWS-1, 0)];
      pick = $urandom_range(99, 0);
      if (pick < 45) begin
        // Bits near the bottom of the row meet more often
        stim_q.push_back(request(
                         bucket_of(
                             row,
                             ($urandom_range(
                                 1, 0
                             ) == 0) ? $urandom_range(
                                 3, 0
                             ) : $urandom_range(
                                 ROW_W - 1, 0)
                         ),
                         1'b1
                         ));
      end else if (pick < 52) begin
        stim_q.push_back(request(bucket_of(row, $urandom_range(ROW_W - 1, 0)), 1'b0));
      end else if (pick < 62) begin
        stim_q.push_back(idle());
      end else if (pick < 72) begin
        case ($urandom_range(
            4, 0
        ))
          0: stim_q.push_back(read_row(row, '0));
          1: stim_q.push_back(read_row(row, '1));
          2: stim_q.push_back(read_row(row, row_t'(1) << $urandom_range(3, 0)));
          default: stim_q.push_back(read_row(row, random_row()));
        endcase
      end else if (pick < 84) begin
        stim_q.push_back(if_idle(
                         bucket_of(
                             row,
                             ($urandom_range(
                                 1, 0
                             ) == 0) ? $urandom_range(
                                 3, 0
                             ) : $urandom_range(
                                 ROW_W - 1, 0))
                         ));
      end else if (pick < 86) begin
        stim_q.push_back(sweep(bucket_of(row, $urandom_range(ROW_W - 1, 0))));
      end else begin
        stim_q.push_back(other_bubble(row));
      end
    end
  endfunction

  task automatic phase_random(input int unsigned slots, input string phase);
    queue_random(slots);
    drain(phase);
    read_all(1'b0, phase);
    read_all(1'b1, phase);
  endtask

  // Reset under traffic: the sweep enters in the first cycle out of reset
  // and every row must read zero after it
  task automatic phase_reset_traffic(input int unsigned trials);
    for (int trial = 0; trial < trials; trial++) begin
      queue_random(RESET_SLOTS);
      wait_cycles($urandom_range(RESET_SLOTS / 2, 2));
      stim_q.delete();
      queue_sweep();
      queue_random(200);
      apply_reset($urandom_range(4, 2));
      drain("reset under traffic");
      read_all(1'b0, "reset under traffic");
      read_all(1'b1, "reset under traffic");
      check_known("reset under traffic");
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    rst_n             = 1'b1;
    in_reset          = 1'b1;
    y_slot            = '0;
    y_group_ok        = 1'b0;
    y_bucket          = '0;
    y_data            = '0;
    cycle             = 0;
    passed            = 0;
    failed            = 0;
    reset_cycles      = 4;
    junk_fields       = 1'b0;
    request_count     = 0;
    no_group_count    = 0;
    read_count        = 0;
    if_idle_count     = 0;
    idle_outcomes     = 0;
    active_outcomes   = 0;
    sweep_count       = 0;
    high_sweep_count  = 0;
    first_sweep_count = 0;
    for (int index = 0; index < DISTANCE_MAX; index++) begin
      bit_gap_seen[index]      = 0;
      row_gap_seen[index]      = 0;
      clear_ahead_seen[index]  = 0;
      clear_behind_seen[index] = 0;
      active_seen[index]       = 0;
      other_bit_seen[index]    = 0;
    end
    model_forget();

    // Reset falls after time 0, so that every simulator sees the edge. The
    // sweep is queued to enter in the first cycle out of reset.
    #1 rst_n = 1'b0;
    queue_sweep();
    while (reset_cycles != 0 || in_reset) begin
      @(posedge clk);
    end
    drain("first sweep");
    check_known("first sweep");
    read_all(1'b0, "first sweep");

    phase_sweep_clears("sweep over set rows");
    phase_high_sweep();
    phase_spacing();
    phase_pairs();
    phase_clear_offsets();
    phase_if_idle();
    phase_no_group();
    phase_random(RANDOM_SLOTS / 2, "random");
    phase_reset_traffic(3);

    // Fields that slots do not use carry noise from here on
    junk_fields = 1'b1;
    phase_spacing();
    phase_if_idle();
    phase_random(RANDOM_SLOTS / 2, "random with noise");
    phase_reset_traffic(2);
    phase_sweep_clears("sweep over set rows with noise");

    $display("requests %0d, without a group %0d, activity reads %0d, sweep slots %0d (%0d high)",
             request_count, no_group_count, read_count, sweep_count, high_sweep_count);
    $display("conditional writes %0d: idle %0d, active %0d", if_idle_count, idle_outcomes,
             active_outcomes);
    $display("request gaps 1..%0d on one bit: %s, on one row: %s", DISTANCE_MAX, counts(
             bit_gap_seen), counts(row_gap_seen));
    $display("clears meeting a request 1..%0d slots ahead: %s, behind: %s", DISTANCE_MAX, counts(
             clear_ahead_seen), counts(clear_behind_seen));
    $display("ACTIVE with the request 1..%0d slots ahead: %s", DISTANCE_MAX, counts(active_seen));
    $display("idle with a request on another bit 1..%0d slots ahead: %s", DISTANCE_MAX, counts(
             other_bit_seen));

    // Exercise checks
    for (int index = 0; index < DISTANCE_MAX; index++) begin
      check(bit_gap_seen[index] >= 100, $sformatf(
            "requests %0d slots apart on one bit only %0d times", index + 1, bit_gap_seen[index]));
      check(row_gap_seen[index] >= 100, $sformatf(
            "requests %0d slots apart on one row only %0d times", index + 1, row_gap_seen[index]));
      check(clear_ahead_seen[index] >= 50, $sformatf(
            "clear %0d slots behind a request of its bit only %0d times",
            index + 1,
            clear_ahead_seen[index]
            ));
      check(clear_behind_seen[index] >= 50, $sformatf(
            "request %0d slots behind a clear of its bit only %0d times",
            index + 1,
            clear_behind_seen[index]
            ));
      check(active_seen[index] >= 30, $sformatf(
            "ACTIVE with the request %0d slots ahead only %0d times", index + 1, active_seen[index]
            ));
      check(other_bit_seen[index] >= 30, $sformatf(
            "idle with another bit requested %0d slots ahead only %0d times",
            index + 1,
            other_bit_seen[index]
            ));
    end
    check(SWEEP_LENGTH <= BUCKET_COUNT || high_sweep_count >= SWEEP_LENGTH - BUCKET_COUNT,
          "no sweep slot above the buckets");
    check(first_sweep_count >= 6, "too few sweeps in the first cycle after reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1, "activity test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
