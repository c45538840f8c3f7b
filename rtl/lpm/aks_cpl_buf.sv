// ============================================================================
// aks_cpl_buf.sv
// Completion slots, group re-issue and in-order release
// ============================================================================

`include "aks_assert.svh"

module aks_cpl_buf
  import aks_lpm_pkg::*;
#(
    parameter int unsigned STREAM_COUNT = 1,
    parameter int unsigned VRF_COUNT    = 1,
    parameter int unsigned SLOT_COUNT   = aks_lpm_pkg::SLOT_COUNT
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Slot allocation from the intake
    input  logic                                              alloc_valid_i,
    input  slot_alloc_t                                       alloc_i,
    // Lookup response lanes
    input  logic        [  PORT_COUNT-1:0]                    lk_rsp_valid_i,
    input  lookup_rsp_t [  PORT_COUNT-1:0]                    lk_rsp_i,
    output logic        [  PORT_COUNT-1:0]                    lk_rsp_ready_o,
    // Group read requests, taken when grp_ready_i[grp_port_o] is high
    output logic                                              grp_valid_o,
    output logic        [      PORT_W-1:0]                    grp_port_o,
    output lookup_req_t                                       grp_req_o,
    input  logic        [  PORT_COUNT-1:0]                    grp_ready_i,
    // Configuration and default routes
    input  logic        [GROUP_BASE_W-1:0]                    group_base_i,
    input  dflt_route_t [     VRF_MAX-1:0]                    default_route_i,
    // Result streams
    output logic        [STREAM_COUNT-1:0][STREAM_DATA_W-1:0] m_res_tdata_o,
    output logic        [STREAM_COUNT-1:0]                    m_res_tvalid_o,
    input  logic        [STREAM_COUNT-1:0]                    m_res_tready_i,
    // Release events
    output logic        [STREAM_COUNT-1:0]                    release_o,
    output res_status_e                                       release_status_o,
    output logic        [STREAM_COUNT-1:0][  EPOCH_SEQ_W-1:0] retire_seq_o
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned SLOT_W = $clog2(SLOT_COUNT);
  localparam int unsigned SLOTS_PER_STREAM = SLOT_COUNT / STREAM_COUNT;
  localparam int unsigned RING_W = $clog2(SLOTS_PER_STREAM);
  localparam int unsigned STREAM_W = (STREAM_COUNT > 1) ? $clog2(STREAM_COUNT) : 1;
  localparam int unsigned META_W = TAG_W + VRF_W;
  localparam int unsigned OUTCOME_W = 2 + DEPTH_W + NEXT_HOP_W;
  localparam int unsigned OUT_FIFO_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_FIFO_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Lane intake
  // --------------------------------------------------------------------------
  // Every lane is taken in every cycle. Ready is the reset net itself, so no
  // lane is taken while the buffer is in reset.
  logic [PORT_COUNT-1:0] lane_valid;

  assign lk_rsp_ready_o = {PORT_COUNT{rst_ni}};
  assign lane_valid     = lk_rsp_valid_i & lk_rsp_ready_o;

  // --------------------------------------------------------------------------
  // Response decode
  // --------------------------------------------------------------------------
  logic [PORT_COUNT-1:0]                lane_to_group;
  logic [PORT_COUNT-1:0]                lane_done;
  logic [PORT_COUNT-1:0]                lane_mem_error;
  logic [PORT_COUNT-1:0][   SLOT_W-1:0] lane_slot;
  logic [PORT_COUNT-1:0][  GROUP_W-1:0] lane_group;
  logic [PORT_COUNT-1:0][OUTCOME_W-1:0] lane_outcome;

  // An extended entry read from a group is a memory error
  always_comb begin
    for (int lane = 0; lane < PORT_COUNT; lane++) begin
      lane_to_group[lane] = lane_valid[lane] && !lk_rsp_i[lane].group &&
          !lk_rsp_i[lane].error && lk_rsp_i[lane].entry.valid && lk_rsp_i[lane].entry.extended;
      lane_done[lane] = lane_valid[lane] && !lane_to_group[lane];
      lane_mem_error[lane] = lk_rsp_i[lane].error ||
          (lk_rsp_i[lane].entry.valid && lk_rsp_i[lane].entry.extended);
      lane_slot[lane] = lk_rsp_i[lane].slot[SLOT_W-1:0];
      lane_group[lane] = lk_rsp_i[lane].entry.data[GROUP_W-1:0];
      lane_outcome[lane] = {
        lane_mem_error[lane],
        lk_rsp_i[lane].entry.valid,
        lk_rsp_i[lane].entry.depth,
        lk_rsp_i[lane].entry.data
      };
    end
  end

  // --------------------------------------------------------------------------
  // Group re-issue
  // --------------------------------------------------------------------------
  aks_cb_reissue #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_reissue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dest_we_i   (alloc_valid_i),
      .dest_slot_i (alloc_i.slot),
      .dest_low_i  (alloc_i.dest_low),
      .push_i      (lane_to_group),
      .push_slot_i (lane_slot),
      .push_group_i(lane_group),
      .group_base_i(group_base_i),
      .grp_valid_o (grp_valid_o),
      .grp_port_o  (grp_port_o),
      .grp_req_o   (grp_req_o),
      .grp_ready_i (grp_ready_i)
  );

  // --------------------------------------------------------------------------
  // Slot metadata
  // --------------------------------------------------------------------------
  logic              release_grant;
  logic [SLOT_W-1:0] release_slot;
  logic [META_W-1:0] meta_rdata;

  aks_ram_1r1w #(
      .WIDTH(META_W),
      .DEPTH(SLOT_COUNT)
  ) u_meta_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_i.slot),
      .wdata_i({alloc_i.tag, alloc_i.vrf}),
      .re_i   (release_grant),
      .raddr_i(release_slot),
      .rdata_o(meta_rdata)
  );

  // --------------------------------------------------------------------------
  // Lane RAMs and lane record
  // --------------------------------------------------------------------------
  // Each lane writes the final outcome of a slot into its own RAM, and the
  // slot's lane record names that RAM for the release.
  logic [SLOT_COUNT-1:0][PORT_COUNT-1:0] slot_hit;
  logic [SLOT_COUNT-1:0][    PORT_W-1:0] slot_lane;
  logic [SLOT_COUNT-1:0][    PORT_W-1:0] slot_lane_q;
  logic [SLOT_COUNT-1:0]                 done_set;
  logic [    PORT_W-1:0]                 release_lane;
  logic [PORT_COUNT-1:0]                 outcome_read;
  logic [PORT_COUNT-1:0][ OUTCOME_W-1:0] outcome_rdata;

  for (genvar lane = 0; lane < PORT_COUNT; lane++) begin : g_lane_ram
    assign outcome_read[lane] = release_grant && (release_lane == PORT_W'(lane));

    aks_ram_1r1w #(
        .WIDTH(OUTCOME_W),
        .DEPTH(SLOT_COUNT)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (lane_done[lane]),
        .waddr_i(lane_slot[lane]),
        .wdata_i(lane_outcome[lane]),
        .re_i   (outcome_read[lane]),
        .raddr_i(release_slot),
        .rdata_o(outcome_rdata[lane])
    );
  end

  // At most one lane finishes a slot in a cycle, so the lane number is an OR
  // of the hits with no priority
  always_comb begin
    slot_hit = '0;
    for (int lane = 0; lane < PORT_COUNT; lane++) begin
      if (lane_done[lane]) begin
        slot_hit[lane_slot[lane]][lane] = 1'b1;
      end
    end
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      done_set[slot]  = |slot_hit[slot];
      slot_lane[slot] = '0;
      for (int lane = 0; lane < PORT_COUNT; lane++) begin
        slot_lane[slot] |= slot_hit[slot][lane] ? PORT_W'(lane) : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (done_set[slot]) begin
        slot_lane_q[slot] <= slot_lane[slot];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Done bits
  // --------------------------------------------------------------------------
  logic [SLOT_COUNT-1:0] done_q;
  logic [SLOT_COUNT-1:0] done_clear;

  always_comb begin
    done_clear = '0;
    if (release_grant) begin
      done_clear[release_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q <= (done_q | done_set) & ~done_clear;
    end
  end

  // --------------------------------------------------------------------------
  // Head detect
  // --------------------------------------------------------------------------
  // head_ready_q holds the registered done bit of the head slot and
  // head_lane_q its lane record. Both the head and the slot after it are read
  // every cycle, so a release can be followed by the next one in the
  // following cycle. The lane record has no reset, so head_lane_q loads only
  // from a done slot, to keep X off the lane RAMs' read enables.
  logic [STREAM_COUNT-1:0][RING_W-1:0] head_q;
  logic [STREAM_COUNT-1:0]             head_ready_q;
  logic [STREAM_COUNT-1:0][PORT_W-1:0] head_lane_q;
  logic [STREAM_COUNT-1:0][SLOT_W-1:0] head_slot;
  logic [STREAM_COUNT-1:0][RING_W-1:0] next_index;
  logic [STREAM_COUNT-1:0][SLOT_W-1:0] next_slot;
  logic [STREAM_COUNT-1:0]             head_done;
  logic [STREAM_COUNT-1:0]             next_done;
  logic [STREAM_COUNT-1:0][PORT_W-1:0] head_lane;
  logic [STREAM_COUNT-1:0][PORT_W-1:0] next_lane;
  logic [STREAM_COUNT-1:0]             out_room;
  logic [STREAM_COUNT-1:0]             release_req;
  logic [STREAM_COUNT-1:0]             release_gnt;
  logic [    STREAM_W-1:0]             release_stream;

  always_comb begin
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      head_slot[stream]   = SLOT_W'(stream * SLOTS_PER_STREAM) | SLOT_W'(head_q[stream]);
      next_index[stream]  = head_q[stream] + 1'b1;
      next_slot[stream]   = SLOT_W'(stream * SLOTS_PER_STREAM) | SLOT_W'(next_index[stream]);
      head_done[stream]   = done_q[head_slot[stream]];
      next_done[stream]   = done_q[next_slot[stream]];
      head_lane[stream]   = slot_lane_q[head_slot[stream]];
      next_lane[stream]   = slot_lane_q[next_slot[stream]];
      release_req[stream] = head_ready_q[stream] && out_room[stream];
    end
  end

  aks_rr_arb #(
      .N(STREAM_COUNT)
  ) u_stream_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (release_req),
      .advance_i(release_grant),
      .valid_o  (release_grant),
      .gnt_o    (release_gnt),
      .gnt_idx_o(release_stream)
  );

  if (STREAM_COUNT > 1) begin : g_release_select
    assign release_slot = head_slot[release_stream];
    assign release_lane = head_lane_q[release_stream];
  end else begin : g_release_single
    assign release_slot = head_slot[0];
    assign release_lane = head_lane_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      head_ready_q <= '0;
      head_lane_q  <= '0;
    end else begin
      for (int stream = 0; stream < STREAM_COUNT; stream++) begin
        if (release_gnt[stream]) begin
          head_q[stream]       <= head_q[stream] + 1'b1;
          head_ready_q[stream] <= next_done[stream];
          if (next_done[stream]) begin
            head_lane_q[stream] <= next_lane[stream];
          end
        end else begin
          head_ready_q[stream] <= head_done[stream];
          if (head_done[stream]) begin
            head_lane_q[stream] <= head_lane[stream];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result read and default-route resolution
  // --------------------------------------------------------------------------
  logic                         read_valid_q;
  logic        [  STREAM_W-1:0] read_stream_q;
  logic        [    PORT_W-1:0] read_lane_q;
  logic                         read_mem_error;
  logic                         read_entry_valid;
  logic        [   DEPTH_W-1:0] read_depth;
  logic        [NEXT_HOP_W-1:0] read_next_hop;
  logic        [     TAG_W-1:0] read_tag;
  logic        [     VRF_W-1:0] read_vrf;
  logic        [     VRF_W-1:0] default_index;
  dflt_route_t                  read_default;
  result_t                      result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= release_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_grant) begin
      read_stream_q <= release_stream;
      read_lane_q   <= release_lane;
    end
  end

  assign {read_mem_error, read_entry_valid, read_depth, read_next_hop} = outcome_rdata[read_lane_q];
  assign {read_tag, read_vrf} = meta_rdata;

  // The default route is sampled in the cycle before retire_seq_o counts the
  // slot, so a route written after a marker retires never reaches an older
  // lookup.
  assign default_index = (VRF_COUNT > 1) ? read_vrf : '0;
  assign read_default = default_route_i[default_index];

  always_comb begin
    result        = '0;
    result.tag    = read_tag;
    result.status = RES_MISS;
    if (read_mem_error) begin
      result.status = RES_MEM_ERROR;
    end else if (read_entry_valid) begin
      result.status   = RES_HIT;
      result.length   = read_depth;
      result.next_hop = read_next_hop;
    end else if (read_default.valid) begin
      result.status   = RES_HIT;
      result.next_hop = read_default.next_hop;
    end
  end

  // --------------------------------------------------------------------------
  // Output FIFOs and slices
  // --------------------------------------------------------------------------
  // out_count_q counts results of a stream from grant until they leave its
  // FIFO, so a granted result always finds room.
  logic [STREAM_COUNT-1:0][  OUT_COUNT_W-1:0] out_count_q;
  logic [STREAM_COUNT-1:0]                    out_push;
  logic [STREAM_COUNT-1:0]                    out_push_ready;
  logic [STREAM_COUNT-1:0]                    out_pop_valid;
  logic [STREAM_COUNT-1:0]                    out_pop_ready;
  logic [STREAM_COUNT-1:0]                    out_pop;
  logic [STREAM_COUNT-1:0][STREAM_DATA_W-1:0] out_pop_data;
  logic [STREAM_COUNT-1:0][  OUT_COUNT_W-1:0] out_level;

  for (genvar stream = 0; stream < STREAM_COUNT; stream++) begin : g_stream
    assign out_push[stream] = read_valid_q && (read_stream_q == STREAM_W'(stream));
    assign out_pop[stream]  = out_pop_valid[stream] && out_pop_ready[stream];
    assign out_room[stream] = (out_count_q[stream] != OUT_COUNT_W'(OUT_FIFO_DEPTH));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_count_q[stream] <= '0;
      end else if (release_gnt[stream] != out_pop[stream]) begin
        out_count_q[stream] <= release_gnt[stream] ? out_count_q[stream] + 1'b1 :
            out_count_q[stream] - 1'b1;
      end
    end

    aks_fifo #(
        .WIDTH(STREAM_DATA_W),
        .DEPTH(OUT_FIFO_DEPTH)
    ) u_out_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(out_push[stream]),
        .push_ready_o(out_push_ready[stream]),
        .push_data_i (result),
        .pop_valid_o (out_pop_valid[stream]),
        .pop_ready_i (out_pop_ready[stream]),
        .pop_data_o  (out_pop_data[stream]),
        .level_o     (out_level[stream])
    );

    aks_reg_slice #(
        .WIDTH(STREAM_DATA_W)
    ) u_out_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .accept_i   (1'b1),
        .in_valid_i (out_pop_valid[stream]),
        .in_ready_o (out_pop_ready[stream]),
        .in_data_i  (out_pop_data[stream]),
        .out_valid_o(m_res_tvalid_o[stream]),
        .out_ready_i(m_res_tready_i[stream]),
        .out_data_o (m_res_tdata_o[stream])
    );

    `AKS_ASSERT_NEVER(out_push_dropped_a, out_push[stream] && !out_push_ready[stream])
    `AKS_ASSERT(out_count_in_range_a, out_count_q[stream] <= OUT_COUNT_W'(OUT_FIFO_DEPTH))
    `AKS_ASSERT(out_count_covers_fifo_a, out_level[stream] <= out_count_q[stream])
    `AKS_ASSERT_HANDSHAKE(res_hold_a, m_res_tvalid_o[stream], m_res_tready_i[stream],
                          m_res_tdata_o[stream])
    `AKS_ASSERT(res_data_known_a, m_res_tvalid_o[stream] |-> !$isunknown(m_res_tdata_o[stream]))
  end

  // --------------------------------------------------------------------------
  // Release events and retirement count
  // --------------------------------------------------------------------------
  logic        [STREAM_COUNT-1:0]                  release_q;
  res_status_e                                     release_status_q;
  logic        [STREAM_COUNT-1:0][EPOCH_SEQ_W-1:0] retire_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q        <= '0;
      release_status_q <= RES_MISS;
      retire_seq_q     <= '0;
    end else begin
      release_q <= out_push;
      if (read_valid_q) begin
        release_status_q <= result.status;
      end
      for (int stream = 0; stream < STREAM_COUNT; stream++) begin
        if (out_push[stream]) begin
          retire_seq_q[stream] <= retire_seq_q[stream] + 1'b1;
        end
      end
    end
  end

  assign release_o        = release_q;
  assign release_status_o = release_status_q;
  assign retire_seq_o     = retire_seq_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(stream_count_a, (STREAM_COUNT == 1) || (STREAM_COUNT == 2))
  `AKS_ASSERT_STATIC(vrf_count_a, (VRF_COUNT >= 1) && (VRF_COUNT <= VRF_MAX))
  `AKS_ASSERT_STATIC(ring_power_of_two_a, SLOTS_PER_STREAM == (1 << RING_W))

  for (genvar lane = 0; lane < PORT_COUNT; lane++) begin : g_lane_assert
    `AKS_ASSERT(rsp_known_a, lk_rsp_valid_i[lane] |-> !$isunknown(lk_rsp_i[lane]))
    `AKS_ASSERT(rsp_slot_in_range_a,
                lk_rsp_valid_i[lane] |-> (int'(lk_rsp_i[lane].slot) < SLOT_COUNT))
    for (genvar other = lane + 1; other < PORT_COUNT; other++) begin : g_pair
      `AKS_ASSERT_NEVER(
          one_lane_per_slot_a,
          lane_valid[lane] && lane_valid[other] && (lane_slot[lane] == lane_slot[other]))
    end
  end

  `AKS_ASSERT_KNOWN(alloc_valid_known_a, alloc_valid_i)
  `AKS_ASSERT_KNOWN(rsp_valid_known_a, lk_rsp_valid_i)
  `AKS_ASSERT(alloc_known_a, alloc_valid_i |-> !$isunknown(alloc_i))
  `AKS_ASSERT(alloc_vrf_in_range_a, alloc_valid_i |-> (int'(alloc_i.vrf) < VRF_COUNT))
  `AKS_ASSERT_NEVER(done_twice_a, (done_set & done_q) != '0)
  `AKS_ASSERT_NEVER(done_set_and_clear_a, (done_set & done_clear) != '0)
  `AKS_ASSERT(release_of_done_slot_a, release_grant |-> done_q[release_slot])
  `AKS_ASSERT(release_onehot_a, $onehot0(release_o))
  `AKS_ASSERT_KNOWN(release_known_a, release_o)
  `AKS_ASSERT_KNOWN(res_valid_known_a, m_res_tvalid_o)
  `AKS_ASSERT_KNOWN(head_lane_known_a, head_lane_q)

  // Slot life cycle, kept for checking only
`ifndef AKS_ASSERT_OFF
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_FIRST = 2'd1;
  localparam logic [1:0] SLOT_GROUP = 2'd2;
  localparam logic [1:0] SLOT_DONE = 2'd3;

  logic [SLOT_COUNT-1:0][1:0] slot_state_q;
  logic [STREAM_COUNT-1:0][RING_W-1:0] alloc_ptr_q;
  logic [STREAM_COUNT-1:0][RING_W-1:0] release_ptr_q;
  logic [STREAM_W-1:0] alloc_stream;
  logic [RING_W-1:0] alloc_index;
  logic [PORT_COUNT-1:0] rsp_expected;

  assign alloc_stream = (STREAM_COUNT > 1) ? STREAM_W'(alloc_i.slot >> RING_W) : '0;
  assign alloc_index  = alloc_i.slot[RING_W-1:0];

  always_comb begin
    for (int lane = 0; lane < PORT_COUNT; lane++) begin
      rsp_expected[lane] = slot_state_q[lane_slot[lane]] ==
          (lk_rsp_i[lane].group ? SLOT_GROUP : SLOT_FIRST);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q  <= '0;
      alloc_ptr_q   <= '0;
      release_ptr_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        slot_state_q[alloc_i.slot] <= SLOT_FIRST;
        alloc_ptr_q[alloc_stream]  <= alloc_ptr_q[alloc_stream] + 1'b1;
      end
      for (int lane = 0; lane < PORT_COUNT; lane++) begin
        if (lane_valid[lane]) begin
          slot_state_q[lane_slot[lane]] <= lane_to_group[lane] ? SLOT_GROUP : SLOT_DONE;
        end
      end
      if (release_grant) begin
        slot_state_q[release_slot]    <= SLOT_FREE;
        release_ptr_q[release_stream] <= release_ptr_q[release_stream] + 1'b1;
      end
    end
  end
`endif

  `AKS_ASSERT(alloc_in_ring_order_a, alloc_valid_i |-> alloc_index == alloc_ptr_q[alloc_stream])
  `AKS_ASSERT(alloc_of_free_slot_a, alloc_valid_i |-> slot_state_q[alloc_i.slot] == SLOT_FREE)
  `AKS_ASSERT_NEVER(rsp_for_slot_not_pending_a, (lk_rsp_valid_i & ~rsp_expected) != '0)
  `AKS_ASSERT(release_in_ring_order_a,
              release_grant |-> release_slot[RING_W-1:0] == release_ptr_q[release_stream])
  `AKS_ASSERT(release_after_done_a, release_grant |-> slot_state_q[release_slot] == SLOT_DONE)

endmodule
