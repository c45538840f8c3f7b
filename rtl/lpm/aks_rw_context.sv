// ============================================================================
// aks_rw_context.sv
// One command context of the range-write engine
// ============================================================================

`include "aks_assert.svh"

module aks_rw_context
  import aks_lpm_pkg::*;
  import aks_rw_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Start
    input  logic                          start_i,
    input  cmd_t                          start_cmd_i,
    input  rw_range_t                     start_range_i,
    output logic                          busy_o,
    output rw_range_t                     range_o,
    // Configuration
    input  logic       [TABLE_BASE_W-1:0] table_base_i,
    input  logic       [GROUP_BASE_W-1:0] group_base_i,
    // Beat operation
    output logic                          op_valid_o,
    output rw_op_t                        op_o,
    input  logic                          op_grant_i,
    // Rule for the modify stage
    output rw_rule_t                      rule_o,
    // Read outcomes and write responses
    input  logic                          report_valid_i,
    input  rw_report_t                    report_i,
    input  logic       [             2:0] b_count_i,
    input  logic                          b_error_i,
    // Group allocator
    input  logic                          grp_avail_i,
    input  logic       [     GROUP_W-1:0] grp_id_i,
    input  logic                          grp_exhausted_i,
    output logic                          take_req_o,
    input  logic                          take_grant_i,
    output logic                          free_req_o,
    output logic       [     GROUP_W-1:0] free_group_o,
    input  logic                          free_grant_i,
    // Quarantine reservation
    output logic                          rsv_req_o,
    input  logic                          rsv_grant_i,
    // End of the command
    output logic                          done_req_o,
    output rw_finish_t                    done_o,
    input  logic                          done_grant_i
);

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  rw_ctx_state_e                     state_q;
  rw_ctx_state_e                     state_d;
  cmd_op_e                           op_q;
  logic          [      DEPTH_W-1:0] length_q;
  logic          [   NEXT_HOP_W-1:0] next_hop_q;
  logic          [      DEPTH_W-1:0] cover_length_q;
  logic          [   NEXT_HOP_W-1:0] cover_next_hop_q;
  logic          [        SEQ_W-1:0] seq_q;
  rw_range_t                         range_q;
  logic                              full_scan_q;
  logic          [GROUP_ENTRY_W-1:0] entry_first_q;
  logic          [GROUP_ENTRY_W-1:0] entry_last_q;
  entry_t                            entry_q;
  logic          [    FL_BEAT_W-1:0] fl_next_q;
  logic          [    FL_BEAT_W-1:0] fl_next_d;
  logic                              fl_done_q;
  logic                              fl_done_d;
  logic          [ GROUP_BEAT_W-1:0] beat_next_q;
  logic          [ GROUP_BEAT_W-1:0] beat_next_d;
  logic          [ GROUP_BEAT_W-1:0] beat_last_q;
  logic          [ GROUP_BEAT_W-1:0] beat_last_d;
  logic          [      GROUP_W-1:0] group_q;
  logic          [      GROUP_W-1:0] group_d;
  logic          [   READ_SLOTS-1:0] slot_busy_q;
  logic          [   READ_SLOTS-1:0] slot_busy_d;
  logic          [WRITE_COUNT_W-1:0] writes_q;
  logic          [WRITE_COUNT_W-1:0] writes_d;
  logic          [  OP_WRITES_W-1:0] granted_q;
  logic          [  OP_WRITES_W-1:0] granted_d;
  logic                              writes_zero;
  logic          [ DEEP_COUNT_W-1:0] deep_q;
  logic          [ DEEP_COUNT_W-1:0] deep_d;
  logic                              err_q;
  logic                              err_d;
  logic                              changed_q;
  logic                              changed_d;
  logic                              rsv_held_q;
  logic                              rsv_held_d;
  logic                              recheck_collapse_q;
  logic                              recheck_collapse_d;
  logic                              quarantine_q;
  logic                              quarantine_d;
  logic                              lost_q;
  logic                              lost_d;
  cmd_status_e                       code_q;
  cmd_status_e                       code_d;

  // --------------------------------------------------------------------------
  // Groups to visit
  // --------------------------------------------------------------------------
  localparam int unsigned VISIT_PTR_W = $clog2(VISIT_DEPTH);

  rw_visit_t                     visit_q          [VISIT_DEPTH];
  logic      [  VISIT_PTR_W-1:0] visit_rd_q;
  logic      [  VISIT_PTR_W-1:0] visit_rd_d;
  logic      [  VISIT_PTR_W-1:0] visit_wr_q;
  logic      [  VISIT_PTR_W-1:0] visit_wr_d;
  logic      [VISIT_COUNT_W-1:0] visit_count_q;
  logic      [VISIT_COUNT_W-1:0] visit_count_d;
  logic      [VISIT_COUNT_W-1:0] visit_rsv_q;
  logic      [VISIT_COUNT_W-1:0] visit_rsv_d;
  logic      [ GROUP_BEAT_W-1:0] visit_beat_q;
  logic      [ GROUP_BEAT_W-1:0] visit_beat_d;
  logic                          visit_push;
  logic                          visit_clear_lane;
  logic                          visit_flush;

  rw_visit_t                     visit_head;
  logic                          head_any;
  logic      [       LANE_W-1:0] head_lane;
  logic      [      GROUP_W-1:0] head_group;
  logic      [   LANE_COUNT-1:0] head_rest;

  assign visit_head = visit_q[visit_rd_q];
  assign head_group = visit_head.groups[head_lane];

  // The port interleave is linear in the beat bits, so each listed group's
  // share of it is folded when the list is written. This keeps the fold off
  // the path from the list head to the beat arbiter.
  rw_visit_port_t              visit_port_q[VISIT_DEPTH];
  rw_visit_port_t              report_port;
  logic           [PORT_W-1:0] head_port;

  assign head_port = visit_port_q[visit_rd_q][head_lane];

  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      report_port[lane] = port_of(BEAT_W'(report_i.visit.groups[lane]) << GROUP_BEAT_W);
    end
  end

  aks_find_first #(
      .WIDTH(LANE_COUNT)
  ) u_head_lane (
      .in_i   (visit_head.lanes),
      .valid_o(head_any),
      .idx_o  (head_lane)
  );

  always_comb begin
    head_rest            = visit_head.lanes;
    head_rest[head_lane] = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Beat addresses, lanes and write data
  // --------------------------------------------------------------------------
  logic     [     BEAT_W-1:0] entry_beat;
  logic     [ LANE_COUNT-1:0] entry_lane;
  logic     [ LANE_COUNT-1:0] fl_lanes;
  logic     [ LANE_COUNT-1:0] group_lanes;
  logic                       group_beat_in;
  entry_t                     route_entry;
  entry_t                     base_entry;
  entry_t                     cover_entry;
  entry_t                     pointer_entry;
  rw_fill_t                   fill;
  logic     [     DATA_W-1:0] entry_data;
  logic     [ READ_SLOTS-1:0] slot_free;
  logic                       slot_any;
  logic     [READ_SLOT_W-1:0] slot_pick;
  logic                       can_issue;
  logic                       visit_room;

  assign entry_beat = {table_base_i, range_q.vrf, range_q.first[FL_INDEX_W-1:LANE_W]};
  assign entry_lane = LANE_COUNT'(1) << range_q.first[LANE_W-1:0];

  assign fl_lanes = lanes_between(
      range_q.first[LANE_W-1:0],
      range_q.last[LANE_W-1:0],
      fl_next_q == range_q.first[FL_INDEX_W-1:LANE_W],
      fl_next_q == range_q.last[FL_INDEX_W-1:LANE_W]
  );

  assign group_beat_in = (beat_next_q >= entry_first_q[GROUP_ENTRY_W-1:LANE_W])
                         && (beat_next_q <= entry_last_q[GROUP_ENTRY_W-1:LANE_W]);
  assign group_lanes = group_beat_in ? lanes_between(
      entry_first_q[LANE_W-1:0],
      entry_last_q[LANE_W-1:0],
      beat_next_q == entry_first_q[GROUP_ENTRY_W-1:LANE_W],
      beat_next_q == entry_last_q[GROUP_ENTRY_W-1:LANE_W]
  ) : '0;

  assign route_entry = '{valid: 1'b1, extended: 1'b0, depth: length_q, data: next_hop_q};
  assign cover_entry = (cover_length_q == '0) ? '0 : '{
          valid: 1'b1,
          extended: 1'b0,
          depth: cover_length_q,
          data: cover_next_hop_q
      };
  assign pointer_entry = '{valid: 1'b1, extended: 1'b1, depth: '0, data: NEXT_HOP_W'(group_q)};

  // The parent entry e is expanded unless it is invalid
  assign base_entry = (entry_q.valid && !entry_q.extended) ? entry_q : '0;

  // Fill beat data is formed per port after the beat stage
  assign fill = '{
          base: base_entry,
          route: route_entry,
          first: entry_first_q,
          last: entry_last_q
      };

  always_comb begin
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      entry_data[ENTRY_W*lane+:ENTRY_W] = (state_q == CTX_POINTER) ? pointer_entry : cover_entry;
    end
  end

  // Lowest free read slot
  assign slot_free = ~slot_busy_q;

  aks_find_first #(
      .WIDTH(READ_SLOTS)
  ) u_slot_pick (
      .in_i   (slot_free),
      .valid_o(slot_any),
      .idx_o  (slot_pick)
  );

  // Port of each kind of beat
  logic [PORT_W-1:0] visit_port;
  logic [PORT_W-1:0] first_port;
  logic [PORT_W-1:0] entry_port;
  logic [PORT_W-1:0] group_port;

  assign visit_port = head_port ^ port_of({group_base_i, GROUP_W'(0), visit_beat_q});
  assign first_port = port_of({table_base_i, range_q.vrf, fl_next_q});
  assign entry_port = port_of(entry_beat);
  assign group_port = port_of({group_base_i, group_q, beat_next_q});

  assign can_issue  = !err_q && (writes_q < WRITE_COUNT_W'(WRITE_LIMIT));
  assign visit_room = (visit_count_q + visit_rsv_q) < VISIT_COUNT_W'(VISIT_DEPTH);

  // --------------------------------------------------------------------------
  // Beat operation offered to the arbiter
  // --------------------------------------------------------------------------
  logic op_visit;
  logic op_first;

  always_comb begin
    op_valid_o = 1'b0;
    op_visit   = 1'b0;
    op_first   = 1'b0;
    op_o       = '0;
    op_o.slot  = slot_pick;

    unique case (state_q)
      CTX_RANGE: begin
        if (can_issue && slot_any && visit_count_q != '0) begin
          op_valid_o = 1'b1;
          op_visit   = 1'b1;
          op_o.beat  = {group_base_i, head_group, visit_beat_q};
          op_o.port  = visit_port;
          op_o.kind  = RW_READ_GROUP;
          op_o.lanes = '1;
        end else if (can_issue && slot_any && !fl_done_q && visit_room) begin
          op_valid_o = 1'b1;
          op_first   = 1'b1;
          op_o.beat  = {table_base_i, range_q.vrf, fl_next_q};
          op_o.port  = first_port;
          op_o.kind  = RW_READ_FIRST;
          op_o.lanes = fl_lanes;
        end
      end

      CTX_READ_E, CTX_RECHECK: begin
        // The check of e after a failed pointer or collapse write is the only
        // read a context issues after an error
        op_valid_o = slot_any && (state_q == CTX_RECHECK || can_issue);
        op_o.beat  = entry_beat;
        op_o.port  = entry_port;
        op_o.kind  = RW_READ_ENTRY;
        op_o.lanes = entry_lane;
      end

      CTX_GROUP: begin
        op_valid_o = can_issue && slot_any;
        op_o.beat  = {group_base_i, group_q, beat_next_q};
        op_o.port  = group_port;
        op_o.kind  = RW_READ_GROUP;
        op_o.lanes = group_lanes;
      end

      // Four beats of one quad sit on four different ports
      CTX_FILL: begin
        op_valid_o  = can_issue;
        op_o.write  = 1'b1;
        op_o.quad   = 1'b1;
        op_o.beat   = {group_base_i, group_q, beat_next_q};
        op_o.port   = group_port;
        op_o.data   = DATA_W'(fill);
        op_o.strobe = '1;
      end

      CTX_POINTER, CTX_COLLAPSE: begin
        op_valid_o  = can_issue;
        op_o.write  = 1'b1;
        op_o.beat   = entry_beat;
        op_o.port   = entry_port;
        op_o.data   = entry_data;
        op_o.strobe = lane_strobe(entry_lane);
      end

      default: begin
        op_valid_o = 1'b0;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Command sequence
  // --------------------------------------------------------------------------
  logic op_fire;
  logic reads_done;
  logic entry_points;
  logic entry_extended;

  assign op_fire        = op_valid_o && op_grant_i;
  assign reads_done     = (slot_busy_q == '0);
  assign entry_extended = report_i.entry.valid && report_i.entry.extended;
  assign entry_points   = entry_extended && (report_i.entry.data == NEXT_HOP_W'(group_q));

  always_comb begin
    state_d            = state_q;
    fl_next_d          = fl_next_q;
    fl_done_d          = fl_done_q;
    beat_next_d        = beat_next_q;
    beat_last_d        = beat_last_q;
    group_d            = group_q;
    rsv_held_d         = rsv_held_q;
    recheck_collapse_d = recheck_collapse_q;
    quarantine_d       = quarantine_q;
    lost_d             = lost_q;
    code_d             = code_q;
    visit_beat_d       = visit_beat_q;
    visit_clear_lane   = 1'b0;
    visit_flush        = 1'b0;
    take_req_o         = 1'b0;
    free_req_o         = 1'b0;
    rsv_req_o          = 1'b0;
    done_req_o         = 1'b0;

    unique case (state_q)
      CTX_IDLE: begin
        if (start_i) begin
          fl_next_d = start_range_i.first[FL_INDEX_W-1:LANE_W];
          fl_done_d = 1'b0;
          visit_beat_d = '0;
          rsv_held_d = 1'b0;
          recheck_collapse_d = 1'b0;
          quarantine_d = 1'b0;
          lost_d = 1'b0;
          code_d = ST_OK;
          state_d = (start_cmd_i.length <= DEPTH_W'(SHORT_LENGTH_MAX)) ? CTX_RANGE : CTX_READ_E;
        end
      end

      // Short command: first-level beats and every group they point to
      CTX_RANGE: begin
        if (op_fire && op_visit) begin
          visit_beat_d = visit_beat_q + 1'b1;
          if (visit_beat_q == GROUP_BEAT_W'(GROUP_BEATS - 1)) begin
            visit_clear_lane = 1'b1;
          end
        end
        if (op_fire && op_first) begin
          fl_next_d = fl_next_q + 1'b1;
          if (fl_next_q == range_q.last[FL_INDEX_W-1:LANE_W]) begin
            fl_done_d = 1'b1;
          end
        end
        if ((fl_done_q || err_q) && (visit_count_q == '0 || err_q) && reads_done
            && writes_zero) begin
          visit_flush = 1'b1;
          if (err_q) begin
            code_d = ST_MEMORY_ERROR;
          end else if (op_q == CMD_DELETE && !changed_q) begin
            code_d = ST_NOT_FOUND;
          end else begin
            code_d = ST_OK;
          end
          state_d = CTX_DONE;
        end
      end

      // Long command: read e
      CTX_READ_E: begin
        if (op_fire) begin
          state_d = CTX_WAIT_E;
        end
      end

      CTX_WAIT_E: begin
        if (report_valid_i) begin
          if (report_i.error) begin
            code_d  = ST_MEMORY_ERROR;
            state_d = CTX_DRAIN;
          end else if (entry_extended) begin
            group_d = report_i.entry.data[GROUP_W-1:0];
            if (full_scan_q) begin
              beat_next_d = '0;
              beat_last_d = GROUP_BEAT_W'(GROUP_BEATS - 1);
            end else begin
              beat_next_d = entry_first_q[GROUP_ENTRY_W-1:LANE_W];
              beat_last_d = entry_last_q[GROUP_ENTRY_W-1:LANE_W];
            end
            state_d = CTX_GROUP;
          end else if (op_q == CMD_ADD) begin
            state_d = CTX_ALLOC;
          end else begin
            code_d  = ST_NOT_FOUND;
            state_d = CTX_DRAIN;
          end
        end
      end

      // Group-creating add
      CTX_ALLOC: begin
        take_req_o = grp_avail_i;
        if (take_grant_i) begin
          group_d     = grp_id_i;
          beat_next_d = '0;
          state_d     = CTX_FILL;
        end else if (!grp_avail_i && grp_exhausted_i) begin
          code_d  = ST_NO_GROUP;
          state_d = CTX_DRAIN;
        end
      end

      CTX_FILL: begin
        if (op_fire) begin
          beat_next_d = beat_next_q + GROUP_BEAT_W'(QUAD_BEATS);
          if (beat_next_q == GROUP_BEAT_W'(GROUP_BEATS - QUAD_BEATS)) begin
            state_d = CTX_FILL_WAIT;
          end
        end else if (err_q) begin
          state_d = CTX_FILL_WAIT;
        end
      end

      CTX_FILL_WAIT: begin
        if (writes_zero) begin
          state_d = err_q ? CTX_FREE : CTX_POINTER;
        end
      end

      CTX_POINTER: begin
        if (op_fire) begin
          state_d = CTX_POINTER_WAIT;
        end
      end

      CTX_POINTER_WAIT: begin
        if (writes_zero) begin
          if (err_q) begin
            recheck_collapse_d = 1'b0;
            state_d            = CTX_RECHECK;
          end else begin
            code_d  = ST_OK;
            state_d = CTX_DONE;
          end
        end
      end

      // Long command on an existing group
      CTX_GROUP: begin
        if (op_fire) begin
          beat_next_d = beat_next_q + 1'b1;
          if (beat_next_q == beat_last_q) begin
            state_d = CTX_GROUP_WAIT;
          end
        end else if (err_q) begin
          state_d = CTX_GROUP_WAIT;
        end
      end

      CTX_GROUP_WAIT: begin
        if (reads_done) begin
          if (err_q) begin
            code_d  = ST_MEMORY_ERROR;
            state_d = CTX_DRAIN;
          end else if (op_q == CMD_DELETE && full_scan_q && deep_q == '0) begin
            state_d = CTX_COLLAPSE_RSV;
          end else begin
            code_d  = (op_q == CMD_DELETE && !changed_q) ? ST_NOT_FOUND : ST_OK;
            state_d = CTX_DRAIN;
          end
        end
      end

      // Collapse: reserve, wait for the group writes, then write e
      CTX_COLLAPSE_RSV: begin
        rsv_req_o = !rsv_held_q;
        if (rsv_grant_i) begin
          rsv_held_d = 1'b1;
        end
        if (rsv_held_q && writes_zero) begin
          if (err_q) begin
            code_d  = ST_MEMORY_ERROR;
            state_d = CTX_DONE;
          end else begin
            state_d = CTX_COLLAPSE;
          end
        end
      end

      CTX_COLLAPSE: begin
        if (op_fire) begin
          state_d = CTX_COLLAPSE_WAIT;
        end
      end

      CTX_COLLAPSE_WAIT: begin
        if (writes_zero) begin
          if (err_q) begin
            recheck_collapse_d = 1'b1;
            state_d            = CTX_RECHECK;
          end else begin
            quarantine_d = 1'b1;
            code_d       = ST_OK;
            state_d      = CTX_DONE;
          end
        end
      end

      // Read e again after a failed pointer or collapse write
      CTX_RECHECK: begin
        if (op_fire) begin
          state_d = CTX_RECHECK_WAIT;
        end
      end

      CTX_RECHECK_WAIT: begin
        if (report_valid_i) begin
          code_d  = ST_MEMORY_ERROR;
          state_d = CTX_DRAIN;
          if (report_i.error) begin
            lost_d = 1'b1;
          end else if (recheck_collapse_q) begin
            quarantine_d = !entry_points;
          end else if (!entry_points) begin
            state_d = CTX_FREE;
          end
        end
      end

      CTX_FREE: begin
        free_req_o = 1'b1;
        if (free_grant_i) begin
          code_d  = ST_MEMORY_ERROR;
          state_d = CTX_DRAIN;
        end
      end

      // A write error can still arrive here after the status was chosen
      CTX_DRAIN: begin
        if (reads_done && writes_zero) begin
          if (err_q) begin
            code_d = ST_MEMORY_ERROR;
          end
          state_d = CTX_DONE;
        end
      end

      CTX_DONE: begin
        done_req_o = 1'b1;
        if (done_grant_i) begin
          state_d = CTX_IDLE;
        end
      end

      default: begin
        state_d = CTX_IDLE;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Counters and flags
  // --------------------------------------------------------------------------
  logic                   first_report;
  logic [OP_WRITES_W-1:0] op_count;

  // The grant arrives late in the cycle, so its writes are registered and
  // added to the count one cycle later. No B can return that soon, and every
  // wait for zero also checks the registered grant.
  assign op_count     = op_writes(op_o.write, op_o.quad);
  assign granted_d    = op_fire ? op_count : '0;
  assign writes_zero  = (writes_q == '0) && (granted_q == '0);

  assign first_report = report_valid_i && (report_i.kind == RW_READ_FIRST);
  assign visit_push   = first_report && (report_i.visit.lanes != '0);

  always_comb begin
    slot_busy_d = slot_busy_q;
    if (op_fire && !op_o.write) begin
      slot_busy_d[op_o.slot] = 1'b1;
    end
    if (report_valid_i) begin
      slot_busy_d[report_i.slot] = 1'b0;
    end

    writes_d = writes_q + WRITE_COUNT_W'(granted_q)
               + WRITE_COUNT_W'(report_valid_i && report_i.written) - WRITE_COUNT_W'(b_count_i);

    deep_d = deep_q;
    err_d = err_q || b_error_i || (report_valid_i && report_i.error);
    changed_d = changed_q || (report_valid_i && report_i.changed);
    if (report_valid_i && report_i.kind == RW_READ_GROUP) begin
      deep_d = deep_q + DEEP_COUNT_W'(report_i.deep);
    end

    visit_rsv_d = visit_rsv_q + VISIT_COUNT_W'(op_fire && op_first) - VISIT_COUNT_W'(first_report);
    visit_wr_d = visit_wr_q;
    visit_rd_d = visit_rd_q;
    visit_count_d = visit_count_q;
    if (visit_push) begin
      visit_wr_d = visit_wr_q + 1'b1;
    end
    if (visit_clear_lane && head_rest == '0) begin
      visit_rd_d = visit_rd_q + 1'b1;
    end
    visit_count_d = visit_count_q + VISIT_COUNT_W'(visit_push)
                    - VISIT_COUNT_W'(visit_clear_lane && head_rest == '0);
    if (visit_flush) begin
      visit_wr_d    = '0;
      visit_rd_d    = '0;
      visit_count_d = '0;
    end

    if (state_q == CTX_IDLE && start_i) begin
      deep_d    = '0;
      err_d     = 1'b0;
      changed_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= CTX_IDLE;
      op_q               <= CMD_ADD;
      length_q           <= '0;
      next_hop_q         <= '0;
      cover_length_q     <= '0;
      cover_next_hop_q   <= '0;
      seq_q              <= '0;
      range_q            <= '0;
      full_scan_q        <= 1'b0;
      entry_first_q      <= '0;
      entry_last_q       <= '0;
      entry_q            <= '0;
      fl_next_q          <= '0;
      fl_done_q          <= 1'b0;
      beat_next_q        <= '0;
      beat_last_q        <= '0;
      group_q            <= '0;
      slot_busy_q        <= '0;
      writes_q           <= '0;
      granted_q          <= '0;
      deep_q             <= '0;
      err_q              <= 1'b0;
      changed_q          <= 1'b0;
      rsv_held_q         <= 1'b0;
      recheck_collapse_q <= 1'b0;
      quarantine_q       <= 1'b0;
      lost_q             <= 1'b0;
      code_q             <= ST_OK;
      visit_rd_q         <= '0;
      visit_wr_q         <= '0;
      visit_count_q      <= '0;
      visit_rsv_q        <= '0;
      visit_beat_q       <= '0;
    end else begin
      state_q            <= state_d;
      fl_next_q          <= fl_next_d;
      fl_done_q          <= fl_done_d;
      beat_next_q        <= beat_next_d;
      beat_last_q        <= beat_last_d;
      group_q            <= group_d;
      slot_busy_q        <= slot_busy_d;
      writes_q           <= writes_d;
      granted_q          <= granted_d;
      deep_q             <= deep_d;
      err_q              <= err_d;
      changed_q          <= changed_d;
      rsv_held_q         <= rsv_held_d;
      recheck_collapse_q <= recheck_collapse_d;
      quarantine_q       <= quarantine_d;
      lost_q             <= lost_d;
      code_q             <= code_d;
      visit_rd_q         <= visit_rd_d;
      visit_wr_q         <= visit_wr_d;
      visit_count_q      <= visit_count_d;
      visit_rsv_q        <= visit_rsv_d;
      visit_beat_q       <= visit_beat_d;
      if (state_q == CTX_IDLE && start_i) begin
        op_q <= start_cmd_i.op;
        length_q <= start_cmd_i.length;
        next_hop_q <= start_cmd_i.next_hop;
        cover_length_q <= start_cmd_i.cover_length;
        cover_next_hop_q <= start_cmd_i.cover_next_hop;
        seq_q <= start_cmd_i.seq;
        range_q <= start_range_i;
        full_scan_q   <= (start_cmd_i.op == CMD_DELETE)
                         && (start_cmd_i.cover_length <= DEPTH_W'(SHORT_LENGTH_MAX));
        entry_first_q <= start_cmd_i.prefix[GROUP_ENTRY_W-1:0];
        entry_last_q  <= start_cmd_i.prefix[GROUP_ENTRY_W-1:0]
                         | (GROUP_ENTRY_W'('1) >> (start_cmd_i.length - DEPTH_W'(SHORT_LENGTH_MAX)));
      end
      if (report_valid_i && report_i.kind == RW_READ_ENTRY) begin
        entry_q <= report_i.entry;
      end
    end
  end

  // Visit storage, written in place
  always_ff @(posedge clk_i) begin
    if (visit_push) begin
      visit_q[visit_wr_q]      <= report_i.visit;
      visit_port_q[visit_wr_q] <= report_port;
    end
    if (visit_clear_lane) begin
      visit_q[visit_rd_q].lanes <= head_rest;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign busy_o                = (state_q != CTX_IDLE);
  assign range_o               = range_q;

  assign rule_o.op             = op_q;
  assign rule_o.length         = length_q;
  assign rule_o.next_hop       = next_hop_q;
  assign rule_o.cover_length   = cover_length_q;
  assign rule_o.cover_next_hop = cover_next_hop_q;
  assign rule_o.error          = err_q;

  assign free_group_o          = group_q;

  assign done_o.status.seq     = seq_q;
  assign done_o.status.code    = code_q;
  assign done_o.release_rsv    = rsv_held_q && !quarantine_q;
  assign done_o.quarantine     = quarantine_q;
  assign done_o.group          = group_q;
  assign done_o.lost           = lost_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT(no_issue_after_error_a, op_valid_o && err_q |-> state_q == CTX_RECHECK)
  `AKS_ASSERT(start_when_idle_a, start_i |-> state_q == CTX_IDLE)
  `AKS_ASSERT(start_range_vrf_a, start_i |-> start_range_i.vrf == start_cmd_i.vrf)
  `AKS_ASSERT(report_for_busy_slot_a, report_valid_i |-> slot_busy_q[report_i.slot])
  `AKS_ASSERT_NEVER(
      write_count_underflow_a,
      WRITE_COUNT_W'(b_count_i) > writes_q + WRITE_COUNT_W'(report_valid_i) + WRITE_COUNT_W'(granted_q))
  `AKS_ASSERT(write_response_busy_a, b_count_i != '0 |-> state_q != CTX_IDLE)
  `AKS_ASSERT(visit_reserved_a, visit_count_q + visit_rsv_q <= VISIT_COUNT_W'(VISIT_DEPTH))
  `AKS_ASSERT(visit_push_reserved_a, visit_push |-> visit_rsv_q != '0)
  `AKS_ASSERT_NEVER(visit_overflow_a, visit_push && visit_count_q == VISIT_COUNT_W'(VISIT_DEPTH))
  `AKS_ASSERT(done_quiet_a, state_q == CTX_DONE |-> reads_done && writes_zero)
  `AKS_ASSERT(done_reservation_a, state_q == CTX_DONE && quarantine_q |-> rsv_held_q)
  `AKS_ASSERT(rsv_request_hold_a, rsv_req_o && !rsv_grant_i |=> rsv_req_o)
  `AKS_ASSERT(take_only_available_a, take_grant_i |-> grp_avail_i && take_req_o)
  `AKS_ASSERT(visit_head_valid_a, visit_count_q != '0 |-> head_any)
  `AKS_ASSERT(op_port_a, op_valid_o |-> op_o.port == port_of(op_o.beat))
  `AKS_ASSERT(quad_fill_only_a, op_valid_o && op_o.quad |-> state_q == CTX_FILL && op_o.write)
  `AKS_ASSERT(quad_aligned_a, op_valid_o && op_o.quad |-> op_o.beat[PORT_W-1:0] == '0)
  `AKS_ASSERT(quad_counted_a, op_valid_o && op_o.quad |-> op_count == OP_WRITES_W'(QUAD_BEATS))
  `AKS_ASSERT_KNOWN(state_known_a, state_q)

endmodule
