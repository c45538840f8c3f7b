// ============================================================================
// aks_cb_reissue.sv
// Group read re-issue of the completion buffer
// ============================================================================

`include "aks_assert.svh"

module aks_cb_reissue
  import aks_lpm_pkg::*;
#(
    parameter  int unsigned SLOT_COUNT = aks_lpm_pkg::SLOT_COUNT,
    localparam int unsigned SLOT_W     = $clog2(SLOT_COUNT)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Destination bits written at allocation
    input  logic                                        dest_we_i,
    input  logic        [      SLOT_W-1:0]              dest_slot_i,
    input  logic        [             7:0]              dest_low_i,
    // Group-pending slots, at most one per lane and cycle
    input  logic        [  PORT_COUNT-1:0]              push_i,
    input  logic        [  PORT_COUNT-1:0][ SLOT_W-1:0] push_slot_i,
    input  logic        [  PORT_COUNT-1:0][GROUP_W-1:0] push_group_i,
    // Group read requests
    input  logic        [GROUP_BASE_W-1:0]              group_base_i,
    output logic                                        grp_valid_o,
    output logic        [      PORT_W-1:0]              grp_port_o,
    output lookup_req_t                                 grp_req_o,
    input  logic        [  PORT_COUNT-1:0]              grp_ready_i
);

  localparam int unsigned PENDING_W = SLOT_W + GROUP_W;
  localparam int unsigned DEST_HIGH_W = 5;

  // --------------------------------------------------------------------------
  // Pending FIFO
  // --------------------------------------------------------------------------
  // Slots wait for their group reads in the order in which the lanes
  // delivered them. The FIFO has a place for every slot, so it never
  // overflows.
  logic                                 pick_valid;
  logic [    SLOT_W-1:0]                pick_slot;
  logic [   GROUP_W-1:0]                pick_group;
  logic [PORT_COUNT-1:0][PENDING_W-1:0] push_data;
  logic                                 pop;

  always_comb begin
    for (int lane = 0; lane < PORT_COUNT; lane++) begin
      push_data[lane] = {push_slot_i[lane], push_group_i[lane]};
    end
  end

  aks_cb_pending #(
      .WIDTH     (PENDING_W),
      .DEPTH     (SLOT_COUNT),
      .PUSH_COUNT(PORT_COUNT)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_data_i(push_data),
      .pop_valid_o(pick_valid),
      .pop_i      (pop),
      .pop_data_o ({pick_slot, pick_group})
  );

  // --------------------------------------------------------------------------
  // Pipeline control
  // --------------------------------------------------------------------------
  logic fetch_valid_q;
  logic out_fire;
  logic out_free;
  logic fetch_advance;
  logic fetch_free;

  assign out_fire      = grp_valid_o && grp_ready_i[grp_port_o];
  assign out_free      = !grp_valid_o || out_fire;
  assign fetch_advance = fetch_valid_q && out_free;
  assign fetch_free    = !fetch_valid_q || fetch_advance;
  assign pop           = pick_valid && fetch_free;

  // --------------------------------------------------------------------------
  // Destination read
  // --------------------------------------------------------------------------
  logic [GROUP_W-1:0] fetch_group_q;
  logic [ SLOT_W-1:0] fetch_slot_q;
  logic [        7:0] fetch_dest;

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
  `AKS_ASSERT_HANDSHAKE(grp_hold_a, grp_valid_o, grp_ready_i[grp_port_o], {grp_port_o, grp_req_o})
  `AKS_ASSERT_KNOWN(grp_valid_known_a, grp_valid_o)
  `AKS_ASSERT(grp_req_known_a, grp_valid_o |-> !$isunknown({grp_port_o, grp_req_o}))
  `AKS_ASSERT(grp_port_matches_beat_a, grp_valid_o |-> grp_port_o == port_of(grp_req_o.beat))
  `AKS_ASSERT_KNOWN(push_known_a, push_i)

endmodule
