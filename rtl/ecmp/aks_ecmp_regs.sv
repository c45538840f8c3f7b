// ============================================================================
// aks_ecmp_regs.sv
// ECMP register reads, status pop and counters
// ============================================================================

`include "aks_assert.svh"

module aks_ecmp_regs
  import aks_ecmp_pkg::*;
#(
    parameter  int unsigned GROUP_COUNT    = 1024,
    parameter  int unsigned BUCKET_COUNT   = 8192,
    localparam int unsigned CMD_LEVEL_W    = $clog2(CMD_FIFO_DEPTH + 1),
    localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_FIFO_DEPTH + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Read strobe of the AXI4-Lite slave
    input  logic                               read_valid_i,
    input  logic          [    REG_ADDR_W-1:0] read_addr_i,
    output logic          [              31:0] read_data_o,
    output logic                               read_error_o,
    // Registers held on the write side
    input  logic                               enable_i,
    input  logic          [        WAIT_W-1:0] update_wait_i,
    input  staged_group_t                      group_i,
    input  bucket_t                            bucket_i,
    input  logic          [         ROW_W-1:0] clear_mask_i,
    input  logic          [        SEED_W-1:0] seed_i,
    input  logic          [   FIELD_COUNT-1:0] fields_i,
    input  logic          [         SEQ_W-1:0] seq_i,
    input  logic          [   CMD_LEVEL_W-1:0] cmd_level_i,
    input  logic          [STATUS_LEVEL_W-1:0] status_level_i,
    input  logic          [     INT_COUNT-1:0] int_status_i,
    input  logic          [     INT_COUNT-1:0] int_enable_i,
    // Status FIFO head
    input  logic                               status_head_valid_i,
    input  status_t                            status_head_i,
    output logic                               status_pop_o,
    // Readiness and idle
    input  logic                               ready_i,
    input  logic                               requests_idle_i,
    input  logic                               update_idle_i,
    // Counter events
    input  logic                               request_taken_i,
    input  logic                               bubble_taken_i,
    input  logic                               result_valid_i,
    input  logic                               result_ready_i,
    input  logic          [      RESULT_W-1:0] result_i,
    input  logic                               status_valid_i,
    input  status_code_e                       status_code_i,
    input  logic                               cmd_refused_i
);

  // ==========================================================================
  // Register fields
  // ==========================================================================
  localparam int unsigned WORD_W = 32;
  localparam int unsigned EVENT_W = COUNTER_W;
  localparam int unsigned HALF_W = 16;

  localparam int unsigned BUILD_VERSION_LSB = 16;
  localparam int unsigned SIZE_GROUP_LSB = 0;
  localparam int unsigned SIZE_BUCKET_LSB = 16;
  localparam int unsigned STATUS_IDLE_BIT = 0;
  localparam int unsigned STATUS_READY_BIT = 1;
  localparam int unsigned LEVEL_CMD_LSB = 0;
  localparam int unsigned LEVEL_STATUS_LSB = 8;
  localparam int unsigned LEVEL_SEQ_LSB = 16;
  localparam int unsigned POP_VALID_BIT = 31;
  localparam int unsigned POP_CODE_LSB = 24;
  localparam int unsigned POP_OPCODE_LSB = 16;
  localparam int unsigned POP_SEQ_LSB = 0;

  localparam logic [REG_ADDR_W-1:0] REG_CMD_CLEAR_MASK_HIGH = REG_CMD_CLEAR_MASK + REG_ADDR_W'(4);
  localparam logic [REG_ADDR_W-1:0] REG_STATUS_PAYLOAD_HIGH = REG_STATUS_PAYLOAD + REG_ADDR_W'(4);

  // The status code counters are decoded as one aligned block of words
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned CODE_SLOT_W = $clog2(STATUS_CODE_COUNT);
  localparam int unsigned CODE_SLOTS = 2 ** CODE_SLOT_W;
  localparam int unsigned CODE_BLOCK_LSB = WORD_LSB + CODE_SLOT_W;

  // ==========================================================================
  // Status pop
  // ==========================================================================
  logic                   read_pop;
  logic [CMD_INDEX_W-1:0] status_index_q;
  logic [  PAYLOAD_W-1:0] status_payload_q;

  // A read of an empty FIFO returns zero and pops nothing
  assign status_pop_o = read_valid_i && read_pop && status_head_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_index_q   <= '0;
      status_payload_q <= '0;
    end else if (status_pop_o) begin
      status_index_q   <= status_head_i.index;
      status_payload_q <= status_head_i.payload;
    end
  end

  // ==========================================================================
  // Event capture
  // ==========================================================================
  // Events are registered once before counting, to keep the result port and
  // the status push off the counter adders
  result_t        result;
  logic           request_taken_q;
  logic           bubble_taken_q;
  logic           result_sent_q;
  result_status_e result_status_q;
  logic           status_pushed_q;
  status_code_e   status_code_q;
  logic           cmd_refused_q;
  logic           idle_q;
  logic           ready_q;

  assign result = result_t'(result_i);

  // Only the status field of a result is counted
  logic result_unused;
  assign result_unused = ^{result.tag, result.reserved, result.bucket, result.next_hop};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_taken_q <= 1'b0;
      bubble_taken_q  <= 1'b0;
      result_sent_q   <= 1'b0;
      result_status_q <= RES_OK;
      status_pushed_q <= 1'b0;
      status_code_q   <= ST_OK;
      cmd_refused_q   <= 1'b0;
      idle_q          <= 1'b1;
      ready_q         <= 1'b0;
    end else begin
      request_taken_q <= request_taken_i;
      bubble_taken_q  <= bubble_taken_i;
      result_sent_q   <= result_valid_i && result_ready_i;
      if (result_valid_i && result_ready_i) begin
        result_status_q <= result.status;
      end
      status_pushed_q <= status_valid_i;
      if (status_valid_i) begin
        status_code_q <= status_code_i;
      end
      cmd_refused_q <= cmd_refused_i;
      idle_q        <= requests_idle_i && update_idle_i;
      ready_q       <= ready_i;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic [EVENT_W-1:0] requests_q;
  logic [EVENT_W-1:0] results_q;
  logic [EVENT_W-1:0] no_group_q;
  logic [EVENT_W-1:0] no_bucket_q;
  logic [EVENT_W-1:0] bubbles_q;
  logic [EVENT_W-1:0] refused_q;
  logic [CODE_SLOTS-1:0][EVENT_W-1:0] code_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_q  <= '0;
      results_q   <= '0;
      no_group_q  <= '0;
      no_bucket_q <= '0;
      bubbles_q   <= '0;
      refused_q   <= '0;
    end else begin
      if (request_taken_q) begin
        requests_q <= requests_q + 1'b1;
      end
      if (result_sent_q) begin
        results_q <= results_q + 1'b1;
      end
      if (result_sent_q && result_status_q == RES_NO_GROUP) begin
        no_group_q <= no_group_q + 1'b1;
      end
      if (result_sent_q && result_status_q == RES_NO_BUCKET) begin
        no_bucket_q <= no_bucket_q + 1'b1;
      end
      if (bubble_taken_q) begin
        bubbles_q <= bubbles_q + 1'b1;
      end
      if (cmd_refused_q) begin
        refused_q <= refused_q + 1'b1;
      end
    end
  end

  aks_code_count #(
      .CODE_W    ($bits(status_code_e)),
      .CODE_COUNT(STATUS_CODE_COUNT),
      .SLOTS     (CODE_SLOTS),
      .COUNT_W   (EVENT_W)
  ) u_code_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(status_pushed_q),
      .code_i (status_code_q),
      .count_o(code_count)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [     WORD_W-1:0] build_word;
  logic [     WORD_W-1:0] size_word;
  logic [     WORD_W-1:0] status_word;
  logic [     WORD_W-1:0] group_base_word;
  logic [     WORD_W-1:0] bucket_word;
  logic [     WORD_W-1:0] level_word;
  logic [     WORD_W-1:0] pop_word;
  logic [     WORD_W-1:0] code_word;
  logic                   code_hit;
  logic [CODE_SLOT_W-1:0] code_slot;
  logic [     WORD_W-1:0] read_data;
  logic                   read_hit;

  assign code_slot = read_addr_i[WORD_LSB+:CODE_SLOT_W];

  always_comb begin
    build_word                                   = '0;
    build_word[BUILD_VERSION_LSB+:HALF_W]        = VERSION;

    size_word                                    = '0;
    size_word[SIZE_GROUP_LSB+:HALF_W]            = HALF_W'(GROUP_COUNT);
    size_word[SIZE_BUCKET_LSB+:HALF_W]           = HALF_W'(BUCKET_COUNT);

    status_word                                  = '0;
    status_word[STATUS_IDLE_BIT]                 = idle_q;
    status_word[STATUS_READY_BIT]                = ready_q;

    group_base_word                              = '0;
    group_base_word[STAGED_VALID_BIT]            = group_i.valid;
    group_base_word[HALF_W-1:0]                  = group_i.base;

    bucket_word                                  = '0;
    bucket_word[STAGED_VALID_BIT]                = bucket_i.valid;
    bucket_word[NEXT_HOP_W-1:0]                  = bucket_i.next_hop;

    level_word                                   = '0;
    level_word[LEVEL_CMD_LSB+:CMD_LEVEL_W]       = cmd_level_i;
    level_word[LEVEL_STATUS_LSB+:STATUS_LEVEL_W] = status_level_i;
    level_word[LEVEL_SEQ_LSB+:SEQ_W]             = seq_i;

    pop_word                                     = '0;
    if (status_head_valid_i) begin
      pop_word[POP_VALID_BIT]                      = 1'b1;
      pop_word[POP_CODE_LSB+:$bits(status_code_e)] = status_head_i.code;
      pop_word[POP_OPCODE_LSB+:OPCODE_W]           = status_head_i.opcode;
      pop_word[POP_SEQ_LSB+:SEQ_W]                 = status_head_i.seq;
    end
  end

  // Status code counters: a slot past the last code is undefined
  always_comb begin
    code_word = '0;
    code_hit  = 1'b0;
    for (int c = 0; c < STATUS_CODE_COUNT; c++) begin
      if (code_slot == CODE_SLOT_W'(c)) begin
        code_word = code_count[c];
        code_hit  = 1'b1;
      end
    end
  end

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    read_pop  = 1'b0;
    if (read_addr_i[WORD_LSB-1:0] != '0) begin
      read_hit = 1'b0;
    end else if (read_addr_i[REG_ADDR_W-1:CODE_BLOCK_LSB]
                 == REG_STATUS_CODES[REG_ADDR_W-1:CODE_BLOCK_LSB]) begin
      read_hit  = code_hit;
      read_data = code_word;
    end else begin
      unique case (read_addr_i)
        REG_ID:                  read_data = ID_VALUE;
        REG_BUILD:               read_data = build_word;
        REG_SIZE:                read_data = size_word;
        REG_CTRL:                read_data = WORD_W'(enable_i);
        REG_STATUS:              read_data = status_word;
        REG_UPDATE_WAIT:         read_data = WORD_W'(update_wait_i);
        REG_CMD_GROUP_BASE:      read_data = group_base_word;
        REG_CMD_GROUP_SIZE:      read_data = WORD_W'(group_i.size);
        REG_CMD_BUCKET:          read_data = bucket_word;
        REG_CMD_CLEAR_MASK:      read_data = clear_mask_i[0+:WORD_W];
        REG_CMD_CLEAR_MASK_HIGH: read_data = clear_mask_i[WORD_W+:WORD_W];
        REG_CMD_HASH_SEED:       read_data = seed_i;
        REG_CMD_HASH_FIELDS:     read_data = WORD_W'(fields_i);
        REG_COMMAND:             read_data = '0;
        REG_CMD_LEVEL:           read_data = level_word;
        REG_STATUS_POP: begin
          read_data = pop_word;
          read_pop  = 1'b1;
        end
        REG_STATUS_INDEX:        read_data = WORD_W'(status_index_q);
        REG_STATUS_PAYLOAD:      read_data = status_payload_q[0+:WORD_W];
        REG_STATUS_PAYLOAD_HIGH: read_data = status_payload_q[WORD_W+:WORD_W];
        REG_INT_STATUS:          read_data = WORD_W'(int_status_i);
        REG_INT_ENABLE:          read_data = WORD_W'(int_enable_i);
        REG_REQUESTS:            read_data = requests_q;
        REG_RESULTS:             read_data = results_q;
        REG_NO_GROUP:            read_data = no_group_q;
        REG_NO_BUCKET:           read_data = no_bucket_q;
        REG_BUBBLES:             read_data = bubbles_q;
        REG_CMD_REFUSED:         read_data = refused_q;
        default:                 read_hit = 1'b0;
      endcase
    end
  end

  // An undefined address reads zero
  assign read_data_o  = read_hit ? read_data : '0;
  assign read_error_o = !read_hit;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(code_block_aligned_a, REG_STATUS_CODES[CODE_BLOCK_LSB-1:0] == '0)
  `AKS_ASSERT_STATIC(code_block_fits_a, STATUS_CODE_COUNT <= 2 ** CODE_SLOT_W)
  `AKS_ASSERT_STATIC(size_fits_a, GROUP_COUNT < 2 ** HALF_W && BUCKET_COUNT < 2 ** HALF_W)
  `AKS_ASSERT_STATIC(payload_words_a, PAYLOAD_WORDS == 2)
  `AKS_ASSERT_STATIC(staged_fields_fit_a, $bits(group_i.base)
                     == HALF_W && NEXT_HOP_W < STAGED_VALID_BIT)

  // Read strobe and status pop
  `AKS_ASSERT_KNOWN(read_valid_known_a, read_valid_i)
  `AKS_ASSERT(read_addr_known_a, read_valid_i |-> !$isunknown(read_addr_i))
  `AKS_ASSERT(read_known_a, read_valid_i |-> !$isunknown({read_data_o, read_error_o}))
  `AKS_ASSERT(error_data_zero_a, read_error_o |-> read_data_o == '0)
  `AKS_ASSERT_NEVER(pop_unread_a, status_pop_o && !read_valid_i)
  `AKS_ASSERT_NEVER(pop_empty_a, status_pop_o && !status_head_valid_i)
  `AKS_ASSERT(pop_latch_a, status_pop_o |=> status_index_q == $past(status_head_i.index)
                           && status_payload_q == $past(status_head_i.payload))
  `AKS_ASSERT(pop_hold_a, !status_pop_o |=> $stable({status_index_q, status_payload_q}))

  // Counters step by one on their own event and hold otherwise
  `AKS_ASSERT(requests_step_a, request_taken_q |=> requests_q == $past(requests_q) + 1'b1)
  `AKS_ASSERT(requests_hold_a, !request_taken_q |=> $stable(requests_q))
  `AKS_ASSERT(results_step_a, result_sent_q |=> results_q == $past(results_q) + 1'b1)
  `AKS_ASSERT(results_hold_a, !result_sent_q |=> $stable(results_q))
  `AKS_ASSERT(bubbles_step_a, bubble_taken_q |=> bubbles_q == $past(bubbles_q) + 1'b1)
  `AKS_ASSERT(bubbles_hold_a, !bubble_taken_q |=> $stable(bubbles_q))
  `AKS_ASSERT(refused_step_a, cmd_refused_q |=> refused_q == $past(refused_q) + 1'b1)
  `AKS_ASSERT(refused_hold_a, !cmd_refused_q |=> $stable(refused_q))
  `AKS_ASSERT(outcome_hold_a, !result_sent_q |=> $stable({no_group_q, no_bucket_q}))
  `AKS_ASSERT(codes_hold_a, !status_pushed_q |=> $stable(code_count))

  // The engine reports idle only with its command FIFO empty
  `AKS_ASSERT(idle_fifo_empty_a, update_idle_i |-> cmd_level_i == '0)

  // Event inputs
  `AKS_ASSERT_KNOWN(events_known_a, {request_taken_i, bubble_taken_i, result_valid_i,
                                     status_valid_i, cmd_refused_i, ready_i, requests_idle_i,
                                     update_idle_i})
  `AKS_ASSERT(result_known_a, result_valid_i |-> !$isunknown(result.status))
  `AKS_ASSERT(status_code_known_a, status_valid_i |-> !$isunknown(status_code_i))

endmodule
