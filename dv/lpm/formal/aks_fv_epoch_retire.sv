// ============================================================================
// aks_fv_epoch_retire.sv
// Retirement proof of the epoch tracker
// ============================================================================

module aks_fv_epoch_retire
  import aks_lpm_pkg::*;
#(
    parameter int unsigned STREAM_COUNT     = 2,
    parameter int unsigned DEPTH            = 4,
    parameter int unsigned EPOCH_W          = 6,
    parameter int unsigned SLOTS_PER_STREAM = 8,
    // Most cycles that a retired head may wait with its way out open
    parameter int unsigned WAIT_LIMIT       = 3
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [     EPOCH_W-1:0] seq_base_i,
    input  logic                    rsv_valid_i,
    input  logic                    rsv_release_i,
    input  logic                    push_valid_i,
    input  logic                    push_marker_i,
    input  logic [STREAM_COUNT-1:0] alloc_step_i,
    input  logic [STREAM_COUNT-1:0] retire_step_i,
    input  logic                    free_ready_i,
    output logic                    rsv_ready_o,
    output logic                    free_valid_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned SERIAL_W = PTR_W + 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned OPEN_W = $clog2(SLOTS_PER_STREAM + 1);
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 2);

  // A stream passes one entry every two cycles while retirement moves one
  // step a cycle, so an entry it has not passed is at most AHEAD_BOUND
  // steps retired
  localparam int unsigned AHEAD_BOUND = 2 * DEPTH + 2;
  localparam int unsigned AHEAD_W = $clog2(AHEAD_BOUND + 2);

  typedef logic [EPOCH_W-1:0] seq_t;
  typedef logic [SERIAL_W-1:0] serial_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [OPEN_W-1:0] open_t;
  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [AHEAD_W-1:0] ahead_t;

  // --------------------------------------------------------------------------
  // Stream counters
  // --------------------------------------------------------------------------
  // The counters the tracker sees start from any value and wrap freely.
  // open_q holds the true distance from retirement to allocation, which never
  // wraps, and is the reference for the tracker's modular compare.
  seq_t  [STREAM_COUNT-1:0] alloc_seq_q;
  seq_t  [STREAM_COUNT-1:0] retire_seq_q;
  open_t [STREAM_COUNT-1:0] open_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < STREAM_COUNT; s++) begin
      if (!rst_ni) begin
        alloc_seq_q[s]  <= seq_base_i;
        retire_seq_q[s] <= seq_base_i;
      end else begin
        alloc_seq_q[s]  <= alloc_seq_q[s] + seq_t'(alloc_step_i[s]);
        retire_seq_q[s] <= retire_seq_q[s] + seq_t'(retire_step_i[s]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int s = 0; s < STREAM_COUNT; s++) begin
        open_q[s] <= open_q[s] + open_t'(alloc_step_i[s]) - open_t'(retire_step_i[s]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  // The order proof shows that entries leave in push order, so group
  // numbers are not needed here.
  serial_t push_serial_q;
  serial_t pop_serial_q;
  logic    marker_done;

  aks_epoch_tracker #(
      .STREAM_COUNT    (STREAM_COUNT),
      .DEPTH           (DEPTH),
      .EPOCH_W         (EPOCH_W),
      .SLOTS_PER_STREAM(SLOTS_PER_STREAM)
  ) u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rsv_valid_i  (rsv_valid_i),
      .rsv_ready_o  (rsv_ready_o),
      .rsv_release_i(rsv_release_i),
      .push_valid_i (push_valid_i),
      .push_marker_i(push_marker_i),
      .push_group_i ('0),
      .marker_done_o(marker_done),
      .alloc_seq_i  (alloc_seq_q),
      .retire_seq_i (retire_seq_q),
      .free_valid_o (free_valid_o),
      .free_group_o (),
      .free_ready_i (free_ready_i),
      .quarantined_o()
  );

  // --------------------------------------------------------------------------
  // Entries and the lookups each still waits for
  // --------------------------------------------------------------------------
  // waiting_q counts, per entry and stream, the lookups allocated before the
  // push that have not retired. retired_q says that every count of an entry
  // was zero in the previous cycle.
  count_t                                reserved_q;
  logic    [DEPTH-1:0]                   marker_flag_q;
  open_t   [DEPTH-1:0][STREAM_COUNT-1:0] waiting_q;
  ahead_t  [DEPTH-1:0][STREAM_COUNT-1:0] ahead_q;
  logic    [DEPTH-1:0]                   retired_q;
  logic    [DEPTH-1:0]                   retired;
  logic                                  free_valid_q;
  logic                                  free_taken_q;
  logic                                  group_leaves;
  logic                                  entry_leaves;
  logic                                  head_marker;
  logic                                  head_retired;
  logic                                  head_retired_q;
  serial_t                               held;
  ptr_t                                  head_slot;
  wait_t                                 wait_q;

  assign group_leaves = free_valid_o && (!free_valid_q || free_taken_q);
  assign entry_leaves = group_leaves || marker_done;
  assign held         = serial_t'(push_serial_q - pop_serial_q);
  assign head_slot    = ptr_t'(pop_serial_q);
  assign head_marker  = marker_flag_q[head_slot];

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      retired[e] = 1'b1;
      for (int s = 0; s < STREAM_COUNT; s++) begin
        if (waiting_q[e][s] != '0) begin
          retired[e] = 1'b0;
        end
      end
    end
  end

  assign head_retired   = retired[head_slot];
  assign head_retired_q = retired_q[head_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q    <= '0;
      push_serial_q <= '0;
      pop_serial_q  <= '0;
      marker_flag_q <= '0;
      waiting_q     <= '0;
      ahead_q       <= '0;
      retired_q     <= '1;
      free_valid_q  <= 1'b0;
      free_taken_q  <= 1'b0;
    end else begin
      reserved_q <= reserved_q + count_t'(rsv_valid_i && rsv_ready_o) - count_t'(rsv_release_i)
                    - count_t'(push_valid_i);
      if (push_valid_i) begin
        push_serial_q                        <= push_serial_q + serial_t'(1);
        marker_flag_q[ptr_t'(push_serial_q)] <= push_marker_i;
      end
      if (entry_leaves) begin
        pop_serial_q <= pop_serial_q + serial_t'(1);
      end

      for (int e = 0; e < DEPTH; e++) begin
        for (int s = 0; s < STREAM_COUNT; s++) begin
          if (push_valid_i && (ptr_t'(push_serial_q) == ptr_t'(e))) begin
            waiting_q[e][s] <= open_q[s] - open_t'(retire_step_i[s] && (open_q[s] != '0));
            ahead_q[e][s]   <= ahead_t'(retire_step_i[s] && (open_q[s] == '0));
          end else if (retire_step_i[s] && (waiting_q[e][s] != '0)) begin
            waiting_q[e][s] <= waiting_q[e][s] - open_t'(1);
            ahead_q[e][s]   <= '0;
          end else if (retire_step_i[s] && (ahead_q[e][s] != '1)) begin
            ahead_q[e][s] <= ahead_q[e][s] + ahead_t'(1);
          end
        end
      end
      retired_q    <= retired;
      free_valid_q <= free_valid_o;
      free_taken_q <= free_valid_o && free_ready_i;
    end
  end

  // A retired head whose way out is open must leave within WAIT_LIMIT cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if ((held != '0) && head_retired && (head_marker || !free_valid_o) && !entry_leaves) begin
      if (wait_q != wait_t'(WAIT_LIMIT + 1)) begin
        wait_q <= wait_q + wait_t'(1);
      end
    end else begin
      wait_q <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Invariants that make the retirement proof inductive
  // --------------------------------------------------------------------------
  // Each is checked as a property of its own. The tracker's registered
  // retirement count settles one cycle after reset.
  logic   [STREAM_COUNT-1:0]                   retire_step_q;
  logic                                        settled_q;
  logic                                        fifo_holds;
  logic   [STREAM_COUNT-1:0]                   stream_holds;
  logic   [       DEPTH-1:0][STREAM_COUNT-1:0] entry_holds;
  logic   [       DEPTH-1:0][STREAM_COUNT-1:0] ahead_holds;
  logic   [       DEPTH-1:0][       DEPTH-1:0] order_holds;
  count_t [       DEPTH-1:0]                   position;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_step_q <= '0;
      settled_q     <= 1'b0;
    end else begin
      retire_step_q <= retire_step_i;
      settled_q     <= 1'b1;
    end
  end

  always_comb begin
    fifo_holds = (u_tracker.write_ptr_q == ptr_t'(push_serial_q))
                 && (u_tracker.head_ptr_q == ptr_t'(pop_serial_q + serial_t'(entry_leaves)))
                 && (32'(held) == 32'(u_tracker.filled_q) + 32'(entry_leaves))
                 && (u_tracker.reserved_q == reserved_q)
                 && (32'(u_tracker.filled_q) + 32'(u_tracker.reserved_q) <= DEPTH)
                 && (u_tracker.rsv_ready_q == (settled_q
                 && (32'(u_tracker.filled_q) + 32'(u_tracker.reserved_q) < DEPTH)))
                 && (settled_q || (u_tracker.filled_q == '0));

    for (int s = 0; s < STREAM_COUNT; s++) begin
      stream_holds[s] = (alloc_seq_q[s] == retire_seq_q[s] + seq_t'(open_q[s]))
                        && (32'(open_q[s]) <= SLOTS_PER_STREAM)
                        && (!settled_q || (u_tracker.retire_q[s] + seq_t'(retire_step_q[s]) == retire_seq_q[s]))
                        && (settled_q || !u_tracker.loaded_q[s])
                        && (u_tracker.stream_ptr_q[s] == u_tracker.head_ptr_q + ptr_t'(u_tracker.passed_q[s]))
                        && (u_tracker.passed_q[s] <= u_tracker.filled_q)
                        && (!u_tracker.loaded_q[s] || ((u_tracker.passed_q[s] < u_tracker.filled_q)
                        && (u_tracker.loaded_seq_q[s] == u_tracker.seq_q[u_tracker.stream_ptr_q[s]][s])));
    end

    for (int e = 0; e < DEPTH; e++) begin
      position[e] = count_t'(ptr_t'(ptr_t'(e) - u_tracker.head_ptr_q));
      if ((position[e] < u_tracker.filled_q) && (u_tracker.marker_q[e] != marker_flag_q[e])) begin
        fifo_holds = 1'b0;
      end
    end

    // An entry still waiting sits exactly that far ahead of retirement, and
    // every entry a stream has passed waits for nothing in it
    for (int e = 0; e < DEPTH; e++) begin
      for (int s = 0; s < STREAM_COUNT; s++) begin
        entry_holds[e][s] = (count_t'(ptr_t'(ptr_t'(e) - u_tracker.head_ptr_q)) >= u_tracker.filled_q)
                            || ((waiting_q[e][s] <= open_q[s])
                            && ((waiting_q[e][s] == '0)
                            || ((u_tracker.seq_q[e][s] == retire_seq_q[s] + seq_t'(waiting_q[e][s]))
                            && (32'(waiting_q[e][s]) + 32'(retire_step_q[s]) <= SLOTS_PER_STREAM)
                            && (count_t'(ptr_t'(ptr_t'(e) - u_tracker.head_ptr_q)) >= u_tracker.passed_q[s]))));

        // A retired entry that the stream has not passed is close behind
        // retirement, and closer the sooner the stream reaches it
        ahead_holds[e][s] = (position[e] >= u_tracker.filled_q) || (waiting_q[e][s] != '0)
                            || (position[e] < u_tracker.passed_q[s])
                            || ((u_tracker.seq_q[e][s] == retire_seq_q[s] - seq_t'(ahead_q[e][s]))
                            && (32'(ahead_q[e][s]) + 2 * (32'(position[e]) - 32'(u_tracker.passed_q[s]))
                            + 32'(!u_tracker.loaded_q[s]) <= AHEAD_BOUND));
      end
    end

    // Entries were allocated in push order
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        order_holds[i][j] = 1'b1;
        if ((position[i] < position[j]) && (position[j] < u_tracker.filled_q)) begin
          for (int s = 0; s < STREAM_COUNT; s++) begin
            if ((waiting_q[i][s] > waiting_q[j][s])
                || ((waiting_q[j][s] == '0) && (ahead_q[i][s] < ahead_q[j][s]))) begin
              order_holds[i][j] = 1'b0;
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);
  reserved_m :
  assume property (@(posedge clk_i)
      !rst_ni || (32'(rsv_release_i) + 32'(push_valid_i) <= 32'(reserved_q)));

  // Retirement never passes allocation, which leads it by a slot ring at most
  for (genvar s = 0; s < STREAM_COUNT; s++) begin : gen_stream
    open_range_m :
    assume property (@(posedge clk_i)
        !rst_ni || ((32'(open_q[s]) + 32'(alloc_step_i[s]) >= 32'(retire_step_i[s]))
        && (32'(open_q[s]) + 32'(alloc_step_i[s]) - 32'(retire_step_i[s]) <= SLOTS_PER_STREAM)));
  end

  wrapped_c :
  cover property (@(posedge clk_i)
      rst_ni && u_tracker.pop && (u_tracker.seq_q[u_tracker.head_ptr_q][0] > retire_seq_q[0]));
  furthest_c :
  cover property (@(posedge clk_i)
      rst_ni && push_valid_i && (open_q[0] == open_t'(SLOTS_PER_STREAM)));

  retired_f :
  assert property (@(posedge clk_i) !rst_ni || !entry_leaves || head_retired_q);
  prompt_f :
  assert property (@(posedge clk_i) !rst_ni || (wait_q <= wait_t'(WAIT_LIMIT)));
  group_order_f :
  assert property (@(posedge clk_i) !rst_ni || !group_leaves || !head_marker);
  marker_order_f :
  assert property (@(posedge clk_i) !rst_ni || !marker_done || head_marker);
  fifo_holds_f :
  assert property (@(posedge clk_i) !rst_ni || fifo_holds);
  stream_holds_f :
  assert property (@(posedge clk_i) !rst_ni || (stream_holds == '1));
  entry_holds_f :
  assert property (@(posedge clk_i) !rst_ni || (entry_holds == '1));
  ahead_holds_f :
  assert property (@(posedge clk_i) !rst_ni || (ahead_holds == '1));
  order_holds_f :
  assert property (@(posedge clk_i) !rst_ni || (order_holds == '1));
`else
  // Environment: push and release only against a reservation, and retire
  // only what was allocated, at most a slot ring behind
  reserved_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(rsv_release_i) + 32'(push_valid_i) <= 32'(reserved_q))
  else $error("%m: push or release without a reservation");

  for (genvar s = 0; s < STREAM_COUNT; s++) begin : gen_stream
    open_range_m :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(open_q[s]) + 32'(alloc_step_i[s]) >= 32'(retire_step_i[s])
                     && 32'(open_q[s]) + 32'(alloc_step_i[s]) - 32'(retire_step_i[s]) <= SLOTS_PER_STREAM)
    else $error("%m: stream %0d retires past allocation or runs a slot ring ahead", s);
  end

  // An entry leaves only after every stream retired the lookups before it
  retired_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_leaves |-> head_retired_q)
  else $error("%m: entry %0d leaves with lookups before it in flight", pop_serial_q);

  // A retired entry is not held back by the modular compare
  prompt_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= wait_t'(WAIT_LIMIT))
  else $error("%m: retired entry %0d waits past %0d cycles", pop_serial_q, WAIT_LIMIT);

  // Invariants of the inductive proof
  holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fifo_holds && stream_holds == '1 && entry_holds == '1 && ahead_holds == '1
                   && order_holds == '1)
  else
    $error(
        "%m: invariant broken: fifo %b, stream %b, entry %b, ahead %b, order %b",
        fifo_holds,
        stream_holds,
        entry_holds,
        ahead_holds,
        order_holds
    );

  group_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_leaves |-> !head_marker)
  else $error("%m: a group leaves where entry %0d, a marker, was expected", pop_serial_q);

  marker_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marker_done |-> head_marker)
  else $error("%m: a marker leaves where entry %0d, a group, was expected", pop_serial_q);

  wrapped_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  u_tracker.pop && u_tracker.seq_q[u_tracker.head_ptr_q][0] > retire_seq_q[0]);
  furthest_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  push_valid_i && open_q[0] == open_t'(SLOTS_PER_STREAM));
`endif

endmodule
