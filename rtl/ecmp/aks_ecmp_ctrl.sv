// ============================================================================
// aks_ecmp_ctrl.sv
// ECMP control port writes, command push and status FIFO
// ============================================================================

`include "aks_assert.svh"

module aks_ecmp_ctrl
  import aks_ecmp_pkg::*;
#(
    parameter  int unsigned GROUP_COUNT    = 1024,
    parameter  int unsigned BUCKET_COUNT   = 8192,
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
    input  logic                          ready_i,
    input  logic                          requests_idle_i,
    input  logic                          update_idle_i,
    // Counter events
    input  logic                          request_taken_i,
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
  localparam int unsigned STAGED_FIELD_W = 16;

  localparam logic [REG_ADDR_W-1:0] REG_CMD_CLEAR_MASK_HIGH = REG_CMD_CLEAR_MASK + REG_ADDR_W'(4);
  localparam logic [3:0] WSTRB_FULL = 4'hF;

  // ==========================================================================
  // AXI4-Lite slave
  // ==========================================================================
  logic                  write_valid;
  logic [REG_ADDR_W-1:0] write_addr;
  logic [    WORD_W-1:0] write_data;
  logic [           3:0] write_strb;
  logic                  write_error;
  logic                  read_valid;
  logic [REG_ADDR_W-1:0] read_addr;
  logic [    WORD_W-1:0] read_data;
  logic                  read_error;

  aks_axil_slave #(
      .ADDR_W(REG_ADDR_W)
  ) u_axil_slave (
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
      .write_valid_o   (write_valid),
      .write_addr_o    (write_addr),
      .write_data_o    (write_data),
      .write_strb_o    (write_strb),
      .write_error_i   (write_error),
      .read_valid_o    (read_valid),
      .read_addr_o     (read_addr),
      .read_data_i     (read_data),
      .read_error_i    (read_error)
  );

  // Protection bits carry no meaning for this slave
  logic prot_unused;
  assign prot_unused = ^{s_axil_awprot_i, s_axil_arprot_i};

  // ==========================================================================
  // Write decode
  // ==========================================================================
  logic sel_ctrl;
  logic sel_update_wait;
  logic sel_group_base;
  logic sel_group_size;
  logic sel_bucket;
  logic sel_clear_low;
  logic sel_clear_high;
  logic sel_seed;
  logic sel_fields;
  logic sel_command;
  logic sel_int_status;
  logic sel_int_enable;
  logic wait_in_range;

  assign wait_in_range = (write_data >= WORD_W'(UPDATE_WAIT_MIN)) &&
                         (write_data <= WORD_W'(UPDATE_WAIT_MAX));

  // A partial strobe, a refused value or a read-only address selects nothing
  always_comb begin
    write_error     = 1'b0;
    sel_ctrl        = 1'b0;
    sel_update_wait = 1'b0;
    sel_group_base  = 1'b0;
    sel_group_size  = 1'b0;
    sel_bucket      = 1'b0;
    sel_clear_low   = 1'b0;
    sel_clear_high  = 1'b0;
    sel_seed        = 1'b0;
    sel_fields      = 1'b0;
    sel_command     = 1'b0;
    sel_int_status  = 1'b0;
    sel_int_enable  = 1'b0;
    if (write_strb != WSTRB_FULL) begin
      write_error = 1'b1;
    end else begin
      unique case (write_addr)
        REG_CTRL:                sel_ctrl = 1'b1;
        REG_UPDATE_WAIT: begin
          write_error     = !wait_in_range;
          sel_update_wait = wait_in_range;
        end
        REG_CMD_GROUP_BASE:      sel_group_base = 1'b1;
        REG_CMD_GROUP_SIZE:      sel_group_size = 1'b1;
        REG_CMD_BUCKET:          sel_bucket = 1'b1;
        REG_CMD_CLEAR_MASK:      sel_clear_low = 1'b1;
        REG_CMD_CLEAR_MASK_HIGH: sel_clear_high = 1'b1;
        REG_CMD_HASH_SEED:       sel_seed = 1'b1;
        REG_CMD_HASH_FIELDS:     sel_fields = 1'b1;
        REG_COMMAND: begin
          write_error = !cmd_push_ready_i;
          sel_command = 1'b1;
        end
        REG_INT_STATUS:          sel_int_status = 1'b1;
        REG_INT_ENABLE:          sel_int_enable = 1'b1;
        default:                 write_error = 1'b1;
      endcase
    end
  end

  // ==========================================================================
  // Configuration and staging registers
  // ==========================================================================
  logic                            enable_q;
  logic          [     WAIT_W-1:0] update_wait_q;
  staged_group_t                   group_q;
  bucket_t                         bucket_q;
  logic          [      ROW_W-1:0] clear_mask_q;
  logic          [     SEED_W-1:0] seed_q;
  logic          [FIELD_COUNT-1:0] fields_q;
  logic          [      SEQ_W-1:0] seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      update_wait_q <= WAIT_W'(UPDATE_WAIT_RESET);
      group_q       <= '0;
      bucket_q      <= '0;
      clear_mask_q  <= '0;
      seed_q        <= '0;
      fields_q      <= FIELD_ENABLE_RESET;
      seq_q         <= '0;
    end else begin
      if (write_valid && sel_ctrl) begin
        enable_q <= write_data[CTRL_ENABLE_BIT];
      end
      if (write_valid && sel_update_wait) begin
        update_wait_q <= write_data[WAIT_W-1:0];
      end
      if (write_valid && sel_group_base) begin
        group_q.valid <= write_data[STAGED_VALID_BIT];
        group_q.base  <= write_data[STAGED_FIELD_W-1:0];
      end
      if (write_valid && sel_group_size) begin
        group_q.size <= write_data[STAGED_FIELD_W-1:0];
      end
      if (write_valid && sel_bucket) begin
        bucket_q.valid    <= write_data[STAGED_VALID_BIT];
        bucket_q.next_hop <= write_data[NEXT_HOP_W-1:0];
      end
      if (write_valid && sel_clear_low) begin
        clear_mask_q[0+:WORD_W] <= write_data;
      end
      if (write_valid && sel_clear_high) begin
        clear_mask_q[WORD_W+:WORD_W] <= write_data;
      end
      if (write_valid && sel_seed) begin
        seed_q <= write_data;
      end
      if (write_valid && sel_fields) begin
        fields_q <= write_data[FIELD_COUNT-1:0];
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

  assign cmd_push_valid_o = write_valid && sel_command && cmd_push_ready_i;
  assign cmd_refused = write_valid && sel_command && !cmd_push_ready_i;

  assign cmd_push_o = '{
          seq: seq_q,
          opcode: write_data[OPCODE_W-1:0],
          clear: write_data[COMMAND_CLEAR_BIT],
          index: write_data[COMMAND_INDEX_LSB+:CMD_INDEX_W],
          group: group_q,
          bucket: bucket_q,
          clear_mask: clear_mask_q,
          seed: seed_q,
          field_enable: fields_q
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
  logic                 status_error;
  logic                 irq_q;

  // ACTIVE is an outcome, so only the three rejections raise the error bit
  assign status_error = status_valid_i &&
                        (status_i.code inside {ST_BAD_INDEX, ST_BAD_RANGE, ST_BAD_OPCODE});

  // An event in the cycle of its clearing write stays set
  always_comb begin
    int_status_d = int_status_q;
    int_enable_d = int_enable_q;
    if (write_valid && sel_int_status) begin
      int_status_d = int_status_q & ~write_data[INT_COUNT-1:0];
    end
    if (write_valid && sel_int_enable) begin
      int_enable_d = write_data[INT_COUNT-1:0];
    end
    if (status_valid_i) begin
      int_status_d[INT_CMD_STATUS] = 1'b1;
    end
    if (status_error) begin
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
  // Read decode, status pop and counters
  // ==========================================================================
  aks_ecmp_regs #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_valid_i       (read_valid),
      .read_addr_i        (read_addr),
      .read_data_o        (read_data),
      .read_error_o       (read_error),
      .enable_i           (enable_q),
      .update_wait_i      (update_wait_q),
      .group_i            (group_q),
      .bucket_i           (bucket_q),
      .clear_mask_i       (clear_mask_q),
      .seed_i             (seed_q),
      .fields_i           (fields_q),
      .seq_i              (seq_q),
      .cmd_level_i        (cmd_level_i),
      .status_level_i     (status_level),
      .int_status_i       (int_status_q),
      .int_enable_i       (int_enable_q),
      .status_head_valid_i(status_head_valid),
      .status_head_i      (status_head),
      .status_pop_o       (status_pop),
      .ready_i            (ready_i),
      .requests_idle_i    (requests_idle_i),
      .update_idle_i      (update_idle_i),
      .request_taken_i    (request_taken_i),
      .bubble_taken_i     (bubble_taken_i),
      .result_valid_i     (result_valid_i),
      .result_ready_i     (result_ready_i),
      .result_i           (result_i),
      .status_valid_i     (status_valid_i),
      .status_code_i      (status_i.code),
      .cmd_refused_i      (cmd_refused)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(group_count_a, GROUP_COUNT >= GROUP_MIN && GROUP_COUNT <= GROUP_MAX)
  `AKS_ASSERT_STATIC(bucket_count_a, BUCKET_COUNT >= BUCKET_MIN && BUCKET_COUNT <= BUCKET_MAX)
  `AKS_ASSERT_STATIC(clear_words_a, CLEAR_MASK_WORDS == 2)
  `AKS_ASSERT_STATIC(ints_fit_a, INT_COUNT <= WORD_W)

  // Write strobes: a write takes effect only with its full strobe and no error
  `AKS_ASSERT_KNOWN(write_valid_known_a, write_valid)
  `AKS_ASSERT(write_known_a, write_valid |-> !$isunknown({write_addr, write_data, write_strb}))
  `AKS_ASSERT(write_error_known_a, write_valid |-> !$isunknown(write_error))
  `AKS_ASSERT(partial_strobe_a, write_valid && write_strb != WSTRB_FULL |-> write_error)
  `AKS_ASSERT(config_stable_a, !write_valid |=> $stable({enable_q, update_wait_q, group_q,
                                                         bucket_q, clear_mask_q, seed_q, fields_q,
                                                         int_enable_q}))

`ifndef AKS_ASSERT_OFF
  localparam int unsigned SELECT_COUNT = 12;

  logic [SELECT_COUNT-1:0] write_selects;

  assign write_selects = {
    sel_ctrl,
    sel_update_wait,
    sel_group_base,
    sel_group_size,
    sel_bucket,
    sel_clear_low,
    sel_clear_high,
    sel_seed,
    sel_fields,
    sel_command,
    sel_int_status,
    sel_int_enable
  };

  `AKS_ASSERT(error_selects_none_a,
              write_valid && write_error && !cmd_refused |-> write_selects == '0)
  `AKS_ASSERT(one_select_a, $onehot0(write_selects))
