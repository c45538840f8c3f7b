// ============================================================================
// aks_fv_epoch_order.sv
// Order proof of the epoch tracker's quarantine FIFO
// ============================================================================

module aks_fv_epoch_order
  import aks_lpm_pkg::*;
#(
    parameter int unsigned STREAM_COUNT = 2,
    parameter int unsigned DEPTH        = 4
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     rsv_valid_i,
    input  logic                                     rsv_release_i,
    input  logic                                     push_valid_i,
    input  logic                                     push_marker_i,
    input  logic [STREAM_COUNT-1:0][EPOCH_SEQ_W-1:0] alloc_seq_i,
    input  logic [STREAM_COUNT-1:0][EPOCH_SEQ_W-1:0] retire_seq_i,
    input  logic                                     free_ready_i,
    output logic                                     rsv_ready_o,
    output logic                                     free_valid_o
);

  // Push numbers wrap well past the entries that can be held
  localparam int unsigned SERIAL_W = $clog2(DEPTH) + 2;
  localparam int unsigned SERIAL_COUNT = 2 ** SERIAL_W;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [SERIAL_W-1:0] serial_t;
  typedef logic [COUNT_W-1:0] count_t;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  // A group entry carries its push number as the group. A marker carries it
  // too, though only the shadow flags below say that it is a marker. Only
  // the low bits of the group are compared, because the FIFO never looks at
  // them and wider values only slow the proof.
  serial_t               push_serial_q;
  serial_t               pop_serial_q;
  logic    [GROUP_W-1:0] free_group;
  logic                  marker_done;

  aks_epoch_tracker #(
      .STREAM_COUNT(STREAM_COUNT),
      .DEPTH       (DEPTH)
  ) u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rsv_valid_i  (rsv_valid_i),
      .rsv_ready_o  (rsv_ready_o),
      .rsv_release_i(rsv_release_i),
      .push_valid_i (push_valid_i),
      .push_marker_i(push_marker_i),
      .push_group_i (GROUP_W'(push_serial_q)),
      .marker_done_o(marker_done),
      .alloc_seq_i  (alloc_seq_i),
      .retire_seq_i (retire_seq_i),
      .free_valid_o (free_valid_o),
      .free_group_o (free_group),
      .free_ready_i (free_ready_i),
      .quarantined_o()
  );

  // --------------------------------------------------------------------------
  // Reservations, push numbers and leaving entries
  // --------------------------------------------------------------------------
  // A group leaves when it appears in the return register, a marker when
  // marker_done pulses. Both follow the FIFO pop by one cycle.
  count_t                     reserved_q;
  logic    [SERIAL_COUNT-1:0] marker_flag_q;
  logic                       free_valid_q;
  logic                       free_taken_q;
  logic                       group_leaves;
  logic                       entry_leaves;
  serial_t                    held;

  assign group_leaves = free_valid_o && (!free_valid_q || free_taken_q);
  assign entry_leaves = group_leaves || marker_done;
  assign held         = serial_t'(push_serial_q - pop_serial_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q    <= '0;
      push_serial_q <= '0;
      pop_serial_q  <= '0;
      marker_flag_q <= '0;
      free_valid_q  <= 1'b0;
      free_taken_q  <= 1'b0;
    end else begin
      reserved_q <= reserved_q + count_t'(rsv_valid_i && rsv_ready_o) - count_t'(rsv_release_i)
                    - count_t'(push_valid_i);
      if (push_valid_i) begin
        push_serial_q                <= push_serial_q + serial_t'(1);
        marker_flag_q[push_serial_q] <= push_marker_i;
      end
      if (entry_leaves) begin
        pop_serial_q <= pop_serial_q + serial_t'(1);
      end
      free_valid_q <= free_valid_o;
      free_taken_q <= free_valid_o && free_ready_i;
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

  one_leaves_f :
  assert property (@(posedge clk_i) !rst_ni || !(group_leaves && marker_done));
  none_extra_f :
  assert property (@(posedge clk_i) !rst_ni || !entry_leaves || (held != '0));
  group_order_f :
  assert property (@(posedge clk_i)
      !rst_ni || !group_leaves || (!marker_flag_q[pop_serial_q] && (serial_t'(free_group) == pop_serial_q)));
  marker_order_f :
  assert property (@(posedge clk_i) !rst_ni || !marker_done || marker_flag_q[pop_serial_q]);

  marker_past_group_c :
  cover property (@(posedge clk_i) rst_ni && marker_done && free_valid_o && !free_ready_i);
`else
  // Environment: push and release only against a reservation
  reserved_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(rsv_release_i) + 32'(push_valid_i) <= 32'(reserved_q))
  else $error("%m: push or release without a reservation");

  one_leaves_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(group_leaves && marker_done))
  else $error("%m: a group and a marker leave in one cycle");

  none_extra_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_leaves |-> held != '0)
  else $error("%m: an entry leaves that was never pushed");

  // Entries leave in push order, none lost, none duplicated
  group_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   group_leaves |-> !marker_flag_q[pop_serial_q] && serial_t'(free_group) == pop_serial_q)
  else $error("%m: group %0d leaves where entry %0d was expected", free_group, pop_serial_q);

  marker_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marker_done |-> marker_flag_q[pop_serial_q])
  else $error("%m: a marker leaves where entry %0d, a group, was expected", pop_serial_q);

  marker_past_group_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) marker_done && free_valid_o && !free_ready_i);
`endif

endmodule
