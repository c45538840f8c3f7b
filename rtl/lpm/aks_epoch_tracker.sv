// ============================================================================
// aks_epoch_tracker.sv
// Quarantine FIFO and default-route markers
// ============================================================================

`include "aks_assert.svh"

module aks_epoch_tracker
  import aks_lpm_pkg::*;
#(
    parameter int unsigned STREAM_COUNT     = 1,
    parameter int unsigned DEPTH            = 64,
    parameter int unsigned EPOCH_W          = EPOCH_SEQ_W,
    parameter int unsigned SLOTS_PER_STREAM = SLOT_COUNT
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Reservation, release and push from the range-write engine
    input  logic                                  rsv_valid_i,
    output logic                                  rsv_ready_o,
    input  logic                                  rsv_release_i,
    input  logic                                  push_valid_i,
    input  logic                                  push_marker_i,
    input  logic [      GROUP_W-1:0]              push_group_i,
    output logic                                  marker_done_o,
    // Sequence numbers of the streams
    input  logic [ STREAM_COUNT-1:0][EPOCH_W-1:0] alloc_seq_i,
    input  logic [ STREAM_COUNT-1:0][EPOCH_W-1:0] retire_seq_i,
    // Return to the allocator
    output logic                                  free_valid_o,
    output logic [      GROUP_W-1:0]              free_group_o,
    input  logic                                  free_ready_i,
    // Status
    output logic [GROUP_COUNT_W-1:0]              quarantined_o
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // A stream passes an entry once retirement is at most half the sequence
  // space past the stored value. Retirement is never more than SLOTS_PER_STREAM
  // behind an entry, nor more than about two steps per entry ahead of it.
  localparam int unsigned SEQ_HALF = 2 ** (EPOCH_W - 1);
  localparam int unsigned AHEAD_LIMIT = 2 * DEPTH + 8;

  typedef logic [EPOCH_W-1:0] seq_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // Storage
  logic   [        DEPTH-1:0]                   marker_q;
  logic   [        DEPTH-1:0][     GROUP_W-1:0] group_q;
  seq_t   [        DEPTH-1:0][STREAM_COUNT-1:0] seq_q;

  // FIFO pointers and counts
  ptr_t                                         write_ptr_q;
  ptr_t                                         head_ptr_q;
  count_t                                       filled_q;
  count_t                                       reserved_q;
  count_t                                       filled_d;
  count_t                                       reserved_d;
  logic                                         rsv_ready_q;

  // Stream pointers and their compare stage
  ptr_t   [ STREAM_COUNT-1:0]                   stream_ptr_q;
  ptr_t   [ STREAM_COUNT-1:0]                   stream_ptr_d;
  count_t [ STREAM_COUNT-1:0]                   passed_q;
  count_t [ STREAM_COUNT-1:0]                   passed_d;
  logic   [ STREAM_COUNT-1:0]                   loaded_q;
  logic   [ STREAM_COUNT-1:0]                   loaded_d;
  seq_t   [ STREAM_COUNT-1:0]                   loaded_seq_q;
  seq_t   [ STREAM_COUNT-1:0]                   loaded_seq_d;
  seq_t   [ STREAM_COUNT-1:0]                   retire_q;
  logic   [ STREAM_COUNT-1:0]                   step;

  // Return of the head entry
  logic                                         free_valid_q;
  logic   [      GROUP_W-1:0]                   free_group_q;
  logic                                         marker_done_q;
  logic   [GROUP_COUNT_W-1:0]                   quarantined_q;
  logic   [GROUP_COUNT_W-1:0]                   quarantined_d;

  logic                                         rsv_take;
  logic                                         push_group;
  logic                                         free_take;
  logic                                         pop;

  // --------------------------------------------------------------------------
  // Reservations and push
  // --------------------------------------------------------------------------
  assign rsv_take   = rsv_valid_i && rsv_ready_q;
  assign push_group = push_valid_i && !push_marker_i;

  // Entry storage holds data only, so it is not reset
  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      marker_q[write_ptr_q] <= push_marker_i;
      group_q[write_ptr_q]  <= push_group_i;
      seq_q[write_ptr_q]    <= alloc_seq_i;
    end
  end

  always_comb begin
    reserved_d = reserved_q;
    if (rsv_take) begin
      reserved_d = reserved_d + count_t'(1);
    end
    if (rsv_release_i) begin
      reserved_d = reserved_d - count_t'(1);
    end
    if (push_valid_i) begin
      reserved_d = reserved_d - count_t'(1);
    end
  end

  always_comb begin
    filled_d = filled_q;
    if (push_valid_i && !pop) begin
      filled_d = filled_q + count_t'(1);
    end else if (pop && !push_valid_i) begin
      filled_d = filled_q - count_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      head_ptr_q  <= '0;
      filled_q    <= '0;
      reserved_q  <= '0;
      rsv_ready_q <= 1'b0;
    end else begin
      if (push_valid_i) begin
        write_ptr_q <= write_ptr_q + ptr_t'(1);
      end
      if (pop) begin
        head_ptr_q <= head_ptr_q + ptr_t'(1);
      end
      filled_q    <= filled_d;
      reserved_q  <= reserved_d;
      rsv_ready_q <= (filled_d + reserved_d) < count_t'(DEPTH);
    end
  end

  assign rsv_ready_o = rsv_ready_q;

  // --------------------------------------------------------------------------
  // Stream pointers
  // --------------------------------------------------------------------------
  // Each stream loads the entry at its pointer into a register and compares
  // it with its registered retirement count in the next cycle, so a pointer
  // moves at most one entry every two cycles.
  always_comb begin
    for (int s = 0; s < STREAM_COUNT; s++) begin
      step[s]         = loaded_q[s] && !(seq_t'(retire_q[s] - loaded_seq_q[s]) >= seq_t'(SEQ_HALF));
      stream_ptr_d[s] = stream_ptr_q[s];
      passed_d[s]     = passed_q[s];
      loaded_d[s]     = loaded_q[s];
      loaded_seq_d[s] = loaded_seq_q[s];

      // Compare
      if (step[s]) begin
        stream_ptr_d[s] = stream_ptr_q[s] + ptr_t'(1);
        passed_d[s]     = passed_q[s] + count_t'(1);
        loaded_d[s]     = 1'b0;
      end

      // Load
      if (!loaded_q[s] && (passed_q[s] < filled_q)) begin
        loaded_d[s]     = 1'b1;
        loaded_seq_d[s] = seq_q[stream_ptr_q[s]][s];
      end

      // The head leaves behind every pointer
      if (pop) begin
        passed_d[s] = passed_d[s] - count_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_ptr_q <= '0;
      passed_q     <= '0;
      loaded_q     <= '0;
      loaded_seq_q <= '0;
      retire_q     <= '0;
    end else begin
      stream_ptr_q <= stream_ptr_d;
      passed_q     <= passed_d;
      loaded_q     <= loaded_d;
      loaded_seq_q <= loaded_seq_d;
      retire_q     <= retire_seq_i;
    end
  end

  // --------------------------------------------------------------------------
  // Head return
  // --------------------------------------------------------------------------
  logic head_passed;
  logic head_marker;

  always_comb begin
    head_passed = (filled_q != '0);
    for (int s = 0; s < STREAM_COUNT; s++) begin
      if (passed_q[s] == '0) begin
        head_passed = 1'b0;
      end
    end
  end

  // A group leaves only into an empty return register
  assign head_marker = marker_q[head_ptr_q];
  assign pop         = head_passed && (head_marker || !free_valid_q);
  assign free_take   = free_valid_q && free_ready_i;

  always_comb begin
    quarantined_d = quarantined_q;
    if (push_group && !free_take) begin
      quarantined_d = quarantined_q + GROUP_COUNT_W'(1);
    end else if (free_take && !push_group) begin
      quarantined_d = quarantined_q - GROUP_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q  <= 1'b0;
      free_group_q  <= '0;
      marker_done_q <= 1'b0;
      quarantined_q <= '0;
    end else begin
      if (pop && !head_marker) begin
        free_valid_q <= 1'b1;
        free_group_q <= group_q[head_ptr_q];
      end else if (free_take) begin
        free_valid_q <= 1'b0;
      end
      marker_done_q <= pop && head_marker;
      quarantined_q <= quarantined_d;
    end
  end

  assign free_valid_o  = free_valid_q;
  assign free_group_o  = free_group_q;
  assign marker_done_o = marker_done_q;
  assign quarantined_o = quarantined_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef AKS_ASSERT_OFF
  seq_t [STREAM_COUNT-1:0] last_push_seq_q;
  logic                    pushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_push_seq_q <= '0;
      pushed_q        <= 1'b0;
    end else if (push_valid_i) begin
      last_push_seq_q <= alloc_seq_i;
      pushed_q        <= 1'b1;
    end
  end

  for (genvar s = 0; s < STREAM_COUNT; s++) begin : gen_stream_checks
    // While the stream has not passed the newest entry, a push stores a
    // value at most one slot ring plus the step lag after it
    `AKS_ASSERT(seq_in_order_a,
                push_valid_i && pushed_q && (passed_q[s] < filled_q) |->
                seq_t'(alloc_seq_i[s] - last_push_seq_q[s]) <= seq_t'(SLOTS_PER_STREAM + AHEAD_LIMIT))
    // The modular compare is exact only inside these bounds
    `AKS_ASSERT(compare_in_range_a,
                loaded_q[s] |->
                (seq_t'(retire_q[s] - loaded_seq_q[s]) <= seq_t'(AHEAD_LIMIT)) ||
                (seq_t'(loaded_seq_q[s] - retire_q[s]) <= seq_t'(SLOTS_PER_STREAM)))
    `AKS_ASSERT(pointer_behind_tail_a, passed_q[s] <= filled_q)
    `AKS_ASSERT(pointer_matches_count_a,
                stream_ptr_q[s] == ptr_t'(head_ptr_q + ptr_t'(passed_q[s])))
  end

  `AKS_ASSERT_STATIC(depth_power_of_two_a, DEPTH == 2 ** PTR_W)
  `AKS_ASSERT_STATIC(storage_in_flops_a, DEPTH * (1 + GROUP_W + STREAM_COUNT * EPOCH_W) <= 4096)
  // The compare reads a distance below SEQ_HALF as passed, so both bounds
  // must fit in half the sequence space
  `AKS_ASSERT_STATIC(ahead_limit_a, AHEAD_LIMIT < SEQ_HALF && SLOTS_PER_STREAM <= SEQ_HALF)

  // Counts
  `AKS_ASSERT(entries_fit_a, filled_q + reserved_q <= count_t'(DEPTH))
  `AKS_ASSERT_NEVER(push_without_reservation_a, push_valid_i && (reserved_q == '0))
  `AKS_ASSERT_NEVER(release_without_reservation_a,
                    rsv_release_i && (reserved_q - count_t'(push_valid_i) == '0))
  `AKS_ASSERT(quarantined_bound_a,
              quarantined_q <= GROUP_COUNT_W'(filled_q) + GROUP_COUNT_W'(free_valid_q))

  // Handshakes
  `AKS_ASSERT_HANDSHAKE(free_handshake_a, free_valid_o, free_ready_i, free_group_o)
  `AKS_ASSERT(rsv_held_a, rsv_valid_i && !rsv_ready_o |=> rsv_valid_i)

  // FIFO order: each entry carries its push number, and entries leave in
  // that order without any being overwritten
  logic [DEPTH-1:0][15:0] serial_q;
  logic [     15:0]       push_serial_q;
  logic [     15:0]       pop_serial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_serial_q <= '0;
      pop_serial_q  <= '0;
    end else begin
      if (push_valid_i) begin
        push_serial_q <= push_serial_q + 16'd1;
      end
      if (pop) begin
        pop_serial_q <= pop_serial_q + 16'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      serial_q[write_ptr_q] <= push_serial_q;
    end
  end

  `AKS_ASSERT(pop_in_push_order_a, pop |-> serial_q[head_ptr_q] == pop_serial_q)
  `AKS_ASSERT(write_ahead_of_head_a,
              ptr_t'(write_ptr_q - head_ptr_q) == ptr_t'(filled_q) || (filled_q == count_t'(DEPTH)))

  `AKS_ASSERT_KNOWN(rsv_ready_known_a, rsv_ready_o)
  `AKS_ASSERT_KNOWN(free_valid_known_a, free_valid_o)
  `AKS_ASSERT_KNOWN(marker_done_known_a, marker_done_o)
  `AKS_ASSERT_KNOWN(quarantined_known_a, quarantined_o)
  `AKS_ASSERT(free_group_known_a, free_valid_o |-> !$isunknown(free_group_o))
`endif

endmodule
