// ============================================================================
// aks_ecmp_intake.sv
// Request intake, bubble insertion and reset sweep
// ============================================================================

`include "aks_assert.svh"

module aks_ecmp_intake
  import aks_ecmp_pkg::*;
#(
    parameter int unsigned GROUP_COUNT  = 1024,
    parameter int unsigned BUCKET_COUNT = 8192
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Request stream
    input  logic    [    REQ_DATA_W-1:0] s_req_tdata_i,
    input  logic    [    REQ_USER_W-1:0] s_req_tuser_i,
    input  logic                         s_req_tvalid_i,
    output logic                         s_req_tready_o,
    // Flow control
    input  logic                         enable_i,
    // Bubbles from the command engine
    input  logic                         issue_valid_i,
    input  logic                         issue_force_i,
    input  bubble_t                      issue_bubble_i,
    output logic                         issue_ready_o,
    // Result credit
    input  logic                         credit_return_i,
    // Stage I to H
    output slot_t                        i_slot_o,
    output flow_t                        i_flow_o,
    output logic                         i_fragment_o,
    output logic    [   REQ_GROUP_W-1:0] i_group_o,
    output logic    [BUCKET_INDEX_W-1:0] i_index_o,
    output logic    [    CMD_DATA_W-1:0] i_data_o,
    // Readiness, events and idle
    output logic                         ready_o,
    output logic                         request_taken_o,
    output logic                         bubble_taken_o,
    output logic                         idle_o
);

  localparam int unsigned SWEEP_LENGTH = sweep_length(GROUP_COUNT, BUCKET_COUNT);
  localparam int unsigned SWEEP_W = $clog2(SWEEP_LENGTH);
  localparam logic [SWEEP_W-1:0] SWEEP_LAST = SWEEP_W'(SWEEP_LENGTH - 1);

  // ==========================================================================
  // Sweep after reset
  // ==========================================================================
  // One sweep step per cycle from the first cycle after reset. The step
  // index wraps to zero after the last step, because the length is a power
  // of two.
  logic [SWEEP_W-1:0] sweep_index_q;
  logic               ready_q;
  logic               sweeping;

  assign sweeping = !ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_index_q <= '0;
      ready_q       <= 1'b0;
    end else if (sweeping) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      ready_q       <= (sweep_index_q == SWEEP_LAST);
    end
  end

  assign ready_o = ready_q;

  // ==========================================================================
  // Request handshake, credits and bubbles
  // ==========================================================================
  logic request_open;
  logic take_request;
  logic take_bubble;
  logic credits_full;

  // Command bubbles are held by the command engine until the sweep has ended
  assign request_open = enable_i && ready_q;

  aks_bubble_intake #(
      .CREDITS(CREDIT_COUNT)
  ) u_bubble_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_valid_i      (s_req_tvalid_i),
      .s_ready_o      (s_req_tready_o),
      .open_i         (request_open),
      .issue_valid_i  (issue_valid_i),
      .issue_force_i  (issue_force_i),
      .issue_ready_o  (issue_ready_o),
      .credit_return_i(credit_return_i),
      .take_request_o (take_request),
      .take_bubble_o  (take_bubble),
      .credits_full_o (credits_full)
  );

  // ==========================================================================
  // Stage I registers
  // ==========================================================================
  req_data_t                      req_data;
  req_user_t                      req_user;
  slot_t                          i_slot_d;
  slot_t                          i_slot_q;
  flow_t                          i_flow_d;
  flow_t                          i_flow_q;
  logic                           i_fragment_d;
  logic                           i_fragment_q;
  logic      [   REQ_GROUP_W-1:0] i_group_d;
  logic      [   REQ_GROUP_W-1:0] i_group_q;
  logic      [BUCKET_INDEX_W-1:0] i_index_d;
  logic      [BUCKET_INDEX_W-1:0] i_index_q;
  logic      [    CMD_DATA_W-1:0] i_data_d;
  logic      [    CMD_DATA_W-1:0] i_data_q;

  assign req_data = req_data_t'(s_req_tdata_i);
  assign req_user = req_user_t'(s_req_tuser_i);

  // Fields that a slot does not use are cleared
  always_comb begin
    i_slot_d     = '0;
    i_flow_d     = '0;
    i_fragment_d = 1'b0;
    i_group_d    = '0;
    i_index_d    = '0;
    i_data_d     = '0;
    if (sweeping) begin
      i_slot_d.valid  = 1'b1;
      i_slot_d.bubble = 1'b1;
      i_slot_d.op     = OP_SWEEP;
      i_index_d       = BUCKET_INDEX_W'(sweep_index_q);
    end else if (take_request) begin
      i_slot_d.valid    = 1'b1;
      i_slot_d.tag      = req_user.tag;
      i_flow_d.src_addr = req_data.src_addr;
      i_flow_d.dst_addr = req_data.dst_addr;
      i_flow_d.src_port = req_data.src_port;
      i_flow_d.dst_port = req_data.dst_port;
      i_flow_d.protocol = req_data.protocol;
      i_fragment_d      = req_data.fragment[FRAGMENT_BIT];
      i_group_d         = req_user.group;
    end else if (take_bubble) begin
      i_slot_d.valid  = 1'b1;
      i_slot_d.bubble = 1'b1;
      i_slot_d.op     = issue_bubble_i.op;
      i_index_d       = issue_bubble_i.index;
      i_data_d        = issue_bubble_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i_slot_q <= '0;
    end else begin
      i_slot_q <= i_slot_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (i_slot_d.valid) begin
      i_flow_q     <= i_flow_d;
      i_fragment_q <= i_fragment_d;
      i_group_q    <= i_group_d;
      i_index_q    <= i_index_d;
      i_data_q     <= i_data_d;
    end
  end

  assign i_slot_o        = i_slot_q;
  assign i_flow_o        = i_flow_q;
  assign i_fragment_o    = i_fragment_q;
  assign i_group_o       = i_group_q;
  assign i_index_o       = i_index_q;
  assign i_data_o        = i_data_q;

  // ==========================================================================
  // Events and idle
  // ==========================================================================
  assign request_taken_o = i_slot_q.valid && !i_slot_q.bubble;
  assign bubble_taken_o  = i_slot_q.valid && i_slot_q.bubble && (i_slot_q.op != OP_SWEEP);
  // Sweep steps are not commands, so they leave the block idle
  assign idle_o          = credits_full && !request_taken_o && !bubble_taken_o;

  // Header fields that the hash does not use
  logic req_unused;
  assign req_unused = ^{req_data.list, req_data.fragment, req_data.tcp_flags, req_data.dscp};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(group_count_a, GROUP_COUNT >= GROUP_MIN && GROUP_COUNT <= GROUP_MAX)
  `AKS_ASSERT_STATIC(bucket_count_a, BUCKET_COUNT >= BUCKET_MIN && BUCKET_COUNT <= BUCKET_MAX)
  `AKS_ASSERT_STATIC(sweep_power_a, SWEEP_LENGTH >= 2 && (SWEEP_LENGTH & (SWEEP_LENGTH - 1)) == 0)
  `AKS_ASSERT_STATIC(sweep_index_fits_a, SWEEP_LENGTH <= 2 ** BUCKET_INDEX_W)
  `AKS_ASSERT_STATIC(credit_count_a, CREDIT_COUNT >= 1)

  // Request stream
  `AKS_ASSERT_HANDSHAKE(req_hold_a, s_req_tvalid_i, s_req_tready_o, {s_req_tdata_i, s_req_tuser_i})
  `AKS_ASSERT(req_known_a, take_request |-> !$isunknown({s_req_tdata_i, s_req_tuser_i}))
  `AKS_ASSERT(take_request_a, take_request == (s_req_tvalid_i && s_req_tready_o))
  `AKS_ASSERT(ready_closed_a, !enable_i || !ready_q || issue_force_i |-> !s_req_tready_o)

  // Sweep: consecutive steps from zero in stage I, then ready for good. Each
  // check compares within one cycle, because the first step is taken in the
  // cycle after the reset edge.
`ifndef AKS_ASSERT_OFF
  logic                      sweep_slot;
  logic [       SWEEP_W-1:0] sweep_step_before;
  logic [BUCKET_INDEX_W-1:0] sweep_previous;

  assign sweep_slot        = i_slot_q.valid && i_slot_q.bubble && (i_slot_q.op == OP_SWEEP);
  assign sweep_step_before = sweep_index_q - 1'b1;
  assign sweep_previous    = BUCKET_INDEX_W'(sweep_step_before);

  `AKS_ASSERT(sweep_first_a, sweeping && !i_slot_q.valid |-> sweep_index_q == '0)
  `AKS_ASSERT(sweep_step_a,
              sweeping && i_slot_q.valid |-> sweep_slot && i_index_q == sweep_previous)
  `AKS_ASSERT(sweep_last_a, $rose(ready_q)
                            |-> sweep_slot && i_index_q == sweep_previous && sweep_index_q == '0)
  `AKS_ASSERT(ready_stays_a, ready_q |=> ready_q)
