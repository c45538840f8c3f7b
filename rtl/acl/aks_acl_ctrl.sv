// ============================================================================
// aks_acl_ctrl.sv
// ACL control port writes, command push and status FIFO
// ============================================================================

`include "aks_assert.svh"

module aks_acl_ctrl
  import aks_acl_pkg::*;
#(
    parameter  int unsigned ENTRY_COUNT    = 512,
    parameter  int unsigned BANK_COUNT     = 4,
    localparam int unsigned CMD_LEVEL_W    = $clog2(CMD_FIFO_DEPTH + 1),
    localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_FIFO_DEPTH + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // AXI4-Lite slave
    input  logic     [    REG_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic     [               2:0] s_axil_awprot_i,
    input  logic                          s_axil_awvalid_i,
    output logic                          s_axil_awready_o,
    input  logic     [              31:0] s_axil_wdata_i,
    input  logic     [               3:0] s_axil_wstrb_i,
    input  logic                          s_axil_wvalid_i,
    output logic                          s_axil_wready_o,
    output logic     [               1:0] s_axil_bresp_o,
    output logic                          s_axil_bvalid_o,
    input  logic                          s_axil_bready_i,
    input  logic     [    REG_ADDR_W-1:0] s_axil_araddr_i,
    input  logic     [               2:0] s_axil_arprot_i,
    input  logic                          s_axil_arvalid_i,
    output logic                          s_axil_arready_o,
    output logic     [              31:0] s_axil_rdata_o,
    output logic     [               1:0] s_axil_rresp_o,
    output logic                          s_axil_rvalid_o,
    input  logic                          s_axil_rready_i,
    // Interrupt
    output logic                          irq_o,
    // Configuration
    output logic                          enable_o,
    output logic     [        WAIT_W-1:0] update_wait_o,
    // Command push
    output logic                          cmd_push_valid_o,
    output command_t                      cmd_push_o,
    input  logic                          cmd_push_ready_i,
    input  logic     [   CMD_LEVEL_W-1:0] cmd_level_i,
    // Status push
    input  logic                          status_valid_i,
    input  status_t                       status_i,
    output logic     [STATUS_LEVEL_W-1:0] status_free_o,
    // Readiness and idle
    input  logic                          counters_ready_i,
    input  logic                          keys_idle_i,
    input  logic                          update_idle_i,
    // Counter events
    input  logic                          key_taken_i,
    input  logic                          bubble_taken_i,
    input  logic                          result_valid_i,
    input  logic                          result_ready_i,
    input  logic     [      RESULT_W-1:0] result_i
);

  // ==========================================================================
  // Register fields
  // ==========================================================================
  localparam int unsigned WORD_W = 32;
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned RANGE_HIGH_LSB = 16;

  localparam logic [3:0] WSTRB_FULL = 4'hF;

  // ==========================================================================
  // AXI4-Lite slave
  // ==========================================================================
  logic                  write_go;
  logic [REG_ADDR_W-1:0] write_addr;
  logic [    WORD_W-1:0] write_data;
  logic [           3:0] write_strb;
  logic                  write_error;
  logic                  read_go;
  logic [REG_ADDR_W-1:0] read_addr;
  logic [    WORD_W-1:0] read_data;
  logic                  read_error;

  aks_axil_slave #(
      .ADDR_W(REG_ADDR_W),
      .DATA_W(WORD_W)
  ) u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .write_valid_o   (write_go),
      .write_addr_o    (write_addr),
      .write_data_o    (write_data),
      .write_strb_o    (write_strb),
      .write_error_i   (write_error),
      .read_valid_o    (read_go),
      .read_addr_o     (read_addr),
      .read_data_i     (read_data),
      .read_error_i    (read_error)
  );

  // ==========================================================================
  // Write decode
  // ==========================================================================
  logic                   sel_ctrl;
  logic                   sel_update_wait;
  logic [MATCH_WORDS-1:0] sel_value;
  logic [MATCH_WORDS-1:0] sel_mask;
  logic                   sel_priority;
  logic                   sel_action;
  logic                   sel_range;
  logic                   sel_command;
  logic                   sel_int_status;
  logic                   sel_int_enable;
  logic [MATCH_WORDS-1:0] value_word_hit;
  logic [MATCH_WORDS-1:0] mask_word_hit;
  logic                   wait_in_range;

  assign wait_in_range = (write_data >= WORD_W'(UPDATE_WAIT_MIN)) &&
                         (write_data <= WORD_W'(UPDATE_WAIT_MAX));

  always_comb begin
    for (int w = 0; w < MATCH_WORDS; w++) begin
      value_word_hit[w] = (write_addr == REG_CMD_VALUE + REG_ADDR_W'(4 * w));
      mask_word_hit[w]  = (write_addr == REG_CMD_MASK + REG_ADDR_W'(4 * w));
    end
  end

  // A partial strobe or a refused value selects nothing
  always_comb begin
    write_error     = 1'b0;
    sel_ctrl        = 1'b0;
    sel_update_wait = 1'b0;
    sel_value       = '0;
    sel_mask        = '0;
    sel_priority    = 1'b0;
    sel_action      = 1'b0;
    sel_range       = 1'b0;
    sel_command     = 1'b0;
    sel_int_status  = 1'b0;
    sel_int_enable  = 1'b0;
    if (write_strb != WSTRB_FULL) begin
      write_error = 1'b1;
    end else if (value_word_hit != '0) begin
      sel_value = value_word_hit;
    end else if (mask_word_hit != '0) begin
      sel_mask = mask_word_hit;
    end else begin
      unique case (write_addr)
        REG_CTRL:         sel_ctrl = 1'b1;
        REG_UPDATE_WAIT: begin
          write_error     = !wait_in_range;
          sel_update_wait = wait_in_range;
        end
        REG_CMD_PRIORITY: sel_priority = 1'b1;
        REG_CMD_ACTION:   sel_action = 1'b1;
        REG_CMD_RANGE:    sel_range = 1'b1;
        REG_COMMAND: begin
          write_error = !cmd_push_ready_i;
          sel_command = 1'b1;
        end
        REG_INT_STATUS:   sel_int_status = 1'b1;
        REG_INT_ENABLE:   sel_int_enable = 1'b1;
        default:          write_error = 1'b1;
      endcase
    end
  end

  // ==========================================================================
  // Configuration and staging registers
  // ==========================================================================
  logic                  enable_q;
  logic [    WAIT_W-1:0] update_wait_q;
  logic [   MATCH_W-1:0] value_q;
  logic [   MATCH_W-1:0] mask_q;
  logic [PRIORITY_W-1:0] priority_q;
  logic [  ACTION_W-1:0] action_q;
  logic [    PORT_W-1:0] range_low_q;
  logic [    PORT_W-1:0] range_high_q;
  logic [     SEQ_W-1:0] seq_q;

  // The last word of value and mask holds only the range-checker bits
  for (genvar w = 0; w < MATCH_WORDS; w++) begin : g_staging_word
    localparam int unsigned LSB = w * WORD_W;
    localparam int unsigned BITS = (MATCH_W - LSB < WORD_W) ? MATCH_W - LSB : WORD_W;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q[LSB+:BITS] <= '0;
        mask_q[LSB+:BITS]  <= '0;
      end else begin
        if (write_go && sel_value[w]) begin
          value_q[LSB+:BITS] <= write_data[BITS-1:0];
        end
        if (write_go && sel_mask[w]) begin
          mask_q[LSB+:BITS] <= write_data[BITS-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      update_wait_q <= WAIT_W'(UPDATE_WAIT_RESET);
      priority_q    <= '0;
      action_q      <= '0;
      range_low_q   <= '0;
      range_high_q  <= '0;
      seq_q         <= '0;
    end else begin
      if (write_go && sel_ctrl) begin
        enable_q <= write_data[CTRL_ENABLE_BIT];
      end
      if (write_go && sel_update_wait) begin
        update_wait_q <= write_data[WAIT_W-1:0];
      end
      if (write_go && sel_priority) begin
        priority_q <= write_data[PRIORITY_W-1:0];
      end
      if (write_go && sel_action) begin
        action_q <= write_data[ACTION_W-1:0];
      end
      if (write_go && sel_range) begin
        range_low_q  <= write_data[PORT_W-1:0];
        range_high_q <= write_data[RANGE_HIGH_LSB+:PORT_W];
      end
      if (cmd_push_valid_o) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  assign enable_o      = enable_q;
  assign update_wait_o = update_wait_q;

  // ==========================================================================
  // Command push
  // ==========================================================================
  logic cmd_refused;

  assign cmd_push_valid_o = write_go && sel_command && cmd_push_ready_i;
  assign cmd_refused = write_go && sel_command && !cmd_push_ready_i;

  assign cmd_push_o = '{
          seq: seq_q,
          opcode: write_data[OPCODE_W-1:0],
          clear: write_data[COMMAND_CLEAR_BIT],
          index: write_data[COMMAND_INDEX_LSB+:CMD_INDEX_W],
          value: value_q,
          mask: mask_q,
          rule_priority: priority_q,
          action: action_q,
          range: '{
              enable: write_data[COMMAND_RANGE_ENABLE_BIT],
              field: range_field_e'(write_data[COMMAND_RANGE_FIELD_BIT]),
              low: range_low_q,
              high: range_high_q
          }
      };

  // ==========================================================================
  // Status FIFO
  // ==========================================================================
  logic                         status_head_valid;
  status_t                      status_head;
  logic                         status_pop;
  logic    [STATUS_LEVEL_W-1:0] status_level;

  aks_status_fifo #(
      .WIDTH($bits(status_t)),
      .DEPTH(STATUS_FIFO_DEPTH)
  ) u_status_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(status_valid_i),
      .push_data_i (status_i),
      .pop_i       (status_pop),
      .head_valid_o(status_head_valid),
      .head_o      (status_head),
      .level_o     (status_level),
      .free_o      (status_free_o)
  );

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  logic [INT_COUNT-1:0] int_status_q;
  logic [INT_COUNT-1:0] int_status_d;
  logic [INT_COUNT-1:0] int_enable_q;
  logic [INT_COUNT-1:0] int_enable_d;
  logic                 irq_q;

  // An event in the cycle of its clearing write stays set
  always_comb begin
    int_status_d = int_status_q;
    int_enable_d = int_enable_q;
    if (write_go && sel_int_status) begin
      int_status_d = int_status_q & ~write_data[INT_COUNT-1:0];
    end
    if (write_go && sel_int_enable) begin
      int_enable_d = write_data[INT_COUNT-1:0];
    end
    if (status_valid_i) begin
      int_status_d[INT_CMD_STATUS] = 1'b1;
    end
    if (status_valid_i && status_i.code != ST_OK) begin
      int_status_d[INT_CMD_ERROR] = 1'b1;
    end
    if (cmd_refused) begin
      int_status_d[INT_CMD_REFUSED] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= int_status_d;
      int_enable_q <= int_enable_d;
      irq_q        <= |(int_status_d & int_enable_d);
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Read port and counters
  // ==========================================================================
  aks_acl_regs #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_valid_i       (read_go),
      .read_addr_i        (read_addr),
      .read_data_o        (read_data),
      .read_error_o       (read_error),
      .enable_i           (enable_q),
      .update_wait_i      (update_wait_q),
      .value_i            (value_q),
      .mask_i             (mask_q),
      .priority_i         (priority_q),
      .action_i           (action_q),
      .range_low_i        (range_low_q),
      .range_high_i       (range_high_q),
      .seq_i              (seq_q),
      .cmd_level_i        (cmd_level_i),
      .status_level_i     (status_level),
      .int_status_i       (int_status_q),
      .int_enable_i       (int_enable_q),
      .status_head_valid_i(status_head_valid),
      .status_head_i      (status_head),
      .status_pop_o       (status_pop),
      .counters_ready_i   (counters_ready_i),
      .keys_idle_i        (keys_idle_i),
      .update_idle_i      (update_idle_i),
      .key_taken_i        (key_taken_i),
      .bubble_taken_i     (bubble_taken_i),
      .result_valid_i     (result_valid_i),
      .result_ready_i     (result_ready_i),
      .result_i           (result_i),
      .status_valid_i     (status_valid_i),
      .status_code_i      (status_i.code),
      .cmd_refused_i      (cmd_refused)
  );

  // Protection bits carry no meaning for this slave
  logic prot_unused;
  assign prot_unused = ^{s_axil_awprot_i, s_axil_arprot_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(entry_count_a, ENTRY_COUNT >= ENTRY_MIN && ENTRY_COUNT <= ENTRY_MAX)
  `AKS_ASSERT_STATIC(bank_count_a, BANK_COUNT >= 1 && BANK_COUNT <= BANK_MAX)

  `AKS_ASSERT_KNOWN(outputs_known_a, {irq_o, cmd_push_valid_o, enable_o, update_wait_o,
                                      status_free_o})

  // Command push and sequence numbers
  `AKS_ASSERT_NEVER(cmd_overflow_a, cmd_push_valid_o && !cmd_push_ready_i)
  `AKS_ASSERT(seq_step_a, cmd_push_valid_o |=> seq_q == $past(seq_q) + 1'b1)
  `AKS_ASSERT(seq_hold_a, !cmd_push_valid_o |=> $stable(seq_q))
  `AKS_ASSERT(wait_range_a,
              32'(update_wait_q) >= UPDATE_WAIT_MIN && 32'(update_wait_q) <= UPDATE_WAIT_MAX)

  // Interrupt follows the enabled status bits
  `AKS_ASSERT(irq_level_a, irq_o == |(int_status_q & int_enable_q))

endmodule
