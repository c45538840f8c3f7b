// ============================================================================
// aks_key_intake.sv
// Key slices, stream arbitration, slot allocation and credit
// ============================================================================

`include "aks_assert.svh"

module aks_key_intake
  import aks_lpm_pkg::*;
#(
    parameter int unsigned STREAM_COUNT     = 1,
    parameter int unsigned VRF_COUNT        = 1,
    parameter int unsigned SLOTS_PER_STREAM = 1024
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Key streams
    input  logic        [STREAM_COUNT-1:0][STREAM_DATA_W-1:0] s_key_tdata_i,
    input  logic        [STREAM_COUNT-1:0]                    s_key_tvalid_i,
    output logic        [STREAM_COUNT-1:0]                    s_key_tready_o,
    // Configuration
    input  logic                                              enable_i,
    input  logic        [TABLE_BASE_W-1:0]                    table_base_i,
    // First-level read requests, taken when fl_ready_i[fl_port_o] is high
    output logic                                              fl_valid_o,
    output logic        [      PORT_W-1:0]                    fl_port_o,
    output lookup_req_t                                       fl_req_o,
    input  logic        [  PORT_COUNT-1:0]                    fl_ready_i,
    // Slot allocation into the completion buffer
    output logic                                              alloc_valid_o,
    output slot_alloc_t                                       alloc_o,
    // Credit return and epoch sequence
    input  logic        [STREAM_COUNT-1:0]                    release_i,
    output logic        [STREAM_COUNT-1:0][  EPOCH_SEQ_W-1:0] alloc_seq_o,
    // Counter events and idle
    output logic        [STREAM_COUNT-1:0]                    key_taken_o,
    output logic                                              idle_o
);

  localparam int unsigned SLOT_PTR_W = $clog2(SLOTS_PER_STREAM);
  localparam int unsigned CREDIT_W = $clog2(SLOTS_PER_STREAM + 1);
  localparam int unsigned DEST_FL_LSB = 11;
  localparam int unsigned DEST_LANE_LSB = 8;
  localparam int unsigned DEST_LOW_W = 8;
  localparam logic [CREDIT_W-1:0] CREDIT_FULL = CREDIT_W'(SLOTS_PER_STREAM);

  // ==========================================================================
  // Input slices
  // ==========================================================================
  logic [STREAM_COUNT-1:0] head_valid;
  logic [STREAM_COUNT-1:0] head_ready;
  key_t [STREAM_COUNT-1:0] head_key;

  for (genvar s = 0; s < STREAM_COUNT; s++) begin : g_slice
    aks_reg_slice #(
        .WIDTH(STREAM_DATA_W)
    ) u_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .accept_i   (enable_i),
        .in_valid_i (s_key_tvalid_i[s]),
        .in_ready_o (s_key_tready_o[s]),
        .in_data_i  (s_key_tdata_i[s]),
        .out_valid_o(head_valid[s]),
        .out_ready_i(head_ready[s]),
        .out_data_o (head_key[s])
    );
  end

  // ==========================================================================
  // Head key decode and eligibility
  // ==========================================================================
  logic [STREAM_COUNT-1:0][     VRF_W-1:0] head_vrf;
  logic [STREAM_COUNT-1:0][    BEAT_W-1:0] head_beat;
  logic [STREAM_COUNT-1:0][    PORT_W-1:0] head_port;
  logic [STREAM_COUNT-1:0][    SLOT_W-1:0] head_slot;
  logic [STREAM_COUNT-1:0]                 eligible;

  logic [STREAM_COUNT-1:0][  CREDIT_W-1:0] credit_q;
  logic [STREAM_COUNT-1:0][  CREDIT_W-1:0] credit_d;
  logic [STREAM_COUNT-1:0]                 has_credit_q;
  logic [STREAM_COUNT-1:0]                 has_credit_d;
  logic [STREAM_COUNT-1:0][SLOT_PTR_W-1:0] slot_ptr_q;
  logic [STREAM_COUNT-1:0][SLOT_PTR_W-1:0] slot_ptr_d;

  for (genvar s = 0; s < STREAM_COUNT; s++) begin : g_head
    if (VRF_COUNT > 1) begin : g_vrf
      assign head_vrf[s] = head_key[s].vrf;
    end else begin : g_no_vrf
      assign head_vrf[s] = '0;
    end

    assign head_beat[s] = {table_base_i, head_vrf[s], head_key[s].dest[31:DEST_FL_LSB]};
    assign head_port[s] = port_of(head_beat[s]);
    assign head_slot[s] = SLOT_W'(s * SLOTS_PER_STREAM) | SLOT_W'(slot_ptr_q[s]);

    // Gating the push on fl_ready_i is safe because the scheduler drives it from registers.
    // ENABLE closes the input slice instead, so a key already accepted is always looked up.
    assign eligible[s]  = head_valid[s] && has_credit_q[s] && fl_ready_i[head_port[s]];
  end

  // ==========================================================================
  // Stream arbitration
  // ==========================================================================
  localparam int unsigned STREAM_IDX_W = (STREAM_COUNT > 1) ? $clog2(STREAM_COUNT) : 1;

  logic                    take_any;
  logic [STREAM_COUNT-1:0] take;
  logic [STREAM_IDX_W-1:0] take_idx;

  aks_rr_arb #(
      .N(STREAM_COUNT)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .advance_i(take_any),
      .valid_o  (take_any),
      .gnt_o    (take),
      .gnt_idx_o(take_idx)
  );

  assign head_ready = take;

  // ==========================================================================
  // Selected key
  // ==========================================================================
  key_t              sel_key;
  logic [ VRF_W-1:0] sel_vrf;
  logic [BEAT_W-1:0] sel_beat;
  logic [PORT_W-1:0] sel_port;
  logic [SLOT_W-1:0] sel_slot;

  always_comb begin
    sel_key  = '0;
    sel_vrf  = '0;
    sel_beat = '0;
    sel_port = '0;
    sel_slot = '0;
    for (int s = 0; s < STREAM_COUNT; s++) begin
      sel_key |= take[s] ? head_key[s] : '0;
      sel_vrf |= take[s] ? head_vrf[s] : '0;
      sel_beat |= take[s] ? head_beat[s] : '0;
      sel_port |= take[s] ? head_port[s] : '0;
      sel_slot |= take[s] ? head_slot[s] : '0;
    end
  end

  // ==========================================================================
  // First-level request and slot allocation
  // ==========================================================================
  assign fl_valid_o       = take_any;
  assign fl_port_o        = sel_port;
  assign fl_req_o.beat    = sel_beat;
  assign fl_req_o.lane    = sel_key.dest[DEST_LANE_LSB+:LANE_W];
  assign fl_req_o.slot    = sel_slot;

  assign alloc_valid_o    = take_any;
  assign alloc_o.slot     = sel_slot;
  assign alloc_o.tag      = sel_key.tag;
  assign alloc_o.vrf      = sel_vrf;
  assign alloc_o.dest_low = sel_key.dest[DEST_LOW_W-1:0];

  assign key_taken_o      = take;

  // ==========================================================================
  // Credits, slot rings and sequence numbers
  // ==========================================================================
  logic [STREAM_COUNT-1:0][EPOCH_SEQ_W-1:0] alloc_seq_q;
  logic [STREAM_COUNT-1:0][EPOCH_SEQ_W-1:0] alloc_seq_d;
  logic idle_q, idle_d;

  // A key in its input handshake counts as in flight
  always_comb begin
    idle_d = (s_key_tvalid_i & s_key_tready_o) == '0;
    for (int s = 0; s < STREAM_COUNT; s++) begin
      credit_d[s]     = credit_q[s] - CREDIT_W'(take[s]) + CREDIT_W'(release_i[s]);
      has_credit_d[s] = (credit_d[s] != '0);
      slot_ptr_d[s]   = slot_ptr_q[s] + SLOT_PTR_W'(take[s]);
      alloc_seq_d[s]  = alloc_seq_q[s] + EPOCH_SEQ_W'(take[s]);
      idle_d          = idle_d && (credit_d[s] == CREDIT_FULL) && !head_valid[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q     <= {STREAM_COUNT{CREDIT_FULL}};
      has_credit_q <= '1;
      slot_ptr_q   <= '0;
      alloc_seq_q  <= '0;
      idle_q       <= 1'b1;
    end else begin
      credit_q     <= credit_d;
      has_credit_q <= has_credit_d;
      slot_ptr_q   <= slot_ptr_d;
      alloc_seq_q  <= alloc_seq_d;
      idle_q       <= idle_d;
    end
  end

  assign alloc_seq_o = alloc_seq_q;
  assign idle_o      = idle_q;

  // Fields of the key stream that the lookup does not use
  logic [STREAM_COUNT-1:0] key_unused;
  for (genvar s = 0; s < STREAM_COUNT; s++) begin : g_key_unused
    assign key_unused[s] = ^{head_key[s].reserved, head_key[s].vrf};
  end
  logic take_idx_unused;
  assign take_idx_unused = ^take_idx;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(slots_power_of_two_a, (SLOTS_PER_STREAM & (SLOTS_PER_STREAM - 1)) == 0)
  `AKS_ASSERT_STATIC(slots_fit_a, STREAM_COUNT * SLOTS_PER_STREAM <= SLOT_COUNT)
  `AKS_ASSERT_STATIC(streams_in_range_a, STREAM_COUNT >= 1 && STREAM_COUNT <= STREAM_MAX)
  `AKS_ASSERT_STATIC(vrfs_in_range_a, VRF_COUNT >= 1 && VRF_COUNT <= VRF_MAX)
  `AKS_ASSERT_STATIC(beat_width_a, TABLE_BASE_W + VRF_W + 32 - DEST_FL_LSB == BEAT_W)

  `AKS_ASSERT(push_has_room_a, fl_valid_o |-> fl_ready_i[fl_port_o])
  `AKS_ASSERT(push_port_a, fl_valid_o |-> fl_port_o == port_of(fl_req_o.beat))
  `AKS_ASSERT(closed_when_disabled_a, !enable_i |=> s_key_tready_o == '0)
  `AKS_ASSERT(alloc_with_push_a, alloc_valid_o == fl_valid_o)
  `AKS_ASSERT(one_key_per_cycle_a, $onehot0(key_taken_o))
  `AKS_ASSERT_KNOWN(fl_valid_known_a, fl_valid_o)
  `AKS_ASSERT(fl_req_known_a, fl_valid_o |-> !$isunknown({fl_port_o, fl_req_o, alloc_o}))
  `AKS_ASSERT_KNOWN(release_known_a, release_i)

  for (genvar s = 0; s < STREAM_COUNT; s++) begin : g_assert
    `AKS_ASSERT_HANDSHAKE(key_hold_a, s_key_tvalid_i[s], s_key_tready_o[s], s_key_tdata_i[s])
    `AKS_ASSERT(credit_range_a, credit_q[s] <= CREDIT_FULL)
    `AKS_ASSERT_NEVER(release_without_slot_a, release_i[s] && credit_q[s] == CREDIT_FULL)
    `AKS_ASSERT(take_with_credit_a, take[s] |-> credit_q[s] != '0)
    `AKS_ASSERT(has_credit_match_a, has_credit_q[s] == (credit_q[s] != '0))
  end

endmodule
