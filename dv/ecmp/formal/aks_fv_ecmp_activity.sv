// ============================================================================
// aks_fv_ecmp_activity.sv
// Activity unit proof against a plain bit array
// ============================================================================

module aks_fv_ecmp_activity
  import aks_ecmp_pkg::*;
#(
    parameter  int unsigned BUCKET_COUNT = 256,
    localparam int unsigned ROW_COUNT    = BUCKET_COUNT / ROW_W,
    localparam int unsigned ROW_ADDR_W   = (ROW_COUNT > 1) ? $clog2(ROW_COUNT) : 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Slot at Y
    input  logic                      slot_valid_i,
    input  logic                      bubble_i,
    input  logic [               2:0] op_i,
    input  logic                      group_ok_i,
    input  logic [BUCKET_INDEX_W-1:0] bucket_i,
    input  logic [    CMD_DATA_W-1:0] data_i,
    // Outputs of the unit
    output logic                      idle_o,
    output logic [         ROW_W-1:0] row_o
);

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  slot_t slot;

  always_comb begin
    slot        = '0;
    slot.valid  = slot_valid_i;
    slot.bubble = bubble_i;
    slot.op     = bubble_op_e'(op_i);
  end

  aks_ecmp_activity #(
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_activity (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .y_slot_i    (slot),
      .y_group_ok_i(group_ok_i),
      .y_bucket_i  (bucket_i),
      .y_data_i    (data_i),
      .b_idle_o    (idle_o),
      .r_row_o     (row_o)
  );

  // --------------------------------------------------------------------------
  // Slot as the reference sees it
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    KIND_NONE  = 3'd0,
    KIND_SET   = 3'd1,
    KIND_READ  = 3'd2,
    KIND_TEST  = 3'd3,
    KIND_SWEEP = 3'd4
  } kind_e;

  typedef struct packed {
    kind_e                 kind;
    logic [ROW_ADDR_W-1:0] row;
    logic [ROW_BIT_W-1:0]  bit_index;
    logic [ROW_W-1:0]      mask;
  } event_t;

  // A1, B and R
  localparam int unsigned DELAY = 3;
  localparam int unsigned AT_A1 = 0;
  localparam int unsigned AT_B = 1;
  localparam int unsigned AT_R = 2;

  logic   in_range;
  event_t event_in;

  assign in_range = 32'(bucket_i) < BUCKET_COUNT;

  always_comb begin
    event_in           = '0;
    event_in.row       = ROW_ADDR_W'(bucket_i >> ROW_BIT_W);
    event_in.bit_index = bucket_i[ROW_BIT_W-1:0];
    if (slot_valid_i && !bubble_i && group_ok_i) begin
      event_in.kind = KIND_SET;
    end else if (slot_valid_i && bubble_i) begin
      case (bubble_op_e'(op_i))
        OP_READ_ACTIVITY: begin
          event_in.kind = KIND_READ;
          event_in.mask = data_i[ROW_W-1:0];
        end
        OP_WRITE_IF_IDLE: event_in.kind = KIND_TEST;
        OP_SWEEP:         event_in.kind = in_range ? KIND_SWEEP : KIND_NONE;
        default:          event_in.kind = KIND_NONE;
      endcase
    end
    if (event_in.kind == KIND_NONE) begin
      event_in = '0;
    end
  end

  function automatic logic reads(event_t slot_event);
    return slot_event.kind inside {KIND_SET, KIND_READ, KIND_TEST};
  endfunction

  function automatic logic writes(event_t slot_event);
    return slot_event.kind != KIND_NONE;
  endfunction

  // --------------------------------------------------------------------------
  // Reference bit array
  // --------------------------------------------------------------------------
  // Each slot reads and updates the array as it passes B, in slot order. A
  // row becomes known when a sweep step clears it, and every row is unknown
  // after reset, as the RAM is.
  event_t [    DELAY-1:0]            event_q;
  event_t                            event_b;
  logic   [ROW_COUNT-1:0][ROW_W-1:0] shadow_q;
  logic   [ROW_COUNT-1:0]            known_q;
  logic   [    ROW_W-1:0]            shadow_row;
  logic   [    ROW_W-1:0]            shadow_next;
  logic   [    ROW_W-1:0]            payload_q;

  assign event_b    = event_q[AT_B];
  assign shadow_row = shadow_q[event_b.row];

  always_comb begin
    shadow_next = shadow_row;
    case (event_b.kind)
      KIND_SET:   shadow_next[event_b.bit_index] = 1'b1;
      KIND_READ:  shadow_next = shadow_row & ~event_b.mask;
      KIND_TEST:  shadow_next[event_b.bit_index] = 1'b0;
      KIND_SWEEP: shadow_next = '0;
      default:    ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      known_q <= '0;
    end else begin
      event_q <= {event_q[DELAY-2:0], event_in};
      if (event_b.kind == KIND_SWEEP) begin
        known_q[event_b.row] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (writes(event_b)) begin
      shadow_q[event_b.row] <= shadow_next;
    end
    if (event_b.kind == KIND_READ) begin
      payload_q <= shadow_row;
    end
  end

  // Rows swept as seen at Y, for the environment's contract
  logic [ROW_COUNT-1:0] swept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q <= '0;
    end else if (event_in.kind == KIND_SWEEP) begin
      swept_q[event_in.row] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  logic merged_correct;
  logic idle_correct;
  logic row_correct;

  assign merged_correct = !reads(event_b) || (u_activity.b_merged == shadow_row);
  assign idle_correct = idle_o == (event_b.kind == KIND_TEST && !shadow_row[event_b.bit_index]);
  assign row_correct = event_q[AT_R].kind != KIND_READ || row_o == payload_q;

  // --------------------------------------------------------------------------
  // Strengthening invariants
  // --------------------------------------------------------------------------
  // A known row holds in the RAM what the array holds, unless R writes it in
  // this cycle. The stage flags follow the reference's copy of each slot.
  localparam int unsigned INVARIANT_COUNT = 4;

  logic [      ROW_COUNT-1:0][ROW_W-1:0] ram_row;
  logic [INVARIANT_COUNT-1:0]            invariant;

  for (genvar row = 0; row < ROW_COUNT; row++) begin : g_row_tap
    assign ram_row[row] = u_activity.u_activity_ram.g_flops.mem_q[row];
  end

  always_comb begin
    invariant = '1;

    for (int row = 0; row < ROW_COUNT; row++) begin
      if (known_q[row]) begin
        if (u_activity.r_write_q && 32'(u_activity.r_row_q) == row) begin
          invariant[0] &= shadow_q[row] == u_activity.r_value_q;
        end else begin
          invariant[0] &= shadow_q[row] == ram_row[row];
        end
      end
    end

    invariant[1] &= u_activity.a1_read_q == reads(
        event_q[AT_A1]
    ) && u_activity.a1_write_q == writes(
        event_q[AT_A1]
    ) && u_activity.b_write_q == writes(
        event_q[AT_B]
    ) && u_activity.b_read_activity_q == (event_q[AT_B].kind == KIND_READ) &&
        u_activity.b_if_idle_q == (event_q[AT_B].kind == KIND_TEST) &&
        u_activity.b_set_q == (event_q[AT_B].kind == KIND_SET) && u_activity.r_write_q == writes(
        event_q[AT_R]
    );

    invariant[2] &= !writes(event_q[AT_A1]) || (u_activity.a1_row_q == event_q[AT_A1].row);
    invariant[2] &= !writes(event_q[AT_B]) || (u_activity.b_row_q == event_q[AT_B].row);
    invariant[2] &= !writes(event_q[AT_R]) || (u_activity.r_row_q == event_q[AT_R].row);

    // Reading slots find their row known
    for (int stage = 0; stage < DELAY; stage++) begin
      invariant[3] &= !reads(event_q[stage]) || (swept_q == '1);
    end
    invariant[3] &= !writes(event_q[AT_R]) || known_q[event_q[AT_R].row];
    invariant[3] &= !reads(event_q[AT_B]) || known_q == '1;
    for (int row = 0; row < ROW_COUNT; row++) begin
      invariant[3] &= !swept_q[row] || known_q[row] ||
          (event_q[AT_B].kind == KIND_SWEEP && 32'(event_q[AT_B].row) == row) ||
          (event_q[AT_A1].kind == KIND_SWEEP &&
           32'(event_q[AT_A1].row) == row);
    end
    invariant[3] &= known_q == (known_q & swept_q);
  end

  // --------------------------------------------------------------------------
  // Reachable states
  // --------------------------------------------------------------------------
  // Requests on one row one, two and three slots apart take the R, last and
  // previous forwarding sources
  function automatic logic same_row(event_t first, event_t second);
    return second.kind == KIND_SET && first.row == second.row;
  endfunction

  logic         set_after_one;
  logic         set_after_two;
  logic         set_after_three;
  logic         test_active;
  logic         test_idle_after_set;
  logic         read_clears_set;

  event_t [2:0] retired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
    end else begin
      retired_q <= {retired_q[1:0], event_q[AT_R]};
    end
  end

  assign set_after_one = event_b.kind == KIND_SET && same_row(event_b, event_q[AT_R]);
  assign set_after_two = event_b.kind == KIND_SET && same_row(
      event_b, retired_q[0]
  ) && !same_row(
      event_b, event_q[AT_R]
  );
  assign set_after_three = event_b.kind == KIND_SET && same_row(
      event_b, retired_q[1]
  ) && !same_row(
      event_b, event_q[AT_R]
  ) && !same_row(
      event_b, retired_q[0]
  );

  // A conditional write that finds its bit set by the request just ahead,
  // and one that finds it clear although the request ahead hit its row
  assign test_active = event_b.kind == KIND_TEST && event_q[AT_R].kind == KIND_SET &&
      event_q[AT_R].row == event_b.row && event_q[AT_R].bit_index == event_b.bit_index &&
      !idle_o;
  assign test_idle_after_set = event_b.kind == KIND_TEST && event_q[AT_R].kind == KIND_SET &&
      event_q[AT_R].row == event_b.row && event_q[AT_R].bit_index != event_b.bit_index && idle_o;

  // A READ_ACTIVITY whose mask clears a bit that a request two slots ahead set
  assign read_clears_set = event_b.kind == KIND_READ && retired_q[0].kind == KIND_SET &&
      retired_q[0].row == event_b.row && event_b.mask[retired_q[0].bit_index] &&
      shadow_row[retired_q[0].bit_index];

`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);

  // Contract of the pipeline ahead: buckets in range, READ_ACTIVITY on the
  // first bucket of its row, and no slot that reads a row before the sweep
  // has cleared every row
  range_m :
  assume property (@(posedge clk_i) !rst_ni || !reads(event_in) || in_range);
  aligned_m :
  assume property (@(posedge clk_i) !rst_ni || event_in.kind != KIND_READ ||
                   bucket_i[ROW_BIT_W-1:0] == '0);
  swept_m :
  assume property (@(posedge clk_i) !rst_ni || !reads(event_in) || swept_q == '1);

  merged_f :
  assert property (@(posedge clk_i) !rst_ni || merged_correct);
  idle_f :
  assert property (@(posedge clk_i) !rst_ni || idle_correct);
  row_f :
  assert property (@(posedge clk_i) !rst_ni || row_correct);
  invariant_f :
  assert property (@(posedge clk_i) !rst_ni || invariant == '1);

  set_after_one_c :
  cover property (@(posedge clk_i) rst_ni && set_after_one);
  set_after_two_c :
  cover property (@(posedge clk_i) rst_ni && set_after_two);
  set_after_three_c :
  cover property (@(posedge clk_i) rst_ni && set_after_three);
  test_active_c :
  cover property (@(posedge clk_i) rst_ni && test_active);
  test_idle_after_set_c :
  cover property (@(posedge clk_i) rst_ni && test_idle_after_set);
  read_clears_set_c :
  cover property (@(posedge clk_i) rst_ni && read_clears_set);
`else
  range_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) reads(event_in) |-> in_range)
  else $error("%m: bucket %0d out of range", $sampled(bucket_i));
  aligned_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   event_in.kind == KIND_READ |-> bucket_i[ROW_BIT_W-1:0] == '0)
  else $error("%m: READ_ACTIVITY not on the first bucket of its row");
  swept_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) reads(event_in) |-> swept_q == '1)
  else $error("%m: row read before the sweep cleared every row");

  merged_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merged_correct)
  else
    $error("%m: merged row %h, expected %h", $sampled(u_activity.b_merged), $sampled(shadow_row));
  idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_correct)
  else $error("%m: idle %0b differs from the array", $sampled(idle_o));
  row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_correct)
  else $error("%m: activity row %h, expected %h", $sampled(row_o), $sampled(payload_q));
  invariant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invariant == '1)
  else $error("%m: strengthening invariant failed (%b)", $sampled(invariant));

  set_after_one_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) set_after_one);
  set_after_two_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) set_after_two);
  set_after_three_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) set_after_three);
  test_active_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) test_active);
  test_idle_after_set_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) test_idle_after_set);
  read_clears_set_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_clears_set);
`endif

endmodule
