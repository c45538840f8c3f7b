// ============================================================================
// aks_acl_update.sv
// Command FIFO, validation, bubble issue and completion
// ============================================================================

`include "aks_assert.svh"

module aks_acl_update
  import aks_acl_pkg::*;
#(
    parameter  int unsigned ENTRY_COUNT    = 512,
    localparam int unsigned CMD_LEVEL_W    = $clog2(CMD_FIFO_DEPTH + 1),
    localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_FIFO_DEPTH + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Command push from the control port
    input  logic                           cmd_push_valid_i,
    input  command_t                       cmd_push_i,
    output logic                           cmd_push_ready_o,
    output logic      [   CMD_LEVEL_W-1:0] cmd_level_o,
    input  logic      [        WAIT_W-1:0] update_wait_i,
    input  logic                           counters_ready_i,
    // Bubble issue toward the intake
    output logic                           issue_valid_o,
    output logic                           issue_force_o,
    output bubble_t                        issue_bubble_o,
    input  logic                           issue_ready_i,
    // Completion at the end of the counter stages
    input  logic                           done_valid_i,
    input  counters_t                      done_payload_i,
    // Status FIFO
    input  logic      [STATUS_LEVEL_W-1:0] status_free_i,
    output logic                           status_valid_o,
    output status_t                        status_o,
    output logic                           idle_o
);

  // An issued command is tracked by its status without the payload, which
  // arrives only at completion
  localparam int unsigned TRACK_W = $bits(status_t) - PAYLOAD_W;

  // ==========================================================================
  // Command queue
  // ==========================================================================
  command_t               cmd_head;
  logic     [TRACK_W-1:0] issued_status;
  logic     [TRACK_W-1:0] track_head;

  aks_cmd_queue #(
      .CMD_W       ($bits(command_t)),
      .TRACK_W     (TRACK_W),
      .CMD_DEPTH   (CMD_FIFO_DEPTH),
      .STATUS_DEPTH(STATUS_FIFO_DEPTH),
      .WAIT_W      (WAIT_W),
      .WAIT_MIN    (UPDATE_WAIT_MIN),
      .WAIT_MAX    (UPDATE_WAIT_MAX)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (cmd_push_valid_i),
      .push_data_i  (cmd_push_i),
      .push_ready_o (cmd_push_ready_o),
      .level_o      (cmd_level_o),
      .update_wait_i(update_wait_i),
      .hold_i       (!counters_ready_i),
      .head_o       (cmd_head),
      .head_track_i (issued_status),
      .status_free_i(status_free_i),
      .issue_valid_o(issue_valid_o),
      .issue_force_o(issue_force_o),
      .issue_ready_i(issue_ready_i),
      .done_valid_i (done_valid_i),
      .done_track_o (track_head),
      .idle_o       (idle_o)
  );

  // ==========================================================================
  // Validation at the head
  // ==========================================================================
  bubble_op_e   head_op;
  logic         opcode_known;
  logic         index_in_range;
  logic         entry_in_range;
  logic         checker_in_range;
  status_code_e head_code;
  logic         head_accepted;
  logic         index_used;

  assign entry_in_range   = (cmd_head.index < CMD_INDEX_W'(ENTRY_COUNT));
  assign checker_in_range = (cmd_head.index < CMD_INDEX_W'(RANGE_COUNT));

  always_comb begin
    head_op        = OP_NONE;
    opcode_known   = 1'b1;
    index_in_range = 1'b1;
    unique case (cmd_head.opcode)
      OPC_WRITE_ENTRY: begin
        head_op        = OP_WRITE_ENTRY;
        index_in_range = entry_in_range;
      end
      OPC_CLEAR_ENTRY: begin
        head_op        = OP_CLEAR_ENTRY;
        index_in_range = entry_in_range;
      end
      OPC_READ_COUNTERS: begin
        head_op        = OP_READ_COUNTERS;
        index_in_range = entry_in_range;
      end
      OPC_WRITE_RANGE: begin
        head_op        = OP_WRITE_RANGE;
        index_in_range = checker_in_range;
      end
      OPC_SET_DEFAULT: begin
        head_op = OP_SET_DEFAULT;
      end
      default: begin
        opcode_known = 1'b0;
      end
    endcase

    if (!opcode_known) begin
      head_code = ST_BAD_OPCODE;
    end else if (!index_in_range) begin
      head_code = ST_BAD_INDEX;
    end else begin
      head_code = ST_OK;
    end
  end

  assign head_accepted = (head_code == ST_OK);

  // A rejected command still takes a slot, as OP_NONE. The index is zeroed
  // where the op uses none, so every bubble's index is a legal entry.
  assign index_used = head_accepted && (head_op != OP_SET_DEFAULT);

  always_comb begin
    issue_bubble_o = '{
        op: head_accepted ? head_op : OP_NONE,
        clear: head_accepted && (head_op == OP_READ_COUNTERS) && cmd_head.clear,
        index: index_used ? ENTRY_INDEX_W'(cmd_head.index) : '0,
        value: cmd_head.value,
        mask: cmd_head.mask,
        rule_priority: cmd_head.rule_priority,
        action: cmd_head.action,
        range: cmd_head.range
    };
  end

  // Status fields ahead of the payload, in the order of status_t
  assign issued_status  = {cmd_head.seq, cmd_head.opcode, head_code, cmd_head.index};

  // ==========================================================================
  // Completion
  // ==========================================================================
  assign status_valid_o = done_valid_i;
  assign status_o       = {track_head, done_payload_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(entry_count_a, ENTRY_COUNT >= ENTRY_MIN && ENTRY_COUNT <= ENTRY_MAX)
  `AKS_ASSERT_STATIC(track_width_a, TRACK_W == SEQ_W + OPCODE_W + $bits(status_code_e)
                     + CMD_INDEX_W)

  `AKS_ASSERT(bubble_index_a, issue_valid_o |-> 32'(issue_bubble_o.index) < ENTRY_COUNT)
  `AKS_ASSERT(bubble_known_a, issue_valid_o |-> !$isunknown(issue_bubble_o))
  `AKS_ASSERT(status_known_a, status_valid_o |-> !$isunknown(status_o))
  `AKS_ASSERT_KNOWN(counters_ready_known_a, counters_ready_i)

endmodule
