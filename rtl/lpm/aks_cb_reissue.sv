// ============================================================================
// aks_cb_reissue.sv
// Group read re-issue of the completion buffer
// ============================================================================

`include "aks_assert.svh"

module aks_cb_reissue
  import aks_lpm_pkg::*;
#(
    parameter  int unsigned SLOT_COUNT   = aks_lpm_pkg::SLOT_COUNT,
    localparam int unsigned SLOT_W       = $clog2(SLOT_COUNT),
    localparam int unsigned BANK_W       = $clog2(BANK_COUNT),
    localparam int unsigned BANK_INDEX_W = SLOT_W - BANK_W
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // Destination bits written at allocation
    input  logic                                             dest_we_i,
    input  logic        [      SLOT_W-1:0]                   dest_slot_i,
    input  logic        [             7:0]                   dest_low_i,
    // Group-pending slots, at most one per bank and cycle
    input  logic        [  BANK_COUNT-1:0]                   push_i,
    input  logic        [  BANK_COUNT-1:0][BANK_INDEX_W-1:0] push_index_i,
    input  logic        [  BANK_COUNT-1:0][     GROUP_W-1:0] push_group_i,
    // Group read requests
    input  logic        [GROUP_BASE_W-1:0]                   group_base_i,
    output logic                                             grp_valid_o,
    output logic        [      PORT_W-1:0]                   grp_port_o,
    output lookup_req_t                                      grp_req_o,
    input  logic        [  PORT_COUNT-1:0]                   grp_ready_i
);

  localparam int unsigned BANK_DEPTH = SLOT_COUNT / BANK_COUNT;
  localparam int unsigned PENDING_W = BANK_INDEX_W + GROUP_W;
  localparam int unsigned DEST_HIGH_W = 5;

  // --------------------------------------------------------------------------
  // Re-issue FIFOs
  // --------------------------------------------------------------------------
  logic [BANK_COUNT-1:0]                head_valid;
  logic [BANK_COUNT-1:0][PENDING_W-1:0] head_data;
  logic [BANK_COUNT-1:0]                bank_pop;

  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank
    aks_cb_ram_fifo #(
        .WIDTH(PENDING_W),
        .DEPTH(BANK_DEPTH)
    ) u_pending (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (push_i[bank]),
        .push_data_i({push_index_i[bank], push_group_i[bank]}),
        .pop_valid_o(head_valid[bank]),
        .pop_i      (bank_pop[bank]),
        .pop_data_o (head_data[bank])
    );
  end

  // --------------------------------------------------------------------------
  // Pipeline control
  // --------------------------------------------------------------------------
  logic                  fetch_valid_q;
  logic                  out_fire;
  logic                  out_free;
  logic                  fetch_advance;
  logic                  fetch_free;
  logic                  pick_valid;
  logic [BANK_COUNT-1:0] pick;
  logic [    BANK_W-1:0] pick_bank;
  logic                  pop;

  assign out_fire      = grp_valid_o && grp_ready_i[grp_port_o];
  assign out_free      = !grp_valid_o || out_fire;
  assign fetch_advance = fetch_valid_q && out_free;
  assign fetch_free    = !fetch_valid_q || fetch_advance;
  assign pop           = pick_valid && fetch_free;
  assign bank_pop      = pick & {BANK_COUNT{fetch_free}};

  aks_rr_arb #(
      .N(BANK_COUNT)
  ) u_bank_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (head_valid),
      .advance_i(pop),
      .valid_o  (pick_valid),
      .gnt_o    (pick),
      .gnt_idx_o(pick_bank)
  );

  // --------------------------------------------------------------------------
  // Destination read
  // --------------------------------------------------------------------------
  logic [BANK_INDEX_W-1:0] pick_index;
  logic [     GROUP_W-1:0] pick_group;
  logic [      SLOT_W-1:0] pick_slot;
  logic [     GROUP_W-1:0] fetch_group_q;
  logic [      SLOT_W-1:0] fetch_slot_q;
  logic [             7:0] fetch_dest;

  assign {pick_index, pick_group} = head_data[pick_bank];
  assign pick_slot = {pick_index, pick_bank};

  aks_ram_1r1w #(
      .WIDTH(8),
      .DEPTH(SLOT_COUNT)
  ) u_dest_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (dest_we_i),
      .waddr_i(dest_slot_i),
      .wdata_i(dest_low_i),
      .re_i   (pop),
      .raddr_i(pick_slot),
      .rdata_o(fetch_dest)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else if (fetch_free) begin
      fetch_valid_q <= pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      fetch_group_q <= pick_group;
      fetch_slot_q  <= pick_slot;
    end
  end

  // --------------------------------------------------------------------------
  // Group request register
  // --------------------------------------------------------------------------
  logic                     grp_valid_q;
  logic        [PORT_W-1:0] grp_port_q;
  lookup_req_t              grp_req_q;
  lookup_req_t              fetch_req;

  assign fetch_req.beat = {group_base_i, fetch_group_q, fetch_dest[7:LANE_W]};
  assign fetch_req.lane = fetch_dest[LANE_W-1:0];
  assign fetch_req.slot = fetch_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_valid_q <= 1'b0;
    end else if (out_free) begin
      grp_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_advance) begin
      grp_req_q  <= fetch_req;
      grp_port_q <= port_of(fetch_req.beat);
    end
  end

  assign grp_valid_o = grp_valid_q;
  assign grp_port_o  = grp_port_q;
  assign grp_req_o   = grp_req_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(beat_fields_a, GROUP_BASE_W + GROUP_W + DEST_HIGH_W == BEAT_W)
  `AKS_ASSERT_STATIC(bank_count_power_of_two_a, BANK_COUNT == (1 << BANK_W))
  `AKS_ASSERT_HANDSHAKE(grp_hold_a, grp_valid_o, grp_ready_i[grp_port_o], {grp_port_o, grp_req_o})
  `AKS_ASSERT_KNOWN(grp_valid_known_a, grp_valid_o)
  `AKS_ASSERT(grp_req_known_a, grp_valid_o |-> !$isunknown({grp_port_o, grp_req_o}))
  `AKS_ASSERT(grp_port_matches_beat_a, grp_valid_o |-> grp_port_o == port_of(grp_req_o.beat))
  `AKS_ASSERT_KNOWN(push_known_a, push_i)
  `AKS_ASSERT_NEVER(pop_without_head_a, (bank_pop & ~head_valid) != '0)
  `AKS_ASSERT(pop_onehot_a, $onehot0(bank_pop))

endmodule
