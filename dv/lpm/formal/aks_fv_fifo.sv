// ============================================================================
// aks_fv_fifo.sv
// Order and occupancy proof of the flop FIFO
// ============================================================================

module aks_fv_fifo #(
    parameter int unsigned DEPTH = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic push_valid_i,
    input  logic pop_ready_i,
    output logic push_ready_o,
    output logic pop_valid_o
);

  // Push numbers wrap well past DEPTH, so two held entries never alias
  localparam int unsigned SERIAL_W = $clog2(DEPTH) + 2;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  typedef logic [SERIAL_W-1:0] serial_t;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  // Each entry carries its push number. The FIFO never looks at the data, so
  // order shown on these values holds for any data.
  serial_t               push_serial_q;
  serial_t               pop_serial_q;
  serial_t               pop_data;
  serial_t               held;
  logic    [LEVEL_W-1:0] level;
  logic                  push;
  logic                  pop;

  aks_fifo #(
      .WIDTH(SERIAL_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i (push_serial_q),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .level_o     (level)
  );

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;
  assign held = serial_t'(push_serial_q - pop_serial_q);

  // --------------------------------------------------------------------------
  // Push and pop numbers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_serial_q <= '0;
      pop_serial_q  <= '0;
    end else begin
      if (push) begin
        push_serial_q <= push_serial_q + serial_t'(1);
      end
      if (pop) begin
        pop_serial_q <= pop_serial_q + serial_t'(1);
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

  order_f :
  assert property (@(posedge clk_i) !rst_ni || !pop_valid_o || (pop_data == pop_serial_q));
  valid_f :
  assert property (@(posedge clk_i) !rst_ni || (pop_valid_o == (held != '0)));
  ready_f :
  assert property (@(posedge clk_i) !rst_ni || (push_ready_o == (held != serial_t'(DEPTH))));
  level_f :
  assert property (@(posedge clk_i) !rst_ni || (serial_t'(level) == held));

  full_c :
  cover property (@(posedge clk_i) rst_ni && !push_ready_o && push_valid_i && pop);
`else
  // Oldest entry is at the output: order, nothing lost, nothing duplicated
  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o |-> pop_data == pop_serial_q)
  else $error("%m: FIFO output is not the oldest entry");

  // An entry held is always offered, and the FIFO takes exactly DEPTH
  valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (held != '0))
  else $error("%m: FIFO output valid differs from the entries held");

  ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ready_o == (held != serial_t'(DEPTH)))
  else $error("%m: FIFO input ready differs from the space left");

  level_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) serial_t'(level) == held)
  else $error("%m: FIFO level differs from the entries held");

  full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !push_ready_o && push_valid_i && pop);
`endif

endmodule
