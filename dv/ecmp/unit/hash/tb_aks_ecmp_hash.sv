// ============================================================================
// tb_aks_ecmp_hash.sv
// Unit testbench of the flow hash
// ============================================================================

module tb_aks_ecmp_hash;

  import aks_ecmp_pkg::*;

  // --------------------------------------------------------------------------
  // Test sizes
  // --------------------------------------------------------------------------
  // A slot on the i_ inputs in cycle c has its hash on x_hash_o in cycle c + 2
  localparam int unsigned HASH_LATENCY = 2;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned DRAIN_SLACK = 16;
  localparam int unsigned MAX_REPORTED = 20;
  localparam int unsigned SELF_TEST_MESSAGES = 2000;
  localparam int unsigned RANDOM_FLOWS = 20_000;
  localparam int unsigned SEED_FLOWS = 600;
  localparam int unsigned ENABLE_FLOWS = 150;
  localparam int unsigned FRAGMENT_FLOWS = 100;
  localparam int unsigned SET_HASH_TRIALS = 300;
  localparam int unsigned MIXED_SLOTS = 40_000;
  localparam int unsigned RESET_SLOTS = 1500;
  localparam int unsigned NEIGHBOUR_MAX = 4;

  // Reference constants, typed in from the definition of CRC-32C and the mix
  localparam logic [31:0] REF_POLY = 32'h1EDC_6F41;
  localparam logic [31:0] REF_POLY_REFLECTED = 32'h82F6_3B78;
  localparam logic [31:0] REF_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] REF_XOR_OUT = 32'hFFFF_FFFF;
  localparam logic [31:0] REF_CHECK = 32'hE306_9283;
  localparam logic [31:0] REF_MIX = 32'h9E37_79B1;
  localparam logic [4:0] REF_ENABLE_RESET = 5'h1F;
  localparam logic [31:0] REF_SEED_RESET = 32'h0;

  // Worked example of the interface specification, section 3.2: 10.0.0.1 to
  // 192.168.1.2, ports 12345 and 80, protocol 6, under four settings
  localparam flow_t EXAMPLE_FLOW = {32'h0A00_0001, 32'hC0A8_0102, 16'd12345, 16'd80, 8'd6};
  localparam int unsigned EXAMPLE_COUNT = 4;
  localparam logic [31:0] EXAMPLE_SEED[EXAMPLE_COUNT] = '{32'h0, 32'h1234_ABCD, 32'h0, 32'h0};
  localparam logic [4:0] EXAMPLE_ENABLES[EXAMPLE_COUNT] = '{5'h1F, 5'h1F, 5'h1F, 5'h03};
  localparam logic EXAMPLE_FRAGMENT[EXAMPLE_COUNT] = '{1'b0, 1'b0, 1'b1, 1'b0};
  localparam logic [31:0] EXAMPLE_CRC[EXAMPLE_COUNT] = '{
      32'h4D72_3419,
      32'h4D72_3419,
      32'h0C6A_BBF0,
      32'h2ACB_5C18
  };
  localparam logic [15:0] EXAMPLE_HASH[EXAMPLE_COUNT] = '{16'h25F4, 16'h6FEB, 16'h8930, 16'h4E4A};

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  typedef logic [7:0] message_t[$];

  typedef struct {
    slot_t                 slot;
    flow_t flow;
    logic                  fragment;
    logic [CMD_DATA_W-1:0] data;
  } stim_t;

  typedef struct {
    longint unsigned   due;
    logic [HASH_W-1:0] hash;
    flow_t flow;
    logic              fragment;
    logic [4:0]        enables;
    logic [31:0]       seed;
  } expect_t;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  slot_t                  i_slot;
  flow_t                  i_flow;
  logic                   i_fragment;
  logic  [CMD_DATA_W-1:0] i_data;
  logic  [    HASH_W-1:0] x_hash;

  initial clk = 1'b0;
  always #5 clk = !clk;

  aks_ecmp_hash dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .i_slot_i    (i_slot),
      .i_flow_i    (i_flow),
      .i_fragment_i(i_fragment),
      .i_data_i    (i_data),
      .x_hash_o    (x_hash)
  );

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------
  logic            [ 4:0] model_enables;
  logic            [31:0] model_seed;
  stim_t                  stim_q                [            $];
  expect_t                expect_q              [            $];

  longint unsigned        cycle;
  int                     passed;
  int                     failed;
  int unsigned            reset_cycles;
  bit                     in_reset;
  bit                     junk_fields;
  logic            [15:0] last_hash;

  // Exercise counts
  int unsigned            request_count;
  int unsigned            fragment_count;
  int unsigned            set_hash_count;
  int unsigned            other_bubble_count;
  int unsigned            first_slot_count;
  int unsigned            enable_seen           [           32];
  int unsigned            fragment_enable_seen  [           32];
  int unsigned            ahead_seen            [NEIGHBOUR_MAX];
  int unsigned            behind_seen           [NEIGHBOUR_MAX];
  int unsigned            ahead_sensitive;
  int unsigned            behind_sensitive;
  int unsigned            seed_zero_count;
  int unsigned            seed_ones_count;
  longint unsigned        last_request_cycle;
  logic            [ 4:0] last_request_enables;
  logic            [31:0] last_request_seed;
  flow_t                  last_request_flow;
  logic                   last_request_fragment;
  bit                     request_before;
  longint unsigned        last_set_cycle;
  logic            [ 4:0] old_enables;
  logic            [31:0] old_seed;
  bit                     set_before;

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

  // --------------------------------------------------------------------------
  // Reference CRC-32C, bit by bit
  // --------------------------------------------------------------------------
  function automatic logic [31:0] reflect32(input logic [31:0] value);
    logic [31:0] result;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      result[bit_index] = value[31-bit_index];
    end
    return result;
  endfunction

  function automatic logic [7:0] reflect8(input logic [7:0] value);
    logic [7:0] result;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      result[bit_index] = value[7-bit_index];
    end
    return result;
  endfunction

  // Reflected form: each byte enters least significant bit first
  function automatic logic [31:0] crc32c(input message_t message);
    logic [31:0] crc;
    crc = REF_INIT;
    foreach (message[index]) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc[0] ^ message[index][bit_index]) begin
          crc = (crc >> 1) ^ REF_POLY_REFLECTED;
        end else begin
          crc = crc >> 1;
        end
      end
    end
    return crc ^ REF_XOR_OUT;
  endfunction

  // Same CRC the long way round, only to cross-check the reflected form
  function automatic logic [31:0] crc32c_msb_first(input message_t message);
    logic [31:0] crc;
    logic [ 7:0] data;
    crc = REF_INIT;
    foreach (message[index]) begin
      data = reflect8(message[index]);
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        if (crc[31] ^ data[bit_index]) begin
          crc = (crc << 1) ^ REF_POLY;
        end else begin
          crc = crc << 1;
        end
      end
    end
    return reflect32(crc) ^ REF_XOR_OUT;
  endfunction

  // --------------------------------------------------------------------------
  // Reference hash
  // --------------------------------------------------------------------------
  // Thirteen bytes in network order, disabled fields and a fragment's ports
  // as zeros
  function automatic message_t flow_message(input flow_t flow, input logic fragment,
                                            input logic [4:0] enables);
    message_t    message;
    logic [31:0] src_addr;
    logic [31:0] dst_addr;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [ 7:0] protocol;
    src_addr = enables[0] ? flow.src_addr : '0;
    dst_addr = enables[1] ? flow.dst_addr : '0;
    src_port = (enables[2] && !fragment) ? flow.src_port : '0;
    dst_port = (enables[3] && !fragment) ? flow.dst_port : '0;
    protocol = enables[4] ? flow.protocol : '0;
    for (int byte_index = 3; byte_index >= 0; byte_index--) begin
      message.push_back(src_addr[8*byte_index+:8]);
    end
    for (int byte_index = 3; byte_index >= 0; byte_index--) begin
      message.push_back(dst_addr[8*byte_index+:8]);
    end
    message.push_back(src_port[15:8]);
    message.push_back(src_port[7:0]);
    message.push_back(dst_port[15:8]);
    message.push_back(dst_port[7:0]);
    message.push_back(protocol);
    return message;
  endfunction

  function automatic logic [15:0] mix(input logic [31:0] crc, input logic [31:0] seed);
    logic [63:0] product;
    product = 64'(crc ^ seed) * 64'(REF_MIX);
    return product[31:16];
  endfunction

  function automatic logic [15:0] reference_hash(
      input flow_t flow, input logic fragment, input logic [4:0] enables, input logic [31:0] seed);
    return mix(crc32c(flow_message(flow, fragment, enables)), seed);
  endfunction

  // --------------------------------------------------------------------------
  // Self-test of the reference
  // --------------------------------------------------------------------------
  // The published check value, the reflected polynomial, and the two forms
  // of the CRC on random messages. None of it touches the DUT.
  function automatic void self_test();
    message_t message;
    logic [31:0] crc;
    logic [63:0] product;
    string text;
    text = "123456789";
    message.delete();
    for (int index = 0; index < text.len(); index++) begin
      message.push_back(text[index]);
    end
    crc = crc32c(message);
    check(crc == REF_CHECK, $sformatf(
          "reference CRC-32C of \"123456789\" is %08h, expected %08h", crc, REF_CHECK));
    crc = crc32c_msb_first(message);
    check(crc == REF_CHECK, $sformatf(
          "MSB-first CRC-32C of \"123456789\" is %08h, expected %08h", crc, REF_CHECK));
    check(reflect32(REF_POLY) == REF_POLY_REFLECTED, "reflected polynomial does not match");

    // Empty message: the initial value inverted
    message.delete();
    check(crc32c(message) == 32'h0, "reference CRC-32C of no bytes is not zero");

    for (int trial = 0; trial < SELF_TEST_MESSAGES; trial++) begin
      message.delete();
      repeat ($urandom_range(20, 1)) message.push_back(8'($urandom));
      check(crc32c(message) == crc32c_msb_first(message), $sformatf(
            "reference CRC forms disagree on a %0d-byte message", message.size()));
    end

    for (int index = 0; index < EXAMPLE_COUNT; index++) begin
      crc = crc32c(flow_message(EXAMPLE_FLOW, EXAMPLE_FRAGMENT[index], EXAMPLE_ENABLES[index]));
      check(crc == EXAMPLE_CRC[index], $sformatf(
            "worked example %0d: reference CRC %08h, expected %08h", index, crc, EXAMPLE_CRC[index]
            ));
      check(reference_hash(
            EXAMPLE_FLOW, EXAMPLE_FRAGMENT[index], EXAMPLE_ENABLES[index], EXAMPLE_SEED[index]
            ) == EXAMPLE_HASH[index], $sformatf(
            "worked example %0d: reference hash differs from %04h", index, EXAMPLE_HASH[index]));
    end

    // The mix keeps the low 32 bits of the product and takes bits 31:16
    product = 64'(32'hFFFF_FFFF) * 64'(REF_MIX);
    check(mix(32'hFFFF_FFFF, 32'h0) == product[31:16], "mix of all ones");
    check(mix(32'h1234_5678, 32'h1234_5678) == 16'h0, "mix of equal CRC and seed is not zero");
    check(mix(32'h0000_0001, 32'h0) == REF_MIX[31:16], "mix of one");
  endfunction

  // --------------------------------------------------------------------------
  // Slot builders
  // --------------------------------------------------------------------------
  function automatic logic [127:0] random_bits();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic flow_t random_flow();
    logic [127:0] bits;
    bits = random_bits();
    return flow_t'(bits[$bits(flow_t)-1:0]);
  endfunction

  // Fields that a slot does not use carry noise when junk_fields is set
  function automatic stim_t base_stim();
    stim_t         item;
    logic  [127:0] noise;
    noise = random_bits();
    if (junk_fields) begin
      item.slot     = slot_t'(noise[$bits(slot_t)-1:0]);
      item.flow     = random_flow();
      item.fragment = 1'($urandom);
      item.data     = noise[127:64];
    end else begin
      item.slot     = '0;
      item.flow     = '0;
      item.fragment = 1'b0;
      item.data     = '0;
    end
    item.slot.tag = TAG_W'($urandom);
    return item;
  endfunction

  function automatic stim_t idle();
    stim_t item;
    item            = base_stim();
    item.slot.valid = 1'b0;
    return item;
  endfunction

  function automatic stim_t request(input flow_t flow, input logic fragment);
    stim_t item;
    item             = base_stim();
    item.slot.valid  = 1'b1;
    item.slot.bubble = 1'b0;
    item.flow        = flow;
    item.fragment    = fragment;
    if (!junk_fields) begin
      item.data = {$urandom, $urandom};
    end
    return item;
  endfunction

  // Bits above the enables are left as noise
  function automatic stim_t set_hash(input logic [4:0] enables, input logic [31:0] seed);
    stim_t item;
    item             = base_stim();
    item.slot.valid  = 1'b1;
    item.slot.bubble = 1'b1;
    item.slot.op     = OP_SET_HASH;
    item.data        = {$urandom, $urandom};
    item.data[36:32] = enables;
    item.data[31:0]  = seed;
    item.flow        = random_flow();
    item.fragment    = 1'($urandom);
    return item;
  endfunction

  // Any other bubble, with data that would change the hash settings if taken
  function automatic stim_t other_bubble();
    stim_t      item;
    bubble_op_e op;
    do begin
      op = bubble_op_e'($urandom_range(6, 0));
    end while (op == OP_SET_HASH);
    item             = base_stim();
    item.slot.valid  = 1'b1;
    item.slot.bubble = 1'b1;
    item.slot.op     = op;
    item.data        = {$urandom, $urandom};
    item.flow        = random_flow();
    item.fragment    = 1'($urandom);
    return item;
  endfunction

  // --------------------------------------------------------------------------
  // Reference model, applied in slot order
  // --------------------------------------------------------------------------
  function automatic void model_reset();
    model_enables  = REF_ENABLE_RESET;
    model_seed     = REF_SEED_RESET;
    request_before = 1'b0;
    set_before     = 1'b0;
  endfunction

  function automatic bit changes_hash(input flow_t flow, input logic fragment,
                                      input logic [4:0] enables_a, input logic [31:0] seed_a,
                                      input logic [4:0] enables_b, input logic [31:0] seed_b);
    return reference_hash(flow, fragment, enables_a, seed_a) !=
        reference_hash(flow, fragment, enables_b, seed_b);
  endfunction

  function automatic void model_apply(input stim_t item);
    expect_t         expected;
    longint unsigned distance;
    if (!item.slot.valid) begin
      return;
    end

    if (item.slot.bubble && item.slot.op == OP_SET_HASH) begin
      set_hash_count++;
      old_enables    = model_enables;
      old_seed       = model_seed;
      model_enables  = item.data[36:32];
      model_seed     = item.data[31:0];
      last_set_cycle = cycle;
      set_before     = 1'b1;

      // Request ahead of the bubble, and whether the new settings would
      // have given it another hash
      if (request_before) begin
        distance = cycle - last_request_cycle;
        if (distance >= 1 && distance <= NEIGHBOUR_MAX) begin
          ahead_seen[distance-1]++;
          if (distance == 1 && changes_hash(
                  last_request_flow,
                  last_request_fragment,
                  last_request_enables,
                  last_request_seed,
                  model_enables,
                  model_seed
              )) begin
            ahead_sensitive++;
          end
        end
      end
      return;
    end

    if (item.slot.bubble) begin
      other_bubble_count++;
      return;
    end

    expected.due      = cycle + HASH_LATENCY;
    expected.flow     = item.flow;
    expected.fragment = item.fragment;
    expected.enables  = model_enables;
    expected.seed     = model_seed;
    expected.hash     = reference_hash(item.flow, item.fragment, model_enables, model_seed);
    expect_q.push_back(expected);

    request_count++;
    enable_seen[model_enables]++;
    if (item.fragment) begin
      fragment_count++;
      fragment_enable_seen[model_enables]++;
    end
    if (model_seed == 32'h0) begin
      seed_zero_count++;
    end
    if (model_seed == 32'hFFFF_FFFF) begin
      seed_ones_count++;
    end
    if (set_before) begin
      distance = cycle - last_set_cycle;
      if (distance >= 1 && distance <= NEIGHBOUR_MAX) begin
        behind_seen[distance-1]++;
        if (distance == 1 && changes_hash(
                item.flow, item.fragment, old_enables, old_seed, model_enables, model_seed
            )) begin
          behind_sensitive++;
        end
      end
    end
    last_request_cycle    = cycle;
    last_request_enables  = model_enables;
    last_request_seed     = model_seed;
    last_request_flow     = item.flow;
    last_request_fragment = item.fragment;
    request_before        = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Driver, on the rising edge as the intake's stage I registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    stim_t item;
    cycle++;
    if (reset_cycles != 0) begin
      rst_n <= 1'b0;
      in_reset = 1'b1;
      expect_q.delete();
      item = idle();
      reset_cycles--;
    end else begin
      if (in_reset) begin
        // The slot driven with the release is taken at the first edge out
        // of reset
        rst_n <= 1'b1;
        in_reset = 1'b0;
        model_reset();
        if (stim_q.size() != 0 && stim_q[0].slot.valid && !stim_q[0].slot.bubble) begin
          first_slot_count++;
        end
      end
      if (stim_q.size() != 0) begin
        item = stim_q.pop_front();
      end else begin
        item = idle();
      end
      model_apply(item);
    end
    i_slot     <= item.slot;
    i_flow     <= item.flow;
    i_fragment <= item.fragment;
    i_data     <= item.data;
  end

  // --------------------------------------------------------------------------
  // Monitor, on the falling edge
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    expect_t expected;
    if (rst_n === 1'b1 && expect_q.size() != 0) begin
      if (expect_q[0].due < cycle) begin
        fail("expected hash skipped");
        void'(expect_q.pop_front());
      end else if (expect_q[0].due == cycle) begin
        expected  = expect_q.pop_front();
        last_hash = x_hash;
        check(x_hash === expected.hash, $sformatf(
              "hash %04h, expected %04h (flow %0h, fragment %0b, enables %05b, seed %08h)",
              x_hash,
              expected.hash,
              expected.flow,
              expected.fragment,
              expected.enables,
              expected.seed
              ));
      end
    end
    if (cycle > CYCLE_LIMIT) begin
      fail("cycle limit reached");
      $display("%0d passed, %0d failed", passed, failed);
      $display("TEST FAILED");
      $fatal(1, "hash test hangs");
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
    limit = cycle + stim_q.size() + HASH_LATENCY + DRAIN_SLACK;
    while (stim_q.size() != 0 || expect_q.size() != 0) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf("%s did not drain", phase));
        return;
      end
    end
    wait_cycles(2);
  endtask

  function automatic void push_gap(input int unsigned gap);
    for (int count = 0; count < gap; count++) begin
      stim_q.push_back(($urandom_range(1, 0) == 0) ? idle() : other_bubble());
    end
  endfunction

  function automatic void push_walking_ones(input logic fragment);
    flow_t flow;
    for (int bit_index = 0; bit_index < $bits(flow_t); bit_index++) begin
      flow = '0;
      flow[bit_index] = 1'b1;
      stim_q.push_back(request(flow, fragment));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  // Reset settings: corner flows, then walking ones over every flow bit
  // The worked example under its four settings, each checked against the
  // specification's hash as well as the model's
  task automatic phase_worked_example();
    for (int index = 0; index < EXAMPLE_COUNT; index++) begin
      stim_q.push_back(set_hash(EXAMPLE_ENABLES[index], EXAMPLE_SEED[index]));
      stim_q.push_back(request(EXAMPLE_FLOW, EXAMPLE_FRAGMENT[index]));
      drain("worked example");
      check(last_hash === EXAMPLE_HASH[index], $sformatf(
            "worked example %0d: hash %04h, expected %04h", index, last_hash, EXAMPLE_HASH[index]));
    end
    stim_q.push_back(set_hash(REF_ENABLE_RESET, REF_SEED_RESET));
    drain("worked example");
  endtask

  task automatic phase_reset_settings();
    stim_q.push_back(request('0, 1'b0));
    stim_q.push_back(request('1, 1'b0));
    stim_q.push_back(request('0, 1'b1));
    stim_q.push_back(request('1, 1'b1));
    push_walking_ones(1'b0);
    push_walking_ones(1'b1);
    drain("reset settings");
  endtask

  // Random flows back to back and with gaps
  task automatic phase_random_flows();
    for (int count = 0; count < RANDOM_FLOWS; count++) begin
      stim_q.push_back(request(random_flow(), ($urandom_range(7, 0) == 0)));
      if (count >= RANDOM_FLOWS / 2) begin
        push_gap($urandom_range(2, 0));
      end
    end
    drain("random flows");
  endtask

  // Seeds zero, all ones, single bits and random, all fields enabled
  task automatic phase_seeds();
    logic [31:0] seeds[$];
    seeds.push_back(32'h0);
    seeds.push_back(32'hFFFF_FFFF);
    seeds.push_back(32'h0000_0001);
    seeds.push_back(32'h8000_0000);
    seeds.push_back(32'h0001_0000);
    seeds.push_back(32'h0000_FFFF);
    repeat (4) seeds.push_back($urandom);
    foreach (seeds[index]) begin
      stim_q.push_back(set_hash(5'h1F, seeds[index]));
      for (int count = 0; count < SEED_FLOWS; count++) begin
        stim_q.push_back(request(random_flow(), ($urandom_range(5, 0) == 0)));
      end
      if (index < 2) begin
        push_walking_ones(1'b0);
        stim_q.push_back(request('0, 1'b0));
        stim_q.push_back(request('1, 1'b0));
      end
      drain("seeds");
    end
  endtask

  // Every field enable alone and every combination, on random flows,
  // walking ones and flows that differ only in one field
  task automatic phase_field_enables();
    flow_t flow;
    for (int enables = 0; enables < 32; enables++) begin
      stim_q.push_back(set_hash(5'(enables), (enables % 3 == 0) ? 32'h0 : $urandom));
      for (int count = 0; count < ENABLE_FLOWS; count++) begin
        stim_q.push_back(request(random_flow(), ($urandom_range(7, 0) == 0)));
      end
      if ($countones(enables) == 1 || enables == 0 || enables == 31) begin
        push_walking_ones(1'b0);
      end

      // One flow with each field changed in turn
      flow = random_flow();
      stim_q.push_back(request(flow, 1'b0));
      for (int field = 0; field < FIELD_COUNT; field++) begin
        flow_t changed;
        changed = flow;
        case (field)
          FIELD_SRC_ADDR: changed.src_addr = $urandom;
          FIELD_DST_ADDR: changed.dst_addr = $urandom;
          FIELD_SRC_PORT: changed.src_port = 16'($urandom);
          FIELD_DST_PORT: changed.dst_port = 16'($urandom);
          default: changed.protocol = 8'($urandom);
        endcase
        stim_q.push_back(request(changed, 1'b0));
      end
      drain("field enables");
    end
  endtask

  // Fragments under every enable set: the same flows as fragments, as
  // non-fragments, and as non-fragments with both ports zero
  task automatic phase_fragments();
    flow_t flow;
    flow_t portless;
    for (int enables = 0; enables < 32; enables++) begin
      stim_q.push_back(set_hash(5'(enables), $urandom));
      for (int count = 0; count < FRAGMENT_FLOWS; count++) begin
        flow = random_flow();
        portless = flow;
        portless.src_port = '0;
        portless.dst_port = '0;
        stim_q.push_back(request(flow, 1'b1));
        stim_q.push_back(request(flow, 1'b0));
        stim_q.push_back(request(portless, 1'b0));
        flow.src_port = 16'($urandom);
        flow.dst_port = 16'($urandom);
        stim_q.push_back(request(flow, 1'b1));
      end
      drain("fragments");
    end
  endtask

  // SET_HASH between requests, back to back and with gaps up to three
  // slots on either side, and runs of SET_HASH bubbles
  task automatic phase_set_hash();
    int unsigned ahead_gap;
    int unsigned behind_gap;
    for (int trial = 0; trial < SET_HASH_TRIALS; trial++) begin
      ahead_gap  = trial % NEIGHBOUR_MAX;
      behind_gap = (trial / NEIGHBOUR_MAX) % NEIGHBOUR_MAX;
      stim_q.push_back(request(random_flow(), ($urandom_range(3, 0) == 0)));
      stim_q.push_back(request(random_flow(), ($urandom_range(3, 0) == 0)));
      push_gap(ahead_gap);
      stim_q.push_back(set_hash(5'($urandom), $urandom));
      if (trial % 5 == 4) begin
        stim_q.push_back(set_hash(5'($urandom), $urandom));
      end
      push_gap(behind_gap);
      stim_q.push_back(request(random_flow(), ($urandom_range(3, 0) == 0)));
      stim_q.push_back(request(random_flow(), ($urandom_range(3, 0) == 0)));

      // Request, SET_HASH, request, SET_HASH, request
      if (trial % 7 == 0) begin
        for (int count = 0; count < 3; count++) begin
          stim_q.push_back(set_hash(5'($urandom), $urandom));
          stim_q.push_back(request(random_flow(), 1'($urandom)));
        end
      end
    end
    drain("set hash");
  endtask

  // Requests, idle slots, other bubbles and SET_HASH in random order
  function automatic void queue_mixed(input int unsigned slots);
    int unsigned pick;
    for (int count = 0; count < slots; count++) begin
      pick = $urandom_range(99, 0);
      if (pick < 70) begin
        stim_q.push_back(request(random_flow(), ($urandom_range(9, 0) == 0)));
      end else if (pick < 80) begin
        stim_q.push_back(idle());
      end else if (pick < 90) begin
        stim_q.push_back(other_bubble());
      end else if (pick < 93) begin
        stim_q.push_back(set_hash(5'($urandom), ($urandom_range(7, 0) == 0) ? '1 : $urandom));
      end else begin
        stim_q.push_back(request('0, 1'($urandom)));
      end
    end
  endfunction

  task automatic phase_mixed(input int unsigned slots, input string phase);
    queue_mixed(slots);
    drain(phase);
  endtask

  // Reset under traffic: requests queued behind it enter in the first cycle
  // out of reset and must see the reset enables and seed
  task automatic phase_reset_traffic();
    for (int trial = 0; trial < 6; trial++) begin
      stim_q.push_back(set_hash(5'($urandom), $urandom | 32'h1));
      queue_mixed(RESET_SLOTS);
      wait_cycles($urandom_range(RESET_SLOTS / 2, 2));
      stim_q.delete();
      stim_q.push_back(request(random_flow(), 1'b0));
      stim_q.push_back(request(random_flow(), 1'b1));
      push_walking_ones(1'b0);
      stim_q.push_back(set_hash(5'($urandom), $urandom));
      queue_mixed(200);
      apply_reset($urandom_range(4, 2));
      drain("reset under traffic");
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    rst_n              = 1'b1;
    in_reset           = 1'b1;
    i_slot             = '0;
    i_flow             = '0;
    i_fragment         = 1'b0;
    i_data             = '0;
    cycle              = 0;
    passed             = 0;
    failed             = 0;
    reset_cycles       = 4;
    junk_fields        = 1'b0;
    request_count      = 0;
    fragment_count     = 0;
    set_hash_count     = 0;
    other_bubble_count = 0;
    first_slot_count   = 0;
    ahead_sensitive    = 0;
    behind_sensitive   = 0;
    seed_zero_count    = 0;
    seed_ones_count    = 0;
    foreach (enable_seen[index]) begin
      enable_seen[index]          = 0;
      fragment_enable_seen[index] = 0;
    end
    foreach (ahead_seen[index]) begin
      ahead_seen[index]  = 0;
      behind_seen[index] = 0;
    end
    model_reset();

    self_test();
    if (failed != 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      $display("TEST FAILED");
      $fatal(1, "reference CRC-32C fails its self-test");
    end

    // Reset falls after time 0, so that every simulator sees the edge
    #1 rst_n = 1'b0;
    stim_q.push_back(request('1, 1'b0));
    while (reset_cycles != 0 || in_reset) begin
      @(posedge clk);
    end

    phase_reset_settings();
    phase_worked_example();
    phase_random_flows();
    phase_seeds();
    phase_field_enables();
    phase_fragments();
    phase_set_hash();
    phase_mixed(MIXED_SLOTS / 2, "mixed");
    phase_reset_traffic();

    // Fields that slots do not use carry noise from here on
    junk_fields = 1'b1;
    phase_set_hash();
    phase_fragments();
    phase_mixed(MIXED_SLOTS / 2, "mixed with noise");
    phase_reset_traffic();

    $display("requests %0d, fragments %0d, SET_HASH %0d, other bubbles %0d", request_count,
             fragment_count, set_hash_count, other_bubble_count);
    $display("requests 1..%0d slots ahead of SET_HASH: %p, behind: %p", NEIGHBOUR_MAX, ahead_seen,
             behind_seen);
    $display("adjacent requests whose hash the SET_HASH changes: ahead %0d, behind %0d",
             ahead_sensitive, behind_sensitive);
    $display("requests under seed zero %0d, under seed all ones %0d", seed_zero_count,
             seed_ones_count);

    // Exercise checks
    for (int enables = 0; enables < 32; enables++) begin
      check(enable_seen[enables] >= 100, $sformatf(
            "enables %05b on only %0d requests", enables, enable_seen[enables]));
      check(fragment_enable_seen[enables] >= 50, $sformatf(
            "enables %05b on only %0d fragments", enables, fragment_enable_seen[enables]));
    end
    foreach (ahead_seen[index]) begin
      check(ahead_seen[index] >= 50, $sformatf(
            "request %0d slots ahead of SET_HASH only %0d times", index + 1, ahead_seen[index]));
      check(behind_seen[index] >= 50, $sformatf(
            "request %0d slots behind SET_HASH only %0d times", index + 1, behind_seen[index]));
    end
    check(ahead_sensitive >= 100, "too few requests ahead of SET_HASH would see the change");
    check(behind_sensitive >= 100, "too few requests behind SET_HASH would see the change");
    check(seed_zero_count >= 500 && seed_ones_count >= 500, "too few requests at seed extremes");
    check(first_slot_count >= 10, "too few requests in the first cycle after reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1, "hash test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
