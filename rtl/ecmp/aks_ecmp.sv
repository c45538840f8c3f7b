// ============================================================================
// aks_ecmp.sv
// Weighted ECMP resolver top
// ============================================================================

`include "aks_assert.svh"

module aks_ecmp
  import aks_ecmp_pkg::*;
#(
    parameter int unsigned GROUP_COUNT  = 1024,
    parameter int unsigned BUCKET_COUNT = 8192
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Request stream
    input  logic [REQ_DATA_W-1:0] s_req_tdata_i,
    input  logic [REQ_USER_W-1:0] s_req_tuser_i,
    input  logic                  s_req_tvalid_i,
    output logic                  s_req_tready_o,
    // Result stream
    output logic [  RESULT_W-1:0] m_res_tdata_o,
    output logic                  m_res_tvalid_o,
    input  logic                  m_res_tready_i,
    // AXI4-Lite slave
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [           2:0] s_axil_awprot_i,
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [          31:0] s_axil_wdata_i,
    input  logic [           3:0] s_axil_wstrb_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    output logic [           1:0] s_axil_bresp_o,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [           2:0] s_axil_arprot_i,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    output logic [          31:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,
    // Interrupt
    output logic                  irq_o
);

  localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_FIFO_DEPTH + 1);
  localparam int unsigned CMD_LEVEL_W = $clog2(CMD_FIFO_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  logic rst_n;

  aks_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // --------------------------------------------------------------------------
  // Unit connections
  // --------------------------------------------------------------------------
  // Stage I to H
  slot_t                         i_slot;
  flow_t                         i_flow;
  logic                          i_fragment;
  logic     [   REQ_GROUP_W-1:0] i_group;
  logic     [BUCKET_INDEX_W-1:0] i_index;
  logic     [    CMD_DATA_W-1:0] i_data;

  // Hash of the slot in stage X
  logic     [        HASH_W-1:0] x_hash;

  // Stage Y
  slot_t                         y_slot;
  logic                          y_group_ok;
  logic     [BUCKET_INDEX_W-1:0] y_bucket;
  logic     [    CMD_DATA_W-1:0] y_data;

  // Stages B and R
  logic                          b_idle;
  slot_t                         r_slot;
  logic                          r_group_ok;
  logic     [BUCKET_INDEX_W-1:0] r_bucket_index;
  bucket_t                       r_bucket;
  logic                          r_active;
  logic     [         ROW_W-1:0] r_row;

  // Commands and statuses
  logic                          enable;
  logic     [        WAIT_W-1:0] update_wait;
  logic                          cmd_push_valid;
  command_t                      cmd_push;
  logic                          cmd_push_ready;
  logic     [   CMD_LEVEL_W-1:0] cmd_level;
  logic                          issue_valid;
  logic                          issue_force;
  bubble_t                       issue_bubble;
  logic                          issue_ready;
  logic                          done_valid;
  logic                          done_active;
  logic     [     PAYLOAD_W-1:0] done_payload;
  logic                          status_valid;
  status_t                       status;
  logic     [STATUS_LEVEL_W-1:0] status_free;
  logic                          update_idle;

  // Flow, readiness and events
  logic                          ready;
  logic                          credit_return;
  logic                          requests_idle;
  logic                          request_taken;
  logic                          bubble_taken;

  // Handshake outputs before the reset gate
  logic                          req_tready;
  logic                          res_tvalid;
  logic                          axil_awready;
  logic                          axil_wready;
  logic                          axil_bvalid;
  logic                          axil_arready;
  logic                          axil_rvalid;
  logic                          irq;

  // --------------------------------------------------------------------------
  // Request intake and sweep, stage I
  // --------------------------------------------------------------------------
  aks_ecmp_intake #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_req_tdata_i  (s_req_tdata_i),
      .s_req_tuser_i  (s_req_tuser_i),
      .s_req_tvalid_i (s_req_tvalid_i),
      .s_req_tready_o (req_tready),
      .enable_i       (enable),
      .issue_valid_i  (issue_valid),
      .issue_force_i  (issue_force),
      .issue_bubble_i (issue_bubble),
      .issue_ready_o  (issue_ready),
      .credit_return_i(credit_return),
      .i_slot_o       (i_slot),
      .i_flow_o       (i_flow),
      .i_fragment_o   (i_fragment),
      .i_group_o      (i_group),
      .i_index_o      (i_index),
      .i_data_o       (i_data),
      .ready_o        (ready),
      .request_taken_o(request_taken),
      .bubble_taken_o (bubble_taken),
      .idle_o         (requests_idle)
  );

  // --------------------------------------------------------------------------
  // Flow hash, stages H and S
  // --------------------------------------------------------------------------
  aks_ecmp_hash u_hash (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .i_slot_i    (i_slot),
      .i_flow_i    (i_flow),
      .i_fragment_i(i_fragment),
      .i_data_i    (i_data),
      .x_hash_o    (x_hash)
  );

  // --------------------------------------------------------------------------
  // Group stage, stages H to Y
  // --------------------------------------------------------------------------
  aks_ecmp_group #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_group (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .i_slot_i    (i_slot),
      .i_group_i   (i_group),
      .i_index_i   (i_index),
      .i_data_i    (i_data),
      .x_hash_i    (x_hash),
      .y_slot_o    (y_slot),
      .y_group_ok_o(y_group_ok),
      .y_bucket_o  (y_bucket),
      .y_data_o    (y_data)
  );

  // --------------------------------------------------------------------------
  // Activity bits, stages Y to R
  // --------------------------------------------------------------------------
  aks_ecmp_activity #(
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_activity (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .y_slot_i    (y_slot),
      .y_group_ok_i(y_group_ok),
      .y_bucket_i  (y_bucket),
      .y_data_i    (y_data),
      .b_idle_o    (b_idle),
      .r_row_o     (r_row)
  );

  // --------------------------------------------------------------------------
  // Bucket stage, stages A1 to R
  // --------------------------------------------------------------------------
  aks_ecmp_bucket #(
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_bucket (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .y_slot_i        (y_slot),
      .y_group_ok_i    (y_group_ok),
      .y_bucket_i      (y_bucket),
      .y_data_i        (y_data),
      .b_idle_i        (b_idle),
      .r_slot_o        (r_slot),
      .r_group_ok_o    (r_group_ok),
      .r_bucket_index_o(r_bucket_index),
      .r_bucket_o      (r_bucket),
      .r_active_o      (r_active)
  );

  // --------------------------------------------------------------------------
  // Result stage, stage R and the result FIFO
  // --------------------------------------------------------------------------
  aks_ecmp_result u_result (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .r_slot_i        (r_slot),
      .r_group_ok_i    (r_group_ok),
      .r_bucket_index_i(r_bucket_index),
      .r_bucket_i      (r_bucket),
      .r_active_i      (r_active),
      .r_row_i         (r_row),
      .m_res_tdata_o   (m_res_tdata_o),
      .m_res_tvalid_o  (res_tvalid),
      .m_res_tready_i  (m_res_tready_i),
      .credit_return_o (credit_return),
      .done_valid_o    (done_valid),
      .done_active_o   (done_active),
      .done_payload_o  (done_payload)
  );

  // --------------------------------------------------------------------------
  // Command engine
  // --------------------------------------------------------------------------
  aks_ecmp_update #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_update (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cmd_push_valid_i(cmd_push_valid),
      .cmd_push_i      (cmd_push),
      .cmd_push_ready_o(cmd_push_ready),
      .cmd_level_o     (cmd_level),
      .update_wait_i   (update_wait),
      .ready_i         (ready),
      .issue_valid_o   (issue_valid),
      .issue_force_o   (issue_force),
      .issue_bubble_o  (issue_bubble),
      .issue_ready_i   (issue_ready),
      .done_valid_i    (done_valid),
      .done_active_i   (done_active),
      .done_payload_i  (done_payload),
      .status_free_i   (status_free),
      .status_valid_o  (status_valid),
      .status_o        (status),
      .idle_o          (update_idle)
  );

  // --------------------------------------------------------------------------
  // Control and status
  // --------------------------------------------------------------------------
  aks_ecmp_ctrl #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(axil_awready),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (axil_wready),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (axil_bvalid),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(axil_arready),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (axil_rvalid),
      .s_axil_rready_i (s_axil_rready_i),
      .irq_o           (irq),
      .enable_o        (enable),
      .update_wait_o   (update_wait),
      .cmd_push_valid_o(cmd_push_valid),
      .cmd_push_o      (cmd_push),
      .cmd_push_ready_i(cmd_push_ready),
      .cmd_level_i     (cmd_level),
      .status_valid_i  (status_valid),
      .status_i        (status),
      .status_free_o   (status_free),
      .ready_i         (ready),
      .requests_idle_i (requests_idle),
      .update_idle_i   (update_idle),
      .request_taken_i (request_taken),
      .bubble_taken_i  (bubble_taken),
      .result_valid_i  (res_tvalid),
      .result_ready_i  (m_res_tready_i),
      .result_i        (m_res_tdata_o)
  );

  // --------------------------------------------------------------------------
  // Reset gate of the handshake outputs
  // --------------------------------------------------------------------------
  // A reset that starts while the synchronized reset is already low clears
  // the flops only at the next clock edge, so the outputs are also held low
  // by the level of the synchronized reset.
  assign s_req_tready_o   = req_tready & rst_n;
  assign m_res_tvalid_o   = res_tvalid & rst_n;
  assign s_axil_awready_o = axil_awready & rst_n;
  assign s_axil_wready_o  = axil_wready & rst_n;
  assign s_axil_bvalid_o  = axil_bvalid & rst_n;
  assign s_axil_arready_o = axil_arready & rst_n;
  assign s_axil_rvalid_o  = axil_rvalid & rst_n;
  assign irq_o            = irq & rst_n;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(
      group_count_a,
      GROUP_COUNT >= GROUP_MIN && GROUP_COUNT <= GROUP_MAX && (GROUP_COUNT & (GROUP_COUNT - 1)) == 0)
  `AKS_ASSERT_STATIC(
      bucket_count_a,
      BUCKET_COUNT >= BUCKET_MIN && BUCKET_COUNT <= BUCKET_MAX && (BUCKET_COUNT & (BUCKET_COUNT - 1)) == 0)

  // Handshakes at the ports
  `AKS_ASSERT_HANDSHAKE(result_hold_a, m_res_tvalid_o, m_res_tready_i, m_res_tdata_o, clk_i, rst_n)
  `AKS_ASSERT_KNOWN(req_ready_known_a, s_req_tready_o, clk_i, rst_n)
  `AKS_ASSERT_KNOWN(result_valid_known_a, m_res_tvalid_o, clk_i, rst_n)
  `AKS_ASSERT_KNOWN(irq_known_a, irq_o, clk_i, rst_n)

  // No request is taken before the sweep ends
  `AKS_ASSERT_NEVER(request_before_ready_a, s_req_tvalid_i && s_req_tready_o && !ready, clk_i,
                    rst_n)

  // A command bubble is taken only in a cycle without a request handshake
  `AKS_ASSERT_NEVER(bubble_with_request_a, issue_ready && s_req_tvalid_i && s_req_tready_o, clk_i,
                    rst_n)

  // One status push per completed command, never into a full FIFO
  `AKS_ASSERT(status_on_done_a, status_valid == done_valid, clk_i, rst_n)
  `AKS_ASSERT_NEVER(status_overflow_a, status_valid && status_free == '0, clk_i, rst_n)

  // Statuses are pushed in sequence order
`ifndef AKS_ASSERT_OFF
  logic             status_seen_q;
  logic [SEQ_W-1:0] status_seq_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      status_seen_q <= 1'b0;
      status_seq_q  <= '0;
    end else if (status_valid) begin
      status_seen_q <= 1'b1;
      status_seq_q  <= status.seq;
    end
  end

  `AKS_ASSERT(status_order_a,
              status_valid |-> status.seq == (status_seen_q ? status_seq_q + 1'b1 : '0), clk_i,
              rst_n)
`endif

endmodule
