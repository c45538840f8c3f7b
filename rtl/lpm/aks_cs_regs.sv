// ============================================================================
// aks_cs_regs.sv
// Register read port, counters and group-count snapshot
// ============================================================================

`include "aks_assert.svh"

module aks_cs_regs
  import aks_lpm_pkg::*;
#(
    parameter  int unsigned STREAM_COUNT = 1,
    parameter  int unsigned VRF_COUNT    = 1,
    parameter  int unsigned GROUP_COUNT  = GROUP_MAX,
    parameter  int unsigned INT_W        = 3,
    localparam int unsigned CMD_LEVEL_W  = $clog2(CMD_FIFO_DEPTH + 1),
    localparam int unsigned ST_LEVEL_W   = $clog2(STATUS_FIFO_DEPTH + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Read strobe
    input  logic                            read_valid_i,
    input  logic        [   REG_ADDR_W-1:0] read_addr_i,
    output logic        [             31:0] read_data_o,
    output logic                            read_error_o,
    // Registers held on the write side
    input  logic                            enable_i,
    input  logic                            idle_i,
    input  logic        [ TABLE_BASE_W-1:0] table_base_i,
    input  logic        [ GROUP_BASE_W-1:0] group_base_i,
    input  logic        [             31:0] cmd_ctrl_word_i,
    input  logic        [             31:0] cmd_prefix_i,
    input  logic        [   NEXT_HOP_W-1:0] cmd_next_hop_i,
    input  logic        [   NEXT_HOP_W-1:0] cmd_cover_next_hop_i,
    input  logic        [        SEQ_W-1:0] cmd_seq_i,
    input  logic        [  CMD_LEVEL_W-1:0] cmd_level_i,
    input  logic        [   ST_LEVEL_W-1:0] st_level_i,
    input  logic        [        INT_W-1:0] int_status_i,
    input  logic        [        INT_W-1:0] int_enable_i,
    input  dflt_route_t [      VRF_MAX-1:0] default_route_i,
    // Status FIFO head
    input  logic                            st_head_valid_i,
    input  status_t                         st_head_i,
    output logic                            st_pop_o,
    // Counter events
    input  logic        [ STREAM_COUNT-1:0] key_taken_i,
    input  logic        [ STREAM_COUNT-1:0] release_i,
    input  res_status_e                     release_status_i,
    input  logic                            st_push_i,
    input  cmd_status_e                     st_code_i,
    input  logic                            lost_group_i,
    input  logic        [GROUP_COUNT_W-1:0] groups_free_i,
    input  logic        [GROUP_COUNT_W-1:0] groups_allocated_i,
    input  logic        [GROUP_COUNT_W-1:0] groups_quarantined_i,
    input  logic                            alloc_ready_i
);

  // ==========================================================================
  // Register fields
  // ==========================================================================
  localparam int unsigned WORD_W = 32;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned CODE_COUNT = 5;
  localparam int unsigned CODE_SLOTS = 8;

  localparam int unsigned BUILD_VERSION_LSB = 16;
  localparam int unsigned BUILD_VRF_LSB = 8;
  localparam int unsigned BUILD_STREAM_LSB = 0;
  localparam int unsigned STATUS_IDLE_BIT = 0;
  localparam int unsigned STATUS_ALLOC_READY_BIT = 1;
  localparam int unsigned LEVEL_CMD_LSB = 0;
  localparam int unsigned LEVEL_STATUS_LSB = 8;
  localparam int unsigned LEVEL_SEQ_LSB = 16;
  localparam int unsigned POP_VALID_BIT = 31;
  localparam int unsigned POP_CODE_LSB = 24;
  localparam int unsigned POP_SEQ_LSB = 0;
  localparam int unsigned ROUTE_VALID_BIT = 31;

  // ==========================================================================
  // Read strobe
  // ==========================================================================
  logic [WORD_W-1:0] read_data;
  logic              read_hit;
  logic              read_pop;

  assign read_data_o  = read_data;
  assign read_error_o = !read_hit;
  assign st_pop_o     = read_valid_i && read_pop && st_head_valid_i;

  // ==========================================================================
  // Event capture and status inputs
  // ==========================================================================
  logic        [ STREAM_COUNT-1:0] key_taken_q;
  logic        [ STREAM_COUNT-1:0] release_q;
  res_status_e                     release_status_q;
  logic                            st_push_q;
  cmd_status_e                     st_code_q;
  logic                            lost_group_q;
  logic        [GROUP_COUNT_W-1:0] groups_free_q;
  logic        [GROUP_COUNT_W-1:0] groups_allocated_q;
  logic        [GROUP_COUNT_W-1:0] groups_quarantined_q;
  logic                            alloc_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_taken_q          <= '0;
      release_q            <= '0;
      release_status_q     <= RES_MISS;
      st_push_q            <= 1'b0;
      st_code_q            <= ST_OK;
      lost_group_q         <= 1'b0;
      groups_free_q        <= '0;
      groups_allocated_q   <= '0;
      groups_quarantined_q <= '0;
      alloc_ready_q        <= 1'b0;
    end else begin
      key_taken_q          <= key_taken_i;
      release_q            <= release_i;
      release_status_q     <= release_status_i;
      st_push_q            <= st_push_i;
      st_code_q            <= st_code_i;
      lost_group_q         <= lost_group_i;
      groups_free_q        <= groups_free_i;
      groups_allocated_q   <= groups_allocated_i;
      groups_quarantined_q <= groups_quarantined_i;
      alloc_ready_q        <= alloc_ready_i;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic [STREAM_MAX-1:0][COUNTER_W-1:0] keys_in_q;
  logic [STREAM_MAX-1:0][COUNTER_W-1:0] results_out_q;
  logic [CODE_SLOTS-1:0][COUNTER_W-1:0] cmd_done;
  logic [ COUNTER_W-1:0]                hits_q;
  logic [ COUNTER_W-1:0]                misses_q;
  logic [ COUNTER_W-1:0]                lookup_errors_q;
  logic [ COUNTER_W-1:0]                groups_lost_q;
  logic                                 released;

  assign released = (release_q != '0);

  for (genvar s = 0; s < STREAM_MAX; s++) begin : g_stream_count
    if (s < STREAM_COUNT) begin : g_used
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          keys_in_q[s]     <= '0;
          results_out_q[s] <= '0;
        end else begin
          keys_in_q[s]     <= keys_in_q[s] + COUNTER_W'(key_taken_q[s]);
          results_out_q[s] <= results_out_q[s] + COUNTER_W'(release_q[s]);
        end
      end
    end else begin : g_unused
      assign keys_in_q[s]     = '0;
      assign results_out_q[s] = '0;
    end
  end

  aks_code_count #(
      .CODE_W    ($bits(cmd_status_e)),
      .CODE_COUNT(CODE_COUNT),
      .SLOTS     (CODE_SLOTS),
      .COUNT_W   (COUNTER_W)
  ) u_code_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(st_push_q),
      .code_i (st_code_q),
      .count_o(cmd_done)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hits_q          <= '0;
      misses_q        <= '0;
      lookup_errors_q <= '0;
      groups_lost_q   <= '0;
    end else begin
      if (released && release_status_q == RES_HIT) begin
        hits_q <= hits_q + 1'b1;
      end
      if (released && release_status_q == RES_MISS) begin
        misses_q <= misses_q + 1'b1;
      end
      if (released && release_status_q == RES_MEM_ERROR) begin
        lookup_errors_q <= lookup_errors_q + 1'b1;
      end
      if (lost_group_q) begin
        groups_lost_q <= groups_lost_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Group-count snapshot
  // ==========================================================================
  logic                     snapshot_take;
  logic [GROUP_COUNT_W-1:0] snapshot_allocated_q;
  logic [GROUP_COUNT_W-1:0] snapshot_quarantined_q;

  assign snapshot_take = read_valid_i && (read_addr_i == REG_GROUPS_FREE);

  // Taken from the same registered counts as the free value being returned,
  // so the three reads of one snapshot sum to GROUP_COUNT under any load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_allocated_q   <= '0;
      snapshot_quarantined_q <= '0;
    end else if (snapshot_take) begin
      snapshot_allocated_q   <= groups_allocated_q;
      snapshot_quarantined_q <= groups_quarantined_q;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  localparam int unsigned ROUTE_INDEX_W = $clog2(VRF_MAX);
  localparam int unsigned STREAM_INDEX_W = $clog2(STREAM_MAX);
  localparam int unsigned CODE_INDEX_W = $clog2(CODE_SLOTS);
  localparam int unsigned ROUTE_BLOCK_LSB = ROUTE_INDEX_W + 2;
  localparam int unsigned STREAM_BLOCK_LSB = STREAM_INDEX_W + 2;
  localparam int unsigned CODE_BLOCK_LSB = CODE_INDEX_W + 2;

  logic [VRF_MAX-1:0][WORD_W-1:0] route_word;
  logic [ WORD_W-1:0]             build_word;
  logic [ WORD_W-1:0]             cmd_level_word;
  logic [ WORD_W-1:0]             pop_word;

  for (genvar v = 0; v < VRF_MAX; v++) begin : g_route_word
    always_comb begin
      route_word[v]                  = '0;
      route_word[v][ROUTE_VALID_BIT] = default_route_i[v].valid;
      route_word[v][NEXT_HOP_W-1:0]  = default_route_i[v].next_hop;
    end
  end

  always_comb begin
    build_word                                   = '0;
    build_word[BUILD_VERSION_LSB+:16]            = VERSION_VALUE;
    build_word[BUILD_VRF_LSB+:8]                 = 8'(VRF_COUNT);
    build_word[BUILD_STREAM_LSB+:8]              = 8'(STREAM_COUNT);

    cmd_level_word                               = '0;
    cmd_level_word[LEVEL_CMD_LSB+:CMD_LEVEL_W]   = cmd_level_i;
    cmd_level_word[LEVEL_STATUS_LSB+:ST_LEVEL_W] = st_level_i;
    cmd_level_word[LEVEL_SEQ_LSB+:SEQ_W]         = cmd_seq_i;

    pop_word                                     = '0;
    pop_word[POP_VALID_BIT]                      = st_head_valid_i;
    if (st_head_valid_i) begin
      pop_word[POP_CODE_LSB+:$bits(cmd_status_e)] = st_head_i.code;
      pop_word[POP_SEQ_LSB+:SEQ_W]                = st_head_i.seq;
    end
  end

  // Register arrays are decoded by block, single registers by full address
  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    read_pop  = 1'b0;
    if (read_addr_i[1:0] != 2'b00) begin
      read_hit = 1'b0;
    end else if (read_addr_i[REG_ADDR_W-1:ROUTE_BLOCK_LSB]
                 == REG_DEFAULT_ROUTE[REG_ADDR_W-1:ROUTE_BLOCK_LSB]) begin
      read_data = route_word[read_addr_i[2+:ROUTE_INDEX_W]];
    end else if (read_addr_i[REG_ADDR_W-1:STREAM_BLOCK_LSB]
                 == REG_KEYS_IN[REG_ADDR_W-1:STREAM_BLOCK_LSB]) begin
      read_data = keys_in_q[read_addr_i[2+:STREAM_INDEX_W]];
    end else if (read_addr_i[REG_ADDR_W-1:STREAM_BLOCK_LSB]
                 == REG_RESULTS_OUT[REG_ADDR_W-1:STREAM_BLOCK_LSB]) begin
      read_data = results_out_q[read_addr_i[2+:STREAM_INDEX_W]];
    end else if (read_addr_i[REG_ADDR_W-1:CODE_BLOCK_LSB]
                 == REG_CMD_DONE[REG_ADDR_W-1:CODE_BLOCK_LSB]) begin
      read_hit  = (read_addr_i[2+:CODE_INDEX_W] < CODE_INDEX_W'(CODE_COUNT));
      read_data = cmd_done[read_addr_i[2+:CODE_INDEX_W]];
    end else begin
      case (read_addr_i)
        REG_ID:                 read_data = ID_VALUE;
        REG_BUILD:              read_data = build_word;
        REG_GROUP_COUNT:        read_data = WORD_W'(GROUP_COUNT);
        REG_CTRL:               read_data = WORD_W'(enable_i);
        REG_STATUS: begin
          read_data[STATUS_IDLE_BIT]        = idle_i;
          read_data[STATUS_ALLOC_READY_BIT] = alloc_ready_q;
        end
        REG_TABLE_BASE:         read_data = WORD_W'(table_base_i);
        REG_GROUP_BASE:         read_data = WORD_W'(group_base_i);
        REG_CMD_CTRL:           read_data = cmd_ctrl_word_i;
        REG_CMD_PREFIX:         read_data = cmd_prefix_i;
        REG_CMD_NEXT_HOP:       read_data = WORD_W'(cmd_next_hop_i);
        REG_CMD_COVER_NEXT_HOP: read_data = WORD_W'(cmd_cover_next_hop_i);
        REG_CMD_PUSH:           read_data = '0;
        REG_CMD_LEVEL:          read_data = cmd_level_word;
        REG_STATUS_POP: begin
          read_data = pop_word;
          read_pop  = 1'b1;
        end
        REG_INT_STATUS:         read_data = WORD_W'(int_status_i);
        REG_INT_ENABLE:         read_data = WORD_W'(int_enable_i);
        REG_HITS:               read_data = hits_q;
        REG_MISSES:             read_data = misses_q;
        REG_LOOKUP_ERRORS:      read_data = lookup_errors_q;
        REG_GROUPS_FREE:        read_data = WORD_W'(groups_free_q);
        REG_GROUPS_ALLOCATED:   read_data = WORD_W'(snapshot_allocated_q);
        REG_GROUPS_QUARANTINED: read_data = WORD_W'(snapshot_quarantined_q);
        REG_GROUPS_LOST:        read_data = groups_lost_q;
        default:                read_hit = 1'b0;
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(streams_in_range_a, STREAM_COUNT >= 1 && STREAM_COUNT <= STREAM_MAX)
  `AKS_ASSERT_STATIC(groups_in_range_a, GROUP_COUNT >= 1 && GROUP_COUNT <= GROUP_MAX)
  `AKS_ASSERT_STATIC(route_block_aligned_a, REG_DEFAULT_ROUTE[ROUTE_BLOCK_LSB-1:0] == '0)
  `AKS_ASSERT_STATIC(keys_block_aligned_a, REG_KEYS_IN[STREAM_BLOCK_LSB-1:0] == '0)
  `AKS_ASSERT_STATIC(results_block_aligned_a, REG_RESULTS_OUT[STREAM_BLOCK_LSB-1:0] == '0)
  `AKS_ASSERT_STATIC(code_block_aligned_a, REG_CMD_DONE[CODE_BLOCK_LSB-1:0] == '0)

  `AKS_ASSERT_KNOWN(status_pop_known_a, st_pop_o)

  // Group-count snapshot
`ifndef AKS_ASSERT_OFF
  // Decoded apart from snapshot_take, so that a fault in the capture enable
  // fails these checks
  logic        free_read;
  logic [31:0] free_value_q;
  logic [31:0] snapshot_sum;

  always_ff @(posedge clk_i) begin
    if (free_read) begin
      free_value_q <= read_data;
    end
  end

  assign free_read = read_valid_i && (read_addr_i == REG_GROUPS_FREE);
  assign snapshot_sum = free_value_q + 32'(snapshot_allocated_q) + 32'(snapshot_quarantined_q);
`endif

  `AKS_ASSERT(snapshot_sum_a, free_read && alloc_ready_q |=> snapshot_sum == GROUP_COUNT)
  `AKS_ASSERT(allocated_hold_a, !free_read |=> $stable(snapshot_allocated_q))
  `AKS_ASSERT(quarantined_hold_a, !free_read |=> $stable(snapshot_quarantined_q))

endmodule
