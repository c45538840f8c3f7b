// ============================================================================
// aks_fv_ecmp_status.sv
// Command to status flow proof of the ECMP
// ============================================================================

module aks_fv_ecmp_status
  import aks_ecmp_pkg::*;
#(
    parameter int unsigned GROUP_COUNT  = 64,
    parameter int unsigned BUCKET_COUNT = 1024
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Commands
    input  logic              cmd_valid_i,
    input  logic [       3:0] cmd_opcode_i,
    input  logic [       5:0] cmd_index_i,
    input  logic              cmd_clear_i,
    input  logic              cmd_group_valid_i,
    input  logic [       8:0] cmd_base_i,
    input  logic [       9:0] cmd_size_i,
    input  logic [WAIT_W-1:0] update_wait_i,
    output logic              cmd_ready_o,
    // Requests and results
    input  logic              req_valid_i,
    input  logic              res_ready_i,
    output logic              req_ready_o,
    output logic              res_valid_o,
    // Status pop
    input  logic              status_ready_i,
    output logic              status_valid_o,
    // Command whose status fields are checked
    input  logic [       4:0] watch_i
);

  localparam int unsigned SERIAL_W = SEQ_W;
  localparam int unsigned WATCH_W = 5;
  localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_FIFO_DEPTH + 1);
  localparam int unsigned CMD_LEVEL_W = $clog2(CMD_FIFO_DEPTH + 1);
  localparam int unsigned ROW_COUNT = BUCKET_COUNT / ROW_W;

  // A bubble issued in cycle t completes at R in cycle t + STATUS_DELAY
  localparam int unsigned STATUS_DELAY = SLOT_STAGES - 1;

  typedef logic [SERIAL_W-1:0] serial_t;

  // --------------------------------------------------------------------------
  // Command as the control port pushes it
  // --------------------------------------------------------------------------
  // The sequence number is the push count, and the watched command is the
  // next one whose number ends in watch_i. Index bits land in bits 0, 1, 2,
  // 6 (row 1 at the smallest sizes), 10 and 15, so each index check meets
  // values on both sides. Base and size reach past BUCKET_COUNT and 4,096.
  // The other staged fields are zero, because no status field depends on
  // them.
  serial_t  push_serial_q;
  logic     cmd_push;
  logic     cmd_push_ready;
  command_t cmd;

  always_comb begin
    cmd = '0;
    cmd.seq = push_serial_q;
    cmd.opcode = cmd_opcode_i;
    cmd.clear = cmd_clear_i;
    cmd.index = {
      cmd_index_i[5], 4'b0, cmd_index_i[4], 3'b0, cmd_index_i[3], 3'b0, cmd_index_i[2:0]
    };
    cmd.group.valid = cmd_group_valid_i;
    cmd.group.base = {cmd_base_i[8], 7'b0, cmd_base_i[7:0]};
    cmd.group.size = {cmd_size_i[9], 2'b0, cmd_size_i[8], 4'b0, cmd_size_i[7:0]};
  end


  // --------------------------------------------------------------------------
  // Units, connected as in aks_ecmp
  // --------------------------------------------------------------------------
  slot_t                        i_slot;
  flow_t                        i_flow;
  logic                         i_fragment;
  logic    [   REQ_GROUP_W-1:0] i_group;
  logic    [BUCKET_INDEX_W-1:0] i_index;
  logic    [    CMD_DATA_W-1:0] i_data;
  logic    [        HASH_W-1:0] x_hash;
  slot_t                        y_slot;
  logic                         y_group_ok;
  logic    [BUCKET_INDEX_W-1:0] y_bucket;
  logic    [    CMD_DATA_W-1:0] y_data;
  logic                         b_idle;
  slot_t                        r_slot;
  logic                         r_group_ok;
  logic    [BUCKET_INDEX_W-1:0] r_bucket_index;
  bucket_t                      r_bucket;
  logic                         r_active;
  logic    [         ROW_W-1:0] r_row;
  logic    [      RESULT_W-1:0] res_data;
  logic                         credit_return;
  logic                         done_valid;
  logic                         done_active;
  logic    [     PAYLOAD_W-1:0] done_payload;
  logic                         ready;
  logic                         request_taken;
  logic                         bubble_taken;
  logic                         requests_idle;
  logic    [   CMD_LEVEL_W-1:0] cmd_level;
  logic                         issue_valid;
  logic                         issue_force;
  bubble_t                      issue_bubble;
  logic                         issue_ready;
  logic                         status_push;
  status_t                      status;
  logic    [STATUS_LEVEL_W-1:0] status_free;
  logic                         update_idle;

  aks_ecmp_intake #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_req_tdata_i  ('0),
      .s_req_tuser_i  ('0),
      .s_req_tvalid_i (req_valid_i),
      .s_req_tready_o (req_ready_o),
      .enable_i       (1'b1),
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

  aks_ecmp_hash u_hash (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .i_slot_i    (i_slot),
      .i_flow_i    (i_flow),
      .i_fragment_i(i_fragment),
      .i_data_i    (i_data),
      .x_hash_o    (x_hash)
  );

  aks_ecmp_group #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_group (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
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

  aks_ecmp_activity #(
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_activity (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .y_slot_i    (y_slot),
      .y_group_ok_i(y_group_ok),
      .y_bucket_i  (y_bucket),
      .y_data_i    (y_data),
      .b_idle_o    (b_idle),
      .r_row_o     (r_row)
  );

  aks_ecmp_bucket #(
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_bucket (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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

  aks_ecmp_result u_result (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .r_slot_i        (r_slot),
      .r_group_ok_i    (r_group_ok),
      .r_bucket_index_i(r_bucket_index),
      .r_bucket_i      (r_bucket),
      .r_active_i      (r_active),
      .r_row_i         (r_row),
      .m_res_tdata_o   (res_data),
      .m_res_tvalid_o  (res_valid_o),
      .m_res_tready_i  (res_ready_i),
      .credit_return_o (credit_return),
      .done_valid_o    (done_valid),
      .done_active_o   (done_active),
      .done_payload_o  (done_payload)
  );

  aks_ecmp_update #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_update (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_push_valid_i(cmd_push),
      .cmd_push_i      (cmd),
      .cmd_push_ready_o(cmd_push_ready),
      .cmd_level_o     (cmd_level),
      .update_wait_i   (update_wait_i),
      .ready_i         (ready),
      .issue_valid_o   (issue_valid),
      .issue_force_o   (issue_force),
      .issue_bubble_o  (issue_bubble),
      .issue_ready_i   (issue_ready),
      .done_valid_i    (done_valid),
      .done_active_i   (done_active),
      .done_payload_i  (done_payload),
      .status_free_i   (status_free),
      .status_valid_o  (status_push),
      .status_o        (status),
      .idle_o          (update_idle)
  );

  // The reachability runs start from the state after a simulated sweep,
  // which must not take a push from an unknown input, so they push only
  // after it
  logic cmd_offer;

`ifdef AKS_FV_SETTLE
  assign cmd_offer = cmd_valid_i && ready;
`else
  assign cmd_offer = cmd_valid_i;
`endif

  assign cmd_push    = cmd_offer && cmd_push_ready;
  assign cmd_ready_o = cmd_push_ready;

  // --------------------------------------------------------------------------
  // Status FIFO, as in the control port
  // --------------------------------------------------------------------------
  logic                         status_pop;
  status_t                      status_head;
  logic    [STATUS_LEVEL_W-1:0] status_level;

  aks_status_fifo #(
      .WIDTH($bits(status_t)),
      .DEPTH(STATUS_FIFO_DEPTH)
  ) u_status_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(status_push),
      .push_data_i (status),
      .pop_i       (status_pop),
      .head_valid_o(status_valid_o),
      .head_o      (status_head),
      .level_o     (status_level),
      .free_o      (status_free)
  );

  assign status_pop = status_valid_o && status_ready_i;

  // --------------------------------------------------------------------------
  // Reference status of the watched command
  // --------------------------------------------------------------------------
  // Checked in the order of the specification: opcode, index, then range
  function automatic status_code_e expected_code(
      logic [OPCODE_W-1:0] opcode, logic [CMD_INDEX_W-1:0] index, staged_group_t group);
    case (opcode)
      OPC_WRITE_GROUP: begin
        if (32'(index) >= GROUP_COUNT) return ST_BAD_INDEX;
        if (group.valid && (group.size == '0 || 32'(group.size) > REGION_MAX ||
                            32'(group.base) + 32'(group.size) > BUCKET_COUNT)) begin
          return ST_BAD_RANGE;
        end
        return ST_OK;
      end
      OPC_WRITE_BUCKET, OPC_WRITE_BUCKET_IF_IDLE: begin
        return (32'(index) >= BUCKET_COUNT) ? ST_BAD_INDEX : ST_OK;
      end
      OPC_READ_ACTIVITY: return (32'(index) >= ROW_COUNT) ? ST_BAD_INDEX : ST_OK;
      OPC_SET_HASH:      return ST_OK;
      default:           return ST_BAD_OPCODE;
    endcase
  endfunction

  // ACTIVE replaces OK only for a conditional bucket write
  function automatic logic code_matches(status_code_e code, logic [OPCODE_W-1:0] opcode,
                                        logic [CMD_INDEX_W-1:0] index, staged_group_t group);
    status_code_e expected;
    expected = expected_code(opcode, index, group);
    return code == expected || (code == ST_ACTIVE && expected == ST_OK &&
                                opcode == OPC_WRITE_BUCKET_IF_IDLE);
  endfunction

  serial_t                         done_serial_q;
  serial_t                         pop_serial_q;
  logic                            watch_seen_q;
  logic          [   OPCODE_W-1:0] watch_opcode_q;
  logic          [CMD_INDEX_W-1:0] watch_index_q;
  staged_group_t                   watch_group_q;
  serial_t                         pending;
  serial_t                         unpopped;
  logic                            watch_head;

  assign pending    = push_serial_q - done_serial_q;
  assign unpopped   = push_serial_q - pop_serial_q;
  assign watch_head = status_valid_o && watch_seen_q && pop_serial_q[WATCH_W-1:0] == watch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_serial_q <= '0;
      done_serial_q <= '0;
      pop_serial_q  <= '0;
      watch_seen_q  <= 1'b0;
    end else begin
      if (cmd_push) begin
        push_serial_q <= push_serial_q + serial_t'(1);
      end
      if (status_push) begin
        done_serial_q <= done_serial_q + serial_t'(1);
      end
      if (status_pop) begin
        pop_serial_q <= pop_serial_q + serial_t'(1);
      end
      if (cmd_push && push_serial_q[WATCH_W-1:0] == watch_i) begin
        watch_seen_q <= 1'b1;
      end else if (status_pop && pop_serial_q[WATCH_W-1:0] == watch_i) begin
        watch_seen_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_push && push_serial_q[WATCH_W-1:0] == watch_i) begin
      watch_opcode_q <= cmd.opcode;
      watch_index_q  <= cmd.index;
      watch_group_q  <= cmd.group;
    end
  end

  // --------------------------------------------------------------------------
  // Issue and completion timing
  // --------------------------------------------------------------------------
  // An offered bubble waits at most UPDATE_WAIT_MAX cycles, because the
  // oldest command is then forced
  serial_t                    issue_serial_q;
  logic    [STATUS_DELAY-1:0] issue_line_q;
  logic    [      WAIT_W-1:0] offer_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_serial_q <= '0;
      issue_line_q   <= '0;
      offer_wait_q   <= '0;
    end else begin
      if (issue_ready) begin
        issue_serial_q <= issue_serial_q + serial_t'(1);
      end
      issue_line_q <= {issue_line_q[STATUS_DELAY-2:0], issue_ready};
      if (issue_valid && !issue_ready) begin
        offer_wait_q <= (offer_wait_q == '1) ? offer_wait_q : offer_wait_q + 1'b1;
      end else begin
        offer_wait_q <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  // Commands are held in push order by the command FIFO, then by the list of
  // commands in flight, then by the status FIFO. Each holds its serial
  // numbers from its read pointer on, and the watched command keeps its
  // fields wherever it is. Every command bubble in the pipeline is one of
  // the issued list, in issue order.
  localparam int unsigned TRACK_W = $bits(status_t) - PAYLOAD_W;

  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [OPCODE_W-1:0]    opcode;
    status_code_e           code;
    logic [CMD_INDEX_W-1:0] index;
  } track_t;

  serial_t queued;
  serial_t in_flight;
  serial_t in_status;
  serial_t in_line;
  logic    counts_hold;
  logic    commands_hold;
  logic    tracks_hold;
  logic    statuses_hold;
  logic    wait_holds;
  logic    slots_hold;

  assign queued    = push_serial_q - issue_serial_q;
  assign in_flight = issue_serial_q - done_serial_q;
  assign in_status = done_serial_q - pop_serial_q;

  always_comb begin
    in_line = '0;
    for (int stage = 0; stage < STATUS_DELAY; stage++) begin
      in_line += serial_t'(issue_line_q[stage]);
    end
  end

  function automatic logic watched_fields(serial_t serial, logic [OPCODE_W-1:0] opcode,
                                          logic [CMD_INDEX_W-1:0] index);
    return serial[WATCH_W-1:0] != watch_i || (watch_seen_q && opcode == watch_opcode_q &&
                                 index == watch_index_q);
  endfunction

  function automatic logic command_bubble(slot_t slot);
    return slot.valid && slot.bubble && slot.op != OP_SWEEP;
  endfunction

  // Operation of the bubble of a tracked command
  function automatic bubble_op_e bubble_of(track_t track);
    if (track.code != ST_OK) begin
      return OP_NONE;
    end
    case (track.opcode)
      OPC_WRITE_GROUP:          return OP_WRITE_GROUP;
      OPC_WRITE_BUCKET:         return OP_WRITE_BUCKET;
      OPC_WRITE_BUCKET_IF_IDLE: return OP_WRITE_IF_IDLE;
      OPC_READ_ACTIVITY:        return OP_READ_ACTIVITY;
      OPC_SET_HASH:             return OP_SET_HASH;
      default:                  return OP_NONE;
    endcase
  endfunction

  slot_t [STATUS_DELAY-1:0] stage_slot;

  assign stage_slot = {
    r_slot,
    u_bucket.b_slot_q,
    u_bucket.a1_slot_q,
    y_slot,
    u_group.x_slot_q,
    u_group.s_slot_q,
    i_slot
  };

  always_comb begin
    command_t command;
    track_t   track;
    status_t  entry;
    serial_t  serial;

    counts_hold = 32'(queued) <= CMD_FIFO_DEPTH &&
        32'(in_flight) + 32'(in_status) <= STATUS_FIFO_DEPTH &&
        32'(u_update.u_cmd_queue.u_cmd_fifo.level_q) == 32'(queued) &&
        32'(u_update.u_cmd_queue.u_track_fifo.level_q) == 32'(in_flight) &&
        32'(status_level) == 32'(in_status) && in_flight == in_line &&
        u_update.u_cmd_queue.u_cmd_fifo.rd_ptr_q == issue_serial_q[1:0] &&
        u_update.u_cmd_queue.u_cmd_fifo.wr_ptr_q == push_serial_q[1:0] &&
        u_update.u_cmd_queue.u_track_fifo.rd_ptr_q == done_serial_q[3:0] &&
        u_update.u_cmd_queue.u_track_fifo.wr_ptr_q == issue_serial_q[3:0] &&
        u_status_fifo.u_fifo.rd_ptr_q == pop_serial_q[3:0] &&
        u_status_fifo.u_fifo.wr_ptr_q == done_serial_q[3:0] &&
        watch_seen_q == (32'(WATCH_W'(watch_i - pop_serial_q[WATCH_W-1:0])) < 32'(unpopped));

    commands_hold = 1'b1;
    for (int unsigned ahead = 0; ahead < CMD_FIFO_DEPTH; ahead++) begin
      serial  = issue_serial_q + serial_t'(ahead);
      command = u_update.u_cmd_queue.u_cmd_fifo.storage_q[serial[1:0]];
      if (serial_t'(ahead) < queued) begin
        commands_hold &= command.seq == serial &&
            watched_fields(serial, command.opcode, command.index) &&
            (serial[WATCH_W-1:0] != watch_i || command.group == watch_group_q);
      end
    end

    tracks_hold = 1'b1;
    for (int unsigned ahead = 0; ahead < STATUS_FIFO_DEPTH; ahead++) begin
      serial = done_serial_q + serial_t'(ahead);
      track  = u_update.u_cmd_queue.u_track_fifo.storage_q[serial[3:0]];
      if (serial_t'(ahead) < in_flight) begin
        tracks_hold &= track.seq == serial && watched_fields(serial, track.opcode, track.index) &&
            (serial[WATCH_W-1:0] != watch_i ||
             track.code == expected_code(track.opcode, track.index, watch_group_q));
      end
    end

    statuses_hold = 1'b1;
    for (int unsigned ahead = 0; ahead < STATUS_FIFO_DEPTH; ahead++) begin
      serial = pop_serial_q + serial_t'(ahead);
      entry  = u_status_fifo.u_fifo.storage_q[serial[3:0]];
      if (serial_t'(ahead) < in_status) begin
        statuses_hold &= entry.seq == serial && watched_fields(serial, entry.opcode, entry.index) &&
            (serial[WATCH_W-1:0] != watch_i ||
             code_matches(entry.code, entry.opcode, entry.index, watch_group_q));
      end
    end

    // The head has waited at least as long as it has been offered
    wait_holds = queued == '0 || u_update.u_cmd_queue.age_q[0] >= offer_wait_q;

    // Command bubbles in the pipeline are the ones issued, and none is issued
    // before the sweep ends
    slots_hold = (issue_line_q == '0 || u_intake.ready_q) &&
        (!u_bucket.a1_if_idle_q || u_bucket.a1_slot_q.op == OP_WRITE_IF_IDLE) &&
        (!u_bucket.b_if_idle_q || u_bucket.b_slot_q.op == OP_WRITE_IF_IDLE) &&
        (!u_bucket.r_active_q || r_slot.op == OP_WRITE_IF_IDLE);
    serial = done_serial_q;
    for (int stage = STATUS_DELAY - 1; stage >= 0; stage--) begin
      slots_hold &= command_bubble(stage_slot[stage]) == issue_line_q[stage];
      if (issue_line_q[stage]) begin
        track = u_update.u_cmd_queue.u_track_fifo.storage_q[serial[3:0]];
        slots_hold &= stage_slot[stage].op == bubble_of(track);
        serial += serial_t'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  logic order_correct;
  logic fields_correct;
  logic room_correct;

  assign order_correct = !status_valid_o || (unpopped != '0 && status_head.seq == pop_serial_q);
  assign fields_correct = !watch_head || (status_head.opcode == watch_opcode_q &&
                                          status_head.index == watch_index_q &&
                                          code_matches(
      status_head.code, watch_opcode_q, watch_index_q, watch_group_q
  ));
  assign room_correct = 32'(in_flight) <= 32'(status_free) && (!status_push || status_free != '0);

  // Reachability
  logic status_full;
  logic rejected;
  logic forced;

  assign status_full = status_level == STATUS_LEVEL_W'(STATUS_FIFO_DEPTH) &&
      cmd_level == CMD_LEVEL_W'(CMD_FIFO_DEPTH);
  assign rejected = watch_head && status_head.code inside {ST_BAD_INDEX, ST_BAD_RANGE,
                                                           ST_BAD_OPCODE};
  assign forced = issue_force && req_valid_i;

`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  logic [4:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);
  watch_stable_m :
  assume property (@(posedge clk_i) initial_q || !rst_ni || watch_i == watch_q);
  wait_range_m :
  assume property (@(posedge clk_i) update_wait_i >= WAIT_W'(UPDATE_WAIT_MIN) &&
                   update_wait_i <= WAIT_W'(UPDATE_WAIT_MAX));

  // One status per command, in push order, never into a full FIFO
  order_f :
  assert property (@(posedge clk_i) !rst_ni || order_correct);
  owed_f :
  assert property (@(posedge clk_i) !rst_ni || !status_push || pending != '0);
  room_f :
  assert property (@(posedge clk_i) !rst_ni || room_correct);
  fields_f :
  assert property (@(posedge clk_i) !rst_ni || fields_correct);
  delay_f :
  assert property (@(posedge clk_i) !rst_ni || status_push == issue_line_q[STATUS_DELAY-1]);
  issue_wait_f :
  assert property (@(posedge clk_i) !rst_ni || offer_wait_q <= WAIT_W'(UPDATE_WAIT_MAX));

  counts_hold_f :
  assert property (@(posedge clk_i) !rst_ni || counts_hold);
  commands_hold_f :
  assert property (@(posedge clk_i) !rst_ni || commands_hold);
  tracks_hold_f :
  assert property (@(posedge clk_i) !rst_ni || tracks_hold);
  statuses_hold_f :
  assert property (@(posedge clk_i) !rst_ni || statuses_hold);
  wait_holds_f :
  assert property (@(posedge clk_i) !rst_ni || wait_holds);
  slots_hold_f :
  assert property (@(posedge clk_i) !rst_ni || slots_hold);

  status_full_c :
  cover property (@(posedge clk_i) rst_ni && status_full);
  rejected_c :
  cover property (@(posedge clk_i) rst_ni && rejected);
  forced_c :
  cover property (@(posedge clk_i) rst_ni && forced);
`else
  wait_range_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      update_wait_i >= WAIT_W'(UPDATE_WAIT_MIN) && update_wait_i <= WAIT_W'(UPDATE_WAIT_MAX));

  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_correct)
  else $error("%m: status out of command order");
  owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_push |-> pending != '0)
  else $error("%m: status pushed for no command");
  room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_correct)
  else $error("%m: %0d commands in flight, %0d free status places", in_flight, status_free);
  fields_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fields_correct)
  else $error("%m: status fields differ from the command");
  delay_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_push == issue_line_q[STATUS_DELAY-1])
  else $error("%m: status not pushed %0d cycles after its bubble", STATUS_DELAY);
  issue_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_wait_q <= WAIT_W'(UPDATE_WAIT_MAX))
  else $error("%m: bubble offered for %0d cycles", offer_wait_q);

  counts_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counts_hold)
  else $error("%m: FIFO levels or pointers differ from the command counts");
  commands_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commands_hold)
  else $error("%m: command FIFO differs from the commands pushed");
  tracks_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracks_hold)
  else $error("%m: list in flight differs from the commands issued");
  statuses_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) statuses_hold)
  else $error("%m: status FIFO differs from the commands done");
  wait_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_holds)
  else $error("%m: head age below its offer time");
  slots_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_hold)
  else $error("%m: command bubbles in the pipeline differ from the ones issued");

  status_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_full);
  rejected_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rejected);
  forced_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forced);
`endif

endmodule
