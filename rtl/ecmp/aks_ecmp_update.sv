// ============================================================================
// aks_ecmp_update.sv
// Command queue, validation and completion status
// ============================================================================

`include "aks_assert.svh"

module aks_ecmp_update
  import aks_ecmp_pkg::*;
#(
    parameter  int unsigned GROUP_COUNT    = 1024,
    parameter  int unsigned BUCKET_COUNT   = 8192,
    localparam int unsigned CMD_LEVEL_W    = $clog2(CMD_FIFO_DEPTH + 1),
    localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_FIFO_DEPTH + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Command push from the control port
    input  logic                          cmd_push_valid_i,
    input  command_t                      cmd_push_i,
    output logic                          cmd_push_ready_o,
    output logic     [   CMD_LEVEL_W-1:0] cmd_level_o,
    input  logic     [        WAIT_W-1:0] update_wait_i,
    input  logic                          ready_i,
    // Bubble issue toward the intake
    output logic                          issue_valid_o,
    output logic                          issue_force_o,
    output bubble_t                       issue_bubble_o,
    input  logic                          issue_ready_i,
    // Completion in stage R
    input  logic                          done_valid_i,
    input  logic                          done_active_i,
    input  logic     [     PAYLOAD_W-1:0] done_payload_i,
    // Status FIFO
    input  logic     [STATUS_LEVEL_W-1:0] status_free_i,
    output logic                          status_valid_o,
    output status_t                       status_o,
    output logic                          idle_o
);

  localparam int unsigned CMD_W = $bits(command_t);
  localparam int unsigned ROW_COUNT = BUCKET_COUNT / ROW_W;
  localparam int unsigned RANGE_W = CMD_INDEX_W + 1;

  // An issued command is tracked by its status fields ahead of the payload,
  // which arrives only at completion
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [OPCODE_W-1:0]    opcode;
    status_code_e           code;
    logic [CMD_INDEX_W-1:0] index;
  } track_t;

  localparam int unsigned TRACK_W = $bits(track_t);

  // ==========================================================================
  // Command queue
  // ==========================================================================
  logic                   hold;
  logic     [  CMD_W-1:0] head_bits;
  command_t               head;
  track_t                 head_track;
  logic     [TRACK_W-1:0] done_bits;
  track_t                 done_track;

  // Commands wait while the sweep runs
  assign hold = !ready_i;

  aks_cmd_queue #(
      .CMD_W       (CMD_W),
      .TRACK_W     (TRACK_W),
      .CMD_DEPTH   (CMD_FIFO_DEPTH),
      .STATUS_DEPTH(STATUS_FIFO_DEPTH),
      .WAIT_W      (WAIT_W),
      .WAIT_MIN    (UPDATE_WAIT_MIN),
      .WAIT_MAX    (UPDATE_WAIT_MAX)
  ) u_cmd_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (cmd_push_valid_i),
      .push_data_i  (cmd_push_i),
      .push_ready_o (cmd_push_ready_o),
      .level_o      (cmd_level_o),
      .update_wait_i(update_wait_i),
      .hold_i       (hold),
      .head_o       (head_bits),
      .head_track_i (head_track),
      .status_free_i(status_free_i),
      .issue_valid_o(issue_valid_o),
      .issue_force_o(issue_force_o),
      .issue_ready_i(issue_ready_i),
      .done_valid_i (done_valid_i),
      .done_track_o (done_bits),
      .idle_o       (idle_o)
  );

  assign head       = command_t'(head_bits);
  assign done_track = track_t'(done_bits);

  // ==========================================================================
  // Validation at the head
  // ==========================================================================
  // Opcode first, then index, then range; the first broken rule gives the code
  bubble_op_e                 head_op;
  logic                       opcode_known;
  logic                       index_in_range;
  logic                       range_ok;
  logic         [RANGE_W-1:0] region_end;
  status_code_e               head_code;
  logic                       head_accepted;

  // Base and size are compared one bit wider, so no sum wraps
  assign region_end = RANGE_W'(head.group.base) + RANGE_W'(head.group.size);

  assign range_ok = !head.group.valid ||
                    ((head.group.size != '0) && (32'(head.group.size) <= REGION_MAX) &&
                     (32'(region_end) <= BUCKET_COUNT));

  always_comb begin
    head_op        = OP_NONE;
    opcode_known   = 1'b1;
    index_in_range = 1'b1;
    unique case (head.opcode)
      OPC_WRITE_GROUP: begin
        head_op        = OP_WRITE_GROUP;
        index_in_range = (32'(head.index) < GROUP_COUNT);
      end
      OPC_WRITE_BUCKET: begin
        head_op        = OP_WRITE_BUCKET;
        index_in_range = (32'(head.index) < BUCKET_COUNT);
      end
      OPC_WRITE_BUCKET_IF_IDLE: begin
        head_op        = OP_WRITE_IF_IDLE;
        index_in_range = (32'(head.index) < BUCKET_COUNT);
      end
      OPC_READ_ACTIVITY: begin
        head_op        = OP_READ_ACTIVITY;
        index_in_range = (32'(head.index) < ROW_COUNT);
      end
      OPC_SET_HASH: begin
        head_op = OP_SET_HASH;
      end
      default: begin
        opcode_known = 1'b0;
      end
    endcase

    if (!opcode_known) begin
      head_code = ST_BAD_OPCODE;
    end else if (!index_in_range) begin
      head_code = ST_BAD_INDEX;
    end else if ((head_op == OP_WRITE_GROUP) && !range_ok) begin
      head_code = ST_BAD_RANGE;
    end else begin
      head_code = ST_OK;
    end
  end

  assign head_accepted = (head_code == ST_OK);

  assign head_track    = '{seq: head.seq, opcode: head.opcode, code: head_code, index: head.index};

  // ==========================================================================
  // Bubble of the head
  // ==========================================================================
  // A rejected command travels as OP_NONE with index and data zero
  group_desc_t                   group_desc;
  logic        [ROW_INDEX_W-1:0] head_row;

  assign head_row = head.index[ROW_INDEX_W-1:0];

  always_comb begin
    group_desc = '0;
    if (head.group.valid) begin
      group_desc.valid = 1'b1;
      group_desc.base  = head.group.base[BUCKET_INDEX_W-1:0];
      group_desc.size  = head.group.size[SIZE_W-1:0];
    end
  end

  always_comb begin
    issue_bubble_o = '0;
    if (head_accepted) begin
      issue_bubble_o.op = head_op;
      unique case (head_op)
        OP_WRITE_GROUP: begin
          issue_bubble_o.index = BUCKET_INDEX_W'(head.index);
          issue_bubble_o.data  = CMD_DATA_W'(group_desc);
        end
        OP_WRITE_BUCKET, OP_WRITE_IF_IDLE: begin
          issue_bubble_o.index = BUCKET_INDEX_W'(head.index);
          issue_bubble_o.data  = CMD_DATA_W'(head.bucket);
        end
        OP_READ_ACTIVITY: begin
          issue_bubble_o.index = {head_row, ROW_BIT_W'(0)};
          issue_bubble_o.data  = head.clear ? head.clear_mask : '0;
        end
        OP_SET_HASH: begin
          issue_bubble_o.data = CMD_DATA_W'({head.field_enable, head.seed});
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================
  // A conditional write that found its bucket active turns OK into ACTIVE
  always_comb begin
    status_o = '{
        seq: done_track.seq,
        opcode: done_track.opcode,
        code: done_track.code,
        index: done_track.index,
        payload: done_payload_i
    };
    if (done_track.code == ST_OK && done_active_i) begin
      status_o.code = ST_ACTIVE;
    end
  end

  assign status_valid_o = done_valid_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(group_count_a, GROUP_COUNT >= GROUP_MIN && GROUP_COUNT <= GROUP_MAX)
  `AKS_ASSERT_STATIC(bucket_count_a, BUCKET_COUNT >= BUCKET_MIN && BUCKET_COUNT <= BUCKET_MAX)
  `AKS_ASSERT_STATIC(group_index_fits_a, GROUP_COUNT <= 2 ** BUCKET_INDEX_W)
  `AKS_ASSERT_STATIC(bucket_index_fits_a, BUCKET_COUNT <= 2 ** BUCKET_INDEX_W)
  `AKS_ASSERT_STATIC(row_index_fits_a, ROW_COUNT <= 2 ** ROW_INDEX_W)
  `AKS_ASSERT_STATIC(track_width_a, TRACK_W + PAYLOAD_W == $bits(status_t))
  `AKS_ASSERT_STATIC(wait_fits_a, UPDATE_WAIT_MAX <= 2 ** WAIT_W - 1)
  `AKS_ASSERT_STATIC(table_data_fits_a, GROUP_DESC_W <= CMD_DATA_W && BUCKET_W <= CMD_DATA_W)
  `AKS_ASSERT_STATIC(other_data_fits_a, ROW_W <= CMD_DATA_W && FIELD_COUNT + SEED_W <= CMD_DATA_W)

  // Command push
  `AKS_ASSERT_NEVER(cmd_overflow_a, cmd_push_valid_i && !cmd_push_ready_o)
  `AKS_ASSERT(push_known_a, cmd_push_valid_i |-> !$isunknown(cmd_push_i))
  `AKS_ASSERT(wait_range_a,
              32'(update_wait_i) >= UPDATE_WAIT_MIN && 32'(update_wait_i) <= UPDATE_WAIT_MAX)

  // Issue: held during the sweep, only when offered, forcing only when issuable
  `AKS_ASSERT_NEVER(issue_in_sweep_a, issue_valid_o && !ready_i)
  `AKS_ASSERT_NEVER(bubble_unoffered_a, issue_ready_i && !issue_valid_o)
  `AKS_ASSERT(force_issuable_a, issue_force_o |-> issue_valid_o)
  `AKS_ASSERT(force_taken_a, issue_force_o |-> issue_ready_i)
  `AKS_ASSERT_HANDSHAKE(issue_hold_a, issue_valid_o, issue_ready_i, issue_bubble_o)
  `AKS_ASSERT(bubble_known_a, issue_valid_o |-> !$isunknown(issue_bubble_o))
  `AKS_ASSERT(bubble_op_a, issue_valid_o |-> issue_bubble_o.op != OP_SWEEP)

  // Outputs
  `AKS_ASSERT(status_known_a, status_valid_o |-> !$isunknown(status_o))
  `AKS_ASSERT_KNOWN(control_known_a, {cmd_push_ready_o, cmd_level_o, issue_valid_o, issue_force_o,
                                      status_valid_o, idle_o})

`ifndef AKS_ASSERT_OFF
  group_desc_t issued_desc;
  logic        issued_group;
  logic        issued_bucket;
  logic        issued_empty;
  logic        done_if_idle;
  logic        done_activity;

  assign issued_desc = group_desc_t'(issue_bubble_o.data[GROUP_DESC_W-1:0]);
  assign issued_group = issue_valid_o && (issue_bubble_o.op == OP_WRITE_GROUP);
  assign issued_bucket = issue_valid_o &&
      (issue_bubble_o.op inside {OP_WRITE_BUCKET, OP_WRITE_IF_IDLE, OP_READ_ACTIVITY});
  assign issued_empty = (issue_bubble_o.index == '0) && (issue_bubble_o.data == '0);
  assign done_if_idle  = (done_track.opcode == OPC_WRITE_BUCKET_IF_IDLE) &&
      (done_track.code == ST_OK);
  assign done_activity = (done_track.opcode == OPC_READ_ACTIVITY) && (done_track.code == ST_OK);

  // Bubbles: rejected ones empty, indices and regions in range
  `AKS_ASSERT(rejected_none_a, issue_valid_o && !head_accepted |-> issue_bubble_o.op == OP_NONE)
  `AKS_ASSERT(rejected_empty_a, issue_valid_o && !head_accepted |-> issued_empty)
  `AKS_ASSERT(group_bubble_a, issued_group |-> 32'(issue_bubble_o.index) < GROUP_COUNT)
  `AKS_ASSERT(bucket_bubble_a, issued_bucket |-> 32'(issue_bubble_o.index) < BUCKET_COUNT)
  `AKS_ASSERT(region_size_a, issued_group |-> 32'(issued_desc.size) <= REGION_MAX)
  `AKS_ASSERT(region_valid_a, issued_group |-> issued_desc.valid == (issued_desc.size != '0))
  `AKS_ASSERT(invalid_empty_a, issued_group && !issued_desc.valid |-> issued_desc.base == '0)
  `AKS_ASSERT(region_end_a,
              issued_group |-> 32'(issued_desc.base) + 32'(issued_desc.size) <= BUCKET_COUNT)

  // Completion: ACTIVE only for an accepted conditional write, and a payload
  // only for an accepted activity read
  `AKS_ASSERT(active_source_a, done_valid_i && done_active_i |-> done_if_idle)
  `AKS_ASSERT(payload_source_a, done_valid_i && done_payload_i != '0 |-> done_activity)

  // One status per issued command, in issue order, never more in flight
  // than free status places
  logic [         SEQ_W-1:0] push_seq_q;
  logic [         SEQ_W-1:0] issue_seq_q;
  logic [STATUS_LEVEL_W-1:0] in_flight_q;
  logic                      issue_taken;

  assign issue_taken = issue_valid_o && issue_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_seq_q  <= '0;
      issue_seq_q <= '0;
      in_flight_q <= '0;
    end else begin
      if (cmd_push_valid_i) begin
        push_seq_q <= push_seq_q + 1'b1;
      end
      if (issue_taken) begin
        issue_seq_q <= issue_seq_q + 1'b1;
      end
      in_flight_q <= in_flight_q + STATUS_LEVEL_W'(issue_taken) - STATUS_LEVEL_W'(done_valid_i);
    end
  end

  `AKS_ASSERT(push_seq_a, cmd_push_valid_i |-> cmd_push_i.seq == push_seq_q)
  `AKS_ASSERT(issue_seq_a, issue_valid_o |-> head.seq == issue_seq_q)
  `AKS_ASSERT_NEVER(done_unissued_a, done_valid_i && in_flight_q == '0)
  `AKS_ASSERT(done_order_a, done_valid_i |-> done_track.seq == issue_seq_q - SEQ_W'(in_flight_q))
  `AKS_ASSERT(in_flight_bound_a, in_flight_q <= status_free_i)
  `AKS_ASSERT(idle_empty_a, idle_o |-> in_flight_q == '0 && cmd_level_o == '0)
`endif

endmodule