`endif

  // Bubbles: none during the sweep, only when offered, forced ones taken
  `AKS_ASSERT_NEVER(offer_in_sweep_a, sweeping && issue_valid_i)
  `AKS_ASSERT_NEVER(bubble_unoffered_a, issue_ready_o && !issue_valid_i)
  `AKS_ASSERT_NEVER(bubble_with_request_a, issue_ready_o && take_request)
  `AKS_ASSERT(bubble_when_free_a, issue_valid_i && !take_request |-> issue_ready_o)
  `AKS_ASSERT(force_offered_a, issue_force_i |-> issue_valid_i)
  `AKS_ASSERT(force_taken_a, issue_force_i |-> issue_ready_o)
  `AKS_ASSERT(take_bubble_a, take_bubble == issue_ready_o)
  `AKS_ASSERT(bubble_op_a, issue_ready_o |-> issue_bubble_i.op != OP_SWEEP)
  `AKS_ASSERT(bubble_known_a, issue_ready_o |-> !$isunknown(issue_bubble_i))

  // Credits
  `AKS_ASSERT_NEVER(return_when_full_a, credit_return_i && credits_full)

  // Stage I outputs
  `AKS_ASSERT_KNOWN(control_known_a, {s_req_tready_o, issue_ready_o, i_slot_o.valid, ready_o,
                                      request_taken_o, bubble_taken_o, idle_o})
  `AKS_ASSERT(slot_known_a, i_slot_o.valid |-> !$isunknown({i_slot_o, i_flow_o, i_fragment_o,
                                                            i_group_o, i_index_o, i_data_o}))

`ifndef AKS_ASSERT_OFF
  logic i_request;
  logic i_bubble;

  assign i_request = i_slot_o.valid && !i_slot_o.bubble;
  assign i_bubble  = i_slot_o.valid && i_slot_o.bubble;

  `AKS_ASSERT(request_op_a, i_request |-> i_slot_o.op == OP_NONE)
  `AKS_ASSERT(request_fields_a, i_request |-> i_index_o == '0 && i_data_o == '0)
  `AKS_ASSERT(bubble_tag_a, i_bubble |-> i_slot_o.tag == '0)
  `AKS_ASSERT(bubble_fields_a, i_bubble |-> i_flow_o == '0 && i_group_o == '0)
`endif

endmodule
