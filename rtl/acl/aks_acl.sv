// ============================================================================
// aks_acl.sv
// Multi-field ACL classifier top
// ============================================================================

`include "aks_assert.svh"

module aks_acl
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = 512,
    parameter int unsigned BANK_COUNT  = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Key stream
    input  logic [KEY_DATA_W-1:0] s_key_tdata_i,
    input  logic [KEY_USER_W-1:0] s_key_tuser_i,
    input  logic                  s_key_tvalid_i,
    output logic                  s_key_tready_o,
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
  // Stage K to M
  slot_t                                       k_slot;
  logic      [    BANK_COUNT-1:0][MATCH_W-1:0] k_key;
  logic      [    BANK_COUNT-1:0][MATCH_W-1:0] k_mask;

  // Stage M to T1
  slot_t                                       m_slot;
  logic      [   ENTRY_COUNT-1:0]              m_hit;

  // Tree to stages A and C0
  slot_t                                       t_slot;
  winner_t                                     t_winner;

  // Commands and statuses
  logic                                        enable;
  logic      [        WAIT_W-1:0]              update_wait;
  logic                                        cmd_push_valid;
  command_t                                    cmd_push;
  logic                                        cmd_push_ready;
  logic      [   CMD_LEVEL_W-1:0]              cmd_level;
  logic                                        issue_valid;
  logic                                        issue_force;
  bubble_t                                     issue_bubble;
  logic                                        issue_ready;
  logic                                        done_valid;
  counters_t                                   done_payload;
  logic                                        status_valid;
  status_t                                     status;
  logic      [STATUS_LEVEL_W-1:0]              status_free;
  logic                                        update_idle;

  // Handshake outputs before the reset gate
  logic                                        key_tready;
  logic                                        res_tvalid;
  logic                                        axil_awready;
  logic                                        axil_wready;
  logic                                        axil_bvalid;
  logic                                        axil_arready;
  logic                                        axil_rvalid;
  logic                                        irq;

  // Flow and readiness
  logic                                        counters_ready;
  logic                                        credit_return;
  logic                                        keys_idle;
  logic                                        key_taken;

  // --------------------------------------------------------------------------
  // Key intake, stages I and K
  // --------------------------------------------------------------------------
  aks_acl_intake #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_key_tdata_i   (s_key_tdata_i),
      .s_key_tuser_i   (s_key_tuser_i),
      .s_key_tvalid_i  (s_key_tvalid_i),
      .s_key_tready_o  (key_tready),
      .enable_i        (enable),
      .counters_ready_i(counters_ready),
      .issue_valid_i   (issue_valid),
      .issue_force_i   (issue_force),
      .issue_bubble_i  (issue_bubble),
      .issue_ready_o   (issue_ready),
      .credit_return_i (credit_return),
      .k_slot_o        (k_slot),
      .k_key_o         (k_key),
      .k_mask_o        (k_mask),
      .key_taken_o     (key_taken),
      .keys_idle_o     (keys_idle)
  );

  // --------------------------------------------------------------------------
  // Match array, stage M
  // --------------------------------------------------------------------------
  aks_acl_match #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_match (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .k_slot_i(k_slot),
      .k_key_i (k_key),
      .k_mask_i(k_mask),
      .m_slot_o(m_slot),
      .m_hit_o (m_hit)
  );

  // --------------------------------------------------------------------------
  // Priority resolver, stages T1 to Tn
  // --------------------------------------------------------------------------
  aks_acl_resolve #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_resolve (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .m_slot_i  (m_slot),
      .m_hit_i   (m_hit),
      .t_slot_o  (t_slot),
      .t_winner_o(t_winner)
  );

  // --------------------------------------------------------------------------
  // Result stage, stages A and R
  // --------------------------------------------------------------------------
  aks_acl_result #(
      .ENTRY_COUNT(ENTRY_COUNT)
  ) u_result (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .t_slot_i       (t_slot),
      .t_winner_i     (t_winner),
      .m_res_tdata_o  (m_res_tdata_o),
      .m_res_tvalid_o (res_tvalid),
      .m_res_tready_i (m_res_tready_i),
      .credit_return_o(credit_return)
  );

  // --------------------------------------------------------------------------
  // Hit counters, stages C0 to C3
  // --------------------------------------------------------------------------
  aks_acl_count #(
      .ENTRY_COUNT(ENTRY_COUNT)
  ) u_count (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .t_slot_i      (t_slot),
      .t_winner_i    (t_winner),
      .ready_o       (counters_ready),
      .done_valid_o  (done_valid),
      .done_payload_o(done_payload)
  );

  // --------------------------------------------------------------------------
  // Command engine
  // --------------------------------------------------------------------------
  aks_acl_update #(
      .ENTRY_COUNT(ENTRY_COUNT)
  ) u_update (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cmd_push_valid_i(cmd_push_valid),
      .cmd_push_i      (cmd_push),
      .cmd_push_ready_o(cmd_push_ready),
      .cmd_level_o     (cmd_level),
      .update_wait_i   (update_wait),
      .counters_ready_i(counters_ready),
      .issue_valid_o   (issue_valid),
      .issue_force_o   (issue_force),
      .issue_bubble_o  (issue_bubble),
      .issue_ready_i   (issue_ready),
      .done_valid_i    (done_valid),
      .done_payload_i  (done_payload),
      .status_free_i   (status_free),
      .status_valid_o  (status_valid),
      .status_o        (status),
      .idle_o          (update_idle)
  );

  // --------------------------------------------------------------------------
  // Control and status
  // --------------------------------------------------------------------------
  aks_acl_ctrl #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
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
      .counters_ready_i(counters_ready),
      .keys_idle_i     (keys_idle),
      .update_idle_i   (update_idle),
      .key_taken_i     (key_taken),
      .bubble_taken_i  (issue_ready),
      .result_valid_i  (m_res_tvalid_o),
      .result_ready_i  (m_res_tready_i),
      .result_i        (m_res_tdata_o)
  );

  // --------------------------------------------------------------------------
  // Reset gate of the handshake outputs
  // --------------------------------------------------------------------------
  // A reset that starts while the synchronized reset is already low clears
  // the flops only at the next clock edge, so the outputs are also held low
  // by the level of the synchronized reset.
  assign s_key_tready_o   = key_tready & rst_n;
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
      entry_count_a,
      ENTRY_COUNT >= ENTRY_MIN && ENTRY_COUNT <= ENTRY_MAX && (ENTRY_COUNT & (ENTRY_COUNT - 1)) == 0)
  `AKS_ASSERT_STATIC(
      bank_count_a,
      BANK_COUNT >= 1 && BANK_COUNT <= BANK_MAX && (BANK_COUNT & (BANK_COUNT - 1)) == 0)

  // Handshakes at the ports
  `AKS_ASSERT_HANDSHAKE(result_hold_a, m_res_tvalid_o, m_res_tready_i, m_res_tdata_o, clk_i, rst_n)
  `AKS_ASSERT_KNOWN(key_ready_known_a, s_key_tready_o, clk_i, rst_n)
  `AKS_ASSERT_KNOWN(result_valid_known_a, m_res_tvalid_o, clk_i, rst_n)
  `AKS_ASSERT_KNOWN(irq_known_a, irq_o, clk_i, rst_n)

  // No key is taken before the counter clear ends
  `AKS_ASSERT_NEVER(key_before_ready_a, s_key_tvalid_i && s_key_tready_o && !counters_ready, clk_i,
                    rst_n)

  // A bubble is taken only in a cycle without a key handshake
  `AKS_ASSERT_NEVER(bubble_with_key_a, issue_ready && s_key_tvalid_i && s_key_tready_o, clk_i,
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
