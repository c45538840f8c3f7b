// ============================================================================
// aks_acl_regs.sv
// ACL register read decode, status pop and counters
// ============================================================================

`include "aks_assert.svh"

module aks_acl_regs
  import aks_acl_pkg::*;
#(
    parameter  int unsigned ENTRY_COUNT    = 512,
    parameter  int unsigned BANK_COUNT     = 4,
    localparam int unsigned CMD_LEVEL_W    = $clog2(CMD_FIFO_DEPTH + 1),
    localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_FIFO_DEPTH + 1)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Read strobe
    input  logic                              read_valid_i,
    input  logic         [    REG_ADDR_W-1:0] read_addr_i,
    output logic         [              31:0] read_data_o,
    output logic                              read_error_o,
    // Registers held on the write side
    input  logic                              enable_i,
    input  logic         [        WAIT_W-1:0] update_wait_i,
    input  logic         [       MATCH_W-1:0] value_i,
    input  logic         [       MATCH_W-1:0] mask_i,
    input  logic         [    PRIORITY_W-1:0] priority_i,
    input  logic         [      ACTION_W-1:0] action_i,
    input  logic         [        PORT_W-1:0] range_low_i,
    input  logic         [        PORT_W-1:0] range_high_i,
    input  logic         [         SEQ_W-1:0] seq_i,
    input  logic         [   CMD_LEVEL_W-1:0] cmd_level_i,
    input  logic         [STATUS_LEVEL_W-1:0] status_level_i,
    input  logic         [     INT_COUNT-1:0] int_status_i,
    input  logic         [     INT_COUNT-1:0] int_enable_i,
    // Status FIFO head
    input  logic                              status_head_valid_i,
    input  status_t                           status_head_i,
    output logic                              status_pop_o,
    // Readiness and idle
    input  logic                              counters_ready_i,
    input  logic                              keys_idle_i,
    input  logic                              update_idle_i,
    // Counter events
    input  logic                              key_taken_i,
    input  logic                              bubble_taken_i,
    input  logic                              result_valid_i,
    input  logic                              result_ready_i,
    input  logic         [      RESULT_W-1:0] result_i,
    input  logic                              status_valid_i,
    input  status_code_e                      status_code_i,
    input  logic                              cmd_refused_i
);

  // ==========================================================================
  // Register fields
  // ==========================================================================
  localparam int unsigned WORD_W = 32;
  localparam int unsigned EVENT_W = 32;

  localparam int unsigned BUILD_VERSION_LSB = 16;
  localparam int unsigned SIZE_ENTRY_LSB = 0;
  localparam int unsigned SIZE_ENTRY_W = 11;
  localparam int unsigned SIZE_BANK_LSB = 16;
  localparam int unsigned SIZE_BANK_W = 4;
  localparam int unsigned SIZE_RANGE_LSB = 24;
  localparam int unsigned SIZE_RANGE_W = 5;
  localparam int unsigned STATUS_IDLE_BIT = 0;
  localparam int unsigned STATUS_READY_BIT = 1;
  localparam int unsigned RANGE_HIGH_LSB = 16;
  localparam int unsigned LEVEL_CMD_LSB = 0;
  localparam int unsigned LEVEL_STATUS_LSB = 8;
  localparam int unsigned LEVEL_SEQ_LSB = 16;
  localparam int unsigned POP_VALID_BIT = 31;
  localparam int unsigned POP_CODE_LSB = 24;
  localparam int unsigned POP_OPCODE_LSB = 16;
  localparam int unsigned POP_SEQ_LSB = 0;

  // Register arrays are decoded by aligned block
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned STAGING_SLOTS = 8;
  localparam int unsigned STAGING_BLOCK_LSB = WORD_LSB + $clog2(STAGING_SLOTS);
  localparam int unsigned PAYLOAD_BLOCK_LSB = WORD_LSB + $clog2(PAYLOAD_WORDS);
  localparam int unsigned CODE_SLOTS = 4;
  localparam int unsigned CODE_BLOCK_LSB = WORD_LSB + $clog2(CODE_SLOTS);

  // ==========================================================================
  // Read strobe
  // ==========================================================================
  logic [WORD_W-1:0] read_data;
  logic              read_hit;
  logic              read_pop;

  assign read_data_o  = read_data;
  assign read_error_o = !read_hit;

  // ==========================================================================
  // Status pop
  // ==========================================================================
  logic [CMD_INDEX_W-1:0] status_index_q;
  logic [  PAYLOAD_W-1:0] status_payload_q;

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
  result_t      result;
  logic         key_taken_q;
  logic         bubble_taken_q;
  logic         result_sent_q;
  logic         result_hit_q;
  logic         status_pushed_q;
  status_code_e status_code_q;
  logic         cmd_refused_q;
  logic         idle_q;
  logic         ready_q;

  assign result = result_t'(result_i);

  // Only the hit bit of a result is counted
  logic result_unused;
  assign result_unused = ^{result.tag, result.reserved, result.entry, result.action};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_taken_q     <= 1'b0;
      bubble_taken_q  <= 1'b0;
      result_sent_q   <= 1'b0;
      result_hit_q    <= 1'b0;
      status_pushed_q <= 1'b0;
      status_code_q   <= ST_OK;
      cmd_refused_q   <= 1'b0;
      idle_q          <= 1'b0;
      ready_q         <= 1'b0;
    end else begin
      key_taken_q     <= key_taken_i;
      bubble_taken_q  <= bubble_taken_i;
      result_sent_q   <= result_valid_i && result_ready_i;
      result_hit_q    <= result_valid_i && result.hit;
      status_pushed_q <= status_valid_i;
      status_code_q   <= status_code_i;
      cmd_refused_q   <= cmd_refused_i;
      idle_q          <= keys_idle_i && update_idle_i;
      ready_q         <= counters_ready_i;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic [   EVENT_W-1:0]              keys_in_q;
  logic [   EVENT_W-1:0]              results_out_q;
  logic [   EVENT_W-1:0]              hits_q;
  logic [   EVENT_W-1:0]              misses_q;
  logic [   EVENT_W-1:0]              bubbles_q;
  logic [   EVENT_W-1:0]              cmd_refused_count_q;
  logic [CODE_SLOTS-1:0][EVENT_W-1:0] code_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keys_in_q           <= '0;
      results_out_q       <= '0;
      hits_q              <= '0;
      misses_q            <= '0;
      bubbles_q           <= '0;
      cmd_refused_count_q <= '0;
    end else begin
      if (key_taken_q) begin
        keys_in_q <= keys_in_q + 1'b1;
      end
      if (result_sent_q) begin
        results_out_q <= results_out_q + 1'b1;
      end
      if (result_sent_q && result_hit_q) begin
        hits_q <= hits_q + 1'b1;
      end
      if (result_sent_q && !result_hit_q) begin
        misses_q <= misses_q + 1'b1;
      end
      if (bubble_taken_q) begin
        bubbles_q <= bubbles_q + 1'b1;
      end
      if (cmd_refused_q) begin
        cmd_refused_count_q <= cmd_refused_count_q + 1'b1;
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
  logic [        STAGING_SLOTS-1:0][WORD_W-1:0] value_words;
  logic [        STAGING_SLOTS-1:0][WORD_W-1:0] mask_words;
  logic [        PAYLOAD_WORDS-1:0][WORD_W-1:0] payload_words;
  logic [               WORD_W-1:0]             build_word;
  logic [               WORD_W-1:0]             size_word;
  logic [               WORD_W-1:0]             status_word;
  logic [               WORD_W-1:0]             range_word;
  logic [               WORD_W-1:0]             level_word;
  logic [               WORD_W-1:0]             pop_word;
  logic [$clog2(STAGING_SLOTS)-1:0]             staging_word;
  logic [$clog2(PAYLOAD_WORDS)-1:0]             payload_word;
  logic [   $clog2(CODE_SLOTS)-1:0]             code_word;

  assign value_words   = (STAGING_SLOTS * WORD_W)'(value_i);
  assign mask_words    = (STAGING_SLOTS * WORD_W)'(mask_i);
  assign payload_words = status_payload_q;

  assign staging_word  = read_addr_i[WORD_LSB+:$clog2(STAGING_SLOTS)];
  assign payload_word  = read_addr_i[WORD_LSB+:$clog2(PAYLOAD_WORDS)];
  assign code_word     = read_addr_i[WORD_LSB+:$clog2(CODE_SLOTS)];

  always_comb begin
    build_word                                   = '0;
    build_word[BUILD_VERSION_LSB+:16]            = VERSION;

    size_word                                    = '0;
    size_word[SIZE_ENTRY_LSB+:SIZE_ENTRY_W]      = SIZE_ENTRY_W'(ENTRY_COUNT);
    size_word[SIZE_BANK_LSB+:SIZE_BANK_W]        = SIZE_BANK_W'(BANK_COUNT);
    size_word[SIZE_RANGE_LSB+:SIZE_RANGE_W]      = SIZE_RANGE_W'(RANGE_COUNT);

    status_word                                  = '0;
    status_word[STATUS_IDLE_BIT]                 = idle_q;
    status_word[STATUS_READY_BIT]                = ready_q;

    range_word                                   = '0;
    range_word[0+:PORT_W]                        = range_low_i;
    range_word[RANGE_HIGH_LSB+:PORT_W]           = range_high_i;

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

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    read_pop  = 1'b0;
    if (read_addr_i[WORD_LSB-1:0] != '0) begin
      read_hit = 1'b0;
    end else if (read_addr_i[REG_ADDR_W-1:STAGING_BLOCK_LSB]
                 == REG_CMD_VALUE[REG_ADDR_W-1:STAGING_BLOCK_LSB]) begin
      read_hit  = (32'(staging_word) < MATCH_WORDS);
      read_data = value_words[staging_word];
    end else if (read_addr_i[REG_ADDR_W-1:STAGING_BLOCK_LSB]
                 == REG_CMD_MASK[REG_ADDR_W-1:STAGING_BLOCK_LSB]) begin
      read_hit  = (32'(staging_word) < MATCH_WORDS);
      read_data = mask_words[staging_word];
    end else if (read_addr_i[REG_ADDR_W-1:PAYLOAD_BLOCK_LSB]
                 == REG_STATUS_PAYLOAD[REG_ADDR_W-1:PAYLOAD_BLOCK_LSB]) begin
      read_data = payload_words[payload_word];
    end else if (read_addr_i[REG_ADDR_W-1:CODE_BLOCK_LSB]
                 == REG_STATUS_CODES[REG_ADDR_W-1:CODE_BLOCK_LSB]) begin
      read_hit  = (32'(code_word) < STATUS_CODE_COUNT);
      read_data = code_count[code_word];
    end else begin
      unique case (read_addr_i)
        REG_ID:           read_data = ID_VALUE;
        REG_BUILD:        read_data = build_word;
        REG_SIZE:         read_data = size_word;
        REG_CTRL:         read_data = WORD_W'(enable_i);
        REG_STATUS:       read_data = status_word;
        REG_UPDATE_WAIT:  read_data = WORD_W'(update_wait_i);
        REG_CMD_PRIORITY: read_data = WORD_W'(priority_i);
        REG_CMD_ACTION:   read_data = WORD_W'(action_i);
        REG_CMD_RANGE:    read_data = range_word;
        REG_COMMAND:      read_data = '0;
        REG_CMD_LEVEL:    read_data = level_word;
        REG_STATUS_POP: begin
          read_data = pop_word;
          read_pop  = 1'b1;
        end
        REG_STATUS_INDEX: read_data = WORD_W'(status_index_q);
        REG_INT_STATUS:   read_data = WORD_W'(int_status_i);
        REG_INT_ENABLE:   read_data = WORD_W'(int_enable_i);
        REG_KEYS_IN:      read_data = keys_in_q;
        REG_RESULTS_OUT:  read_data = results_out_q;
        REG_HITS:         read_data = hits_q;
        REG_MISSES:       read_data = misses_q;
        REG_BUBBLES:      read_data = bubbles_q;
        REG_CMD_REFUSED:  read_data = cmd_refused_count_q;
        default:          read_hit = 1'b0;
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(value_block_aligned_a, REG_CMD_VALUE[STAGING_BLOCK_LSB-1:0] == '0)
  `AKS_ASSERT_STATIC(mask_block_aligned_a, REG_CMD_MASK[STAGING_BLOCK_LSB-1:0] == '0)
  `AKS_ASSERT_STATIC(payload_block_aligned_a, REG_STATUS_PAYLOAD[PAYLOAD_BLOCK_LSB-1:0] == '0)
  `AKS_ASSERT_STATIC(code_block_aligned_a, REG_STATUS_CODES[CODE_BLOCK_LSB-1:0] == '0)
  `AKS_ASSERT_STATIC(staging_fits_a, MATCH_WORDS <= STAGING_SLOTS)
  `AKS_ASSERT_STATIC(size_fits_a, ENTRY_COUNT < 2 ** SIZE_ENTRY_W && BANK_COUNT < 2 ** SIZE_BANK_W)

  `AKS_ASSERT_KNOWN(status_pop_known_a, status_pop_o)

  // The engine reports idle only with its command FIFO empty
  `AKS_ASSERT(idle_fifo_empty_a, update_idle_i |-> cmd_level_i == '0)

  // Event inputs
  `AKS_ASSERT_KNOWN(events_known_a, {key_taken_i, bubble_taken_i, result_valid_i, status_valid_i,
                                     cmd_refused_i, counters_ready_i})
  `AKS_ASSERT(result_known_a, result_valid_i |-> !$isunknown(result.hit))

endmodule
