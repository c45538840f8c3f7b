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
  localparam logic [WAIT_W-1:0] AGE_MAX = '1;

  // ==========================================================================
  // Command FIFO
  // ==========================================================================
  logic                       cmd_push;
  logic                       cmd_valid;
  logic                       cmd_pop;
  command_t                   cmd_head;
  logic     [CMD_LEVEL_W-1:0] cmd_level;

  assign cmd_push = cmd_push_valid_i && cmd_push_ready_o;

  aks_fifo #(
      .WIDTH($bits(command_t)),
      .DEPTH(CMD_FIFO_DEPTH)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cmd_push_valid_i),
      .push_ready_o(cmd_push_ready_o),
      .push_data_i (cmd_push_i),
      .pop_valid_o (cmd_valid),
      .pop_ready_i (cmd_pop),
      .pop_data_o  (cmd_head),
      .level_o     (cmd_level)
  );

  assign cmd_level_o = cmd_level;

  // ==========================================================================
  // Age of each waiting command
  // ==========================================================================
  // Ages are kept in FIFO order from the head and shift down on a pop. A new
  // command reads age 0 in the cycle after its push.
  logic [CMD_FIFO_DEPTH-1:0][WAIT_W-1:0] age_q;
  logic [CMD_FIFO_DEPTH-1:0][WAIT_W-1:0] age_d;
  logic [CMD_FIFO_DEPTH-1:0][WAIT_W-1:0] age_shifted;
  logic [   CMD_LEVEL_W-1:0]             level_after_pop;

  assign level_after_pop = cmd_level - CMD_LEVEL_W'(cmd_pop);
  assign age_shifted     = cmd_pop ? (age_q >> WAIT_W) : age_q;

  always_comb begin
    for (int i = 0; i < CMD_FIFO_DEPTH; i++) begin
      if (CMD_LEVEL_W'(i) >= level_after_pop) begin
        age_d[i] = '0;
      end else if (age_shifted[i] == AGE_MAX) begin
        age_d[i] = AGE_MAX;
      end else begin
        age_d[i] = age_shifted[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      age_q <= age_d;
    end
  end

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

  // ==========================================================================
  // Issue and forcing
  // ==========================================================================
  logic                      track_push_ready;
  logic                      track_valid;
  logic [STATUS_LEVEL_W-1:0] in_flight;
  logic                      status_credit;
  logic                      issuable;
  logic                      head_expired;
  logic                      force_hold_q;

  assign status_credit = (status_free_i > in_flight);
  assign issuable      = cmd_valid && counters_ready_i && status_credit;
  assign head_expired  = (age_q[0] >= update_wait_i);

  assign issue_valid_o = issuable;
  assign issue_force_o = issuable && (force_hold_q || head_expired);
  assign cmd_pop       = issue_valid_o && issue_ready_i;

  // Once forced, every command that stays issuable follows back to back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_hold_q <= 1'b0;
    end else begin
      force_hold_q <= issue_force_o;
    end
  end

  // ==========================================================================
  // Commands in flight
  // ==========================================================================
  logic [TRACK_W-1:0] issued_status;
  logic [TRACK_W-1:0] track_head;

  // Status fields ahead of the payload, in the order of status_t
  assign issued_status = {cmd_head.seq, cmd_head.opcode, head_code, cmd_head.index};

  aks_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(STATUS_FIFO_DEPTH)
  ) u_track_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cmd_pop),
      .push_ready_o(track_push_ready),
      .push_data_i (issued_status),
      .pop_valid_o (track_valid),
      .pop_ready_i (done_valid_i),
      .pop_data_o  (track_head),
      .level_o     (in_flight)
  );

  // ==========================================================================
  // Completion
  // ==========================================================================
  assign status_valid_o = done_valid_i;
  assign status_o       = {track_head, done_payload_i};

  assign idle_o         = (cmd_level == '0) && (in_flight == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(entry_count_a, ENTRY_COUNT >= ENTRY_MIN && ENTRY_COUNT <= ENTRY_MAX)
  `AKS_ASSERT_STATIC(track_width_a, TRACK_W == SEQ_W + OPCODE_W + $bits(status_code_e)
                     + CMD_INDEX_W)
  `AKS_ASSERT_STATIC(wait_fits_a, UPDATE_WAIT_MAX <= 2 ** WAIT_W - 1)

  // Command FIFO
  `AKS_ASSERT_NEVER(cmd_overflow_a, cmd_push_valid_i && !cmd_push_ready_o)
  `AKS_ASSERT_NEVER(bubble_unoffered_a, issue_ready_i && !issue_valid_o)
  `AKS_ASSERT(push_level_a, cmd_push && !cmd_pop |=> cmd_level == $past(cmd_level) + 1'b1)

  // Issue handshake and forcing
  `AKS_ASSERT_HANDSHAKE(issue_hold_a, issue_valid_o, issue_ready_i, issue_bubble_o)
  `AKS_ASSERT(bubble_index_a, issue_valid_o |-> 32'(issue_bubble_o.index) < ENTRY_COUNT)
  `AKS_ASSERT(force_issuable_a, issue_force_o |-> issue_valid_o)
  `AKS_ASSERT(force_taken_a, issue_force_o |-> issue_ready_i)
  `AKS_ASSERT(wait_range_a,
              32'(update_wait_i) >= UPDATE_WAIT_MIN && 32'(update_wait_i) <= UPDATE_WAIT_MAX)

  // Commands in flight never exceed the free status places
  `AKS_ASSERT(in_flight_bound_a, in_flight <= status_free_i)
  `AKS_ASSERT_NEVER(track_overflow_a, cmd_pop && !track_push_ready)
  `AKS_ASSERT_NEVER(done_unissued_a, done_valid_i && !track_valid)

  // Outputs
  `AKS_ASSERT_KNOWN(control_known_a, {cmd_push_ready_o, issue_valid_o, issue_force_o,
                                      status_valid_o, idle_o, cmd_level_o})
  `AKS_ASSERT(bubble_known_a, issue_valid_o |-> !$isunknown(issue_bubble_o))
  `AKS_ASSERT(status_known_a, status_valid_o |-> !$isunknown(status_o))
  `AKS_ASSERT_KNOWN(inputs_known_a, {cmd_push_valid_i, issue_ready_i, done_valid_i,
                                     counters_ready_i, status_free_i})

endmodule
