// ============================================================================
// aks_ctrl_status.sv
// Control port writes, command and status FIFOs, interrupt
// ============================================================================

`include "aks_assert.svh"

module aks_ctrl_status
  import aks_lpm_pkg::*;
#(
    parameter int unsigned STREAM_COUNT = 1,
    parameter int unsigned VRF_COUNT    = 1,
    parameter int unsigned GROUP_COUNT  = GROUP_MAX
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // AXI4-Lite slave
    input  logic        [   REG_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic        [              2:0] s_axil_awprot_i,
    input  logic                            s_axil_awvalid_i,
    output logic                            s_axil_awready_o,
    input  logic        [             31:0] s_axil_wdata_i,
    input  logic        [              3:0] s_axil_wstrb_i,
    input  logic                            s_axil_wvalid_i,
    output logic                            s_axil_wready_o,
    output logic        [              1:0] s_axil_bresp_o,
    output logic                            s_axil_bvalid_o,
    input  logic                            s_axil_bready_i,
    input  logic        [   REG_ADDR_W-1:0] s_axil_araddr_i,
    input  logic        [              2:0] s_axil_arprot_i,
    input  logic                            s_axil_arvalid_i,
    output logic                            s_axil_arready_o,
    output logic        [             31:0] s_axil_rdata_o,
    output logic        [              1:0] s_axil_rresp_o,
    output logic                            s_axil_rvalid_o,
    input  logic                            s_axil_rready_i,
    // Configuration
    output logic                            enable_o,
    output logic        [ TABLE_BASE_W-1:0] table_base_o,
    output logic        [ GROUP_BASE_W-1:0] group_base_o,
    // Command FIFO head
    output logic                            cmd_valid_o,
    output cmd_t                            cmd_o,
    input  logic                            cmd_ready_i,
    // Status FIFO reservation and push
    output logic                            st_room_o,
    input  logic                            st_reserve_i,
    input  logic                            st_push_i,
    input  status_t                         st_i,
    // Default routes
    input  logic                            dflt_we_i,
    input  logic        [        VRF_W-1:0] dflt_vrf_i,
    input  dflt_route_t                     dflt_i,
    output dflt_route_t [      VRF_MAX-1:0] default_route_o,
    // Counter events
    input  logic        [ STREAM_COUNT-1:0] key_taken_i,
    input  logic        [ STREAM_COUNT-1:0] release_i,
    input  res_status_e                     release_status_i,
    input  logic        [GROUP_COUNT_W-1:0] groups_free_i,
    input  logic        [GROUP_COUNT_W-1:0] groups_allocated_i,
    input  logic        [GROUP_COUNT_W-1:0] groups_quarantined_i,
    input  logic                            lost_group_i,
    input  logic                            alloc_ready_i,
    // Idle of the lookup and update paths
    input  logic                            lookup_idle_i,
    input  logic                            update_idle_i,
    // Interrupt
    output logic                            irq_o
);

  // ==========================================================================
  // Register fields
  // ==========================================================================
  localparam int unsigned WORD_W = 32;
  localparam int unsigned CMD_LEVEL_W = $clog2(CMD_FIFO_DEPTH + 1);
  localparam int unsigned ST_LEVEL_W = $clog2(STATUS_FIFO_DEPTH + 1);

  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CMD_OP_BIT = 0;
  localparam int unsigned CMD_VRF_LSB = 8;
  localparam int unsigned CMD_LENGTH_LSB = 16;
  localparam int unsigned CMD_COVER_LENGTH_LSB = 24;
  localparam int unsigned INT_W = 3;
  localparam int unsigned INT_CMD_STATUS_BIT = 0;
  localparam int unsigned INT_CMD_FAILED_BIT = 1;
  localparam int unsigned INT_LOOKUP_ERROR_BIT = 2;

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
  logic enable_q;
  logic idle_q;
  logic cmd_pop_q;
  logic cmd_push_ready;
  logic base_locked;
  logic sel_ctrl;
  logic sel_table_base;
  logic sel_group_base;
  logic sel_cmd_ctrl;
  logic sel_cmd_prefix;
  logic sel_cmd_next_hop;
  logic sel_cmd_cover_next_hop;
  logic sel_cmd_push;
  logic sel_int_status;
  logic sel_int_enable;

  assign base_locked = enable_q || !idle_q;

  always_comb begin
    write_error            = 1'b0;
    sel_ctrl               = 1'b0;
    sel_table_base         = 1'b0;
    sel_group_base         = 1'b0;
    sel_cmd_ctrl           = 1'b0;
    sel_cmd_prefix         = 1'b0;
    sel_cmd_next_hop       = 1'b0;
    sel_cmd_cover_next_hop = 1'b0;
    sel_cmd_push           = 1'b0;
    sel_int_status         = 1'b0;
    sel_int_enable         = 1'b0;
    if (write_strb != WSTRB_FULL) begin
      write_error = 1'b1;
    end else begin
      case (write_addr)
        REG_CTRL:               sel_ctrl = 1'b1;
        REG_TABLE_BASE: begin
          write_error    = base_locked;
          sel_table_base = !base_locked;
        end
        REG_GROUP_BASE: begin
          write_error    = base_locked;
          sel_group_base = !base_locked;
        end
        REG_CMD_CTRL:           sel_cmd_ctrl = 1'b1;
        REG_CMD_PREFIX:         sel_cmd_prefix = 1'b1;
        REG_CMD_NEXT_HOP:       sel_cmd_next_hop = 1'b1;
        REG_CMD_COVER_NEXT_HOP: sel_cmd_cover_next_hop = 1'b1;
        REG_CMD_PUSH: begin
          write_error  = !cmd_push_ready;
          sel_cmd_push = cmd_push_ready;
        end
        REG_INT_STATUS:         sel_int_status = 1'b1;
        REG_INT_ENABLE:         sel_int_enable = 1'b1;
        default:                write_error = 1'b1;
      endcase
    end
  end

  // ==========================================================================
  // Configuration and command staging registers
  // ==========================================================================
  logic    [TABLE_BASE_W-1:0] table_base_q;
  logic    [GROUP_BASE_W-1:0] group_base_q;
  cmd_op_e                    cmd_op_q;
  logic    [       VRF_W-1:0] cmd_vrf_q;
  logic    [     DEPTH_W-1:0] cmd_length_q;
  logic    [     DEPTH_W-1:0] cmd_cover_length_q;
  logic    [            31:0] cmd_prefix_q;
  logic    [  NEXT_HOP_W-1:0] cmd_next_hop_q;
  logic    [  NEXT_HOP_W-1:0] cmd_cover_next_hop_q;
  logic    [       SEQ_W-1:0] cmd_seq_q;
  logic    [       INT_W-1:0] int_enable_q;
  logic                       cmd_push;

  assign cmd_push = write_go && sel_cmd_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q             <= 1'b0;
      table_base_q         <= '0;
      group_base_q         <= '0;
      cmd_op_q             <= CMD_ADD;
      cmd_vrf_q            <= '0;
      cmd_length_q         <= '0;
      cmd_cover_length_q   <= '0;
      cmd_prefix_q         <= '0;
      cmd_next_hop_q       <= '0;
      cmd_cover_next_hop_q <= '0;
      cmd_seq_q            <= '0;
      int_enable_q         <= '0;
    end else begin
      if (write_go && sel_ctrl) begin
        enable_q <= write_data[CTRL_ENABLE_BIT];
      end
      if (write_go && sel_table_base) begin
        table_base_q <= write_data[TABLE_BASE_W-1:0];
      end
      if (write_go && sel_group_base) begin
        group_base_q <= write_data[GROUP_BASE_W-1:0];
      end
      if (write_go && sel_cmd_ctrl) begin
        cmd_op_q           <= cmd_op_e'(write_data[CMD_OP_BIT]);
        cmd_vrf_q          <= write_data[CMD_VRF_LSB+:VRF_W];
        cmd_length_q       <= write_data[CMD_LENGTH_LSB+:DEPTH_W];
        cmd_cover_length_q <= write_data[CMD_COVER_LENGTH_LSB+:DEPTH_W];
      end
      if (write_go && sel_cmd_prefix) begin
        cmd_prefix_q <= write_data;
      end
      if (write_go && sel_cmd_next_hop) begin
        cmd_next_hop_q <= write_data[NEXT_HOP_W-1:0];
      end
      if (write_go && sel_cmd_cover_next_hop) begin
        cmd_cover_next_hop_q <= write_data[NEXT_HOP_W-1:0];
      end
      if (cmd_push) begin
        cmd_seq_q <= cmd_seq_q + 1'b1;
      end
      if (write_go && sel_int_enable) begin
        int_enable_q <= write_data[INT_W-1:0];
      end
    end
  end

  assign enable_o     = enable_q;
  assign table_base_o = table_base_q;
  assign group_base_o = group_base_q;

  // ==========================================================================
  // Command FIFO
  // ==========================================================================
  cmd_t                   cmd_staged;
  logic [CMD_LEVEL_W-1:0] cmd_level;

  assign cmd_staged = '{
          op: cmd_op_q,
          vrf: cmd_vrf_q,
          prefix: cmd_prefix_q,
          length: cmd_length_q,
          next_hop: cmd_next_hop_q,
          cover_length: cmd_cover_length_q,
          cover_next_hop: cmd_cover_next_hop_q,
          seq: cmd_seq_q
      };

  aks_fifo #(
      .WIDTH($bits(cmd_t)),
      .DEPTH(CMD_FIFO_DEPTH)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cmd_push),
      .push_ready_o(cmd_push_ready),
      .push_data_i (cmd_staged),
      .pop_valid_o (cmd_valid_o),
      .pop_ready_i (cmd_ready_i),
      .pop_data_o  (cmd_o),
      .level_o     (cmd_level)
  );

  // ==========================================================================
  // Status FIFO with reservation
  // ==========================================================================
  logic                     st_pop;
  logic                     st_head_valid;
  status_t                  st_head;
  logic                     st_push_ready;
  logic    [ST_LEVEL_W-1:0] st_level;
  logic    [ST_LEVEL_W-1:0] st_reserved_q;
  logic    [ST_LEVEL_W-1:0] st_reserved_d;
  logic    [ST_LEVEL_W-1:0] st_occupied_q;
  logic    [ST_LEVEL_W-1:0] st_occupied_d;
  logic                     st_room_q;

  aks_fifo #(
      .WIDTH($bits(status_t)),
      .DEPTH(STATUS_FIFO_DEPTH)
  ) u_status_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(st_push_i),
      .push_ready_o(st_push_ready),
      .push_data_i (st_i),
      .pop_valid_o (st_head_valid),
      .pop_ready_i (st_pop),
      .pop_data_o  (st_head),
      .level_o     (st_level)
  );

  // An entry counts as occupied from its reservation until it is popped
  always_comb begin
    st_reserved_d = st_reserved_q + ST_LEVEL_W'(st_reserve_i) - ST_LEVEL_W'(st_push_i);
    st_occupied_d = st_occupied_q + ST_LEVEL_W'(st_reserve_i) - ST_LEVEL_W'(st_pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_reserved_q <= '0;
      st_occupied_q <= '0;
      st_room_q     <= 1'b0;
    end else begin
      st_reserved_q <= st_reserved_d;
      st_occupied_q <= st_occupied_d;
      st_room_q     <= (st_occupied_d < ST_LEVEL_W'(STATUS_FIFO_DEPTH));
    end
  end

  assign st_room_o = st_room_q;

  // ==========================================================================
  // Default routes
  // ==========================================================================
  dflt_route_t [VRF_MAX-1:0] default_route_q;

  for (genvar v = 0; v < VRF_MAX; v++) begin : g_route
    if (v < VRF_COUNT) begin : g_used
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          default_route_q[v] <= '0;
        end else if (dflt_we_i && dflt_vrf_i == VRF_W'(v)) begin
          default_route_q[v] <= dflt_i;
        end
      end
    end else begin : g_unused
      assign default_route_q[v] = '0;
    end
  end

  assign default_route_o = default_route_q;

  // ==========================================================================
  // Idle
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q    <= 1'b0;
      cmd_pop_q <= 1'b0;
    end else begin
      // The engine's idle is registered, so a command popped in this cycle or
      // the one before is not yet visible in it
      cmd_pop_q <= cmd_valid_o && cmd_ready_i;
      idle_q    <= lookup_idle_i && update_idle_i && (cmd_level == '0) &&
                   !(cmd_valid_o && cmd_ready_i) && !cmd_pop_q;
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  logic             cmd_failed_q;
  logic             cmd_failed_d;
  logic             lookup_error_q;
  logic             lookup_error_d;
  logic             irq_q;
  logic [INT_W-1:0] int_status;

  // A status or error arriving with the clearing write stays set
  always_comb begin
    cmd_failed_d   = cmd_failed_q;
    lookup_error_d = lookup_error_q;
    if (write_go && sel_int_status) begin
      cmd_failed_d   = cmd_failed_q && !write_data[INT_CMD_FAILED_BIT];
      lookup_error_d = lookup_error_q && !write_data[INT_LOOKUP_ERROR_BIT];
    end
    if (st_push_i && st_i.code != ST_OK) begin
      cmd_failed_d = 1'b1;
    end
    if ((release_i != '0) && release_status_i == RES_MEM_ERROR) begin
      lookup_error_d = 1'b1;
    end
  end

  assign int_status[INT_CMD_STATUS_BIT]   = st_head_valid;
  assign int_status[INT_CMD_FAILED_BIT]   = cmd_failed_q;
  assign int_status[INT_LOOKUP_ERROR_BIT] = lookup_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_failed_q   <= 1'b0;
      lookup_error_q <= 1'b0;
      irq_q          <= 1'b0;
    end else begin
      cmd_failed_q   <= cmd_failed_d;
      lookup_error_q <= lookup_error_d;
      irq_q          <= |(int_status & int_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Read port and counters
  // ==========================================================================
  logic [WORD_W-1:0] cmd_ctrl_word;

  always_comb begin
    cmd_ctrl_word                                = '0;
    cmd_ctrl_word[CMD_OP_BIT]                    = cmd_op_q;
    cmd_ctrl_word[CMD_VRF_LSB+:VRF_W]            = cmd_vrf_q;
    cmd_ctrl_word[CMD_LENGTH_LSB+:DEPTH_W]       = cmd_length_q;
    cmd_ctrl_word[CMD_COVER_LENGTH_LSB+:DEPTH_W] = cmd_cover_length_q;
  end

  aks_cs_regs #(
      .STREAM_COUNT(STREAM_COUNT),
      .VRF_COUNT   (VRF_COUNT),
      .GROUP_COUNT (GROUP_COUNT),
      .INT_W       (INT_W)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .read_valid_i        (read_go),
      .read_addr_i         (read_addr),
      .read_data_o         (read_data),
      .read_error_o        (read_error),
      .enable_i            (enable_q),
      .idle_i              (idle_q),
      .table_base_i        (table_base_q),
      .group_base_i        (group_base_q),
      .cmd_ctrl_word_i     (cmd_ctrl_word),
      .cmd_prefix_i        (cmd_prefix_q),
      .cmd_next_hop_i      (cmd_next_hop_q),
      .cmd_cover_next_hop_i(cmd_cover_next_hop_q),
      .cmd_seq_i           (cmd_seq_q),
      .cmd_level_i         (cmd_level),
      .st_level_i          (st_level),
      .int_status_i        (int_status),
      .int_enable_i        (int_enable_q),
      .default_route_i     (default_route_q),
      .st_head_valid_i     (st_head_valid),
      .st_head_i           (st_head),
      .st_pop_o            (st_pop),
      .key_taken_i         (key_taken_i),
      .release_i           (release_i),
      .release_status_i    (release_status_i),
      .st_push_i           (st_push_i),
      .st_code_i           (st_i.code),
      .lost_group_i        (lost_group_i),
      .groups_free_i       (groups_free_i),
      .groups_allocated_i  (groups_allocated_i),
      .groups_quarantined_i(groups_quarantined_i),
      .alloc_ready_i       (alloc_ready_i)
  );

  // Protection bits carry no meaning for this slave
  logic prot_unused;
  assign prot_unused = ^{s_axil_awprot_i, s_axil_arprot_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(streams_in_range_a, STREAM_COUNT >= 1 && STREAM_COUNT <= STREAM_MAX)
  `AKS_ASSERT_STATIC(vrfs_in_range_a, VRF_COUNT >= 1 && VRF_COUNT <= VRF_MAX)
  `AKS_ASSERT_STATIC(groups_in_range_a, GROUP_COUNT >= 1 && GROUP_COUNT <= GROUP_MAX)

  `AKS_ASSERT_KNOWN(outputs_known_a, {irq_o, enable_o, cmd_valid_o, st_room_o})

  // Command and status FIFOs
  `AKS_ASSERT_NEVER(cmd_overflow_a, cmd_push && !cmd_push_ready)
  `AKS_ASSERT_NEVER(status_overflow_a, st_push_i && !st_push_ready)
  `AKS_ASSERT_NEVER(reserve_without_room_a, st_reserve_i && !st_room_q)
  `AKS_ASSERT_NEVER(push_without_reservation_a, st_push_i && st_reserved_q == '0)
  `AKS_ASSERT(reservation_balance_a, 32'(st_level) + 32'(st_reserved_q) <= STATUS_FIFO_DEPTH)
  `AKS_ASSERT(occupancy_match_a, st_occupied_q == st_level + st_reserved_q)
  `AKS_ASSERT_KNOWN(status_events_known_a, {st_reserve_i, st_push_i, cmd_ready_i})

  // Event inputs
  `AKS_ASSERT(release_onehot_a, $onehot0(release_i))
  `AKS_ASSERT(default_vrf_range_a, dflt_we_i |-> 32'(dflt_vrf_i) < VRF_COUNT)
  `AKS_ASSERT_KNOWN(events_known_a, {key_taken_i, release_i, dflt_we_i, lost_group_i})

endmodule
