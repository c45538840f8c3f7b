// ============================================================================
// aks_cmd_queue.sv
// Command FIFO with ages, forced issue and tracking
// ============================================================================

`include "aks_assert.svh"

module aks_cmd_queue #(
    parameter  int unsigned CMD_W          = 32,
    parameter  int unsigned TRACK_W        = 32,
    parameter  int unsigned CMD_DEPTH      = 4,
    parameter  int unsigned STATUS_DEPTH   = 16,
    parameter  int unsigned WAIT_W         = 6,
    parameter  int unsigned WAIT_MIN       = 1,
    parameter  int unsigned WAIT_MAX       = 32,
    localparam int unsigned LEVEL_W        = $clog2(CMD_DEPTH + 1),
    localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_DEPTH + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Command push
    input  logic                      push_valid_i,
    input  logic [         CMD_W-1:0] push_data_i,
    output logic                      push_ready_o,
    output logic [       LEVEL_W-1:0] level_o,
    input  logic [        WAIT_W-1:0] update_wait_i,
    input  logic                      hold_i,
    // Head and its validation by the block
    output logic [         CMD_W-1:0] head_o,
    input  logic [       TRACK_W-1:0] head_track_i,
    // Bubble issue
    input  logic [STATUS_LEVEL_W-1:0] status_free_i,
    output logic                      issue_valid_o,
    output logic                      issue_force_o,
    input  logic                      issue_ready_i,
    // Completion
    input  logic                      done_valid_i,
    output logic [       TRACK_W-1:0] done_track_o,
    output logic                      idle_o
);

  localparam logic [WAIT_W-1:0] AGE_MAX = '1;

  // ==========================================================================
  // Command FIFO
  // ==========================================================================
  logic               cmd_push;
  logic               cmd_valid;
  logic               cmd_pop;
  logic [LEVEL_W-1:0] cmd_level;

  assign cmd_push = push_valid_i && push_ready_o;

  aks_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i (push_data_i),
      .pop_valid_o (cmd_valid),
      .pop_ready_i (cmd_pop),
      .pop_data_o  (head_o),
      .level_o     (cmd_level)
  );

  assign level_o = cmd_level;

  // ==========================================================================
  // Age of each waiting command
  // ==========================================================================
  // Ages are kept in FIFO order from the head and shift down on a pop. A new
  // command reads age 0 in the cycle after its push.
  logic [CMD_DEPTH-1:0][WAIT_W-1:0] age_q;
  logic [CMD_DEPTH-1:0][WAIT_W-1:0] age_d;
  logic [CMD_DEPTH-1:0][WAIT_W-1:0] age_shifted;
  logic [  LEVEL_W-1:0]             level_after_pop;

  assign level_after_pop = cmd_level - LEVEL_W'(cmd_pop);
  assign age_shifted     = cmd_pop ? (age_q >> WAIT_W) : age_q;

  always_comb begin
    for (int i = 0; i < CMD_DEPTH; i++) begin
      if (LEVEL_W'(i) >= level_after_pop) begin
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
  // Issue, forcing and idle
  // ==========================================================================
  logic [STATUS_LEVEL_W-1:0] in_flight;
  logic                      status_credit;
  logic                      issuable;
  logic                      oldest_expired;
  logic                      force_hold_q;

  assign status_credit  = (status_free_i > in_flight);
  assign issuable       = cmd_valid && !hold_i && status_credit;
  assign oldest_expired = (age_q[0] >= update_wait_i);

  assign issue_valid_o  = issuable;
  assign issue_force_o  = issuable && (force_hold_q || oldest_expired);
  assign cmd_pop        = issue_valid_o && issue_ready_i;

  assign idle_o         = (cmd_level == '0) && (in_flight == '0);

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
  logic track_push_ready;
  logic track_valid;

  aks_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(STATUS_DEPTH)
  ) u_track_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cmd_pop),
      .push_ready_o(track_push_ready),
      .push_data_i (head_track_i),
      .pop_valid_o (track_valid),
      .pop_ready_i (done_valid_i),
      .pop_data_o  (done_track_o),
      .level_o     (in_flight)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(wait_fits_a,
                     WAIT_MIN >= 1 && WAIT_MAX >= WAIT_MIN && WAIT_MAX <= 2 ** WAIT_W - 1)

  // Command FIFO
  `AKS_ASSERT_NEVER(cmd_overflow_a, push_valid_i && !push_ready_o)
  `AKS_ASSERT(push_level_a, cmd_push && !cmd_pop |=> cmd_level == $past(cmd_level) + 1'b1)

  // Issue handshake and forcing
  `AKS_ASSERT_NEVER(bubble_unoffered_a, issue_ready_i && !issue_valid_o)
  `AKS_ASSERT_HANDSHAKE(issue_hold_a, issue_valid_o, issue_ready_i, head_o)
  `AKS_ASSERT(force_issuable_a, issue_force_o |-> issue_valid_o)
  `AKS_ASSERT(force_taken_a, issue_force_o |-> issue_ready_i)
  `AKS_ASSERT(wait_range_a, 32'(update_wait_i) >= WAIT_MIN && 32'(update_wait_i) <= WAIT_MAX)

  // Commands in flight never exceed the free status places
  `AKS_ASSERT(in_flight_bound_a, in_flight <= status_free_i)
  `AKS_ASSERT_NEVER(track_overflow_a, cmd_pop && !track_push_ready)
  `AKS_ASSERT_NEVER(done_unissued_a, done_valid_i && !track_valid)

  // Outputs and inputs
  `AKS_ASSERT_KNOWN(control_known_a, {push_ready_o, issue_valid_o, issue_force_o, idle_o, level_o})
  `AKS_ASSERT(head_known_a, issue_valid_o |-> !$isunknown({head_o, head_track_i}))
  `AKS_ASSERT(track_known_a, done_valid_i |-> !$isunknown(done_track_o))
  `AKS_ASSERT_KNOWN(inputs_known_a, {push_valid_i, issue_ready_i, done_valid_i, hold_i,
                                     status_free_i})

endmodule
