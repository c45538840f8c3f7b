// ============================================================================
// aks_ecmp_result.sv
// Result build, result FIFO and command completion
// ============================================================================

`include "aks_assert.svh"

module aks_ecmp_result
  import aks_ecmp_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Stage R
    input  slot_t                        r_slot_i,
    input  logic                         r_group_ok_i,
    input  logic    [BUCKET_INDEX_W-1:0] r_bucket_index_i,
    input  bucket_t                      r_bucket_i,
    input  logic                         r_active_i,
    input  logic    [         ROW_W-1:0] r_row_i,
    // Result stream
    output logic    [      RESULT_W-1:0] m_res_tdata_o,
    output logic                         m_res_tvalid_o,
    input  logic                         m_res_tready_i,
    // Result credit to the intake
    output logic                         credit_return_o,
    // Command completion
    output logic                         done_valid_o,
    output logic                         done_active_o,
    output logic    [     PAYLOAD_W-1:0] done_payload_o
);

  localparam int unsigned LEVEL_W = $clog2(RESULT_FIFO_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Stage R: result
  // --------------------------------------------------------------------------
  logic    r_request;
  result_t r_result;

  assign r_request = r_slot_i.valid && !r_slot_i.bubble;

  always_comb begin
    r_result     = '0;
    r_result.tag = r_slot_i.tag;
    if (!r_group_ok_i) begin
      r_result.status = RES_NO_GROUP;
    end else if (!r_bucket_i.valid) begin
      r_result.status = RES_NO_BUCKET;
      r_result.bucket = r_bucket_index_i;
    end else begin
      r_result.status   = RES_OK;
      r_result.bucket   = r_bucket_index_i;
      r_result.next_hop = r_bucket_i.next_hop;
    end
  end

  // --------------------------------------------------------------------------
  // Result FIFO
  // --------------------------------------------------------------------------
  logic               push_ready;
  logic               pop;
  logic [LEVEL_W-1:0] level_unused;
  logic               credit_return_q;

  aks_fifo #(
      .WIDTH(RESULT_W),
      .DEPTH(RESULT_FIFO_DEPTH)
  ) u_result_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(r_request),
      .push_ready_o(push_ready),
      .push_data_i (r_result),
      .pop_valid_o (m_res_tvalid_o),
      .pop_ready_i (m_res_tready_i),
      .pop_data_o  (m_res_tdata_o),
      .level_o     (level_unused)
  );

  assign pop = m_res_tvalid_o && m_res_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_return_q <= 1'b0;
    end else begin
      credit_return_q <= pop;
    end
  end

  assign credit_return_o = credit_return_q;

  // --------------------------------------------------------------------------
  // Command completion
  // --------------------------------------------------------------------------
  // Sweep steps belong to no command
  assign done_valid_o = r_slot_i.valid && r_slot_i.bubble && r_slot_i.op != OP_SWEEP;
  assign done_active_o = done_valid_o && r_active_i;
  assign done_payload_o = (done_valid_o && r_slot_i.op == OP_READ_ACTIVITY) ?
      PAYLOAD_W'(r_row_i) : '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(result_width_a, RESULT_W == $bits(result_t))
  `AKS_ASSERT_STATIC(row_fits_payload_a, ROW_W <= PAYLOAD_W)
  `AKS_ASSERT_STATIC(fifo_holds_credits_a, RESULT_FIFO_DEPTH >= CREDIT_COUNT)

  `AKS_ASSERT_KNOWN(slot_valid_known_a, r_slot_i.valid)
  `AKS_ASSERT(slot_known_a, r_slot_i.valid |-> !$isunknown({r_slot_i.bubble, r_slot_i.op}))
  `AKS_ASSERT(request_known_a, r_request |-> !$isunknown({r_slot_i.tag, r_group_ok_i}))
  `AKS_ASSERT(result_known_a, r_request |-> !$isunknown(r_result))

  // Every request has a place, given the credits of the intake
  `AKS_ASSERT_NEVER(fifo_overflow_a, r_request && !push_ready)

  // Result stream
  `AKS_ASSERT_KNOWN(result_valid_known_a, m_res_tvalid_o)
  `AKS_ASSERT_HANDSHAKE(result_hold_a, m_res_tvalid_o, m_res_tready_i, m_res_tdata_o)

  // Completion of command bubbles
  `AKS_ASSERT_KNOWN(done_valid_known_a, done_valid_o)
  `AKS_ASSERT(done_known_a, done_valid_o |-> !$isunknown({done_active_o, done_payload_o}))
  `AKS_ASSERT(active_only_if_idle_a, r_active_i |-> done_valid_o && r_slot_i.op == OP_WRITE_IF_IDLE)

endmodule
