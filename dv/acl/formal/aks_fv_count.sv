// ============================================================================
// aks_fv_count.sv
// Hit counter proof against a sequential counter array
// ============================================================================

module aks_fv_count
  import aks_acl_pkg::*;
#(
    parameter  int unsigned ENTRY_COUNT = 8,
    localparam int unsigned ROW_W       = $clog2(ENTRY_COUNT)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Slot at the last tree stage
    input  logic                slot_valid_i,
    input  logic                bubble_i,
    input  logic [         2:0] op_i,
    input  logic                clear_i,
    input  logic [   ROW_W-1:0] index_i,
    input  logic                hit_i,
    input  logic [   ROW_W-1:0] winner_i,
    input  logic [LENGTH_W-1:0] length_i,
    // Counter clear done
    output logic                ready_o
);

  localparam int unsigned AGE_W = ROW_W + 1;
  localparam int unsigned DELAY = 5;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  slot_t     slot;
  winner_t   winner;
  logic      done_valid;
  counters_t done_payload;

  always_comb begin
    slot         = '0;
    slot.valid   = slot_valid_i;
    slot.bubble  = bubble_i;
    slot.op      = bubble_op_e'(op_i);
    slot.clear   = clear_i;
    slot.index   = ENTRY_INDEX_W'(index_i);
    slot.length  = length_i;
    winner.hit   = hit_i;
    winner.index = ENTRY_INDEX_W'(winner_i);
  end

  aks_acl_count #(
      .ENTRY_COUNT(ENTRY_COUNT)
  ) u_count (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .t_slot_i      (slot),
      .t_winner_i    (winner),
      .ready_o       (ready_o),
      .done_valid_o  (done_valid),
      .done_payload_o(done_payload)
  );

  // --------------------------------------------------------------------------
  // Slot as the reference sees it
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    KIND_NONE  = 2'd0,
    KIND_COUNT = 2'd1,
    KIND_READ  = 2'd2,
    KIND_RESET = 2'd3
  } kind_e;

  typedef struct packed {
    logic                valid;
    logic                bubble;
    kind_e               kind;
    logic [ROW_W-1:0]    row;
    logic [LENGTH_W-1:0] length;
  } event_t;

  event_t event_in;

  always_comb begin
    event_in = '0;
    if (slot_valid_i && !bubble_i) begin
      event_in.valid  = 1'b1;
      event_in.kind   = hit_i ? KIND_COUNT : KIND_NONE;
      event_in.row    = winner_i;
      event_in.length = length_i;
    end else if (slot_valid_i) begin
      event_in.valid  = 1'b1;
      event_in.bubble = 1'b1;
      event_in.row    = index_i;
      case (op_i)
        OP_WRITE_ENTRY, OP_CLEAR_ENTRY: event_in.kind = KIND_RESET;
        OP_READ_COUNTERS:               event_in.kind = clear_i ? KIND_RESET : KIND_READ;
        default:                        event_in.kind = KIND_NONE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Reference counter array
  // --------------------------------------------------------------------------
  // Every slot is applied to a plain array in slot order. The array lags the
  // slot by three cycles, so it holds exactly what the RAM should hold.
  event_t    [      DELAY-1:0] event_q;
  counters_t [ENTRY_COUNT-1:0] shadow_q;
  counters_t                   shadow_row;
  counters_t                   shadow_next;
  logic                        expect_valid_q;
  counters_t                   expect_payload_q;
  logic      [      AGE_W-1:0] age_q;
  event_t                      apply;

  assign apply      = event_q[2];
  assign shadow_row = shadow_q[apply.row];

  always_comb begin
    shadow_next = shadow_row;
    if (apply.kind == KIND_COUNT) begin
      shadow_next.packets = shadow_row.packets + COUNTER_W'(1);
      shadow_next.bytes   = shadow_row.bytes + COUNTER_W'(apply.length);
    end else if (apply.kind == KIND_RESET) begin
      shadow_next = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q          <= '0;
      shadow_q         <= '0;
      expect_valid_q   <= 1'b0;
      expect_payload_q <= '0;
      age_q            <= '0;
    end else begin
      event_q <= {event_q[DELAY-2:0], event_in};
      if (apply.valid) begin
        shadow_q[apply.row] <= shadow_next;
      end
      expect_valid_q   <= apply.valid && apply.bubble;
      expect_payload_q <= (apply.kind == KIND_READ || apply.kind == KIND_RESET) ? shadow_row : '0;
      if (age_q != AGE_W'(ENTRY_COUNT)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  logic done_correct;
  logic ready_correct;

  assign done_correct = (done_valid == expect_valid_q) &&
      (!done_valid || done_payload == expect_payload_q);
  assign ready_correct = (ready_o == (age_q == AGE_W'(ENTRY_COUNT)));

  // --------------------------------------------------------------------------
  // Strengthening invariants
  // --------------------------------------------------------------------------
  // These tie the reference to the RAM, the forwarding registers and the
  // stage registers, so that the properties close by induction.
  localparam int unsigned INVARIANT_COUNT = 7;

  counters_t [ENTRY_COUNT-1:0] ram_row;
  counters_t                   ram_rdata;

  for (genvar row = 0; row < ENTRY_COUNT; row++) begin : g_row_tap
    assign ram_row[row] = u_count.u_counter_ram.g_flops.mem_q[row];
  end
  assign ram_rdata = u_count.u_counter_ram.g_flops.rdata_q;

  // The slot at C2 starts from the array, or from the write that the slot one
  // ahead makes at C3 in this cycle
  counters_t c2_expect;

  always_comb begin
    c2_expect = shadow_q[event_q[1].row];
    if (apply.valid && apply.kind != KIND_NONE && apply.kind != KIND_READ &&
        apply.row == event_q[1].row) begin
      c2_expect = shadow_next;
    end
  end

  function automatic logic stage_matches(input event_t slot_event, input logic done,
                                         input logic access, input logic write, input logic hit);
    return (done == (slot_event.valid && slot_event.bubble)) &&
        (access == (slot_event.valid && slot_event.kind != KIND_NONE)) &&
        (write == (slot_event.valid && (slot_event.kind == KIND_COUNT ||
                                        slot_event.kind == KIND_RESET))) &&
        (hit == (slot_event.valid && slot_event.kind == KIND_COUNT));
  endfunction

  logic [INVARIANT_COUNT-1:0] invariant;

  always_comb begin
    invariant = '1;

    // Held slots are ones that the input can make
    for (int stage = 0; stage < DELAY; stage++) begin
      invariant[0] &= event_q[stage].valid ?
          (event_q[stage].bubble ? (event_q[stage].kind != KIND_COUNT && event_q[stage].length == '0) :
                                   (event_q[stage].kind == KIND_COUNT || event_q[stage].kind == KIND_NONE)) :
          (event_q[stage] == '0);
    end

    // Stage flags follow the reference's copy of each slot
    invariant[0] &= stage_matches(
        event_q[0], u_count.c1_done_q, u_count.c1_access_q, u_count.c1_write_q, u_count.c1_hit_q
    );
    invariant[0] &= stage_matches(
        event_q[1], u_count.c2_done_q, u_count.c2_access_q, u_count.c2_write_q, u_count.c2_hit_q
    );
    invariant[0] &= (u_count.c3_done_q == (apply.valid && apply.bubble)) &&
        (u_count.c3_access_q == (apply.valid && apply.kind != KIND_NONE)) &&
        (u_count.c3_write_q == (apply.valid && (apply.kind == KIND_COUNT ||
                                                 apply.kind == KIND_RESET)));
    invariant[0] &= (u_count.done_valid_q == expect_valid_q);
    invariant[0] &= !u_count.c1_access_q ||
        ((u_count.c1_row_q == event_q[0].row) && (u_count.c1_length_q == event_q[0].length));
    invariant[0] &= !u_count.c2_access_q ||
        ((u_count.c2_row_q == event_q[1].row) && (u_count.c2_length_q == event_q[1].length));
    invariant[0] &= !u_count.c3_access_q || (u_count.c3_row_q == apply.row);

    // Clear sweep: rows behind it are zero, the array is zero, nothing flows
    if (u_count.sweep_active_q) begin
      invariant[1] &= (shadow_q == '0) && (32'(age_q) == 32'(u_count.sweep_row_q)) &&
          (event_q == '0) && !u_count.c1_access_q && !u_count.c2_access_q &&
          !u_count.c3_access_q && !u_count.c2_done_q && !u_count.c3_done_q;
      for (int row = 0; row < ENTRY_COUNT; row++) begin
        if (row < 32'(u_count.sweep_row_q)) begin
          invariant[1] &= (ram_row[row] == '0);
        end
      end
    end else begin
      invariant[1] &= (age_q == AGE_W'(ENTRY_COUNT));
      for (int row = 0; row < ENTRY_COUNT; row++) begin
        invariant[2] &= (ram_row[row] == shadow_q[row]);
      end
    end

    // The last write is still in its row
    invariant[3] &= !u_count.last_valid_q || (u_count.last_data_q == ram_row[u_count.last_row_q]);

    // Read data at C1, unless the row was written as it was read
    invariant[4] &= !u_count.c1_access_q ||
        (u_count.last_valid_q && u_count.last_row_q == u_count.c1_row_q) ||
        (ram_rdata == ram_row[u_count.c1_row_q]);

    // C2 starts from the value the array gives it, and C3 holds its sum
    invariant[5] &= !u_count.c2_access_q || (u_count.c2_old == c2_expect);
    invariant[6] &= !u_count.c3_access_q || (u_count.c3_value_q ==
                                             (apply.kind == KIND_COUNT ? shadow_next : shadow_row));
  end

  // --------------------------------------------------------------------------
  // Reachable states
  // --------------------------------------------------------------------------
  // Hits on one row one, two and three slots apart, with other slots between
  logic ready_q;
  logic hit_after_one;
  logic hit_after_two;
  logic hit_after_three;
  logic hit_after_reset;
  logic read_after_hits;
  logic first_after_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_o;
    end
  end

  function automatic logic counts(input event_t slot_event);
    return slot_event.valid && slot_event.kind == KIND_COUNT;
  endfunction

  function automatic logic same_row(input event_t first, input event_t second);
    return counts(first) && counts(second) && first.row == second.row;
  endfunction

  assign hit_after_one = same_row(event_q[1], event_q[2]);
  assign hit_after_two = same_row(event_q[1], event_q[3]) && !same_row(event_q[1], event_q[2]);
  assign hit_after_three = same_row(
      event_q[1], event_q[4]
  ) && !same_row(
      event_q[1], event_q[2]
  ) && !same_row(
      event_q[1], event_q[3]
  );
  assign hit_after_reset = counts(
      event_q[1]
  ) && apply.valid && apply.kind == KIND_RESET && apply.row == event_q[1].row;
  assign read_after_hits = done_valid && done_payload.packets == COUNTER_W'(3) &&
      done_payload.bytes != '0;
  assign first_after_clear = ready_o && !ready_q && counts(event_in);

`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);
  ready_m :
  assume property (@(posedge clk_i) !rst_ni || ready_o || !slot_valid_i);
  op_m :
  assume property (@(posedge clk_i) !rst_ni || !slot_valid_i || !bubble_i ||
                   op_i <= OP_SET_DEFAULT);

  done_f :
  assert property (@(posedge clk_i) !rst_ni || done_correct);
  ready_f :
  assert property (@(posedge clk_i) !rst_ni || ready_correct);
  invariant_f :
  assert property (@(posedge clk_i) !rst_ni || (invariant == '1));

  hit_after_one_c :
  cover property (@(posedge clk_i) rst_ni && hit_after_one);
  hit_after_two_c :
  cover property (@(posedge clk_i) rst_ni && hit_after_two);
  hit_after_three_c :
  cover property (@(posedge clk_i) rst_ni && hit_after_three);
  hit_after_reset_c :
  cover property (@(posedge clk_i) rst_ni && hit_after_reset);
  read_after_hits_c :
  cover property (@(posedge clk_i) rst_ni && read_after_hits);
  first_after_clear_c :
  cover property (@(posedge clk_i) rst_ni && first_after_clear);
`else
  // Environment: nothing enters during the clear, bubbles carry a known op
  ready_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) slot_valid_i |-> ready_o)
  else $error("%m: slot entered during the counter clear");
  op_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_valid_i && bubble_i |-> op_i <= OP_SET_DEFAULT)
  else $error("%m: bubble with unknown op %0d", $sampled(op_i));

  // Every bubble completes once, in slot order, with the array's counts
  done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_correct)
  else
    $error(
        "%m: completion %0b payload %h, expected %0b %h",
        done_valid,
        done_payload,
        expect_valid_q,
        expect_payload_q
    );

  // The clear takes exactly one cycle per row
  ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_correct)
  else $error("%m: ready %0b after %0d cycles", $sampled(ready_o), $sampled(age_q));

  invariant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invariant == '1)
  else $error("%m: strengthening invariant failed (%b)", $sampled(invariant));

  hit_after_one_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit_after_one);
  hit_after_two_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit_after_two);
  hit_after_three_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit_after_three);
  hit_after_reset_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit_after_reset);
  read_after_hits_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_after_hits);
  first_after_clear_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_after_clear);
`endif

endmodule