`endif

  // Command push and sequence numbers
  `AKS_ASSERT_NEVER(cmd_overflow_a, cmd_push_valid_o && !cmd_push_ready_i)
  `AKS_ASSERT_NEVER(push_and_refuse_a, cmd_push_valid_o && cmd_refused)
  `AKS_ASSERT(refused_error_a, cmd_refused |-> write_error)
  `AKS_ASSERT(seq_step_a, cmd_push_valid_o |=> seq_q == $past(seq_q) + 1'b1)
  `AKS_ASSERT(seq_hold_a, !cmd_push_valid_o |=> $stable(seq_q))
  `AKS_ASSERT(wait_range_a,
              32'(update_wait_q) >= UPDATE_WAIT_MIN && 32'(update_wait_q) <= UPDATE_WAIT_MAX)

  // Status FIFO: never pushed when full, statuses known
  `AKS_ASSERT_NEVER(status_overflow_a, status_valid_i && status_free_o == '0)
  `AKS_ASSERT_NEVER(status_underflow_a, status_pop && !status_head_valid)
  `AKS_ASSERT(status_free_a, 32'(status_free_o) + 32'(status_level) == STATUS_FIFO_DEPTH)
  `AKS_ASSERT(status_known_a, status_valid_i |-> !$isunknown(status_i))

  // Interrupt
  `AKS_ASSERT(irq_level_a, irq_o == |(int_status_q & int_enable_q))
  `AKS_ASSERT(int_sticky_a, status_valid_i |=> int_status_q[INT_CMD_STATUS])
  `AKS_ASSERT(int_refused_a, cmd_refused |=> int_status_q[INT_CMD_REFUSED])
  `AKS_ASSERT(int_error_a, status_error |=> int_status_q[INT_CMD_ERROR])

  `AKS_ASSERT_KNOWN(outputs_known_a, {irq_o, enable_o, update_wait_o, cmd_push_valid_o,
                                      status_free_o})
  `AKS_ASSERT(push_known_a, cmd_push_valid_o |-> !$isunknown(cmd_push_o))

endmodule
