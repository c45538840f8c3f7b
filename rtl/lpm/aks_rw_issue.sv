// ============================================================================
// aks_rw_issue.sv
// Command validation, hazard check and default routes
// ============================================================================

`include "aks_assert.svh"

module aks_rw_issue
  import aks_lpm_pkg::*;
  import aks_rw_pkg::*;
#(
    parameter int unsigned VRF_COUNT = 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Command FIFO head
    input  logic                            cmd_valid_i,
    input  cmd_t                            cmd_i,
    output logic                            cmd_ready_o,
    // Status FIFO reservation
    input  logic                            st_room_i,
    output logic                            st_reserve_o,
    // Contexts
    input  logic        [CONTEXT_COUNT-1:0] ctx_busy_i,
    input  rw_range_t   [CONTEXT_COUNT-1:0] ctx_range_i,
    output logic        [CONTEXT_COUNT-1:0] start_o,
    output cmd_t                            start_cmd_o,
    output rw_range_t                       start_range_o,
    // Default routes
    input  dflt_route_t [      VRF_MAX-1:0] default_route_i,
    output logic                            dflt_we_o,
    output logic        [        VRF_W-1:0] dflt_vrf_o,
    output dflt_route_t                     dflt_o,
    // Default-route marker
    output logic                            marker_rsv_valid_o,
    input  logic                            marker_rsv_ready_i,
    output logic                            marker_push_o,
    input  logic                            marker_done_i,
    // Own status
    output logic                            status_valid_o,
    output status_t                         status_o,
    input  logic                            status_ready_i,
    // Idle
    output logic                            idle_o
);

  // --------------------------------------------------------------------------
  // Validation and range of the incoming command
  // --------------------------------------------------------------------------
  logic      [          31:0] host_mask;
  logic                       cmd_bad;
  logic      [FL_INDEX_W-1:0] span;
  rw_range_t                  cmd_range;

  assign host_mask = ~(32'hFFFF_FFFF >> cmd_i.length);

  always_comb begin
    cmd_bad = 1'b0;
    if (cmd_i.length > DEPTH_W'(MAX_LENGTH)) begin
      cmd_bad = 1'b1;
    end
    if ((cmd_i.prefix & ~host_mask) != '0) begin
      cmd_bad = 1'b1;
    end
    if (cmd_i.op == CMD_DELETE && cmd_i.length != '0 && cmd_i.cover_length >= cmd_i.length) begin
      cmd_bad = 1'b1;
    end
    if (32'(cmd_i.vrf) >= VRF_COUNT) begin
      cmd_bad = 1'b1;
    end
  end

  always_comb begin
    span = '0;
    if (cmd_i.length <= DEPTH_W'(SHORT_LENGTH_MAX)) begin
      span = {FL_INDEX_W{1'b1}} >> cmd_i.length;
    end
    cmd_range.vrf   = cmd_i.vrf;
    cmd_range.first = cmd_i.prefix[31-:FL_INDEX_W];
    cmd_range.last  = cmd_i.prefix[31-:FL_INDEX_W] | span;
  end

  // --------------------------------------------------------------------------
  // Held command
  // --------------------------------------------------------------------------
  rw_issue_state_e                     state_q;
  rw_issue_state_e                     state_d;
  cmd_t                                cmd_q;
  rw_range_t                           range_q;
  logic                                bad_q;
  logic                                reserved_q;
  logic                                reserved_d;
  cmd_status_e                         code_q;
  cmd_status_e                         code_d;
  logic                                marker_pushed_q;
  logic                                marker_pushed_d;
  logic                                conflict_q;
  logic                                conflict_valid_q;
  logic                                dflt_we_q;
  logic                                dflt_we_d;
  logic            [CONTEXT_COUNT-1:0] overlap;
  logic                                free_any;
  logic            [CONTEXT_COUNT-1:0] free_pick;
  logic                                load;
  logic                                start;

  logic                                running_q;

  // A command leaves the FIFO only with its status entry reserved, so the
  // command FIFO level counts every command that has no status yet
  assign cmd_ready_o = (state_q == ISSUE_EMPTY) && running_q && st_room_i;
  assign load        = cmd_valid_i && cmd_ready_o;

  // Registered range comparators
  for (genvar c = 0; c < CONTEXT_COUNT; c++) begin : g_overlap
    assign overlap[c] = ctx_busy_i[c] && (ctx_range_i[c].vrf == range_q.vrf)
                        && (ctx_range_i[c].first <= range_q.last)
                        && (range_q.first <= ctx_range_i[c].last);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conflict_q       <= 1'b0;
      conflict_valid_q <= 1'b0;
    end else begin
      conflict_q       <= (overlap != '0);
      conflict_valid_q <= (state_q == ISSUE_CHECK) && !start;
    end
  end

  // Lowest idle context
  always_comb begin
    free_pick = '0;
    free_any  = 1'b0;
    for (int c = CONTEXT_COUNT - 1; c >= 0; c--) begin
      if (!ctx_busy_i[c]) begin
        free_pick    = '0;
        free_pick[c] = 1'b1;
        free_any     = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Issue sequence
  // --------------------------------------------------------------------------
  always_comb begin
    state_d            = state_q;
    reserved_d         = reserved_q;
    code_d             = code_q;
    marker_pushed_d    = marker_pushed_q;
    dflt_we_d          = 1'b0;
    st_reserve_o       = 1'b0;
    start              = 1'b0;
    marker_rsv_valid_o = 1'b0;
    marker_push_o      = 1'b0;
    status_valid_o     = 1'b0;

    unique case (state_q)
      ISSUE_EMPTY: begin
        if (load) begin
          st_reserve_o = 1'b1;
          reserved_d   = 1'b1;
          state_d      = ISSUE_CHECK;
        end
      end

      ISSUE_CHECK: begin
        if (bad_q) begin
          code_d  = ST_BAD_COMMAND;
          state_d = ISSUE_STATUS;
        end else if (cmd_q.length == '0) begin
          if (cmd_q.op == CMD_DELETE && !default_route_i[cmd_q.vrf].valid) begin
            code_d  = ST_NOT_FOUND;
            state_d = ISSUE_STATUS;
          end else begin
            state_d = ISSUE_DFLT_IDLE;
          end
        end else if (conflict_valid_q && !conflict_q && free_any) begin
          start   = 1'b1;
          state_d = ISSUE_EMPTY;
        end
      end

      // The register changes only after every earlier command has ended and
      // every lookup taken before the marker has retired
      ISSUE_DFLT_IDLE: begin
        if (ctx_busy_i == '0) begin
          state_d = ISSUE_DFLT_RSV;
        end
      end

      ISSUE_DFLT_RSV: begin
        marker_rsv_valid_o = 1'b1;
        if (marker_rsv_ready_i) begin
          marker_pushed_d = 1'b0;
          state_d         = ISSUE_DFLT_MARKER;
        end
      end

      ISSUE_DFLT_MARKER: begin
        marker_push_o   = !marker_pushed_q;
        marker_pushed_d = 1'b1;
        if (marker_pushed_q && marker_done_i) begin
          dflt_we_d = 1'b1;
          code_d    = ST_OK;
          state_d   = ISSUE_STATUS;
        end
      end

      ISSUE_STATUS: begin
        status_valid_o = 1'b1;
        if (status_ready_i) begin
          state_d = ISSUE_EMPTY;
        end
      end

      default: begin
        state_d = ISSUE_EMPTY;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ISSUE_EMPTY;
      reserved_q      <= 1'b0;
      code_q          <= ST_OK;
      marker_pushed_q <= 1'b0;
      dflt_we_q       <= 1'b0;
      cmd_q           <= '0;
      range_q         <= '0;
      bad_q           <= 1'b0;
      running_q       <= 1'b0;
    end else begin
      running_q       <= 1'b1;
      state_q         <= state_d;
      reserved_q      <= reserved_d;
      code_q          <= code_d;
      marker_pushed_q <= marker_pushed_d;
      dflt_we_q       <= dflt_we_d;
      if (load) begin
        cmd_q   <= cmd_i;
        range_q <= cmd_range;
        bad_q   <= cmd_bad;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign start_o         = start ? free_pick : '0;
  assign start_cmd_o     = cmd_q;
  assign start_range_o   = range_q;

  assign dflt_we_o       = dflt_we_q;
  assign dflt_vrf_o      = cmd_q.vrf;
  assign dflt_o.valid    = (cmd_q.op == CMD_ADD);
  assign dflt_o.next_hop = (cmd_q.op == CMD_ADD) ? cmd_q.next_hop : '0;

  assign status_o.seq    = cmd_q.seq;
  assign status_o.code   = code_q;

  assign idle_o          = (state_q == ISSUE_EMPTY) && !load;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(vrf_count_range_a, VRF_COUNT >= 1 && VRF_COUNT <= VRF_MAX)
  `AKS_ASSERT_HANDSHAKE(cmd_hold_a, cmd_valid_i, cmd_ready_o, cmd_i)
  `AKS_ASSERT(reserve_with_room_a, st_reserve_o |-> st_room_i)
  `AKS_ASSERT(start_reserved_a, start_o != '0 |-> reserved_q && !bad_q && cmd_q.length != '0)
  `AKS_ASSERT(start_onehot_a, $onehot0(start_o))
  `AKS_ASSERT(start_idle_context_a, (start_o & ctx_busy_i) == '0)
  `AKS_ASSERT(status_reserved_a, status_valid_o |-> reserved_q)
  `AKS_ASSERT(check_reserved_a, state_q == ISSUE_CHECK |-> reserved_q)
  `AKS_ASSERT(load_with_room_a, load |-> st_room_i)
  `AKS_ASSERT(marker_contexts_idle_a, marker_rsv_valid_o || marker_push_o |-> ctx_busy_i == '0)
  `AKS_ASSERT(marker_rsv_hold_a, marker_rsv_valid_o && !marker_rsv_ready_i |=> marker_rsv_valid_o)
  `AKS_ASSERT(default_write_marker_a, dflt_we_o |-> $past(marker_done_i))
  `AKS_ASSERT_KNOWN(state_known_a, state_q)

endmodule
